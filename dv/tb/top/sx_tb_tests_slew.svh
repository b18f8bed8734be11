// Slew and tick-latch count tests: period ends and epoch boundaries that a
// slew or the decimated tick correction crosses

// One planned slew, written in the first block whose start puts the replica
// inside a window of its code position
class sx_tb_slew_plan;
  sx_tb_chan ch;
  bit [31:0] value;
  longint modulus;
  longint window_lo;
  longint window_hi;
  longint block = -1;

  function bit holds(longint pos);
    longint place = mod_pos(pos, modulus);
    return place >= window_lo && place < window_hi;
  endfunction
endclass

// Counts of a full-rate channel without gaps, worked out from its page
// words and slews alone. The epoch count and secondary index follow the
// unwrapped code position, slews included, and only the skipped count
// depends on the path. The dump of an epoch comes where the replica runs
// across its end.
class sx_tb_count_walk;
  localparam longint Two32 = 64'h1_0000_0000;

  longint len;
  longint dlen;
  longint slen;
  longint rate;
  longint start;
  longint first_pos;
  longint first_sec;
  longint slew_block[$];
  longint slew_value[$];

  longint epoch[$];
  longint skipped[$];
  bit invalid[$];
  longint closed_block[$];

  function new(sx_tb_chan ch);
    cfg_t cfg = ch.mirror.cfg;
    len = longint'(cfg.prim_len_m1) + 1;
    dlen = longint'(cfg.dump_len_m1) + 1;
    slen = longint'(cfg.sec_len_m1) + 1;
    rate = longint'(ch.mirror.ctl.code_rate);
    start = longint'(cfg.start_block);
    first_pos = longint'(cfg.init_chip) * Two32 + longint'(cfg.init_frac);
    first_sec = longint'(cfg.init_sec);
    foreach (ch.live_offset[k]) begin
      if (ch.live_offset[k] != PageSlew) continue;
      slew_block.push_back(ch.live_block[k]);
      slew_value.push_back(longint'($signed(ch.live_data[k])) * 65536);
    end
  endfunction

  // Position at the first sample of block b, after a slew applied there
  function longint position(longint b);
    longint pos = first_pos + (b - start) * BlockSamples * rate;
    foreach (slew_block[k]) if (slew_block[k] <= b) pos += slew_value[k];
    return pos;
  endfunction

  function longint epoch_at(longint pos);
    return floor_div(pos, dlen * Two32) - floor_div(first_pos, dlen * Two32);
  endfunction

  function longint sec_at(longint pos);
    return mod_pos(first_sec + floor_div(pos, len * Two32), slen);
  endfunction

  // Dumps of the visits of blocks start to last
  function void walk(longint last);
    longint pos = first_pos;
    longint pending = 0;
    bit dirty = (first_pos % (dlen * Two32)) != 0;
    epoch.delete();
    skipped.delete();
    invalid.delete();
    closed_block.delete();
    for (longint b = start; b <= last; b++) begin
      longint next;
      foreach (slew_block[k]) begin
        if (slew_block[k] != b) continue;
        next = pos + slew_value[k];
        if (epoch_at(next) > epoch_at(pos)) pending += epoch_at(next) - epoch_at(pos);
        dirty = 1'b1;
        pos   = next;
      end
      next = pos + BlockSamples * rate;
      if (epoch_at(next) > epoch_at(pos)) begin
        epoch.push_back(epoch_at(pos));
        skipped.push_back(pending);
        invalid.push_back(dirty);
        closed_block.push_back(b);
        pending = 0;
        dirty   = 1'b0;
      end
      pos = next;
    end
  endfunction

  // Dumps closed by the visits before block b
  function int dumps_before(longint b);
    int count = 0;
    foreach (closed_block[k]) if (closed_block[k] < b) count++;
    return count;
  endfunction
endclass

// Slews on three full-rate BPSK pilot channels of client 0 that follow one
// clean satellite at 1/32.5 chip per raw sample, with a 64-chip primary and
// the 8-chip secondary code 0x5A. Channel 0 starts 8.5 chips behind the
// satellite and slews +8.5 chips across a period end, and channel 1 starts
// 8.5 chips ahead and slews back across a period start. Either way the
// replica then lines up with the satellite only if the secondary index
// stepped with the slew, so the prompt of every valid dump after it keeps
// one sign. Channel 2 follows the satellite with 32-chip epochs, two to a
// coherent interval with an interval offset, and slews across the epoch
// boundary inside a period forwards and back and then across two boundaries
// forwards and back. Every dump and one tick are compared with the model,
// and the dump and tick counts also with a walk of the rules.
class sx_tb_test_slew_period extends sx_tb_test;
  localparam longint Two32 = 64'h1_0000_0000;
  localparam longint SlewRate = 132152840;
  localparam bit [7:0] SecondaryCode = 8'h5A;
  // A quarter of 7 x 4 x 2,080, the prompt of an aligned replica
  localparam int PromptLeast = 14560;

  sx_tb_tick_driver ticks;
  sx_sat sat;
  sx_tb_chan chans[$];
  sx_tb_slew_plan plans[$];
  int slews_taken;
  int signs_checked;
  int counts_checked;
  int ticks_checked;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_chan_spec pilot_spec(int dump_len, longint chips, int coh_k);
    sx_tb_chan_spec s = spec(1'b0, 1'b0, 64, dump_len, 3, 0.0, 0.0);
    s.pilot = 1'b1;
    s.sec_len = 8;
    s.direct = 1'b1;
    s.add_satellite = 1'b0;
    s.code_rate = SlewRate;
    s.init_chip = chips >>> 32;
    s.init_frac = chips & 64'hFFFF_FFFF;
    s.coh_k = coh_k;
    return s;
  endfunction

  function void plan(sx_tb_chan ch, longint value_q16, real lo, real hi, real modulus);
    sx_tb_slew_plan p = new();
    p.ch = ch;
    p.value = 32'(value_q16);
    p.modulus = longint'(modulus) * Two32;
    p.window_lo = longint'(lo * 4294967296.0);
    p.window_hi = longint'(hi * 4294967296.0);
    plans.push_back(p);
  endfunction

  virtual task run();
    sx_tb_chan_spec specs[3];
    sx_sat code_sat = new();
    longint start_block;
    longint cycle;
    longint tick_start = -1;
    longint last_block;
    longint last_slew;
    longint end_block;
    // Satellite at chip 20.25 of period 3 at the first sample of the start block
    longint sat_pos = 3 * 64 * Two32 + 20 * Two32 + Two32 / 4;
    longint init_pos[3];
    longint init_sec[3];

    build(SigClean);
    sx_tb_log::max_printed = 400;
    sat = new();
    sat.random_codes(env.rng, 64, 8);
    foreach (sat.sec[j]) sat.sec[j] = SecondaryCode[j];
    sat.chip_rate  = SampleRate / 32.5;
    sat.carr_phase = 0.0;
    env.sig.add_sat(sat);
    code_sat.code = sat.code;
    code_sat.sec = sat.sec;
    code_sat.data_code = new[64];
    foreach (code_sat.data_code[j]) code_sat.data_code[j] = env.rng.flip();
    boot();
    ticks = new(env, vifs.ctl);

    // Replicas 8.5 chips behind, 8.5 chips ahead and on the satellite
    init_pos[0] = sat_pos - 8 * Two32 - Two32 / 2;
    init_pos[1] = sat_pos + 8 * Two32 + Two32 / 2;
    init_pos[2] = sat_pos;
    specs[0] = pilot_spec(64, mod_pos(init_pos[0], 64 * Two32), 1);
    specs[1] = pilot_spec(64, mod_pos(init_pos[1], 64 * Two32), 1);
    specs[2] = pilot_spec(32, mod_pos(init_pos[2], 64 * Two32), 2);
    for (int k = 0; k < 3; k++) init_sec[k] = mod_pos(floor_div(init_pos[k], 64 * Two32), 8);
    for (int k = 0; k < 3; k++) begin
      sx_tb_chan ch;
      env.program_channel(0, k, specs[k], code_sat, ch, 8);
      if (k == 0) start_block = ch.start_block;
      if (ch.start_block != start_block) begin
        env.page_write(ch, PageStart, 32'(start_block), 1'b1);
        ch.start_block = start_block;
      end
      env.page_write(ch, PageInitCode, 32'(specs[k].init_chip) | 32'(init_sec[k] << 16), 1'b1);
      chans.push_back(ch);
    end
    env.page_write(chans[2], PageTrack, 32'h0000_0313, 1'b1);
    sx_tb_log::check("bench channel words",
                     chans[0].setup_data[1] == 32'h003F_0000 &&
                     chans[0].setup_data[2] == 32'h2 && chans[0].setup_data[3] == 32'h0007_0004 &&
                     chans[0].setup_data[4] == 32'd63 && chans[0].setup_data[9] == 32'h10B &&
                     chans[0].setup_data[13] == 32'(SlewRate) && init_sec[0] == 3,
                     "channel 0 page differs from the case");

    // The satellite's sample index base is known now, and its samples of
    // the start block are not made yet
    cycle = start_block * BlockSamples - env.fe.segments[$].base + env.fe.segments[$].first_cycle;
    sat.code_phase = real'(sat_pos) / 4294967296.0 - real'(cycle) / 32.5;
    sx_tb_log::check("bench satellite set in time", env.fe.index_now() < start_block * BlockSamples,
                     "start block reached before the satellite was placed");
    foreach (chans[k]) env.enable_channel(chans[k]);

    plan(chans[0], 32'h0008_8000, 55.5, 64.0, 64.0);
    plan(chans[1], 32'hFFF7_8000, 0.0, 8.5, 64.0);
    plan(chans[2], 32'h0008_4000, 24.0, 32.0, 64.0);
    plan(chans[2], 32'hFFF7_C000, 32.0, 40.0, 64.0);
    plan(chans[2], 32'h0028_4000, 24.0, 32.0, 64.0);
    plan(chans[2], 32'hFFD7_C000, 0.0, 8.0, 64.0);

    // Each slew in a block of its own, and a channel's slews at least six
    // blocks apart so that a dump lies between them
    last_block = start_block + 1;
    foreach (plans[k]) begin
      sx_tb_slew_plan p = plans[k];
      sx_tb_count_walk walk = new(p.ch);
      longint b = last_block + 1;
      if (b <= env.fe.block_now()) b = env.fe.block_now() + 1;
      foreach (walk.slew_block[j]) if (b < walk.slew_block[j] + 6) b = walk.slew_block[j] + 6;
      while (!p.holds(walk.position(b))) b++;
      env.fe.wait_index(b * BlockSamples);
      env.timed_write(p.ch, PageSlew, p.value);
      if (p.ch.live_block.size() == 0 || p.ch.live_block[$] != b) begin
        sx_tb_log::error($sformatf("bench: %s slew missed block %0d", p.ch.name, b));
        continue;
      end
      p.block = b;
      last_block = b;
      slews_taken++;
      sx_tb_log::info($sformatf(
                      "%s slew 0x%08h in block %0d at chip %0.4f",
                      p.ch.name,
                      p.value,
                      b,
                      real'(mod_pos(
                          walk.position(b), 64 * Two32
                      )) / 4294967296.0
                      ));

      // One tick after the slew across two boundaries
      if (k == 4) begin
        tick_start = (b + 3) * BlockSamples + 4 * longint'(env.rng.below(64));
        ticks.start(0, tick_start, TickPeriodMin);
      end
    end

    // Six valid dumps of channels 0 and 1 after their slews, 2,080 samples each
    last_slew = plans[0].block > plans[1].block ? plans[0].block : plans[1].block;
    end_block = last_slew + 62;
    if (end_block < last_block + 16) end_block = last_block + 16;
    if (tick_start >= 0 && end_block < tick_start / BlockSamples + 8) begin
      end_block = tick_start / BlockSamples + 8;
    end
    env.fe.wait_index(end_block * BlockSamples);
    env.finish();

    // The model's dumps and latches first, so the expectation itself is
    // checked against the rules, then the records
    foreach (chans[c]) begin
      sx_tb_record predicted[$];
      model_dumps(chans[c], predicted);
      check_counts(chans[c], predicted, "model");
      check_counts(chans[c], chans[c].observed, "record");
    end
    for (int c = 0; c < 2; c++) begin
      sx_tb_record predicted[$];
      model_dumps(chans[c], predicted);
      check_signs(chans[c], plans[c].block, predicted, "model");
      check_signs(chans[c], plans[c].block, chans[c].observed, "record");
    end
    check_tick();
  endtask

  // Records of the model's dumps, as the channel would write them
  function void model_dumps(sx_tb_chan ch, output sx_tb_record predicted[$]);
    predicted.delete();
    foreach (ch.expected[k]) begin
      sx_tb_record rec = new();
      rec.data = ch.expected[k].raw_record(1'b0, 1'b0, chan_t'(ch.rel));
      predicted.push_back(rec);
    end
  endfunction

  // Epoch count, skipped count and invalid flag of every dump from the walk
  function void check_counts(sx_tb_chan ch, sx_tb_record dumps[$], string source);
    sx_tb_count_walk walk = new(ch);
    bit ok = 1'b1;
    walk.walk(env.fe.block_now() - 1);
    foreach (dumps[k]) begin
      sx_tb_record rec = dumps[k];
      bit same;
      if (k >= walk.epoch.size()) begin
        sx_tb_log::check(
            "slew dump counts", 1'b0, $sformatf(
            "%s %s dump %0d beyond the %0d of the walk", source, ch.name, k, walk.epoch.size()));
        ok = 1'b0;
        break;
      end
      same = rec.epoch() == (walk.epoch[k] & 64'hFFFF_FFFF) && rec.skipped() == walk.skipped[k] &&
          rec.invalid() == walk.invalid[k];
      sx_tb_log::check("slew dump counts", same, $sformatf(
                       "%s %s dump %0d (round %0d): epoch %0d skipped %0d invalid %0d, rule gives epoch %0d skipped %0d invalid %0d",
                       source,
                       ch.name,
                       k,
                       walk.closed_block[k],
                       rec.epoch(),
                       rec.skipped(),
                       rec.invalid(),
                       walk.epoch[k],
                       walk.skipped[k],
                       walk.invalid[k]
                       ));
      ok &= same;
    end
    if (ok && dumps.size() >= walk.dumps_before(env.fe.block_now() - 8)) counts_checked++;
  endfunction

  // The prompt I of the valid dumps after a slew keeps one sign and stays
  // above a quarter of the full correlation of an aligned replica
  function void check_signs(sx_tb_chan ch, longint slew_block, sx_tb_record dumps[$],
                            string source);
    sx_tb_count_walk walk = new(ch);
    int first;
    int valid = 0;
    int sign = 0;
    bit ok = 1'b1;
    string values = "";
    walk.walk(env.fe.block_now() - 1);
    first = walk.dumps_before(slew_block);
    sx_tb_log::check("slew dump invalid", first < dumps.size() && dumps[first].invalid(), $sformatf(
                     "%s %s: dump %0d after the slew in round %0d is missing or valid",
                     source,
                     ch.name,
                     first,
                     slew_block
                     ));
    for (int k = first + 1; k < dumps.size() && valid < 6; k++) begin
      sx_tb_record rec = dumps[k];
      int prompt = $signed(rec.data[80+48*rec.taps()+:24]);
      if (rec.invalid()) continue;
      valid++;
      values = {values, $sformatf(" %0d", prompt)};
      if (prompt < PromptLeast && prompt > -PromptLeast) ok = 1'b0;
      if (sign == 0) sign = prompt < 0 ? -1 : 1;
      else if ((prompt < 0) != (sign < 0)) ok = 1'b0;
    end
    sx_tb_log::check("prompt sign after a slew", ok && valid == 6, $sformatf(
                     "%s %s: prompt I of %0d valid dumps after the slew in round %0d:%s",
                     source,
                     ch.name,
                     valid,
                     slew_block,
                     values
                     ));
    sx_tb_log::info($sformatf("%s %s prompt I after the slew:%s", source, ch.name, values));
    if (valid == 6) signs_checked++;
  endfunction

  // Chip, fraction, secondary index and epoch count at a tick from the walk
  function bit tick_ok(sx_tb_chan ch, bit [RecordW-1:0] data, string source);
    sx_tb_count_walk walk = new(ch);
    longint index = longint'(data[103:64]);
    longint block = index / BlockSamples;
    longint pos = walk.position(block) + (index - block * BlockSamples) * walk.rate;
    longint chip = mod_pos(floor_div(pos, Two32), walk.len);
    longint epoch = walk.epoch_at(pos) & 64'hFFFF_FFFF;
    bit ok = longint'(data[141:128]) == chip && longint'(data[191:160]) == (pos & 64'hFFFF_FFFF) &&
        longint'(data[203:192]) == walk.sec_at(
        pos
    ) && longint'(data[255:224]) == epoch;
    sx_tb_log::check("tick after slews", ok, $sformatf(
                     "%s %s: %s, rule gives chip %0d frac 0x%08h sec %0d epoch %0d",
                     source,
                     ch.name,
                     sx_tb_record::describe_tick(
                         data
                     ),
                     chip,
                     pos & 64'hFFFF_FFFF,
                     walk.sec_at(
                         pos
                     ),
                     epoch
                     ));
    return ok;
  endfunction

  function void check_tick();
    foreach (chans[c]) begin
      sx_tb_chan ch = chans[c];
      foreach (ch.tick_result[number]) begin
        tick_latch_t latch = ch.tick_result[number].tick;
        void'(tick_ok(
            ch,
            sx_ref_tick::record(
                latch, ch.gen, chan_t'(ch.rel), number, env.tick_plan[0].index(number), 1'b0
            ),
            "model"
        ));
      end
    end
    foreach (env.ring[0].records[r]) begin
      sx_tb_record rec = env.ring[0].records[r];
      if (rec.kind() != RecTick || rec.invalid()) continue;
      void'(tick_ok(chans[rec.chan()], rec.data, "record"));
      ticks_checked++;
    end
  endfunction

  virtual function bit reached();
    bit ok = slews_taken == 6 && signs_checked == 4 && counts_checked == 6 && ticks_checked == 3;
    sx_tb_log::check("slew cases reached", ok, $sformatf(
                     "%0d slews, %0d sign checks, %0d channels counted, %0d tick records",
                     slews_taken,
                     signs_checked,
                     counts_checked,
                     ticks_checked
                     ));
    return ok;
  endfunction
endclass

// Decimated ticks latched where the decimated sample reaches a boundary
// exactly. Each client has a decimated and a full-rate channel on one clean
// satellite at 1/128 chip per raw sample, with a 64-chip primary, 32-chip
// epochs and a 5-chip secondary code. The decimated channels start at chip
// 40 with secondary index 2, and the full-rate ones 1.5 raw samples
// earlier in code, so both follow the satellite. Client 0 ticks where the
// decimated sample reaches chip 64, a period start, and client 1 where it
// reaches chip 96, an epoch boundary inside a period. The 3/8-step
// correction takes the decimated latch back across the boundary, so its
// secondary index and epoch count are those before it, as the full-rate
// channel latches them.
class sx_tb_test_tick_wrap extends sx_tb_test;
  localparam longint Two32 = 64'h1_0000_0000;
  localparam longint WrapRate = 64'h200_0000;

  sx_tb_tick_driver ticks;
  sx_sat sat;
  sx_tb_chan decim[2];
  sx_tb_chan full[2];
  int ticks_checked;
  int pairs_checked;
  int literal_checked;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_chan_spec wrap_spec(bit is_decim, longint chips);
    sx_tb_chan_spec s = spec(1'b0, is_decim, 64, 32, 3, 0.0, 0.0);
    s.sec_len = 5;
    s.direct = 1'b1;
    s.add_satellite = 1'b0;
    s.align_group = is_decim;
    s.code_rate = WrapRate;
    s.init_chip = chips >>> 32;
    s.init_frac = chips & 64'hFFFF_FFFF;
    return s;
  endfunction

  function int free_phase(int client);
    int phase = 0;
    for (int p = 1; p < 4; p++) begin
      if (env.admission.phase_count[client][p] < env.admission.phase_count[client][phase]) begin
        phase = p;
      end
    end
    return phase;
  endfunction

  virtual task run();
    longint start_block;
    longint cycle;
    // The full-rate replica sits 3/256 chip behind the decimated one
    longint decim_pos = 40 * Two32;
    longint full_pos = decim_pos - (3 * WrapRate) / 2;

    build(SigClean);
    sat = new();
    sat.random_codes(env.rng, 64, 5);
    sat.chip_rate  = SampleRate / 128.0;
    sat.carr_phase = 0.0;
    env.sig.add_sat(sat);
    boot();
    ticks = new(env, vifs.ctl);

    for (int c = 0; c < 2; c++) begin
      int phase = free_phase(c);
      env.program_channel(c, 0, wrap_spec(1'b1, decim_pos), sat, decim[c], 8, phase);
      if (c == 0) start_block = decim[0].start_block;
      sx_tb_log::check("bench start block", int'((start_block + 3) % 4) == phase, $sformatf(
                       "client %0d decimated phase %0d, start block %0d", c, phase, start_block));
      env.page_write(decim[c], PageStart, 32'(start_block), 1'b1);
      decim[c].start_block = start_block;
      env.program_channel(c, 1, wrap_spec(1'b0, full_pos), sat, full[c], 8);
      env.page_write(full[c], PageStart, 32'(start_block), 1'b1);
      full[c].start_block = start_block;
      env.page_write(decim[c], PageInitCode, 32'd40 | (32'd2 << 16), 1'b1);
      env.page_write(full[c], PageInitCode, 32'(full_pos >>> 32) | (32'd2 << 16), 1'b1);
    end

    // Satellite at the full-rate replica's position, in period 2, at the
    // first sample of the start block
    cycle = start_block * BlockSamples - env.fe.segments[$].base + env.fe.segments[$].first_cycle;
    sat.code_phase = real'(2 * 64 * Two32 + full_pos) / 4294967296.0 - real'(cycle) / 128.0;
    sx_tb_log::check("bench satellite set in time", env.fe.index_now() < start_block * BlockSamples,
                     "start block reached before the satellite was placed");
    for (int c = 0; c < 2; c++) begin
      env.enable_channel(decim[c]);
      env.enable_channel(full[c]);
    end
    for (int c = 0; c < 2; c++) begin
      ticks.start(c, start_block * BlockSamples + (c == 0 ? 3072 : 7168), TickPeriodMin);
    end
    env.fe.wait_index((start_block + 40) * BlockSamples);
    env.finish();
    check_ticks();
  endtask

  // Latch of a channel without gaps or slews at a tick, from its page words
  function void expected(sx_tb_chan ch, longint index, output longint chip, output longint frac,
                         output longint sec, output longint epoch);
    cfg_t   cfg = ch.mirror.cfg;
    longint m = cfg.decim ? 4 : 1;
    longint cs = longint'(ch.mirror.ctl.code_rate) * m;
    longint n = (index - longint'(cfg.start_block) * BlockSamples) / m;
    longint pos = longint'(cfg.init_chip) * Two32 + longint'(cfg.init_frac) + n * cs;
    if (cfg.decim) pos -= floor_div(3 * cs, 8);
    chip  = mod_pos(floor_div(pos, Two32), 64);
    frac  = pos & 64'hFFFF_FFFF;
    sec   = mod_pos(longint'(cfg.init_sec) + floor_div(pos, 64 * Two32), 5);
    epoch = floor_div(pos, 32 * Two32) - floor_div(longint'(cfg.init_chip), 32);
  endfunction

  function bit latch_ok(sx_tb_chan ch, bit [RecordW-1:0] data, string source);
    longint chip;
    longint frac;
    longint sec;
    longint epoch;
    bit ok;
    expected(ch, longint'(data[103:64]), chip, frac, sec, epoch);
    ok = longint'(data[141:128]) == chip && longint'(data[191:160]) == frac &&
        longint'(data[203:192]) == sec && longint'(data[255:224]) == epoch;
    sx_tb_log::check("tick on a boundary", ok, $sformatf(
                     "%s %s: %s, rule gives chip %0d frac %0d sec %0d epoch %0d",
                     source,
                     ch.name,
                     sx_tb_record::describe_tick(
                         data
                     ),
                     chip,
                     frac,
                     sec,
                     epoch
                     ));
    return ok;
  endfunction

  function void check_ticks();
    for (int c = 0; c < 2; c++) begin
      sx_tb_record got[2][longint];
      foreach (env.ring[c].records[r]) begin
        sx_tb_record rec = env.ring[c].records[r];
        if (rec.kind() == RecTick && rec.chan() < 2 && !rec.invalid()) begin
          got[rec.chan()][rec.tick_number()] = rec;
        end
      end
      for (int k = 0; k < 2; k++) begin
        sx_tb_chan ch = k == 0 ? decim[c] : full[c];
        foreach (ch.tick_result[number]) begin
          tick_latch_t latch = ch.tick_result[number].tick;
          void'(latch_ok(
              ch,
              sx_ref_tick::record(
                  latch, ch.gen, chan_t'(ch.rel), number, env.tick_plan[c].index(number), 1'b0
              ),
              "model"
          ));
        end
        foreach (got[k][number]) begin
          void'(latch_ok(ch, got[k][number].data, "record"));
          ticks_checked++;
        end
      end

      // Both channels name the same chip, fraction, index and count
      foreach (got[0][number]) begin
        bit same;
        if (!got[1].exists(number)) continue;
        same = got[0][number].data[255:128] == got[1][number].data[255:128];
        sx_tb_log::check("tick full rate and decimated agree", same, $sformatf(
                         "client %0d tick %0d\n    decimated %s\n    full rate %s",
                         c,
                         number,
                         got[0][number].describe(),
                         got[1][number].describe()
                         ));
        pairs_checked++;
      end
    end

    // The case as stated: chip 63, fraction 4,244,635,648, index 2, count 0
    // at the period start, and chip 31, index 3, count 1 at chip 96
    begin
      longint chip;
      longint frac;
      longint sec;
      longint epoch;
      expected(decim[0], env.tick_plan[0].index(0), chip, frac, sec, epoch);
      sx_tb_log::check(
          "bench tick case", chip == 63 && frac == 64'd4244635648 && sec == 2 && epoch == 0,
          $sformatf("client 0 tick 0: chip %0d frac %0d sec %0d epoch %0d", chip, frac, sec, epoch
          ));
      expected(decim[1], env.tick_plan[1].index(0), chip, frac, sec, epoch);
      sx_tb_log::check(
          "bench tick case", chip == 31 && frac == 64'd4244635648 && sec == 3 && epoch == 1,
          $sformatf("client 1 tick 0: chip %0d frac %0d sec %0d epoch %0d", chip, frac, sec, epoch
          ));
      literal_checked = 2;
    end
  endfunction

  virtual function bit reached();
    bit ok = ticks_checked >= 4 && pairs_checked >= 2 && literal_checked == 2;
    ok &= env.tick_plan[0].first_number == 0 && env.tick_plan[1].first_number == 0;
    sx_tb_log::check("tick cases reached", ok, $sformatf(
                     "%0d tick records checked, %0d pairs", ticks_checked, pairs_checked));
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_slew_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_slew_period": begin
      sx_tb_test_slew_period test = new(vifs, seed, name);
      return test;
    end
    "sys_tick_wrap": begin
      sx_tb_test_tick_wrap test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
