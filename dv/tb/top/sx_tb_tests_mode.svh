// Mode-change tests: page writes around a visit, N, slews and admission

// A live write that met the channel's visit. It is seen by the visit of its
// round when it completed before that visit's context read, and by the next
// visit otherwise, so the bench keeps both outcomes open until the dumps
// decide between them.
class sx_tb_mode_pending;
  sx_tb_chan ch;
  string kind;
  int index;
  longint block;
  int delay;
  int outcome = -1;
endclass

class sx_tb_mode_test extends sx_tb_test;
  sx_tb_mode_pending pending[$];
  int second_records;
  int resolved;
  int ambiguous;

  // Code rate just below 1/32 chip per raw sample, so a 32-chip epoch of a
  // channel that starts at chip 0 closes on the first sample of every
  // fourth block after its start block
  localparam longint FastCodeRate = 64'h7FF_FFFF;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Direct NCO words on a random signal, 32-chip epochs of a 1,024-chip code
  function sx_tb_chan_spec direct_spec(bit decim, int taps_n, longint code_rate, longint carr_freq,
                                       int coh_k = 1);
    sx_tb_chan_spec s = spec(1'b0, decim, 1024, 32, taps_n, 0.0, 0.0);
    s.direct = 1'b1;
    s.add_satellite = 1'b0;
    s.align_group = decim;
    s.code_rate = code_rate;
    s.init_chip = 0;
    s.init_frac = 0;
    s.carr_freq = carr_freq;
    s.carr_rate = 0;
    s.coh_k = coh_k;
    return s;
  endfunction

  function longint random_freq();
    longint f = longint'(env.rng.below(32'h4000_0000)) << 16;
    return env.rng.flip() ? f : -f;
  endfunction

  // Programs one channel; a decimated one is aligned to the phase its enable will pick
  task add_channel(int client, int rel, sx_tb_chan_spec s, output sx_tb_chan ch,
                   input int margin = 5);
    int phase = 0;
    if (s.decim) begin
      for (int p = 1; p < 4; p++) begin
        if (env.admission.phase_count[client][p] < env.admission.phase_count[client][phase]) begin
          phase = p;
        end
      end
    end
    env.add_spec(s);
    env.program_channel(client, rel, s, env.sats[$], ch, margin, phase);
  endtask

  // Tracking records on, open loop
  task tracking_on(sx_tb_chan ch);
    env.page_write(ch, PageLoop, sx_tb_trk_test::loop_word(1'b0, 1'b0, 1'b0, 4, 0), 1'b1);
  endtask

  // Page write with the model's answer; a taken write joins the live list for block
  task live_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, longint block,
                  output int index);
    bit ok = ch.mirror.write_reg(page_word(offset), data);
    env.bus[ch.client].wr(page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
                          "%s page 0x%02h", ch.name, offset));
    index = -1;
    if (!ok) return;
    ch.live_offset.push_back(offset);
    ch.live_data.push_back(data);
    ch.live_block.push_back(block);
    index = ch.live_offset.size() - 1;
  endtask

  // Waits until delay core cycles after the front-end edge that delivers the
  // last sample of block (delay may be negative, down to -448). The ring
  // reader of the client is held off, so no poll delays the access that
  // follows.
  task hold_until(int client, longint block, int delay);
    env.poll_lock[client].get();
    sx_tb_log::check("bench write timing", env.fe.index_now() < BlockSamples * (block + 1) - 32,
                     $sformatf("block %0d nearly complete at sample %0d", block, env.fe.index_now()
                     ));
    env.fe.wait_index(BlockSamples * (block + 1) - 32);
    repeat (delay + 32 * 14) @(posedge vifs.ctl.clk);
  endtask

  task release_hold(int client);
    env.poll_lock[client].put();
  endtask

  // A live write delay cycles after block is complete, with both outcomes open
  task visit_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, longint block, int delay,
                   bit keep_hold = 1'b0, string kind = "");
    int index;
    longint issued;
    hold_until(ch.client, block, delay);
    issued = vifs.ctl.core_cycles;
    live_write(ch, offset, data, block, index);
    if (pending.size() < 3) begin
      sx_tb_log::info($sformatf(
                      "%s page 0x%02h answered %0d cycles after it was issued",
                      ch.name,
                      offset,
                      vifs.ctl.core_cycles - issued
                      ));
    end
    if (!keep_hold) release_hold(ch.client);
    if (index >= 0) begin
      sx_tb_mode_pending p = new();
      p.ch = ch;
      p.index = index;
      p.block = block;
      p.delay = delay;
      p.kind = kind;
      pending.push_back(p);
    end
  endtask

  // First block at or after from whose visit closes an epoch, for a channel
  // of direct_spec at full rate
  function longint dump_round(sx_tb_chan ch, longint from);
    longint dlen = longint'(ch.mirror.cfg.dump_len_m1) + 1;
    longint rate = longint'(ch.mirror.ctl.code_rate);
    for (longint b = from; b < from + 64; b++) begin
      longint chips_before = (rate * BlockSamples * (b - ch.start_block)) >>> 32;
      longint chips_after = (rate * BlockSamples * (b - ch.start_block + 1)) >>> 32;
      if (chips_after / dlen > chips_before / dlen) return b;
    end
    return -1;
  endfunction

  // Model channel after its setup writes and enable
  function sx_ref_channel fresh_model(sx_tb_chan ch);
    sx_ref_channel m = new(ch.abs, 1'(ch.client));
    m.code_words_owned = env.code_words(ch.client);
    foreach (ch.setup_offset[k])
    void'(m.write_reg(page_word(ch.setup_offset[k]), ch.setup_data[k]));
    m.enabled(ch.gen);
    return m;
  endfunction

  function sx_ref_channel clone(sx_ref_channel m);
    sx_ref_channel c = new(m.chan, m.client);
    c.gen = m.gen;
    c.cfg = m.cfg;
    c.ctl = m.ctl;
    c.nco = m.nco;
    c.first_visit = m.first_visit;
    c.is_enabled = m.is_enabled;
    c.code_words_owned = m.code_words_owned;
    return c;
  endfunction

  // Rounds from..to of one channel, with the same rules as the environment's prediction
  function void run_rounds(sx_tb_chan ch, sx_ref_channel m, ref bit applied[$], input longint from,
                           input longint to, ref sx_ref_dump out[$]);
    for (longint b = from; b <= to; b++) begin
      sx_ref_result res;
      foreach (ch.live_block[i]) begin
        if (!applied[i] && ch.live_block[i] <= b) begin
          void'(m.write_reg(page_word(ch.live_offset[i]), ch.live_data[i]));
          applied[i] = 1'b1;
        end
      end
      if (ch.disable_block >= 0 && b >= ch.disable_block) break;
      if (!env.samples.readable(b)) continue;
      if (ch.decim && int'(b % 4) != ch.phase_at(b)) continue;
      res = m.run(env.engine, b, 1'b0, 0, ch.short_at(b));
      foreach (res.dumps[k]) out.push_back(res.dumps[k]);
    end
  endfunction

  function void predict_one(sx_tb_chan ch, longint last_block, ref sx_ref_dump out[$]);
    sx_ref_channel m = fresh_model(ch);
    bit applied[$];
    foreach (ch.live_block[i]) applied.push_back(1'b0);
    out.delete();
    run_rounds(ch, m, applied, ch.enable_block + 1, last_block, out);
  endfunction

  // First part of every raw dump of the channel's generation, in ring order
  function void raw_dumps(sx_tb_chan ch, ref sx_tb_record out[$]);
    out.delete();
    foreach (env.ring[ch.client].records[k]) begin
      sx_tb_record rec = env.ring[ch.client].records[k];
      if (rec.kind() == RecRawDump && rec.chan() == ch.rel && rec.gen() == int'(ch.gen) &&
          !rec.data[8]) begin
        out.push_back(rec);
      end
    end
  endfunction

  function void tracking_records(sx_tb_chan ch, ref sx_tb_record out[$]);
    out.delete();
    foreach (env.ring[ch.client].records[k]) begin
      sx_tb_record rec = env.ring[ch.client].records[k];
      if (rec.kind() == RecTracking && rec.chan() == ch.rel && rec.gen() == int'(ch.gen)) begin
        out.push_back(rec);
      end
    end
  endfunction

  // Each open write is tried at its own round and at the next one, and the
  // dumps up to the next open write pick the outcome. Open writes of one
  // round are tried in every combination, preferring those in which a later
  // write is seen no earlier than the one before it.
  function void resolve_chan(sx_tb_chan ch, longint last_block);
    sx_ref_channel model;
    bit applied[$];
    sx_tb_record seen[$];
    sx_tb_mode_pending mine[$];
    sx_ref_dump dumps[$];
    longint next_round = ch.enable_block + 1;
    int first = 0;
    foreach (pending[k]) if (pending[k].ch == ch) mine.push_back(pending[k]);
    if (mine.size() == 0) return;
    model = fresh_model(ch);
    foreach (ch.live_block[i]) applied.push_back(1'b0);
    raw_dumps(ch, seen);
    while (first < mine.size()) begin
      int last = first;
      int count;
      longint block = mine[first].block;
      longint limit;
      int chosen = -1;
      bit chosen_ordered = 1'b0;
      int match_count = 0;
      int compared = 0;
      while (last + 1 < mine.size() && mine[last+1].block == block) last++;
      count = last - first + 1;
      limit = (last + 1 < mine.size()) ? mine[last+1].block - 1 : last_block;
      run_rounds(ch, model, applied, next_round, block - 1, dumps);
      next_round = block;
      for (int combo = 0; combo < (1 << count); combo++) begin
        sx_ref_channel trial = clone(model);
        bit trial_applied[$] = applied;
        sx_ref_dump trial_dumps[$];
        bit match = 1'b1;
        bit ordered = 1'b1;
        for (int i = 0; i < count; i++) begin
          ch.live_block[mine[first+i].index] = block + combo[i];
          if (i > 0 && combo[i] < combo[i-1]) ordered = 1'b0;
        end
        run_rounds(ch, trial, trial_applied, block, limit, trial_dumps);
        compared = 0;
        foreach (trial_dumps[j]) begin
          int at = dumps.size() + j;
          if (at >= seen.size()) break;
          compared++;
          if (seen[at].data != trial_dumps[j].raw_record(1'b0, 1'b0, chan_t'(ch.rel))) begin
            match = 1'b0;
          end
        end
        if (!match) continue;
        match_count++;
        if (chosen < 0 || (ordered && !chosen_ordered)) begin
          chosen = combo;
          chosen_ordered = ordered;
        end
      end
      sx_tb_log::check("write outcome decided", compared > 0, $sformatf(
                       "%s page 0x%02h after block %0d: no dump to decide by",
                       ch.name,
                       ch.live_offset[mine[first].index],
                       block
                       ));
      if (match_count > 1) ambiguous++;
      sx_tb_log::check("writes seen in arrival order", chosen < 0 || chosen_ordered, $sformatf(
                       "%s: writes %0d cycles after block %0d are seen by visits out of their order",
                       ch.name,
                       mine[first].delay,
                       block
                       ));
      sx_tb_log::check("write seen by one visit", chosen >= 0, $sformatf(
                       "%s page 0x%02h = 0x%08h, %0d cycles after block %0d: the dumps match neither the visit of that round nor the next",
                       ch.name,
                       ch.live_offset[mine[first].index],
                       ch.live_data[mine[first].index],
                       mine[first].delay,
                       block
                       ));
      for (int i = 0; i < count; i++) begin
        sx_tb_mode_pending p = mine[first+i];
        p.outcome = chosen < 0 ? 2 : chosen[i];
        if (chosen >= 0) resolved++;
        ch.live_block[p.index] = block + (p.outcome == 1 ? 1 : 0);
      end
      first = last + 1;
    end
  endfunction

  // Open writes of one kind must switch from the earlier visit to the later
  // one at most once as the delay grows
  function bit monotonic(sx_tb_mode_pending points[$], output int first_late);
    int last = 0;
    bit ok = 1'b1;
    first_late = -1;
    foreach (points[k]) begin
      if (points[k].outcome > 1) continue;
      if (points[k].outcome < last) ok = 1'b0;
      if (points[k].outcome == 1 && first_late < 0) first_late = points[k].delay;
      last = points[k].outcome;
    end
    return ok;
  endfunction

  // The open writes of one channel in delay order switch from the visit of
  // their round to the next visit at most once. Those of the 36 cycles after
  // the switch met the visit in the engine.
  function bit sweep_ok(sx_tb_chan ch, string what, output int in_visit, input string kind = "");
    sx_tb_mode_pending mine[$];
    int first_late;
    int late = 0;
    bit ordered;
    foreach (pending[k]) begin
      if (pending[k].ch == ch && pending[k].kind == kind) mine.push_back(pending[k]);
    end
    // Each register is checked on its own. Of two writes at one delay the
    // second completes later and can meet the next visit alone.
    ordered = 1'b1;
    in_visit = 0;
    first_late = -1;
    for (int offset = 0; offset < 256; offset += 4) begin
      sx_tb_mode_pending same[$];
      int late_here;
      foreach (mine[k]) if (ch.live_offset[mine[k].index] == offset) same.push_back(mine[k]);
      if (same.size() == 0) continue;
      ordered &= monotonic(same, late_here);
      if (late_here >= 0 && (first_late < 0 || late_here < first_late)) first_late = late_here;
      foreach (same[k]) begin
        if (same[k].outcome == 1) late++;
        if (same[k].outcome == 1 && same[k].delay < late_here + 36) in_visit++;
      end
    end
    if (!ordered) begin
      string list = "";
      foreach (mine[k]) begin
        list = {
          list,
          $sformatf(
              " %0d:0x%02h:%0d", mine[k].delay, ch.live_offset[mine[k].index], mine[k].outcome
          )
        };
      end
      sx_tb_log::info($sformatf("%s %s outcomes (delay:offset:visit):%s", ch.name, what, list));
    end
    sx_tb_log::check("write outcome in delay order", ordered, $sformatf(
                     "%s: a later %s was seen by an earlier visit than one before it", ch.name, what
                     ));
    sx_tb_log::info($sformatf(
                    "%s: %0d %s writes, %0d seen by the visit of their round, %0d by the next, first late at %0d cycles, %0d inside the visit",
                    ch.name,
                    mine.size(),
                    what,
                    mine.size() - late,
                    late,
                    first_late,
                    in_visit
                    ));
    return ordered && late > 0 && late < mine.size();
  endfunction

  // Dumps of a channel whose TRACK[8] was clear at its dump leave no record
  function bit drop_unrecorded(sx_tb_chan ch);
    sx_ref_dump keep[$];
    longint keep_block[$];
    longint keep_last[$];
    int must = 0;
    foreach (ch.expected[k]) begin
      if (!ch.expected[k].d.rec_raw) continue;
      keep.push_back(ch.expected[k]);
      keep_block.push_back(ch.expected_block[k]);
      keep_last.push_back(ch.expected_last[k]);
      if (k < ch.must_count) must++;
    end
    if (keep.size() == ch.expected.size()) return 1'b0;
    ch.expected = keep;
    ch.expected_block = keep_block;
    ch.expected_last = keep_last;
    ch.must_count = must;
    return 1'b1;
  endfunction

  // The data-arm records of pilot dumps at N = 4, which the comparison
  // leaves out once a client's records may skip
  function void check_second_records(sx_tb_chan ch);
    int next = 0;
    foreach (ch.matched[k]) begin
      sx_ref_dump want = ch.expected[ch.matched[k]];
      bit [RecordW-1:0] got = '0;
      if (!want.has_second_record()) continue;
      if (next < ch.observed_second.size()) got = ch.observed_second[next].data;
      next++;
      sx_tb_log::check("raw dump data arm", got == want.raw_second_record(chan_t'(ch.rel)),
                       $sformatf("%s dump %0d: second record differs from the model", ch.name, k));
    end
    sx_tb_log::check(
        "raw dump data arm", next == ch.observed_second.size(), $sformatf(
        "%s: %0d second records, %0d expected", ch.name, ch.observed_second.size(), next));
    second_records += next;
  endfunction

  function bit no_gap_flags(int client);
    int flagged = 0;
    foreach (env.ring[client].records[k]) if (env.ring[client].records[k].gap()) flagged++;
    sx_tb_log::check("gap flag", flagged == 0, $sformatf(
                     "client %0d: %0d records with the gap flag", client, flagged));
    return flagged == 0;
  endfunction

  // Tracking records against the intervals the model's dumps make. Every
  // interval whose last dump had to arrive must have its record.
  function int check_tracking(sx_tb_chan ch);
    sx_ref_intake intake = new();
    sx_ref_interval want[$];
    int want_last[$];
    sx_tb_record got[$];
    int required = 0;
    foreach (ch.expected[k]) begin
      sx_ref_interval interval = intake.add(ch.expected[k].d);
      if (interval != null && interval.last.trk.loop.trk_rec) begin
        want.push_back(interval);
        want_last.push_back(k);
        if (k < ch.must_count) required++;
      end
    end
    tracking_records(ch, got);
    foreach (got[k]) begin
      bit [RecordW-1:0] d = got[k].data;
      sx_ref_interval w;
      bit ok;
      if (k >= want.size()) begin
        sx_tb_log::check("tracking record", 1'b0, $sformatf(
                         "%s: tracking record %0d (epoch %0d) beyond the %0d intervals predicted",
                         ch.name,
                         k,
                         longint'(d[63:32]),
                         want.size()
                         ));
        break;
      end
      w = want[k];
      ok = d[5] == w.invalid && int'(d[11:9]) == w.taps_n && d[8] == 1'b0 &&
          longint'(d[63:32]) == (w.epoch & 64'hFFFF_FFFF) &&
          longint'($signed(d[95:64])) == w.sum_i[4] && longint'($signed(d[127:96])) == w.sum_q[4];
      sx_tb_log::check("tracking record", ok, $sformatf(
                       "%s tracking record %0d: epoch %0d N %0d invalid %0d prompt %0d,%0d; model epoch %0d N %0d invalid %0d prompt %0d,%0d",
                       ch.name,
                       k,
                       longint'(d[63:32]),
                       d[11:9],
                       d[5],
                       $signed(
                           d[95:64]
                       ),
                       $signed(
                           d[127:96]
                       ),
                       w.epoch,
                       w.taps_n,
                       w.invalid,
                       w.sum_i[4],
                       w.sum_q[4]
                       ));

      // Discriminator results of the interval, from the fixed-point definition
      begin
        sx_ref_disc_fixed_t fx = sx_ref_disc::fixed(
            w.sum_i,
            w.sum_q,
            w.taps_n,
            int'(w.last.trk.loop.eps),
            w.last.trk.pilot,
            w.prev_ok,
            w.prev_i,
            w.prev_q
        );
        bit same = int'(d[26:23]) == fx.code_case && int'($signed(
            d[207:192]
        )) == fx.code_err && int'($signed(
            d[223:208]
        )) == fx.phase_err && d[27] == w.prev_ok && int'($signed(
            d[239:224]
        )) == fx.freq_err && longint'(d[287:256]) == fx.peak_env && d[28] == w.first &&
            longint'($signed(
            d[159:128]
        )) == w.sum_i[DataArm] && longint'($signed(
            d[191:160]
        )) == w.sum_q[DataArm];
        sx_tb_log::check("tracking record results", same, $sformatf(
                         "%s tracking record %0d (epoch %0d): case %0d code %0d phase %0d freq %0d valid %0d peak %0d first %0d data %0d,%0d; model case %0d code %0d phase %0d freq %0d valid %0d peak %0d first %0d data %0d,%0d",
                         ch.name,
                         k,
                         longint'(d[63:32]),
                         d[26:23],
                         $signed(
                             d[207:192]
                         ),
                         $signed(
                             d[223:208]
                         ),
                         $signed(
                             d[239:224]
                         ),
                         d[27],
                         d[287:256],
                         d[28],
                         $signed(
                             d[159:128]
                         ),
                         $signed(
                             d[191:160]
                         ),
                         fx.code_case,
                         fx.code_err,
                         fx.phase_err,
                         fx.freq_err,
                         w.prev_ok,
                         fx.peak_env,
                         w.first,
                         w.sum_i[DataArm],
                         w.sum_q[DataArm]
                         ));
      end
    end
    sx_tb_log::check(
        "tracking record count", got.size() >= required && got.size() <= want.size(), $sformatf(
        "%s: %0d tracking records, expected %0d to %0d", ch.name, got.size(), required, want.size()
        ));
    return got.size();
  endfunction

  virtual function void after_predict();
  endfunction

  // The environment's finish, with the open writes decided before the prediction
  task finish_mode(int settle_blocks = 7);
    longint must_block = env.fe.block_now() - 1;
    longint last_block;
    sx_tb_log::info($sformatf("settling from block %0d", must_block + 1));
    env.wait_blocks(settle_blocks);
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    last_block = env.fe.block_now() - 1;
    env.feed_samples();
    foreach (env.chans[k]) resolve_chan(env.chans[k], last_block);
    env.predict(must_block, last_block);
    after_predict();
    // A channel whose raw records were switched off skips epochs in its
    // records, which the epoch continuity check reads as lost samples. Its
    // records are still compared one by one with the model's recorded dumps,
    // and no record may be skipped.
    foreach (env.chans[k]) begin
      if (drop_unrecorded(env.chans[k])) begin
        env.drop_tolerant[env.chans[k].client] = 1'b1;
        env.drop_windows_allowed = 0;
      end
    end
    env.compare();
    for (int c = 0; c < 2; c++) begin
      if (env.drop_tolerant[c]) void'(no_gap_flags(c));
    end
    foreach (env.chans[k]) begin
      if (env.drop_tolerant[env.chans[k].client]) check_second_records(env.chans[k]);
    end
    $display("  compared %0d dumps (%0d valid), %0d open writes decided, %0d ambiguous",
             env.dumps_compared, env.dumps_valid, resolved, ambiguous);
    $display("  worst dump latency: full rate %0d cycles, decimated %0d cycles",
             env.latency_max[0], env.latency_max[1]);
  endtask

  // Index of the first expected dump from a round at or after block
  function int first_dump_from(sx_tb_chan ch, longint block);
    foreach (ch.expected_block[k]) if (ch.expected_block[k] >= block) return k;
    return -1;
  endfunction

  // Observed raw dump of an epoch, or null
  function sx_tb_record dump_of_epoch(sx_tb_chan ch, longint epoch);
    sx_tb_record seen[$];
    raw_dumps(ch, seen);
    foreach (seen[k]) if (seen[k].epoch() == epoch) return seen[k];
    return null;
  endfunction

  function sx_tb_record tracking_of_epoch(sx_tb_chan ch, longint epoch);
    sx_tb_record got[$];
    tracking_records(ch, got);
    foreach (got[k]) if (longint'(got[k].data[63:32]) == epoch) return got[k];
    return null;
  endfunction

  // A live write in the middle of block, after the round before it and
  // well before its own round
  task block_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, longint block,
                   output int index);
    sx_tb_log::check(
        "bench write timing", env.fe.index_now() < BlockSamples * block + 200, $sformatf(
        "%s write for block %0d starts at sample %0d", ch.name, block, env.fe.index_now()));
    env.fe.wait_index(BlockSamples * block + 96);
    live_write(ch, offset, data, block, index);
    sx_tb_log::check(
        "bench write timing", env.fe.index_now() < BlockSamples * block + 250, $sformatf(
        "%s write for block %0d ends at sample %0d", ch.name, block, env.fe.index_now()));
  endtask

  // Three full-rate channels of client 0 that visit ahead of channel 3
  task add_fillers(ref sx_tb_chan fillers[$]);
    for (int k = 0; k < 3; k++) begin
      sx_tb_chan ch;
      add_channel(0, k, direct_spec(1'b0, 2 + k, FastCodeRate - 64'd7919 * (k + 1), random_freq()),
                  ch, 5);
      fillers.push_back(ch);
    end
  endtask

  task wait_drained(sx_tb_chan ch);
    bit [31:0] state;
    int tries = 0;
    do begin
      repeat (100) @(posedge vifs.ctl.clk);
      env.bus[ch.client].rd(page_addr(ch.rel, PageState), state);
      tries++;
    end while ((state[0] || state[1]) && tries < 200);
    sx_tb_log::check("channel state", !state[0] && !state[1] && state[5:2] == ch.gen, $sformatf(
                     "%s STATE 0x%02h after its disable, expected disabled, drained, gen %0d",
                     ch.name,
                     state[7:0],
                     ch.gen
                     ));
    env.admission.drained(ch.abs);
  endtask

  // Last value the bench wrote to a page register
  function bit [31:0] last_written(sx_tb_chan ch, bit [7:0] offset);
    bit [31:0] value = '0;
    foreach (ch.setup_offset[k]) if (ch.setup_offset[k] == offset) value = ch.setup_data[k];
    foreach (ch.live_offset[k]) if (ch.live_offset[k] == offset) value = ch.live_data[k];
    return value;
  endfunction

  task check_readback(sx_tb_chan ch, bit [7:0] offsets[$]);
    foreach (offsets[k]) begin
      bit [31:0] value;
      env.bus[ch.client].rd(page_addr(ch.rel, offsets[k]), value);
      sx_tb_log::check("page read-back", value == last_written(ch, offsets[k]), $sformatf(
                       "%s page 0x%02h reads 0x%08h, last taken write 0x%08h",
                       ch.name,
                       offsets[k],
                       value,
                       last_written(
                           ch, offsets[k]
                       )
                       ));
    end
  endtask

  // What the client can see of one channel's prediction: the raw records
  // and the tracking intervals that get a record
  function void signature(sx_tb_chan ch, sx_ref_dump dumps[$], ref bit [RecordW-1:0] out[$]);
    sx_ref_intake intake = new();
    out.delete();
    foreach (dumps[k]) begin
      sx_ref_interval interval = intake.add(dumps[k].d);
      if (dumps[k].d.rec_raw) out.push_back(dumps[k].raw_record(1'b0, 1'b0, chan_t'(ch.rel)));
      if (interval != null && interval.last.trk.loop.trk_rec) begin
        bit [RecordW-1:0] v = '0;
        v[3:0] = RecTracking;
        v[5] = interval.invalid;
        v[11:9] = 3'(interval.taps_n);
        v[63:32] = 32'(interval.epoch);
        v[95:64] = 32'(interval.sum_i[4]);
        v[127:96] = 32'(interval.sum_q[4]);
        out.push_back(v);
      end
    end
  endfunction

  function void sig_now(sx_tb_chan ch, longint last_block, ref bit [RecordW-1:0] out[$]);
    sx_ref_dump dumps[$];
    predict_one(ch, last_block, dumps);
    signature(ch, dumps, out);
  endfunction

  // Whether moving one live write to another round changes what the client sees
  function bit moved_write_differs(sx_tb_chan ch, int index, longint block, longint last_block);
    sx_ref_dump dumps[$];
    bit [RecordW-1:0] base[$];
    bit [RecordW-1:0] moved[$];
    longint kept = ch.live_block[index];
    predict_one(ch, last_block, dumps);
    signature(ch, dumps, base);
    ch.live_block[index] = block;
    predict_one(ch, last_block, dumps);
    signature(ch, dumps, moved);
    ch.live_block[index] = kept;
    return base != moved;
  endfunction

  // Round after the first visit that sees a write of block
  function longint next_visit_round(sx_tb_chan ch, longint block);
    longint r = block;
    while (ch.decim && int'(r % 4) != ch.phase_at(r)) r++;
    return r + 1;
  endfunction
endclass

// A channel reconfigured while its block is in the engine. Channels 0 to 2
// of client 0 visit ahead of channel 3, whose context is read a few dozen
// cycles after the front-end edge that completes its block. We sweep a
// carrier command (FREQ_HI) across that read one cycle at a time, each
// followed at once by a structural write that must be refused. The first
// command seen only by the next visit marks the read, and the commands of
// the 36 cycles after it meet the visit in the engine. Then fresh channels,
// each in the same place in the round, are disabled at swept times around a
// visit that dumps, and one more is enabled at once after a disable inside
// that visit, which must be busy. Last, a decimated channel in the same place
// gets the carrier sweep across the context read of its group visits. The
// delays are plusargs, so a sweep can be widened.
class sx_tb_test_mode_reconfig extends sx_tb_mode_test;
  int first_delay = 0;
  int last_delay = 80;
  int step = 1;
  int disable_first = -20;
  int disable_last = 90;
  int disable_points = 12;
  int group_first = 10;
  int group_last = 70;
  int racer_delay = -1;
  longint racer_round;
  sx_tb_chan target;
  sx_tb_chan slow;
  sx_tb_chan racer;
  sx_tb_chan fillers[$];
  sx_tb_chan leavers[$];
  int leaver_delay[$];
  longint leaver_round[$];
  int refused_writes;
  int engine_points;
  int late_disables;
  int early_disables;
  bit [7:0] structural[5] = '{PageDump, PageInitFrac, PageMode, PageStart, PageInitCarr};

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function bit [31:0] structural_value(bit [7:0] offset);
    case (offset)
      PageDump:  return 32'd63;
      PageMode:  return 32'h4;
      PageStart: return 32'(env.fe.block_now() + 3);
      default:   return (32'(env.rng.below(32'h1_0000)) << 16) | 32'(env.rng.below(32'h1_0000));
    endcase
  endfunction

  virtual task run();
    longint block;
    int index;
    void'($value$plusargs("first_delay=%d", first_delay));
    void'($value$plusargs("last_delay=%d", last_delay));
    void'($value$plusargs("step=%d", step));
    void'($value$plusargs("disable_points=%d", disable_points));
    void'($value$plusargs("disable_first=%d", disable_first));
    void'($value$plusargs("disable_last=%d", disable_last));
    build(SigRandom);
    boot();
    add_fillers(fillers);
    add_channel(0, 3, direct_spec(1'b0, 3, FastCodeRate, random_freq()), target, 5);
    add_channel(1, 0, direct_spec(1'b1, 4, FastCodeRate, random_freq()), slow, 5);
    foreach (fillers[k]) env.enable_channel(fillers[k]);
    env.enable_channel(target);
    env.enable_channel(slow);
    env.wait_blocks(int'(target.start_block - env.fe.block_now()) + 2);

    // Carrier commands across the visit, each with a refused structural write
    env.fe.wait_block_offset(96);
    block = env.fe.block_now();
    for (int delay = first_delay; delay <= last_delay; delay += step) begin
      longint freq = random_freq();
      bit [7:0] offset = structural[((delay-first_delay)/step)%5];
      live_write(target, PageFreqLo, freq[31:0], block, index);
      visit_write(target, PageFreqHi, {16'h0, freq[47:32]}, block, delay, 1'b1);
      live_write(target, offset, structural_value(offset), block, index);
      release_hold(0);
      sx_tb_log::check("structural write refused", index < 0, $sformatf(
                       "%s page 0x%02h taken while enabled", target.name, offset));
      if (index < 0) refused_writes++;
      env.fe.wait_index(BlockSamples * (block + 6) + 96);
      block += 6;
    end
    check_readback(
        target,
        '{PageMode, PageDump, PageInitFrac, PageInitCarr, PageStart, PageFreqLo, PageFreqHi});

    // Disables around a dump visit, one channel at a time in place of channel 3
    env.timed_disable(target);
    wait_drained(target);
    for (int k = 0; k < disable_points; k++) begin
      sx_tb_chan ch;
      int delay = disable_first + k * (disable_last - disable_first) / (disable_points - 1);
      longint round;
      int resp;
      add_channel(0, 4 + k, direct_spec(1'b0, 2 + k % 3, FastCodeRate, random_freq()), ch, 3);
      env.enable_channel(ch);
      round = dump_round(ch, ch.start_block + 5);
      hold_until(0, round, delay);
      sx_tb_log::check("model disable", env.admission.disable_chan(ch.abs) == AdmitAccepted,
                       $sformatf("%s not enabled in the model", ch.name));
      env.bus[0].write(AddrChDisable, 32'(ch.rel), resp);
      release_hold(0);
      sx_tb_log::check("register write response", resp == RespOkay, $sformatf(
                       "disable of %s: response %0d", ch.name, resp));
      ch.disable_block = round + 1;
      ch.mirror.disabled();
      leavers.push_back(ch);
      leaver_delay.push_back(delay);
      leaver_round.push_back(round);
      wait_drained(ch);

      // The first disable that let epoch 1 through times the disable and
      // enable below, so that pair falls early in the visit
      repeat (2000) @(posedge vifs.ctl.clk);
      env.poll(0);
      if (racer_delay < 0) begin
        foreach (env.ring[0].records[r]) begin
          sx_tb_record rec = env.ring[0].records[r];
          if (rec.kind() == RecRawDump && rec.chan() == ch.rel && rec.epoch() == 1) begin
            racer_delay = delay;
          end
        end
      end
    end
    if (racer_delay < 0) racer_delay = disable_last;

    // A disable inside the dump visit, then at once an enable, which is busy,
    // and a structural write, which is refused, while the channel drains
    begin
      longint round;
      int resp;
      bit [31:0] start;
      add_channel(0, 16, direct_spec(1'b0, 2, FastCodeRate, random_freq()), racer, 3);
      env.enable_channel(racer);
      round = dump_round(racer, racer.start_block + 5);
      start = 32'(racer.start_block);
      hold_until(0, round, racer_delay);
      void'(env.admission.disable_chan(racer.abs));
      env.bus[0].write(AddrChDisable, 32'(racer.rel), resp);
      racer.mirror.disabled();
      env.enable_channel(racer);
      env.bus[0].wr(page_addr(racer.rel, PageStart), start + 32'd100, RespSlverr,
                    "START while draining");
      release_hold(0);
      sx_tb_log::check("register write response", resp == RespOkay, $sformatf(
                       "disable of %s: response %0d", racer.name, resp));
      racer.disable_block = round + 1;
      racer_round = round;
      wait_drained(racer);
      env.bus[0].rd_expect(page_addr(racer.rel, PageStart), start, "START after the drain");
      env.page_write(racer, PageStart, start + 32'd200, 1'b0);
    end

    // Carrier commands across the context read of the decimated channel,
    // which now visits after channels 0 to 2 in the rounds of its phase
    block = env.fe.block_now() + 1;
    while (int'(block % 4) != slow.phase) block++;
    for (int delay = group_first; delay <= group_last; delay += 2) begin
      longint freq = random_freq();
      env.fe.wait_index(BlockSamples * block + 96);
      live_write(slow, PageFreqLo, freq[31:0], block, index);
      visit_write(slow, PageFreqHi, {16'h0, freq[47:32]}, block, delay, 1'b1);
      live_write(slow, PageDump, 32'd63, block, index);
      release_hold(1);
      sx_tb_log::check("structural write refused", index < 0, $sformatf(
                       "%s DUMP taken while enabled", slow.name));
      if (index < 0) refused_writes++;
      block += 8;
    end
    finish_mode();
  endtask

  // A disable that meets the dump visit after its context read lets that
  // visit's dump through, and one before it stops it. Nothing of a later
  // round may come.
  virtual function void after_predict();
    int last = 0;
    bit ordered = 1'b1;
    foreach (leavers[k]) begin
      sx_tb_chan ch = leavers[k];
      sx_tb_record seen[$];
      bit dumped;
      raw_dumps(ch, seen);
      sx_tb_log::check(
          "disable visit dumps", ch.expected.size() > 0 && ch.expected_block[$] == leaver_round[k],
          $sformatf("%s: the model has no dump in the round of block %0d", ch.name, leaver_round[k]
          ));
      sx_tb_log::check("nothing after the disable", seen.size() <= ch.expected.size(), $sformatf(
                       "%s: %0d dumps of generation %0d, at most %0d up to the round of block %0d",
                       ch.name,
                       seen.size(),
                       ch.gen,
                       ch.expected.size(),
                       leaver_round[k]
                       ));
      dumped = seen.size() == ch.expected.size();
      if (dumped) late_disables++;
      else early_disables++;
      if (int'(dumped) < last) ordered = 1'b0;
      last = int'(dumped);
      sx_tb_log::info($sformatf(
                      "%s disabled %0d cycles after block %0d: visit dump %s",
                      ch.name,
                      leaver_delay[k],
                      leaver_round[k],
                      dumped ? "arrived" : "stopped"
                      ));
    end
    sx_tb_log::check("disable outcome in delay order", ordered,
                     "a later disable stopped the dump visit that an earlier one let through");

    // The busy enable above is only meaningful with the visit in flight
    begin
      sx_tb_record seen[$];
      raw_dumps(racer, seen);
      sx_tb_log::check("disable inside the visit",
                       racer.expected.size() > 0 && seen.size() == racer.expected.size() &&
                       racer.expected_block[$] == racer_round,
                       $sformatf(
                       "%s: %0d of %0d dumps, so the disable %0d cycles after block %0d missed the visit",
                       racer.name,
                       seen.size(),
                       racer.expected.size(),
                       racer_delay,
                       racer_round
                       ));
    end
  endfunction

  virtual function bit reached();
    int group_points;
    bit ok = sweep_ok(target, "carrier command", engine_points);
    ok &= sweep_ok(slow, "carrier command", group_points);
    sx_tb_log::info(
        $sformatf(
        "%0d disables let the dump visit through, %0d stopped it", late_disables, early_disables));
    return ok && engine_points >= 6 && group_points >= 3 && resolved == pending.size() &&
        refused_writes == pending.size() && late_disables > 0 && early_disables > 0;
  endfunction
endclass

// Live changes of N on a channel with four 32-chip epochs per coherent
// interval. Epoch e of channel 3 closes on the first sample of block
// s + 4 (e + 1), where s is its start block, so interval j holds epochs 4j to
// 4j + 3. A change written inside epoch 5 splits interval 1, which must be
// invalid, while interval 2 is valid with the new N. A change written in
// epoch 15 starts with interval 4, so intervals 3 and 4 are both valid.
// Six more changes are timed 14 to 54 cycles after the block whose visit
// closes epoch 4j + 1, across that visit's context read, so the new N starts
// with epoch 4j + 2 or 4j + 3 and interval j is invalid either way.
class sx_tb_test_mode_n_change extends sx_tb_mode_test;
  sx_tb_chan target;
  sx_tb_chan fillers[$];
  int engine_intervals[$];
  int tracking_seen;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function bit [31:0] track_word(int taps_n);
    return 32'(taps_n) | (32'd4 << 3) | (32'h1 << 8);
  endfunction

  virtual task run();
    int taps[6] = '{2, 4, 3, 2, 4, 3};
    longint s;
    int index;
    build(SigRandom);
    boot();
    add_fillers(fillers);
    add_channel(0, 3, direct_spec(1'b0, 2, FastCodeRate, random_freq(), 4), target, 5);
    tracking_on(target);
    foreach (fillers[k]) env.enable_channel(fillers[k]);
    env.enable_channel(target);
    s = target.start_block;

    block_write(target, PageTrack, track_word(4), s + 21, index);
    block_write(target, PageTrack, track_word(3), s + 61, index);
    for (int k = 0; k < 6; k++) begin
      int j = 5 + 2 * k;
      visit_write(target, PageTrack, track_word(taps[k]), s + 16 * j + 8, 14 + 8 * k);
      engine_intervals.push_back(j);
    end
    env.wait_blocks(int'(s + 16 * 17 + 4 - env.fe.block_now()));
    finish_mode();
  endtask

  virtual function void after_predict();
    tracking_seen = check_tracking(target);
  endfunction

  function bit interval_is(int j, bit invalid, int taps_n);
    sx_tb_record rec = tracking_of_epoch(target, 4 * j);
    bit ok = rec != null && rec.data[5] == invalid && (taps_n < 0 || rec.taps() == taps_n);
    sx_tb_log::check("interval around a change of N", ok, $sformatf(
                     "%s interval %0d: %s, expected invalid %0d%s",
                     target.name,
                     j,
                     rec == null ? "no tracking record" : $sformatf(
                         "invalid %0d N %0d", rec.data[5], rec.taps()
                     ),
                     invalid,
                     taps_n < 0 ? "" : $sformatf(
                         " and N %0d", taps_n
                     )
                     ));
    return ok;
  endfunction

  function bit epoch_taps(longint epoch, int taps_n);
    sx_tb_record rec = dump_of_epoch(target, epoch);
    bit ok = rec != null && rec.taps() == taps_n;
    sx_tb_log::check("dump N after a change", ok, $sformatf(
                     "%s epoch %0d: %s, expected N %0d",
                     target.name,
                     epoch,
                     rec == null ? "no dump" : $sformatf(
                         "N %0d", rec.taps()
                     ),
                     taps_n
                     ));
    return ok;
  endfunction

  // The documented outcome of each change, on top of the model's comparison
  virtual function bit reached();
    bit ok = tracking_seen > 0 && resolved == 6;
    ok &= epoch_taps(5, 2) && epoch_taps(6, 4);
    ok &= interval_is(1, 1'b1, 2) && interval_is(2, 1'b0, 4);
    ok &= epoch_taps(15, 4) && epoch_taps(16, 3);
    ok &= interval_is(3, 1'b0, 4) && interval_is(4, 1'b0, 3);
    foreach (engine_intervals[k]) begin
      ok &= interval_is(engine_intervals[k], 1'b1, -1);
      ok &= interval_is(engine_intervals[k] + 1, 1'b0, -1);
    end
    foreach (pending[k]) begin
      sx_tb_log::info($sformatf(
                      "N change %0d cycles after block %0d seen by the %s visit",
                      pending[k].delay,
                      pending[k].block,
                      pending[k].outcome == 0 ? "same" : "next"
                      ));
    end
    return ok;
  endfunction
endclass

// Slews applied exactly once. Channel 3, behind three others in the round,
// takes slews swept one cycle at a time across its context read, each seen by
// exactly one visit, and then carrier commands each followed at once by a
// slew, which share one context word. The full-rate channel 4 takes a slew before its enable,
// which the first visit must not apply, and three single slews. The decimated channel, whose 32-chip epochs are two groups long,
// takes one slew in each of two consecutive gaps between visits and then two
// slews in one gap, which act once with the last word. Raw dumps resolve the
// code phase to about one channel sample, so we also show that the
// prediction would change if a slew were applied twice, not at all, or 1/16
// chip off.
class sx_tb_test_mode_slew extends sx_tb_mode_test;
  sx_tb_chan full;
  sx_tb_chan decim;
  sx_tb_chan sweeper;
  sx_tb_chan fillers[$];
  int sweep_inside;
  int pair_inside;
  bit early_slew_visible;
  sx_tb_chan slew_chan[$];
  int slew_index[$];
  bit slew_acts[$];
  int sensitive;
  int flag_checks;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task slew(sx_tb_chan ch, bit [31:0] value, longint block, bit acts = 1'b1);
    int index;
    block_write(ch, PageSlew, value, block, index);
    if (index < 0) return;
    slew_chan.push_back(ch);
    slew_index.push_back(index);
    slew_acts.push_back(acts);
  endtask

  // Next round block of the decimated channel's phase, at or after block
  function longint phase_round(longint block);
    longint r = block;
    while (int'(r % 4) != decim.phase_at(r)) r++;
    return r;
  endfunction

  virtual task run();
    longint b;
    build(SigRandom);
    boot();
    add_fillers(fillers);
    add_channel(0, 3, direct_spec(1'b0, 2, FastCodeRate, random_freq()), sweeper, 5);
    add_channel(0, 4, direct_spec(1'b0, 3, 64'h500_0000, random_freq()), full, 5);
    add_channel(1, 0, direct_spec(1'b1, 2, 64'h400_0000, random_freq()), decim, 5);
    // A slew written before the enable is consumed by the first visit unused
    env.page_write(full, PageSlew, 32'h0008_2000, 1'b1);
    foreach (fillers[k]) env.enable_channel(fillers[k]);
    env.enable_channel(sweeper);
    env.enable_channel(full);
    env.enable_channel(decim);
    env.wait_blocks(int'(decim.start_block - env.fe.block_now()) + 2);

    // Slews across the context read of channel 3, one cycle apart
    b = env.fe.block_now() + 1;
    for (int delay = 10; delay <= 60; delay++) begin
      bit [31:0] value = 32'(env.rng.below(32'hF_0000)) + 32'h1_0000;
      visit_write(sweeper, PageSlew, env.rng.flip() ? value : -value, b, delay);
      b += 6;
      env.fe.wait_index(BlockSamples * b);
    end

    // A carrier command and a slew back to back, two read-modify-writes of
    // one context word, across the same read
    for (int delay = 0; delay <= 50; delay += 2) begin
      bit [31:0] value = 32'(env.rng.below(32'hF_0000)) + 32'h1_0000;
      longint freq = random_freq();
      int index;
      env.fe.wait_index(BlockSamples * b + 96);
      live_write(sweeper, PageFreqLo, freq[31:0], b, index);
      visit_write(sweeper, PageFreqHi, {16'h0, freq[47:32]}, b, delay, 1'b1, "pair");
      live_write(sweeper, PageSlew, env.rng.flip() ? value : -value, b, index);
      release_hold(0);
      if (index >= 0) begin
        sx_tb_mode_pending p = new();
        p.ch = sweeper;
        p.index = index;
        p.block = b;
        p.delay = delay;
        p.kind = "pair";
        pending.push_back(p);
      end
      b += 6;
    end

    b = env.fe.block_now() + 1;
    slew(full, 32'h0000_4000, b);
    slew(full, 32'hFFFD_8000, b + 14);
    slew(full, 32'h0013_2C40, b + 28);

    // Group g of the decimated channel ends in block s + 4 g + 3, and epoch k
    // holds groups 2k and 2k + 1. The first two slews act on the visits of
    // groups 2k and 2k + 1, so both fall in epoch k.
    b = phase_round(env.fe.block_now() + 2);
    if (((b - decim.start_block - 3) / 4) % 2 == 0) b += 4;
    slew(decim, 32'h0001_8000, b + 4);
    slew(decim, 32'hFFFF_A000, b + 5);
    slew(decim, 32'h0007_0000, b + 21, 1'b0);
    slew(decim, 32'hFFF6_4000, b + 22);
    env.wait_blocks(int'(b + 40 - env.fe.block_now()));
    finish_mode();
  endtask

  // The epoch in progress at each applying visit is invalid, and the first
  // epoch after the invalid ones is valid
  virtual function void after_predict();
    longint last_block = env.fe.block_now() - 1;

    // Applied at the channel's first computing visit, the slew written
    // before the enable would show
    begin
      bit [RecordW-1:0] base [$];
      bit [RecordW-1:0] other[$];
      sig_now(full, last_block, base);
      full.live_offset.push_front(PageSlew);
      full.live_data.push_front(32'h0008_2000);
      full.live_block.push_front(full.start_block);
      sig_now(full, last_block, other);
      void'(full.live_offset.pop_front());
      void'(full.live_data.pop_front());
      void'(full.live_block.pop_front());
      early_slew_visible = other != base;
    end
    foreach (slew_index[k]) begin
      sx_tb_chan ch = slew_chan[k];
      int index = slew_index[k];
      longint applying = next_visit_round(ch, ch.live_block[index]) - 1;
      longint later = applying + 1;
      int at = first_dump_from(ch, applying);
      sx_tb_record seen[$];
      raw_dumps(ch, seen);
      if (slew_acts[k]) begin
        sx_tb_log::check("slew epoch invalid", at >= 0 && at < seen.size() && seen[at].invalid(),
                         $sformatf(
                         "%s: the dump closing the epoch of the slew in round %0d is %s",
                         ch.name,
                         applying,
                         (at >= 0 && at < seen.size()) ? "valid" : "missing"
                         ));
        for (int j = at + 1; at >= 0 && j < seen.size() && j < ch.expected.size(); j++) begin
          if (ch.expected[j].d.invalid) continue;
          sx_tb_log::check("epoch after a slew valid", !seen[j].invalid(), $sformatf(
                           "%s: epoch %0d after the slew in round %0d is invalid",
                           ch.name,
                           seen[j].epoch(),
                           applying
                           ));
          break;
        end
        flag_checks++;
      end

      // Applied twice, 1/16 chip off, or not applied
      if (slew_acts[k]) begin
        bit [RecordW-1:0] base[$];
        bit [RecordW-1:0] other[$];
        bit [31:0] value = ch.live_data[index];
        longint kept = ch.live_block[index];
        bit differs = 1'b1;
        sig_now(ch, last_block, base);
        ch.live_offset.push_back(PageSlew);
        ch.live_data.push_back(value);
        ch.live_block.push_back(later);
        sig_now(ch, last_block, other);
        differs &= other != base;
        void'(ch.live_offset.pop_back());
        void'(ch.live_data.pop_back());
        void'(ch.live_block.pop_back());
        ch.live_data[index] = value + 32'h1000;
        sig_now(ch, last_block, other);
        differs &= other != base;
        ch.live_data[index]  = value;
        ch.live_block[index] = last_block + 100;
        sig_now(ch, last_block, other);
        differs &= other != base;
        ch.live_block[index] = kept;
        if (differs) sensitive++;
      end
    end
  endfunction

  virtual function bit reached();
    bit ok = slew_index.size() == 7 && flag_checks == 6 && sensitive == 6 && early_slew_visible;
    ok &= sweep_ok(sweeper, "slew", sweep_inside) && sweep_inside >= 6;
    ok &= sweep_ok(sweeper, "carrier command and slew", pair_inside, "pair") && pair_inside >= 6;
    ok &= resolved == pending.size();
    sx_tb_log::check("slews reached", ok, $sformatf(
                     "%0d slews taken, %0d flag checks, %0d with a visible effect",
                     slew_index.size(),
                     flag_checks,
                     sensitive
                     ));
    return ok;
  endfunction
endclass

// Every live field of the channel page on a full-rate, a decimated and a
// full-rate pilot channel, each written in the middle of a block whose visit
// closes the last epoch of a coherent interval. With a code rate of 1/64 chip
// per raw sample the 32-chip epochs are eight blocks long and epoch e closes
// on the last sample of block s + 8e + 7, which for the decimated channel is
// also a round of its phase. The model decides every raw dump and tracking
// record, and we show for each write that the client would see a difference
// had it taken effect one visit later.
class sx_tb_test_mode_live extends sx_tb_mode_test;
  sx_tb_chan full;
  sx_tb_chan decim;
  sx_tb_chan pilot;
  sx_tb_chan written_chan[$];
  int written_index[$];
  bit written_visible[$];
  int sensitive;
  int expected_sensitive;
  int tracking_seen[3];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    bit [7:0] offsets[$];
    bit [31:0] values[3][$];
    bit visible[$];
    sx_tb_chan trio[3];
    sx_tb_chan_spec pilot_spec;
    build(SigRandom);
    boot();
    pilot_spec = direct_spec(1'b0, 2, 64'h400_0000, random_freq(), 2);
    pilot_spec.boc = 1'b1;
    pilot_spec.pilot = 1'b1;
    pilot_spec.with_data_code = 1'b1;
    add_channel(0, 0, direct_spec(1'b0, 2, 64'h400_0000, random_freq(), 2), full, 5);
    add_channel(1, 0, direct_spec(1'b1, 2, 64'h400_0000, random_freq(), 2), decim, 5);
    add_channel(0, 1, pilot_spec, pilot, 5);
    trio = '{full, decim, pilot};
    foreach (trio[c]) tracking_on(trio[c]);
    foreach (trio[c]) env.enable_channel(trio[c]);

    // Field changes in order; the code rate comes last because it moves the
    // epochs. The pilot channel reaches N = 4, where a dump takes two records.
    for (int c = 0; c < 3; c++) begin
      longint freq = random_freq();
      loop_word_t off = loop_word_t'(sx_tb_trk_test::loop_word(1'b0, 1'b0, 1'b0, 4, 0));
      loop_word_t on = off;
      loop_word_t wide = off;
      off.trk_rec = 1'b0;
      wide.eps = 6'd48;
      values[c] = '{
          freq[31:0],
          {16'h0, freq[47:32]},
          32'h3A00_0000 - 32'(c % 2) * 32'h7100_0000,
          32'd3 | (32'd2 << 3) | (32'h1 << 8),
          32'd3 | (32'd2 << 3),
          32'd3 | (32'd2 << 3) | (32'h1 << 8),
          32'(off),
          32'(on),
          32'(wide),
          32'd4 | (32'd3 << 3) | (32'h1 << 8),
          32'h0A12_3456,
          32'h500_0000 + 32'(c) * 32'd9001
      };
    end
    offsets = '{
        PageFreqLo,
        PageFreqHi,
        PageRate,
        PageTrack,
        PageTrack,
        PageTrack,
        PageLoop,
        PageLoop,
        PageLoop,
        PageTrack,
        PageLoopBw,
        PageCodeRate
    };

    // The FREQ_LO word waits for FREQ_HI, ε shows only where it moves a case
    // decision, and LOOP_BW has no effect in open loop
    visible = '{0, 1, 1, 1, 1, 1, 1, 1, 0, 1, 0, 1};

    foreach (offsets[k]) begin
      longint block[3];
      int order[$];
      for (int c = 0; c < 3; c++) block[c] = trio[c].start_block + 16 * (k + 1) + 15;
      order = '{0, 1, 2};
      order.sort() with (block[item]);
      foreach (order[j]) begin
        int c = order[j];
        int index;
        block_write(trio[c], offsets[k], values[c][k], block[c], index);
        if (index < 0) continue;
        written_chan.push_back(trio[c]);
        written_index.push_back(index);
        written_visible.push_back(visible[k]);
      end
    end
    env.wait_blocks(20);
    check_readback(
        full, '{PageTrack, PageLoop, PageLoopBw, PageFreqLo, PageFreqHi, PageRate, PageCodeRate});
    check_readback(
        decim, '{PageTrack, PageLoop, PageLoopBw, PageFreqLo, PageFreqHi, PageRate, PageCodeRate});
    check_readback(
        pilot, '{PageTrack, PageLoop, PageLoopBw, PageFreqLo, PageFreqHi, PageRate, PageCodeRate});
    finish_mode();
  endtask

  virtual function void after_predict();
    longint last_block = env.fe.block_now() - 1;
    tracking_seen[0] = check_tracking(full);
    tracking_seen[1] = check_tracking(decim);
    tracking_seen[2] = check_tracking(pilot);
    foreach (written_index[k]) begin
      sx_tb_chan ch = written_chan[k];
      int index = written_index[k];
      longint later = next_visit_round(ch, ch.live_block[index]);
      if (!written_visible[k]) continue;
      expected_sensitive++;
      if (moved_write_differs(ch, index, later, last_block)) sensitive++;
      else begin
        sx_tb_log::info($sformatf(
                        "%s page 0x%02h in block %0d: one visit later looks the same",
                        ch.name,
                        ch.live_offset[index],
                        ch.live_block[index]
                        ));
      end
    end
  endfunction

  virtual function bit reached();
    bit ok = written_index.size() == 36 && sensitive == expected_sensitive && second_records > 0 &&
        tracking_seen[0] > 0 && tracking_seen[1] > 0 && tracking_seen[2] > 0;
    sx_tb_log::check("live fields reached", ok, $sformatf(
                     "%0d writes taken, %0d of %0d change what one visit later would show, tracking records %0d, %0d and %0d",
                     written_index.size(),
                     sensitive,
                     expected_sensitive,
                     tracking_seen[0],
                     tracking_seen[1],
                     tracking_seen[2]
                     ));
    return ok;
  endfunction
endclass

// Admission outcomes of CH_ENABLE against the model, with interrupt cause 5
// for each refusal. Client 0 gets a quota of six full-rate channels and
// client 1 of four units, eight decimated channels in four phases and two
// full-rate ones. Over total cannot be reached through the ports, because the
// lock needs the quotas to add up to 376 quarter units or less and the quota
// is checked first. While client 1 rebalances after two disables in one
// phase, and a third disable of the channel picked for the move, its
// enables are busy and COST still holds the freed units, all as the model's
// rebalancer predicts.
class sx_tb_test_mode_admission extends sx_tb_mode_test;
  int statuses[int];
  sx_tb_chan mover;
  int busy_rebalancing;
  int cost_checks;
  sx_tb_chan zero[$];
  sx_tb_chan one[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Cause 5 follows every refused enable and nothing else
  task check_refused_cause(int client, bit want, string what);
    bit [31:0] status;
    env.bus[client].rd(AddrIrqStatus, status);
    sx_tb_log::check("admission interrupt", status[IrqRefused] == want, $sformatf(
                     "client %0d IRQ_STATUS 0x%03h after %s", client, status[9:0], what));
    if (status[IrqRefused]) env.bus[client].wr(AddrIrqStatus, 32'h1 << IrqRefused);
  endtask

  // Enable with the model's outcome
  task scored_enable(sx_tb_chan ch);
    bit [31:0] status;
    bit balancing;
    env.rebalance_sync(env.fe.index_now());
    balancing = env.admission.balancing(1'(ch.client));
    env.enable_channel(ch);
    env.bus[ch.client].rd(AddrAdmitStatus, status);
    if (balancing && status == 32'(AdmitBusy)) busy_rebalancing++;
    if (statuses.exists(int'(status))) statuses[int'(status)]++;
    else statuses[int'(status)] = 1;
    check_refused_cause(ch.client, status != 32'(AdmitAccepted), $sformatf(
                        "enable of %s with status %0d", ch.name, status));
  endtask

  // COST against the model, whose cost holds the units of a rebalance
  task check_cost(int client, int held);
    bit [31:0] cost;
    env.rebalance_sync(env.fe.index_now());
    env.bus[client].rd(AddrCost, cost);
    sx_tb_log::check("quota charged",
                     cost == 32'(env.admission.cost[client]) && env.admission.held[client] == held,
                     $sformatf(
                     "client %0d COST %0d, model %0d with %0d held, expected %0d held",
                     client,
                     cost,
                     env.admission.cost[client],
                     env.admission.held[client],
                     held
                     ));
    cost_checks++;
  endtask

  // A channel paged long before its enable gets a new start block, in the
  // phase a decimated enable will pick
  task restart(sx_tb_chan ch);
    int phase = 0;
    for (int p = 1; p < 4; p++) begin
      if (env.admission.phase_count[ch.client][p] < env.admission.phase_count[ch.client][phase]) begin
        phase = p;
      end
    end
    ch.start_block = env.fe.block_now() + 5;
    while (ch.decim && int'((ch.start_block + 3) % 4) != phase) ch.start_block++;
    env.page_write(ch, PageStart, 32'(ch.start_block), 1'b1);
  endtask

  function sx_tb_chan_spec admit_spec(bit decim);
    return direct_spec(decim, 2, 64'h400_0000, random_freq());
  endfunction

  virtual task run();
    sx_tb_chan ch;
    sx_tb_chan leaving[$];
    sx_tb_chan_spec bad;
    build(SigRandom);
    env.start();
    env.power_on();
    check_ids();

    // Not locked, on both ports
    for (int c = 0; c < 2; c++) begin
      bit [31:0] status;
      int resp;
      admit_e want = env.admission.enable_chan(env.chan_abs(c, 0), '0, '0);
      env.bus[c].write(AddrChEnable, 32'h0, resp);
      env.bus[c].rd(AddrAdmitStatus, status);
      sx_tb_log::check("register read value", resp == RespSlverr && status == 32'(want), $sformatf(
                       "client %0d enable before the lock: response %0d, status %0d, model %0d",
                       c,
                       resp,
                       status,
                       want
                       ));
      env.admit_decisions++;
      if (status == 32'(AdmitNotLocked)) statuses[int'(AdmitNotLocked)] = 1;
      check_refused_cause(c, 1'b1, "an enable before the lock");
    end

    env.lock_partition(64, 24, 16);
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F);
    env.start_readers();

    // Client 0 up to one channel short of its quota, client 1 at its quota
    for (int k = 0; k < 5; k++) begin
      add_channel(0, k, admit_spec(1'b0), ch, 5);
      scored_enable(ch);
      zero.push_back(ch);
    end
    for (int k = 0; k < 10; k++) begin
      add_channel(1, k, admit_spec(k < 8), ch, 5);
      scored_enable(ch);
      one.push_back(ch);
    end
    check_cost(0, 0);
    check_cost(1, 0);

    // Over quota on a full client
    add_channel(1, 10, admit_spec(1'b1), ch, 5);
    scored_enable(ch);
    one.push_back(ch);
    add_channel(1, 11, admit_spec(1'b0), ch, 5);
    one.push_back(ch);

    // Client 0's channels for later: one that fits, one over quota, one refused
    for (int k = 5; k < 7; k++) begin
      add_channel(0, k, admit_spec(1'b0), ch, 5);
      zero.push_back(ch);
    end
    bad = admit_spec(1'b0);
    bad.dump_len = 1000;
    add_channel(0, 7, bad, ch, 5);
    zero.push_back(ch);
    env.wait_blocks(8);

    // Two disables in phase 0 leave client 1's phases two apart
    foreach (one[k]) if (k < 8 && one[k].phase == 0) leaving.push_back(one[k]);
    sx_tb_log::check("bench phases", leaving.size() == 2, $sformatf(
                     "client 1 has %0d decimated channels in phase 0", leaving.size()));
    env.timed_disable(leaving[0]);
    env.timed_disable(leaving[1]);
    sx_tb_log::check("rebalance planned", env.admission.balance[1] == BalanceWait, $sformatf(
                     "client 1 rebalancer in state %s", env.admission.balance[1].name()));

    // The channel chosen for the move leaves before its switch, so the
    // rebalancer drops the move and plans another from the fullest phase
    foreach (one[k]) begin
      if (one[k].abs == env.admission.move[1].chan && one[k].disable_block < 0) mover = one[k];
    end
    sx_tb_log::check("rebalance planned", mover != null, "no channel of client 1 is moving");
    if (mover != null) env.timed_disable(mover);
    sx_tb_log::check("rebalance planned again",
                     env.admission.balance[1] == BalanceWait &&
                     mover != null && env.admission.move[1].chan != mover.abs,
                     $sformatf(
                     "client 1 rebalancer in state %s for channel %0d",
                     env.admission.balance[1].name(),
                     env.admission.move[1].chan
                     ));

    // While the move runs: busy before over quota, both held units in COST,
    // and client 0 going ahead
    scored_enable(one[10]);
    scored_enable(one[11]);
    check_cost(1, 2);
    restart(zero[5]);
    scored_enable(zero[5]);
    scored_enable(zero[6]);
    scored_enable(zero[7]);
    scored_enable(zero[0]);
    env.rebalance_sync(env.fe.index_now());
    sx_tb_log::check("bench rebalance timing", env.admission.balancing(1'b1), $sformatf(
                     "the checks ran to block %0d, after the move", env.fe.block_now()));

    // After the move the retry is scored by the model again
    env.wait_rebalance();
    check_cost(1, 0);
    restart(one[10]);
    scored_enable(one[10]);
    scored_enable(one[11]);
    add_channel(1, 12, admit_spec(1'b1), ch, 5);
    scored_enable(ch);
    one.push_back(ch);
    add_channel(1, 13, admit_spec(1'b1), ch, 5);
    scored_enable(ch);
    one.push_back(ch);
    check_cost(0, 0);
    check_cost(1, 0);

    // Every enabled decimated channel of client 1 in the phase the bench expects
    foreach (one[k]) begin
      bit [31:0] state;
      if (!one[k].decim || !one[k].enabled || one[k].disable_block >= 0) continue;
      env.bus[1].rd(page_addr(one[k].rel, PageState), state);
      sx_tb_log::check(
          "phase after rebalance", state[0] && state[7:6] == 2'(one[k].phase), $sformatf(
          "%s STATE 0x%02h, expected phase %0d", one[k].name, state[7:0], one[k].phase));
    end
    run_ms(0.3);
    finish_mode();
  endtask

  virtual function bit reached();
    bit ok = busy_rebalancing == 2 && cost_checks == 6;
    foreach (statuses[s])
    sx_tb_log::info($sformatf("admission status %0d seen %0d times", s, statuses[s]));
    ok &= statuses.exists(
        int'(AdmitAccepted)
    ) && statuses.exists(
        int'(AdmitOverQuota)
    ) && statuses.exists(
        int'(AdmitBusy)
    ) && statuses.exists(
        int'(AdmitNotLocked)
    ) && statuses.exists(
        int'(AdmitRefused)
    );
    sx_tb_log::check("admission outcomes reached", ok, $sformatf(
                     "%0d busy answers while rebalancing, %0d COST checks, %0d kinds of status",
                     busy_rebalancing,
                     cost_checks,
                     statuses.size()
                     ));
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_mode_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "mode_n_change": begin
      sx_tb_test_mode_n_change test = new(vifs, seed, name);
      return test;
    end
    "mode_reconfig_in_engine": begin
      sx_tb_test_mode_reconfig test = new(vifs, seed, name);
      return test;
    end
    "mode_live_fields": begin
      sx_tb_test_mode_live test = new(vifs, seed, name);
      return test;
    end
    "mode_slew_once": begin
      sx_tb_test_mode_slew test = new(vifs, seed, name);
      return test;
    end
    "mode_admission": begin
      sx_tb_test_mode_admission test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
