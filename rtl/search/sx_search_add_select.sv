// Carry-select adder for the search engine's wide adds. The low block ripples,
// and every higher block forms its sum with and without a carry in and takes
// the one its carry in selects. The two sums are picked by AND-OR rather than
// a mux, to keep synthesis from merging them back into one adder.

`include "sx_assert.svh"

module sx_search_add_select
  import sx_search_pkg::*;
#(
    parameter int unsigned Width  = DeficitW,
    parameter int unsigned BlockW = 12
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Blocks = (Width + BlockW - 1) / BlockW;
  localparam int unsigned PadW = Blocks * BlockW;

  logic [PadW-1:0] a;
  logic [PadW-1:0] b;
  logic [Blocks:0] carry;
  logic [PadW-1:0] sum;

  assign a = PadW'(a_i);
  assign b = PadW'(b_i);
  assign carry[0] = carry_i;

  // Low block
  assign {carry[1], sum[BlockW-1:0]} = (BlockW + 1)'(a[BlockW-1:0]) +
      (BlockW + 1)'(b[BlockW-1:0]) + (BlockW + 1)'(carry_i);

  // Higher blocks, both carries in
  for (genvar block = 1; block < Blocks; block++) begin : gen_block
    (* keep *)logic [BlockW:0] without_carry;
    (* keep *)logic [BlockW:0] with_carry;

    assign without_carry = (BlockW + 1)'(a[block*BlockW+:BlockW]) +
        (BlockW + 1)'(b[block*BlockW+:BlockW]);
    assign with_carry = (BlockW + 1)'(a[block*BlockW+:BlockW]) +
        (BlockW + 1)'(b[block*BlockW+:BlockW]) + (BlockW + 1)'(1);
    assign {carry[block+1], sum[block*BlockW+:BlockW]} =
        without_carry & {(BlockW + 1){!carry[block]}} | with_carry & {(BlockW + 1){carry[block]}};
  end

  assign sum_o = sum[Width-1:0];

  logic unused_bits;
  assign unused_bits = ^{carry[Blocks], sum};

  `SX_ASSERT_STATIC(BlocksCoverWidth, PadW >= Width && PadW < Width + BlockW)

endmodule
