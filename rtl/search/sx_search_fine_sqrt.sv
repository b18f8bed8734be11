// Iterative integer square root, one root bit per cycle, rounded down

`include "sx_assert.svh"

module sx_search_fine_sqrt #(
    parameter  int unsigned RootW = 19,
    localparam int unsigned RadW  = 2 * RootW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             abort_i,
    input  logic [ RadW-1:0] rad_i,
    output logic             done_o,
    output logic [RootW-1:0] root_o
);

  localparam int unsigned CountW = $clog2(RootW + 1);

  logic busy_q;
  logic done_q;
  logic [CountW-1:0] count_q;
  logic [RadW-1:0] rad_q;
  logic [RootW+1:0] rem_q;
  logic [RootW-1:0] root_q;
  logic [RootW+3:0] shifted;
  logic [RootW+3:0] trial;
  logic [RootW+4:0] diff;
  logic fits;

  assign shifted = {rem_q, rad_q[RadW-1-:2]};
  assign trial   = {2'b00, root_q, 2'b01};
  assign diff    = {1'b0, shifted} - {1'b0, trial};
  assign fits    = !diff[RootW+4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
      rad_q   <= '0;
      rem_q   <= '0;
      root_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(RootW);
        rad_q   <= rad_i;
        rem_q   <= '0;
        root_q  <= '0;
      end else if (busy_q) begin
        rad_q   <= {rad_q[RadW-3:0], 2'b00};
        rem_q   <= fits ? diff[RootW+1:0] : shifted[RootW+1:0];
        root_q  <= {root_q[RootW-2:0], fits};
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign root_o = root_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
