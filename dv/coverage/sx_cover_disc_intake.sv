// Cover point of an interval lost to full entries

`include "sx_assert.svh"

module sx_cover_disc_intake (
    input logic clk_i,
    input logic rst_ni,
    input logic lost_valid_o
);

`ifdef SX_ASSERTIONS_ON
  `SX_COVER(IntervalLost, lost_valid_o)
`endif

endmodule

bind sx_disc_intake sx_cover_disc_intake u_cover_disc_intake (.*);
