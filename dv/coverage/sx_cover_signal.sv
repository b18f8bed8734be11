// Cover points of the correlation shapes tracked in closed loop

`include "sx_assert.svh"

module sx_cover_signal (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] shape_tracked
);

`ifdef SX_ASSERTIONS_ON
  // Shapes in the order of sx_trk_shape_e
  `SX_COVER_CLK(TrackedBpsk, shape_tracked[0], clk, rst_n)
  `SX_COVER_CLK(TrackedBoc, shape_tracked[1], clk, rst_n)
  `SX_COVER_CLK(TrackedCboc, shape_tracked[2], clk, rst_n)
  `SX_COVER_CLK(TrackedTmboc, shape_tracked[3], clk, rst_n)
`endif

endmodule

bind sx_tb_ctl_if sx_cover_signal u_cover_signal (.*);
