// Cover points of the engine's epoch split and dumps

`include "sx_assert.svh"

module sx_cover_corr
  import sx_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input prep_t                    slot_q        [2],
    input logic                     wipe_valid,
    input logic                     wipe_slot,
    input logic                     wipe_first,
    input logic                     wipe_compute,
    input logic  [LanesPerWord-1:0] wipe_new_epoch,
    input logic                     done_valid,
    input logic                     done_slot,
    input logic                     close,
    input logic                     dump_valid_o,
    input dump_t                    dump_o
);

`ifdef SX_ASSERTIONS_ON
  // Lane 0 alone closes the epoch, so its last sample is the block's first
  localparam logic [LanesPerWord-1:0] FirstSampleOnly = ~LanesPerWord'(1);

  logic compute_token;
  logic full_rate;
  logic [1:0] inside_q;

  assign compute_token = wipe_valid && wipe_compute;
  assign full_rate = !slot_q[wipe_slot].decim;

  // A boundary inside the visit, per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
    end else if (compute_token) begin
      inside_q[wipe_slot] <= (inside_q[wipe_slot] && !wipe_first) || wipe_new_epoch != '0;
    end
  end

  // An epoch that takes every sample of the visit closes on its last sample
  logic whole_visit;
  assign whole_visit = done_valid && slot_q[done_slot].mode == VisitCompute &&
      !slot_q[done_slot].decim && !inside_q[done_slot] && close;

  `SX_COVER(EpochEndsOnFirstSample,
            compute_token && wipe_first && full_rate && wipe_new_epoch == FirstSampleOnly)
  `SX_COVER(EpochEndsOnLastSample, whole_visit)
  `SX_COVER(DumpSaturated, dump_valid_o && dump_o.saturated)
  `SX_COVER(DumpAfterSpan, dump_valid_o && dump_o.span && dump_o.invalid)
`endif

endmodule

bind sx_corr sx_cover_corr u_cover_corr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot_q        (slot_q),
    .wipe_valid    (wipe_valid),
    .wipe_slot     (wipe_slot),
    .wipe_first    (wipe_first),
    .wipe_compute  (wipe_compute),
    .wipe_new_epoch(wipe_new_epoch),
    .done_valid    (done_valid),
    .done_slot     (done_slot),
    .close         (u_wb.close),
    .dump_valid_o  (dump_valid_o),
    .dump_o        (dump_o)
);
