// Wide sums of one loop update on one saturating adder. The sequence in
// sx_loop_calc picks the operands step by step, and we form the carrier filter
// integrators, the commanded frequency, the aided and clamped code rate and the
// level of the C/N0 estimate. Each sum takes two cycles.

`include "sx_assert.svh"

module sx_loop_sum
  import sx_pkg::*;
  import sx_loop_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  calc_state_e                 calc_state_i,
    input  logic        [          4:0] step_i,
    input  logic                        third_i,
    input  logic signed [   IntegW-1:0] acc_i,
    input  logic signed [   IntegW-1:0] vel_i,
    input  logic signed [   IntegW-1:0] value_i     [NumValues],
    input  logic                        value_neg_i [NumValues],
    output logic signed [   IntegW-1:0] sum_o,
    output logic signed [   IntegW-1:0] acc_o,
    output logic signed [   IntegW-1:0] vel_o,
    output logic signed [CarrFreqW-1:0] freq_o,
    output logic        [CodeRateW-1:0] code_rate_o
);

  localparam int unsigned RateBits = $clog2(MaxCodeRate);

  logic signed [IntegW-1:0] add_x;
  logic signed [IntegW-1:0] add_y;
  logic add_cin;
  logic [HalfW:0] add_low_q;
  logic [HalfW:0] add_high_q;
  logic [HalfW:0] add_high_inc_q;
  logic [HalfW:0] add_x_high;
  logic [HalfW:0] add_y_high;
  logic signed [IntegW-1:0] add_sum;

  logic signed [IntegW-1:0] acc_q;
  logic signed [IntegW-1:0] vel_q;
  logic signed [CarrFreqW-1:0] freq_q;
  logic signed [IntegW-1:0] aided_rate_q;
  logic [CodeRateW-1:0] code_rate_q;

  // A product as an adder operand, inverted with a carry in of one when negative
  function automatic logic [IntegW:0] product_operand(value_e index);
    return value_neg_i[index] ? {1'b1, ~value_i[index]} : {1'b0, value_i[index]};
  endfunction

  // Operands
  always_comb begin
    add_x   = '0;
    add_y   = '0;
    add_cin = 1'b0;
    if (calc_state_i == CalcSum) begin
      unique case (step_i)
        5'd0: begin
          add_x = acc_i;
          {add_cin, add_y} = product_operand(VPAcc);
        end
        5'd2: begin
          add_x = acc_q;
          {add_cin, add_y} = product_operand(VPAccF);
        end
        5'd4: begin
          add_x = vel_i;
          add_y = acc_q;
        end
        5'd6: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPVel);
        end
        5'd8: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPVelF);
        end
        5'd10: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPOut);
        end
        default: ;
      endcase
    end else if (calc_state_i == CalcAid && step_i == 5'd1) begin
      add_x = IntegW'(NominalCodeRate);
      {add_cin, add_y} = product_operand(VPAid);
    end else if (calc_state_i == CalcAid && step_i == 5'd3) begin
      add_x = aided_rate_q;
      {add_cin, add_y} = product_operand(VPDll);
    end else if (calc_state_i == CalcDb && step_i == 5'd1) begin
      add_x = IntegW'(Cn0Offset);
      {add_cin, add_y} = product_operand(VPDb);
    end
  end

  // We add the halves in one cycle, the upper one for both carries, and
  // select and saturate in the next, because a 64-bit add does not fit.
  assign add_x_high = {add_x[IntegW-1], add_x[IntegW-1:HalfW]};
  assign add_y_high = {add_y[IntegW-1], add_y[IntegW-1:HalfW]};

  always_ff @(posedge clk_i) begin
    add_low_q <= add_carry({1'b0, add_x[HalfW-1:0]}, {1'b0, add_y[HalfW-1:0]}, add_cin);
    add_high_q <= add_carry(add_x_high, add_y_high, 1'b0);
    add_high_inc_q <= add_carry(add_x_high, add_y_high, 1'b1);
  end

  always_comb begin
    logic [HalfW:0] high;
    high = add_low_q[HalfW] ? add_high_inc_q : add_high_q;
    add_sum = {high[HalfW-1:0], add_low_q[HalfW-1:0]};
    if (high[HalfW] != high[HalfW-1]) begin
      add_sum = high[HalfW] ? {1'b1, {(IntegW - 1) {1'b0}}} : {1'b0, {(IntegW - 1) {1'b1}}};
    end
  end

  // Filter sums
  always_ff @(posedge clk_i) begin
    if (calc_state_i == CalcSum) begin
      unique case (step_i)
        5'd1, 5'd3: acc_q <= third_i ? add_sum : '0;
        5'd5, 5'd7, 5'd9: vel_q <= add_sum;
        5'd11: freq_q <= CarrFreqW'(add_sum >>> IntegFrac);
        default: ;
      endcase
    end
  end

  // Code rate from the nominal rate, carrier aiding and the DLL, clamped to
  // the CODE_RATE field
  always_ff @(posedge clk_i) begin
    if (calc_state_i == CalcAid && step_i == 5'd2) begin
      aided_rate_q <= add_sum;
    end
    if (calc_state_i == CalcAid && step_i == 5'd4) begin
      if (add_sum[IntegW-1]) begin
        code_rate_q <= '0;
      end else if (|add_sum[IntegW-2:RateBits]) begin
        code_rate_q <= MaxCodeRate;
      end else begin
        code_rate_q <= CodeRateW'(add_sum);
      end
    end
  end

  assign sum_o = add_sum;
  assign acc_o = acc_q;
  assign vel_o = vel_q;
  assign freq_o = freq_q;
  assign code_rate_o = code_rate_q;

  `SX_ASSERT_STATIC(RateFieldMask, MaxCodeRate == CodeRateW'((64'd1 << RateBits) - 1))
  `SX_ASSERT(SecondOrderAccClear,
             calc_state_i == CalcSum && step_i == 5'd2 && !third_i |-> acc_q == '0)
  `SX_ASSERT(CodeRateInField, calc_state_i == CalcDone |-> code_rate_q <= MaxCodeRate)

endmodule
