// Asynchronous first-word-fall-through FIFO with Gray-coded pointers and flop
// storage. Each side resets with its own reset, and the two must be reset
// together (each side's reset held while the other's is asserted), because a
// pointer that jumps to zero is not a Gray step. Full and empty are flops
// that reset asserted, so neither side moves data in reset.

`include "sx_assert.svh"

module sx_afifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned PtrWidth = AddrWidth + 1;
  localparam logic [PtrWidth-1:0] FullMask = PtrWidth'(3) << (PtrWidth - 2);

  `SX_ASSERT_STATIC(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)

  logic [Width-1:0] mem_q[Depth];

  // Write side
  logic [PtrWidth-1:0] wr_bin_q;
  logic [PtrWidth-1:0] wr_bin_d;
  logic [PtrWidth-1:0] wr_gray_q;
  logic [PtrWidth-1:0] wr_gray_d;
  logic [PtrWidth-1:0] rd_gray_in_wr;
  logic full_q;
  logic wr_push;

  assign wr_push   = wr_valid_i && !full_q;
  assign wr_bin_d  = wr_bin_q + PtrWidth'(wr_push);
  assign wr_gray_d = wr_bin_d ^ (wr_bin_d >> 1);

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      full_q    <= 1'b1;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_gray_d;
      full_q    <= wr_gray_d == (rd_gray_in_wr ^ FullMask);
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      mem_q[wr_bin_q[AddrWidth-1:0]] <= wr_data_i;
    end
  end

  assign wr_ready_o = !full_q;

  // Read side
  logic [PtrWidth-1:0] rd_bin_q;
  logic [PtrWidth-1:0] rd_bin_d;
  logic [PtrWidth-1:0] rd_gray_q;
  logic [PtrWidth-1:0] rd_gray_d;
  logic [PtrWidth-1:0] wr_gray_in_rd;
  logic empty_q;
  logic rd_pop;

  assign rd_pop    = rd_ready_i && !empty_q;
  assign rd_bin_d  = rd_bin_q + PtrWidth'(rd_pop);
  assign rd_gray_d = rd_bin_d ^ (rd_bin_d >> 1);

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
      empty_q   <= 1'b1;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= rd_gray_d;
      empty_q   <= rd_gray_d == wr_gray_in_rd;
    end
  end

  assign rd_valid_o = !empty_q;
  assign rd_data_o  = mem_q[rd_bin_q[AddrWidth-1:0]];

  // Pointer crossings
  sx_sync2 #(
      .Width(PtrWidth)
  ) u_rd_gray_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_in_wr)
  );

  sx_sync2 #(
      .Width(PtrWidth)
  ) u_wr_gray_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_in_rd)
  );

  // Invariants
  function automatic logic [PtrWidth-1:0] gray_to_bin(logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] bin;
    for (int i = 0; i < PtrWidth; i++) begin
      bin[i] = ^(gray >> i);
    end
    return bin;
  endfunction

  `SX_ASSERT_CLK(WrGrayMatchesBin, wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)), wr_clk_i, wr_rst_ni)
  `SX_ASSERT_CLK(WrGrayOneBitStep, $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i, wr_rst_ni)
  `SX_ASSERT_CLK(WrNoOverflow, wr_bin_q - gray_to_bin(rd_gray_in_wr) <= PtrWidth'(Depth), wr_clk_i,
                 wr_rst_ni)
  `SX_ASSERT_CLK(WrNoPushWhenFull, full_q |=> $stable(wr_bin_q), wr_clk_i, wr_rst_ni)
  `SX_ASSERT_KNOWN_CLK(WrReadyKnown, wr_ready_o, wr_clk_i, wr_rst_ni)

  `SX_ASSERT_CLK(RdGrayMatchesBin, rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)), rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(RdGrayOneBitStep, $onehot0(rd_gray_q ^ $past(rd_gray_q)), rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(RdNoUnderflow, gray_to_bin(wr_gray_in_rd) - rd_bin_q <= PtrWidth'(Depth),
                 rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(RdNoPopWhenEmpty, empty_q |=> $stable(rd_bin_q), rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(RdOutputHeld, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_data_o),
                 rd_clk_i, rd_rst_ni)
  `SX_ASSERT_KNOWN_CLK(RdValidKnown, rd_valid_o, rd_clk_i, rd_rst_ni)

  // Pointers after the synchronizers
  // A copy can jump several steps when its source clock is the faster one,
  // so we check one bit per step it covered, not one bit per edge.
  function automatic logic [PtrWidth-1:0] steps(logic [PtrWidth-1:0] gray,
                                                logic [PtrWidth-1:0] last_gray);
    return gray_to_bin(gray) - gray_to_bin(last_gray);
  endfunction

  `SX_ASSERT_CLK(RdCopyOneBitPerStep, PtrWidth'($countones(rd_gray_in_wr ^ $past(rd_gray_in_wr))
                 ) <= steps(rd_gray_in_wr, $past(rd_gray_in_wr)), wr_clk_i, wr_rst_ni)
  `SX_ASSERT_CLK(RdCopyTrails, steps(rd_gray_q, rd_gray_in_wr) <= PtrWidth'(Depth), wr_clk_i,
                 wr_rst_ni)
  `SX_ASSERT_CLK(WrCopyOneBitPerStep, PtrWidth'($countones(wr_gray_in_rd ^ $past(wr_gray_in_rd))
                 ) <= steps(wr_gray_in_rd, $past(wr_gray_in_rd)), rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(WrCopyTrails, steps(wr_gray_q, wr_gray_in_rd) <= PtrWidth'(Depth), rd_clk_i,
                 rd_rst_ni)

`ifdef SX_ASSERTIONS_ON
  // Entry order
  // Every slot keeps the number of the push that last wrote it, and the head
  // must carry the number of the next pop, so a lost, repeated or overwritten
  // entry fails.
  logic [31:0] pushed_q;
  logic [31:0] popped_q;
  logic [31:0] slot_push_q[Depth];

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushed_q <= '0;
    end else if (wr_push) begin
      pushed_q <= pushed_q + 1'b1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      slot_push_q[wr_bin_q[AddrWidth-1:0]] <= pushed_q;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      popped_q <= '0;
    end else if (rd_pop) begin
      popped_q <= popped_q + 1'b1;
    end
  end

  `SX_ASSERT_CLK(RdHeadInOrder, rd_valid_o |-> slot_push_q[rd_bin_q[AddrWidth-1:0]] == popped_q,
                 rd_clk_i, rd_rst_ni)
  `SX_ASSERT_CLK(RdNoPopBeyondPushes, rd_valid_o |-> popped_q != pushed_q, rd_clk_i, rd_rst_ni)
`endif

endmodule
