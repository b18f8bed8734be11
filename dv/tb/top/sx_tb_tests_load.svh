// Record path at visit pace, search shares with detecting jobs, and the
// code-phase error of closed loops

// Decimated channels and the first full-rate channels of each client are
// pilots at N = 4 with raw records, so each of their dumps writes two
// records, and the dumps of all channels end in the same rounds. The other
// full-rate channels make one-record dumps. Quotas of 187 and 189 quarter
// units fill the 94 units and leave each client's decimated phases uneven,
// so a disable can bring them two apart. Each client in turn disables a
// decimated channel, timed so that the channel the rebalance moves makes its
// short visit in a round where it and the full-rate channels dump, and
// enables it again once the move is done.
class sx_tb_test_rec_pace extends sx_tb_test_sys;
  int full_count[2] = '{44, 42};
  int decim_count[2] = '{11, 21};
  int quota[2] = '{187, 189};
  int pilots[2] = '{8, 8};
  int dump_len = 33;
  int steps = 8;
  int least_short = 3;

  int steered[2];
  int short_dumps[2];
  int records_want[2];
  int records_seen[2];
  bit [31:0] drops[2];
  int timed;
  int untimed;
  int half_dropped;
  int valid_dumps;
  longint worst_beat[2];
  longint worst_okay[2];
  int full_made[2];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual function sx_tb_chan_spec load_spec(int client, int index, bit decim, real code_phase,
                                             int dump_len);
    sx_tb_chan_spec s = aligned_spec(decim, code_phase, dump_len);
    s.pilot = 1'b1;
    if (decim || full_made[client] < pilots[client]) s.taps_n = 4;
    else s.taps_n = 2 + int'(env.rng.below(2));
    if (!decim) full_made[client]++;
    return s;
  endfunction

  // Admission state copied so the model's rebalance can be tried on it
  function sx_ref_admission trial();
    sx_ref_admission copy = new env.admission;
    return copy;
  endfunction

  function sx_tb_chan tenure_of(int abs);
    sx_tb_chan found = null;
    foreach (env.chans[k]) begin
      if (env.chans[k].abs == abs && env.chans[k].enabled && env.chans[k].disable_block < 0)
        found = env.chans[k];
    end
    return found;
  endfunction

  // A decimated channel of the client whose disable makes the rebalance
  // move one channel, preferring a move of d blocks
  function sx_tb_chan pick_leaver(int client, int wanted, output sx_ref_move_t move);
    sx_tb_chan best = null;
    bit tried[4] = '{0, 0, 0, 0};
    foreach (env.chans[k]) begin
      sx_tb_chan ch = env.chans[k];
      sx_ref_admission copy;
      sx_ref_move_t moves[$];
      if (ch.client != client || !ch.decim || !ch.enabled || ch.disable_block >= 0) continue;
      if (tried[ch.phase]) continue;
      tried[ch.phase] = 1'b1;
      copy = trial();
      void'(copy.disable_chan(ch.abs));
      copy.rebalance(1'(client), moves);
      if (moves.size() != 1) continue;
      if (best == null || (moves[0].to - moves[0].from + 4) % 4 == wanted) begin
        best = ch;
        move = moves[0];
      end
    end
    return best;
  endfunction

  // Raw sample index that closes the epoch after sample index after
  function longint next_boundary(sx_tb_chan ch, longint after);
    longint rate = longint'(ch.mirror.ctl.code_rate);
    longint start = longint'(ch.start_block) * BlockSamples;
    longint pos = longint'(ch.mirror.cfg.init_chip) * 64'h1_0000_0000 +
        longint'(ch.mirror.cfg.init_frac);
    longint dump = longint'(dump_len) * 64'h1_0000_0000;
    longint passed = pos + rate * (after - start);
    longint target = (passed / dump + 1) * dump;
    return start + (target - pos + rate - 1) / rate;
  endfunction

  // Disable in the block that puts the mover's short visit on the round of
  // one of its epoch ends, then enable the channel again as a new tenure
  task churn_step(int client, int wanted);
    sx_ref_move_t move;
    sx_tb_chan leaver = pick_leaver(client, wanted, move);
    sx_tb_chan mover;
    sx_tb_chan ch;
    sx_tb_chan_spec s;
    longint from_index;
    longint target = -1;
    longint at;
    int d;
    if (leaver == null) begin
      sx_tb_log::error($sformatf("client %0d: no disable moves a channel", client));
      return;
    end
    mover = tenure_of(move.chan);
    d = (move.to - move.from + 4) % 4;
    if (mover == null) begin
      sx_tb_log::error($sformatf("client %0d: mover %0d has no tenure", client, move.chan));
      return;
    end

    // The round of the disable block is the first that can switch the
    // mover, and the short visit lands d blocks after the switch
    from_index = (env.fe.block_now() + 2 + d) * BlockSamples;
    for (int tries = 0; tries < 64 && target < 0; tries++) begin
      longint closing = next_boundary(mover, from_index);
      longint block = closing / BlockSamples;
      if (int'(block % 4) == move.to && closing % BlockSamples >= 8 && closing % BlockSamples < 248)
        target = block;
      from_index = closing;
    end
    if (target < 0) target = env.fe.block_now() + 2 + d;
    at = target - d;
    while (int'(at % 4) != move.from) at--;
    env.wait_blocks(int'(at - env.fe.block_now()));
    env.timed_disable(leaver);
    env.wait_rebalance();
    if (mover.short_block.size() > 0 && mover.short_block[$] == target) steered[client]++;
    env.admission.drained(leaver.abs);

    s = load_spec(client, leaver.rel, 1'b1, 300.0, dump_len);
    env.add_spec(s);
    env.program_channel(client, leaver.rel, s, env.sats[env.sats.size()-1], ch, 6);
    env.enable_channel(ch, 1'b1);
    chans.push_back(ch);
  endtask

  virtual task run();
    build(SigRandom);
    env.check_latency = 1'b0;
    env.mem.b_latency = '{500, 500};
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    boot(10, 400, quota[0], quota[1]);
    load_clients(full_count, decim_count, 300.0, dump_len);
    run_ms(0.3);
    for (int k = 0; k < steps; k++) churn_step(k % 2, 1 + (k / 2) % 3);
    run_ms(0.3);
    env.finish();
    read_drops(1'b1);
    count_records();
    dump_latency();
    count_short_dumps();
  endtask

  task read_drops(bit none);
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd(AddrRingDrops, drops[c]);
      sx_tb_log::info($sformatf("client %0d RING_DROPS %0d", c, drops[c]));
      if (none) begin
        sx_tb_log::check("ring drops", drops[c] == 0, $sformatf(
                         "client %0d dropped %0d records", c, drops[c]));
      end
    end
  endtask

  // Every record the model gives for the dumps that arrived, both parts
  function void count_records();
    records_want = '{0, 0};
    records_seen = '{0, 0};
    foreach (env.chans[k]) begin
      sx_tb_chan ch = env.chans[k];
      foreach (ch.matched[j])
      records_want[ch.client] += ch.expected[ch.matched[j]].has_second_record() ? 2 : 1;
      if (ch.matched.size() < ch.must_count) begin
        sx_tb_log::error($sformatf(
                         "%s gen %0d: %0d dumps arrived, the model needs %0d",
                         ch.name,
                         ch.gen,
                         ch.matched.size(),
                         ch.must_count
                         ));
      end
    end
    for (int c = 0; c < 2; c++) begin
      foreach (env.ring[c].records[k])
      if (env.ring[c].records[k].kind() == RecRawDump) records_seen[c]++;
      sx_tb_log::check("records of every dump", records_seen[c] == records_want[c], $sformatf(
                       "client %0d: %0d raw dump records, the model gives %0d for its dumps",
                       c,
                       records_seen[c],
                       records_want[c]
                       ));
    end
  endfunction

  // The latency of a dump runs to the acceptance of the last beat of its
  // last record, and the OKAY response of that burst is shown beside it
  function void dump_latency();
    sx_tb_record second[string];
    for (int c = 0; c < 2; c++) begin
      foreach (env.ring[c].records[k]) begin
        sx_tb_record rec = env.ring[c].records[k];
        if (rec.kind() == RecRawDump && rec.data[8])
          second[$sformatf("%0d %0d %0d %0d", c, rec.chan(), rec.gen(), rec.epoch())] = rec;
      end
    end
    foreach (env.chans[k]) begin
      sx_tb_chan ch = env.chans[k];
      foreach (ch.matched[j]) begin
        int at = ch.matched[j];
        sx_tb_record last = ch.observed[j];
        string key = $sformatf("%0d %0d %0d %0d", ch.client, ch.rel, ch.gen, last.epoch());
        longint from;
        longint beat;
        longint okay;
        longint limit = ch.decim ? 17920 : 7168;
        if (ch.expected[at].d.invalid) continue;
        valid_dumps++;
        if (ch.expected_last[at] < 0 || env.fe.cycle_of(ch.expected_last[at]) < 0) begin
          untimed++;
          continue;
        end
        if (ch.expected[at].has_second_record()) begin
          if (!second.exists(key) && env.drop_tolerant[ch.client]) begin
            half_dropped++;
            continue;
          end
          if (!second.exists(key)) begin
            sx_tb_log::error($sformatf("%s dump %0d: no second record", ch.name, j));
            continue;
          end
          last = second[key];
        end
        from = env.fe.core_cycle_at[env.fe.cycle_of(ch.expected_last[at])];
        beat = last.written_cycle - from;
        okay = last.landed_cycle - from;
        sx_tb_log::check("dump latency", beat <= limit, $sformatf(
                         "%s dump %0d: last beat accepted %0d cycles after its last sample (limit %0d)",
                         ch.name,
                         j,
                         beat,
                         limit
                         ));
        if (beat > worst_beat[ch.decim]) worst_beat[ch.decim] = beat;
        if (okay > worst_okay[ch.decim]) worst_okay[ch.decim] = okay;
        timed++;
      end
    end
    $display("  worst dump latency to the last beat: full rate %0d cycles, decimated %0d cycles",
             worst_beat[0], worst_beat[1]);
    $display(
        "  worst dump latency to the OKAY response: full rate %0d cycles, decimated %0d cycles",
        worst_okay[0], worst_okay[1]);
  endfunction

  // Short visits that dump in a round where the full-rate pilots dump too
  function void count_short_dumps();
    foreach (env.chans[k]) begin
      sx_tb_chan ch = env.chans[k];
      foreach (ch.short_block[s]) begin
        bit dumped = 1'b0;
        int full_dumps = 0;
        foreach (ch.matched[j])
        if (ch.expected_block[ch.matched[j]] == ch.short_block[s]) dumped = 1'b1;
        foreach (env.chans[f]) begin
          if (env.chans[f].decim) continue;
          foreach (env.chans[f].matched[j]) begin
            if (env.chans[f].expected_block[env.chans[f].matched[j]] == ch.short_block[s])
              full_dumps++;
          end
        end
        if (dumped && full_dumps >= 20) short_dumps[ch.client]++;
      end
    end
    $display(
        "  short visits dumping in a round of full-rate dumps: %0d and %0d, %0d and %0d moves steered",
        short_dumps[0], short_dumps[1], steered[0], steered[1]);
  endfunction

  virtual function bit reached();
    bit ok = env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    for (int c = 0; c < 2; c++) begin
      ok &= no_gap_flags(c);
      ok &= outstanding_reached(c, 8);
      ok &= records_seen[c] == records_want[c];
      sx_tb_log::check(
          "short visits at visit pace", short_dumps[c] >= least_short, $sformatf(
          "client %0d: %0d short visits dumped in a round of full-rate dumps", c, short_dumps[c]));
      ok &= short_dumps[c] >= least_short && drops[c] == 0;
    end
    sx_tb_log::check(
        "every valid dump timed", timed == valid_dumps && timed > 0, $sformatf(
        "%0d of %0d valid dumps timed, %0d without a last sample", timed, valid_dumps, untimed));
    ok &= timed == valid_dumps && timed > 0;
    return ok;
  endfunction
endclass

// Closed-loop channels at 45 dB-Hz with the 15 MHz band limit, each on its
// own satellite and started on it. After the loops settle, a tick every
// millisecond latches every channel's code phase, and the signal class gives
// the satellite's phase at the tick sample. The figures are a measurement.
// The run fails when a channel loses lock in the measured span or when the
// RMS error exceeds the bound below.
class sx_tb_test_code_error extends sx_tb_trk_test;
  bit boc;
  real cn0 = 45.0;
  real dll_hz = 15.625;
  real settle_ms = 3.0;
  int tick_count = 9;
  real doppler[4] = '{1800.0, -900.0, 2400.0, -1500.0};
  sx_tb_tick_driver ticks;
  real bound;
  real rms = -1.0;
  real worst;
  real mean;
  int measured;
  int span_intervals;
  int span_locked;

  function new(sx_tb_vifs vifs, longint seed, string name, bit boc);
    super.new(vifs, seed, name);
    this.boc = boc;
  endfunction

  // The code loop corrects k = 4 B_d T of the error each interval, so its
  // noise bandwidth is k / (2 T (2 - k)). A noncoherent early-minus-late
  // discriminator of one chip spacing on the BPSK(1) triangle has a jitter of
  // B d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0)) chip^2 at that bandwidth, the
  // widest spacing the taps of N = 2 span. BOC(1,1) has three times the
  // slope, so the same bound covers it. We allow twice that jitter for the
  // estimator, the 4-bit quantization and the short span.
  function real error_bound();
    real t = 1.0e-3;
    real k = 4.0 * dll_hz * t;
    real noise_bw = k / (2.0 * t * (2.0 - k));
    real ratio = 10.0 ** (cn0 / 10.0);
    real spacing = 1.0;
    real jitter = noise_bw * spacing / (2.0 * ratio) * (1.0 + 2.0 / ((2.0 - spacing) * t * ratio));
    return 2.0 * $sqrt(jitter);
  endfunction

  virtual task run();
    sx_tb_trk_chan t;
    sx_tb_tick_plan plan;
    longint first_index;
    longint last_index;
    int clients[$];
    int rels[$];
    build();
    foreach (doppler[k]) begin
      sx_tb_chan_spec s = spec(
          boc, 1'b0, 1023, 1023, boc ? 3 : 2, doppler[k], real'(env.rng.below(10230)) / 10.0
      );
      s.pilot = boc;
      s.cn0   = cn0;
      add_closed(0, k, s, boc ? ShapeBoc : ShapeBpsk, 0, 0.0, 0.0, loop_word(1, 0, 0, 4, 0),
                 loop_bw(18, 0, dll_hz), t);
      clients.push_back(0);
      rels.push_back(k);
    end
    bound = error_bound();
    boot();
    bring_up_closed(clients, rels);
    ticks = new(env, vifs.ctl);
    run_ms(settle_ms);
    ticks.start(0, (env.fe.block_now() + 12) * BlockSamples + 20, TickPeriodMin);
    plan = env.tick_plan[0];
    first_index = plan.index(plan.first_number);
    last_index = plan.index(plan.first_number + tick_count - 1);
    env.fe.wait_index(last_index + 12 * BlockSamples);
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    sort_records();
    measure(first_index, last_index);
  endtask

  function real wrapped(real chips);
    while (chips > 511.5) chips -= 1023.0;
    while (chips < -511.5) chips += 1023.0;
    return chips;
  endfunction

  function void measure(longint first_index, longint last_index);
    real sum = 0.0;
    real squares = 0.0;
    int  invalid = 0;
    worst = 0.0;
    foreach (trk[k]) begin
      sx_tb_trk_chan t = trk[k];
      foreach (env.ring[0].records[r]) begin
        sx_tb_record rec = env.ring[0].records[r];
        real error;
        if (rec.kind() != RecTick || rec.chan() != t.ch.rel) continue;
        if (rec.tick_index() < first_index || rec.tick_index() > last_index) continue;
        if (rec.invalid()) begin
          invalid++;
          continue;
        end
        error = wrapped(rec.tick_chips() - env.sat_chips(t.sat, rec.tick_index()));
        sum += error;
        squares += error * error;
        if (error > worst || -error > worst) worst = error < 0.0 ? -error : error;
        measured++;
      end

      // Every interval whose update falls in the span must be closed and locked
      foreach (t.recs[r]) begin
        longint at = longint'(t.recs[r].data[455:416]);
        if (at < first_index || at > last_index) continue;
        span_intervals++;
        if (t.recs[r].locked() && t.recs[r].closed() && !t.recs[r].invalid()) span_locked++;
      end
    end
    sx_tb_log::check("tick records valid", invalid == 0, $sformatf(
                     "%0d tick records with the invalid flag", invalid));
    if (measured > 0) begin
      mean = sum / real'(measured);
      rms  = $sqrt(squares / real'(measured));
    end
    sx_tb_log::info($sformatf(
                    "%s code error over %0d ticks of %0d channels: RMS %0.5f chip, worst %0.5f chip, mean %0.5f chip; bound %0.4f chip; %0d of %0d intervals locked",
                    boc ? "BOC(1,1)" : "BPSK(1)",
                    tick_count,
                    trk.size(),
                    rms,
                    worst,
                    mean,
                    bound,
                    span_locked,
                    span_intervals
                    ));
  endfunction

  virtual function bit reached();
    int ticks_wanted = tick_count * trk.size();
    int intervals_wanted = (tick_count - 2) * trk.size();
    bit ok = measured == ticks_wanted && span_intervals >= intervals_wanted &&
        span_locked == span_intervals;
    sx_tb_log::check("ticks measured", measured == ticks_wanted, $sformatf(
                     "%0d tick records measured, expected %0d", measured, ticks_wanted));
    sx_tb_log::check("lock throughout",
                     span_intervals >= intervals_wanted && span_locked == span_intervals, $sformatf(
                     "%0d of %0d intervals in the span locked", span_locked, span_intervals));
    sx_tb_log::check("code error RMS", rms >= 0.0 && rms <= bound, $sformatf(
                     "RMS code error %0.4f chip, bound %0.4f chip", rms, bound));
    return ok && rms >= 0.0 && rms <= bound;
  endfunction
endclass

// Small detecting jobs of client 0 against client 1 flooding with jobs of
// the same grid whose bin lies 20 kHz from the satellite, so they find
// nothing. Every victim job covers the whole code period, so it detects and
// runs its refinement, and every fourth asks for fine frequency. The run
// stops at its simulated-time budget, and the share is taken over the jobs
// finished by then.
class sx_tb_test_fair_detect extends sx_tb_test_search_fair;
  int least_victim_jobs = 1;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual function sx_tb_fair_entry make_entry(int client);
    sx_tb_fair_entry e = new();
    e.client = client;
    e.number = entries[client].size();
    e.job = make_job(client, 2046, 5, 1, 1);
    if (client == victim) e.job.fine = e.number % 4 == 0;
    else e.job.center_hz = center_hz + 20000;
    return e;
  endfunction

  virtual function void check_result(sx_tb_fair_entry e);
    if (e.client == victim) begin
      super.check_result(e);
      return;
    end
    sx_tb_log::check(
        "flooder finds nothing", !e.result.detected(), $sformatf(
        "flooder job %0d detected at phase index %0d", e.number, e.result.rec.data[138:128]));
    empty_checked[e.client]++;
  endfunction

  virtual function bit reached();
    real error = victim_share - target_share();
    bit  share_ok = measured[victim] > 0 && magnitude(error) <= 0.05 * target_share();
    bit  jobs_ok = measured[victim] >= least_victim_jobs && measured[flooder] >= least_victim_jobs;
    sx_tb_log::check("jobs measured", jobs_ok, $sformatf(
                     "%0d victim and %0d flooder jobs measured, at least %0d each needed",
                     measured[victim],
                     measured[flooder],
                     least_victim_jobs
                     ));
    sx_tb_log::check("victim share", share_ok, $sformatf(
                     "victim share %0.4f over %0d jobs, weight share %0.4f",
                     victim_share,
                     measured[victim],
                     target_share()
                     ));
    sx_tb_log::check("windows judged", found_checked[victim] == measured[victim], $sformatf(
                     "%0d of %0d victim windows judged", found_checked[victim], measured[victim]));
    return jobs_ok && share_ok && found_checked[victim] == measured[victim];
  endfunction
endclass

function automatic sx_tb_test make_load_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_rec_pace": begin
      sx_tb_test_rec_pace test = new(vifs, seed, name);
      return test;
    end
    "sys_rec_pace_all": begin
      sx_tb_test_rec_pace test = new(vifs, seed, name);
      test.pilots = test.full_count;
      return test;
    end
    "sys_code_error_boc": begin
      sx_tb_test_code_error test = new(vifs, seed, name, 1'b1);
      return test;
    end
    "sys_code_error_bpsk": begin
      sx_tb_test_code_error test = new(vifs, seed, name, 1'b0);
      return test;
    end
    "sys_search_detect": begin
      sx_tb_test_fair_detect test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
