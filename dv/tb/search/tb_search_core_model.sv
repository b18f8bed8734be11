// Behavioural stand-in for the search datapath. Each job runs the stages of
// the real datapath for their real cycle counts on the virtual clock, reports
// the stage starts, and returns a result whose fields follow from the job. A
// fine-frequency job sends 64 sub-block correlations of a tone first.

module sx_search_core
  import sx_pkg::*;
  import sx_search_pkg::*;
  import tb_search_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  srch_job_t                    job_i,
    input  logic                         job_client_i,
    input  logic                         job_capture_i,
    input  logic                         cancel_i,
    output logic                         done_valid_o,
    output core_result_t                 done_o,
    output logic                         stage_valid_o,
    output stage_e                       stage_o,
    output logic                         sub_valid_o,
    output logic         [          5:0] sub_index_o,
    output logic signed  [     SubW-1:0] sub_i_o,
    output logic signed  [     SubW-1:0] sub_q_o,
    input  logic                         snap_valid_i,
    input  snap_tap_t                    snap_i,
    input  logic                         snap_cut_i,
    output logic                         code_req_valid_o,
    input  logic                         code_req_ready_i,
    output logic         [CodeAddrW-1:0] code_req_addr_o,
    input  logic                         code_rsp_valid_i,
    input  logic         [CodeWordW-1:0] code_rsp_rdata_i
);

  // Cycle counts of sx_search_core as search_core_unit times them. A pass
  // takes its samples, its fill and a set-up whose length depends on the code
  // memory. The grid ends with the drain and the threshold test, and the
  // refinement with its drain and the quadratic, whose dividers are skipped
  // for a flat or one-sided peak.
  localparam int SetupLow = 75;
  localparam int SetupHigh = 110;
  localparam longint GridTail = 174;
  localparam longint MissTail = 6;
  localparam longint RefineDrain = 72;
  localparam int QuadLow = 14;
  localparam int QuadHigh = 181;
  localparam longint FineTail = 4;
  localparam longint TapCycles = 56;

  typedef enum int {
    Idle,
    WaitTap,
    Run,
    Subs,
    Done
  } model_state_e;

  typedef struct {
    bit     report;
    stage_e kind;
    bit     capture;
    longint cycles;
  } segment_t;

  model_state_e state;
  srch_job_t job;
  logic client;
  logic capture;
  segment_t plan[$];
  longint left;
  int sub_count;
  logic cut;
  core_result_t result;
  logic [7:0] captures;
  sample_index_t snap_start;
  int cancel_wait;
  logic cancelling;
  stages_t started;

  assign code_req_valid_o = 1'b0;
  assign code_req_addr_o  = '0;

  function automatic longint pass_cycles(srch_job_t j, longint samples);
    return samples + 63 * longint'(j.step) + longint'($urandom_range(SetupLow, SetupHigh));
  endfunction

  // Stages of one job in order
  task automatic make_plan(srch_job_t j, logic with_capture);
    longint samples = 10230 * (longint'(j.noncoh_m1) + 1);
    logic   detect = model_result(j, '0, '0, 1'b0).detected;
    plan.delete();
    if (with_capture) begin
      plan.push_back('{report: 1'b0, kind: StageGrid, capture: 1'b1,
                     cycles: longint'(SnapSamples) * TapCycles});
    end
    for (longint k = 0; k < model_cells(j); k++) begin
      plan.push_back('{report: 1'b1, kind: StageGrid, capture: 1'b0,
                     cycles: pass_cycles(j, samples)});
    end
    plan.push_back('{report: 1'b0, kind: StageGrid, capture: 1'b0, cycles: GridTail});
    if (detect) begin
      plan.push_back('{report: 1'b1, kind: StageRefine, capture: 1'b0,
                     cycles: pass_cycles(j, samples)});
      for (int k = 0; k < 2; k++) begin
        plan.push_back('{report: 1'b0, kind: StageRefine, capture: 1'b0,
                       cycles: pass_cycles(j, samples)});
      end
      plan.push_back('{report: 1'b0, kind: StageRefine, capture: 1'b0,
                     cycles: RefineDrain + longint'($urandom_range(QuadLow, QuadHigh))});
      if (j.fine) begin
        plan.push_back(
            '{report: 1'b1, kind: StageFine, capture: 1'b0,
            cycles: pass_cycles(j, longint'(SnapSamples)) - 63 * longint'(j.step) + FineTail});
      end
    end else begin
      plan.push_back('{report: 1'b0, kind: StageGrid, capture: 1'b0, cycles: MissTail});
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state         <= Idle;
      job_ready_o   <= 1'b0;
      done_valid_o  <= 1'b0;
      done_o        <= '0;
      stage_valid_o <= 1'b0;
      stage_o       <= StageGrid;
      sub_valid_o   <= 1'b0;
      sub_index_o   <= '0;
      sub_i_o       <= '0;
      sub_q_o       <= '0;
      captures      <= '0;
      snap_start    <= '0;
      cancelling    <= 1'b0;
      plan.delete();
    end else begin
      longint advance;
      advance = 1;
      done_valid_o  <= 1'b0;
      stage_valid_o <= 1'b0;
      sub_valid_o   <= 1'b0;
      job_ready_o   <= state == Idle && !(job_valid_i && job_ready_o);
      if (cancel_i && state != Idle) begin
        cancelling  <= 1'b1;
        cancel_wait <= int'($urandom_range(2, 60));
      end
      if (cancelling && state != Idle && state != Done) begin
        if (cancel_wait == 0) begin
          result = '0;
          result.cancelled = 1'b1;
          result.capture = captures;
          result.snap_start = snap_start;
          done_o <= result;
          done_valid_o <= 1'b1;
          model_cancelled++;
          model_results.push_back(result);
          model_stages.push_back(started);
          state <= Idle;
          cancelling <= 1'b0;
        end else begin
          cancel_wait <= cancel_wait - 1;
        end
      end else begin
        case (state)
          Idle: begin
            if (job_valid_i && job_ready_o) begin
              job = job_i;
              client = job_client_i;
              capture = job_capture_i;
              model_jobs.push_back('{job: job_i, client: job_client_i, capture: job_capture_i,
                                   start: model_now});
              make_plan(job_i, job_capture_i);
              started = '{passes: 0, refine: 1'b0, fine: 1'b0};
              cut <= 1'b0;
              sub_count = 0;
              left = -1;
              state <= job_capture_i ? WaitTap : Run;
            end
          end

          // A capture starts with the first tap sample after the job is taken
          WaitTap: begin
            if (snap_valid_i) begin
              snap_start <= snap_i.index;
              state <= Run;
            end
          end

          Run: begin
            if (left < 0) begin
              left = plan[0].cycles;
              if (plan[0].report) begin
                stage_valid_o <= 1'b1;
                stage_o <= plan[0].kind;
                case (plan[0].kind)
                  StageGrid: started.passes++;
                  StageRefine: started.refine = 1'b1;
                  default: started.fine = 1'b1;
                endcase
              end
            end
            advance = left < longint'(Compress) ? left : longint'(Compress);
            if (advance < 1) advance = 1;
            left = left - advance;
            if (plan[0].capture && snap_cut_i) begin
              cut <= 1'b1;
              result = model_result(job, captures, snap_start, 1'b1);
              state <= Done;
            end else if (left <= 0) begin
              if (plan[0].capture) captures <= captures + 1'b1;
              void'(plan.pop_front());
              left = -1;
              if (plan.size() == 0) begin
                result = model_result(job, captures, snap_start, 1'b0);
                state <= started.fine ? Subs : Done;
              end
            end
          end

          Subs: begin
            if ($urandom_range(0, 2) != 0) begin
              sub_valid_o <= 1'b1;
              sub_index_o <= 6'(sub_count);
              sub_i_o <= model_sub(job, sub_count, 1'b0);
              sub_q_o <= model_sub(job, sub_count, 1'b1);
              sub_count = sub_count + 1;
              if (sub_count == SubBlocks) begin
                state <= Done;
              end
            end
          end

          Done: begin
            done_o <= result;
            done_valid_o <= 1'b1;
            model_results.push_back(result);
            model_stages.push_back(started);
            state <= Idle;
          end

          default: state <= Idle;
        endcase
      end
      model_virtual = model_virtual + advance;
    end
  end

  logic unused;
  assign unused = ^{code_req_ready_i, code_rsp_valid_i, code_rsp_rdata_i, client, capture, cut};

endmodule
