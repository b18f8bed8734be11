// Cover points of the ingest's events

`include "sx_assert.svh"

module sx_cover_ingest
  import sx_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          evt_valid_o,
    input ingest_event_t evt_o
);

`ifdef SX_ASSERTIONS_ON
  `SX_COVER(OverflowGap, evt_valid_o && evt_o.kind == EvtGap)
  `SX_COVER(FrontEndRestart, evt_valid_o && evt_o.kind == EvtFeRestart)
  `SX_COVER(TimeBaseBreak, evt_valid_o && evt_o.kind == EvtBreak)
`endif

endmodule

bind sx_ingest sx_cover_ingest u_cover_ingest (.*);
