// Iterative unsigned shift-add multiplier, one multiplier bit per cycle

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
  logic [AW-1:0] high_q;
  logic [BW-1:0] low_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic done_q;
  logic [AW:0] sum;

  assign sum = {1'b0, high_q} + (low_q[0] ? {1'b0, multiplicand_q} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplicand_q <= '0;
      high_q <= '0;
      low_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i) begin
        multiplicand_q <= multiplicand_i;
        high_q <= '0;
        low_q <= multiplier_i;
        count_q <= CountW'(BW);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        high_q  <= sum[AW:1];
        low_q   <= {sum[0], low_q[BW-1:1]};
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign product_o = {high_q, low_q};

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT(DoneAfterBusy, done_q |-> !busy_q)

endmodule
