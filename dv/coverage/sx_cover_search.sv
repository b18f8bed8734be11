// Cover points of search cancels, refusals and hand-over outcomes

`include "sx_assert.svh"

module sx_cover_search
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cancel_run,
    input logic        in_fine,
    input logic        in_handover,
    input logic        drop_valid,
    input logic        drop_take,
    input logic        finish,
    input search_rec_t record,
    input logic        rsp_valid_o,
    input srch_rsp_t   rsp_o
);

`ifdef SX_ASSERTIONS_ON
  `SX_COVER(CancelQueuedJob, drop_valid && drop_take)
  `SX_COVER(CancelInFineFrequency, cancel_run && in_fine)
  `SX_COVER(CancelInHandover, cancel_run && in_handover)
  `SX_COVER(ResultCancelled, finish && record.cancelled)
  `SX_COVER(HandoverRefused, finish && record.attempted && record.outcome != AdmitAccepted)
  `SX_COVER(QueueFull, rsp_valid_o && rsp_o.status == JobQueueFull)
`endif

endmodule

bind sx_search sx_cover_search u_cover_search (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cancel_run (cancel_run),
    .in_fine    (state_q == RunFine),
    .in_handover(state_q == RunHandover),
    .drop_valid (drop_valid),
    .drop_take  (drop_take),
    .finish     (finish),
    .record     (record),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp_o)
);
