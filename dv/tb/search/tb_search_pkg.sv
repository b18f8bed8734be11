// Bench-side state shared by the datapath stand-in and the search bench

package tb_search_pkg;
  import sx_pkg::*;
  import sx_search_pkg::*;

  // Stand-in pace, cycles per cost step
  localparam int CyclesPerStep = 2;

  typedef struct {
    srch_job_t job;
    logic      client;
    logic      capture;
    longint    start;
  } started_t;

  started_t model_jobs[$];
  core_result_t model_results[$];
  int model_cancelled;
  longint model_now;

  // Job cost as the search documentation defines it, fill included
  function automatic int model_cost(srch_job_t job, logic capture);
    int blocks = int'(job.phases_m1) / 64 + 1;
    int cells = (int'(job.bins_m1) + 1) * blocks;
    int per_pass = ((63 * int'(job.step) + 100) * 205 + 32767) / 32768;
    int fill = ((cells + 4) * per_pass + 63) / 64;
    int cost = cells * (int'(job.noncoh_m1) + 1) + 32 + fill;
    return capture ? cost + 448 : cost;
  endfunction

  // Largest job: 41 bins, 2,048 phases, 8 sums, step 255 and a capture
  function automatic int model_max_cost();
    srch_job_t job;
    job = '0;
    job.bins_m1 = 6'd40;
    job.phases_m1 = 11'd2047;
    job.noncoh_m1 = 3'd7;
    job.step = 8'd255;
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
