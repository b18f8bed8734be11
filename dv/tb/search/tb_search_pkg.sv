// Bench-side state shared by the datapath stand-in and the search bench

package tb_search_pkg;
  import sx_pkg::*;
  import sx_search_pkg::*;

  // The stand-in runs its stages on a virtual clock of core cycles and
  // advances the bench clock by one cycle per Compress virtual cycles, so that
  // runs of many quanta (133.5 M cycles each) fit in a unit test. Everything
  // outside the stand-in runs at one virtual cycle per bench cycle.
  localparam int Compress = 4096;

  typedef struct {
    srch_job_t job;
    logic      client;
    logic      capture;
    longint    start;
  } started_t;

  // Stages the stand-in started for one job, sent with its result
  typedef struct {
    int passes;
    bit refine;
    bit fine;
  } stages_t;

  started_t model_jobs[$];
  core_result_t model_results[$];
  stages_t model_stages[$];
  int model_cancelled;
  longint model_now;
  longint model_virtual;

  // One grid or refinement pass, priced as the search documentation defines it
  function automatic longint model_pass(srch_job_t job);
    return longint'(10230) * (longint'(job.noncoh_m1) + 1) + 63 * longint'(job.step) + 100;
  endfunction

  function automatic longint model_cells(srch_job_t job);
    return (longint'(job.bins_m1) + 1) * (longint'(job.phases_m1) / 64 + 1);
  endfunction

  function automatic longint model_refine(srch_job_t job);
    return 3 * model_pass(job) + 250;
  endfunction

  localparam longint ModelFine = 83140;
  localparam longint ModelJob = 200;
  localparam longint ModelCapture = 4583040;

  // Job price as the search documentation defines it
  function automatic longint model_cost(srch_job_t job, logic capture);
    longint cost = ModelJob + model_cells(job) * model_pass(job) + model_refine(job);
    if (job.fine) cost += ModelFine;
    return capture ? cost + ModelCapture : cost;
  endfunction

  // What the job gets back: every stage that did not start
  function automatic longint model_refund(srch_job_t job, stages_t started);
    longint back = (model_cells(job) - longint'(started.passes)) * model_pass(job);
    if (!started.refine) back += model_refine(job);
    if (job.fine && !started.fine) back += ModelFine;
    return back;
  endfunction

  // Largest job: 41 bins, 2,048 phases, 8 sums, step 255, fine frequency and a capture
  function automatic longint model_max_cost();
    srch_job_t job;
    job = '0;
    job.bins_m1 = 6'd40;
    job.phases_m1 = 11'd2047;
    job.noncoh_m1 = 3'd7;
    job.step = 8'd255;
    job.fine = 1'b1;
    return model_cost(job, 1'b1);
  endfunction

  // Result of a job, a fixed function of its fields
  function automatic core_result_t model_result(srch_job_t job, logic [7:0] capture,
                                                sample_index_t snap_start, logic cut);
    core_result_t r;
    r = '0;
    r.invalid_snap = cut;
    r.detected = !cut && job.threshold < 16'h8000;
    r.peak = {job.start_phase, 16'h1234};
    r.grid_sum = {job.code_rate, 16'h0};
    r.peak_phase = job.phases_m1 >> 1;
    r.peak_bin = job.bins_m1 >> 1;
    r.code_phase = 32'(int'(job.start_phase) * 256 + 77);
    r.doppler = job.center_hz * 256 + 300;
    r.snap_start = snap_start;
    r.capture = capture;
    return r;
  endfunction

  // Fine-frequency tone of a job
  function automatic real model_tone_hz(srch_job_t job);
    return real'(int'(job.spacing_hz) % 7800) - 3900.0 + 0.37;
  endfunction

  function automatic real model_tone_amplitude(srch_job_t job);
    return real'(64'd1 << (8 + int'(job.step) % 14));
  endfunction

  function automatic logic signed [SubW-1:0] model_sub(srch_job_t job, int k, logic quadrature);
    real pi = 3.14159265358979323846;
    real arg = 2.0 * pi * model_tone_hz(job) * real'(k) * 125.0e-6 + real'(job.start_phase) * 0.001;
    real value = model_tone_amplitude(job) * (quadrature ? $sin(arg) : $cos(arg));
    return SubW'($rtoi(value >= 0.0 ? value + 0.5 : value - 0.5));
  endfunction

endpackage
