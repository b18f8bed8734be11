// Iterative unsigned restoring divider, one quotient bit per cycle. A zero
// divisor or a quotient past 32 bits gives all ones, as the shared divider does.

`include "sx_assert.svh"

module sx_search_div
  import sx_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                abort_i,
    input  logic                start_i,
    input  logic [ DivNumW-1:0] numerator_i,
    input  logic [ DivDenW-1:0] denominator_i,
    output logic                busy_o,
    output logic                done_o,
    output logic [DivQuotW-1:0] quotient_o
);

  localparam int unsigned CountW = $clog2(DivNumW + 1);

  logic [DivDenW-1:0] denominator_q;
  logic [DivDenW:0] remainder_q;
  logic [DivNumW-1:0] quotient_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic done_q;
  logic [DivDenW+1:0] shifted;
  logic [DivDenW+1:0] trial;

  // Restoring step
  assign shifted = {remainder_q, quotient_q[DivNumW-1]};
  assign trial   = shifted - {2'b00, denominator_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      denominator_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i) begin
        denominator_q <= denominator_i;
        remainder_q <= '0;
        quotient_q <= numerator_i;
        count_q <= CountW'(DivNumW);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        if (!trial[DivDenW+1]) begin
          remainder_q <= trial[DivDenW:0];
          quotient_q  <= {quotient_q[DivNumW-2:0], 1'b1};
        end else begin
          remainder_q <= shifted[DivDenW:0];
          quotient_q  <= {quotient_q[DivNumW-2:0], 1'b0};
        end
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Saturation
  always_comb begin
    if (denominator_q == '0 || quotient_q[DivNumW-1:DivQuotW] != '0) begin
      quotient_o = '1;
    end else begin
      quotient_o = quotient_q[DivQuotW-1:0];
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT(RemainderBelowDivisor,
             busy_q |-> remainder_q < {1'b0, denominator_q} || denominator_q == '0)

endmodule
