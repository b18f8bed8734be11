// Search engine top. Jobs wait in per-client queues, and weighted deficit
// round robin picks the next one whenever the datapath is free. We decide
// there whether the job captures a new snapshot or reuses the stored one,
// which only its own client's latest capture allows. After the datapath, a
// detection may go through the fine-frequency FFT and the hand-over before
// its result record leaves, and a cancel stops whichever stage holds the job.

`include "sx_assert.svh"

module sx_search
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  part_t                                           part_i,
    input  logic          [NumClients-1:0][            7:0] search_weight_i,
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  srch_req_t                                       req_i,
    output logic                                            rsp_valid_o,
    output srch_rsp_t                                       rsp_o,
    output logic          [NumClients-1:0][SearchSlots-1:0] queued_o,
    input  logic                                            snap_valid_i,
    input  snap_tap_t                                       snap_i,
    input  logic                                            snap_cut_i,
    input  sample_index_t                                   count_i,
    output logic                                            code_req_valid_o,
    input  logic                                            code_req_ready_i,
    output logic          [ CodeAddrW-1:0]                  code_req_addr_o,
    input  logic                                            code_rsp_valid_i,
    input  logic          [ CodeWordW-1:0]                  code_rsp_rdata_i,
    output logic                                            cmd_valid_o,
    input  logic                                            cmd_ready_i,
    output cmd_t                                            cmd_o,
    input  logic                                            rsp_valid_i,
    input  rsp_t                                            rsp_i,
    output logic                                            rec_valid_o,
    input  logic                                            rec_ready_i,
    output record_t                                         rec_o
);

  typedef enum logic [2:0] {
    RunIdle,
    RunIssue,
    RunCore,
    RunFine,
    RunHandover,
    RunRecord
  } run_state_e;

  run_state_e state_q;
  srch_job_t job_q;
  logic client_q;
  logic [SearchSlotW-1:0] slot_q;
  logic capture_q;
  logic cancel_q;
  logic cancel_sent_q;
  core_result_t result_q;
  logic fine_valid_q;
  logic handover_started_q;
  logic handover_ran_q;
  logic signed [31:0] fine_hz_q;

  // Snapshot tag
  logic tag_valid_q;
  logic tag_client_q;

  // Queue
  logic [NumClients-1:0] head_valid;
  logic [NumClients-1:0] head_more;
  logic [NumClients-1:0][SearchSlotW-1:0] head_slot;
  srch_job_t [NumClients-1:0] head_job;
  cost_t [NumClients-1:0] head_cost;
  logic [NumClients-1:0] head_reuse;
  pass_cost_t [NumClients-1:0] head_pass;
  cost_t [NumClients-1:0] pick_cost;
  logic [NumClients-1:0] head_capture;
  logic dispatch;
  logic dispatch_client;
  logic finish;
  logic cancel_run;
  logic drop_valid;
  logic drop_client;
  logic [SearchSlotW-1:0] drop_slot;
  srch_job_t drop_job;
  logic drop_take;
  deficit_t [NumClients-1:0] unused_deficit;

  // Datapath
  logic core_job_ready;
  logic core_cancel;
  logic core_done;
  core_result_t core_result;
  logic stage_valid;
  stage_e stage;
  logic sub_valid;
  logic [5:0] sub_index;
  logic signed [SubW-1:0] sub_i;
  logic signed [SubW-1:0] sub_q;

  // Fine frequency and hand-over
  logic fine_collected;
  logic fine_start;
  logic fine_busy;
  logic fine_done;
  logic signed [31:0] fine_hz;
  logic handover_start;
  logic handover_done;
  logic handover_attempted;
  admit_e handover_outcome;
  logic [StepW-1:0] handover_refused_step;
  handover_t handover_projected;

  // Result
  search_rec_t record;
  logic record_ready;

  sx_search_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .queued_o         (queued_o),
      .head_valid_o     (head_valid),
      .head_more_o      (head_more),
      .head_slot_o      (head_slot),
      .head_job_o       (head_job),
      .head_cost_o      (head_cost),
      .head_reuse_o     (head_reuse),
      .head_pass_o      (head_pass),
      .dispatch_i       (dispatch),
      .dispatch_client_i(dispatch_client),
      .finish_i         (finish),
      .finish_client_i  (client_q),
      .finish_slot_i    (slot_q),
      .cancel_run_o     (cancel_run),
      .drop_valid_o     (drop_valid),
      .drop_client_o    (drop_client),
      .drop_slot_o      (drop_slot),
      .drop_job_o       (drop_job),
      .drop_take_i      (drop_take)
  );

  // Capture or reuse, and the cost that goes with it
  cost_t [NumClients-1:0] fixed_cost;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      head_capture[c] = !head_reuse[c] || !tag_valid_q || tag_client_q != 1'(c);
      fixed_cost[c]   = CostW'(head_capture[c] ? JobPrice + CapturePrice : JobPrice);
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_pick_cost
    sx_search_add_select #(
        .Width(CostW)
    ) u_pick_cost (
        .a_i    (head_cost[c]),
        .b_i    (fixed_cost[c]),
        .carry_i(1'b0),
        .sum_o  (pick_cost[c])
    );
  end

  sx_search_wdrr u_wdrr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (search_weight_i),
      .backlog_i     (head_valid),
      .more_i        (head_more),
      .cost_i        (pick_cost),
      .price_i       (head_cost),
      .pass_i        (head_pass),
      .stage_valid_i (stage_valid),
      .stage_i       (stage),
      .boundary_i    (finish),
      .pick_i        (state_q == RunIdle),
      .grant_o       (dispatch),
      .grant_client_o(dispatch_client),
      .deficit_o     (unused_deficit)
  );

  sx_search_core u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (state_q == RunIssue),
      .job_ready_o     (core_job_ready),
      .job_i           (job_q),
      .job_client_i    (client_q),
      .job_capture_i   (capture_q),
      .cancel_i        (core_cancel),
      .done_valid_o    (core_done),
      .done_o          (core_result),
      .stage_valid_o   (stage_valid),
      .stage_o         (stage),
      .sub_valid_o     (sub_valid),
      .sub_index_o     (sub_index),
      .sub_i_o         (sub_i),
      .sub_q_o         (sub_q),
      .snap_valid_i    (snap_valid_i),
      .snap_i          (snap_i),
      .snap_cut_i      (snap_cut_i),
      .code_req_valid_o(code_req_valid_o),
      .code_req_ready_i(code_req_ready_i),
      .code_req_addr_o (code_req_addr_o),
      .code_rsp_valid_i(code_rsp_valid_i),
      .code_rsp_rdata_i(code_rsp_rdata_i)
  );

  assign core_cancel = state_q == RunCore && cancel_q && !cancel_sent_q;

  sx_search_fine u_fine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (dispatch),
      .sub_valid_i(sub_valid),
      .sub_index_i(sub_index),
      .sub_i_i    (sub_i),
      .sub_q_i    (sub_q),
      .collected_o(fine_collected),
      .start_i    (fine_start),
      .abort_i    (cancel_run),
      .busy_o     (fine_busy),
      .done_o     (fine_done),
      .fine_hz_o  (fine_hz)
  );

  sx_search_handover u_handover (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count_i),
      .start_i       (handover_start),
      .abort_i       (cancel_run && state_q == RunHandover),
      .job_i         (job_q),
      .client_i      (client_q),
      .result_i      (result_q),
      .fine_valid_i  (fine_valid_q),
      .fine_hz_i     (fine_hz_q),
      .done_o        (handover_done),
      .attempted_o   (handover_attempted),
      .outcome_o     (handover_outcome),
      .refused_step_o(handover_refused_step),
      .projected_o   (handover_projected),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd_o),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i)
  );

  // Stage after the datapath
  logic wants_fine;
  logic wants_handover;
  logic core_ok;

  assign core_ok = core_result.detected && !core_result.cancelled &&
      !core_result.invalid_snap && !cancel_q;
  assign wants_fine = core_ok && job_q.fine && fine_collected;
  assign wants_handover = job_q.handover && result_q.detected && !result_q.cancelled &&
      !result_q.invalid_snap && !cancel_q;
  assign fine_start = state_q == RunCore && core_done && wants_fine;
  // The hand-over starts in its first cycle, after the fine result is stored
  assign handover_start = state_q == RunHandover && !handover_started_q;
  assign finish = state_q == RunRecord && record_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= RunIdle;
      job_q              <= '0;
      client_q           <= 1'b0;
      slot_q             <= '0;
      capture_q          <= 1'b0;
      cancel_q           <= 1'b0;
      cancel_sent_q      <= 1'b0;
      result_q           <= '0;
      fine_valid_q       <= 1'b0;
      fine_hz_q          <= '0;
      handover_started_q <= 1'b0;
      handover_ran_q     <= 1'b0;
      tag_valid_q        <= 1'b0;
      tag_client_q       <= 1'b0;
    end else begin
      if (cancel_run && state_q != RunIdle) begin
        cancel_q <= 1'b1;
      end
      if (core_cancel) begin
        cancel_sent_q <= 1'b1;
      end
      handover_started_q <= state_q == RunHandover;
      if (handover_start) begin
        handover_ran_q <= 1'b1;
      end

      case (state_q)
        RunIdle: begin
          if (dispatch) begin
            job_q          <= head_job[dispatch_client];
            client_q       <= dispatch_client;
            slot_q         <= head_slot[dispatch_client];
            capture_q      <= head_capture[dispatch_client];
            cancel_q       <= 1'b0;
            cancel_sent_q  <= 1'b0;
            fine_valid_q   <= 1'b0;
            fine_hz_q      <= '0;
            handover_ran_q <= 1'b0;
            state_q        <= RunIssue;
            // The old snapshot is gone as soon as a capture starts
            if (head_capture[dispatch_client]) begin
              tag_valid_q <= 1'b0;
            end
          end
        end

        RunIssue: begin
          if (core_job_ready) begin
            state_q <= RunCore;
          end
        end

        RunCore: begin
          if (core_done) begin
            result_q <= core_result;
            if (capture_q) begin
              tag_valid_q  <= !core_result.invalid_snap && !core_result.cancelled;
              tag_client_q <= client_q;
            end
            if (wants_fine) begin
              state_q <= RunFine;
            end else if (core_ok && job_q.handover) begin
              state_q <= RunHandover;
            end else begin
              state_q <= RunRecord;
            end
          end
        end

        RunFine: begin
          if (cancel_run) begin
            state_q <= RunRecord;
          end else if (fine_done) begin
            fine_valid_q <= 1'b1;
            fine_hz_q    <= fine_hz;
            state_q      <= wants_handover ? RunHandover : RunRecord;
          end
        end

        RunHandover: begin
          if (handover_done) begin
            state_q <= RunRecord;
          end
        end

        RunRecord: begin
          if (record_ready) begin
            state_q <= RunIdle;
          end
        end

        default: state_q <= RunIdle;
      endcase
    end
  end

  // Result record
  always_comb begin
    record = '0;
    record.detected = result_q.detected;
    record.cancelled = result_q.cancelled || cancel_q;
    record.invalid_snap = result_q.invalid_snap;
    record.slot = slot_q;
    record.client = client_q;
    record.handover = job_q.handover;
    record.attempted = handover_ran_q && handover_attempted;
    record.fine_valid = fine_valid_q;
    record.captured = capture_q;
    record.chan = job_q.handover_chan;
    record.outcome = handover_outcome;
    record.refused_step = handover_refused_step;
    record.core = result_q;
    record.fine_hz = fine_hz_q;
    record.projected = handover_projected;
    if (!record.attempted) begin
      record.outcome = AdmitAccepted;
      record.refused_step = StepNone;
      record.projected = '0;
    end
  end

  sx_search_result u_result (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .part_i       (part_i),
      .job_valid_i  (state_q == RunRecord),
      .job_ready_o  (record_ready),
      .job_i        (record),
      .drop_valid_i (drop_valid),
      .drop_take_o  (drop_take),
      .drop_client_i(drop_client),
      .drop_slot_i  (drop_slot),
      .drop_job_i   (drop_job),
      .rec_valid_o  (rec_valid_o),
      .rec_ready_i  (rec_ready_i),
      .rec_o        (rec_o)
  );

  // Handshakes and invariants
  `SX_ASSERT(DispatchWhenIdle, dispatch |-> state_q == RunIdle)
  // The queue's head price registers skip a dispatch, so a pick must not
  // follow one directly
  `SX_ASSERT(NoPickAfterDispatch, dispatch |=> !dispatch)
  `SX_ASSERT(CoreDoneWhenRunning, core_done |-> state_q == RunCore)
  `SX_ASSERT(FineIdleOutside, state_q == RunIdle |-> !fine_busy)
  `SX_ASSERT(CommandOnlyInHandover, cmd_valid_o |-> state_q == RunHandover)
  `SX_ASSERT(CancelReachesCore, core_cancel |=> !core_cancel)
  `SX_ASSERT(FineCancelWithin64, state_q == RunFine && cancel_run |-> ##[1:64] state_q != RunFine)
  `SX_ASSERT(CoreCancelWithin64, core_cancel |-> ##[1:64] state_q != RunCore)
  `SX_ASSERT_KNOWN(CommandValidKnown, cmd_valid_o)
  `SX_ASSERT_KNOWN(RecordValidKnown, rec_valid_o)

endmodule
