// Carry-select adder for the lanes' running phase and code fraction.
// Synthesis maps a plain add to a ripple chain, which at 32 and 38 bits does
// not fit a cycle behind the lane registers, so the upper part is formed for
// both carries while the lower part is added. The plus one is built bit by
// bit, because synthesis would otherwise fold it back into the select.

`include "sx_assert.svh"

module sx_corr_add #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned LowW  = (Width + 4) / 2,
    localparam int unsigned HighW = Width - LowW
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  `SX_ASSERT_STATIC(SplitInRange, LowW >= 1 && LowW < Width)

  logic [LowW:0] low;
  logic [HighW-1:0] high;
  logic [HighW-1:0] high_carry;

  assign low  = {1'b0, a_i[LowW-1:0]} + {1'b0, b_i[LowW-1:0]};
  assign high = a_i[Width-1:LowW] + b_i[Width-1:LowW];

  // Upper part plus one
  always_comb begin
    logic ones_below;

    ones_below = 1'b1;
    for (int unsigned position = 0; position < HighW; position++) begin
      high_carry[position] = high[position] ^ ones_below;
      ones_below = ones_below && high[position];
    end
  end

  assign sum_o = {low[LowW] ? high_carry : high, low[LowW-1:0]};

endmodule
