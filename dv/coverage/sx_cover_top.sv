// Cover points of a gap under traffic and of each reset alone

`include "sx_assert.svh"

module sx_cover_top
  import sx_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            fe_clk_i,
    input logic                            fe_rst_ni,
    input logic                            fe_valid_i,
    input logic          [NumChannels-1:0] enabled,
    input logic                            evt_valid,
    input ingest_event_t                   evt
);

`ifdef SX_ASSERTIONS_ON
  logic tracking;
  assign tracking = |enabled;

  `SX_COVER(GapWhileTracking, evt_valid && evt.kind == EvtGap && tracking)

  // Each reset falls alone while samples flow and channels are enabled
  logic tracking_fe_q;
  always_ff @(posedge fe_clk_i) begin
    tracking_fe_q <= tracking && rst_ni;
  end

  `SX_COVER_CLK(CoreResetAlone, fe_valid_i && tracking_fe_q && !rst_ni && $past(rst_ni), fe_clk_i,
                fe_rst_ni)
  `SX_COVER(FrontEndResetAlone, tracking && fe_rst_ni == 1'b0 && $past(fe_rst_ni))
`endif

endmodule

bind sx_top sx_cover_top u_cover_top (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fe_clk_i  (fe_clk_i),
    .fe_rst_ni (fe_rst_ni),
    .fe_valid_i(fe_valid_i),
    .enabled   (enabled),
    .evt_valid (evt_valid),
    .evt       (evt)
);
