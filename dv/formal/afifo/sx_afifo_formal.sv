// Proof harness for sx_afifo with two free clocks and one watched push
//
// Every flop samples on its own clock, and the solver picks the clock edges
// freely in each step, so any ratio and phase of the two clocks is covered.
// Both resets are asserted together in the first two steps and then stay
// released.

module sx_afifo_formal (
    input logic       wr_clk_i,
    input logic       rd_clk_i,
    input logic       wr_rst_ni,
    input logic       rd_rst_ni,
    input logic       wr_valid_i,
    input logic [2:0] wr_data_i,
    input logic       rd_ready_i,
    input logic [4:0] watch_i
);

  localparam int unsigned Width = 3;
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrWidth = $clog2(Depth) + 1;
  localparam int unsigned CountW = 5;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  function automatic ptr_t gray_of(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t bin_of(ptr_t gray);
    ptr_t bin;
    for (int i = 0; i < PtrWidth; i++) begin
      bin[i] = ^(gray >> i);
    end
    return bin;
  endfunction

  function automatic int unsigned ones(ptr_t value);
    int unsigned count;
    count = 0;
    for (int i = 0; i < PtrWidth; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  logic wr_ready;
  logic rd_valid;
  logic [Width-1:0] rd_data;

  sx_afifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_afifo (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  // Reset and watch number
  // The step counter runs on the formal step, which clk2fflogic gives to
  // every flop without a clock of its own.
  logic [1:0] step_q = '0;
  count_t watch_q;
  logic live;

  (* gclk *) logic formal_clk;

  always_ff @(posedge formal_clk) begin
    watch_q <= watch_i;
    if (step_q != 2'd3) begin
      step_q <= step_q + 1'b1;
    end
  end

  assign live = step_q >= 2'd2;

  always_comb begin
    assume (wr_rst_ni == live);
    assume (rd_rst_ni == live);
    if (live) begin
      assume (watch_i == watch_q);
    end
  end

  // Push side
  logic push;
  count_t pushed_q;
  logic [Width-1:0] watched_q;
  logic push_mark_q;
  logic pop_mark_q;
  logic held;
  ptr_t wr_gray_last_q;
  ptr_t rd_sync_last_q;
  logic wr_started_q;

  assign push = wr_valid_i && wr_ready;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushed_q       <= '0;
      watched_q      <= '0;
      push_mark_q    <= 1'b0;
      wr_gray_last_q <= '0;
      rd_sync_last_q <= '0;
      wr_started_q   <= 1'b0;
    end else begin
      wr_started_q   <= 1'b1;
      pushed_q       <= pushed_q + count_t'(push);
      wr_gray_last_q <= u_afifo.wr_gray_q;
      rd_sync_last_q <= u_afifo.rd_gray_in_wr;
      if (push && pushed_q == watch_q) begin
        watched_q   <= wr_data_i;
        push_mark_q <= !push_mark_q;
      end
    end
  end

  // Pop side
  logic   pop;
  count_t popped_q;
  ptr_t   rd_gray_last_q;
  ptr_t   wr_sync_last_q;

  assign pop = rd_valid && rd_ready_i;

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      popped_q       <= '0;
      pop_mark_q     <= 1'b0;
      rd_gray_last_q <= '0;
      wr_sync_last_q <= '0;
    end else begin
      popped_q <= popped_q + count_t'(pop);
      if (pop && popped_q == watch_q) begin
        pop_mark_q <= !pop_mark_q;
      end
      rd_gray_last_q <= u_afifo.rd_gray_q;
      wr_sync_last_q <= u_afifo.wr_gray_in_rd;
    end
  end

  // Checks
  count_t level;
  ptr_t   wr_step;
  ptr_t   rd_step;
  ptr_t   wr_sync_step;
  ptr_t   rd_sync_step;

  assign held         = push_mark_q != pop_mark_q;
  assign level        = pushed_q - popped_q;
  assign wr_step      = bin_of(u_afifo.wr_gray_q) - bin_of(wr_gray_last_q);
  assign rd_step      = bin_of(u_afifo.rd_gray_q) - bin_of(rd_gray_last_q);
  assign wr_sync_step = bin_of(u_afifo.wr_gray_in_rd) - bin_of(wr_sync_last_q);
  assign rd_sync_step = bin_of(u_afifo.rd_gray_in_wr) - bin_of(rd_sync_last_q);

  always_comb begin
    if (live) begin
      // Order: while the watched entry is unread, the read side shows it
      // exactly when its number comes up
      if (rd_valid && held && popped_q == watch_q) begin
        assert (rd_data == watched_q);
      end
      assert (held == (count_t'(watch_q - popped_q) < level));

      // Nothing read that was not written, nothing written over unread
      assert (level <= count_t'(Depth));
      assert (!rd_valid || level != '0);
      assert (!wr_ready || level != count_t'(Depth));

      // One bit per pointer step in its own domain
      assert (bin_of(u_afifo.wr_gray_q) == ptr_t'(pushed_q));
      assert (bin_of(u_afifo.rd_gray_q) == ptr_t'(popped_q));
      assert (wr_step <= ptr_t'(1));
      assert (rd_step <= ptr_t'(1));
      assert (ones(u_afifo.wr_gray_q ^ wr_gray_last_q) == wr_step);
      assert (ones(u_afifo.rd_gray_q ^ rd_gray_last_q) == rd_step);

      // At most one bit per step after the synchronizer, which trails its
      // source by at most Depth steps and never runs ahead
      assert (ones(u_afifo.wr_gray_in_rd ^ wr_sync_last_q) <= wr_sync_step);
      assert (ones(u_afifo.rd_gray_in_wr ^ rd_sync_last_q) <= rd_sync_step);
      assert (wr_sync_step <= ptr_t'(Depth));
      assert (rd_sync_step <= ptr_t'(Depth));
      assert (ptr_t'(pushed_q) - bin_of(u_afifo.wr_gray_in_rd) <= ptr_t'(Depth));
      assert (ptr_t'(popped_q) - bin_of(u_afifo.rd_gray_in_wr) <= ptr_t'(Depth));
    end
  end

  // Induction strengthening: binary and Gray pointers agree, each
  // synchronizer stage trails the one before, the flags were computed from
  // the copies seen at the last edge, and the watched entry sits in its slot
  ptr_t wr_meta_bin;
  ptr_t rd_meta_bin;

  assign wr_meta_bin = bin_of(u_afifo.u_wr_gray_sync.meta_q);
  assign rd_meta_bin = bin_of(u_afifo.u_rd_gray_sync.meta_q);

  always_comb begin
    if (live) begin
      assert (u_afifo.wr_bin_q == ptr_t'(pushed_q));
      assert (u_afifo.rd_bin_q == ptr_t'(popped_q));
      assert (u_afifo.wr_gray_q == gray_of(u_afifo.wr_bin_q));
      assert (u_afifo.rd_gray_q == gray_of(u_afifo.rd_bin_q));
      assert (ptr_t'(pushed_q) - wr_meta_bin <= ptr_t'(pushed_q) - bin_of(u_afifo.wr_gray_in_rd));
      assert (ptr_t'(pushed_q) - bin_of(
          u_afifo.wr_gray_in_rd
      ) <= ptr_t'(pushed_q) - bin_of(
          wr_sync_last_q
      ));
      assert (ptr_t'(pushed_q) - bin_of(wr_sync_last_q) <= ptr_t'(Depth));
      assert (ptr_t'(popped_q) - rd_meta_bin <= ptr_t'(popped_q) - bin_of(u_afifo.rd_gray_in_wr));
      assert (ptr_t'(popped_q) - bin_of(
          u_afifo.rd_gray_in_wr
      ) <= ptr_t'(popped_q) - bin_of(
          rd_sync_last_q
      ));
      assert (ptr_t'(pushed_q) - bin_of(rd_sync_last_q) <= ptr_t'(Depth));
      assert (ptr_t'(popped_q) - bin_of(
          rd_sync_last_q
      ) <= ptr_t'(pushed_q) - bin_of(
          rd_sync_last_q
      ));
      assert (ptr_t'(pushed_q) - bin_of(wr_sync_last_q) <= ptr_t'(level));
      assert (ptr_t'(pushed_q) - rd_meta_bin <= ptr_t'(Depth));
      assert (ptr_t'(pushed_q) - bin_of(u_afifo.rd_gray_in_wr) <= ptr_t'(Depth));
      assert (u_afifo.full_q == (!wr_started_q || u_afifo.wr_bin_q - bin_of(
          rd_sync_last_q
      ) == ptr_t'(Depth)));
      assert (u_afifo.empty_q == (bin_of(wr_sync_last_q) == u_afifo.rd_bin_q));
      if (held) begin
        assert (u_afifo.mem_q[watch_q[PtrWidth-2:0]] == watched_q);
      end
    end
  end

endmodule
