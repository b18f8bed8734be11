// Unit bench of sx_loop against the double-precision model in tb_loop_pkg

`timescale 1ps / 1ps

module tb_loop;

  import sx_pkg::*;
  import tb_loop_pkg::*;

  localparam int unsigned HalfPeriod = 873;
  localparam int unsigned ChanSplit = 64;
  localparam int unsigned MaxCyclesPerInterval = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  part_t part;
  logic in_valid;
  logic in_ready;
  disc_out_t in_data;
  logic div_req_valid;
  logic div_req_ready;
  div_req_t div_req;
  logic div_rsp_valid;
  logic [DivQuotW-1:0] div_rsp_quot;
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic rsp_valid;
  rsp_t rsp;
  logic rec_valid;
  logic rec_ready;
  record_t rec;

  assign part = '{
          locked: 1'b1,
          chan_split: 8'(ChanSplit),
          quota0: '0,
          quota1: '0,
          code_split: '0
      };

  sx_loop dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .part_i         (part),
      .count_i        (SampleCountW'(cycle)),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_data),
      .div_req_valid_o(div_req_valid),
      .div_req_ready_i(div_req_ready),
      .div_req_o      (div_req),
      .div_rsp_valid_i(div_rsp_valid),
      .div_rsp_quot_i (div_rsp_quot),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .rsp_valid_i    (rsp_valid),
      .rsp_i          (rsp),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_o          (rec)
  );

  task automatic fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // Divider: the shared unit's contract, all ones for a zero divisor or overflow
  int unsigned div_wait = 0;
  bit div_busy = 1'b0;
  logic [DivQuotW-1:0] div_result;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy <= 1'b0;
      div_rsp_valid <= 1'b0;
      div_req_ready <= 1'b0;
    end else begin
      div_rsp_valid <= 1'b0;
      div_req_ready <= !div_busy && ($urandom_range(3) != 0);
      if (div_req_valid && div_req_ready) begin
        logic [DivNumW-1:0] quotient;
        div_busy <= 1'b1;
        div_req_ready <= 1'b0;
        div_wait <= $urandom_range(60, 20);
        if (div_req.den == '0) begin
          div_result <= '1;
        end else begin
          quotient = div_req.num / DivNumW'(div_req.den);
          div_result <= quotient > DivNumW'({DivQuotW{1'b1}}) ? '1 : DivQuotW'(quotient);
        end
      end else if (div_busy) begin
        if (div_wait == 0) begin
          div_busy <= 1'b0;
          div_rsp_valid <= 1'b1;
          div_rsp_quot <= div_result;
        end else begin
          div_wait <= div_wait - 1;
        end
      end
    end
  end

  bit free_flow = 1'b0;

  // Command lane: random ready, responses in order, some of them stale
  int unsigned rsp_delay[$];
  int unsigned responses_due = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_delay.delete();
    end else begin
      cmd_ready <= free_flow || $urandom_range(9) < 7;
      rsp_valid <= 1'b0;
      if (cmd_valid && cmd_ready) begin
        rsp_delay.push_back($urandom_range(6, 2));
      end
      foreach (rsp_delay[i]) begin
        if (rsp_delay[i] > 0) rsp_delay[i]--;
      end
      if (rsp_delay.size() > 0 && rsp_delay[0] == 0) begin
        void'(rsp_delay.pop_front());
        rsp_valid <= 1'b1;
        rsp.src <= SrcLoop;
        rsp.status <= $urandom_range(3) == 0 ? AdmitStale : AdmitAccepted;
        rsp.data <= '0;
      end
    end
  end

  // Record sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      rec_ready <= free_flow || $urandom_range(4) != 0;
    end
  end

  // Scoreboard
  loop_model model = new();
  expect_t cmd_queue[$];
  expect_t rec_queue[$];
  bit rec_is_event[$];
  longint unsigned rec_pushed[$];
  int unsigned cmd_word = 0;
  logic [31:0] freq_low;
  real last_freq_hz[NumChannels];
  real last_code_rate[NumChannels];
  int unsigned event_count = 0;
  int unsigned tracking_count = 0;
  real last_cn0_db[NumChannels];
  real fresh_cn0[$];
  real cn0_sum[NumChannels];
  int unsigned cn0_count[NumChannels];

  function automatic logic [ChanW-1:0] relative(disc_out_t in);
    return in.client ? ChanW'(in.chan - ChanSplit) : in.chan;
  endfunction

  function automatic real freq_tolerance(real hz);
    return 0.002 + 1.0e-7 * (hz < 0.0 ? -hz : hz);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      expect_t e;
      if (cmd_queue.size() == 0) begin
        fail($sformatf("unexpected command to channel %0d", cmd.chan));
      end else begin
        e = cmd_queue[0];
        check(cmd.src == SrcLoop && cmd.op == OpCtlWrite, "command source or op");
        check(cmd.chan == e.in.chan && cmd.client == e.in.client, $sformatf(
              "command channel %0d, expected %0d", cmd.chan, e.in.chan));
        check(cmd.gen == e.in.gen, $sformatf(
              "command generation %0d, expected %0d", cmd.gen, e.in.gen));
        unique case (cmd_word)
          0: begin
            check(cmd.word == RegFreqLo, "first write is not FREQ_LO");
            freq_low = cmd.data;
            cmd_word = 1;
          end
          1: begin
            logic signed [CarrFreqW-1:0] word;
            real hz;
            check(cmd.word == RegFreqHi, "second write is not FREQ_HI");
            check(cmd.data[31:16] == '0, "FREQ_HI reserved bits set");
            word = {cmd.data[15:0], freq_low};
            hz   = real'(word) / WordPerHz;
            check((hz - e.freq_hz) <= freq_tolerance(e.freq_hz
                  ) && (e.freq_hz - hz) <= freq_tolerance(e.freq_hz), $sformatf(
                  "channel %0d frequency %f Hz, model %f Hz", e.in.chan, hz, e.freq_hz));
            last_freq_hz[e.in.chan] = hz;
            cmd_word = 2;
          end
          default: begin
            real rate;
            check(cmd.word == RegCodeRate, "third write is not CODE_RATE");
            rate = real'(cmd.data);
            check(rate - e.code_rate <= 3.0 && e.code_rate - rate <= 3.0, $sformatf(
                  "channel %0d code rate %0d, model %f", e.in.chan, cmd.data, e.code_rate));
            last_code_rate[e.in.chan] = rate;
            cmd_word = 0;
            void'(cmd_queue.pop_front());
          end
        endcase
      end
    end
  end

  task automatic check_tracking(logic [RecordW-1:0] d, expect_t e, longint unsigned pushed);
    disc_out_t in;
    logic signed [CarrFreqW-1:0] word;
    real hz;
    real cn0;
    in = e.in;
    check(d[3:0] == RecTracking && d[4] == 1'b0, "tracking record type");
    check(d[5] == in.invalid && d[6] == in.saturated, "tracking invalid or saturated flag");
    if (e.lock_sure) begin
      check(d[7] == e.locked, $sformatf("channel %0d lock %0d, model %0d", in.chan, d[7], e.locked
            ));
      check(d[319:288] == e.out_of_lock, $sformatf(
            "channel %0d out of lock %0d, model %0d", in.chan, d[319:288], e.out_of_lock));
    end
    check(d[8] == in.trk.loop.closed && d[11:9] == in.taps_n, "tracking closed or N");
    check(d[18:12] == relative(in) && d[22:19] == in.gen, "tracking channel or generation");
    check(d[26:23] == in.code_case && d[27] == in.freq_valid && d[28] == in.first,
          "tracking case, frequency valid or first");
    check(d[29] == e.cn0_valid, "tracking C/N0 valid");
    check(d[30] == e.lost, $sformatf(
          "channel %0d lost-interval flag %0d, model %0d", in.chan, d[30], e.lost));
    check(d[31] == 1'b0, "tracking bit 31");
    check(d[63:32] == in.epoch, "tracking epoch");
    check($signed(d[95:64]) == 32'(in.prompt_i) && $signed(d[127:96]) == 32'(in.prompt_q),
          "tracking prompt");
    check($signed(d[159:128]) == 32'(in.data_i) && $signed(d[191:160]) == 32'(in.data_q),
          "tracking data arm");
    check(d[207:192] == in.code_err && d[223:208] == in.phase_err && d[239:224] == in.freq_err,
          "tracking discriminator outputs");
    cn0 = real'(d[255:240]) / 256.0;
    if (e.cn0_valid) begin
      check(cn0 - e.cn0_db <= e.cn0_tol && e.cn0_db - cn0 <= e.cn0_tol, $sformatf(
            "channel %0d C/N0 %f dB-Hz, model %f, allowed %f", in.chan, cn0, e.cn0_db, e.cn0_tol));
      last_cn0_db[in.chan] = cn0;
      if (e.cn0_fresh) begin
        cn0_sum[in.chan] += cn0;
        cn0_count[in.chan]++;
        fresh_cn0.push_back(cn0);
      end
    end
    check(d[287:256] == 32'(in.peak_env), "tracking peak envelope");
    word = d[367:320];
    hz   = real'(word) / WordPerHz;
    check((hz - e.freq_hz) <= freq_tolerance(e.freq_hz) && (e.freq_hz - hz) <= freq_tolerance(
          e.freq_hz), $sformatf("record frequency %f Hz, model %f Hz", hz, e.freq_hz));
    check(real'(d[415:384]) - e.code_rate <= 3.0 && e.code_rate - real'(d[415:384]) <= 3.0,
          "record code rate");
    check(64'(d[455:416]) >= pushed && 64'(d[455:416]) <= cycle, "tracking sample index");
    check(d[383:368] == '0 && d[511:456] == '0, "tracking reserved bits");
  endtask

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      if (rec_queue.size() == 0) begin
        fail("unexpected record");
      end else begin
        expect_t e;
        bit is_event;
        longint unsigned pushed;
        e = rec_queue.pop_front();
        is_event = rec_is_event.pop_front();
        pushed = rec_pushed.pop_front();
        check(rec.client == e.in.client, "record client");
        if (is_event) begin
          event_count++;
          check(
              rec.data[3:0] == RecEvent && rec.data[11:8] == 4'd5, $sformatf(
              "expected a loss-of-lock event on channel %0d, got type %0d", e.in.chan, rec.data[3:0]
              ));
          check(rec.data[18:12] == relative(e.in) && rec.data[22:19] == e.in.gen,
                "event channel or generation");
          check(rec.data[63:32] == e.out_of_lock, $sformatf(
                "event count %0d, model %0d", rec.data[63:32], e.out_of_lock));
          check(64'(rec.data[103:64]) >= pushed && 64'(rec.data[103:64]) <= cycle,
                "event sample index");
          check(rec.data[7:4] == '0 && rec.data[31:23] == '0 && rec.data[511:104] == '0,
                "event reserved bits");
        end else begin
          tracking_count++;
          check_tracking(rec.data, e, pushed);
        end
      end
    end
  end

  // Driver
  task automatic send(disc_out_t d);
    expect_t e;
    e = model.step(d);
    if (e.closed) cmd_queue.push_back(e);
    if (e.loss_event) begin
      rec_queue.push_back(e);
      rec_is_event.push_back(1'b1);
      rec_pushed.push_back(cycle);
    end
    if (e.record) begin
      rec_queue.push_back(e);
      rec_is_event.push_back(1'b0);
      rec_pushed.push_back(cycle);
    end
    @(negedge clk);
    in_valid = 1'b1;
    in_data  = d;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    in_data  = '0;
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (cmd_queue.size() != 0 || rec_queue.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("outputs still missing after %0d cycles", limit));
        cmd_queue.delete();
        rec_queue.delete();
        rec_is_event.delete();
        rec_pushed.delete();
        cmd_word = 0;
        return;
      end
    end
  endtask

  function automatic disc_out_t base_interval(int unsigned chan, gen_t gen);
    disc_out_t d;
    d = '0;
    d.chan = ChanW'(chan);
    d.client = chan >= ChanSplit;
    d.gen = gen;
    d.taps_n = 3'd3;
    d.trk.dump_len_m1 = 14'd1022;
    d.trk.coh_k = 5'd1;
    d.trk.loop_bw.pll_bw = 10'd120;
    d.trk.loop_bw.dll_bw = 10'd128;
    d.trk.loop.cn0_len_m1 = 6'd9;
    d.code_rate = 32'd107374182;
    d.code_case = 4'd5;
    return d;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap(real cycles);
    return cycles - $floor(cycles + 0.5);
  endfunction

  function automatic int clamp16(real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1_000_000, 1))) / 1_000_001.0;
    u2 = (real'($urandom_range(1_000_000, 0))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Closed carrier and code loop around a simulated signal. The signal's
  // carrier is f0 + df + rate t, and the replica starts at f0 with a code
  // phase error of code0 chips.
  task automatic run_plant(string name, int unsigned chan, gen_t gen, bit third, bit fll,
                           int unsigned pll_code, int unsigned fll_code, int unsigned coh_k,
                           real f0, real df, real rate, real code0, int unsigned intervals,
                           output real phase_out, output real freq_out, output real code_out,
                           input bit lead_invalid = 1'b0);
    disc_out_t d;
    real t;
    real period;
    real theta;
    real theta_prev;
    real f_nco;
    real f_true;
    real code_err;
    real chip_rate;
    real amplitude;
    theta = 0.0;
    theta_prev = 0.0;
    f_nco = f0;
    code_err = code0;
    chip_rate = 2.0 ** 32 / 40.0;
    amplitude = 2.0 ** 20;
    period = real'(coh_k) * 1023.0 / ChipRate;
    t = 0.0;

    // An invalid first interval, as after an enable that the engine had to
    // advance across missed blocks, seeds the state and sends nothing
    if (lead_invalid) begin
      d = base_interval(chan, gen);
      d.first = 1'b1;
      d.invalid = 1'b1;
      d.trk.coh_k = 5'(coh_k);
      d.trk.loop.closed = 1'b1;
      d.trk.loop.third = third;
      d.trk.loop.fll = fll;
      d.trk.loop_bw.pll_bw = 10'(pll_code);
      d.trk.loop_bw.fll_bw = 10'(fll_code);
      d.carr_freq = CarrFreqW'(longint'(f0 * WordPerHz));
      send(d);
      drain(4000);
    end

    for (int unsigned k = 0; k < intervals; k++) begin
      f_true = f0 + df + rate * t;
      theta = theta + (f_true - f_nco) * period;
      code_err = code_err + ((ChipRate + f_true / 1540.0) - chip_rate / CodeLsbPerChipRate) *
          period;
      t += period;

      d = base_interval(chan, gen);
      d.first = k == 0 && !lead_invalid;
      d.epoch = 32'(k * coh_k);
      d.trk.coh_k = 5'(coh_k);
      d.trk.loop.closed = 1'b1;
      d.trk.loop.third = third;
      d.trk.loop.fll = fll;
      d.trk.loop.trk_rec = 1'b1;
      d.trk.loop.rec_every_m1 = 4'd4;
      d.trk.loop_bw.pll_bw = 10'(pll_code);
      d.trk.loop_bw.fll_bw = 10'(fll_code);
      d.carr_freq = CarrFreqW'(longint'(f_nco * WordPerHz));
      d.code_rate = 32'($rtoi(chip_rate));
      d.prompt_i = CohW'($rtoi(amplitude * $cos(6.283185307179586 * theta)));
      d.prompt_q = CohW'($rtoi(amplitude * $sin(6.283185307179586 * theta)));
      d.peak_env = EnvW'($rtoi(amplitude));
      d.phase_err = 16'(clamp16(wrap(theta) * 65536.0));
      d.freq_valid = k != 0;
      d.freq_err = 16'(clamp16(wrap(theta - theta_prev) * 65536.0));
      d.code_err = 16'(clamp16(code_err * 4096.0));
      d.lost = k % 7 == 3;
      theta_prev = theta;
      send(d);
      drain(4000);
      f_nco = last_freq_hz[chan];
      chip_rate = last_code_rate[chan];
    end
    phase_out = wrap(theta);
    freq_out  = f_nco - (f0 + df + rate * t);
    code_out  = code_err;
    $display(
        "%s: after %0d intervals phase error %f cycle, frequency error %f Hz, code error %f chip",
        name, intervals, phase_out, freq_out, code_out);
  endtask

  // Power sum S2 of each C/N0 period as the engine forms it, and the shift
  // that brings it into 46 bits
  int unsigned wide_periods = 0;
  int unsigned widest_shift = 0;

  function automatic longint unsigned square(logic signed [CohW-1:0] value);
    longint unsigned magnitude_value;
    magnitude_value = value < 0 ? longint'(-value) : longint'(value);
    return magnitude_value * magnitude_value;
  endfunction

  // Open-loop channel with noisy prompts at a set C/N0
  task automatic run_cn0(int unsigned chan, gen_t gen, int unsigned coh_k, int unsigned len,
                         real cn0_db, int unsigned intervals, real sigma = 30000.0);
    disc_out_t d;
    real period;
    real amplitude;
    real mean;
    longint unsigned power_sum;
    int unsigned in_period;
    int unsigned shift;
    int unsigned shift_low;
    int unsigned shift_high;
    power_sum = 0;
    in_period = 0;
    shift_low = 64;
    shift_high = 0;
    period = real'(coh_k) * 1023.0 / ChipRate;
    amplitude = sigma * $sqrt(2.0 * period * (10.0 ** (cn0_db / 10.0)));
    for (int unsigned k = 0; k < intervals; k++) begin
      d = base_interval(chan, gen);
      d.first = k == 0;
      d.epoch = 32'(k * coh_k);
      d.trk.coh_k = 5'(coh_k);
      d.trk.loop.cn0_len_m1 = 6'(len - 1);
      d.trk.loop.trk_rec = 1'b1;
      d.carr_freq = CarrFreqW'(longint'(-2345.5 * WordPerHz));
      d.prompt_i = CohW'($rtoi(amplitude + sigma * gauss()));
      d.prompt_q = CohW'($rtoi(sigma * gauss()));
      d.phase_err = 16'($urandom_range(2000)) - 16'd1000;
      d.code_err = 16'($urandom_range(400)) - 16'd200;
      send(d);

      power_sum += square(d.prompt_i) + square(d.prompt_q);
      in_period++;
      if (in_period == len) begin
        shift = 0;
        while ((power_sum >> (2 * shift)) >= 64'h4000_0000_0000) shift++;
        if (shift > 0) wide_periods++;
        if (shift > widest_shift) widest_shift = shift;
        if (shift < shift_low) shift_low = shift;
        if (shift > shift_high) shift_high = shift;
        power_sum = 0;
        in_period = 0;
      end
    end
    drain(20000);
    mean = cn0_count[chan] == 0 ? 0.0 : cn0_sum[chan] / real'(cn0_count[chan]);
    $display(
        "C/N0 at %0.1f dB-Hz, %0d ms, %0d intervals, noise %0.0f: mean of %0d estimates %f dB-Hz, S2 shifts %0d to %0d",
        cn0_db, coh_k, len, sigma, cn0_count[chan], mean, 2 * shift_low, 2 * shift_high);
    check(mean > cn0_db - 1.5 && mean < cn0_db + 1.5, $sformatf(
          "mean C/N0 estimate %f dB-Hz far from %f", mean, cn0_db));
  endtask

  // Noise-free open-loop prompts at coherent times of 31 to 20,460 chips.
  // Every interval of a period has nearly the same phase, set so that the
  // quotient lands near a log-uniform target from 1 to 8,192, and every
  // estimate must match the formula computed here in double precision from
  // the same sums. The prompts stay below 2^20.5, so S2 of up to eight
  // intervals stays inside 46 bits and only the tables and the quotient's
  // step add to the error (see cn0_tolerance in tb_loop_pkg).
  int unsigned cn0_log_estimates = 0;

  task automatic run_cn0_log(int unsigned chan, gen_t gen, int unsigned coh_k,
                             int unsigned dump_chips, int unsigned periods);
    disc_out_t d;
    real t;
    real want[$];
    real allowed[$];
    real error;
    real worst;
    real mean;
    int unsigned interval;
    t = real'(coh_k * dump_chips) / ChipRate;
    fresh_cn0.delete();
    interval = 0;
    for (int unsigned p = 0; p < periods; p++) begin
      int unsigned len;
      real target;
      real amplitude;
      real angle;
      real s1;
      real s2;
      real ratio;
      len = $urandom_range(8, 1);
      target = 2.0 ** (13.0 * real'($urandom_range(1000)) / 1000.0);
      amplitude = 2.0 ** (16.0 + 4.5 * real'($urandom_range(1000)) / 1000.0);
      angle = $atan(1.0 / $sqrt(target));
      s1 = 0.0;
      s2 = 0.0;
      for (int unsigned k = 0; k < len; k++) begin
        real jitter;
        longint prompt_i;
        longint prompt_q;
        jitter   = 1.0 + 0.1 * (real'($urandom_range(1000)) / 500.0 - 1.0);
        prompt_i = longint'(amplitude * $cos(angle * jitter));
        prompt_q = longint'(amplitude * $sin(angle * jitter));
        if ($urandom_range(1) != 0) prompt_i = -prompt_i;
        if ($urandom_range(1) != 0) prompt_q = -prompt_q;
        s1 += real'(prompt_i < 0 ? -prompt_i : prompt_i);
        s2 += real'(prompt_i * prompt_i + prompt_q * prompt_q);

        d = base_interval(chan, gen);
        d.first = interval == 0;
        d.epoch = 32'(interval * coh_k);
        d.trk.coh_k = 5'(coh_k);
        d.trk.dump_len_m1 = 14'(dump_chips - 1);
        d.trk.loop.cn0_len_m1 = 6'(len - 1);
        d.trk.loop.trk_rec = 1'b1;
        d.trk.loop.rec_every_m1 = 4'd0;
        d.carr_freq = CarrFreqW'(longint'(812.25 * WordPerHz));
        d.prompt_i = CohW'(prompt_i);
        d.prompt_q = CohW'(prompt_q);
        d.peak_env = EnvW'($rtoi(amplitude));
        d.phase_err = 16'($urandom_range(600)) - 16'd300;
        d.code_err = 16'($urandom_range(200)) - 16'd100;
        send(d);
        interval++;
      end
      ratio = s1 * s1 / (real'(len) * s2 - s1 * s1);
      want.push_back(10.0 * $log10(ratio / t));
      allowed.push_back(loop_model::cn0_tolerance(s1, s2, real'(len), ratio, t));
    end
    drain(20000);

    check(fresh_cn0.size() == want.size(), $sformatf(
          "K D %0d: %0d fresh C/N0 estimates, expected %0d",
          coh_k * dump_chips,
          fresh_cn0.size(),
          want.size()
          ));
    worst = 0.0;
    mean  = 0.0;
    foreach (want[k]) begin
      if (k >= fresh_cn0.size()) break;
      error = fresh_cn0[k] - want[k];
      mean += error;
      if (magnitude(error) > magnitude(worst)) worst = error;
      check(magnitude(error) <= allowed[k], $sformatf(
            "K %0d D %0d: C/N0 %f dB-Hz, formula %f, off by %f, allowed %f",
            coh_k,
            dump_chips,
            fresh_cn0[k],
            want[k],
            error,
            allowed[k]
            ));
      cn0_log_estimates++;
    end
    mean = fresh_cn0.size() == 0 ? 0.0 : mean / real'(fresh_cn0.size());
    $display("C/N0 at K %0d D %0d (K D %0d): %0d estimates, mean error %f dB, worst %f dB",
             coh_k, dump_chips, coh_k * dump_chips, fresh_cn0.size(), mean, worst);
  endtask

  task automatic run_cn0_logs();
    int unsigned chan;
    chan = 16;
    for (int unsigned k = 1; k <= 5; k++) begin
      run_cn0_log(chan, 4'(k), k, 32, 16);
      run_cn0_log(chan + 64, 4'(k), k, 31, 16);
      chan++;
    end
    run_cn0_log(chan, 4'd1, 1, 33, 16);
    run_cn0_log(chan + 64, 4'd2, 3, 33, 16);
    run_cn0_log(chan, 4'd3, 1, 127, 16);
    run_cn0_log(chan + 64, 4'd4, 2, 127, 16);
    run_cn0_log(chan, 4'd5, 1, 1023, 16);
    run_cn0_log(chan + 64, 4'd6, 20, 1023, 16);
    check(cn0_log_estimates == 16 * 16, $sformatf(
          "%0d C/N0 estimates against the formula, expected %0d", cn0_log_estimates, 16 * 16));
  endtask

  // Locked, then quadrature-heavy prompts, then locked again
  task automatic run_loss_of_lock(int unsigned chan, gen_t gen);
    disc_out_t   d;
    int unsigned events_before;
    events_before = event_count;
    for (int unsigned k = 0; k < 90; k++) begin
      bit lost;
      lost = (k >= 20 && k < 50) || k >= 70;
      d = base_interval(chan, gen);
      d.first = k == 0;
      d.epoch = 32'(k);
      d.trk.loop.closed = k < 65;
      d.trk.loop.trk_rec = 1'b1;
      d.trk.loop.lol_limit = 8'd6;
      d.carr_freq = CarrFreqW'(longint'(500.0 * WordPerHz));
      d.prompt_i = lost ? CohW'(40000) : CohW'(900000);
      d.prompt_q = lost ? CohW'(-700000) : CohW'(30000);
      d.phase_err = 16'(k % 7) - 16'd3;
      if (k == 60) d.invalid = 1'b1;
      send(d);
    end
    drain(20000);
    check(event_count - events_before == 2, $sformatf(
          "%0d loss-of-lock events, expected 2", event_count - events_before));
  endtask

  // Update latency with free outputs, from the schedule in doc/loop.rst
  task automatic run_latency(int unsigned chan, int unsigned expected);
    disc_out_t   d;
    int unsigned cycles;
    drain(4000);
    repeat (20) @(posedge clk);
    free_flow = 1'b1;
    repeat (2) @(posedge clk);
    d = base_interval(chan, 4'd1);
    d.first = 1'b1;
    d.trk.loop.closed = 1'b1;
    d.trk.loop.third = 1'b1;
    d.trk.loop.fll = 1'b1;
    d.trk.loop.cn0_len_m1 = 6'd5;
    d.carr_freq = CarrFreqW'(longint'(1234.0 * WordPerHz));
    d.phase_err = 16'd100;
    cmd_queue.push_back(model.step(d));
    @(negedge clk);
    in_valid = 1'b1;
    in_data  = d;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    cycles = 0;
    @(negedge clk);
    in_valid = 1'b0;
    in_data  = '0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!cmd_valid && cycles < 1000);
    $display("first control write %0d cycles after the interval was taken", cycles);
    check(cycles == expected, $sformatf("update latency %0d cycles, expected %0d", cycles, expected
          ));
    drain(4000);
    free_flow = 1'b0;
  endtask

  // Every channel finishes an interval in one round
  task automatic run_burst(int unsigned count);
    longint unsigned start;
    longint unsigned span;
    disc_out_t d;
    start = cycle;
    for (int unsigned c = 0; c < count; c++) begin
      d = base_interval(c, gen_t'($urandom));
      d.first = 1'($urandom_range(1));
      d.epoch = $urandom;
      d.invalid = $urandom_range(9) == 0;
      d.trk.coh_k = 5'($urandom_range(20, 1));
      d.trk.dump_len_m1 = $urandom_range(1) != 0 ? 14'd1022 : 14'd4091;
      d.trk.loop.closed = 1'($urandom_range(1));
      d.trk.loop.third = 1'($urandom_range(1));
      d.trk.loop.fll = 1'($urandom_range(1));
      d.trk.loop.trk_rec = 1'($urandom_range(1));
      d.trk.loop.cn0_len_m1 = 6'($urandom_range(3));
      d.trk.loop_bw.pll_bw = 10'($urandom_range(160, 8));
      d.trk.loop_bw.fll_bw = 10'($urandom_range(80));
      d.trk.loop_bw.dll_bw = 10'($urandom_range(1023));
      d.carr_freq = CarrFreqW'(longint'((real'($urandom_range(10000)) - 5000.0) * WordPerHz));
      d.prompt_i = CohW'($urandom_range(2_000_000)) - CohW'(1_000_000);
      d.prompt_q = CohW'($urandom_range(2_000_000)) - CohW'(1_000_000);
      d.phase_err = 16'($urandom_range(16000)) - 16'd8000;
      d.freq_valid = 1'($urandom_range(1));
      d.freq_err = 16'($urandom_range(8000)) - 16'd4000;
      d.code_err = 16'($urandom_range(2000)) - 16'd1000;
      d.saturated = $urandom_range(7) == 0;
      d.lost = $urandom_range(5) == 0;
      send(d);
    end
    drain(count * MaxCyclesPerInterval);
    repeat (20) @(posedge clk);
    span = cycle - start;
    $display("burst of %0d intervals served in %0d cycles, %0d per interval", count, span,
             span / longint'(count));
    check(span < count * MaxCyclesPerInterval, "burst slower than the interval budget");
  endtask

  initial begin
    string selection;
    in_valid = 1'b0;
    in_data  = '0;
    for (int c = 0; c < NumChannels; c++) begin
      last_freq_hz[c] = 0.0;
      last_code_rate[c] = 0.0;
      last_cn0_db[c] = 0.0;
      cn0_sum[c] = 0.0;
      cn0_count[c] = 0;
    end
    repeat (3) @(posedge clk);
    #(HalfPeriod / 2) rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (!$value$plusargs("part=%s", selection)) selection = "main";

    if (selection == "cn0_log") begin
      run_cn0_logs();
    end else begin
      run_main();
    end

    $display("%0d checks, %0d tracking records, %0d loss-of-lock events", checks, tracking_count,
             event_count);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  task automatic run_main();
    real phase_error;
    real freq_error;
    real code_error;

    // Second-order PLL, 15 Hz, on a 5 Hz frequency step
    run_plant("second order step", 5, 4'd3, 1'b0, 1'b0, 120, 0, 1, 1000.0, 5.0, 0.0, 0.25, 600,
              phase_error, freq_error, code_error);
    check(magnitude(phase_error) < 0.002 && magnitude(freq_error) < 0.01 && magnitude(code_error
          ) < 0.005, "second-order loop did not settle on the step");

    // Third-order PLL, 18 Hz, with 8 Hz FLL assist on a 20 Hz step and a 30 Hz/s ramp
    run_plant("third order ramp", 70, 4'd9, 1'b1, 1'b1, 144, 64, 4, -1500.0, 20.0, 30.0, -0.3, 400,
              phase_error, freq_error, code_error);
    check(magnitude(phase_error) < 0.01 && magnitude(freq_error) < 0.1 && magnitude(code_error
          ) < 0.01, "third-order loop did not settle on the ramp");

    // Second-order PLL with first-order FLL assist, 40 Hz frequency error
    run_plant("second order with FLL", 30, 4'd1, 1'b0, 1'b1, 80, 40, 2, 250.0, 40.0, 0.0, 0.1, 300,
              phase_error, freq_error, code_error);
    check(magnitude(phase_error) < 0.005 && magnitude(freq_error) < 0.05,
          "FLL-assisted loop did not settle");

    // Pure FLL, second order, 10 Hz, on a 60 Hz error and a 20 Hz/s ramp
    run_plant("pure FLL", 31, 4'd2, 1'b1, 1'b1, 0, 80, 1, 4200.0, 60.0, 20.0, 0.0, 600, phase_error,
              freq_error, code_error);
    check(magnitude(freq_error) < 0.5, "pure FLL did not pull in");

    // C/N0 at three levels and coherent times
    run_cn0(9, 4'd5, 1, 50, 40.0, 300);
    run_cn0(10, 4'd6, 20, 64, 30.0, 256);
    run_cn0(11, 4'd7, 4, 64, 45.0, 256);

    // Prompts large enough that S2 passes 46 bits, so the normalization
    // shifts by 2 to 12
    run_cn0(12, 4'd8, 1, 50, 40.0, 300, 2.0 ** 19);
    run_cn0(13, 4'd9, 4, 64, 45.0, 256, 2.0 ** 21);
    run_cn0(14, 4'd10, 20, 8, 30.0, 64, 2.0 ** 24);
    check(wide_periods >= 18 && widest_shift >= 6, $sformatf(
          "%0d C/N0 periods with S2 past 46 bits, widest shift %0d, expected 18 and 12",
          wide_periods,
          2 * widest_shift
          ));

    // Loss of lock, twice, with an invalid interval in between and the
    // second one in open loop
    run_loss_of_lock(100, 4'd2);

    // A new generation restarts channel 5 from the engine's frequency
    run_plant("restart", 5, 4'd4, 1'b0, 1'b0, 120, 0, 1, -800.0, -3.0, 0.0, 0.0, 400, phase_error,
              freq_error, code_error);
    check(magnitude(phase_error) < 0.002 && magnitude(freq_error) < 0.01,
          "restarted loop did not settle");

    // Hand-over into closed loop: channel 70 still holds the third-order
    // state of the ramp run, and the new satellite starts from the handed-over
    // 2,200 Hz with an 8 Hz error behind an invalid first interval
    run_plant("hand-over", 70, 4'd10, 1'b1, 1'b1, 144, 64, 4, 2200.0, 8.0, 0.0, 0.2, 300,
              phase_error, freq_error, code_error, 1'b1);
    check(magnitude(phase_error) < 0.01 && magnitude(freq_error) < 0.1 && magnitude(code_error
          ) < 0.01, "handed-over loop did not pull in");

    // Update latency without a C/N0 estimate
    run_latency(40, 84);

    // Burst over 95 channels, then a reset in mid-burst
    run_burst(95);
    fork
      run_burst(40);
      begin
        repeat ($urandom_range(2500, 500)) @(posedge clk);
        #(HalfPeriod / 3) rst_n = 1'b0;
      end
    join_any
    repeat (3) @(posedge clk);
    disable fork;
    in_valid = 1'b0;
    cmd_queue.delete();
    rec_queue.delete();
    rec_is_event.delete();
    rec_pushed.delete();
    cmd_word = 0;
    model = new();
    #(HalfPeriod / 2) rst_n = 1'b1;
    run_burst(95);
  endtask

  initial begin
    #(64'd2_000_000_000_000);
    $fatal(1, "watchdog");
  end

endmodule
