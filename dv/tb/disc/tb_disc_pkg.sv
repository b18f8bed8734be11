// Stimulus records and scoreboard of the discriminator testbench
package tb_disc_pkg;
  import sx_pkg::*;
  import sx_ref_trk_pkg::*;

  localparam real ErrLsb = 1.0 / 4096.0;
  localparam real AngleLsb = 1.0 / 65536.0;

  // Angle bounds against double precision, in 2^-16 cycle. The CORDIC leaves
  // atan(2^-17) of residual and rounds to half an LSB. The cross and dot
  // products add up to sqrt(2) / 2^14 rad for each of the two 15-bit mantissas.
  localparam real PhaseBound = 1.5;
  localparam real FreqBound = 3.0;

  // One dump as the bench sends it, with the truth behind it
  class tb_disc_dump;
    dump_t d;
    sx_trk_shape_e shape;
    real offset;
    bit sweep;
    // Directed corner: the cases allowed (bit per case) and a zero estimate
    int allowed_cases;
    bit want_zero;
  endclass

  // Error statistics of one shape and N
  class tb_disc_stat;
    real worst_linear;
    real worst_all;
    int  points;
    int  sign_checked;
    int  sign_wrong;
    int  sign_zero;
  endclass

  class tb_disc_scoreboard;
    sx_ref_intake intake[NumChannels];
    sx_ref_interval expected[NumChannels][$];
    tb_disc_dump truth[NumChannels][$];
    tb_disc_dump building[NumChannels];

    bit check_sign;
    tb_disc_stat stats[string];
    string stat_keys[$];
    int errors;
    int checks;
    int outputs;
    int case_seen[11];
    int first_seen;
    int freq_valid_seen;
    int invalid_seen;
    real worst_phase;
    real worst_freq;
    int freq_checked;
    int phase_checked;
    int corners_checked;

    function new();
      foreach (intake[c]) intake[c] = new();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 30) $display("ERROR: %s", message);
    endfunction

    function void check(bit ok, string message);
      checks++;
      if (!ok) fail(message);
    endfunction

    function void disabled(int chan);
      intake[chan].disabled();
    endfunction

    // A dump as it enters the discriminator of an enabled channel
    function void sent(tb_disc_dump item);
      int c = int'(item.d.chan);
      sx_ref_interval done = intake[c].add(item.d);
      if (done != null) begin
        expected[c].push_back(done);
        truth[c].push_back(item);
      end
    endfunction

    function int outstanding();
      int total = 0;
      foreach (expected[c]) total += expected[c].size();
      return total;
    endfunction

    function tb_disc_stat stat(sx_trk_shape_e shape, int n);
      string key = $sformatf("%s N=%0d", sx_ref_shape::name(shape), n);
      if (!stats.exists(key)) begin
        stats[key] = new();
        stat_keys.push_back(key);
      end
      return stats[key];
    endfunction

    // One finished interval from the discriminator
    function void received(disc_out_t out);
      int c = int'(out.chan);
      sx_ref_interval want;
      tb_disc_dump item;
      sx_ref_disc_fixed_t fx;
      string where;
      int n;
      outputs++;
      if (expected[c].size() == 0) begin
        fail($sformatf("channel %0d: result with no interval expected (epoch %0d)", c, out.epoch));
        return;
      end
      want = expected[c].pop_front();
      item = truth[c].pop_front();
      n = want.taps_n;
      where = $sformatf("channel %0d epoch %0d", c, want.epoch);
      if (item.sweep) begin
        where = $sformatf("%s %s N=%0d offset %0.3f", where, sx_ref_shape::name(item.shape), n,
                          item.offset);
      end

      // Bookkeeping of the interval
      check(out.gen == want.gen && out.client == want.client && longint'(out.epoch) == want.epoch,
            $sformatf(
            "%s: gen %0d client %0d epoch %0d, expected %0d %0d %0d",
            where,
            out.gen,
            out.client,
            out.epoch,
            want.gen,
            want.client,
            want.epoch
            ));
      check(
          out.trk == want.last.trk && out.carr_freq == want.last.carr_freq &&
                out.code_rate == want.last.code_rate,
          $sformatf("%s: tracking settings or NCO words differ from the last dump", where));
      check(
          int'(out.taps_n) == n && out.invalid == want.invalid &&
                out.saturated == want.saturated && out.first == want.first,
          $sformatf(
          "%s: N %0d invalid %0d saturated %0d first %0d, expected %0d %0d %0d %0d",
          where,
          out.taps_n,
          out.invalid,
          out.saturated,
          out.first,
          n,
          want.invalid,
          want.saturated,
          want.first
          ));
      check(
          longint'(out.prompt_i) == want.sum_i[4] && longint'(out.prompt_q) == want.sum_q[4] &&
                longint'(out.data_i) == want.sum_i[DataArm] &&
                longint'(out.data_q) == want.sum_q[DataArm],
          $sformatf(
          "%s: prompt (%0d,%0d) data (%0d,%0d), expected (%0d,%0d) (%0d,%0d)",
          where,
          out.prompt_i,
          out.prompt_q,
          out.data_i,
          out.data_q,
          want.sum_i[4],
          want.sum_q[4],
          want.sum_i[DataArm],
          want.sum_q[DataArm]
          ));
      if (out.first) first_seen++;
      if (out.freq_valid) freq_valid_seen++;
      if (out.invalid) invalid_seen++;

      // Bit-exact results from the fixed-point definition
      fx = sx_ref_disc::fixed(
          want.sum_i,
          want.sum_q,
          n,
          int'(want.last.trk.loop.eps),
          want.last.trk.pilot,
          want.prev_ok,
          want.prev_i,
          want.prev_q
      );
      check(out.code_case == 4'(fx.code_case) && int'(out.code_err) == fx.code_err, $sformatf(
            "%s: case %0d code %0d, expected case %0d code %0d",
            where,
            out.code_case,
            out.code_err,
            fx.code_case,
            fx.code_err
            ));
      check(longint'(out.peak_env) == fx.peak_env, $sformatf(
            "%s: peak envelope %0d, expected %0d", where, out.peak_env, fx.peak_env));
      check(int'(out.phase_err) == fx.phase_err, $sformatf(
            "%s: phase %0d, expected %0d", where, out.phase_err, fx.phase_err));
      check(out.freq_valid == want.prev_ok && int'(out.freq_err) == fx.freq_err, $sformatf(
            "%s: freq_valid %0d freq %0d, expected %0d %0d",
            where,
            out.freq_valid,
            out.freq_err,
            want.prev_ok,
            fx.freq_err
            ));
      if (out.code_case <= 10) case_seen[out.code_case]++;
      if (item.allowed_cases != 0) begin
        corners_checked++;
        check(item.allowed_cases[out.code_case] && (!item.want_zero || out.code_err == 0),
              $sformatf(
              "%s: case %0d code %0d, allowed cases 0x%03h%s",
              where,
              out.code_case,
              out.code_err,
              item.allowed_cases,
              item.want_zero ? " with zero" : ""
              ));
      end

      // Double precision on exact envelopes
      compare_code(out, want, item, where);
      compare_carrier(out, want, where);
    endfunction

    protected function void compare_code(disc_out_t out, sx_ref_interval want, tb_disc_dump item,
                                         string where);
      real u[NumTaps];
      real peak = 0.0;
      real tol;
      real got = real'(out.code_err) * ErrLsb;
      real model;
      real err;
      int model_case;
      int n = want.taps_n;
      sx_ref_code_est est;
      tb_disc_stat s;
      if (!item.sweep) return;
      foreach (u[j]) u[j] = 0.0;
      for (int j = 4 - n; j <= 4 + n; j++) begin
        u[j] = sx_ref_disc::envelope(real'(want.sum_i[j]), real'(want.sum_q[j]));
        if (u[j] > peak) peak = u[j];
      end

      // A comparison within the CORDIC's envelope error may go either way
      tol = peak * 18.0 / 16.0 / 65536.0 + 4.0;
      est = sx_ref_disc::code(u, n, int'(want.last.trk.loop.eps), tol);
      model = est.nearest(got, model_case);
      err = sx_ref_disc::abs(got - model);
      s = stat(item.shape, n);
      s.points++;
      if (err > s.worst_all) s.worst_all = err;
      if (sx_ref_disc::abs(item.offset) <= real'(n) / 4.0 + 1e-9) begin
        if (err > s.worst_linear) s.worst_linear = err;
      end
      check(err <= 0.002, $sformatf(
            "%s: code %0.4f chip (case %0d), double-precision model %0.4f (case %0d)",
            where,
            got,
            out.code_case,
            model,
            model_case
            ));

      // Sign over the pull-in range
      if (sx_ref_disc::abs(
              item.offset
          ) < real'(n + 1) / 4.0 - 1e-9 && sx_ref_disc::abs(
              item.offset
          ) > 1e-9) begin
        bit right_sign = (item.offset > 0.0) ? out.code_err > 0 : out.code_err < 0;
        s.sign_checked++;
        if (!right_sign) s.sign_wrong++;
        if (out.code_err == 0) s.sign_zero++;
        if (check_sign) begin
          check(right_sign, $sformatf(
                "%s: code error %0.4f chip does not have the sign of the offset", where, got));
        end
      end
    endfunction

    protected function void compare_carrier(disc_out_t out, sx_ref_interval want, string where);
      real err;
      bit  pilot = want.last.trk.pilot;
      if (sx_ref_disc::envelope(real'(want.sum_i[4]), real'(want.sum_q[4])) >= 1024.0) begin
        err = real'(out.phase_err) * AngleLsb -
            sx_ref_disc::phase(real'(want.sum_i[4]), real'(want.sum_q[4]), pilot);
        err = sx_ref_disc::abs(err - $floor(err + 0.5)) / AngleLsb;
        if (!pilot && err > 16384.0) err = 32768.0 - err;
        if (err > worst_phase) worst_phase = err;
        phase_checked++;
        check(err <= PhaseBound, $sformatf(
              "%s: phase %0d is %0.2f LSB from double precision", where, out.phase_err, err));
      end
      if (want.prev_ok && sx_ref_disc::envelope(
              real'(want.prev_i), real'(want.prev_q)
          ) >= 1024.0 && sx_ref_disc::envelope(
              real'(want.sum_i[4]), real'(want.sum_q[4])
          ) >= 1024.0) begin
        err = real'(out.freq_err) * AngleLsb - sx_ref_disc::freq(
            real'(want.prev_i),
            real'(want.prev_q),
            real'(want.sum_i[4]),
            real'(want.sum_q[4]),
            pilot
        );
        err = sx_ref_disc::abs(err - $floor(err + 0.5)) / AngleLsb;
        if (!pilot && err > 16384.0) err = 32768.0 - err;
        if (err > worst_freq) worst_freq = err;
        freq_checked++;
        check(err <= FreqBound, $sformatf(
              "%s: frequency %0d is %0.2f LSB from double precision", where, out.freq_err, err));
      end
    endfunction

    function void report();
      foreach (stat_keys[k]) begin
        tb_disc_stat s = stats[stat_keys[k]];
        $display("  %-20s worst |code - model| %0.5f chip within +-N/4, %0.5f over %0d points",
                 stat_keys[k], s.worst_linear, s.worst_all, s.points);
        $display("  %-20s sign wrong at %0d of %0d offsets within +-(N+1)/4, %0d of them zero", "",
                 s.sign_wrong, s.sign_checked, s.sign_zero);
      end
      $display("  phase worst %0.2f LSB over %0d, frequency worst %0.2f LSB over %0d", worst_phase,
               phase_checked, worst_freq, freq_checked);
      $display("  %0d results: %0d first, %0d with frequency, %0d invalid", outputs, first_seen,
               freq_valid_seen, invalid_seen);
      for (int k = 0; k <= 10; k++)
      if (case_seen[k] > 0) $display("  case %0d: %0d", k, case_seen[k]);
    endfunction
  endclass

endpackage
