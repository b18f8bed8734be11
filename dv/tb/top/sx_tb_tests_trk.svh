// Closed-loop tracking tests

localparam int IrqLossOfLock = 8;
localparam int EventLossOfLock = 5;

// Fields of a tracking record (type 2)
class sx_tb_trk_rec;
  bit [RecordW-1:0] data;

  function new(bit [RecordW-1:0] data);
    this.data = data;
  endfunction

  function bit invalid();
    return data[5];
  endfunction

  function bit locked();
    return data[7];
  endfunction

  function bit closed();
    return data[8];
  endfunction

  function int chan();
    return int'(data[18:12]);
  endfunction

  function int gen();
    return int'(data[22:19]);
  endfunction

  function int code_case();
    return int'(data[26:23]);
  endfunction

  function longint epoch();
    return longint'(data[63:32]);
  endfunction

  function real code_err();
    return real'($signed(data[207:192])) / 4096.0;
  endfunction

  function real phase_err();
    return real'($signed(data[223:208])) / 65536.0;
  endfunction

  function real cn0();
    return real'(data[255:240]) / 256.0;
  endfunction

  function real freq_hz();
    return real'($signed(data[367:320])) * SampleRate / 281474976710656.0;
  endfunction
endclass

// One closed-loop channel: its satellite, its replica's start errors and its loop
class sx_tb_trk_chan;
  sx_tb_chan ch;
  sx_tb_chan_spec spec;
  sx_sat sat;
  sx_trk_shape_e shape;
  real code_offset;
  real doppler_error;
  bit [31:0] loop_word;
  bit [31:0] loop_bw;
  sx_tb_trk_rec recs[$];
  sx_tb_record raws[$];
endclass

class sx_tb_trk_test extends sx_tb_test;
  sx_tb_trk_chan trk[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  static function bit [31:0] loop_word(bit closed, bit third, bit fll, int eps, int lol_limit);
    loop_word_t w = '0;
    w.closed = closed;
    w.third = third;
    w.fll = fll;
    w.trk_rec = 1'b1;
    w.rec_every_m1 = 4'd0;
    w.eps = 6'(eps);
    w.cn0_len_m1 = 6'd19;
    w.lol_limit = 8'(lol_limit);
    return 32'(w);
  endfunction

  static function bit [31:0] loop_bw(real pll_hz, real fll_hz, real dll_hz);
    loop_bw_t w = '0;
    w.pll_bw = 10'($rtoi(pll_hz * 8.0));
    w.fll_bw = 10'($rtoi(fll_hz * 8.0));
    w.dll_bw = 10'($rtoi(dll_hz * 64.0));
    return 32'(w);
  endfunction

  // A satellite in the signal, and a replica that starts off by the given code
  // and Doppler errors; the loop is closed before the enable
  task add_closed(int client, int rel, sx_tb_chan_spec s, sx_trk_shape_e shape, int mboc,
                  real code_offset, real doppler_error, bit [31:0] word, bit [31:0] bw,
                  output sx_tb_trk_chan t);
    t = new();
    t.spec = s;
    t.sat = env.plan_satellite(s);
    t.sat.mboc = mboc;
    t.shape = shape;
    t.code_offset = code_offset;
    t.doppler_error = doppler_error;
    t.loop_word = word;
    t.loop_bw = bw;
    env.specs.push_back(s);
    env.sats.push_back(t.sat);
    trk.push_back(t);
  endtask

  // Pages, loop registers and enables, in that order for each channel. The
  // control words go in while the loop is open, because a closed loop owns them.
  task bring_up_closed(int clients[], int rels[]);
    foreach (trk[k]) begin
      sx_sat replica = new();
      replica.code = trk[k].sat.code;
      replica.sec = trk[k].sat.sec;
      replica.code_phase = trk[k].sat.code_phase + trk[k].code_offset;
      replica.doppler = trk[k].sat.doppler + trk[k].doppler_error;
      replica.carr_phase = trk[k].sat.carr_phase;
      env.program_channel(clients[k], rels[k], trk[k].spec, replica, trk[k].ch, 6);
      env.bus[clients[k]].wr(page_addr(rels[k], PageLoopBw), trk[k].loop_bw, RespOkay, "LOOP_BW");
      env.bus[clients[k]].wr(page_addr(rels[k], PageLoop), trk[k].loop_word, RespOkay, "LOOP");
      env.enable_channel(trk[k].ch);
    end
  endtask

  // Tracking and raw dump records of each channel, from both rings
  function void sort_records();
    foreach (trk[k]) begin
      trk[k].recs.delete();
      trk[k].raws.delete();
    end
    for (int c = 0; c < 2; c++) begin
      foreach (env.ring[c].records[r]) begin
        sx_tb_record rec = env.ring[c].records[r];
        foreach (trk[k]) begin
          if (trk[k].ch.client != c || trk[k].ch.rel != rec.chan()) continue;
          if (rec.kind() == RecTracking && rec.gen() == int'(trk[k].ch.gen)) begin
            sx_tb_trk_rec t = new(rec.data);
            trk[k].recs.push_back(t);
          end
          // The second record of a pilot dump at N = 4 holds only the data arm
          if (rec.kind() == RecRawDump && rec.gen() == int'(trk[k].ch.gen) && !rec.data[8]) begin
            trk[k].raws.push_back(rec);
          end
        end
      end
    end
  endfunction

  // Code tracking error against the signal, from the shape of the tap
  // envelopes averaged over the last dumps. We fit the correlation of the
  // satellite's modulation with the replica over offsets up to a chip, so a
  // channel on a side peak shows its half-chip error.
  function real code_truth(sx_tb_trk_chan t, int dumps, output real fit_peak);
    real env_sum[NumTaps];
    int used = 0;
    int n = 0;
    real best = 1e30;
    real best_offset = 0.0;
    fit_peak = 0.0;
    foreach (env_sum[j]) env_sum[j] = 0.0;
    for (int k = t.raws.size() - 1; k >= 0 && used < dumps; k--) begin
      sx_tb_record rec = t.raws[k];
      if (rec.invalid()) continue;
      n = rec.taps();
      // Slot k of the record holds tap k - N, so tap j sits in slot j - 4 + N
      for (int j = 4 - n; j <= 4 + n; j++) begin
        int  slot = j - 4 + n;
        real i = real'($signed(rec.data[80+48*slot+:24]));
        real q = real'($signed(rec.data[104+48*slot+:24]));
        env_sum[j] += $sqrt(i * i + q * q);
      end
      used++;
    end
    if (used == 0 || n == 0) return 1.0;
    for (int step = -200; step <= 200; step++) begin
      real offset = real'(step) * 0.005;
      real num = 0.0;
      real den = 0.0;
      real scale;
      real cost = 0.0;
      for (int j = 4 - n; j <= 4 + n; j++) begin
        real r = sx_ref_shape::replica(t.shape, real'(j - 4) / 4.0 - offset);
        r = r < 0.0 ? -r : r;
        num += r * env_sum[j];
        den += r * r;
      end
      if (den <= 0.0) continue;
      scale = num / den;
      for (int j = 4 - n; j <= 4 + n; j++) begin
        real r = sx_ref_shape::replica(t.shape, real'(j - 4) / 4.0 - offset);
        r = r < 0.0 ? -r : r;
        cost += (env_sum[j] - scale * r) ** 2;
      end
      if (cost < best) begin
        best = cost;
        best_offset = offset;
        fit_peak = scale / real'(used);
      end
    end
    return best_offset;
  endfunction
endclass

// BOC(1,1), CBOC and TMBOC pilots and a BPSK(1) channel pull in from code and
// Doppler errors and hold lock through Doppler-rate ramps
class sx_tb_test_trk_pullin extends sx_tb_trk_test;
  real run_time = 9.0;
  bit  pulled;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_trk_chan  t;
    sx_tb_chan_spec s;
    void'($value$plusargs("run_ms=%f", run_time));
    build();

    s = spec(1'b1, 1'b0, 1023, 341, 3, 1800.0, 120.3);
    s.pilot = 1'b1;
    s.doppler_rate = 300.0;
    add_closed(0, 0, s, ShapeBoc, 0, 0.20, 15.0, loop_word(1, 1, 1, 4, 0), loop_bw(18, 6, 15.6), t);
    s = spec(1'b1, 1'b0, 1023, 341, 4, -2400.0, 530.8);
    s.pilot = 1'b1;
    s.doppler_rate = -250.0;
    add_closed(0, 1, s, ShapeCboc, 1, -0.20, -15.0, loop_word(1, 1, 1, 4, 0), loop_bw(18, 6, 15.6),
               t);
    s = spec(1'b1, 1'b0, 1023, 341, 2, 900.0, 811.1);
    s.pilot = 1'b1;
    s.doppler_rate = 100.0;
    add_closed(1, 0, s, ShapeTmboc, 2, 0.18, 12.0, loop_word(1, 0, 1, 4, 0), loop_bw(20, 8, 15.6),
               t);
    s = spec(1'b0, 1'b0, 1023, 341, 2, -600.0, 300.6);
    s.doppler_rate = -80.0;
    add_closed(1, 1, s, ShapeBpsk, 0, -0.20, 5.0, loop_word(1, 0, 0, 4, 0), loop_bw(20, 0, 15.6),
               t);
    foreach (env.specs[k]) env.specs[k].cn0 = 50.0;
    foreach (env.sats[k]) env.sats[k].cn0 = 50.0;
    if ($test$plusargs("no_band_limit")) env.sig.band_limit = 1'b0;

    boot();
    bring_up_closed('{0, 0, 1, 1}, '{0, 1, 0, 1});
    run_ms(run_time);
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    sort_records();
    check_tracking();
    // Two edges so the shape cover points see the checked flags
    repeat (2) @(posedge vifs.ctl.clk);
  endtask

  function void check_tracking();
    pulled = 1'b1;
    foreach (trk[k]) begin
      sx_tb_trk_chan t = trk[k];
      sx_ref_loop model = new();
      trk_cfg_t cfg = '0;
      real peak;
      real truth;
      real mean_phase = 0.0;
      int locked = 0;
      real expect_phase;
      real expect_code;
      bit closer;
      string what = $sformatf("%s %s", t.ch.name, sx_ref_shape::name(t.shape));

      truth = code_truth(t, 4, peak);
      sx_tb_log::info($sformatf(
                      "%s: code error %0.3f chip from %0d raw dumps, started at %0.2f",
                      what,
                      truth,
                      t.raws.size(),
                      t.code_offset
                      ));

      sx_tb_log::check("tracking records", t.recs.size() >= 15, $sformatf(
                       "%s: %0d tracking records", what, t.recs.size()));
      if (t.recs.size() < 15) begin
        pulled = 1'b0;
        continue;
      end

      // Lock and settled phase over the last eight intervals
      cfg.loop = loop_word_t'(t.loop_word);
      cfg.loop_bw = loop_bw_t'(t.loop_bw);
      cfg.coh_k = 5'd1;
      cfg.dump_len_m1 = ChipW'(t.spec.dump_len - 1);
      model.configure(cfg);
      expect_phase = model.predict_phase(t.doppler_error, t.sat.doppler_rate, t.recs.size() - 8,
                                         t.recs.size() - 1);
      for (int r = t.recs.size() - 8; r < t.recs.size(); r++) begin
        sx_tb_trk_rec rec = t.recs[r];
        if (rec.locked()) locked++;
        mean_phase += rec.phase_err() / 8.0;
        sx_tb_log::check("closed loop flag", rec.closed(), $sformatf(
                         "%s: tracking record without the closed-loop flag", what));
      end
      sx_tb_log::check("phase lock", locked == 8, $sformatf(
                       "%s: locked in %0d of the last 8 intervals", what, locked));
      sx_tb_log::check(
          "settled phase", mean_phase - expect_phase < 0.04 && expect_phase - mean_phase < 0.04,
          $sformatf(
          "%s: mean phase error %0.4f cycle, loop model %0.4f", what, mean_phase, expect_phase));

      // Code error against the satellite, and never on a side peak. The loop
      // model gives the error left after the valid intervals, the first
      // interval after the enable being invalid.
      expect_code = model.predict_code(-t.code_offset, t.recs.size() - 1);
      closer = abs_real(truth) < abs_real(expect_code) + 0.05 &&
          abs_real(truth) < abs_real(t.code_offset);
      sx_tb_log::check("code tracking error", closer, $sformatf(
                       "%s: code error %0.3f chip at the end, loop model %0.3f (start %0.2f)",
                       what,
                       truth,
                       expect_code,
                       -t.code_offset
                       ));
      for (int r = t.raws.size() / 2; r < t.raws.size() - 4; r += 4) begin
        sx_tb_trk_chan part = new();
        real part_peak;
        real err;
        part.shape = t.shape;
        for (int j = 0; j <= r; j++) part.raws.push_back(t.raws[j]);
        err = code_truth(part, 4, part_peak);
        sx_tb_log::check("no side peak", err < 0.25 && err > -0.25, $sformatf(
                         "%s: code error %0.3f chip at dump %0d", what, err, r));
      end
      sx_tb_log::info($sformatf(
                      "%s: code error %0.3f chip, phase %0.4f cycle (model %0.4f), locked %0d/8, C/N0 %0.1f dB-Hz, %0d records",
                      what,
                      truth,
                      mean_phase,
                      expect_phase,
                      locked,
                      t.recs[t.recs.size()-1].cn0(),
                      t.recs.size()
                      ));
      if (locked == 8 && closer) vifs.ctl.shape_tracked[int'(t.shape)] = 1'b1;
      pulled &= locked == 8 && closer;
    end
  endfunction

  static function real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

  virtual function bit reached();
    return pulled;
  endfunction
endclass

// Loss of lock reaches the owner alone, as an event record and its interrupt
class sx_tb_test_trk_lol extends sx_tb_trk_test;
  real gone_at   = 3.5;
  int  lol_limit = 8;
  bit  reported;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_trk_chan t;
    sx_tb_chan_spec s;
    longint gone_index;
    build();
    s = spec(1'b0, 1'b0, 1023, 93, 2, 1500.0, 200.2);
    s.cn0 = 45.0;
    add_closed(0, 3, s, ShapeBpsk, 0, 0.0, 0.0, loop_word(1, 0, 0, 4, lol_limit), loop_bw(15, 0, 4),
               t);
    s = spec(1'b0, 1'b0, 1023, 93, 2, -900.0, 610.7);
    s.cn0 = 45.0;
    add_closed(1, 2, s, ShapeBpsk, 0, 0.0, 0.0, loop_word(1, 0, 0, 4, lol_limit), loop_bw(15, 0, 4),
               t);
    trk[0].sat.end_time = gone_at * 1e-3;
    boot();
    bring_up_closed('{0, 1}, '{3, 2});
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F | (32'h1 << IrqLossOfLock));
    run_ms(gone_at + 4.5);
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    sort_records();
    gone_index = env.fe.index_of(longint'(gone_at * 1e-3 * SampleRate));
    check_events(gone_index);
  endtask

  task check_events(longint gone_index);
    sx_tb_record events[2][$];
    bit [31:0] status;
    for (int c = 0; c < 2; c++) begin
      foreach (env.ring[c].records[r]) begin
        sx_tb_record rec = env.ring[c].records[r];
        if (rec.kind() == RecEvent && rec.event_kind() == event_kind_e'(EventLossOfLock)) begin
          events[c].push_back(rec);
        end
      end
    end

    // The owner gets exactly one event with the channel, generation and count
    sx_tb_log::check("loss-of-lock event", events[0].size() == 1, $sformatf(
                     "client 0 received %0d loss-of-lock events", events[0].size()));
    if (events[0].size() > 0) begin
      sx_tb_record rec = events[0][0];
      bit ok = rec.chan() == trk[0].ch.rel && rec.gen() == int'(trk[0].ch.gen) &&
          rec.event_count() == longint'(lol_limit) && rec.event_index() > gone_index &&
          rec.data[RecordW-1:104] == '0 && rec.data[31:23] == '0 && rec.data[7:5] == '0;
      sx_tb_log::check("loss-of-lock record", ok, $sformatf(
                       "%s, expected channel %0d gen %0d count %0d after sample %0d",
                       rec.describe(),
                       trk[0].ch.rel,
                       trk[0].ch.gen,
                       lol_limit,
                       gone_index
                       ));
      reported = ok;
      sx_tb_log::info($sformatf(
                      "client 0 loss-of-lock event: %s, satellite gone at sample %0d",
                      rec.describe(),
                      gone_index
                      ));
    end
    env.check_irq_cause(0, IrqLossOfLock, "loss of lock");

    // Nothing reaches the other client, whose channel stays locked
    sx_tb_log::check("loss of lock stays with the owner", events[1].size() == 0, $sformatf(
                     "client 1 received %0d loss-of-lock events", events[1].size()));
    env.bus[1].rd(AddrIrqStatus, status);
    sx_tb_log::check("loss of lock stays with the owner", status[IrqLossOfLock] == 1'b0, $sformatf(
                     "client 1 IRQ_STATUS 0x%03h", status));
    sx_tb_log::check("other channel locked",
                     trk[1].recs.size() > 5 && trk[1].recs[trk[1].recs.size()-1].locked(),
                     $sformatf("client 1 channel: %0d records, last not locked", trk[1].recs.size()
                     ));
    sx_tb_log::check("owner lost lock",
                     trk[0].recs.size() > 5 && !trk[0].recs[trk[0].recs.size()-1].locked(),
                     $sformatf("client 0 channel: %0d records, still locked", trk[0].recs.size()));
  endtask

  virtual function bit reached();
    return reported;
  endfunction
endclass

// Every channel at the shortest dump in one round, 95 visits, with the
// discriminator and loop engine taking every interval
class sx_tb_test_trk_burst extends sx_tb_test;
  int full_count[2] = '{46, 46};
  int decim_count[2] = '{2, 6};
  int coh_k = 10;
  real run_time = 1.6;
  bit burst_seen;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_sat common = new();
    int clients[$];
    int rels[$];
    build(SigRandom);

    // One virtual satellite for every channel puts all boundaries in one round
    common.random_codes(env.rng, 1024);
    common.code_phase = 100.0;
    for (int c = 0; c < 2; c++) begin
      int total = full_count[c] + decim_count[c];
      for (int k = 0; k < total; k++) begin
        bit decim = (k + 1) * decim_count[c] / total != k * decim_count[c] / total;
        sx_tb_chan_spec s = spec(!decim, decim, 1024, 32, 2 + k % 3, 0.0, 100.0);
        s.add_satellite = 1'b0;
        s.coh_k = coh_k;
        env.specs.push_back(s);
        env.sats.push_back(common);
        clients.push_back(c);
        rels.push_back(k);
      end
    end
    env.start();
    env.power_on();
    check_ids();
    env.lock_partition(64, 4 * full_count[0] + decim_count[0], 4 * full_count[1] + decim_count[1]);
    env.open_rings(10);
    env.start_readers(300);

    foreach (env.specs[k]) begin
      sx_tb_chan ch;
      env.program_channel(clients[k], rels[k], env.specs[k], env.sats[k], ch, 6);
      env.bus[clients[k]].wr(page_addr(rels[k], PageLoopBw), sx_tb_trk_test::loop_bw(10, 0, 2),
                             RespOkay, "LOOP_BW");
      env.bus[clients[k]].wr(page_addr(rels[k], PageLoop), sx_tb_trk_test::loop_word(0, 0, 0, 4, 0),
                             RespOkay, "LOOP");
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    sx_tb_log::info($sformatf(
                    "%0d channels enabled, %0d quarter units, block %0d",
                    chans.size(),
                    env.admission.cost[0] + env.admission.cost[1],
                    env.fe.block_now()
                    ));
    run_ms(run_time);
    env.finish();
    check_intervals();
  endtask

  // Every channel's tracking records step by exactly K epochs and none is invalid
  function void check_intervals();
    int per_round[longint];
    int widest = 0;
    int missing = 0;
    foreach (chans[k]) begin
      sx_tb_chan ch = chans[k];
      longint last_epoch = -1;
      int count = 0;
      foreach (env.ring[ch.client].records[r]) begin
        sx_tb_record  rec = env.ring[ch.client].records[r];
        sx_tb_trk_rec t;
        if (rec.kind() != RecTracking || rec.chan() != ch.rel) continue;
        t = new(rec.data);
        count++;
        if (last_epoch >= 0 && t.epoch() != last_epoch + coh_k) missing++;
        sx_tb_log::check(
            "interval taken", last_epoch < 0 || t.epoch() == last_epoch + coh_k, $sformatf(
            "%s: interval after epoch %0d ends at epoch %0d", ch.name, last_epoch, t.epoch()));
        last_epoch = t.epoch();
      end
      sx_tb_log::check("intervals per channel", count >= 3, $sformatf(
                       "%s: %0d tracking records", ch.name, count));
    end

    // Dumps of one round: the raw records of each block's round, counted by block
    foreach (chans[k]) begin
      foreach (chans[k].expected_block[d]) begin
        if (chans[k].decim) continue;
        if (per_round.exists(chans[k].expected_block[d])) per_round[chans[k].expected_block[d]]++;
        else per_round[chans[k].expected_block[d]] = 1;
      end
    end
    foreach (per_round[b]) if (per_round[b] > widest) widest = per_round[b];
    burst_seen = widest >= 90;
    sx_tb_log::check("aligned burst", burst_seen, $sformatf(
                     "at most %0d full-rate dumps closed in one round", widest));
    sx_tb_log::info(
        $sformatf("widest round closed %0d full-rate dumps, %0d intervals missing", widest, missing
        ));
  endfunction

  virtual function bit reached();
    return burst_seen;
  endfunction
endclass

// Disable and re-enable in closed loop: the new generation's dumps before its
// own first loop update match the model, so no late loop write of the old
// generation reached the control words
class sx_tb_test_trk_reenable extends sx_tb_trk_test;
  int cycles = 4;
  int compared;
  int loop_live;
  sx_tb_chan fresh[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_trk_chan t;
    sx_tb_chan_spec s;
    sx_sat sats[$];
    build();
    for (int k = 0; k <= cycles; k++) begin
      s = spec(1'b0, 1'b0, 1024, 32, 2, (k % 2 == 0) ? 1200.0 : -2300.0, 40.0 + 97.3 * k);
      s.cn0 = 50.0;
      sats.push_back(env.plan_satellite(s));
      env.specs.push_back(s);
      env.sats.push_back(sats[k]);
    end
    boot();

    // The first satellite in closed loop at K = 1, so loop writes are frequent
    program_closed(0, 5, 0, 1, fresh);
    run_ms(0.5);
    for (int k = 1; k <= cycles; k++) begin
      sx_tb_chan old = fresh[$];
      bit [31:0] state;
      env.timed_disable(old);
      do begin
        env.bus[0].rd(page_addr(5, PageState), state);
      end while (state[1]);
      env.admission.drained(old.abs);
      program_closed(0, 5, k, 20, fresh);

      // Past the compared dumps, K = 1 makes the loop write at every dump
      // until the next disable
      run_ms(0.75);
      env.bus[0].wr(page_addr(5, PageTrack), 32'(2) | (32'(1) << 3) | (32'h1 << 8), RespOkay,
                    "TRACK");
      run_ms(0.3 + 0.05 * k);
    end
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    compare_fresh();
  endtask

  // Loop opened, pages, LOOP closed, then the enable. The host's control
  // writes would be dropped while the loop owns the words. The second
  // and later generations take K = 20, so their first loop update comes with
  // their twentieth dump.
  task program_closed(int client, int rel, int index, int k, ref sx_tb_chan out[$]);
    sx_tb_chan ch;
    env.specs[index].coh_k = k;
    env.bus[client].wr(page_addr(rel, PageLoop), loop_word(0, 0, 1, 4, 0), RespOkay, "LOOP open");
    env.program_channel(client, rel, env.specs[index], env.sats[index], ch, 4);
    env.bus[client].wr(page_addr(rel, PageLoopBw), loop_bw(25, 10, 8), RespOkay, "LOOP_BW");
    env.bus[client].wr(page_addr(rel, PageLoop), loop_word(1, 0, 1, 4, 0), RespOkay, "LOOP");
    env.enable_channel(ch, 1'b1);
    out.push_back(ch);
  endtask

  function void compare_fresh();
    longint last_block = env.fe.block_now() - 1;
    env.feed_samples();
    env.predict(last_block, last_block);
    for (int g = 1; g < fresh.size(); g++) begin
      sx_tb_chan ch = fresh[g];
      int seen = 0;
      foreach (env.ring[0].records[r]) begin
        sx_tb_record rec = env.ring[0].records[r];
        bit [RecordW-1:0] want;
        if (rec.kind() != RecRawDump || rec.chan() != ch.rel || rec.gen() != int'(ch.gen)) continue;
        if (seen >= 18 || seen >= ch.expected.size()) break;
        want = ch.expected[seen].raw_record(1'b0, 1'b0, chan_t'(ch.rel));
        sx_tb_log::check("fresh generation dump", rec.data == want, $sformatf(
                         "%s gen %0d dump %0d\n    got  %s\n    want %s",
                         ch.name,
                         ch.gen,
                         seen,
                         rec.describe(),
                         env.describe_raw(
                             want
                         )
                         ));
        seen++;
        compared++;
      end
      sx_tb_log::check("fresh generation dumps", seen >= 18, $sformatf(
                       "%s gen %0d: %0d dumps before its first loop update", ch.name, ch.gen, seen
                       ));
    end
    // Each generation before the last ran its loop closed, so its writes were live
    for (int g = 0; g + 1 < fresh.size(); g++) begin
      sx_tb_chan ch = fresh[g];
      int closed = 0;
      foreach (env.ring[0].records[r]) begin
        sx_tb_record  rec = env.ring[0].records[r];
        sx_tb_trk_rec t;
        if (rec.kind() != RecTracking || rec.chan() != ch.rel || rec.gen() != int'(ch.gen)) begin
          continue;
        end
        t = new(rec.data);
        if (t.closed() && !t.invalid()) closed++;
      end
      if (closed >= 3) loop_live++;
      sx_tb_log::check(
          "old generation in closed loop", closed >= 3, $sformatf(
          "%s gen %0d: %0d valid closed-loop intervals before its disable", ch.name, ch.gen, closed
          ));
    end
    sx_tb_log::info($sformatf(
                    "%0d dumps of %0d new generations compared", compared, fresh.size() - 1));
  endfunction

  virtual function bit reached();
    return compared >= 18 * cycles && loop_live == cycles;
  endfunction
endclass

function automatic sx_tb_test make_trk_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "trk_pullin": begin
      sx_tb_test_trk_pullin test = new(vifs, seed, name);
      return test;
    end
    "trk_lol": begin
      sx_tb_test_trk_lol test = new(vifs, seed, name);
      return test;
    end
    "trk_burst": begin
      sx_tb_test_trk_burst test = new(vifs, seed, name);
      return test;
    end
    "trk_reenable": begin
      sx_tb_test_trk_reenable test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
