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

// One channel that slews back once, and what the rules give for it: the
// epoch counts of its dumps in runs (the first dump of each run is invalid)
// and the first epoch and freq_valid of its intervals in order
class sx_tb_back_slew;
  sx_tb_chan ch;
  string label;
  int dump_len;
  int coh_k;
  bit [31:0] value;
  longint epoch;
  real lo;
  real hi;
  longint block = -1;
  longint run_first[$];
  longint run_last[$];
  longint interval_epoch[$];
  bit freq_valid[$];
  longint end_block = -1;
  bit checked;

  function new(string label, int dump_len, int coh_k, bit [31:0] value, longint epoch, real lo,
               real hi);
    this.label = label;
    this.dump_len = dump_len;
    this.coh_k = coh_k;
    this.value = value;
    this.epoch = epoch;
    this.lo = lo;
    this.hi = hi;
  endfunction

  function void run(longint first, longint last);
    run_first.push_back(first);
    run_last.push_back(last);
  endfunction

  function void intervals(longint first[$], bit valid[$]);
    interval_epoch = first;
    freq_valid = valid;
  endfunction
endclass

// Backward slews on full-rate BPSK pilots of client 0 that follow one clean
// satellite at 1/32.5 chip per raw sample, with a 64-chip primary and no
// secondary code. The replica carrier is 0.04 cycle per 4,160 samples behind
// the satellite's, so the prompt turns by 0.04 cycle per interval of 128
// chips. Each slew is a whole number of periods, which leaves the
// correlation as it was, and it reruns epochs. Every interval with
// freq_valid set must show one interval's turn, and an interval that does
// not directly follow its channel's previous one must have it clear, even
// when it starts K epochs after that one by count. The records are also
// compared bit for bit with the model's intake and discriminator.
class sx_tb_test_slew_back extends sx_tb_mode_test;
  localparam longint Two32 = 64'h1_0000_0000;
  localparam longint SlewRate = 132152840;
  localparam real ReplicaFreq = 0.0731;
  localparam real IntervalTurn = 0.04;
  localparam real IntervalSamples = 4160.0;
  localparam real StartCarrier = 0.3;
  // The 4-bit signal and the 32-entry carrier table bend each prompt's
  // phase by up to about 1e-4 cycle, and the CORDIC adds 3 LSB. An interval
  // measured across a rerun epoch would show 0.02 cycle or more on top.
  localparam real TurnTolerance = 0.001;

  sx_sat sat;
  sx_tb_back_slew cases[$];
  longint carr_word;
  real turn;
  real worst_turn;
  int slews_taken;
  int turns_checked;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Main case: one epoch back during epoch 8, between the intervals of 6
  // and 8, so the rerun epoch 7 opens nothing
  function void main_cases();
    sx_tb_back_slew c = new("one epoch back", 64, 2, 32'hFFC0_0000, 8, 8.0, 40.0);
    c.run(0, 7);
    c.run(7, 15);
    c.intervals('{0, 2, 4, 6, 8, 10, 12, 14}, '{0, 0, 1, 1, 0, 1, 1, 1});
    cases.push_back(c);
  endfunction

  // Two epochs back during epoch 9 drop the open interval of 8; two epochs
  // of 32 chips back between intervals of K = 4 rerun 14 and 15, which
  // open nothing; three epochs back with K = 2 rerun a whole interval,
  // which starts no K epochs after the last one and is followed directly
  function void epoch_cases();
    sx_tb_back_slew c;
    c = new("back across an open interval", 64, 2, 32'hFF80_0000, 9, 8.0, 40.0);
    c.run(0, 8);
    c.run(7, 15);
    c.intervals('{0, 2, 4, 6, 8, 10, 12, 14}, '{0, 0, 1, 1, 0, 1, 1, 1});
    cases.push_back(c);
    c = new("two epochs back with K = 4", 32, 4, 32'hFFC0_0000, 16, 1.0, 28.0);
    c.run(0, 15);
    c.run(14, 27);
    c.intervals('{0, 4, 8, 12, 16, 20, 24}, '{0, 0, 1, 1, 0, 1, 1});
    cases.push_back(c);
    c = new("three epochs back", 64, 2, 32'hFF40_0000, 8, 8.0, 40.0);
    c.run(0, 7);
    c.run(5, 13);
    c.intervals('{0, 2, 4, 6, 6, 8, 10, 12}, '{0, 0, 1, 1, 0, 1, 1, 1});
    cases.push_back(c);
  endfunction

  function sx_tb_chan_spec back_spec(sx_tb_back_slew c, longint chips);
    sx_tb_chan_spec s = spec(1'b0, 1'b0, 64, c.dump_len, 3, 0.0, 0.0);
    s.pilot = 1'b1;
    s.direct = 1'b1;
    s.add_satellite = 1'b0;
    s.code_rate = SlewRate;
    s.init_chip = chips >>> 32;
    s.init_frac = chips & 64'hFFFF_FFFF;
    s.coh_k = c.coh_k;
    s.carr_freq = carr_word;
    s.carr_rate = 0;
    return s;
  endfunction

  virtual task run();
    sx_sat code_sat = new();
    longint start_block;
    longint cycle;
    longint end_block = 0;
    // Satellite at chip 20.25 at the first sample of the start block
    longint sat_pos = 20 * Two32 + Two32 / 4;
    real sat_freq = ReplicaFreq + IntervalTurn / IntervalSamples;

    if (name == "sys_slew_back_freq") main_cases();
    else epoch_cases();
    build(SigClean);
    sx_tb_log::max_printed = 400;
    carr_word = longint'($floor(ReplicaFreq * 281474976710656.0 + 0.5));

    // The replica's phase step is the word's bits 47 to 16
    turn = IntervalTurn + (ReplicaFreq - real'(carr_word >>> 16) / 4294967296.0) * IntervalSamples;

    // The code Doppler of the carrier is taken out of the chip rate, so the
    // code runs at exactly 1/32.5 chip per sample
    sat = new();
    sat.random_codes(env.rng, 64, 0);
    sat.amplitude = 3.0;
    sat.doppler   = sat_freq * SampleRate;
    sat.chip_rate = SampleRate / 32.5 / (1.0 + sat.doppler / CarrierL1);
    env.sig.add_sat(sat);
    code_sat.code = sat.code;
    code_sat.data_code = new[64];
    foreach (code_sat.data_code[j]) code_sat.data_code[j] = env.rng.flip();
    boot();

    foreach (cases[k]) begin
      sx_tb_back_slew c = cases[k];
      env.program_channel(0, k, back_spec(c, sat_pos), code_sat, c.ch, 8);
      if (k == 0) start_block = c.ch.start_block;
      if (c.ch.start_block != start_block) begin
        env.page_write(c.ch, PageStart, 32'(start_block), 1'b1);
        c.ch.start_block = start_block;
      end
      env.page_write(c.ch, PageInitCarr, 32'(longint'($floor(StartCarrier * 4294967296.0))), 1'b1);
      env.page_write(c.ch, PageLoop, 32'h0000_0008, 1'b1);
    end
    begin
      bit [7:0] offsets[$] = '{
          PageMode,
          PagePrim,
          PageData,
          PageSec,
          PageDump,
          PageTrack,
          PageLoop,
          PageFreqLo,
          PageFreqHi,
          PageRate,
          PageCodeRate,
          PageInitCode,
          PageInitFrac
      };
      bit [31:0] words[$] = '{
          32'h2,
          32'h003F_0000,
          32'h2,
          32'h4,
          32'(cases[0].dump_len - 1),
          32'h103 | 32'(cases[0].coh_k << 3),
          32'h8,
          carr_word[31:0],
          32'(carr_word[47:32]),
          32'h0,
          32'(SlewRate),
          32'd20,
          32'h4000_0000
      };
      bit same = 1'b1;
      foreach (offsets[k]) same &= last_written(cases[0].ch, offsets[k]) == words[k];
      sx_tb_log::check("bench channel words", same, "channel 0 page differs from the case");
    end

    // Code and carrier of the satellite at the start block, whose samples
    // are not made yet
    cycle = start_block * BlockSamples - env.fe.segments[$].base + env.fe.segments[$].first_cycle;
    sat.code_phase = real'(sat_pos) / 4294967296.0 - real'(cycle) / 32.5;
    sat.carr_phase = StartCarrier - sat_freq * real'(cycle);
    sat.carr_phase -= $floor(sat.carr_phase);
    sx_tb_log::check("bench satellite set in time", env.fe.index_now() < start_block * BlockSamples,
                     "start block reached before the satellite was placed");
    foreach (cases[k]) env.enable_channel(cases[k].ch);

    // Each slew in a block of its own, the first free block whose start
    // puts the replica inside the window of its epoch
    foreach (cases[k]) cases[k].block = plan_block(cases[k], start_block + 1);
    forever begin
      sx_tb_back_slew  c = null;
      sx_tb_count_walk walk;
      foreach (cases[k]) begin
        if (cases[k].block < 0 || cases[k].end_block >= 0) continue;
        if (c == null || cases[k].block < c.block) c = cases[k];
      end
      if (c == null) break;
      env.fe.wait_index(c.block * BlockSamples);
      env.timed_write(c.ch, PageSlew, c.value);
      if (c.ch.live_block.size() == 0 || c.ch.live_block[$] != c.block) begin
        sx_tb_log::error($sformatf("bench: %s slew missed block %0d", c.ch.name, c.block));
        c.block = -1;
        continue;
      end
      slews_taken++;

      // Until the replica has run past the last epoch of the case
      walk = new(c.ch);
      c.end_block = c.block;
      while (walk.epoch_at(walk.position(c.end_block)) <= c.run_last[$]) c.end_block++;
      if (c.end_block > end_block) end_block = c.end_block;
    end

    env.fe.wait_index((end_block + 1) * BlockSamples);
    env.finish();
    foreach (cases[k]) begin
      void'(check_tracking(cases[k].ch));
      check_case(cases[k]);
    end
  endtask

  // First block from the given one, and free of other slews, whose start
  // holds the replica inside the case's window, or -1 once it has passed
  function longint plan_block(sx_tb_back_slew c, longint from);
    sx_tb_count_walk walk = new(c.ch);
    longint epoch_len = longint'(c.dump_len) * Two32;
    for (longint b = from;; b++) begin
      longint pos = walk.position(b);
      real place = real'(mod_pos(pos, epoch_len)) / 4294967296.0;
      bit taken = 1'b0;
      foreach (cases[k]) taken |= cases[k] != c && cases[k].block == b;
      if (walk.epoch_at(pos) > c.epoch) begin
        sx_tb_log::error($sformatf("bench: no free block for the slew of %s", c.ch.name));
        return -1;
      end
      if (taken || walk.epoch_at(pos) != c.epoch || place < c.lo || place >= c.hi) continue;
      sx_tb_log::info($sformatf(
                      "%s (%s): slew 0x%08h in block %0d, %0.3f chips into epoch %0d",
                      c.ch.name,
                      c.label,
                      c.value,
                      b,
                      place,
                      c.epoch
                      ));
      return b;
    end
  endfunction

  function void check_case(sx_tb_back_slew c);
    sx_tb_record dumps[$];
    sx_tb_record got[$];
    int at = 0;
    bit ok = c.block >= 0;
    string values = "";

    // Dump counts: the slew drops the epoch in progress and reruns from the
    // count it lands on, with that epoch invalid
    raw_dumps(c.ch, dumps);
    foreach (c.run_first[r]) begin
      for (longint e = c.run_first[r]; e <= c.run_last[r]; e++) begin
        bit same = at < dumps.size() && dumps[at].epoch() == e &&
            dumps[at].invalid() == (e == c.run_first[r]);
        sx_tb_log::check("slew back dump counts", same, $sformatf(
                         "%s (%s) dump %0d: %s, rule gives epoch %0d invalid %0d",
                         c.ch.name,
                         c.label,
                         at,
                         at < dumps.size() ? dumps[at].describe() : "missing",
                         e,
                         e == c.run_first[r]
                         ));
        ok &= same;
        at++;
      end
    end

    // Intervals in order, each turned by one interval or without frequency
    tracking_records(c.ch, got);
    foreach (c.interval_epoch[k]) begin
      bit [RecordW-1:0] d;
      real freq_err;
      bit same;
      if (k >= got.size()) begin
        sx_tb_log::check("slew back interval", 1'b0, $sformatf(
                         "%s (%s): no tracking record for the interval of epoch %0d",
                         c.ch.name,
                         c.label,
                         c.interval_epoch[k]
                         ));
        ok = 1'b0;
        break;
      end
      d = got[k].data;
      freq_err = real'($signed(d[239:224])) / 65536.0;
      values = {values, $sformatf(" %0d:%0d/%0.5f", d[63:32], d[27], freq_err)};
      same = longint'(d[63:32]) == c.interval_epoch[k] && d[27] == c.freq_valid[k];
      sx_tb_log::check("slew back interval", same, $sformatf(
                       "%s (%s) tracking record %0d: epoch %0d freq_valid %0d freq_err %0.4f, rule gives epoch %0d freq_valid %0d",
                       c.ch.name,
                       c.label,
                       k,
                       d[63:32],
                       d[27],
                       freq_err,
                       c.interval_epoch[k],
                       c.freq_valid[k]
                       ));
      ok &= same;
    end
    foreach (got[k]) begin
      bit [RecordW-1:0] d = got[k].data;
      real freq_err = real'($signed(d[239:224])) / 65536.0;
      real miss = freq_err - turn;
      bit same = d[27] ? (miss <= TurnTolerance && miss >= -TurnTolerance) : d[239:224] == '0;
      sx_tb_log::check("frequency over one interval", same, $sformatf(
                       "%s (%s) interval of epoch %0d: freq_valid %0d freq_err %0.5f cycle, the signal turns %0.5f",
                       c.ch.name,
                       c.label,
                       d[63:32],
                       d[27],
                       freq_err,
                       turn
                       ));
      ok &= same;
      if (d[27]) begin
        turns_checked++;
        if (miss < 0.0) miss = -miss;
        if (miss > worst_turn) worst_turn = miss;
      end
    end
    sx_tb_log::info($sformatf("%s (%s) epoch:freq_valid/freq_err%s", c.ch.name, c.label, values));
    c.checked = ok;
  endfunction

  virtual function bit reached();
    int passed = 0;
    foreach (cases[k]) passed += int'(cases[k].checked);
    sx_tb_log::info($sformatf(
                    "%0d turns checked against %0.5f cycle, worst miss %0.6f cycle",
                    turns_checked,
                    turn,
                    worst_turn
                    ));
    sx_tb_log::check("slew back cases reached",
                     slews_taken == cases.size() && passed == cases.size(), $sformatf(
                     "%0d of %0d slews taken, %0d cases checked, %0d turns within %0.4f cycle (worst %0.6f)",
                     slews_taken,
                     cases.size(),
                     passed,
                     turns_checked,
                     TurnTolerance,
                     worst_turn
                     ));
    return slews_taken == cases.size() && passed == cases.size();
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
    "sys_slew_back_freq", "sys_slew_back_freq_epochs": begin
      sx_tb_test_slew_back test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
