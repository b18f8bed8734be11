// Stimulus and scoreboard of the discriminator testbench
package tb_disc_pkg;
  import sx_pkg::*;
  import sx_ref_trk_pkg::*;

  localparam real ErrLsb = 1.0 / 4096.0;
  localparam real PhaseLsb = 1.0 / 65536.0;

  // One dump as the bench sends it, with the truth behind it
  class tb_disc_dump;
    dump_t d;
    sx_trk_shape_e shape;
    real offset;
    real amplitude;
    real carrier;
    bit sweep;
  endclass

  // Error statistics of one shape and N
  class tb_disc_stat;
    real worst_linear;
    real worst_all;
    int  points;
    int  sign_checked;
    int  sign_wrong;
  endclass

  class tb_disc_scoreboard;
    sx_ref_disc disc;
    sx_ref_coh coh[NumChannels];
    tb_disc_dump pending[NumChannels][$];
    tb_disc_dump interval[NumChannels][$];
    // Expected intervals of each channel in order, as the dumps that make them
    tb_disc_dump expected[NumChannels][$];
    bit expected_invalid[NumChannels][$];
    bit expected_first[NumChannels][$];
    real expected_sum_i[NumChannels][$][NumCorr];
    real expected_sum_q[NumChannels][$][NumCorr];
    int expected_taps[NumChannels][$];
    longint expected_epoch_first[NumChannels][$];
    longint expected_epoch_last[NumChannels][$];

    bit have_prev[NumChannels];
    real prev_i[NumChannels];
    real prev_q[NumChannels];
    bit fresh_gen[NumChannels];

    tb_disc_stat stats[string];
    int errors;
    int checks;
    int outputs;
    int case_seen[11];
    real worst_phase;
    real worst_freq;
    int freq_checked;
    int phase_checked;
    int epoch_first_seen;
    int epoch_last_seen;

    function new();
      disc = new();
      foreach (coh[c]) coh[c] = new();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 30) $display("ERROR: %s", message);
    endfunction

    function void check(bit ok, string message);
      checks++;
      if (!ok) fail(message);
    endfunction

    // A dump as it enters the discriminator
    function void sent(tb_disc_dump item);
      int c = int'(item.d.chan);
      bit restart = !coh[c].have_gen || coh[c].gen != item.d.gen;
      if (restart) begin
        fresh_gen[c] = 1'b1;
        have_prev[c] = 1'b0;
        interval[c].delete();
      end
      if (!coh[c].open) interval[c].delete();
      if (coh[c].add(item.d)) begin
        interval[c].push_back(item);
        expected[c].push_back(interval[c][interval[c].size()-1]);
        expected_invalid[c].push_back(coh[c].invalid);
        expected_first[c].push_back(fresh_gen[c]);
        expected_taps[c].push_back(coh[c].taps_n);
        expected_epoch_first[c].push_back(coh[c].first_epoch);
        expected_epoch_last[c].push_back(longint'(item.d.epoch));
        begin
          real si[NumCorr];
          real sq[NumCorr];
          foreach (si[j]) begin
            si[j] = coh[c].sum_i[j];
            sq[j] = coh[c].sum_q[j];
          end
          expected_sum_i[c].push_back(si);
          expected_sum_q[c].push_back(sq);
        end
        fresh_gen[c] = 1'b0;
        interval[c].delete();
      end else if (coh[c].open) begin
        interval[c].push_back(item);
      end
    endfunction

    function int outstanding();
      int total = 0;
      foreach (expected[c]) total += expected[c].size();
      return total;
    endfunction

    function tb_disc_stat stat(sx_trk_shape_e shape, int n);
      string key = $sformatf("%s N=%0d", sx_ref_shape::name(shape), n);
      if (!stats.exists(key)) stats[key] = new();
      return stats[key];
    endfunction

    // One finished interval from the discriminator
    function void received(disc_out_t out);
      int c = int'(out.chan);
      tb_disc_dump last;
      real si[NumCorr];
      real sq[NumCorr];
      real u[10];
      int n;
      sx_ref_code_est est;
      int model_case;
      real model_chips;
      real got_chips;
      real tol;
      outputs++;
      if (expected[c].size() == 0) begin
        fail($sformatf("channel %0d: interval out with none expected", c));
        return;
      end
      last = expected[c].pop_front();
      si = expected_sum_i[c].pop_front();
      sq = expected_sum_q[c].pop_front();
      n = expected_taps[c].pop_front();

      // Fields carried through
      check(out.gen == last.d.gen && out.client == last.d.client, $sformatf(
            "channel %0d: gen %0d client %0d, expected %0d %0d",
            c,
            out.gen,
            out.client,
            last.d.gen,
            last.d.client
            ));
      check(
          out.trk == last.d.trk && out.carr_freq == last.d.carr_freq &&
            out.code_rate == last.d.code_rate,
          $sformatf("channel %0d: tracking settings or NCO words differ from the last dump", c));
      check(int'(out.taps_n) == n, $sformatf("channel %0d: N %0d, expected %0d", c, out.taps_n, n));
      begin
        longint first_epoch = expected_epoch_first[c].pop_front();
        longint last_epoch = expected_epoch_last[c].pop_front();
        if (longint'(out.epoch) == first_epoch) epoch_first_seen++;
        if (longint'(out.epoch) == last_epoch) epoch_last_seen++;
        check(longint'(out.epoch) == first_epoch || longint'(out.epoch) == last_epoch, $sformatf(
              "channel %0d: epoch %0d, interval spans %0d to %0d",
              c,
              out.epoch,
              first_epoch,
              last_epoch
              ));
      end
      check(out.invalid == expected_invalid[c].pop_front(), $sformatf(
            "channel %0d epoch %0d: invalid %0d unexpected", c, out.epoch, out.invalid));
      begin
        bit want_first = expected_first[c].pop_front();
        check(out.first == want_first, $sformatf(
              "channel %0d epoch %0d: first %0d, expected %0d", c, out.epoch, out.first, want_first
              ));
      end

      // Coherent sums of the prompt and the data arm are exact
      check(
          real'(out.prompt_i) == si[4] && real'(out.prompt_q) == sq[4] &&
            real'(out.data_i) == si[DataArm] && real'(out.data_q) == sq[DataArm],
          $sformatf(
          "channel %0d: prompt (%0d,%0d) data (%0d,%0d), expected (%0.0f,%0.0f) (%0.0f,%0.0f)",
          c,
          out.prompt_i,
          out.prompt_q,
          out.data_i,
          out.data_q,
          si[4],
          sq[4],
          si[DataArm],
          sq[DataArm]
          ));

      // Code discriminator against the double-precision method
      foreach (u[p]) u[p] = 0.0;
      for (int p = 1; p <= 2 * n + 1; p++) begin
        int j = 4 - n + p - 1;
        u[p] = sx_ref_disc::envelope(si[j], sq[j]);
      end
      tol = 0.0;
      for (int p = 1; p <= 2 * n + 1; p++) if (u[p] > tol) tol = u[p];
      check(sx_ref_disc::abs(real'(out.peak_env) - tol) <= tol / 4096.0 + 4.0, $sformatf(
            "channel %0d: peak envelope %0d, model %0.1f", c, out.peak_env, tol));
      tol = tol / 4096.0 + 8.0;
      est = disc.code(u, n, int'(last.d.trk.loop.eps), tol);
      got_chips = real'(out.code_err) * ErrLsb;
      model_chips = est.nearest(got_chips, model_case);
      check(est.has_case(int'(out.code_case)), $sformatf(
            "channel %0d %s N=%0d offset %0.3f: case %0d, model %0d",
            c,
            sx_ref_shape::name(
                last.shape
            ),
            n,
            last.offset,
            out.code_case,
            est.cases[0]
            ));
      if (out.code_case <= 10) case_seen[out.code_case]++;
      if (last.sweep) begin
        tb_disc_stat s = stat(last.shape, n);
        real err = sx_ref_disc::abs(got_chips - model_chips);
        s.points++;
        if (err > s.worst_all) s.worst_all = err;
        if (sx_ref_disc::abs(last.offset) <= real'(n) / 4.0 + 1e-9) begin
          if (err > s.worst_linear) s.worst_linear = err;
        end
        check(err <= 0.002, $sformatf(
              "channel %0d %s N=%0d offset %0.3f: code %0.4f chip (case %0d), model %0.4f (case %0d)",
              c,
              sx_ref_shape::name(
                  last.shape
              ),
              n,
              last.offset,
              got_chips,
              out.code_case,
              model_chips,
              model_case
              ));
        if (sx_ref_disc::abs(
                last.offset
            ) <= real'(n + 1) / 4.0 + 1e-9 && sx_ref_disc::abs(
                last.offset
            ) > 1e-9) begin
          bit right_sign = (last.offset > 0.0) ? out.code_err > 0 : out.code_err < 0;
          s.sign_checked++;
          if (!right_sign) s.sign_wrong++;
          check(right_sign, $sformatf(
                "channel %0d %s N=%0d offset %0.3f: code error %0.4f chip has the wrong sign",
                c,
                sx_ref_shape::name(
                    last.shape
                ),
                n,
                last.offset,
                got_chips
                ));
        end
      end

      // Carrier phase, four-quadrant for pilots
      if (sx_ref_disc::envelope(si[4], sq[4]) >= 4096.0) begin
        real want = sx_ref_disc::phase(si[4], sq[4], last.d.trk.pilot);
        real got = real'(out.phase_err) * PhaseLsb;
        real err = got - want;
        err = err - $floor(err + 0.5);
        err = sx_ref_disc::abs(err);
        if (err > worst_phase) worst_phase = err;
        phase_checked++;
        check(err <= 8.0 * PhaseLsb, $sformatf(
              "channel %0d: phase %0.5f cycle, model %0.5f (pilot %0d)",
              c,
              got,
              want,
              last.d.trk.pilot
              ));
      end

      // Cross-dot frequency against the previous interval of this generation
      check(out.freq_valid == have_prev[c], $sformatf(
            "channel %0d epoch %0d: freq_valid %0d, expected %0d",
            c,
            out.epoch,
            out.freq_valid,
            have_prev[c]
            ));
      if (have_prev[c] && out.freq_valid && sx_ref_disc::envelope(
              prev_i[c], prev_q[c]
          ) >= 4096.0 && sx_ref_disc::envelope(
              si[4], sq[4]
          ) >= 4096.0) begin
        real want = sx_ref_disc::freq(prev_i[c], prev_q[c], si[4], sq[4], last.d.trk.pilot);
        real got = real'(out.freq_err) * PhaseLsb;
        real err = got - want;
        err = err - $floor(err + 0.5);
        err = sx_ref_disc::abs(err);
        if (err > worst_freq) worst_freq = err;
        freq_checked++;
        check(err <= 8.0 * PhaseLsb, $sformatf(
              "channel %0d: frequency %0.5f cycle per interval, model %0.5f", c, got, want));
      end
      have_prev[c] = 1'b1;
      prev_i[c] = si[4];
      prev_q[c] = sq[4];
    endfunction

    function void report();
      string keys[$];
      foreach (stats[k]) keys.push_back(k);
      foreach (keys[k]) begin
        tb_disc_stat s = stats[keys[k]];
        $display(
            "  %-22s worst |RTL - model| %0.5f chip within +-N/4, %0.5f overall, %0d points, sign wrong at %0d of %0d",
            keys[k], s.worst_linear, s.worst_all, s.points, s.sign_wrong, s.sign_checked);
      end
      $display("  carrier phase worst %0.6f cycle over %0d, frequency worst %0.6f cycle over %0d",
               worst_phase, phase_checked, worst_freq, freq_checked);
      $display(
          "  intervals %0d, epoch field equal to the first dump %0d times, to the last %0d times",
          outputs, epoch_first_seen, epoch_last_seen);
      for (int k = 1; k <= 10; k++) $display("  case %0d seen %0d times", k, case_seen[k]);
    endfunction
  endclass

endpackage
