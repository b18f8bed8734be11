// Ordering checker for sx_fifo: one watched push must pop next in line, once
//
// We count pushes and pops since the last flush and remember the data of the
// push whose number equals watch_i. When the pop with that number happens its
// data must match, so a lost, duplicated or reordered entry fails. The same
// checker runs in simulation (concurrent assertions) and in the proof
// (immediate assertions under FORMAL).

`include "sx_assert.svh"

module sx_fifo_order_check #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned CountW = 8,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [CountW-1:0] watch_i,
    input logic              flush_i,
    input logic              in_valid_i,
    input logic              in_ready_i,
    input logic [ Width-1:0] in_data_i,
    input logic              out_valid_i,
    input logic              out_ready_i,
    input logic [ Width-1:0] out_data_i,
    input logic [LevelW-1:0] count_i
);

  logic push;
  logic pop;
  logic [CountW-1:0] pushed_q;
  logic [CountW-1:0] popped_q;
  logic held_q;
  logic [Width-1:0] watched_q;
  logic watch_push;
  logic watch_pop;
  logic [CountW-1:0] level;

  assign push = in_valid_i && in_ready_i;
  assign pop = out_valid_i && out_ready_i;
  assign watch_push = push && !flush_i && pushed_q == watch_i;
  assign watch_pop = pop && held_q && popped_q == watch_i;
  assign level = pushed_q - popped_q;

  // Push and pop numbers since the last flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q <= 1'b0;
      watched_q <= '0;
    end else if (flush_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= 1'b0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end
      if (watch_push) begin
        held_q <= 1'b1;
        watched_q <= in_data_i;
      end else if (watch_pop) begin
        held_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  // The counters never wrap inside the proof depth
  always_comb begin
    assume (pushed_q != '1);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!watch_pop || out_data_i == watched_q);
      assert (CountW'(count_i) == level);
      assert (!pop || pushed_q != popped_q);
      assert (!push || level != CountW'(Depth));
      assert (level <= CountW'(Depth));
      assert (popped_q <= pushed_q);
      assert (held_q == (watch_i - popped_q < level));
    end
  end
`else
  `SX_ASSERT(WatchedEntryInOrder, watch_pop |-> out_data_i == watched_q)
  `SX_ASSERT(LevelMatchesCount, CountW'(count_i) == level)
  `SX_ASSERT(NoPopBeyondPushes, pop |-> pushed_q != popped_q)
  `SX_ASSERT(NoPushBeyondDepth, push |-> level != CountW'(Depth))
`endif

endmodule
