// Iterative unsigned divider, one quotient bit per cycle. It takes one request
// at a time and answers QuotW + 1 cycles after the cycle that accepts it. A
// zero divisor, or a quotient that does not fit QuotW bits, gives all ones.

`include "sx_assert.svh"

module sx_div #(
    parameter  int unsigned NumW   = 48,
    parameter  int unsigned DenW   = 32,
    parameter  int unsigned QuotW  = 32,
    localparam int unsigned HighW  = NumW - QuotW,
    localparam int unsigned CountW = $clog2(QuotW + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            req_valid_i,
    output logic            req_ready_o,
    input  logic [NumW-1:0] req_num_i,
    input  logic [DenW-1:0] req_den_i,

    output logic             rsp_valid_o,
    output logic [QuotW-1:0] rsp_quot_o
);

  `SX_ASSERT_STATIC(NumeratorWider, NumW > QuotW)
  `SX_ASSERT_STATIC(HighPartFitsDivisor, HighW <= DenW)

  logic busy_q;
  logic ready_q;
  logic overflow_q;
  logic [CountW-1:0] count_q;
  logic [DenW-1:0] den_q;
  logic [DenW-1:0] rem_q;
  logic [QuotW-1:0] quot_q;
  logic rsp_valid_q;
  logic accept;
  logic last_step;

  assign accept    = req_valid_i && ready_q;
  assign last_step = busy_q && count_q == CountW'(QuotW - 1);

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      ready_q     <= 1'b0;
      count_q     <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= last_step;
      if (accept) begin
        busy_q  <= 1'b1;
        ready_q <= 1'b0;
        count_q <= '0;
      end else if (last_step) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
      end else begin
        ready_q <= 1'b1;
      end
    end
  end

  // One restoring step: the remainder stays below the divisor, so the trial
  // value has one bit more than the divisor and never overflows.
  logic [DenW:0] trial;
  logic [DenW:0] trial_diff;
  logic quot_bit;

  assign trial      = {rem_q, quot_q[QuotW-1]};
  assign trial_diff = trial - {1'b0, den_q};
  assign quot_bit   = !trial_diff[DenW];

  // The overflow test waits for the first step, where the operands come from
  // flops, because the request arrives late from the other unit.
  always_ff @(posedge clk_i) begin
    if (busy_q && count_q == '0) begin
      overflow_q <= rem_q >= den_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      den_q  <= req_den_i;
      rem_q  <= DenW'(req_num_i[NumW-1-:HighW]);
      quot_q <= req_num_i[QuotW-1:0];
    end else if (busy_q) begin
      rem_q  <= quot_bit ? trial_diff[DenW-1:0] : trial[DenW-1:0];
      quot_q <= {quot_q[QuotW-2:0], quot_bit};
    end
  end

  assign req_ready_o = ready_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_quot_o  = overflow_q ? '1 : quot_q;

  `SX_ASSERT_KNOWN(ReadyKnown, req_ready_o)
  `SX_ASSERT_KNOWN(ResponseKnown, rsp_valid_o)
  `SX_ASSERT(NoAcceptWhileBusy, busy_q |-> !ready_q)
  `SX_ASSERT(RemainderBelowDivisor, busy_q && count_q != '0 && !overflow_q |-> rem_q < den_q)
  `SX_ASSERT(AnswerAfterQuotW, accept |-> ##(QuotW+1) rsp_valid_o)
  `SX_ASSERT(RequestKnown, req_valid_i && req_ready_o |-> !$isunknown({req_num_i, req_den_i}))

endmodule
