// C/N0 estimate of the loop update. We add |I| and I^2 + Q^2 of the prompt
// into the channel's sums at every update, and at the end of each period we
// normalize them, divide the signal power by the noise power on the shared
// divider and turn the ratio into dB-Hz through two base-2 logarithms. The
// squares and the dB scaling are steps on the multiplier of sx_loop_calc.

`include "sx_assert.svh"

module sx_loop_cn0
  import sx_pkg::*;
  import sx_loop_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  calc_state_e                calc_state_i,
    input  logic        [         4:0] step_i,
    input  logic        [ SumAbsW-1:0] s1_i,
    input  logic        [  SumSqW-1:0] s2_i,
    input  logic        [    Cn0W-1:0] cn0_i,
    input  logic                       cn0_valid_i,
    input  logic        [    CohW-1:0] prompt_mag_i,
    input  logic signed [  IntegW-1:0] value_i        [NumValues],
    input  logic signed [  IntegW-1:0] sum_i,
    output logic        [ SumAbsW-1:0] s1_o,
    output logic        [  SumSqW-1:0] s2_o,
    output logic signed [        15:0] log_diff_o,
    output logic        [    Cn0W-1:0] cn0_o,
    output logic                       cn0_valid_o,
    // shared divider
    output logic                       div_req_valid_o,
    input  logic                       div_req_ready_i,
    output div_req_t                   div_req_o,
    input  logic                       div_rsp_valid_i,
    input  logic        [DivQuotW-1:0] div_rsp_quot_i
);

  logic [SumAbsW-1:0] s1_q;
  logic [SumSqW-1:0] s2_q;
  logic s2_carry_q;
  logic [3:0] norm_shift_q;
  logic [MulAW-1:0] num_q;
  logic [DivDenW-1:0] den_q;
  logic signed [IntegW-1:0] diff_q;
  logic diff_borrow_q;
  logic [DivQuotW-1:0] quot_q;
  logic [14:0] log_quot;
  logic [14:0] log_chips;
  logic [14:0] log_quot_q;
  logic [14:0] log_chips_q;
  logic signed [15:0] log_diff_q;
  logic [Cn0W-1:0] cn0_q;
  logic cn0_valid_q;

  // Number of significant bits
  function automatic logic [6:0] bit_length(logic [63:0] x);
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (x[i]) begin
        length = 7'(i + 1);
      end
    end
    return length;
  endfunction

  // Sums, the 64-bit one in halves
  always_ff @(posedge clk_i) begin
    if (calc_state_i == CalcSum) begin
      unique case (step_i)
        5'd0: begin
          s1_q <= s1_i + SumAbsW'(prompt_mag_i);
          {s2_carry_q, s2_q[HalfW-1:0]} <= {1'b0, s2_i[HalfW-1:0]} +
              {1'b0, value_i[VSqI][HalfW-1:0]};
        end
        5'd1: begin
          s2_q[SumSqW-1:HalfW] <=
              add_high(s2_i[SumSqW-1:HalfW], value_i[VSqI][IntegW-1:HalfW], s2_carry_q);
        end
        5'd2: begin
          {s2_carry_q, s2_q[HalfW-1:0]} <= {1'b0, s2_q[HalfW-1:0]} +
              {1'b0, value_i[VSqQ][HalfW-1:0]};
        end
        5'd3: begin
          s2_q[SumSqW-1:HalfW] <=
              add_high(s2_q[SumSqW-1:HalfW], value_i[VSqQ][IntegW-1:HalfW], s2_carry_q);
        end
        default: ;
      endcase
    end else if (calc_state_i == CalcNorm) begin
      logic [6:0] length;
      length = bit_length(s2_q);
      norm_shift_q <= length > 7'd46 ? 4'((length - 7'd45) >> 1) : 4'd0;
    end else if (calc_state_i == CalcNormShift) begin
      s1_q <= s1_q >> norm_shift_q;
      s2_q <= s2_q >> (2 * norm_shift_q);
    end
  end

  // Log of the quotient and of the coherent time in chips
  sx_loop_log u_log_quot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(quot_q),
      .log_o  (log_quot)
  );

  sx_loop_log u_log_chips (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(32'(value_i[VKd][19:0])),
      .log_o  (log_chips)
  );

  // Divider operands: the denominator keeps 16 significant bits, and the
  // quotient has 16 fraction bits
  always_ff @(posedge clk_i) begin
    if (calc_state_i == CalcDiff) begin
      {diff_borrow_q, diff_q[HalfW-1:0]} <= {1'b0, value_i[VPDen][HalfW-1:0]} -
          {1'b0, value_i[VPNum][HalfW-1:0]};
    end
    if (calc_state_i == CalcDiffHigh) begin
      diff_q[IntegW-1:HalfW] <=
          add_high(value_i[VPDen][IntegW-1:HalfW], ~value_i[VPNum][IntegW-1:HalfW], !diff_borrow_q);
    end
    if (calc_state_i == CalcScale) begin
      logic [IntegW-1:0] den;
      logic [6:0] length;
      logic [6:0] shift;
      logic [IntegW-1:0] num;
      den = diff_q < 0 ? '0 : diff_q;
      length = bit_length(den);
      shift = length > 7'd16 ? length - 7'd16 : 7'd0;
      den_q <= DivDenW'(den >> shift);
      num = value_i[VPNum] >> shift;
      num_q <= |num[IntegW-1:MulAW-16] ? {MulAW{1'b1}} : {num[MulAW-17:0], 16'd0};
    end
    if (calc_state_i == CalcDivWait && div_rsp_valid_i) begin
      quot_q <= div_rsp_quot_i;
    end
    if (calc_state_i == CalcLog) begin
      log_quot_q  <= log_quot;
      log_chips_q <= log_chips;
    end
    if (calc_state_i == CalcLogDiff) begin
      log_diff_q <= 16'(log_quot_q) - 16'(log_chips_q);
    end
  end

  // Estimate in 2^-8 dB-Hz
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q <= '0;
      cn0_valid_q <= 1'b0;
    end else if (calc_state_i == CalcDb && step_i == 5'd2) begin
      logic signed [IntegW-1:0] level;
      level = sum_i;
      if (quot_q == '0 || level < 0) begin
        cn0_q <= '0;
      end else if (level > IntegW'({Cn0W{1'b1}})) begin
        cn0_q <= '1;
      end else begin
        cn0_q <= Cn0W'(level);
      end
      cn0_valid_q <= 1'b1;
    end else if (calc_state_i == CalcIdle && start_i) begin
      cn0_q <= cn0_i;
      cn0_valid_q <= cn0_valid_i;
    end
  end

  assign s1_o = s1_q;
  assign s2_o = s2_q;
  assign log_diff_o = log_diff_q;
  assign cn0_o = cn0_q;
  assign cn0_valid_o = cn0_valid_q;

  assign div_req_valid_o = calc_state_i == CalcDivReq;
  assign div_req_o.num = num_q;
  assign div_req_o.den = den_q;

  `SX_ASSERT(DivRspOnlyWhenWaiting, div_rsp_valid_i |-> calc_state_i == CalcDivWait)
  `SX_ASSERT(DivReqHeld, div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable
                         (div_req_o))
  `SX_ASSERT(NormFitsMultiplier, calc_state_i == CalcNormShift |=> s2_q[SumSqW-1:46] == '0)
  `SX_ASSERT(DenominatorWidth, calc_state_i == CalcScale |=> den_q[DivDenW-1:16] == '0)

endmodule
