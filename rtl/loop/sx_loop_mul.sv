// Shared unsigned 48 x 32 multiplier of the loop engine. The operands are
// registered first, then we form twelve 16 x 8 partial products, compress them
// to a sum and a carry vector, and add those in three chunks with both carry-in
// values, so the product is a carry select on the last registers. A tag travels
// with each product.

`include "sx_assert.svh"

module sx_loop_mul
  import sx_loop_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [MulAW-1:0] a_i,
    input  logic [MulBW-1:0] b_i,
    input  logic [ TagW-1:0] tag_i,
    output logic             valid_o,
    output logic [MulPW-1:0] product_o,
    output logic [ TagW-1:0] tag_o
);

  localparam int unsigned PartA = 16;
  localparam int unsigned PartB = 8;
  localparam int unsigned RowsA = MulAW / PartA;
  localparam int unsigned RowsB = MulBW / PartB;
  localparam int unsigned PartW = PartA + PartB;
  localparam int unsigned Stages = 4;

  // Chunks of the final add
  localparam int unsigned LowW = 27;
  localparam int unsigned MidW = 27;
  localparam int unsigned HighW = MulPW - LowW - MidW;

  typedef struct packed {
    logic [MulPW-1:0] sum_bits;
    logic [MulPW-1:0] carry_bits;
  } csa_t;

  logic [MulAW-1:0] a_q;
  logic [MulBW-1:0] b_q;
  logic [RowsA-1:0][RowsB-1:0][PartW-1:0] partial_q;
  csa_t reduced;
  csa_t reduced_q;
  logic [LowW:0] low_q;
  logic [MidW:0] mid_q;
  logic [MidW:0] mid_inc_q;
  logic [HighW-1:0] high_q;
  logic [HighW-1:0] high_inc_q;
  logic [MidW:0] mid;
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][TagW-1:0] tag_q;

  // Three to two compressor
  function automatic csa_t compress(logic [MulPW-1:0] x, logic [MulPW-1:0] y, logic [MulPW-1:0] z);
    csa_t out;
    out.sum_bits   = x ^ y ^ z;
    out.carry_bits = ((x & y) | (x & z) | (y & z)) << 1;
    return out;
  endfunction

  // Valid and tag pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      tag_q   <= {tag_q[Stages-2:0], tag_i};
    end
  end

  // Operands
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // Partial products
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RowsA; i++) begin
      for (int j = 0; j < RowsB; j++) begin
        partial_q[i][j] <= a_q[i*PartA+:PartA] * b_q[j*PartB+:PartB];
      end
    end
  end

  // Carry-save reduction, twelve vectors to two in five levels. The vectors
  // are taken modulo 2^80, which is exact because the product fits.
  always_comb begin
    logic [MulPW-1:0] terms[RowsA*RowsB];
    csa_t level1[4];
    csa_t level2[2];
    csa_t level3[2];
    csa_t level4;

    for (int i = 0; i < RowsA; i++) begin
      for (int j = 0; j < RowsB; j++) begin
        terms[i*RowsB+j] = MulPW'(partial_q[i][j]) << (i * PartA + j * PartB);
      end
    end

    for (int k = 0; k < 4; k++) begin
      level1[k] = compress(terms[3*k], terms[3*k+1], terms[3*k+2]);
    end
    level2[0] = compress(level1[0].sum_bits, level1[0].carry_bits, level1[1].sum_bits);
    level2[1] = compress(level1[1].carry_bits, level1[2].sum_bits, level1[2].carry_bits);
    level3[0] = compress(level2[0].sum_bits, level2[0].carry_bits, level2[1].sum_bits);
    level3[1] = compress(level2[1].carry_bits, level1[3].sum_bits, level1[3].carry_bits);
    level4 = compress(level3[0].sum_bits, level3[0].carry_bits, level3[1].sum_bits);
    reduced = compress(level4.sum_bits, level4.carry_bits, level3[1].carry_bits);
  end

  always_ff @(posedge clk_i) begin
    reduced_q <= reduced;
  end

  // Chunk sums for a carry-in of zero and of one, the carry entering below
  // the LSB
  always_ff @(posedge clk_i) begin
    // verilator lint_off UNUSEDSIGNAL
    logic [MidW+1:0] mid_inc;
    logic [ HighW:0] high_inc;
    // verilator lint_on UNUSEDSIGNAL
    low_q <= {1'b0, reduced_q.sum_bits[LowW-1:0]} + {1'b0, reduced_q.carry_bits[LowW-1:0]};
    mid_q <= {1'b0, reduced_q.sum_bits[LowW+:MidW]} + {1'b0, reduced_q.carry_bits[LowW+:MidW]};
    mid_inc = {1'b0, reduced_q.sum_bits[LowW+:MidW], 1'b1} +
        {1'b0, reduced_q.carry_bits[LowW+:MidW], 1'b1};
    mid_inc_q <= mid_inc[MidW+1:1];
    high_q <= reduced_q.sum_bits[MulPW-1-:HighW] + reduced_q.carry_bits[MulPW-1-:HighW];
    high_inc = {reduced_q.sum_bits[MulPW-1-:HighW], 1'b1} +
        {reduced_q.carry_bits[MulPW-1-:HighW], 1'b1};
    high_inc_q <= high_inc[HighW:1];
  end

  // Carry select
  assign mid = low_q[LowW] ? mid_inc_q : mid_q;
  assign product_o = {mid[MidW] ? high_inc_q : high_q, mid[MidW-1:0], low_q[LowW-1:0]};
  assign valid_o = valid_q[Stages-1];
  assign tag_o = tag_q[Stages-1];

  `SX_ASSERT_STATIC(WidthsSplit, MulAW % PartA == 0 && MulBW % PartB == 0 && HighW > 0)
  `SX_ASSERT_KNOWN(ValidKnown, valid_o)
  `SX_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i, tag_i}))

endmodule
