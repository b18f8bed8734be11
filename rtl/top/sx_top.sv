// Shaoxing-GNSS baseband top level
//
// Samples enter through the ingest, the scheduler issues one engine visit per
// channel and block, and closed epochs go to the discriminators and, as raw
// records, to the client ports. The loop engine closes the loops through
// lane 1 of the command port and the search engine hands detections over
// through lane 2.
module sx_top
  import sx_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   fe_clk_i,
    input  logic                   fe_rst_ni,
    input  logic                   fe_valid_i,
    input  logic [ RawSampleW-1:0] fe_i_i,
    input  logic [ RawSampleW-1:0] fe_q_i,
    output logic                   fe_accept_o,
    // client 0 register port
    input  logic                   s0_awvalid_i,
    output logic                   s0_awready_o,
    input  logic [  LiteAddrW-1:0] s0_awaddr_i,
    input  logic [            2:0] s0_awprot_i,
    input  logic                   s0_wvalid_i,
    output logic                   s0_wready_o,
    input  logic [  LiteDataW-1:0] s0_wdata_i,
    input  logic [LiteDataW/8-1:0] s0_wstrb_i,
    output logic                   s0_bvalid_o,
    input  logic                   s0_bready_i,
    output logic [            1:0] s0_bresp_o,
    input  logic                   s0_arvalid_i,
    output logic                   s0_arready_o,
    input  logic [  LiteAddrW-1:0] s0_araddr_i,
    input  logic [            2:0] s0_arprot_i,
    output logic                   s0_rvalid_o,
    input  logic                   s0_rready_i,
    output logic [  LiteDataW-1:0] s0_rdata_o,
    output logic [            1:0] s0_rresp_o,
    // client 1 register port
    input  logic                   s1_awvalid_i,
    output logic                   s1_awready_o,
    input  logic [  LiteAddrW-1:0] s1_awaddr_i,
    input  logic [            2:0] s1_awprot_i,
    input  logic                   s1_wvalid_i,
    output logic                   s1_wready_o,
    input  logic [  LiteDataW-1:0] s1_wdata_i,
    input  logic [LiteDataW/8-1:0] s1_wstrb_i,
    output logic                   s1_bvalid_o,
    input  logic                   s1_bready_i,
    output logic [            1:0] s1_bresp_o,
    input  logic                   s1_arvalid_i,
    output logic                   s1_arready_o,
    input  logic [  LiteAddrW-1:0] s1_araddr_i,
    input  logic [            2:0] s1_arprot_i,
    output logic                   s1_rvalid_o,
    input  logic                   s1_rready_i,
    output logic [  LiteDataW-1:0] s1_rdata_o,
    output logic [            1:0] s1_rresp_o,
    // record manager
    output logic                   m_awvalid_o,
    input  logic                   m_awready_i,
    output logic [     AxiIdW-1:0] m_awid_o,
    output logic [   AxiAddrW-1:0] m_awaddr_o,
    output logic [            7:0] m_awlen_o,
    output logic [            2:0] m_awsize_o,
    output logic [            1:0] m_awburst_o,
    output logic                   m_awlock_o,
    output logic [            3:0] m_awcache_o,
    output logic [            2:0] m_awprot_o,
    output logic [            3:0] m_awqos_o,
    output logic                   m_wvalid_o,
    input  logic                   m_wready_i,
    output logic [   AxiDataW-1:0] m_wdata_o,
    output logic [ AxiDataW/8-1:0] m_wstrb_o,
    output logic                   m_wlast_o,
    input  logic                   m_bvalid_i,
    output logic                   m_bready_o,
    input  logic [     AxiIdW-1:0] m_bid_i,
    input  logic [            1:0] m_bresp_i,
    output logic [ NumClients-1:0] irq_o
);

  `include "sx_assert.svh"

  // Core reset, released in step with clk_i
  logic core_rst_n;

  sx_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  // Ring read ports and slot state
  logic                                           raw_rd_en;
  logic          [   RawAddrW-1:0]                raw_rd_addr;
  logic          [   RawWordW-1:0]                raw_rd_data;
  logic                                           dec_rd_en;
  logic          [   DecAddrW-1:0]                dec_rd_addr;
  logic          [   DecWordW-1:0]                dec_rd_data;
  logic          [ RingBlocks-1:0][BlockTagW-1:0] blk_tag;
  logic          [ RingBlocks-1:0]                blk_void;
  block_t                                         fill_block;
  sample_index_t                                  sample_count;

  // Posts, events, snapshot tap
  logic                                           post_valid;
  post_t                                          post;
  logic                                           lost_valid;
  block_t                                         lost_block;
  logic                                           evt_valid;
  logic                                           overrun_valid;
  block_t                                         overrun_block;
  ingest_event_t                                  evt;
  logic                                           snap_valid;
  snap_tap_t                                      snap;
  logic                                           snap_cut;

  // Partition and command port
  part_t                                          part;
  logic          [            2:0]                cmd_valid;
  logic          [            2:0]                cmd_ready;
  cmd_t          [            2:0]                cmd;
  logic          [            2:0]                rsp_valid;
  rsp_t                                           rsp;
  logic          [NumChannels-1:0]                enabled;
  logic          [NumChannels-1:0]                draining;
  logic          [ NumClients-1:0][ QuarterW-1:0] cost;

  // Visits and writeback
  logic                                           visit_valid;
  logic                                           visit_ready;
  visit_t                                         visit;
  logic                                           nco_wr_valid;
  chan_t                                          nco_wr_chan;
  nco_t                                           nco_wr_data;

  // Engine outputs
  logic                                           dump_valid;
  dump_t                                          dump;
  logic                                           tick_valid;
  tick_latch_t                                    tick_latch;

  // Discriminator and loop engine
  logic                                           disc_valid;
  logic                                           disc_ready;
  disc_out_t                                      disc_out;
  logic                                           div_req_valid;
  logic                                           div_req_ready;
  div_req_t                                       div_req;
  logic                                           div_rsp_valid;
  logic          [   DivQuotW-1:0]                div_rsp_quot;
  logic                                           interval_lost;
  logic                                           interval_lost_client;
  logic          [ NumClients-1:0]                interval_lost_by_client;
  logic                                           trk_rec_valid;
  logic                                           trk_rec_ready;
  record_t                                        trk_rec;

  // Code memory host and search ports
  logic                                           code_req_valid;
  logic                                           code_req_ready;
  logic                                           code_req_we;
  logic          [  CodeAddrW-1:0]                code_req_addr;
  logic          [  CodeWordW-1:0]                code_req_wdata;
  logic                                           code_rsp_valid;
  logic          [  CodeWordW-1:0]                code_rsp_rdata;
  logic                                           search_req_valid;
  logic                                           search_req_ready;
  logic          [  CodeAddrW-1:0]                search_req_addr;
  logic                                           search_rsp_valid;
  logic          [  CodeWordW-1:0]                search_rsp_rdata;

  // Sample ingest
  sx_ingest u_ingest (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fe_clk_i     (fe_clk_i),
      .fe_rst_ni    (fe_rst_ni),
      .fe_valid_i   (fe_valid_i),
      .fe_i_i       (fe_i_i),
      .fe_q_i       (fe_q_i),
      .fe_accept_o  (fe_accept_o),
      .raw_rd_en_i  (raw_rd_en),
      .raw_rd_addr_i(raw_rd_addr),
      .raw_rd_data_o(raw_rd_data),
      .dec_rd_en_i  (dec_rd_en),
      .dec_rd_addr_i(dec_rd_addr),
      .dec_rd_data_o(dec_rd_data),
      .blk_tag_o    (blk_tag),
      .blk_void_o   (blk_void),
      .fill_block_o (fill_block),
      .count_o      (sample_count),
      .post_valid_o (post_valid),
      .post_o       (post),
      .evt_valid_o  (evt_valid),
      .evt_o        (evt),
      .snap_valid_o (snap_valid),
      .snap_o       (snap),
      .snap_cut_o   (snap_cut)
  );

  // Measurement ticks between the scheduler and the ports
  tick_cfg_t   [NumClients-1:0]                  tick_cfg;
  logic        [NumClients-1:0]                  tick_batch_valid;
  tick_batch_t [NumClients-1:0]                  tick_batch;
  logic        [NumClients-1:0][NumChannels-1:0] tick_batch_mask;
  logic        [NumClients-1:0]                  tick_batch_done;
  logic                                          tick_rd_en;
  chan_t                                         tick_rd_chan;
  tick_entry_t                                   tick_rd_data;

  // Scheduler and contexts
  sx_sched u_sched (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .part_i            (part),
      .post_valid_i      (post_valid),
      .post_i            (post),
      .lost_valid_o      (lost_valid),
      .lost_block_o      (lost_block),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .visit_valid_o     (visit_valid),
      .visit_ready_i     (visit_ready),
      .visit_o           (visit),
      .nco_wr_valid_i    (nco_wr_valid),
      .nco_wr_chan_i     (nco_wr_chan),
      .nco_wr_data_i     (nco_wr_data),
      .enabled_o         (enabled),
      .draining_o        (draining),
      .cost_o            (cost),
      .tick_cfg_i        (tick_cfg),
      .tick_valid_i      (tick_valid),
      .tick_i            (tick_latch),
      .tick_batch_valid_o(tick_batch_valid),
      .tick_batch_o      (tick_batch),
      .tick_batch_mask_o (tick_batch_mask),
      .tick_batch_done_i (tick_batch_done),
      .tick_rd_en_i      (tick_rd_en),
      .tick_rd_chan_i    (tick_rd_chan),
      .tick_rd_data_o    (tick_rd_data)
  );


  // Replica and correlator engine
  sx_corr u_corr (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .part_i            (part),
      .visit_valid_i     (visit_valid),
      .visit_ready_o     (visit_ready),
      .visit_i           (visit),
      .blk_tag_i         (blk_tag),
      .blk_void_i        (blk_void),
      .fill_block_i      (fill_block),
      .lost_valid_i      (lost_valid),
      .lost_block_i      (lost_block),
      .raw_rd_en_o       (raw_rd_en),
      .raw_rd_addr_o     (raw_rd_addr),
      .raw_rd_data_i     (raw_rd_data),
      .dec_rd_en_o       (dec_rd_en),
      .dec_rd_addr_o     (dec_rd_addr),
      .dec_rd_data_i     (dec_rd_data),
      .nco_wr_valid_o    (nco_wr_valid),
      .nco_wr_chan_o     (nco_wr_chan),
      .nco_wr_data_o     (nco_wr_data),
      .dump_valid_o      (dump_valid),
      .dump_o            (dump),
      .tick_valid_o      (tick_valid),
      .tick_o            (tick_latch),
      .code_req_valid_i  (code_req_valid),
      .code_req_ready_o  (code_req_ready),
      .code_req_we_i     (code_req_we),
      .code_req_addr_i   (code_req_addr),
      .code_req_wdata_i  (code_req_wdata),
      .code_rsp_valid_o  (code_rsp_valid),
      .code_rsp_rdata_o  (code_rsp_rdata),
      .search_req_valid_i(search_req_valid),
      .search_req_ready_o(search_req_ready),
      .search_req_addr_i (search_req_addr),
      .search_rsp_valid_o(search_rsp_valid),
      .search_rsp_rdata_o(search_rsp_rdata),
      .overrun_valid_o   (overrun_valid),
      .overrun_block_o   (overrun_block)
  );

  // Discriminators
  sx_disc u_disc (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .dump_valid_i   (dump_valid),
      .dump_i         (dump),
      .enabled_i      (enabled),
      .out_valid_o    (disc_valid),
      .out_ready_i    (disc_ready),
      .out_o          (disc_out),
      .div_req_valid_i(div_req_valid),
      .div_req_ready_o(div_req_ready),
      .div_req_i      (div_req),
      .div_rsp_valid_o(div_rsp_valid),
      .div_rsp_quot_o (div_rsp_quot),
      .lost_valid_o   (interval_lost),
      .lost_client_o  (interval_lost_client)
  );

  // Lost intervals go to the owner's port only
  for (genvar c = 0; c < NumClients; c++) begin : g_lost
    assign interval_lost_by_client[c] = interval_lost && interval_lost_client == c[0];
  end

  // Loop engine on command lane 1
  sx_loop u_loop (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .part_i         (part),
      .count_i        (sample_count),
      .in_valid_i     (disc_valid),
      .in_ready_o     (disc_ready),
      .in_i           (disc_out),
      .div_req_valid_o(div_req_valid),
      .div_req_ready_i(div_req_ready),
      .div_req_o      (div_req),
      .div_rsp_valid_i(div_rsp_valid),
      .div_rsp_quot_i (div_rsp_quot),
      .cmd_valid_o    (cmd_valid[1]),
      .cmd_ready_i    (cmd_ready[1]),
      .cmd_o          (cmd[1]),
      .rsp_valid_i    (rsp_valid[1]),
      .rsp_i          (rsp),
      .rec_valid_o    (trk_rec_valid),
      .rec_ready_i    (trk_rec_ready),
      .rec_o          (trk_rec)
  );

  // Search jobs, answers and result records
  logic                                                 search_job_valid;
  logic                                                 search_job_ready;
  srch_req_t                                            search_job;
  logic                                                 search_answer_valid;
  srch_rsp_t                                            search_answer;
  logic      [NumClients-1:0][         SearchSlots-1:0] search_queued;
  logic      [NumClients-1:0][sx_port_pkg::WeightW-1:0] search_weight;
  logic                                                 search_rec_valid;
  logic                                                 search_rec_ready;
  record_t                                              search_rec;

  // Client ports and record manager
  sx_port u_port (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .s_awvalid_i       ({s1_awvalid_i, s0_awvalid_i}),
      .s_awready_o       ({s1_awready_o, s0_awready_o}),
      .s_awaddr_i        ({s1_awaddr_i, s0_awaddr_i}),
      .s_awprot_i        ({s1_awprot_i, s0_awprot_i}),
      .s_wvalid_i        ({s1_wvalid_i, s0_wvalid_i}),
      .s_wready_o        ({s1_wready_o, s0_wready_o}),
      .s_wdata_i         ({s1_wdata_i, s0_wdata_i}),
      .s_wstrb_i         ({s1_wstrb_i, s0_wstrb_i}),
      .s_bvalid_o        ({s1_bvalid_o, s0_bvalid_o}),
      .s_bready_i        ({s1_bready_i, s0_bready_i}),
      .s_bresp_o         ({s1_bresp_o, s0_bresp_o}),
      .s_arvalid_i       ({s1_arvalid_i, s0_arvalid_i}),
      .s_arready_o       ({s1_arready_o, s0_arready_o}),
      .s_araddr_i        ({s1_araddr_i, s0_araddr_i}),
      .s_arprot_i        ({s1_arprot_i, s0_arprot_i}),
      .s_rvalid_o        ({s1_rvalid_o, s0_rvalid_o}),
      .s_rready_i        ({s1_rready_i, s0_rready_i}),
      .s_rdata_o         ({s1_rdata_o, s0_rdata_o}),
      .s_rresp_o         ({s1_rresp_o, s0_rresp_o}),
      .m_awvalid_o       (m_awvalid_o),
      .m_awready_i       (m_awready_i),
      .m_awid_o          (m_awid_o),
      .m_awaddr_o        (m_awaddr_o),
      .m_awlen_o         (m_awlen_o),
      .m_awsize_o        (m_awsize_o),
      .m_awburst_o       (m_awburst_o),
      .m_awlock_o        (m_awlock_o),
      .m_awcache_o       (m_awcache_o),
      .m_awprot_o        (m_awprot_o),
      .m_awqos_o         (m_awqos_o),
      .m_wvalid_o        (m_wvalid_o),
      .m_wready_i        (m_wready_i),
      .m_wdata_o         (m_wdata_o),
      .m_wstrb_o         (m_wstrb_o),
      .m_wlast_o         (m_wlast_o),
      .m_bvalid_i        (m_bvalid_i),
      .m_bready_o        (m_bready_o),
      .m_bid_i           (m_bid_i),
      .m_bresp_i         (m_bresp_i),
      .irq_o             (irq_o),
      .part_o            (part),
      .cmd_valid_o       (cmd_valid[0]),
      .cmd_ready_i       (cmd_ready[0]),
      .cmd_o             (cmd[0]),
      .rsp_valid_i       (rsp_valid[0]),
      .rsp_i             (rsp),
      .enabled_i         (enabled),
      .draining_i        (draining),
      .cost_i            (cost),
      .code_req_valid_o  (code_req_valid),
      .code_req_ready_i  (code_req_ready),
      .code_req_we_o     (code_req_we),
      .code_req_addr_o   (code_req_addr),
      .code_req_wdata_o  (code_req_wdata),
      .code_rsp_valid_i  (code_rsp_valid),
      .code_rsp_rdata_i  (code_rsp_rdata),
      .dump_valid_i      (dump_valid),
      .dump_i            (dump),
      .evt_valid_i       (evt_valid),
      .evt_i             (evt),
      .overrun_valid_i   (overrun_valid),
      .overrun_block_i   (overrun_block),
      .count_i           (sample_count),
      .trk_rec_valid_i   (trk_rec_valid),
      .trk_rec_ready_o   (trk_rec_ready),
      .trk_rec_i         (trk_rec),
      .srch_rec_valid_i  (search_rec_valid),
      .srch_rec_ready_o  (search_rec_ready),
      .srch_rec_i        (search_rec),
      .srch_req_valid_o  (search_job_valid),
      .srch_req_ready_i  (search_job_ready),
      .srch_req_o        (search_job),
      .srch_rsp_valid_i  (search_answer_valid),
      .srch_rsp_i        (search_answer),
      .srch_queued_i     (search_queued),
      .search_weight_o   (search_weight),
      .tick_cfg_o        (tick_cfg),
      .tick_batch_valid_i(tick_batch_valid),
      .tick_batch_i      (tick_batch),
      .tick_batch_mask_i (tick_batch_mask),
      .tick_batch_done_o (tick_batch_done),
      .tick_rd_en_o      (tick_rd_en),
      .tick_rd_chan_o    (tick_rd_chan),
      .tick_rd_data_i    (tick_rd_data),
      .interval_lost_i   (interval_lost_by_client)
  );

  // Search engine
  sx_search u_search (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .part_i          (part),
      .search_weight_i (search_weight),
      .req_valid_i     (search_job_valid),
      .req_ready_o     (search_job_ready),
      .req_i           (search_job),
      .rsp_valid_o     (search_answer_valid),
      .rsp_o           (search_answer),
      .queued_o        (search_queued),
      .snap_valid_i    (snap_valid),
      .snap_i          (snap),
      .snap_cut_i      (snap_cut),
      .count_i         (sample_count),
      .code_req_valid_o(search_req_valid),
      .code_req_ready_i(search_req_ready),
      .code_req_addr_o (search_req_addr),
      .code_rsp_valid_i(search_rsp_valid),
      .code_rsp_rdata_i(search_rsp_rdata),
      .cmd_valid_o     (cmd_valid[2]),
      .cmd_ready_i     (cmd_ready[2]),
      .cmd_o           (cmd[2]),
      .rsp_valid_i     (rsp_valid[2]),
      .rsp_i           (rsp),
      .rec_valid_o     (search_rec_valid),
      .rec_ready_i     (search_rec_ready),
      .rec_o           (search_rec)
  );

endmodule
