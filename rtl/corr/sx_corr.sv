// The engine correlates one channel over one block per visit. A prepared
// visit waits in one of two slots, so the next one is prepared while the
// current one computes. A compute visit takes two setup cycles and 32 cycles of
// one ring word each, and a no-op or void visit sends a single empty token down
// the same pipeline. The last token of a visit starts the writeback and frees
// its slot.

`include "sx_assert.svh"

module sx_corr
  import sx_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  part_t                                       part_i,
    input  logic                                        visit_valid_i,
    output logic                                        visit_ready_o,
    input  visit_t                                      visit_i,
    // Ring slot state and read ports of the ingest
    input  logic        [RingBlocks-1:0][BlockTagW-1:0] blk_tag_i,
    input  logic        [RingBlocks-1:0]                blk_void_i,
    input  block_t                                      fill_block_i,
    output logic                                        raw_rd_en_o,
    output logic        [  RawAddrW-1:0]                raw_rd_addr_o,
    input  logic        [  RawWordW-1:0]                raw_rd_data_i,
    output logic                                        dec_rd_en_o,
    output logic        [  DecAddrW-1:0]                dec_rd_addr_o,
    input  logic        [  DecWordW-1:0]                dec_rd_data_i,
    // NCO state writeback, always accepted
    output logic                                        nco_wr_valid_o,
    output chan_t                                       nco_wr_chan_o,
    output nco_t                                        nco_wr_data_o,
    // Closed epochs, no backpressure
    output logic                                        dump_valid_o,
    output dump_t                                       dump_o,
    // Tick latch, no backpressure
    output logic                                        tick_valid_o,
    output tick_latch_t                                 tick_o,
    // Host code memory port
    input  logic                                        code_req_valid_i,
    output logic                                        code_req_ready_o,
    input  logic                                        code_req_we_i,
    input  logic        [ CodeAddrW-1:0]                code_req_addr_i,
    input  logic        [ CodeWordW-1:0]                code_req_wdata_i,
    output logic                                        code_rsp_valid_o,
    output logic        [ CodeWordW-1:0]                code_rsp_rdata_o,
    // Search replica reads
    input  logic                                        search_req_valid_i,
    output logic                                        search_req_ready_o,
    input  logic        [ CodeAddrW-1:0]                search_req_addr_i,
    output logic                                        search_rsp_valid_o,
    output logic        [ CodeWordW-1:0]                search_rsp_rdata_o,
    // Block post lost in the scheduler
    input  logic                                        lost_valid_i,
    input  block_t                                      lost_block_i,
    // Overwritten block report to the client ports
    output logic                                        overrun_valid_o,
    output block_t                                      overrun_block_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned CycleW = $clog2(ComputeCycles);
  localparam int unsigned RunFracW = CodeFracW + 6;
  localparam int unsigned WipeW = DecSampleW + 4;
  localparam int unsigned LaneIndexW = $clog2(LanesPerWord);
  localparam int unsigned TickSampleW = $clog2(BlockSamples);
  localparam int unsigned DecBlockShift = $clog2(BlockSamples / 4 / LanesPerWord);
  localparam int unsigned DecGroupBlocks = 4;
  localparam int unsigned CyclesPerDecBlock = ComputeCycles / DecGroupBlocks;

  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotReady  = 2'd1,
    SlotActive = 2'd2
  } slot_state_e;

  typedef enum logic [1:0] {
    IssueIdle  = 2'd0,
    IssueLanes = 2'd1,
    IssueRun   = 2'd2
  } issue_state_e;

  // Preparation
  logic  prep_valid;
  logic  prep_ready;
  prep_t prep;

  sx_corr_prep u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .part_i            (part_i),
      .visit_valid_i     (visit_valid_i),
      .visit_ready_o     (visit_ready_o),
      .visit_i           (visit_i),
      .blk_tag_i         (blk_tag_i),
      .blk_void_i        (blk_void_i),
      .fill_block_i      (fill_block_i),
      .lost_valid_i      (lost_valid_i),
      .lost_block_i      (lost_block_i),
      .overrun_valid_o   (overrun_valid_o),
      .overrun_block_o   (overrun_block_o),
      .prep_valid_o      (prep_valid),
      .prep_ready_i      (prep_ready),
      .prep_o            (prep),
      .code_req_valid_i  (code_req_valid_i),
      .code_req_ready_o  (code_req_ready_o),
      .code_req_we_i     (code_req_we_i),
      .code_req_addr_i   (code_req_addr_i),
      .code_req_wdata_i  (code_req_wdata_i),
      .code_rsp_valid_o  (code_rsp_valid_o),
      .code_rsp_rdata_o  (code_rsp_rdata_o),
      .search_req_valid_i(search_req_valid_i),
      .search_req_ready_o(search_req_ready_o),
      .search_req_addr_i (search_req_addr_i),
      .search_rsp_valid_o(search_rsp_valid_o),
      .search_rsp_rdata_o(search_rsp_rdata_o)
  );

  // Visit slots
  slot_state_e [NumSlots-1:0] slot_state_q;
  slot_state_e [NumSlots-1:0] slot_state_d;
  prep_t slot_q[NumSlots];
  logic fill_ptr_q;
  logic issue_ptr_q;
  logic issue_ptr_d;
  logic accept;

  assign prep_ready = slot_state_q[fill_ptr_q] == SlotFree;
  assign accept = prep_valid && prep_ready;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_q[fill_ptr_q] <= prep;
    end
  end

  // Issue control
  issue_state_e issue_state_q;
  issue_state_e issue_state_d;
  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] cycle_d;
  // The issue side reads the replica fields of the visit only
  // verilator lint_off UNUSEDSIGNAL
  prep_t issue_visit;
  prep_t issue_visit_q;
  // verilator lint_on UNUSEDSIGNAL
  logic issue_ready;
  logic issue_compute;
  logic issue_start;
  logic setup;
  logic load;
  logic run;
  logic token_valid;
  logic token_first;
  logic token_last;
  logic [CycleW-1:0] last_cycle;

  // Issue copy of the slot
  // The lanes' sign logic sits behind a wide slot multiplexer, so we select
  // the slot one cycle early from the next issue pointer and keep a copy. It
  // always equals slot_q[issue_ptr_q], and synthesis drops its unread bits.
  always_ff @(posedge clk_i) begin
    issue_visit_q <= accept && fill_ptr_q == issue_ptr_d ? prep : slot_q[issue_ptr_d];
  end

  assign issue_visit = issue_visit_q;
  assign issue_ready = issue_state_q == IssueIdle && slot_state_q[issue_ptr_q] == SlotReady;
  assign issue_compute = issue_visit.mode == VisitCompute;
  assign issue_start = issue_ready;
  assign setup = issue_ready && issue_compute;
  assign load = issue_state_q == IssueLanes;
  assign run = issue_state_q == IssueRun;

  // A no-op or void visit is one token that carries no samples
  assign token_valid = run || (issue_ready && !issue_compute);
  assign token_first = !run || cycle_q == '0;
  assign token_last = !run || cycle_q == last_cycle;

  // A short decimated visit runs eight cycles per block
  assign last_cycle = issue_visit.decim ?
      CycleW'(32'(issue_visit.blocks) * CyclesPerDecBlock - 1) : CycleW'(ComputeCycles - 1);

  always_comb begin
    issue_state_d = issue_state_q;
    issue_ptr_d   = issue_ptr_q;
    cycle_d       = cycle_q;

    unique case (issue_state_q)
      IssueIdle: begin
        if (issue_ready) begin
          if (issue_compute) begin
            issue_state_d = IssueLanes;
          end else begin
            issue_ptr_d = !issue_ptr_q;
          end
        end
      end
      IssueLanes: begin
        issue_state_d = IssueRun;
        cycle_d = '0;
      end
      IssueRun: begin
        cycle_d = cycle_q + 1'b1;
        if (cycle_q == last_cycle) begin
          issue_state_d = IssueIdle;
          issue_ptr_d   = !issue_ptr_q;
        end
      end
      default: begin
        issue_state_d = IssueIdle;
      end
    endcase
  end

  // Slot states
  logic done_valid;
  logic done_slot;

  always_comb begin
    slot_state_d = slot_state_q;
    if (accept) begin
      slot_state_d[fill_ptr_q] = SlotReady;
    end
    if (issue_start) begin
      slot_state_d[issue_ptr_q] = SlotActive;
    end
    if (done_valid) begin
      slot_state_d[done_slot] = SlotFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q  <= {NumSlots{SlotFree}};
      fill_ptr_q    <= 1'b0;
      issue_ptr_q   <= 1'b0;
      issue_state_q <= IssueIdle;
      cycle_q       <= '0;
    end else begin
      slot_state_q  <= slot_state_d;
      fill_ptr_q    <= fill_ptr_q ^ accept;
      issue_ptr_q   <= issue_ptr_d;
      issue_state_q <= issue_state_d;
      cycle_q       <= cycle_d;
    end
  end

  // Ring reads
  logic [RawAddrW-1:0] raw_addr_q;
  logic [DecAddrW-1:0] dec_addr_q;
  logic [$clog2(RingBlocks)-1:0] first_block;

  assign first_block = issue_visit.block[$clog2(
      RingBlocks
  )-1:0] - ($clog2(
      RingBlocks
  ))'(issue_visit.blocks - 1'b1);

  always_ff @(posedge clk_i) begin
    if (load) begin
      raw_addr_q <= {first_block, CycleW'(0)};
      dec_addr_q <= {first_block, DecBlockShift'(0)};
    end else if (run) begin
      raw_addr_q <= raw_addr_q + 1'b1;
      dec_addr_q <= dec_addr_q + 1'b1;
    end
  end

  assign raw_rd_en_o   = run && !issue_visit.decim;
  assign raw_rd_addr_o = raw_addr_q;
  assign dec_rd_en_o   = run && issue_visit.decim;
  assign dec_rd_addr_o = dec_addr_q;

  // Lanes
  logic [LanesPerWord-1:0][CarrPhaseW-1:0] lane_phase;
  logic [LanesPerWord-1:0][RunFracW-1:0] lane_frac;
  logic wipe_valid;
  logic wipe_slot;
  logic wipe_first;
  logic wipe_last;
  logic wipe_compute;
  logic [LanesPerWord-1:0][WipeW-1:0] wipe_i;
  logic [LanesPerWord-1:0][WipeW-1:0] wipe_q;
  logic [LanesPerWord-1:0][WipeW-1:0] wipe_neg_i;
  logic [LanesPerWord-1:0][WipeW-1:0] wipe_neg_q;
  logic [LanesPerWord-1:0][NumCorr-1:0] wipe_negate;
  logic [LanesPerWord-1:0] wipe_new_epoch;

  sx_corr_lanes u_lanes (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .setup_i            (setup),
      .load_i             (load),
      .advance_i          (run),
      .carr_step_i        (issue_visit.carr_step),
      .code_step_i        (issue_visit.code_step),
      .carr_phase_i       (issue_visit.nco.carr_phase),
      .code_frac_i        (issue_visit.nco.code_frac),
      .boc_i              (issue_visit.boc),
      .chip_zero_i        (issue_visit.nco.code_chip == '0),
      .chips_to_wrap_i    (issue_visit.chips_to_wrap),
      .chips_to_boundary_i(issue_visit.chips_to_boundary),
      .pilot_window_i     (issue_visit.pilot_window),
      .data_window_i      (issue_visit.data_window),
      .sec_window_i       (issue_visit.sec_window),
      .iss_valid_i        (token_valid),
      .iss_slot_i         (issue_ptr_q),
      .iss_first_i        (token_first),
      .iss_last_i         (token_last),
      .iss_compute_i      (run),
      .iss_decim_i        (issue_visit.decim),
      .raw_data_i         (raw_rd_data_i),
      .dec_data_i         (dec_rd_data_i),
      .lane_phase_o       (lane_phase),
      .lane_frac_o        (lane_frac),
      .wipe_valid_o       (wipe_valid),
      .wipe_slot_o        (wipe_slot),
      .wipe_first_o       (wipe_first),
      .wipe_last_o        (wipe_last),
      .wipe_compute_o     (wipe_compute),
      .wipe_i_o           (wipe_i),
      .wipe_q_o           (wipe_q),
      .wipe_neg_i_o       (wipe_neg_i),
      .wipe_neg_q_o       (wipe_neg_q),
      .wipe_negate_o      (wipe_negate),
      .wipe_new_epoch_o   (wipe_new_epoch)
  );

  // Tick sample and decimated correction
  logic [CarrPhaseW-1:0] tick_phase_q[NumSlots];
  logic [RunFracW-1:0] tick_frac_q[NumSlots];
  logic [CodeFracW-1:0] tick_code_delta_q[NumSlots];
  logic [CarrPhaseW-1:0] tick_phase_delta_q[NumSlots];
  logic [TickSampleW-1:0] tick_sample;
  logic tick_capture;
  logic [CodeFracW:0] code_step_triple;
  logic signed [CarrPhaseW+1:0] carr_step_triple;

  assign tick_sample = issue_visit.decim ? issue_visit.tick_offset[2+:TickSampleW] :
      issue_visit.tick_offset[0+:TickSampleW];
  assign tick_capture = run && issue_visit.tick && cycle_q == tick_sample[LaneIndexW+:CycleW];
  assign code_step_triple = (CodeFracW + 1)'(issue_visit.code_step) +
      ((CodeFracW + 1)'(issue_visit.code_step) << 1);
  assign carr_step_triple = (CarrPhaseW + 2)'($signed(
      issue_visit.carr_step
  )) + ((CarrPhaseW + 2)'($signed(
      issue_visit.carr_step
  )) <<< 1);

  always_ff @(posedge clk_i) begin
    if (setup) begin
      tick_code_delta_q[issue_ptr_q] <= issue_visit.decim ? CodeFracW'(code_step_triple >> 3) : '0;
      tick_phase_delta_q[issue_ptr_q] <= issue_visit.decim ?
          CarrPhaseW'(carr_step_triple >>> 3) : '0;
    end
    if (tick_capture) begin
      tick_phase_q[issue_ptr_q] <= lane_phase[tick_sample[LaneIndexW-1:0]];
      tick_frac_q[issue_ptr_q]  <= lane_frac[tick_sample[LaneIndexW-1:0]];
    end
  end

  // Carrier frequency after the rate step
  logic [CarrFreqW-1:0] end_freq_q  [NumSlots];
  logic [CarrFreqW-1:0] rate_step;
  logic [CarrFreqW-1:0] rate_step_q;

  assign rate_step = CarrFreqW'($signed(issue_visit.carr_rate)) * CarrFreqW'(issue_visit.blocks);

  // The product and the sum take one cycle each, at setup and at load
  always_ff @(posedge clk_i) begin
    if (setup) begin
      rate_step_q <= rate_step;
    end
    if (load) begin
      end_freq_q[issue_ptr_q] <= issue_visit.nco.carr_freq + rate_step_q;
    end
  end

  // End of visit, read from lane 0 once it has passed sample 256
  logic end_capture_q;
  logic end_slot_q;
  logic [CarrPhaseW-1:0] end_phase_q[NumSlots];
  logic [RunFracW-1:0] end_frac_q[NumSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_capture_q <= 1'b0;
      end_slot_q    <= 1'b0;
    end else begin
      end_capture_q <= run && cycle_q == last_cycle;
      end_slot_q    <= issue_ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_capture_q) begin
      end_phase_q[end_slot_q] <= lane_phase[0];
      end_frac_q[end_slot_q]  <= lane_frac[0];
    end
  end

  // Record of a visit in its slot, as the writeback takes it
  typedef struct packed {
    prep_t                 visit;
    logic [CarrPhaseW-1:0] end_phase;
    logic [CarrFreqW-1:0]  end_freq;
    logic [RunFracW-1:0]   end_frac;
    logic [CarrPhaseW-1:0] tick_phase;
    logic [RunFracW-1:0]   tick_frac;
    logic [CodeFracW-1:0]  tick_code_delta;
    logic [CarrPhaseW-1:0] tick_phase_delta;
  } slot_record_t;

  // Accumulators
  // The slot of a finished visit selects its whole record for the
  // writeback, so every 64-bit slice of the selection reads its own copy of
  // the slot from the accumulators.
  localparam int unsigned SlotRecordW = $bits(slot_record_t);
  localparam int unsigned SlotSliceW = 64;
  localparam int unsigned NumSlotSlices = (SlotRecordW + SlotSliceW - 1) / SlotSliceW;

  logic [NumSlotSlices-1:0] done_slot_rep;
  corr_t [NumSlots-1:0][NumCorr-1:0] init_acc;
  logic [NumSlots-1:0] init_sat;
  corr_t [NumCorr-1:0] old_acc;
  logic old_sat;
  corr_t [NumCorr-1:0] new_acc;
  logic new_sat;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_init
    assign init_acc[slot] = slot_q[slot].nco.acc;
    assign init_sat[slot] = slot_q[slot].nco.epoch_sat;
  end

  sx_corr_acc #(
      .NumSlotReps(NumSlotSlices)
  ) u_acc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_valid_i    (wipe_valid),
      .wipe_slot_i     (wipe_slot),
      .wipe_first_i    (wipe_first),
      .wipe_last_i     (wipe_last),
      .wipe_compute_i  (wipe_compute),
      .wipe_i_i        (wipe_i),
      .wipe_q_i        (wipe_q),
      .wipe_neg_i_i    (wipe_neg_i),
      .wipe_neg_q_i    (wipe_neg_q),
      .wipe_negate_i   (wipe_negate),
      .wipe_new_epoch_i(wipe_new_epoch),
      .init_acc_i      (init_acc),
      .init_sat_i      (init_sat),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_slot_rep_o (done_slot_rep),
      .old_acc_o       (old_acc),
      .old_sat_o       (old_sat),
      .new_acc_o       (new_acc),
      .new_sat_o       (new_sat)
  );

  // Record of the finished visit, selected slice by slice

  slot_record_t [NumSlots-1:0] slot_record;
  slot_record_t done_record;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_record
    assign slot_record[slot] = '{
            visit: slot_q[slot],
            end_phase: end_phase_q[slot],
            end_freq: end_freq_q[slot],
            end_frac: end_frac_q[slot],
            tick_phase: tick_phase_q[slot],
            tick_frac: tick_frac_q[slot],
            tick_code_delta: tick_code_delta_q[slot],
            tick_phase_delta: tick_phase_delta_q[slot]
        };
  end

  for (genvar slice = 0; slice < NumSlotSlices; slice++) begin : gen_record_select
    localparam int unsigned Low = slice * SlotSliceW;
    localparam int unsigned Width = SlotRecordW - Low < SlotSliceW ? SlotRecordW - Low : SlotSliceW;

    assign done_record[Low+:Width] = slot_record[done_slot_rep[slice]][Low+:Width];
  end

  // Writeback
  sx_corr_wb u_wb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .done_valid_i      (done_valid),
      .visit_i           (done_record.visit),
      .end_phase_i       (done_record.end_phase),
      .end_freq_i        (done_record.end_freq),
      .end_frac_i        (done_record.end_frac),
      .tick_phase_i      (done_record.tick_phase),
      .tick_frac_i       (done_record.tick_frac),
      .tick_code_delta_i (done_record.tick_code_delta),
      .tick_phase_delta_i(done_record.tick_phase_delta),
      .old_acc_i         (old_acc),
      .old_sat_i         (old_sat),
      .new_acc_i         (new_acc),
      .new_sat_i         (new_sat),
      .nco_wr_valid_o    (nco_wr_valid_o),
      .nco_wr_chan_o     (nco_wr_chan_o),
      .nco_wr_data_o     (nco_wr_data_o),
      .dump_valid_o      (dump_valid_o),
      .dump_o            (dump_o),
      .tick_valid_o      (tick_valid_o),
      .tick_o            (tick_o)
  );

  // Invariants
`ifdef SX_ASSERTIONS_ON
  // Longest time from the start of a visit's issue to its writeback
  localparam int unsigned MaxVisitCycles = ComputeCycles + 12;

  logic [$clog2(RingBlocks)-1:0] dec_block_distance;
  logic [$clog2(NumSlots+2)-1:0] outstanding_q;

  assign dec_block_distance = dec_rd_addr_o[DecAddrW-1-:$clog2(RingBlocks)] - first_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + accept - nco_wr_valid_o;
    end
  end

  `SX_ASSERT(PrepHeld, prep_valid && !prep_ready |=> prep_valid && $stable(prep))
  `SX_ASSERT(IssueCopyMatches,
             slot_state_q[issue_ptr_q] != SlotFree |-> issue_visit_q == slot_q[issue_ptr_q])
  `SX_ASSERT(RunOnActiveSlot, run || load |-> slot_state_q[issue_ptr_q] == SlotActive)
  `SX_ASSERT(AcceptIntoFreeSlot, accept |-> slot_state_q[fill_ptr_q] == SlotFree)
  `SX_ASSERT(WritebackOfActiveSlot, done_valid |-> slot_state_q[done_slot] == SlotActive)
  `SX_ASSERT(WritebackNotDuringIssue, done_valid && (run || load) |-> done_slot != issue_ptr_q)
  `SX_ASSERT(OutstandingBounded, 32'(outstanding_q) <= NumSlots + 1)
  `SX_ASSERT(RawReadInBlock, raw_rd_en_o |-> raw_rd_addr_o[RawAddrW-1-:$clog2(RingBlocks)
                             ] == first_block)
  `SX_ASSERT(DecReadInGroup, dec_rd_en_o |-> 32'(dec_block_distance) < DecGroupBlocks)
  `SX_ASSERT(OneRingRead, !(raw_rd_en_o && dec_rd_en_o))
  `SX_ASSERT(
      TickInVisit,
      issue_start && issue_visit.tick |-> (issue_visit.decim ? issue_visit.tick_offset[1:0] == '0 : issue_visit.tick_offset < 10'(BlockSamples)))

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot_checks
    `SX_ASSERT(WritebackInBound,
               issue_start && issue_ptr_q == 1'(slot) |->
                                 ##[1:MaxVisitCycles] done_valid && done_slot == 1'(slot))
  end

  `SX_ASSERT_KNOWN(IssueStateKnown, issue_state_q)
  `SX_ASSERT_KNOWN(SlotStateKnown, slot_state_q)
  `SX_ASSERT_KNOWN(RingEnableKnown, {raw_rd_en_o, dec_rd_en_o})
`endif

endmodule
