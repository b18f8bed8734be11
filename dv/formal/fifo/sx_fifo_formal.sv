// Proof harness for sx_fifo with free inputs and one watched push

module sx_fifo_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [3:0] in_data_i,
    input logic       out_ready_i,
    input logic [4:0] watch_i
);

  localparam int unsigned Width = 4;
  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = 5;

  logic [CountW-1:0] watch_q;

  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic [$clog2(Depth+1)-1:0] count;
  logic reset_seen_q = 1'b0;

  // One reset in the first cycle, then none
  // The watched push number is free but constant
  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
    watch_q <= watch_i;
  end

  always_comb begin
    assume (rst_ni == reset_seen_q);
    if (reset_seen_q) begin
      assume (watch_i == watch_q);
    end
  end

  sx_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Induction strengthening: the watched entry sits in storage where the read
  // pointer will find it
  logic [CountW-1:0] ahead;
  logic [CountW-1:0] slot;

  assign ahead = watch_q - u_check.popped_q;
  assign slot  = (CountW'(u_fifo.rd_ptr_q) + ahead) % CountW'(Depth);

  always_ff @(posedge clk_i) begin
    if (rst_ni && reset_seen_q) begin
      assert (CountW'(u_fifo.rd_ptr_q) == u_check.popped_q % CountW'(Depth));
      assert (CountW'(u_fifo.wr_ptr_q) == u_check.pushed_q % CountW'(Depth));
      assert (!u_fifo.ready_q || u_fifo.count_q != 2'(Depth));
      assert (u_fifo.valid_q == (u_fifo.count_q != '0));
      assert (!u_check.held_q || u_fifo.mem_q[slot[1:0]] == u_check.watched_q);
    end
  end

  sx_fifo_order_check #(
      .Width (Width),
      .Depth (Depth),
      .CountW(CountW)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .watch_i    (watch_i),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_i (out_data),
      .count_i    (count)
  );

endmodule
