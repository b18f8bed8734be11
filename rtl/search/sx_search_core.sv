// Search datapath for one job at a time. A job captures or reuses the snapshot,
// runs the grid as passes of 64 code phases at one bin over the requested
// milliseconds, tests the grid maximum against the threshold and, on a
// detection, recomputes the block around the peak at its bin and both
// neighbours for the quadratic refinement. With fine frequency on, a last pass
// at the refined point emits the 64 sub-block correlations.

`include "sx_assert.svh"

module sx_search_core
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // jobs
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  srch_job_t                    job_i,
    input  logic                         job_client_i,
    input  logic                         job_capture_i,
    input  logic                         cancel_i,
    output logic                         done_valid_o,
    output core_result_t                 done_o,
    // stage starts, for the job price refund
    output logic                         stage_valid_o,
    output stage_e                       stage_o,
    // fine-frequency sub-blocks
    output logic                         sub_valid_o,
    output logic         [          5:0] sub_index_o,
    output logic signed  [     SubW-1:0] sub_i_o,
    output logic signed  [     SubW-1:0] sub_q_o,
    // snapshot tap
    input  logic                         snap_valid_i,
    input  snap_tap_t                    snap_i,
    input  logic                         snap_cut_i,
    // code memory, lowest priority
    output logic                         code_req_valid_o,
    input  logic                         code_req_ready_i,
    output logic         [CodeAddrW-1:0] code_req_addr_o,
    input  logic                         code_rsp_valid_i,
    input  logic         [CodeWordW-1:0] code_rsp_rdata_i
);

  localparam int unsigned MsSamples = 10230;
  localparam int unsigned Taps = 64;
  localparam int unsigned SubQuarters = 5115;
  localparam int unsigned IndexW = 18;

  localparam logic [2:0] KindGrid = 3'd0;
  localparam logic [2:0] KindCentre = 3'd1;
  localparam logic [2:0] KindLower = 3'd2;
  localparam logic [2:0] KindUpper = 3'd3;
  localparam logic [2:0] KindFine = 3'd4;

  typedef enum logic [3:0] {
    StIdle,
    StCapture,
    StGrid,
    StGridDrain,
    StThreshold,
    StRefine,
    StRefineDrain,
    StQuad,
    StFine,
    StFineDrain,
    StDone
  } core_state_e;

  typedef enum logic [2:0] {
    PassIdle,
    PassOffsets,
    PassPoint,
    PassPlace,
    PassStart,
    PassWait,
    PassRun
  } pass_state_e;

  core_state_e state_q;
  pass_state_e pass_state_q;
  srch_job_t job_q;

  // Job bookkeeping
  logic [7:0] capture_q;
  logic stored_valid_q;
  logic stored_client_q;
  logic capturing_q;
  logic cancelled_q;
  logic invalid_q;
  logic tested_q;
  logic [4:0] next_block_q;
  logic [5:0] next_bin_q;
  logic grid_left_q;
  logic [1:0] refine_left_q;
  logic done_q;
  core_result_t result_q;
  logic stage_valid_q;
  stage_e stage_q;

  // Pass parameters
  logic [2:0] pass_kind_q;
  logic [4:0] pass_block_q;
  logic [5:0] pass_bin_q;
  logic signed [19:0] phase_offset_q;
  logic signed [23:0] bin_offset_q;
  logic signed [14:0] bin_low_q;
  logic signed [14:0] bin_high_q;
  logic [13:0] prime_q;
  logic [IndexW-1:0] total_q;
  logic signed [31:0] point_q;
  logic signed [31:0] freq_q;
  logic launch;

  // Run counters
  logic signed [IndexW-1:0] index_q;
  logic [13:0] ms_sample_q;
  logic [2:0] ms_index_q;
  logic [IndexW-1:0] sub_end_q;
  logic [IndexW+1:0] sub_quarters_q;

  // Sample pipeline
  logic advance;
  logic sample_valid;
  logic sample_last;
  logic valid_a_q;
  logic last_a_q;
  logic first_a_q;
  logic final_a_q;
  logic last_b_q;
  logic first_b_q;
  logic final_b_q;
  logic fresh_q;

  logic abort;
  logic clear;
  logic [4:0] last_block;
  logic [5:0] half_bins;

  logic capture_busy;
  logic capture_done;
  logic signed [6:0] bin_from_middle_q;
  logic capture_cut;
  sample_index_t snap_start;
  logic stream_ready;
  logic [7:0] sample;
  logic replica_valid;
  logic replica_bit;
  logic nco_ready;
  logic signed [7:0] wiped_i;
  logic signed [7:0] wiped_q;
  logic [Taps-1:0] taps;
  logic grid_busy;
  logic [31:0] peak;
  logic [10:0] peak_phase;
  logic [5:0] peak_bin;
  logic [47:0] grid_sum;
  logic [31:0] code_early;
  logic [31:0] centre;
  logic [31:0] code_late;
  logic [31:0] bin_lower;
  logic [31:0] bin_upper;
  logic threshold_start;
  logic threshold_done;
  logic detected;
  logic refine_start;
  logic refine_done;
  logic signed [31:0] code_phase;
  logic signed [31:0] doppler;
  logic pass_idle;
  logic [5:0] last_tap;
  logic signed [31:0] replica_offset_q;
  logic pass_ends;

  assign abort = cancel_i && state_q != StIdle && state_q != StDone;
  assign clear = job_valid_i && job_ready_o;
  assign last_block = 5'(job_q.phases_m1 >> 6);
  assign half_bins = job_q.bins_m1 >> 1;
  assign pass_idle = pass_state_q == PassIdle;
  assign last_tap = pass_kind_q == KindGrid && pass_block_q == last_block ?
      job_q.phases_m1[5:0] : 6'(Taps - 1);

  // Job sequence
  always_comb begin
    launch = 1'b0;
    threshold_start = 1'b0;
    refine_start = 1'b0;
    unique case (state_q)
      StGrid: launch = pass_idle && grid_left_q;
      StGridDrain: threshold_start = pass_idle && !grid_busy && !fresh_q;
      StRefine: launch = pass_idle && refine_left_q != '0;
      StThreshold: refine_start = threshold_done && !detected;
      StRefineDrain: refine_start = pass_idle && !grid_busy && !fresh_q;
      StQuad: launch = refine_done && job_q.fine && tested_q && detected;
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      capture_q <= '0;
      stored_valid_q <= 1'b0;
      stored_client_q <= 1'b0;
      capturing_q <= 1'b0;
      cancelled_q <= 1'b0;
      invalid_q <= 1'b0;
      tested_q <= 1'b0;
      next_block_q <= '0;
      next_bin_q <= '0;
      grid_left_q <= 1'b0;
      refine_left_q <= '0;
      done_q <= 1'b0;
      result_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort) begin
        cancelled_q <= 1'b1;
        if (capturing_q) begin
          invalid_q <= 1'b1;
          stored_valid_q <= 1'b0;
        end
        state_q <= StDone;
      end else begin
        unique case (state_q)
          StIdle: begin
            if (job_valid_i) begin
              job_q <= job_i;
              cancelled_q <= 1'b0;
              invalid_q <= 1'b0;
              tested_q <= 1'b0;
              next_block_q <= '0;
              next_bin_q <= '0;
              grid_left_q <= 1'b1;
              if (job_capture_i) begin
                capture_q <= capture_q + 1'b1;
                capturing_q <= 1'b1;
                stored_valid_q <= 1'b0;
                stored_client_q <= job_client_i;
                state_q <= StCapture;
              end else begin
                state_q <= StGrid;
              end
            end
          end
          StCapture: begin
            if (capture_cut) begin
              capturing_q <= 1'b0;
              invalid_q <= 1'b1;
              state_q <= StDone;
            end else if (capture_done) begin
              capturing_q <= 1'b0;
              stored_valid_q <= 1'b1;
              state_q <= StGrid;
            end
          end
          StGrid: begin
            if (launch) begin
              if (next_block_q == last_block) begin
                next_block_q <= '0;
                next_bin_q   <= next_bin_q + 1'b1;
                if (next_bin_q == job_q.bins_m1) begin
                  grid_left_q <= 1'b0;
                end
              end else begin
                next_block_q <= next_block_q + 1'b1;
              end
            end else if (pass_idle && !grid_left_q) begin
              state_q <= StGridDrain;
            end
          end
          StGridDrain: begin
            if (threshold_start) begin
              state_q <= StThreshold;
            end
          end
          StThreshold: begin
            if (threshold_done) begin
              tested_q <= 1'b1;
              refine_left_q <= 2'd3;
              state_q <= detected ? StRefine : StQuad;
            end
          end
          StRefine: begin
            if (launch) begin
              refine_left_q <= refine_left_q - 1'b1;
            end else if (pass_idle && refine_left_q == '0) begin
              state_q <= StRefineDrain;
            end
          end
          StRefineDrain: begin
            if (refine_start) begin
              state_q <= StQuad;
            end
          end
          StQuad: begin
            if (refine_done) begin
              state_q <= launch ? StFine : StDone;
            end
          end
          StFine: begin
            if (pass_idle) begin
              state_q <= StFineDrain;
            end
          end
          StFineDrain: begin
            if (!fresh_q) begin
              state_q <= StDone;
            end
          end
          StDone: begin
            done_q <= 1'b1;
            result_q <= '{
                cancelled: cancelled_q,
                invalid_snap: invalid_q,
                detected: tested_q && detected && !cancelled_q,
                peak: peak,
                grid_sum: grid_sum,
                peak_phase: peak_phase,
                peak_bin: peak_bin,
                code_phase: tested_q ? code_phase : '0,
                doppler: tested_q ? doppler : '0,
                snap_start: snap_start,
                capture: capture_q
            };
            state_q <= StIdle;
          end
          default: begin
            state_q <= StIdle;
          end
        endcase
      end
    end
  end

  // Stage starts
  // Every grid pass, the first refinement pass and the fine pass are reported.
  // A launch that meets a cancel never starts, so it is not reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q <= StageGrid;
    end else begin
      stage_valid_q <= launch && !abort && (state_q != StRefine || refine_left_q == 2'd3);
      unique case (state_q)
        StGrid:   stage_q <= StageGrid;
        StRefine: stage_q <= StageRefine;
        default:  stage_q <= StageFine;
      endcase
    end
  end

  // Pass set-up
  // A grid pass covers phases start + (64 block + k) step, and a refinement
  // pass puts the peak on tap 32. The replica starts 63 steps of samples early
  // so that every tap of the delay line is filled at sample 0. The bin offset
  // is taken as two 7 x 8 products that are added a state later, because the
  // whole 7 x 16 product left little of the cycle. The frequency follows in
  // PassPlace, still ahead of the NCO start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_state_q <= PassIdle;
      pass_kind_q <= KindGrid;
      pass_block_q <= '0;
      pass_bin_q <= '0;
      phase_offset_q <= '0;
      bin_offset_q <= '0;
      bin_low_q <= '0;
      bin_high_q <= '0;
      prime_q <= '0;
      total_q <= '0;
      point_q <= '0;
      freq_q <= '0;
      replica_offset_q <= '0;
      bin_from_middle_q <= '0;
    end else if (abort) begin
      pass_state_q <= PassIdle;
    end else begin
      unique case (pass_state_q)
        PassIdle: begin
          if (launch) begin
            pass_state_q <= PassOffsets;
            unique case (state_q)
              StGrid: begin
                pass_kind_q <= KindGrid;
                pass_block_q <= next_block_q;
                pass_bin_q <= next_bin_q;
                bin_from_middle_q <= signed'({1'b0, next_bin_q}) - signed'({1'b0, half_bins});
              end
              StRefine: begin
                pass_kind_q <= refine_left_q == 2'd3 ? KindLower :
                    refine_left_q == 2'd2 ? KindCentre : KindUpper;
                pass_block_q <= '0;
                pass_bin_q <= peak_bin;
                bin_from_middle_q <= signed'({1'b0, peak_bin}) - signed'({1'b0, half_bins}) +
                    7'(signed'(2'd2 - refine_left_q));
              end
              default: begin
                pass_kind_q <= KindFine;
              end
            endcase
          end
        end
        PassOffsets: begin
          if (pass_kind_q == KindGrid) begin
            phase_offset_q <= signed'(20'({pass_block_q, 6'b0}) * 20'(job_q.step));
          end else begin
            phase_offset_q <= (signed'({9'b0, peak_phase}) - 20'sd32) * signed'({12'b0, job_q.step});
          end
          bin_low_q <= 15'(bin_from_middle_q) * signed'({7'b0, job_q.spacing_hz[7:0]});
          bin_high_q <= 15'(bin_from_middle_q) * signed'({7'b0, job_q.spacing_hz[15:8]});
          prime_q <= pass_kind_q == KindFine ? '0 : 14'(job_q.step) * 14'(Taps - 1);
          total_q <= pass_kind_q == KindFine ? IndexW'(SnapSamples) :
              (IndexW'(job_q.noncoh_m1) + 1'b1) * IndexW'(MsSamples);
          pass_state_q <= PassPoint;
        end
        PassPoint: begin
          if (pass_kind_q == KindFine) begin
            point_q <= code_phase;
          end else begin
            point_q <= (32'(job_q.start_phase) + 32'(phase_offset_q)) <<< 8;
          end
          bin_offset_q <= 24'(bin_low_q) + (24'(bin_high_q) <<< 8);
          pass_state_q <= PassPlace;
        end
        PassPlace: begin
          if (pass_kind_q == KindFine) begin
            freq_q <= doppler;
          end else begin
            freq_q <= (job_q.center_hz + 32'(bin_offset_q)) <<< 8;
          end
          // A decimated sample is centred 1.5 raw samples (3/8 of itself) after
          // its first raw sample, so we evaluate the replica there. Phase p then
          // starts the code at raw sample 4 p of the snapshot.
          replica_offset_q <= point_q + signed'({10'b0, prime_q, 8'b0}) - 32'sd96;
          pass_state_q <= PassStart;
        end
        PassStart: begin
          pass_state_q <= PassWait;
        end
        PassWait: begin
          if (nco_ready && stream_ready) begin
            pass_state_q <= PassRun;
          end
        end
        PassRun: begin
          if (pass_ends) begin
            pass_state_q <= PassIdle;
          end
        end
        default: begin
          pass_state_q <= PassIdle;
        end
      endcase
    end
  end

  // Run
  // The pass advances when the replica has its code word. The advance after
  // the last sample needs no replica and only pushes that sample through.
  assign sample_valid = index_q >= 0 && index_q < signed'(total_q);
  assign advance = pass_state_q == PassRun && (index_q == signed'(total_q) || replica_valid);
  assign pass_ends = advance && index_q == signed'(total_q);
  assign sample_last = pass_kind_q == KindFine ? IndexW'(index_q) + 1'b1 == sub_end_q :
      ms_sample_q == 14'(MsSamples - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      ms_sample_q <= '0;
      ms_index_q <= '0;
      sub_end_q <= '0;
      sub_quarters_q <= '0;
    end else if (pass_state_q == PassStart) begin
      index_q <= -signed'(IndexW'(prime_q));
      ms_sample_q <= '0;
      ms_index_q <= '0;
      sub_end_q <= IndexW'(SubQuarters >> 2);
      sub_quarters_q <= (IndexW + 2)'(SubQuarters);
    end else if (advance) begin
      index_q <= index_q + 1'b1;
      if (sample_valid) begin
        if (ms_sample_q == 14'(MsSamples - 1)) begin
          ms_sample_q <= '0;
          ms_index_q  <= ms_index_q + 1'b1;
        end else begin
          ms_sample_q <= ms_sample_q + 1'b1;
        end
        if (pass_kind_q == KindFine && sample_last) begin
          sub_quarters_q <= sub_quarters_q + (IndexW + 2)'(SubQuarters);
          sub_end_q <= IndexW'((sub_quarters_q + (IndexW + 2)'(SubQuarters)) >> 2);
        end
      end
    end
  end

  // Sample pipeline flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
      last_a_q  <= 1'b0;
      first_a_q <= 1'b0;
      final_a_q <= 1'b0;
      last_b_q  <= 1'b0;
      first_b_q <= 1'b0;
      final_b_q <= 1'b0;
      fresh_q   <= 1'b0;
    end else if (abort || clear) begin
      valid_a_q <= 1'b0;
      fresh_q   <= 1'b0;
    end else begin
      fresh_q <= advance && valid_a_q;
      if (advance) begin
        valid_a_q <= sample_valid;
        last_a_q  <= sample_last;
        first_a_q <= ms_index_q == '0;
        final_a_q <= ms_index_q == job_q.noncoh_m1 || pass_kind_q == KindFine;
        last_b_q  <= last_a_q;
        first_b_q <= first_a_q;
        final_b_q <= final_a_q;
      end
    end
  end

  // Snapshot
  sx_search_snap u_snap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort),
      .capture_start_i (state_q == StIdle && job_valid_i && job_capture_i),
      .snap_valid_i    (snap_valid_i),
      .snap_i          (snap_i),
      .snap_cut_i      (snap_cut_i),
      .capture_busy_o  (capture_busy),
      .capture_done_o  (capture_done),
      .capture_cut_o   (capture_cut),
      .snap_start_o    (snap_start),
      .stream_start_i  (pass_state_q == PassStart),
      .stream_advance_i(advance && sample_valid),
      .stream_ready_o  (stream_ready),
      .sample_o        (sample)
  );

  // Replica
  sx_search_replica u_replica (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort),
      .start_i         (pass_state_q == PassStart),
      .code_base_i     (job_q.code_base),
      .code_len_m1_i   (job_q.code_len_m1),
      .boc_i           (job_q.boc),
      .rate_i          ({job_q.code_rate[26:0], 2'b00}),
      .offset_i        (replica_offset_q),
      .valid_o         (replica_valid),
      .bit_o           (replica_bit),
      .advance_i       (advance && index_q < signed'(total_q)),
      .code_req_valid_o(code_req_valid_o),
      .code_req_ready_i(code_req_ready_i),
      .code_req_addr_o (code_req_addr_o),
      .code_rsp_valid_i(code_rsp_valid_i),
      .code_rsp_rdata_i(code_rsp_rdata_i)
  );

  sx_search_replica_line #(
      .Taps(Taps)
  ) u_line (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (pass_state_q == PassStart),
      .step_i   (job_q.step),
      .advance_i(advance),
      .bit_i    (replica_bit),
      .taps_o   (taps)
  );

  // Carrier
  sx_search_nco u_nco (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .start_i       (pass_state_q == PassStart),
      .freq_i        (freq_q),
      .ready_o       (nco_ready),
      .advance_i     (advance),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .wiped_i_o     (wiped_i),
      .wiped_q_o     (wiped_q)
  );

  // Correlators and grid
  sx_search_grid #(
      .Taps(Taps)
  ) u_grid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .fresh_i     (fresh_q),
      .taps_i      (taps),
      .wiped_i_i   (wiped_i),
      .wiped_q_i   (wiped_q),
      .last_i      (last_b_q),
      .kind_i      (pass_kind_q),
      .first_ms_i  (first_b_q),
      .final_ms_i  (final_b_q),
      .block_i     (pass_block_q),
      .bin_i       (pass_bin_q),
      .last_tap_i  (last_tap),
      .sub_valid_o (sub_valid_o),
      .sub_index_o (sub_index_o),
      .sub_i_o     (sub_i_o),
      .sub_q_o     (sub_q_o),
      .busy_o      (grid_busy),
      .peak_o      (peak),
      .peak_phase_o(peak_phase),
      .peak_bin_o  (peak_bin),
      .grid_sum_o  (grid_sum),
      .code_early_o(code_early),
      .centre_o    (centre),
      .code_late_o (code_late),
      .bin_lower_o (bin_lower),
      .bin_upper_o (bin_upper)
  );

  // Threshold and refinement
  sx_search_refine u_refine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort),
      .job_i            (job_q),
      .peak_i           (peak),
      .grid_sum_i       (grid_sum),
      .peak_phase_i     (peak_phase),
      .peak_bin_i       (peak_bin),
      .code_early_i     (code_early),
      .centre_i         (centre),
      .code_late_i      (code_late),
      .bin_lower_i      (bin_lower),
      .bin_upper_i      (bin_upper),
      .threshold_start_i(threshold_start),
      .threshold_done_o (threshold_done),
      .detected_o       (detected),
      .refine_start_i   (refine_start),
      .refine_i         (state_q == StRefineDrain),
      .refine_done_o    (refine_done),
      .code_phase_o     (code_phase),
      .doppler_o        (doppler)
  );

  assign job_ready_o = state_q == StIdle;
  assign done_valid_o = done_q;
  assign done_o = result_q;
  assign stage_valid_o = stage_valid_q;
  assign stage_o = stage_q;

  `SX_ASSERT(
      ReuseOwnSnapshot,
      job_valid_i && job_ready_o && !job_capture_i |-> stored_valid_q && stored_client_q == job_client_i)
  `SX_ASSERT(
      JobFieldsInRange,
      job_valid_i && job_ready_o |-> job_i.step != '0 && job_i.bins_m1 <= 6'd40 && job_i.code_rate[31:27] == '0)
  `SX_ASSERT(IdleSoonAfterCancel, abort |-> ##[1:4] job_ready_o)
  `SX_ASSERT(OneResultPerJob, job_valid_i && job_ready_o |=> !job_ready_o until done_q)
  `SX_ASSERT(LaunchWhenIdle, launch |-> pass_idle)
  `SX_ASSERT(ResultFromIdle, done_q |-> state_q == StIdle)
  `SX_ASSERT(StageBeforeResult, stage_valid_o |-> !done_q && !job_ready_o)
  `SX_ASSERT(
      SamplesOnlyInPasses,
      fresh_q |-> state_q inside {StGrid, StGridDrain, StRefine, StRefineDrain, StFine, StFineDrain})
  `SX_ASSERT(SubOnlyInFine, sub_valid_o |-> state_q inside {StFine, StFineDrain, StDone})
  `SX_ASSERT(ThresholdAfterGrid, threshold_start |-> !grid_busy && pass_idle)
  `SX_ASSERT(CaptureOnlyInCapture, capture_busy |-> state_q == StCapture)
  `SX_ASSERT(SubBeforeDone, sub_valid_o |-> !done_q)
  `SX_ASSERT(StreamReadyBeforeRun, pass_state_q == PassRun |-> stream_ready && nco_ready)
  `SX_ASSERT_KNOWN(StateKnown, {state_q, pass_state_q})

endmodule
