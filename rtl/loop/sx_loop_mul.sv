// Shared unsigned 48 x 32 multiplier of the loop engine, three stages of
// 16 x 16 partial products, two row sums and one final add. A tag travels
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

  localparam int unsigned Part = 16;
  localparam int unsigned RowW = MulAW + Part;

  logic [2:0][1:0][2*Part-1:0] partial_q;
  logic [1:0][RowW-1:0] row_q;
  logic [MulPW-1:0] product_q;
  logic [2:0] valid_q;
  logic [2:0][TagW-1:0] tag_q;

  // Valid and tag pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      tag_q   <= {tag_q[1:0], tag_i};
    end
  end

  // Partial products
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 2; j++) begin
        partial_q[i][j] <= a_i[i*Part+:Part] * b_i[j*Part+:Part];
      end
    end
  end

  // Row sums, one per half of b
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 2; j++) begin
      row_q[j] <= RowW'(partial_q[0][j]) + (RowW'(partial_q[1][j]) << Part) +
          (RowW'(partial_q[2][j]) << (2 * Part));
    end
  end

  // Final add
  always_ff @(posedge clk_i) begin
    product_q <= MulPW'(row_q[0]) + (MulPW'(row_q[1]) << Part);
  end

  assign valid_o   = valid_q[2];
  assign product_o = product_q;
  assign tag_o     = tag_q[2];

  `SX_ASSERT_KNOWN(ValidKnown, valid_o)
  `SX_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i, tag_i}))

endmodule
