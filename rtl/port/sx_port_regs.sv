// One client's register file behind its AXI4-Lite front end. Accesses are
// decoded in one cycle and executed in the next, where a channel page access
// becomes a host command to the scheduler and a code memory access becomes a
// request to the code memory. Client registers are answered at once.

`include "sx_assert.svh"

module sx_port_regs
  import sx_pkg::*;
  import sx_port_pkg::*;
#(
    parameter bit Client = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_awvalid_i,
    output logic                   s_awready_o,
    input  logic [  LiteAddrW-1:0] s_awaddr_i,
    input  logic                   s_wvalid_i,
    output logic                   s_wready_o,
    input  logic [  LiteDataW-1:0] s_wdata_i,
    input  logic [LiteDataW/8-1:0] s_wstrb_i,
    output logic                   s_bvalid_o,
    input  logic                   s_bready_i,
    output logic [            1:0] s_bresp_o,
    input  logic                   s_arvalid_i,
    output logic                   s_arready_o,
    input  logic [  LiteAddrW-1:0] s_araddr_i,
    output logic                   s_rvalid_o,
    input  logic                   s_rready_i,
    output logic [  LiteDataW-1:0] s_rdata_o,
    output logic [            1:0] s_rresp_o,

    input  part_cfg_t                   part_i,
    input  logic                        lock_ok_i,
    output logic                        part_write_o,
    output client_reg_e                 part_reg_o,
    output logic        [PartDataW-1:0] part_wdata_o,

    output logic                     cmd_valid_o,
    input  logic                     cmd_ready_i,
    output cmd_t                     cmd_o,
    input  logic                     rsp_valid_i,
    input  admit_e                   rsp_status_i,
    input  logic   [  LiteDataW-1:0] rsp_data_i,
    input  logic   [NumChannels-1:0] enabled_i,
    input  logic   [NumChannels-1:0] draining_i,
    input  logic   [   QuarterW-1:0] cost_i,

    output logic                 code_valid_o,
    input  logic                 code_ready_i,
    output logic                 code_we_o,
    output logic [CodeAddrW-1:0] code_addr_o,
    output logic [CodeWordW-1:0] code_wdata_o,
    input  logic                 code_rsp_valid_i,
    input  logic [CodeWordW-1:0] code_rdata_i,

    output ring_cfg_t                ring_o,
    output logic                     ring_write_o,
    output logic                     halt_clear_o,
    input  logic      [RingPtrW-1:0] wrptr_i,
    input  logic                     halted_i,
    input  logic                     idle_i,
    input  logic      [RingPtrW-1:0] drops_i,

    output logic                        srch_valid_o,
    input  logic                        srch_ready_i,
    output srch_req_t                   srch_o,
    input  logic                        srch_rsp_valid_i,
    input  srch_rsp_t                   srch_rsp_i,
    input  logic      [SearchSlots-1:0] srch_queued_i,

    input  logic [IrqW-1:0] cause_i,
    input  logic            interval_lost_i,
    output logic            irq_o,

    output tick_cfg_t tick_cfg_o,

    input sample_index_t count_i
);

  // Current access
  lite_state_e state_q;
  logic is_write_q;
  logic [LiteAddrW-1:0] addr_q;
  logic [LiteDataW-1:0] wdata_q;
  logic strobe_ok_q;

  // Ownership and decode of the current access
  logic locked;
  logic [ChanW:0] owned_chan_q;
  logic [ChanW-1:0] chan_offset_q;
  logic [CodeAddrW:0] owned_code_q;
  logic [CodeAddrW-1:0] code_offset_q;
  logic [NumChannels-1:0] own_mask_q;
  logic [QuarterW-1:0] own_quota_q;
  logic [RingBaseW-1:0] own_mem_base_q;
  logic [RingBaseW-1:0] own_mem_limit_q;
  logic region_client_q;
  logic region_chan_q;
  logic region_code_q;
  logic aligned_q;
  logic chan_owned_q;
  logic [ChanW-1:0] global_chan_q;
  logic [PageW-3:0] page_word_q;
  logic page_word_known_q;
  logic page_structural_q;
  logic page_live_cfg_q;
  logic page_state_q;
  logic fields_ok_q;
  logic code_check_q;
  logic [CodeAddrW:0] code_end_q;
  logic word_owned_q;
  logic [CodeAddrW-1:0] global_word_q;
  logic enable_chan_ok_q;
  logic [ChanW-1:0] enable_global_q;
  logic [ChanW:0] enabled_shift_q;
  logic [RingBaseW-1:0] fit_base_q;
  logic [RingEndW-1:0] fit_end_q;
  logic [RingBaseW-1:0] ring_base_q;
  logic [RingSizeW-1:0] ring_size_q;
  logic ring_enable_q;

  assign locked = part_i.part.locked;

  sx_port_decode #(
      .Client(Client)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .part_i           (part_i.part),
      .mem_base_i       (part_i.mem_base),
      .mem_limit_i      (part_i.mem_limit),
      .decode_i         (state_q == LiteDecode),
      .addr_i           (addr_q),
      .wdata_i          (wdata_q),
      .ring_base_i      (ring_base_q),
      .ring_size_i      (ring_size_q),
      .owned_chan_o     (owned_chan_q),
      .chan_offset_o    (chan_offset_q),
      .owned_code_o     (owned_code_q),
      .code_offset_o    (code_offset_q),
      .own_mask_o       (own_mask_q),
      .own_quota_o      (own_quota_q),
      .own_mem_base_o   (own_mem_base_q),
      .own_mem_limit_o  (own_mem_limit_q),
      .region_client_o  (region_client_q),
      .region_chan_o    (region_chan_q),
      .region_code_o    (region_code_q),
      .aligned_o        (aligned_q),
      .chan_owned_o     (chan_owned_q),
      .global_chan_o    (global_chan_q),
      .page_word_o      (page_word_q),
      .page_known_o     (page_word_known_q),
      .page_structural_o(page_structural_q),
      .page_live_cfg_o  (page_live_cfg_q),
      .page_state_o     (page_state_q),
      .fields_ok_o      (fields_ok_q),
      .code_check_o     (code_check_q),
      .code_end_o       (code_end_q),
      .word_owned_o     (word_owned_q),
      .global_word_o    (global_word_q),
      .enable_chan_ok_o (enable_chan_ok_q),
      .enable_global_o  (enable_global_q),
      .enabled_shift_o  (enabled_shift_q),
      .fit_base_o       (fit_base_q),
      .fit_end_o        (fit_end_q)
  );

  // Execute
  logic [ClientRegW-1:0] offset;
  logic job_fields_ok;
  logic [LiteDataW-1:0] job_rdata;
  logic job_ok;
  srch_job_t job;
  logic [LiteDataW-1:0] enabled_word;
  logic busy_structural;
  logic code_fits;
  logic ring_fits;

  assign offset = addr_q[ClientRegW-1:0];
  assign enabled_word = LiteDataW'((enabled_i & own_mask_q) >> enabled_shift_q);
  assign busy_structural = enabled_i[global_chan_q] || draining_i[global_chan_q];
  assign code_fits = !code_check_q || code_end_q <= owned_code_q;
  assign ring_fits = locked && fit_base_q >= own_mem_base_q && fit_end_q <= {1'b0, own_mem_limit_q};

  // Register file
  logic [RingPtrW-1:0] ring_rdptr_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [SampleCountW-LiteDataW-1:0] time_hi_q;
  logic [LostCountW-1:0] lost_count;
  logic [2:0] admit_status_q;
  logic tick_error;
  logic [LiteDataW-1:0] tick_rdata;

  // Execute outcome
  logic exec_error;
  logic exec_cmd;
  logic exec_code;
  logic [LiteDataW-1:0] exec_rdata;
  cmd_op_e exec_op;
  logic [ChanW-1:0] exec_chan;
  chan_reg_e exec_word;
  logic write_ring_base;
  logic write_ring_size;
  logic write_ring_rdptr;
  logic write_ring_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_threshold;
  logic write_partition;
  logic read_time_lo;
  logic write_job;
  logic write_tick;
  logic exec_search;
  srch_op_e search_op;
  logic search_refused;

  always_comb begin
    exec_error = 1'b0;
    exec_cmd = 1'b0;
    exec_code = 1'b0;
    exec_rdata = '0;
    exec_op = OpCfgRead;
    exec_chan = global_chan_q;
    exec_word = chan_reg_e'(page_word_q);
    write_ring_base = 1'b0;
    write_ring_size = 1'b0;
    write_ring_rdptr = 1'b0;
    write_ring_ctrl = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_threshold = 1'b0;
    write_partition = 1'b0;
    read_time_lo = 1'b0;
    write_job = 1'b0;
    write_tick = 1'b0;
    exec_search = 1'b0;
    search_op = SrchSubmit;
    search_refused = 1'b0;

    if (!aligned_q || (is_write_q && !strobe_ok_q)) begin
      exec_error = 1'b1;
    end else if (region_client_q) begin
      if (is_write_q) begin
        case (offset)
          RegPartChan, RegPartQuota0, RegPartQuota1, RegPartCode, RegPartSearchW, RegPartBusW,
              RegPartMem0Base, RegPartMem0Limit, RegPartMem1Base, RegPartMem1Limit: begin
            exec_error = Client != 1'b0 || locked;
            write_partition = !exec_error;
          end
          RegLock: begin
            exec_error = Client != 1'b0 || locked || (wdata_q[0] && !lock_ok_i);
            write_partition = !exec_error;
          end
          RegChEnable, RegChDisable: begin
            exec_error = !enable_chan_ok_q;
            exec_cmd = enable_chan_ok_q;
            exec_op = offset == RegChEnable ? OpEnable : OpDisable;
            exec_chan = enable_global_q;
            exec_word = RegMode;
          end
          RegRingBase: begin
            exec_error = ring_enable_q && !ring_fits;
            write_ring_base = !exec_error;
          end
          RegRingSize: begin
            exec_error = wdata_q[RingSizeW-1:0] > RingSizeW'(MaxRingSize) ||
                (ring_enable_q && !ring_fits);
            write_ring_size = !exec_error;
          end
          RegRingRdptr: write_ring_rdptr = 1'b1;
          RegRingCtrl: begin
            exec_error = wdata_q[RingEnableBit] && !ring_fits;
            write_ring_ctrl = !exec_error;
          end
          RegIrqStatus: write_irq_status = 1'b1;
          RegIrqEnable: write_irq_enable = 1'b1;
          RegIrqThreshold: write_threshold = 1'b1;
          RegTickStartLo, RegTickStartHi, RegTickPeriod, RegTickCtrl: begin
            exec_error = tick_error;
            write_tick = !exec_error;
          end
          RegJobCode, RegJobCodeRate, RegJobPhase, RegJobGrid, RegJobFreq, RegJobSpacing,
              RegJobThreshold, RegJobFlags: begin
            exec_error = !job_fields_ok;
            write_job  = !exec_error;
          end
          RegJobSubmit: begin
            exec_error = !locked || !job_ok;
            exec_search = !exec_error;
            search_refused = exec_error;
          end
          RegJobCancel: begin
            exec_error = !locked || (wdata_q & JobCancelReserved) != '0;
            exec_search = !exec_error;
            search_op = SrchCancel;
            search_refused = exec_error;
          end
          default: exec_error = 1'b1;
        endcase
      end else begin
        case (offset)
          RegId: exec_rdata = IdValue;
          RegClient: exec_rdata = LiteDataW'(Client);
          RegPartChan: exec_rdata = LiteDataW'(part_i.part.chan_split);
          RegPartQuota0: exec_rdata = LiteDataW'(part_i.part.quota0);
          RegPartQuota1: exec_rdata = LiteDataW'(part_i.part.quota1);
          RegPartCode: exec_rdata = LiteDataW'(part_i.part.code_split);
          RegPartSearchW: exec_rdata = LiteDataW'(part_i.search_weight);
          RegPartBusW: exec_rdata = LiteDataW'(part_i.bus_weight);
          RegPartMem0Base: exec_rdata = {part_i.mem_base[0], {RecordBytesLog2{1'b0}}};
          RegPartMem0Limit: exec_rdata = {part_i.mem_limit[0], {RecordBytesLog2{1'b0}}};
          RegPartMem1Base: exec_rdata = {part_i.mem_base[1], {RecordBytesLog2{1'b0}}};
          RegPartMem1Limit: exec_rdata = {part_i.mem_limit[1], {RecordBytesLog2{1'b0}}};
          RegLock: exec_rdata = LiteDataW'(locked);
          RegAllocChan: exec_rdata = LiteDataW'(owned_chan_q);
          RegAllocQuota: exec_rdata = LiteDataW'(own_quota_q);
          RegAllocCode: exec_rdata = LiteDataW'(owned_code_q);
          RegAllocMemBase: exec_rdata = {own_mem_base_q, {RecordBytesLog2{1'b0}}};
          RegAllocMemLimit: exec_rdata = {own_mem_limit_q, {RecordBytesLog2{1'b0}}};
          RegChEnable, RegChDisable: exec_rdata = '0;
          RegAdmitStatus: exec_rdata = LiteDataW'(admit_status_q);
          RegCost: exec_rdata = LiteDataW'(cost_i);
          RegEnabled0, RegEnabled1, RegEnabled2, RegEnabled3: exec_rdata = enabled_word;
          RegRingBase: exec_rdata = {ring_base_q, {RecordBytesLog2{1'b0}}};
          RegRingSize: exec_rdata = LiteDataW'(ring_size_q);
          RegRingRdptr: exec_rdata = ring_rdptr_q;
          RegRingWrptr: exec_rdata = wrptr_i;
          RegRingCtrl: begin
            exec_rdata = '0;
            exec_rdata[RingEnableBit] = ring_enable_q;
            exec_rdata[RingHaltedBit] = halted_i;
            exec_rdata[RingIdleBit] = idle_i;
          end
          RegRingDrops: exec_rdata = drops_i;
          RegLostIntervals: exec_rdata = lost_count;
          RegIrqStatus: exec_rdata = LiteDataW'(irq_status_q);
          RegIrqEnable: exec_rdata = LiteDataW'(irq_enable_q);
          RegIrqThreshold: exec_rdata = LiteDataW'(threshold_q);
          RegTimeLo: begin
            exec_rdata   = count_i[LiteDataW-1:0];
            read_time_lo = 1'b1;
          end
          RegTimeHi: exec_rdata = LiteDataW'(time_hi_q);
          RegBlock: exec_rdata = count_i[SampleCountW-1-:BlockW];
          RegTickStartLo, RegTickStartHi, RegTickPeriod, RegTickCtrl: exec_rdata = tick_rdata;
          RegJobCode, RegJobCodeRate, RegJobPhase, RegJobGrid, RegJobFreq, RegJobSpacing,
              RegJobThreshold, RegJobFlags, RegSearchStatus:
          exec_rdata = job_rdata;
          RegJobSubmit, RegJobCancel: exec_rdata = '0;
          default: exec_error = 1'b1;
        endcase
      end
    end else if (region_chan_q) begin
      if (!locked || !chan_owned_q || !page_word_known_q) begin
        exec_error = 1'b1;
      end else if (is_write_q) begin
        exec_error = page_state_q || !fields_ok_q || !code_fits ||
            (page_structural_q && busy_structural);
        exec_cmd = !exec_error;
        exec_op = page_structural_q || page_live_cfg_q ? OpCfgWrite : OpCtlWrite;
      end else begin
        exec_cmd = 1'b1;
        exec_op = page_state_q ? OpStateRead :
            page_structural_q || page_live_cfg_q ? OpCfgRead : OpCtlRead;
      end
    end else if (region_code_q) begin
      exec_error = !locked || !word_owned_q;
      exec_code  = !exec_error;
    end else begin
      exec_error = 1'b1;
    end
  end

  // Front end and access sequence
  logic [1:0] resp_q;
  logic [LiteDataW-1:0] rdata_q;
  cmd_t cmd_q;
  srch_req_t srch_q;
  logic code_we_q;
  logic [CodeAddrW-1:0] code_addr_q;

  sx_port_lite u_lite (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_awvalid_i     (s_awvalid_i),
      .s_awready_o     (s_awready_o),
      .s_awaddr_i      (s_awaddr_i),
      .s_wvalid_i      (s_wvalid_i),
      .s_wready_o      (s_wready_o),
      .s_wdata_i       (s_wdata_i),
      .s_wstrb_i       (s_wstrb_i),
      .s_bvalid_o      (s_bvalid_o),
      .s_bready_i      (s_bready_i),
      .s_bresp_o       (s_bresp_o),
      .s_arvalid_i     (s_arvalid_i),
      .s_arready_o     (s_arready_o),
      .s_araddr_i      (s_araddr_i),
      .s_rvalid_o      (s_rvalid_o),
      .s_rready_i      (s_rready_i),
      .s_rdata_o       (s_rdata_o),
      .s_rresp_o       (s_rresp_o),
      .exec_cmd_i      (exec_cmd),
      .exec_search_i   (exec_search),
      .exec_code_i     (exec_code),
      .cmd_ready_i     (cmd_ready_i),
      .rsp_valid_i     (rsp_valid_i),
      .srch_ready_i    (srch_ready_i),
      .srch_rsp_valid_i(srch_rsp_valid_i),
      .code_ready_i    (code_ready_i),
      .code_rsp_valid_i(code_rsp_valid_i),
      .resp_i          (resp_q),
      .rdata_i         (rdata_q),
      .state_o         (state_q),
      .is_write_o      (is_write_q),
      .addr_o          (addr_q),
      .wdata_o         (wdata_q),
      .strobe_ok_o     (strobe_ok_q)
  );

  // Command, code request and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= RespOkay;
      rdata_q <= '0;
      cmd_q <= '0;
      srch_q <= '0;
      code_we_q <= 1'b0;
      code_addr_q <= '0;
      admit_status_q <= '0;
    end else begin
      if (state_q == LiteExecute) begin
        resp_q <= exec_error ? RespSlvErr : RespOkay;
        rdata_q <= exec_error ? '0 : exec_rdata;
        cmd_q.src <= SrcHost;
        cmd_q.op <= exec_op;
        cmd_q.client <= Client;
        cmd_q.chan <= exec_chan;
        cmd_q.word <= exec_word;
        cmd_q.gen <= '0;
        cmd_q.data <= is_write_q && exec_op != OpEnable && exec_op != OpDisable ? wdata_q : '0;
        code_we_q <= is_write_q;
        code_addr_q <= global_word_q;
        srch_q.client <= Client;
        srch_q.op <= search_op;
        srch_q.slot <= search_op == SrchCancel ? wdata_q[SearchSlotW-1:0] : '0;
        srch_q.job <= search_op == SrchSubmit ? job : '0;
      end

      if (state_q == LiteSearchWait && srch_rsp_valid_i) begin
        resp_q  <= srch_rsp_i.status == JobAccepted ? RespOkay : RespSlvErr;
        rdata_q <= '0;
      end

      if (state_q == LiteCmdWait && rsp_valid_i) begin
        resp_q  <= rsp_status_i == AdmitAccepted ? RespOkay : RespSlvErr;
        rdata_q <= rsp_status_i == AdmitAccepted && !is_write_q ? rsp_data_i : '0;
        if (cmd_q.op == OpEnable || cmd_q.op == OpDisable) begin
          admit_status_q <= rsp_status_i;
        end
      end

      if (state_q == LiteCodeWait && code_rsp_valid_i) begin
        rdata_q <= is_write_q ? '0 : code_rdata_i;
      end
    end
  end

  // Search job staging and outcome
  logic search_answered;
  search_outcome_e search_outcome;

  assign search_answered = state_q == LiteSearchWait && srch_rsp_valid_i;

  always_comb begin
    search_outcome = SearchRefused;
    if (search_answered) begin
      case (srch_rsp_i.status)
        JobAccepted: search_outcome = SearchAccepted;
        JobQueueFull: search_outcome = SearchQueueFull;
        default: search_outcome = SearchNoSuchJob;
      endcase
    end
  end

  sx_port_job u_job (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .owned_chan_i(owned_chan_q),
      .chan_offset_i(chan_offset_q),
      .owned_code_i(owned_code_q),
      .code_offset_i(code_offset_q),
      .offset_i(offset),
      .wdata_i(wdata_q),
      .write_i(state_q == LiteExecute && write_job),
      .fields_ok_o(job_fields_ok),
      .rdata_o(job_rdata),
      .job_ok_o(job_ok),
      .job_o(job),
      .outcome_valid_i(search_answered || (state_q == LiteExecute && search_refused)),
      .outcome_i(search_outcome),
      .slot_valid_i(search_answered && srch_q.op == SrchSubmit && srch_rsp_i.status == JobAccepted),
      .slot_i(srch_rsp_i.slot),
      .queued_i(srch_queued_i)
  );

  // Client register writes
  logic admit_refused;

  assign admit_refused = state_q == LiteCmdWait && rsp_valid_i && cmd_q.op == OpEnable &&
      rsp_status_i != AdmitAccepted;

  sx_port_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .execute_i         (state_q == LiteExecute),
      .wdata_i           (wdata_q),
      .write_ring_base_i (write_ring_base),
      .write_ring_size_i (write_ring_size),
      .write_ring_rdptr_i(write_ring_rdptr),
      .write_ring_ctrl_i (write_ring_ctrl),
      .write_irq_status_i(write_irq_status),
      .write_irq_enable_i(write_irq_enable),
      .write_threshold_i (write_threshold),
      .read_time_lo_i    (read_time_lo),
      .count_hi_i        (count_i[SampleCountW-1:LiteDataW]),
      .cause_i           (cause_i),
      .admit_refused_i   (admit_refused),
      .interval_lost_i   (interval_lost_i),
      .ring_base_o       (ring_base_q),
      .ring_size_o       (ring_size_q),
      .ring_rdptr_o      (ring_rdptr_q),
      .ring_enable_o     (ring_enable_q),
      .irq_status_o      (irq_status_q),
      .irq_enable_o      (irq_enable_q),
      .threshold_o       (threshold_q),
      .time_hi_o         (time_hi_q),
      .lost_count_o      (lost_count),
      .irq_o             (irq_o)
  );

  // Measurement tick
  sx_port_tick_regs u_tick_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .write_i   (state_q == LiteExecute && write_tick),
      .offset_i  (offset),
      .wdata_i   (wdata_q),
      .error_o   (tick_error),
      .rdata_o   (tick_rdata),
      .tick_cfg_o(tick_cfg_o)
  );

  // Outputs
  assign part_write_o = state_q == LiteExecute && write_partition;
  assign part_reg_o = client_reg_e'(offset);
  assign part_wdata_o = wdata_q[PartDataW-1:0];

  assign cmd_valid_o = state_q == LiteCmd;
  assign cmd_o = cmd_q;

  assign srch_valid_o = state_q == LiteSearch;
  assign srch_o = srch_q;

  assign code_valid_o = state_q == LiteCode;
  assign code_we_o = code_we_q;
  assign code_addr_o = code_addr_q;
  assign code_wdata_o = wdata_q;

  assign ring_o.base = ring_base_q;
  assign ring_o.size = ring_size_q;
  assign ring_o.rdptr = ring_rdptr_q;
  assign ring_o.enable = ring_enable_q;
  assign ring_o.threshold = threshold_q;
  assign ring_write_o = state_q == LiteExecute &&
      (write_ring_base || write_ring_size || write_ring_rdptr || write_ring_ctrl);
  assign halt_clear_o = state_q == LiteExecute && write_ring_ctrl && wdata_q[RingHaltedBit];

  // Lane handshakes
  `SX_ASSERT(CmdHeld, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `SX_ASSERT(CodeHeld, code_valid_o && !code_ready_i |=> code_valid_o && $stable(code_addr_o)
                       && $stable(code_we_o))
  `SX_ASSERT(SearchHeld, srch_valid_o && !srch_ready_i |=> srch_valid_o && $stable(srch_o))
  `SX_ASSERT(LockNeverClears, locked |=> locked)
  `SX_ASSERT(
      EnabledRingInsideWindow,
      ring_enable_q |-> locked && ring_base_q >= own_mem_base_q && {1'b0, ring_base_q} + (RingEndW'(1) << ring_size_q) <= {1'b0, own_mem_limit_q})

endmodule
