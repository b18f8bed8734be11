// The client ports hold the two AXI4-Lite register maps, the partition, the
// record rings and the AXI4 manager that writes them. Both register maps share
// one host lane into the scheduler and one code memory port, each granted round
// robin to one access at a time.

`include "sx_assert.svh"

module sx_port
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumClients-1:0]                  s_awvalid_i,
    output logic [NumClients-1:0]                  s_awready_o,
    input  logic [NumClients-1:0][  LiteAddrW-1:0] s_awaddr_i,
    input  logic [NumClients-1:0][            2:0] s_awprot_i,
    input  logic [NumClients-1:0]                  s_wvalid_i,
    output logic [NumClients-1:0]                  s_wready_o,
    input  logic [NumClients-1:0][  LiteDataW-1:0] s_wdata_i,
    input  logic [NumClients-1:0][LiteDataW/8-1:0] s_wstrb_i,
    output logic [NumClients-1:0]                  s_bvalid_o,
    input  logic [NumClients-1:0]                  s_bready_i,
    output logic [NumClients-1:0][            1:0] s_bresp_o,
    input  logic [NumClients-1:0]                  s_arvalid_i,
    output logic [NumClients-1:0]                  s_arready_o,
    input  logic [NumClients-1:0][  LiteAddrW-1:0] s_araddr_i,
    input  logic [NumClients-1:0][            2:0] s_arprot_i,
    output logic [NumClients-1:0]                  s_rvalid_o,
    input  logic [NumClients-1:0]                  s_rready_i,
    output logic [NumClients-1:0][  LiteDataW-1:0] s_rdata_o,
    output logic [NumClients-1:0][            1:0] s_rresp_o,

    output logic                  m_awvalid_o,
    input  logic                  m_awready_i,
    output logic [    AxiIdW-1:0] m_awid_o,
    output logic [  AxiAddrW-1:0] m_awaddr_o,
    output logic [           7:0] m_awlen_o,
    output logic [           2:0] m_awsize_o,
    output logic [           1:0] m_awburst_o,
    output logic                  m_awlock_o,
    output logic [           3:0] m_awcache_o,
    output logic [           2:0] m_awprot_o,
    output logic [           3:0] m_awqos_o,
    output logic                  m_wvalid_o,
    input  logic                  m_wready_i,
    output logic [  AxiDataW-1:0] m_wdata_o,
    output logic [AxiDataW/8-1:0] m_wstrb_o,
    output logic                  m_wlast_o,
    input  logic                  m_bvalid_i,
    output logic                  m_bready_o,
    input  logic [    AxiIdW-1:0] m_bid_i,
    input  logic [           1:0] m_bresp_i,
    output logic [NumClients-1:0] irq_o,

    output part_t part_o,

    output logic                                 cmd_valid_o,
    input  logic                                 cmd_ready_i,
    output cmd_t                                 cmd_o,
    input  logic                                 rsp_valid_i,
    input  rsp_t                                 rsp_i,
    input  logic [NumChannels-1:0]               enabled_i,
    input  logic [NumChannels-1:0]               draining_i,
    input  logic [ NumClients-1:0][QuarterW-1:0] cost_i,

    output logic                 code_req_valid_o,
    input  logic                 code_req_ready_i,
    output logic                 code_req_we_o,
    output logic [CodeAddrW-1:0] code_req_addr_o,
    output logic [CodeWordW-1:0] code_req_wdata_o,
    input  logic                 code_rsp_valid_i,
    input  logic [CodeWordW-1:0] code_rsp_rdata_i,

    input logic  dump_valid_i,
    input dump_t dump_i,

    input logic          evt_valid_i,
    input ingest_event_t evt_i,
    input sample_index_t count_i,
    input logic          overrun_valid_i,
    input block_t        overrun_block_i,

    input  logic    trk_rec_valid_i,
    output logic    trk_rec_ready_o,
    input  record_t trk_rec_i,
    input  logic    srch_rec_valid_i,
    output logic    srch_rec_ready_o,
    input  record_t srch_rec_i,

    output logic                                        srch_req_valid_o,
    input  logic                                        srch_req_ready_i,
    output srch_req_t                                   srch_req_o,
    input  logic                                        srch_rsp_valid_i,
    input  srch_rsp_t                                   srch_rsp_i,
    input  logic      [NumClients-1:0][SearchSlots-1:0] srch_queued_i,
    output logic      [NumClients-1:0][    WeightW-1:0] search_weight_o,

    output tick_cfg_t   [NumClients-1:0]                  tick_cfg_o,
    input  logic        [NumClients-1:0]                  tick_batch_valid_i,
    input  tick_batch_t [NumClients-1:0]                  tick_batch_i,
    input  logic        [NumClients-1:0][NumChannels-1:0] tick_batch_mask_i,
    output logic        [NumClients-1:0]                  tick_batch_done_o,
    output logic                                          tick_rd_en_o,
    output chan_t                                         tick_rd_chan_o,
    input  tick_entry_t                                   tick_rd_data_i,

    input logic [NumClients-1:0] interval_lost_i
);

  localparam logic [ChanW:0] MaxChanSplit = 8'(NumChannels);
  localparam logic [CodeAddrW:0] MaxCodeSplit = 16'(CodeWords);
  localparam logic [QuarterW:0] MaxQuotaSum = 10'(TotalQuarters);

  // Partition registers, written through client 0's map
  part_cfg_t part_q;
  logic lock_ok_q;
  logic [NumClients-1:0] part_write;
  client_reg_e [NumClients-1:0] part_reg;
  logic [NumClients-1:0][PartDataW-1:0] part_wdata;
  logic part_write_any;
  client_reg_e part_reg_any;
  logic [PartDataW-1:0] part_wdata_any;

  // Memory windows, upright and sharing no address
  logic [NumClients-1:0] window_upright;
  logic [NumClients-1:0] window_empty;
  logic windows_meet;
  logic windows_ok;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      window_upright[c] = part_q.mem_base[c] <= part_q.mem_limit[c];
      window_empty[c]   = part_q.mem_base[c] == part_q.mem_limit[c];
    end
  end

  assign windows_meet = !(|window_empty) && part_q.mem_base[0] < part_q.mem_limit[1] &&
      part_q.mem_base[1] < part_q.mem_limit[0];
  assign windows_ok = &window_upright && !windows_meet;

  // Only client 0's map ever raises a partition write
  assign part_write_any = |part_write;
  assign part_reg_any = part_write[0] ? part_reg[0] : part_reg[1];
  assign part_wdata_any = part_write[0] ? part_wdata[0] : part_wdata[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q.part.locked <= 1'b0;
      part_q.part.chan_split <= ChanSplitReset;
      part_q.part.quota0 <= QuotaReset;
      part_q.part.quota1 <= QuotaReset;
      part_q.part.code_split <= CodeSplitReset;
      part_q.search_weight <= {NumClients{WeightReset}};
      part_q.bus_weight <= {NumClients{WeightReset}};
      part_q.mem_base <= '0;
      part_q.mem_limit <= '0;
      lock_ok_q <= 1'b0;
    end else begin
      if (part_write_any) begin
        case (part_reg_any)
          RegPartChan: part_q.part.chan_split <= part_wdata_any[ChanW:0];
          RegPartQuota0: part_q.part.quota0 <= part_wdata_any[QuarterW-1:0];
          RegPartQuota1: part_q.part.quota1 <= part_wdata_any[QuarterW-1:0];
          RegPartCode: part_q.part.code_split <= part_wdata_any[CodeAddrW:0];
          RegPartSearchW: part_q.search_weight <= part_wdata_any[WeightsW-1:0];
          RegPartBusW: part_q.bus_weight <= part_wdata_any[WeightsW-1:0];
          RegPartMem0Base: part_q.mem_base[0] <= part_wdata_any[AxiAddrW-1:RecordBytesLog2];
          RegPartMem0Limit: part_q.mem_limit[0] <= part_wdata_any[AxiAddrW-1:RecordBytesLog2];
          RegPartMem1Base: part_q.mem_base[1] <= part_wdata_any[AxiAddrW-1:RecordBytesLog2];
          RegPartMem1Limit: part_q.mem_limit[1] <= part_wdata_any[AxiAddrW-1:RecordBytesLog2];
          RegLock: part_q.part.locked <= part_wdata_any[0];
          default: ;
        endcase
      end
      lock_ok_q <= {1'b0, part_q.part.quota0} + {1'b0, part_q.part.quota1} <= MaxQuotaSum &&
          part_q.part.chan_split <= MaxChanSplit && part_q.part.code_split <= MaxCodeSplit &&
          windows_ok;
    end
  end

  assign part_o = part_q.part;
  assign search_weight_o = part_q.search_weight;

  // Register maps
  logic [NumClients-1:0] cmd_req;
  cmd_t [NumClients-1:0] cmd_req_data;
  logic [NumClients-1:0] cmd_grant;
  logic [NumClients-1:0] rsp_route;
  logic [NumClients-1:0] code_req;
  logic [NumClients-1:0] code_req_we;
  logic [NumClients-1:0][CodeAddrW-1:0] code_req_addr;
  logic [NumClients-1:0][CodeWordW-1:0] code_req_wdata;
  logic [NumClients-1:0] code_grant;
  logic [NumClients-1:0] code_route;
  ring_cfg_t [NumClients-1:0] ring;
  logic [NumClients-1:0] ring_write;
  logic [NumClients-1:0] halt_clear;
  logic [NumClients-1:0][RingPtrW-1:0] wrptr;
  logic [NumClients-1:0] halted;
  logic [NumClients-1:0] idle;
  logic [NumClients-1:0][RingPtrW-1:0] drops;
  logic [NumClients-1:0][IrqW-1:0] cause;
  logic [NumClients-1:0] srch_req;
  srch_req_t [NumClients-1:0] srch_req_data;
  logic [NumClients-1:0] srch_grant;
  logic [NumClients-1:0] srch_route;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    sx_port_regs #(
        .Client(c[0])
    ) u_regs (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .s_awvalid_i     (s_awvalid_i[c]),
        .s_awready_o     (s_awready_o[c]),
        .s_awaddr_i      (s_awaddr_i[c]),
        .s_wvalid_i      (s_wvalid_i[c]),
        .s_wready_o      (s_wready_o[c]),
        .s_wdata_i       (s_wdata_i[c]),
        .s_wstrb_i       (s_wstrb_i[c]),
        .s_bvalid_o      (s_bvalid_o[c]),
        .s_bready_i      (s_bready_i[c]),
        .s_bresp_o       (s_bresp_o[c]),
        .s_arvalid_i     (s_arvalid_i[c]),
        .s_arready_o     (s_arready_o[c]),
        .s_araddr_i      (s_araddr_i[c]),
        .s_rvalid_o      (s_rvalid_o[c]),
        .s_rready_i      (s_rready_i[c]),
        .s_rdata_o       (s_rdata_o[c]),
        .s_rresp_o       (s_rresp_o[c]),
        .part_i          (part_q),
        .lock_ok_i       (lock_ok_q),
        .part_write_o    (part_write[c]),
        .part_reg_o      (part_reg[c]),
        .part_wdata_o    (part_wdata[c]),
        .cmd_valid_o     (cmd_req[c]),
        .cmd_ready_i     (cmd_grant[c]),
        .cmd_o           (cmd_req_data[c]),
        .rsp_valid_i     (rsp_route[c]),
        .rsp_status_i    (rsp_i.status),
        .rsp_data_i      (rsp_i.data),
        .enabled_i       (enabled_i),
        .draining_i      (draining_i),
        .cost_i          (cost_i[c]),
        .code_valid_o    (code_req[c]),
        .code_ready_i    (code_grant[c]),
        .code_we_o       (code_req_we[c]),
        .code_addr_o     (code_req_addr[c]),
        .code_wdata_o    (code_req_wdata[c]),
        .code_rsp_valid_i(code_route[c]),
        .code_rdata_i    (code_rsp_rdata_i),
        .ring_o          (ring[c]),
        .ring_write_o    (ring_write[c]),
        .halt_clear_o    (halt_clear[c]),
        .wrptr_i         (wrptr[c]),
        .halted_i        (halted[c]),
        .idle_i          (idle[c]),
        .drops_i         (drops[c]),
        .srch_valid_o    (srch_req[c]),
        .srch_ready_i    (srch_grant[c]),
        .srch_o          (srch_req_data[c]),
        .srch_rsp_valid_i(srch_route[c]),
        .srch_rsp_i      (srch_rsp_i),
        .srch_queued_i   (srch_queued_i[c]),
        .cause_i         (cause[c]),
        .interval_lost_i (interval_lost_i[c]),
        .irq_o           (irq_o[c]),
        .tick_cfg_o      (tick_cfg_o[c]),
        .count_i         (count_i)
    );
  end

  // Host lane of the command port
  logic cmd_owner;
  logic code_owner;

  sx_port_arb #(
      .Width($bits(cmd_t))
  ) u_cmd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cmd_req),
      .data_i     (cmd_req_data),
      .grant_o    (cmd_grant),
      .valid_o    (cmd_valid_o),
      .ready_i    (cmd_ready_i),
      .data_o     (cmd_o),
      .rsp_valid_i(rsp_valid_i && rsp_i.src == SrcHost),
      .rsp_route_o(rsp_route),
      .owner_o    (cmd_owner)
  );

  // Search request lane
  logic srch_owner;

  sx_port_arb #(
      .Width($bits(srch_req_t))
  ) u_srch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (srch_req),
      .data_i     (srch_req_data),
      .grant_o    (srch_grant),
      .valid_o    (srch_req_valid_o),
      .ready_i    (srch_req_ready_i),
      .data_o     (srch_req_o),
      .rsp_valid_i(srch_rsp_valid_i),
      .rsp_route_o(srch_route),
      .owner_o    (srch_owner)
  );

  // Code memory host port
  localparam int unsigned CodeReqW = 1 + CodeAddrW + CodeWordW;

  logic [NumClients-1:0][CodeReqW-1:0] code_req_data;

  for (genvar c = 0; c < NumClients; c++) begin : g_code_req
    assign code_req_data[c] = {code_req_we[c], code_req_addr[c], code_req_wdata[c]};
  end

  sx_port_arb #(
      .Width(CodeReqW)
  ) u_code_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (code_req),
      .data_i     (code_req_data),
      .grant_o    (code_grant),
      .valid_o    (code_req_valid_o),
      .ready_i    (code_req_ready_i),
      .data_o     ({code_req_we_o, code_req_addr_o, code_req_wdata_o}),
      .rsp_valid_i(code_rsp_valid_i),
      .rsp_route_o(code_route),
      .owner_o    (code_owner)
  );

  // Tick records
  logic [NumClients-1:0] tick_rec_valid;
  logic [NumClients-1:0] tick_rec_ready;
  record_t [NumClients-1:0] tick_rec;

  sx_port_tick u_tick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chan_split_i      (part_q.part.chan_split[ChanW-1:0]),
      .tick_batch_valid_i(tick_batch_valid_i),
      .tick_batch_i      (tick_batch_i),
      .tick_batch_mask_i (tick_batch_mask_i),
      .tick_batch_done_o (tick_batch_done_o),
      .tick_rd_en_o      (tick_rd_en_o),
      .tick_rd_chan_o    (tick_rd_chan_o),
      .tick_rd_data_i    (tick_rd_data_i),
      .rec_valid_o       (tick_rec_valid),
      .rec_ready_i       (tick_rec_ready),
      .rec_o             (tick_rec)
  );

  // Records
  logic [NumClients-1:0] accept;
  logic [NumClients-1:0] head_valid;
  logic [NumClients-1:0] head_tick;
  logic [NumClients-1:0] head_take;
  logic [NumClients-1:0] head_read;
  logic [BeatW-1:0] head_beat;
  logic [NumClients-1:0][AxiDataW-1:0] head_rdata;
  logic [NumClients-1:0] head_pop;
  logic [NumClients-1:0] late_drop;
  logic [NumClients-1:0] lost;
  logic [NumClients-1:0] drop;
  logic [NumClients-1:0] halt_irq;
  logic [NumClients-1:0] threshold_irq;

  sx_port_rec u_rec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .chan_split_i(part_q.part.chan_split[ChanW-1:0]),
      .dump_valid_i(dump_valid_i),
      .dump_i      (dump_i),
      .evt_valid_i (evt_valid_i),
      .evt_i       (evt_i),
      .ovr_valid_i (overrun_valid_i),
      .ovr_block_i (overrun_block_i),
      .trk_valid_i (trk_rec_valid_i),
      .trk_ready_o (trk_rec_ready_o),
      .trk_i       (trk_rec_i),
      .srch_valid_i(srch_rec_valid_i),
      .srch_ready_o(srch_rec_ready_o),
      .srch_i      (srch_rec_i),
      .tick_valid_i(tick_rec_valid),
      .tick_ready_o(tick_rec_ready),
      .tick_i      (tick_rec),
      .accept_i    (accept),
      .head_valid_o(head_valid),
      .head_tick_o (head_tick),
      .head_take_i (head_take),
      .rd_en_i     (head_read),
      .rd_beat_i   (head_beat),
      .rd_data_o   (head_rdata),
      .head_pop_i  (head_pop),
      .late_drop_i (late_drop),
      .lost_i      (lost),
      .drop_o      (drop),
      .drops_o     (drops)
  );

  sx_port_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_i         (ring),
      .ring_write_i   (ring_write),
      .halt_clear_i   (halt_clear),
      .weight_i       (part_q.bus_weight),
      .head_valid_i   (head_valid),
      .head_tick_i    (head_tick),
      .head_take_o    (head_take),
      .rd_en_o        (head_read),
      .rd_beat_o      (head_beat),
      .rd_data_i      (head_rdata),
      .head_pop_o     (head_pop),
      .accept_o       (accept),
      .late_drop_o    (late_drop),
      .lost_o         (lost),
      .wrptr_o        (wrptr),
      .halted_o       (halted),
      .idle_o         (idle),
      .halt_irq_o     (halt_irq),
      .threshold_irq_o(threshold_irq),
      .m_awvalid_o    (m_awvalid_o),
      .m_awready_i    (m_awready_i),
      .m_awid_o       (m_awid_o),
      .m_awaddr_o     (m_awaddr_o),
      .m_awlen_o      (m_awlen_o),
      .m_awsize_o     (m_awsize_o),
      .m_awburst_o    (m_awburst_o),
      .m_awlock_o     (m_awlock_o),
      .m_awcache_o    (m_awcache_o),
      .m_awprot_o     (m_awprot_o),
      .m_awqos_o      (m_awqos_o),
      .m_wvalid_o     (m_wvalid_o),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata_o),
      .m_wstrb_o      (m_wstrb_o),
      .m_wlast_o      (m_wlast_o),
      .m_bvalid_i     (m_bvalid_i),
      .m_bready_o     (m_bready_o),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i)
  );

  // Interrupt causes
  logic event_gap;
  logic event_restart;
  logic trk_take;
  logic srch_take;
  logic srch_result;
  logic loss_of_lock;

  assign trk_take = trk_rec_valid_i && trk_rec_ready_o;
  assign srch_take = srch_rec_valid_i && srch_rec_ready_o;
  assign srch_result = srch_take && srch_rec_i.data[RecTypeLsb+:4] == RecSearch;
  assign loss_of_lock = trk_take && trk_rec_i.data[RecTypeLsb+:4] == RecEvent &&
      trk_rec_i.data[EventKindLsb+:4] == EventLossOfLock;

  assign event_gap = overrun_valid_i || evt_valid_i &&
      (evt_i.kind == EvtGap || evt_i.kind == EvtBreak || evt_i.kind == EvtOverrun);
  assign event_restart = evt_valid_i && evt_i.kind == EvtFeRestart;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      cause[c] = '0;
      cause[c][IrqRecord] = threshold_irq[c];
      cause[c][IrqHalt] = halt_irq[c];
      cause[c][IrqDrop] = drop[c];
      cause[c][IrqGap] = event_gap;
      cause[c][IrqRestart] = event_restart;
      cause[c][IrqSearchDone] = srch_result && srch_rec_i.client == c[0] &&
          !srch_rec_i.data[SearchCancelledBit];
      cause[c][IrqSearchCancelled] = srch_result && srch_rec_i.client == c[0] &&
          srch_rec_i.data[SearchCancelledBit];
      cause[c][IrqLossOfLock] = loss_of_lock && trk_rec_i.client == c[0];
      cause[c][IrqTick] = tick_batch_done_o[c];
      cause[c][IrqLost] = interval_lost_i[c];
    end
  end

  // Lanes and isolation
  `SX_ASSERT(CmdFromHost, cmd_valid_o |-> cmd_o.src == SrcHost)
  `SX_ASSERT(
      CmdChannelOwned,
      cmd_valid_o && part_q.part.locked |-> cmd_o.client == ({1'b0, cmd_o.chan} >= part_q.part.chan_split))
  `SX_ASSERT(ResponseFromHostLane, rsp_valid_i |-> rsp_i.src == SrcHost)
  `SX_ASSERT(CmdFromOwner, cmd_valid_o |-> cmd_o.client == cmd_owner)
  `SX_ASSERT(SearchFromOwner, srch_req_valid_o |-> srch_req_o.client == srch_owner)
  `SX_ASSERT(SearchOnlyLocked, srch_req_valid_o |-> part_q.part.locked)
  `SX_ASSERT(CodeWordOwned,
             code_req_valid_o |-> code_owner == ({1'b0, code_req_addr_o} >= part_q.part.code_split))
  `SX_ASSERT(TickBatchOwned0,
             tick_batch_valid_i[0] |-> (tick_batch_mask_i[0] >> part_q.part.chan_split) == '0)
  `SX_ASSERT(
      TickBatchOwned1,
      tick_batch_valid_i[1] |-> (tick_batch_mask_i[1] & ~({NumChannels{1'b1}} << part_q.part.chan_split)) == '0)
  `SX_ASSERT(DumpChannelOwned,
             dump_valid_i |-> dump_i.client == ({1'b0, dump_i.chan} >= part_q.part.chan_split))
  `SX_ASSERT(
      BurstInsideWindow,
      m_awvalid_o |-> part_q.part.locked && m_awaddr_o[AxiAddrW-1:RecordBytesLog2] >= part_q.mem_base[m_awid_o] && m_awaddr_o[AxiAddrW-1:RecordBytesLog2] < part_q.mem_limit[m_awid_o])
  `SX_ASSERT(LockedWindowsApart, part_q.part.locked |-> windows_ok)
  `SX_ASSERT(PartitionOnlyFromClient0, !part_write[1])
  `SX_ASSERT(PartitionFixedAfterLock, part_q.part.locked |=> $stable(part_q))

endmodule
