// Cover points of a cancel during the fine-frequency transform

`include "sx_assert.svh"

module sx_cover_search_fft (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,
    input logic in_butterflies,
    input logic in_scan
);

`ifdef SX_ASSERTIONS_ON
  `SX_COVER(CancelInFftStages, abort_i && in_butterflies)
  `SX_COVER(CancelInFftScan, abort_i && in_scan)
`endif

endmodule

bind sx_search_fft sx_cover_search_fft u_cover_search_fft (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .in_butterflies(state_q == FftStage || state_q == FftDrain),
    .in_scan       (state_q == FftScan || state_q == FftSides)
);
