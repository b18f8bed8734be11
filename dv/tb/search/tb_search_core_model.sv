// Behavioural stand-in for the search datapath. Each job takes four cycles per
// cost step, then returns a result whose fields follow from the job, and a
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

  typedef enum int {
    Idle,
    Capture,
    Busy,
    Subs,
    Done
  } model_state_e;

  model_state_e state;
  srch_job_t job;
  logic client;
  logic capture;
  longint remaining;
  longint capture_left;
  int sub_count;
  logic cut;
  logic started;
  core_result_t result;
  logic [7:0] captures;
  sample_index_t snap_start;
  int cancel_wait;
  logic cancelling;

  assign code_req_valid_o = 1'b0;
  assign code_req_addr_o  = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state        <= Idle;
      job_ready_o  <= 1'b0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
      sub_valid_o  <= 1'b0;
      sub_index_o  <= '0;
      sub_i_o      <= '0;
      sub_q_o      <= '0;
      captures     <= '0;
      snap_start   <= '0;
      cancelling   <= 1'b0;
    end else begin
      done_valid_o <= 1'b0;
      sub_valid_o  <= 1'b0;
      job_ready_o  <= state == Idle && !(job_valid_i && job_ready_o);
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
              remaining = longint'(model_cost(job_i, 1'b0)) * CyclesPerStep;
              cut <= 1'b0;
              started <= 1'b0;
              state <= job_capture_i ? Capture : Busy;
              capture_left = longint'(CaptureCost) * CyclesPerStep;
              sub_count = 0;
            end
          end

          Capture: begin
            if (snap_cut_i && started) begin
              cut <= 1'b1;
            end
            if (snap_valid_i && !started) begin
              started <= 1'b1;
              snap_start <= snap_i.index;
            end
            capture_left = capture_left - 1;
            if (capture_left <= 0 && started) begin
              captures <= captures + 1'b1;
              state <= Busy;
            end
          end

          Busy: begin
            remaining = remaining - 1;
            if (remaining <= 0) begin
              result = model_result(job, captures, snap_start, cut);
              if (job.fine && result.detected && !result.invalid_snap) begin
                state <= Subs;
              end else begin
                state <= Done;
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
            state <= Idle;
          end

          default: state <= Idle;
        endcase
      end
    end
  end

  logic unused;
  assign unused = ^{snap_cut_i, code_req_ready_i, code_rsp_valid_i, code_rsp_rdata_i, client,
                    capture};

endmodule
