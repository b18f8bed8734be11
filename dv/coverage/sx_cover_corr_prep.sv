// Cover point of a block that the ring overwrote before its visit

`include "sx_assert.svh"

module sx_cover_corr_prep
  import sx_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    checking,
    input logic                    noop_q,
    input logic                    readable,
    input visit_t                  visit_q,
    input logic   [RingBlocks-1:0] blk_void_i
);

`ifdef SX_ASSERTIONS_ON
  // The ingest did not mark the block void, yet it is gone from the ring
  `SX_COVER(RingOverrun, checking && !noop_q && !readable && !blk_void_i[visit_q.block[$clog2
            (RingBlocks)-1:0]])
`endif

endmodule

bind sx_corr_prep sx_cover_corr_prep u_cover_corr_prep (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .checking  (state_q == PrepCommand),
    .noop_q    (noop_q),
    .readable  (readable),
    .visit_q   (visit_q),
    .blk_void_i(blk_void_i)
);
