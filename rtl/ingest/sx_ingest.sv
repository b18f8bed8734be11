// Sample ingest: front-end FIFO, sample counter, raw and decimated rings

`include "sx_assert.svh"

module sx_ingest
  import sx_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          fe_clk_i,
    input  logic                                          fe_rst_ni,
    input  logic                                          fe_valid_i,
    input  logic          [RawSampleW-1:0]                fe_i_i,
    input  logic          [RawSampleW-1:0]                fe_q_i,
    output logic                                          fe_accept_o,
    // Raw ring read port
    input  logic                                          raw_rd_en_i,
    input  logic          [  RawAddrW-1:0]                raw_rd_addr_i,
    output logic          [  RawWordW-1:0]                raw_rd_data_o,
    // Decimated ring read port
    input  logic                                          dec_rd_en_i,
    input  logic          [  DecAddrW-1:0]                dec_rd_addr_i,
    output logic          [  DecWordW-1:0]                dec_rd_data_o,
    // Ring slots and time base
    output logic          [RingBlocks-1:0][BlockTagW-1:0] blk_tag_o,
    output logic          [RingBlocks-1:0]                blk_void_o,
    output block_t                                        fill_block_o,
    output sample_index_t                                 count_o,
    // Posts to the scheduler
    output logic                                          post_valid_o,
    output post_t                                         post_o,
    // Events to the ports
    output logic                                          evt_valid_o,
    output ingest_event_t                                 evt_o,
    // Snapshot tap
    output logic                                          snap_valid_o,
    output snap_tap_t                                     snap_o,
    output logic                                          snap_cut_o
);

  localparam int unsigned EntryW = 1 + GapCountW + 2 * RawSampleW;

  // Resets
  // Either reset empties both FIFO sides at once, because a pointer that
  // jumps to zero on one side alone is not a Gray step.
  logic any_rst_n;
  logic fe_side_rst_n;
  logic fifo_rd_rst_n;
  logic fifo_live;

  logic core_rst_n;

  // The pins themselves are combined, so that the derived resets take an
  // edge from either pin even when a synchronized copy starts out low.
  assign any_rst_n = rst_ni && fe_rst_ni;

  sx_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  sx_rst_sync u_fe_rst_sync (
      .clk_i (fe_clk_i),
      .rst_ni(any_rst_n),
      .rst_no(fe_side_rst_n)
  );

  sx_rst_sync u_rd_rst_sync (
      .clk_i (clk_i),
      .rst_ni(any_rst_n),
      .rst_no(fifo_rd_rst_n)
  );

  sx_sync2 #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_live_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .d_i   (fifo_rd_rst_n),
      .q_o   (fifo_live)
  );

  // Front-end side
  logic fifo_wr_valid;
  logic fifo_wr_ready;
  logic [EntryW-1:0] fifo_wr_data;

  sx_ingest_fe u_fe (
      .clk_i       (fe_clk_i),
      .rst_ni      (fe_side_rst_n),
      .valid_i     (fe_valid_i),
      .i_i         (fe_i_i),
      .q_i         (fe_q_i),
      .accept_o    (fe_accept_o),
      .fifo_valid_o(fifo_wr_valid),
      .fifo_ready_i(fifo_wr_ready),
      .fifo_data_o (fifo_wr_data)
  );

  // Clock crossing
  logic fifo_rd_valid;
  logic fifo_rd_ready;
  logic [EntryW-1:0] fifo_rd_data;

  sx_afifo #(
      .Width(EntryW),
      .Depth(FeFifoDepth)
  ) u_fifo (
      .wr_clk_i  (fe_clk_i),
      .wr_rst_ni (fe_side_rst_n),
      .wr_valid_i(fifo_wr_valid),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (fifo_wr_data),
      .rd_clk_i  (clk_i),
      .rd_rst_ni (fifo_rd_rst_n),
      .rd_valid_o(fifo_rd_valid),
      .rd_ready_i(fifo_rd_ready),
      .rd_data_o (fifo_rd_data)
  );

  // Core side
  logic raw_wr_en;
  logic [RawAddrW-1:0] raw_wr_addr;
  logic [RawWordW-1:0] raw_wr_data;
  logic dec_wr_en;
  logic [DecAddrW-1:0] dec_wr_addr;
  logic [DecWordW-1:0] dec_wr_data;

  sx_ingest_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .fifo_live_i  (fifo_live),
      .fifo_valid_i (fifo_rd_valid),
      .fifo_ready_o (fifo_rd_ready),
      .fifo_data_i  (fifo_rd_data),
      .raw_wr_en_o  (raw_wr_en),
      .raw_wr_addr_o(raw_wr_addr),
      .raw_wr_data_o(raw_wr_data),
      .dec_wr_en_o  (dec_wr_en),
      .dec_wr_addr_o(dec_wr_addr),
      .dec_wr_data_o(dec_wr_data),
      .blk_tag_o    (blk_tag_o),
      .blk_void_o   (blk_void_o),
      .fill_block_o (fill_block_o),
      .count_o      (count_o),
      .post_valid_o (post_valid_o),
      .post_o       (post_o),
      .evt_valid_o  (evt_valid_o),
      .evt_o        (evt_o),
      .snap_valid_o (snap_valid_o),
      .snap_o       (snap_o),
      .snap_cut_o   (snap_cut_o)
  );

  // Rings
  sx_ram_1r1w #(
      .Depth(RawRingWords),
      .Width(RawWordW)
  ) u_raw_ring (
      .clk_i    (clk_i),
      .rd_en_i  (raw_rd_en_i),
      .rd_addr_i(raw_rd_addr_i),
      .rd_data_o(raw_rd_data_o),
      .wr_en_i  (raw_wr_en),
      .wr_addr_i(raw_wr_addr),
      .wr_data_i(raw_wr_data)
  );

  sx_ram_1r1w #(
      .Depth(DecRingWords),
      .Width(DecWordW)
  ) u_dec_ring (
      .clk_i    (clk_i),
      .rd_en_i  (dec_rd_en_i),
      .rd_addr_i(dec_rd_addr_i),
      .rd_data_o(dec_rd_data_o),
      .wr_en_i  (dec_wr_en),
      .wr_addr_i(dec_wr_addr),
      .wr_data_i(dec_wr_data)
  );

  // Invariants
  `SX_ASSERT_CLK(AcceptOnlyOutOfReset, fe_accept_o |-> fe_side_rst_n, fe_clk_i, fe_rst_ni)
  `SX_ASSERT(NoPopWhileDown, fifo_rd_ready && fifo_rd_valid |-> fifo_live)
  `SX_ASSERT_KNOWN(CountKnown, count_o)

endmodule
