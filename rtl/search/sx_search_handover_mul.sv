// Iterative unsigned shift-and-add multiplier, one multiplier bit per cycle

`include "sx_assert.svh"

module sx_search_handover_mul #(
    parameter int unsigned AW = 48,
    parameter int unsigned BW = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             abort_i,
    input  logic [   AW-1:0] a_i,
    input  logic [   BW-1:0] b_i,
    output logic             done_o,
    output logic [AW+BW-1:0] product_o
);

  localparam int unsigned CountW = $clog2(BW + 1);

  logic busy_q;
  logic done_q;
  logic [CountW-1:0] count_q;
  logic [AW-1:0] a_q;
  logic [AW+BW-1:0] product_q;
  logic [AW:0] upper;

  assign upper = {1'b0, product_q[AW+BW-1:BW]} + (product_q[0] ? {1'b0, a_q} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      count_q   <= '0;
      a_q       <= '0;
      product_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i && !busy_q) begin
        busy_q    <= 1'b1;
        count_q   <= CountW'(BW);
        a_q       <= a_i;
        product_q <= {{AW{1'b0}}, b_i};
      end else if (busy_q) begin
        product_q <= {upper, product_q[BW-1:1]};
        count_q   <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o    = done_q;
  assign product_o = product_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
