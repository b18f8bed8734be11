// Unit testbench of the search datapath against the integer model
module tb_search_core;
  import sx_pkg::*;
  import sx_search_pkg::*;
  import tb_search_core_pkg::*;

  localparam int ClockPeriod = 1746;
  localparam int CodeLength = 1023;
  localparam int CodeBase = 64;
  localparam int unsigned CodeRate = 107374182;
  localparam int CancelLimit = 64;
  localparam longint JobTimeout = 64'd3_000_000;

  // Core state encodings, for timing the cancel cases
  localparam int StCapture = 1;
  localparam int StGrid = 2;
  localparam int StThreshold = 4;
  localparam int StRefine = 5;
  localparam int StQuad = 7;
  localparam int StFine = 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  logic job_valid;
  logic job_ready;
  srch_job_t job;
  logic job_client;
  logic job_capture;
  logic cancel;
  logic done_valid;
  core_result_t done;
  logic sub_valid;
  logic [5:0] sub_index;
  logic signed [SubW-1:0] sub_i;
  logic signed [SubW-1:0] sub_q;
  logic snap_valid;
  snap_tap_t snap;
  logic snap_cut;
  logic code_req_valid;
  logic code_req_ready;
  logic [CodeAddrW-1:0] code_req_addr;
  logic code_rsp_valid;
  logic [CodeWordW-1:0] code_rsp_rdata;
  logic stage_valid;
  stage_e stage;

  sx_search_core dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .job_client_i    (job_client),
      .job_capture_i   (job_capture),
      .cancel_i        (cancel),
      .done_valid_o    (done_valid),
      .done_o          (done),
      .stage_valid_o   (stage_valid),
      .stage_o         (stage),
      .sub_valid_o     (sub_valid),
      .sub_index_o     (sub_index),
      .sub_i_o         (sub_i),
      .sub_q_o         (sub_q),
      .snap_valid_i    (snap_valid),
      .snap_i          (snap),
      .snap_cut_i      (snap_cut),
      .code_req_valid_o(code_req_valid),
      .code_req_ready_i(code_req_ready),
      .code_req_addr_o (code_req_addr),
      .code_rsp_valid_i(code_rsp_valid),
      .code_rsp_rdata_i(code_rsp_rdata)
  );

  int errors;
  longint cycle;
  sky satellite;
  sky first_sky;
  sky second_sky;
  search_model model;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("ERROR %s", message);
  endtask

  // Code memory
  // Requests are taken on random cycles and answered in order after a random
  // wait, as the engine's priority would delay them. Now and then the port
  // stays busy for 3,000 cycles, longer than the replica buffer lasts, so the
  // passes have to stall.
  logic [CodeWordW-1:0] code_memory[CodeWords];
  longint response_due[$];
  logic [CodeWordW-1:0] response_data[$];
  longint last_due;
  bit blackout;
  int blackout_left;
  longint stalls;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_req_ready <= 1'b0;
      code_rsp_valid <= 1'b0;
      response_due.delete();
      response_data.delete();
      last_due = 0;
      blackout_left = 0;
    end else begin
      if (code_req_valid && code_req_ready) begin
        if (code_req_addr < CodeAddrW'(CodeBase) ||
            code_req_addr >= CodeAddrW'(CodeBase + (CodeLength + 31) / 32)) begin
          fail($sformatf("code read outside the job's code at word %0d", code_req_addr));
        end
        last_due = last_due > cycle + 2 ? last_due + 1 :
            cycle + 2 + longint'($urandom_range(0, 40));
        response_due.push_back(last_due);
        response_data.push_back(code_memory[code_req_addr]);
      end
      if (blackout_left > 0) begin
        blackout_left--;
      end else if (blackout && $urandom_range(0, 19_999) == 0) begin
        blackout_left = 3000;
      end
      code_req_ready <= blackout_left == 0 && $urandom_range(0, 3) != 0;
      code_rsp_valid <= 1'b0;
      if (response_due.size() != 0 && response_due[0] <= cycle) begin
        void'(response_due.pop_front());
        code_rsp_valid <= 1'b1;
        code_rsp_rdata <= response_data.pop_front();
      end
    end
  end

  // Stalled pass cycles, to show that the stall path ran
  always @(posedge clk) begin
    if (rst_n && dut.pass_state_q == dut.PassRun && !dut.advance) stalls++;
  end

  // Results and sub-blocks
  int results_seen;
  int subs_seen;
  core_result_t last_result;
  longint done_cycle;
  int observed_i[64];
  int observed_q[64];

  always @(posedge clk) begin
    if (rst_n && sub_valid) begin
      if (int'(sub_index) != subs_seen) begin
        fail($sformatf("sub-block %0d arrived as number %0d", sub_index, subs_seen));
      end
      if (subs_seen < 64) begin
        observed_i[subs_seen] = int'(sub_i);
        observed_q[subs_seen] = int'(sub_q);
      end
      subs_seen++;
    end
    if (rst_n && done_valid) begin
      results_seen++;
      last_result = done;
      done_cycle  = cycle;
    end
  end

  // Job time against the price of the search documentation. A job is timed
  // from its acceptance, or from the end of its capture, to its result, less
  // the cycles its passes stalled on the code memory. The price allows each
  // pass 60 cycles of code memory latency, and the refinement the longest
  // quadratic, so a job may take less than its price by those, and never
  // more.
  localparam longint PassSetup = 100;
  localparam longint RefineSetup = 250;
  localparam longint FineCore = 8 * 10230 + 100;
  localparam longint JobPrice = 200;
  longint job_from;
  longint job_stalls;
  int job_passes;
  int stage_count[3];
  srch_job_t timed_job;
  int priced_jobs;
  longint price_worst;

  function automatic longint core_price(srch_job_t j, bit detected);
    longint pass = 10230 * (longint'(j.noncoh_m1) + 1) + 63 * longint'(j.step) + PassSetup;
    longint cells = (longint'(j.bins_m1) + 1) * (longint'(j.phases_m1) / 64 + 1);
    longint price = JobPrice + cells * pass;
    if (detected) price += 3 * pass + RefineSetup;
    if (detected && j.fine) price += FineCore;
    return price;
  endfunction

  always @(posedge clk) begin
    if (job_valid && job_ready) begin
      job_from = cycle;
      job_stalls = 0;
      job_passes = 0;
      stage_count = '{0, 0, 0};
      timed_job = job;
    end
    if (dut.state_q == StCapture) job_from = cycle + 1;
    if (dut.pass_state_q == dut.PassRun && !dut.advance) job_stalls++;
    if (dut.launch) job_passes++;
    if (stage_valid) stage_count[int'(stage)]++;
    if (rst_n && done_valid && !done.cancelled && !done.invalid_snap) begin
      automatic longint spent = cycle - job_from - job_stalls;
      automatic longint error = spent - core_price(timed_job, done.detected);
      automatic longint below = 65 * longint'(job_passes) + 200;
      automatic int cells = (int'(timed_job.bins_m1) + 1) * (int'(timed_job.phases_m1) / 64 + 1);
      automatic bit fine = done.detected && timed_job.fine;
      priced_jobs++;
      if (stage_count[StageGrid] != cells || stage_count[StageRefine] != int'(done.detected) ||
          stage_count[StageFine] != int'(fine)) begin
        fail($sformatf(
             "stages reported %0d, %0d and %0d for %0d cells, detected %0d, fine %0d",
             stage_count[StageGrid],
             stage_count[StageRefine],
             stage_count[StageFine],
             cells,
             done.detected,
             fine
             ));
      end
      if ((error < 0 ? -error : error) > (price_worst < 0 ? -price_worst : price_worst))
        price_worst = error;
      if (error > 50 || error < -below) begin
        fail($sformatf("job took %0d cycles beside its stalls, %0d off its price", spent, error));
      end
    end
  end

  // Snapshot tap
  int tap_gap;
  int tap_limit;
  bit tap_enable;
  bit cut_pending;
  longint unsigned tap_base;

  task automatic feed_snapshot();
    for (int n = 0; n < SnapSamples && tap_enable; n++) begin
      if (n == tap_limit && cut_pending) begin
        snap_cut <= 1'b1;
        @(posedge clk);
        snap_cut <= 1'b0;
        cut_pending = 0;
      end
      snap_valid <= 1'b1;
      snap.index <= SampleCountW'(tap_base + 4 * longint'(n));
      snap.sample.i <= DecSampleW'(satellite.decimated_i[n]);
      snap.sample.q <= DecSampleW'(satellite.decimated_q[n]);
      @(posedge clk);
      snap_valid <= 1'b0;
      repeat (tap_gap - 1) @(posedge clk);
    end
  endtask

  function automatic srch_job_t make_job(job_cfg_t config_value);
    srch_job_t value;
    value = '0;
    value.code_base = CodeAddrW'(config_value.code_base);
    value.code_len_m1 = ChipW'(config_value.code_len - 1);
    value.boc = config_value.boc;
    value.code_rate = config_value.code_rate;
    value.start_phase = 16'(config_value.start_phase);
    value.phases_m1 = 11'(config_value.phases_m1);
    value.step = 8'(config_value.step);
    value.bins_m1 = 6'(config_value.bins_m1);
    value.center_hz = config_value.center_hz;
    value.spacing_hz = 16'(config_value.spacing_hz);
    value.noncoh_m1 = 3'(config_value.noncoh_m1);
    value.threshold = 16'(config_value.threshold);
    value.fine = config_value.fine;
    return value;
  endfunction

  task automatic submit(job_cfg_t config_value, bit capture);
    while (!job_ready) @(posedge clk);
    job <= make_job(config_value);
    job_client <= 1'b0;
    job_capture <= capture;
    job_valid <= 1'b1;
    @(posedge clk);
    job_valid <= 1'b0;
    subs_seen = 0;
  endtask

  task automatic wait_result(int expected_count);
    longint start;
    start = cycle;
    while (results_seen < expected_count && cycle - start < JobTimeout) @(posedge clk);
    if (results_seen < expected_count) fail("no result before the timeout");
  endtask

  // Full job against the model
  task automatic check_job(string name, job_cfg_t config_value, bit capture, real code_bound,
                           real doppler_bound);
    result_t expected;
    int count;
    real code_error;
    real doppler_error;
    model.job = config_value;
    count = results_seen + 1;
    submit(config_value, capture);
    if (capture) begin
      tap_enable = 1;
      feed_snapshot();
    end
    wait_result(count);
    expected = model.run();
    if (last_result.cancelled || last_result.invalid_snap)
      fail({name, ": flagged cancelled or invalid"});
    if (capture && last_result.snap_start != SampleCountW'(tap_base))
      fail({name, ": snapshot start"});
    if (last_result.detected != expected.detected)
      fail($sformatf("%s: detected %0b, model %0b", name, last_result.detected, expected.detected));
    if (64'(last_result.peak) != expected.peak)
      fail($sformatf("%s: peak %0d, model %0d", name, last_result.peak, expected.peak));
    if (64'(last_result.grid_sum) != expected.grid_sum)
      fail($sformatf("%s: grid sum %0d, model %0d", name, last_result.grid_sum, expected.grid_sum));
    if (int'(last_result.peak_phase) != expected.peak_phase || int'(last_result.peak_bin) != expected.peak_bin) begin
      fail($sformatf(
           "%s: peak at phase %0d bin %0d, model %0d %0d",
           name,
           last_result.peak_phase,
           last_result.peak_bin,
           expected.peak_phase,
           expected.peak_bin
           ));
    end
    if (last_result.code_phase != expected.code_phase || last_result.doppler != expected.doppler) begin
      fail($sformatf(
           "%s: refined %0d (2^-8 sample) %0d (2^-8 Hz), model %0d %0d",
           name,
           last_result.code_phase,
           last_result.doppler,
           expected.code_phase,
           expected.doppler
           ));
    end
    if (config_value.fine && expected.detected) begin
      if (subs_seen != 64) fail($sformatf("%s: %0d sub-blocks", name, subs_seen));
      for (int k = 0; k < 64; k++) begin
        if (observed_i[k] != expected.sub_i[k] || observed_q[k] != expected.sub_q[k]) begin
          fail($sformatf(
               "%s: sub-block %0d is %0d %0d, model %0d %0d",
               name,
               k,
               observed_i[k],
               observed_q[k],
               expected.sub_i[k],
               expected.sub_q[k]
               ));
        end
      end
    end else if (subs_seen != 0) begin
      fail($sformatf("%s: %0d sub-blocks without fine frequency", name, subs_seen));
    end

    // Truth
    code_error = real'(last_result.code_phase) / 256.0 - satellite.code_start / 4.0;
    doppler_error = real'(last_result.doppler) / 256.0 - satellite.doppler;
    $display(
        "%s: detected %0b peak %0d at phase %0d bin %0d, code error %f sample, Doppler error %f Hz",
        name, last_result.detected, last_result.peak, last_result.peak_phase, last_result.peak_bin,
        code_error, doppler_error);
    if (code_bound > 0.0 && (code_error > code_bound || code_error < -code_bound)) begin
      fail($sformatf("%s: code phase off the truth by %f sample", name, code_error));
    end
    if (doppler_bound > 0.0 && (doppler_error > doppler_bound || doppler_error < -doppler_bound)) begin
      fail($sformatf("%s: Doppler off the truth by %f Hz", name, doppler_error));
    end
  endtask

  // Cancel in one stage; the core must be idle with its result out in time
  task automatic check_cancel(string name, job_cfg_t config_value, bit capture, int state,
                              bit in_run);
    int count;
    longint cancel_cycle;
    count = results_seen + 1;
    submit(config_value, capture);
    if (capture) begin
      tap_enable = 1;
      fork
        feed_snapshot();
      join_none
    end
    while (!(int'(dut.state_q) == state &&
             (!in_run || dut.pass_state_q == dut.PassRun && dut.index_q > 0)) &&
           results_seen < count) begin
      @(posedge clk);
    end
    if (results_seen >= count) begin
      fail({name, ": job ended before the stage was reached"});
      return;
    end
    repeat ($urandom_range(0, 7)) @(posedge clk);
    cancel <= 1'b1;
    @(posedge clk);
    cancel <= 1'b0;
    cancel_cycle = cycle;
    tap_enable   = 0;
    while (results_seen < count && cycle - cancel_cycle < CancelLimit) @(posedge clk);
    if (results_seen < count) begin
      fail({name, ": no result within 64 cycles of the cancel"});
      wait_result(count);
    end else begin
      $display("%s: result %0d cycles after the cancel", name, done_cycle - cancel_cycle + 1);
    end
    if (!last_result.cancelled) fail({name, ": result not flagged cancelled"});
    if ((state == StCapture || state == StGrid) &&
        (last_result.code_phase != 0 || last_result.doppler != 0)) begin
      fail({name, ": untested job reports a refined point"});
    end
    if (last_result.detected) fail({name, ": cancelled result flagged detected"});
    if (capture && !last_result.invalid_snap)
      fail({name, ": cancelled capture not flagged invalid"});
    repeat (2) @(posedge clk);
    if (!job_ready) fail({name, ": core not idle after the result"});
    repeat (200) @(posedge clk);
    if (sub_valid) fail({name, ": sub-block after the cancel"});
  endtask

  job_cfg_t base_job;
  job_cfg_t edge_job;
  job_cfg_t wide_job;
  job_cfg_t step_one_job;
  job_cfg_t random_job;
  job_cfg_t long_job;
  job_cfg_t far_step_job;
  job_cfg_t boc_job;
  int random_jobs;

  initial begin
    // Reset falls before the first clock edge whatever its random start value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    results_seen = 0;
    priced_jobs = 0;
    price_worst = 0;
    job_valid = 1'b0;
    job = '0;
    job_client = 1'b0;
    job_capture = 1'b0;
    cancel = 1'b0;
    snap_valid = 1'b0;
    snap = '0;
    snap_cut = 1'b0;
    tap_enable = 0;
    cut_pending = 0;
    tap_limit = 0;
    tap_base = 64'd123_456;
    if (!$value$plusargs("tap_gap=%d", tap_gap)) tap_gap = 2;
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 4;
    if (!$value$plusargs("blackout=%d", blackout)) blackout = 1;
    stalls = 0;

    // Code and sky
    first_sky = new();
    second_sky = new();
    model = new();
    first_sky.code = new[CodeLength];
    second_sky.code = new[CodeLength];
    model.code = new[CodeLength];
    for (int w = 0; w < CodeWords; w++) code_memory[w] = $urandom;
    for (int chip = 0; chip < CodeLength; chip++) begin
      first_sky.code[chip] = code_memory[CodeBase+chip/32][chip%32];
      second_sky.code[chip] = first_sky.code[chip];
      model.code[chip] = first_sky.code[chip];
    end
    first_sky.rate = CodeRate;
    first_sky.boc = 0;
    first_sky.code_start = 4.0 * 37.3;
    first_sky.doppler = 1130.0;
    first_sky.carrier_phase = 0.7;
    first_sky.amplitude = 1.5;
    first_sky.noise = 2.0;
    first_sky.generate_samples();
    second_sky.rate = CodeRate;
    second_sky.boc = 1;
    second_sky.code_start = 0.5;
    second_sky.doppler = -2345.0;
    second_sky.carrier_phase = 2.1;
    second_sky.amplitude = 1.5;
    second_sky.noise = 2.0;
    second_sky.generate_samples();
    satellite = first_sky;
    for (int n = 0; n < SnapSamples; n++) begin
      model.store(n, satellite.decimated_i[n], satellite.decimated_q[n]);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Jobs
    base_job = '{
        code_base: CodeBase,
        code_len: CodeLength,
        boc: 0,
        code_rate: CodeRate,
        start_phase: 0,
        phases_m1: 63,
        step: 2,
        bins_m1: 4,
        center_hz: 1000,
        spacing_hz: 250,
        noncoh_m1: 0,
        threshold: 64,
        fine: 1
    };
    edge_job = base_job;
    edge_job.phases_m1 = 35;
    edge_job.step = 1;
    edge_job.bins_m1 = 2;
    edge_job.center_hz = 500;
    edge_job.noncoh_m1 = 1;
    edge_job.fine = 0;
    wide_job = base_job;
    wide_job.boc = 1;
    wide_job.phases_m1 = 69;
    wide_job.step = 5;
    wide_job.bins_m1 = 0;
    wide_job.threshold = 16'hffff;
    wide_job.fine = 0;
    step_one_job = base_job;
    step_one_job.start_phase = 20;
    step_one_job.phases_m1 = 40;
    step_one_job.step = 1;
    step_one_job.bins_m1 = 1;
    step_one_job.center_hz = 1125;
    step_one_job.spacing_hz = 100;
    step_one_job.noncoh_m1 = 2;
    step_one_job.fine = 0;

    // Bounds: interpolation bias + raw edge sampling 0.25 sample + 4 sigma of noise
    check_job("capture_grid_fine", base_job, 1, 0.20 + 0.25 + 0.10, 4.1 + 24.0);
    // Window ends below the peak in code and in Doppler: both clamp to the edge
    check_job("edge_clamp", edge_job, 0, 0.0, 0.0);
    if (last_result.code_phase != 35 * 256) fail("edge_clamp: code phase not at the window end");
    if (last_result.doppler != 750 * 256) fail("edge_clamp: Doppler not at the window end");
    check_job("boc_two_blocks", wide_job, 0, 0.0, 0.0);
    check_job("step_one_noncoh", step_one_job, 0, 0.09 + 0.25 + 0.10, 0.25 + 33.0);

    // Eight sums over the whole snapshot
    long_job = base_job;
    long_job.step = 3;
    long_job.bins_m1 = 2;
    long_job.center_hz = 1250;
    long_job.noncoh_m1 = 7;
    long_job.fine = 0;
    check_job("eight_sums", long_job, 0, 0.0, 0.0);

    // Largest step, where the delay line fills for 16,065 samples
    far_step_job = base_job;
    far_step_job.start_phase = 30;
    far_step_job.step = 255;
    far_step_job.phases_m1 = 2;
    far_step_job.bins_m1 = 1;
    far_step_job.fine = 0;
    check_job("step_255", far_step_job, 0, 0.0, 0.0);

    // Random geometry around the satellite, checked against the model only
    for (int round = 0; round < random_jobs; round++) begin
      random_job = base_job;
      random_job.step = $urandom_range(1, 6);
      random_job.phases_m1 = $urandom_range(8, 72);
      random_job.start_phase = $urandom_range(0, 40);
      random_job.bins_m1 = $urandom_range(0, 4);
      random_job.spacing_hz = $urandom_range(100, 500);
      random_job.center_hz = (1130 + $urandom_range(0, 600) - 300) *
          ($urandom_range(0, 1) ? 1 : -1);
      random_job.noncoh_m1 = $urandom_range(0, 1);
      random_job.threshold = $urandom_range(16, 400);
      random_job.fine = $urandom_range(0, 1);
      random_job.boc = $urandom_range(0, 3) == 0;
      $display("random_%0d: start %0d phases %0d step %0d bins %0d spacing %0d centre %0d sums %0d",
               round, random_job.start_phase, random_job.phases_m1 + 1, random_job.step,
               random_job.bins_m1 + 1, random_job.spacing_hz, random_job.center_hz,
               random_job.noncoh_m1 + 1);
      check_job($sformatf("random_%0d", round), random_job, 0, 0.0, 0.0);
    end

    // Cancel in every stage
    check_cancel("cancel_grid_priming", wide_job, 0, StGrid, 0);
    check_cancel("cancel_grid_run", base_job, 0, StGrid, 1);
    check_cancel("cancel_threshold", base_job, 0, StThreshold, 0);
    check_cancel("cancel_refine", base_job, 0, StRefine, 1);
    check_cancel("cancel_quadratic", base_job, 0, StQuad, 0);
    check_cancel("cancel_fine", base_job, 0, StFine, 1);
    // Nothing of a stopped job may leak into the next one
    check_job("after_cancels", base_job, 0, 0.20 + 0.25 + 0.10, 4.1 + 24.0);
    // Core reset in the middle of a pass, then a capture job in the first
    // cycle after it. The reset drops the stored snapshot, so it must capture.
    submit(base_job, 0);
    while (!(dut.pass_state_q == dut.PassRun && dut.index_q > 1000)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    check_job("after_reset", base_job, 1, 0.20 + 0.25 + 0.10, 4.1 + 24.0);
    // BOC(1,1) satellite at a negative Doppler with its code starting at the
    // snapshot's first sample, so the fine pass places the replica behind it
    satellite = second_sky;
    for (int n = 0; n < SnapSamples; n++) begin
      model.store(n, satellite.decimated_i[n], satellite.decimated_q[n]);
    end
    boc_job = base_job;
    boc_job.boc = 1;
    boc_job.phases_m1 = 15;
    boc_job.step = 1;
    boc_job.center_hz = -2250;
    // BOC(1,1) bias at step 1 is 0.11 sample
    check_job("boc_negative_doppler", boc_job, 1, 0.11 + 0.25 + 0.10, 4.1 + 24.0);

    check_cancel("cancel_capture", base_job, 1, StCapture, 0);

    // Cut during capture
    begin
      int count;
      count = results_seen + 1;
      cut_pending = 1;
      tap_limit = 1000;
      submit(base_job, 1);
      tap_enable = 1;
      feed_snapshot();
      wait_result(count);
      if (!last_result.invalid_snap || last_result.cancelled || last_result.detected) begin
        fail("snapshot_cut: result not flagged invalid alone");
      end
      if (last_result.code_phase != 0 || last_result.peak != 0) begin
        fail("snapshot_cut: result carries a grid point");
      end
      if (done_cycle - cycle > 0) fail("snapshot_cut: result late");
      $display("snapshot_cut: invalid snapshot reported");
    end

    if (results_seen != 17 + random_jobs) begin
      fail($sformatf("%0d results for %0d jobs", results_seen, 17 + random_jobs));
    end
    $display("passes stalled for %0d cycles in all", stalls);
    $display("job time against the price: worst %0d cycles over %0d jobs", price_worst,
             priced_jobs);
    if (priced_jobs == 0) fail("no job was timed against its price");
    if (blackout && stalls == 0) fail("no pass ever stalled on the code memory");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd40_000_000 * ClockPeriod);
    $display("ERROR watchdog expired");
    $finish;
  end

endmodule
