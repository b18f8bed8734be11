// Carrier NCO and wipe-off of one search bin. The phase step per decimated
// sample is f * 2^32 / 10.23 MHz, which we get from the frequency in 2^-8 Hz
// with one iterative multiply by round(2^48 / 10.23e6) and a 24-bit shift.

`include "sx_assert.svh"

module sx_search_nco (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               abort_i,
    input  logic               start_i,
    input  logic signed [31:0] freq_i,
    output logic               ready_o,
    input  logic               advance_i,
    input  logic               sample_valid_i,
    input  logic        [ 7:0] sample_i,
    output logic signed [ 7:0] wiped_i_o,
    output logic signed [ 7:0] wiped_q_o
);

  localparam logic [24:0] StepScale = 25'd27514660;

  logic negative_q;
  logic ready_q;
  logic [31:0] step_q;
  logic [15:0] step_high_plus_q;
  logic step_ready_q;
  logic [31:0] phase_q;
  logic [16:0] phase_low;
  logic [15:0] phase_high;
  logic [15:0] phase_high_plus;
  logic [31:0] phase_next;
  logic [4:0] index_q;
  logic [7:0] sample_q;
  logic signed [7:0] wiped_i_q;
  logic signed [7:0] wiped_q_q;
  logic mul_done;
  logic [56:0] product;
  logic [31:0] magnitude;
  logic mul_busy;
  logic unused_product;
  logic signed [3:0] cos_value;
  logic signed [3:0] sin_value;
  logic signed [7:0] sample_i_value;
  logic signed [7:0] sample_q_value;
  logic signed [7:0] cos_wide;
  logic signed [7:0] sin_wide;

  assign magnitude = freq_i[31] ? 32'(-freq_i) : 32'(freq_i);

  sx_search_grid_mul #(
      .AW(25),
      .BW(32)
  ) u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (start_i),
      .multiplicand_i(StepScale),
      .multiplier_i  (magnitude),
      .busy_o        (mul_busy),
      .done_o        (mul_done),
      .product_o     (product)
  );

  // Phase adder
  // The upper half is added both with and without the lower half's carry and
  // then picked by it. The pick is written as and-or logic so that synthesis
  // does not share the two adders behind one operand mux.
  assign phase_low = {1'b0, phase_q[15:0]} + {1'b0, step_q[15:0]};
  assign phase_high = phase_q[31:16] + step_q[31:16];
  assign phase_high_plus = phase_q[31:16] + step_high_plus_q;
  assign phase_next = {
    (phase_high & {16{!phase_low[16]}}) | (phase_high_plus & {16{phase_low[16]}}), phase_low[15:0]
  };

  // Step and phase
  // The step is truncated toward zero, then negated for a negative frequency.
  // The NCO is ready one cycle after the step, once its upper half plus one
  // is in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      negative_q <= 1'b0;
      step_ready_q <= 1'b0;
      ready_q <= 1'b0;
      step_q <= '0;
      step_high_plus_q <= '0;
      phase_q <= '0;
      index_q <= '0;
      sample_q <= '0;
    end else if (abort_i) begin
      step_ready_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (start_i) begin
      negative_q <= freq_i[31];
      step_ready_q <= 1'b0;
      ready_q <= 1'b0;
      phase_q <= '0;
    end else begin
      step_high_plus_q <= step_q[31:16] + 1'b1;
      step_ready_q <= mul_done;
      if (mul_done) begin
        step_q <= negative_q ? -product[55:24] : product[55:24];
      end
      if (step_ready_q) begin
        ready_q <= 1'b1;
      end
      if (advance_i && sample_valid_i) begin
        index_q  <= phase_q[31:27];
        sample_q <= sample_i;
        phase_q  <= phase_next;
      end
    end
  end

  // Carrier table
  // Entry k is 7 cos and 7 sin of 2 pi (k + 0.5) / 32, rounded, as in the
  // tracking engine.
  always_comb begin
    unique case (index_q)
      5'd0: {cos_value, sin_value} = {4'sd7, 4'sd1};
      5'd1: {cos_value, sin_value} = {4'sd7, 4'sd2};
      5'd2: {cos_value, sin_value} = {4'sd6, 4'sd3};
      5'd3: {cos_value, sin_value} = {4'sd5, 4'sd4};
      5'd4: {cos_value, sin_value} = {4'sd4, 4'sd5};
      5'd5: {cos_value, sin_value} = {4'sd3, 4'sd6};
      5'd6: {cos_value, sin_value} = {4'sd2, 4'sd7};
      5'd7: {cos_value, sin_value} = {4'sd1, 4'sd7};
      5'd8: {cos_value, sin_value} = {-4'sd1, 4'sd7};
      5'd9: {cos_value, sin_value} = {-4'sd2, 4'sd7};
      5'd10: {cos_value, sin_value} = {-4'sd3, 4'sd6};
      5'd11: {cos_value, sin_value} = {-4'sd4, 4'sd5};
      5'd12: {cos_value, sin_value} = {-4'sd5, 4'sd4};
      5'd13: {cos_value, sin_value} = {-4'sd6, 4'sd3};
      5'd14: {cos_value, sin_value} = {-4'sd7, 4'sd2};
      5'd15: {cos_value, sin_value} = {-4'sd7, 4'sd1};
      5'd16: {cos_value, sin_value} = {-4'sd7, -4'sd1};
      5'd17: {cos_value, sin_value} = {-4'sd7, -4'sd2};
      5'd18: {cos_value, sin_value} = {-4'sd6, -4'sd3};
      5'd19: {cos_value, sin_value} = {-4'sd5, -4'sd4};
      5'd20: {cos_value, sin_value} = {-4'sd4, -4'sd5};
      5'd21: {cos_value, sin_value} = {-4'sd3, -4'sd6};
      5'd22: {cos_value, sin_value} = {-4'sd2, -4'sd7};
      5'd23: {cos_value, sin_value} = {-4'sd1, -4'sd7};
      5'd24: {cos_value, sin_value} = {4'sd1, -4'sd7};
      5'd25: {cos_value, sin_value} = {4'sd2, -4'sd7};
      5'd26: {cos_value, sin_value} = {4'sd3, -4'sd6};
      5'd27: {cos_value, sin_value} = {4'sd4, -4'sd5};
      5'd28: {cos_value, sin_value} = {4'sd5, -4'sd4};
      5'd29: {cos_value, sin_value} = {4'sd6, -4'sd3};
      5'd30: {cos_value, sin_value} = {4'sd7, -4'sd2};
      default: {cos_value, sin_value} = {4'sd7, -4'sd1};
    endcase
  end

  // Wipe-off
  // Every operand is widened first, so the products are 8-bit signed.
  assign sample_i_value = 8'(signed'(sample_q[3:0]));
  assign sample_q_value = 8'(signed'(sample_q[7:4]));
  assign cos_wide = 8'(cos_value);
  assign sin_wide = 8'(sin_value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wiped_i_q <= '0;
      wiped_q_q <= '0;
    end else if (advance_i) begin
      wiped_i_q <= sample_i_value * cos_wide + sample_q_value * sin_wide;
      wiped_q_q <= sample_q_value * cos_wide - sample_i_value * sin_wide;
    end
  end

  assign unused_product = ^{mul_busy, product[56], product[23:0]};
  assign ready_o = ready_q;
  assign wiped_i_o = wiped_i_q;
  assign wiped_q_o = wiped_q_q;

  `SX_ASSERT(AdvanceWhenReady, advance_i && sample_valid_i |-> ready_q)
  `SX_ASSERT(StepPlusOne, ready_q |-> step_high_plus_q == step_q[31:16] + 1'b1)

endmodule
