// Cover points of a cancel reaching each stage of the search datapath

`include "sx_assert.svh"

module sx_cover_search_core (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,
    input logic in_capture,
    input logic in_grid,
    input logic in_refine,
    input logic in_fine
);

`ifdef SX_ASSERTIONS_ON
  `SX_COVER(CancelInCapture, cancel_i && in_capture)
  `SX_COVER(CancelInGrid, cancel_i && in_grid)
  `SX_COVER(CancelInRefinement, cancel_i && in_refine)
  `SX_COVER(CancelInFinePass, cancel_i && in_fine)
`endif

endmodule

bind sx_search_core sx_cover_search_core u_cover_search_core (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cancel_i  (cancel_i),
    .in_capture(state_q == StCapture),
    .in_grid   (state_q == StGrid || state_q == StGridDrain || state_q == StThreshold),
    .in_refine (state_q == StRefine || state_q == StRefineDrain || state_q == StQuad),
    .in_fine   (state_q == StFine || state_q == StFineDrain)
);
