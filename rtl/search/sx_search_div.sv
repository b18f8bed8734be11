// Iterative unsigned restoring divider, one numerator bit per cycle, with the
// request and response ports of the shared divider. A zero divisor or a
// quotient past QuotW bits gives all ones.

`include "sx_assert.svh"

module sx_search_div #(
    parameter int unsigned NumW  = 48,
    parameter int unsigned DenW  = 32,
    parameter int unsigned QuotW = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  logic [ NumW-1:0] req_num_i,
    input  logic [ DenW-1:0] req_den_i,
    output logic             rsp_valid_o,
    output logic [QuotW-1:0] rsp_quot_o
);

  localparam int unsigned CountW = $clog2(NumW + 1);

  logic [DenW-1:0] den_q;
  logic [DenW:0] rem_q;
  logic [NumW-1:0] quot_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic rsp_valid_q;
  logic accept;
  logic [DenW+1:0] shifted;
  logic [DenW+1:0] trial;

  assign accept  = req_valid_i && !busy_q;

  // Restoring step
  assign shifted = {rem_q, quot_q[NumW-1]};
  assign trial   = shifted - {2'b00, den_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      den_q <= '0;
      rem_q <= '0;
      quot_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (accept) begin
        den_q   <= req_den_i;
        rem_q   <= '0;
        quot_q  <= req_num_i;
        count_q <= CountW'(NumW);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        if (!trial[DenW+1]) begin
          rem_q  <= trial[DenW:0];
          quot_q <= {quot_q[NumW-2:0], 1'b1};
        end else begin
          rem_q  <= shifted[DenW:0];
          quot_q <= {quot_q[NumW-2:0], 1'b0};
        end
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          rsp_valid_q <= 1'b1;
        end
      end
    end
  end

  // Saturation
  always_comb begin
    if (den_q == '0 || quot_q[NumW-1:QuotW] != '0) begin
      rsp_quot_o = '1;
    end else begin
      rsp_quot_o = quot_q[QuotW-1:0];
    end
  end

  assign req_ready_o = !busy_q;
  assign rsp_valid_o = rsp_valid_q;

  `SX_ASSERT(AnswerAfterNumW, accept |-> ##(NumW+1) rsp_valid_o)
  `SX_ASSERT(RemainderBelowDivisor, busy_q && den_q != '0 |-> rem_q < {1'b0, den_q})
  `SX_ASSERT_KNOWN(ResponseKnown, rsp_valid_o)

endmodule
