// Iterative unsigned shift-and-add multiplier, one multiplier bit every two
// cycles. The add of each bit is split in halves, the low half and its carry
// in the first cycle and the high half in the second, to keep each cycle to one
// short carry chain.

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
  localparam int unsigned LowW = AW / 2;
  localparam int unsigned HighW = AW - LowW;

  logic busy_q;
  logic done_q;
  logic second_q;
  logic [CountW-1:0] count_q;
  logic [AW-1:0] a_q;
  logic [AW+BW-1:0] product_q;
  logic [LowW:0] low_q;
  logic [LowW:0] low;
  logic [HighW:0] high;
  logic [AW:0] upper;

  // Halves of the add
  assign low = {1'b0, product_q[BW+:LowW]} + (product_q[0] ? {1'b0, a_q[LowW-1:0]} : '0);
  assign high = {1'b0, product_q[AW+BW-1-:HighW]} + (product_q[0] ? {1'b0, a_q[AW-1-:HighW]} : '0) +
      (HighW + 1)'(low_q[LowW]);
  assign upper = {high, low_q[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      second_q  <= 1'b0;
      count_q   <= '0;
      a_q       <= '0;
      product_q <= '0;
      low_q     <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i && !busy_q) begin
        busy_q    <= 1'b1;
        second_q  <= 1'b0;
        count_q   <= CountW'(BW);
        a_q       <= a_i;
        product_q <= {{AW{1'b0}}, b_i};
      end else if (busy_q) begin
        second_q <= !second_q;
        if (!second_q) begin
          low_q <= low;
        end else begin
          product_q <= {upper, product_q[BW-1:1]};
          count_q   <= count_q - 1'b1;
          if (count_q == CountW'(1)) begin
            busy_q <= 1'b0;
            done_q <= 1'b1;
          end
        end
      end
    end
  end

  assign done_o    = done_q;
  assign product_o = product_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
