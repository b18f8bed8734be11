// Iterative unsigned shift-add multiplier, one multiplier bit per cycle and
// one more cycle for the final add

`include "sx_assert.svh"

module sx_search_grid_mul #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 48
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             abort_i,
    input  logic             start_i,
    input  logic [   AW-1:0] multiplicand_i,
    input  logic [   BW-1:0] multiplier_i,
    output logic             busy_o,
    output logic             done_o,
    output logic [AW+BW-1:0] product_o
);

  localparam int unsigned CountW = $clog2(BW + 1);

  logic [AW-1:0] multiplicand_q;
  logic [AW-1:0] sum_q;
  logic [AW-1:0] carry_q;
  logic [AW-1:0] high_q;
  logic [BW-1:0] low_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic resolve_q;
  logic done_q;
  logic [AW-1:0] addend;
  logic [AW-1:0] partial;
  logic [AW-1:0] generated;

  // Carry-save step
  // The high half is kept as a sum and a carry word, so a step is one full
  // adder deep. The two words are added once, in the cycle after the last bit.
  assign addend = low_q[0] ? multiplicand_q : '0;
  assign partial = sum_q ^ carry_q ^ addend;
  assign generated = (sum_q & carry_q) | (sum_q & addend) | (carry_q & addend);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplicand_q <= '0;
      sum_q <= '0;
      carry_q <= '0;
      high_q <= '0;
      low_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      resolve_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      resolve_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i) begin
        multiplicand_q <= multiplicand_i;
        sum_q <= '0;
        carry_q <= '0;
        low_q <= multiplier_i;
        count_q <= CountW'(BW);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        sum_q   <= {1'b0, partial[AW-1:1]};
        carry_q <= generated;
        low_q   <= {partial[0], low_q[BW-1:1]};
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q    <= 1'b0;
          resolve_q <= 1'b1;
        end
      end else if (resolve_q) begin
        high_q <= sum_q + carry_q;
        done_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q || resolve_q;
  assign done_o = done_q;
  assign product_o = {high_q, low_q};

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_o || abort_i)
  `SX_ASSERT(DoneAfterBusy, done_q |-> !busy_o)

endmodule
