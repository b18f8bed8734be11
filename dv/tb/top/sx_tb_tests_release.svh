// Hand-over into closed loop and lost intervals

localparam bit [19:0] AddrLostIntervals = 20'h00078;
localparam int IrqIntervalLost = 10;
localparam int TrkFirstBit = 28;
localparam int TrkLostBit = 30;

// One command on a lane of the scheduler's command port, with its answer
class sx_tb_cmd_entry;
  int lane;
  cmd_t cmd;
  longint issued;
  longint answered;
  admit_e status;
  bit [31:0] data;
endclass

// Every command that sx_top passes to the scheduler, in the order of the
// answers. The executor runs one command at a time, so this is the order in
// which the commands took effect.
class sx_tb_cmd_log;
  static sx_tb_cmd_entry done[$];
  static sx_tb_cmd_entry host[$];
  static sx_tb_cmd_entry loop[$];
  static sx_tb_cmd_entry search[$];
  static int orphans;

  static function void issue(int lane, cmd_t cmd, longint cycle);
    sx_tb_cmd_entry e = new();
    e.lane = lane;
    e.cmd = cmd;
    e.issued = cycle;
    case (lane)
      0: host.push_back(e);
      1: loop.push_back(e);
      default: search.push_back(e);
    endcase
  endfunction

  static function void answer(int lane, rsp_t rsp, longint cycle);
    sx_tb_cmd_entry e;
    if (lane == 0 && host.size() > 0) e = host.pop_front();
    else if (lane == 1 && loop.size() > 0) e = loop.pop_front();
    else if (lane == 2 && search.size() > 0) e = search.pop_front();
    if (e == null) begin
      orphans++;
      return;
    end
    e.answered = cycle;
    e.status = rsp.status;
    e.data = rsp.data;
    done.push_back(e);
  endfunction

  static function void reset();
    host.delete();
    loop.delete();
    search.delete();
  endfunction
endclass

// Control-word ownership on every control write of the three lanes. The log
// is replayed through one channel model per channel in execution order, and
// each answer must be what the model gives.
class sx_tb_own_check;
  sx_ref_channel model[NumChannels];
  int next;
  int checked;
  int loop_off;
  int loop_off_window;
  int search_closed;
  int host_closed;
  bit window_open[NumChannels];
  longint first_loop[int];

  function new();
    foreach (model[c]) model[c] = new(c, 1'b0);
  endfunction

  function void replay();
    while (next < sx_tb_cmd_log::done.size()) begin
      sx_tb_cmd_entry e = sx_tb_cmd_log::done[next];
      sx_ref_channel  m = model[int'(e.cmd.chan)];
      next++;
      case (e.cmd.op)
        OpEnable: begin
          if (e.status == AdmitAccepted) m.enabled(m.gen + 1'b1);
          if (e.cmd.src == SrcSearch) window_open[m.chan] = 1'b0;
        end
        OpDisable: if (e.status == AdmitAccepted) m.disabled();
        OpCfgWrite: if (e.status == AdmitAccepted) void'(m.write_reg(e.cmd.word, e.cmd.data));
        OpCtlWrite: control_write(e, m);
        default: ;
      endcase
    end
  endfunction

  function void control_write(sx_tb_cmd_entry e, sx_ref_channel m);
    bit want;
    bit was_enabled = m.is_enabled;
    bit closed = m.cfg.loop.closed;
    case (e.cmd.src)
      SrcLoop:   want = m.loop_write(e.cmd.word, e.cmd.data, e.cmd.gen);
      SrcSearch: want = e.cmd.gen == m.gen && m.write_reg(e.cmd.word, e.cmd.data, SrcSearch);
      default:   want = m.write_reg(e.cmd.word, e.cmd.data, SrcHost);
    endcase
    checked++;
    sx_tb_log::check("control word owner", e.status == (want ? AdmitAccepted : AdmitStale),
                     $sformatf(
                     "channel %0d %s write of word 0x%02h gen %0d at cycle %0d: status %0d, model %s (enabled %0d, LOOP[0] %0d, gen %0d)",
                     m.chan,
                     e.cmd.src.name(),
                     e.cmd.word,
                     e.cmd.gen,
                     e.answered,
                     e.status,
                     want ? "taken" : "stale",
                     was_enabled,
                     closed,
                     m.gen
                     ));
    // Keep the model on the design's side after a reported mismatch
    if (!want && e.status == AdmitAccepted) begin
      bit enabled_now = m.is_enabled;
      m.is_enabled = 1'b0;
      void'(m.write_reg(e.cmd.word, e.cmd.data));
      m.is_enabled = enabled_now;
    end
    if (e.cmd.src == SrcLoop && !was_enabled) begin
      loop_off++;
      if (window_open[m.chan]) loop_off_window++;
    end
    if (e.cmd.src == SrcLoop && want && !first_loop.exists(m.chan * 16 + int'(m.gen))) begin
      first_loop[m.chan*16+int'(m.gen)] = e.answered;
    end
    if (e.cmd.src == SrcSearch) begin
      window_open[m.chan] = 1'b1;
      if (want && closed && !was_enabled) search_closed++;
    end
    if (e.cmd.src == SrcHost && want && closed && !was_enabled) host_closed++;
  endfunction

  // Cycle of the first loop write taken for a generation, -1 when none
  function longint loop_start(int chan, gen_t gen);
    return first_loop.exists(chan * 16 + int'(gen)) ? first_loop[chan*16+int'(gen)] : -1;
  endfunction
endclass

// Common steps of the release tests
class sx_tb_test_release extends sx_tb_test_search;
  sx_tb_own_check own;
  sx_tb_trk_test trk_tools;
  int dumps_before_loop;
  int loop_words_checked;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
    own = new();
  endfunction

  task start_release(int quota0 = 188, int quota1 = 188, int poll_cycles = 1000);
    env.start();
    env.power_on();
    check_ids();
    env.lock_partition(64, quota0, quota1);
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h7FF);
    env.start_readers(poll_cycles);
    trk_tools = new(vifs, seed, name);
    trk_tools.env = env;
  endtask

  task hold_intake(bit on);
    @(posedge vifs.ctl.clk);
    vifs.ctl.hold_intake = on;
  endtask

  // Structural and loop registers of a channel for a 1,023-chip satellite
  // whose code sits at prim_base, followed by a zero secondary chip
  task page_for(sx_tb_chan ch, int prim_base, int dump_len, int coh_k, bit [31:0] loop,
                bit [31:0] bw);
    env.page_write(ch, PageMode, 32'h0, 1'b1);
    env.page_write(ch, PagePrim, 32'(prim_base) | (32'(1022) << 16), 1'b1);
    env.page_write(ch, PageData, 32'(prim_base), 1'b1);
    env.page_write(ch, PageSec, 32'(prim_base + 32), 1'b1);
    env.page_write(ch, PageDump, 32'(dump_len - 1), 1'b1);
    env.page_write(ch, PageTrack, 32'd2 | (32'(coh_k) << 3) | (32'h1 << 8), 1'b1);
    env.page_write(ch, PageLoopBw, bw, 1'b1);
    env.page_write(ch, PageLoop, loop, 1'b1);
  endtask

  // A new tenure of a channel: the page history replayed into a fresh model
  function sx_tb_chan next_tenure(sx_tb_chan page);
    sx_tb_chan t = new(page.client, page.rel, page.abs, env.code_words(page.client));
    t.setup_offset = page.setup_offset;
    t.setup_data   = page.setup_data;
    foreach (t.setup_offset[k])
    void'(t.mirror.write_reg(page_word(t.setup_offset[k]), t.setup_data[k]));
    t.start_block = longint'(t.mirror.cfg.start_block);
    env.chans.push_back(t);
    return t;
  endfunction

  // Register value of the page model
  static function bit [31:0] page_value(sx_ref_channel m, bit [7:0] offset);
    case (offset)
      PageInitCode: return 32'(m.cfg.init_chip) | (32'(m.cfg.init_sec) << 16);
      PageInitFrac: return m.cfg.init_frac;
      PageInitCarr: return m.cfg.init_carr;
      PageStart: return m.cfg.start_block;
      PageTrack:
      return 32'(m.cfg.taps_n) | (32'(m.cfg.coh_k) << 3) | (32'(m.cfg.rec_raw) << 8) |
          (32'(m.cfg.coh_offset) << 9);
      PageLoop: return 32'(m.cfg.loop);
      PageFreqLo: return m.ctl.carr_freq[31:0];
      PageFreqHi: return {16'h0, m.ctl.carr_freq[47:32]};
      PageRate: return m.ctl.carr_rate;
      PageCodeRate: return m.ctl.code_rate;
      default: return 32'h0;
    endcase
  endfunction

  // Every word the hand-over writes, and LOOP and TRACK, against the model
  task check_page(sx_tb_chan ch, string what);
    bit [7:0] offsets[$] = '{
        PageInitCode,
        PageInitFrac,
        PageInitCarr,
        PageStart,
        PageTrack,
        PageLoop,
        PageFreqLo,
        PageFreqHi,
        PageRate,
        PageCodeRate
    };
    foreach (offsets[k]) begin
      bit [31:0] value;
      bit [31:0] want = page_value(ch.mirror, offsets[k]);
      env.bus[ch.client].rd(page_addr(ch.rel, offsets[k]), value);
      sx_tb_log::check(
          "channel word", value == want, $sformatf(
          "%s page 0x%02h reads 0x%08h, model 0x%08h (%s)", ch.name, offsets[k], value, want, what
          ));
    end
  endtask

  task wait_drained(sx_tb_chan ch);
    bit [31:0] state;
    int tries = 0;
    do begin
      repeat (100) @(posedge vifs.ctl.clk);
      env.bus[ch.client].rd(page_addr(ch.rel, PageState), state);
      tries++;
    end while (state[1] && tries < 100);
    sx_tb_log::check("drained", !state[1], $sformatf("%s still draining", ch.name));
    env.admission.drained(ch.abs);
  endtask

  // The projection of a result record, its fields, and the command sequence
  // on a fresh tenure of the channel. Returns the tenure when the hand-over
  // was accepted, else null, and the page must then be unchanged.
  task adopt_handover(sx_tb_search_result r, sx_tb_search_job job, sx_tb_chan page,
                      output sx_tb_chan tenure, output sx_ref_handover h);
    sx_tb_chan t = next_tenure(page);
    bit ok;
    h = new();
    h.doppler = longint'($signed(r.rec.data[223:192]));
    h.fine = longint'($signed(r.rec.data[255:224]));
    h.fine_valid = r.fine_valid();
    h.center_hz = job.center_hz;
    h.job_rate = job.code_rate;
    h.code_len = job.code_len;
    h.snap_start = longint'(r.rec.data[295:256]);
    h.code_phase = longint'($signed(r.rec.data[191:160]));
    h.start_block = longint'(r.start_block());
    h.project();
    h.run(t.mirror, env.admission);
    ok = r.detected() && r.attempted() && r.outcome() == h.outcome && r.step() == h.step;
    sx_tb_log::check("hand-over outcome", ok, $sformatf(
                     "%s: detected %0d attempted %0d outcome %0d step %0d, model outcome %0d step %0d",
                     page.name,
                     r.detected(),
                     r.attempted(),
                     r.outcome(),
                     r.step(),
                     h.outcome,
                     h.step
                     ));
    ok = r.init_chip() == 14'(h.init_chip) && r.init_frac() == 32'(h.init_frac) &&
        r.carr_word() == 48'(h.carr_word) && r.code_rate() == 32'(h.code_rate);
    sx_tb_log::check("hand-over projection", ok, $sformatf(
                     "%s: record chip %0d frac 0x%08h F 0x%012h C 0x%08h, model chip %0d frac 0x%08h F 0x%012h C 0x%08h",
                     page.name,
                     r.init_chip(),
                     r.init_frac(),
                     r.carr_word(),
                     r.code_rate(),
                     h.init_chip,
                     h.init_frac,
                     48'(h.carr_word),
                     h.code_rate
                     ));
    tenure = null;
    if (h.step != sx_ref_handover::StepDone) begin
      void'(env.chans.pop_back());
      check_page(page, "refused hand-over left the page");
      return;
    end
    begin
      chan_reg_e word[8];
      bit [31:0] data[8];
      h.words(word, data);
      foreach (word[k]) begin
        t.setup_offset.push_back(8'(word[k]) << 2);
        t.setup_data.push_back(data[k]);
      end
    end
    t.gen = env.admission.gen[t.abs];
    t.enabled = 1'b1;
    t.start_block = h.start_block;
    t.enable_block = h.start_block - 1;
    check_page(t, "after the hand-over");
    tenure = t;
  endtask

  // Latest core cycle at which the round of block b reads its contexts; a
  // round is at most one block time long
  function longint round_read_by(longint b);
    longint cycle = env.fe.cycle_of(b * BlockSamples + BlockSamples - 1);
    if (cycle < 0) return -1;
    return env.fe.core_cycle_at[cycle] + 4000;
  endfunction

  // Raw dumps of a tenure against the model, from its first up to the round
  // that its own loop's first write may reach
  function int compare_until_loop(sx_tb_chan t, string what);
    longint loop_at = own.loop_start(t.abs, t.gen);
    int seen = 0;
    foreach (env.ring[t.client].records[r]) begin
      sx_tb_record rec = env.ring[t.client].records[r];
      bit [RecordW-1:0] want;
      longint read_by;
      if (rec.kind() != RecRawDump || rec.chan() != t.rel || rec.gen() != int'(t.gen)) continue;
      if (rec.data[8]) continue;
      if (seen >= t.expected.size()) break;
      read_by = round_read_by(t.expected_block[seen]);
      if (loop_at >= 0 && (read_by < 0 || read_by >= loop_at)) break;
      want = t.expected[seen].raw_record(1'b0, 1'b0, chan_t'(t.rel));
      sx_tb_log::check("dump before the loop", rec.data == want, $sformatf(
                       "%s gen %0d dump %0d (%s)\n    got  %s\n    want %s",
                       t.name,
                       t.gen,
                       seen,
                       what,
                       rec.describe(),
                       env.describe_raw(
                           want
                       )
                       ));
      seen++;
    end
    dumps_before_loop += seen;
    return seen;
  endfunction

  // Tracking records of a tenure, in ring order
  function void trk_records(sx_tb_chan t, ref sx_tb_record out[$]);
    out.delete();
    foreach (env.ring[t.client].records[r]) begin
      sx_tb_record rec = env.ring[t.client].records[r];
      if (rec.kind() == RecTracking && rec.chan() == t.rel && rec.gen() == int'(t.gen)) begin
        out.push_back(rec);
      end
    end
  endfunction

  // Every commanded word of a closed-loop tenure against the loop model,
  // which is seeded with the frequency the enable loaded and then driven by
  // the discriminator outputs of the records. Every interval has a record.
  function int check_loop_words(sx_tb_chan t, real seed_hz);
    sx_tb_record recs[$];
    sx_ref_loop m = new();
    trk_cfg_t cfg = '0;
    int checked = 0;
    cfg.loop = t.mirror.cfg.loop;
    cfg.loop_bw = t.mirror.cfg.loop_bw;
    cfg.coh_k = t.mirror.cfg.coh_k;
    cfg.dump_len_m1 = t.mirror.cfg.dump_len_m1;
    m.configure(cfg);
    trk_records(t, recs);
    foreach (recs[k]) begin
      sx_tb_trk_rec r = new(recs[k].data);
      real prompt_i = real'($signed(r.data[95:64]));
      real prompt_q = real'($signed(r.data[127:96]));
      real hz;
      real tolerance;
      real rate_error;
      if (recs[k].gap()) break;
      sx_tb_log::check(
          "first interval flag", r.data[TrkFirstBit] == (k == 0), $sformatf(
          "%s gen %0d record %0d: first flag %0d", t.name, t.gen, k, r.data[TrkFirstBit]));
      if (k == 0) begin
        m.seed(seed_hz, r.invalid() ? 0.0 : prompt_i, r.invalid() ? 0.0 : prompt_q);
      end
      if (r.invalid()) continue;
      void'(m.update(
          r.phase_err(),
          real'($signed(
              r.data[239:224]
          )) / 65536.0,
          r.data[27],
          r.code_err(),
          0.0,
          prompt_i,
          prompt_q
      ));
      hz = r.freq_hz();
      tolerance = 0.002 + 1.0e-7 * (m.freq < 0.0 ? -m.freq : m.freq);
      rate_error = real'(r.data[415:384]) - m.code_rate;
      sx_tb_log::check("loop control word",
                       hz - m.freq <= tolerance && m.freq - hz <= tolerance &&
                       rate_error <= 3.0 && rate_error >= -3.0,
                       $sformatf(
                       "%s gen %0d interval %0d: frequency %0.4f Hz, model %0.4f Hz, code rate %0d, model %0.1f",
                       t.name,
                       t.gen,
                       k,
                       hz,
                       m.freq,
                       r.data[415:384],
                       m.code_rate
                       ));
      checked++;
    end
    loop_words_checked += checked;
    return checked;
  endfunction

  static function real word_hz(longint word);
    return real'(word) * SampleRate / 281474976710656.0;
  endfunction

  static function real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction
endclass

// A detection handed over to a closed-loop channel. With ramp set, the
// channel last ran in open loop with a rate ramp, so the hand-over must
// clear RATE. The words, the first dumps and every loop word come from the
// model, and the loop must pull in as the loop model predicts.
class sx_tb_test_rel_closed extends sx_tb_test_release;
  bit ramp;
  sx_sat sat;
  sx_sat old_sat;
  sx_tb_chan page;
  sx_tb_chan old_use;
  sx_tb_chan tracker;
  sx_ref_handover h;
  real code_error;
  real freq_error;
  real phase_error;
  bit [31:0] rate_left;
  int compared_first;
  int words;
  bit pulled;

  function new(sx_tb_vifs vifs, longint seed, string name, bit ramp);
    super.new(vifs, seed, name);
    this.ramp = ramp;
  endfunction

  virtual task run();
    sx_tb_chan_spec s;
    sx_tb_chan_spec old_spec;
    sx_tb_search_job job;
    sx_tb_search_result got[$];
    bit zero_chip[] = new[1];
    bit accepted;
    int slot;
    int sec_base;
    int old_base;
    real phase;
    build();
    s = spec(1'b0, 1'b0, 1023, 93, 2, 1370.0, 511.3);
    s.cn0 = 50.0;
    sat = env.plan_satellite(s);
    if (ramp) begin
      old_spec = spec(1'b0, 1'b0, 1023, 93, 2, -1800.0, 200.7);
      old_spec.doppler_rate = 400.0;
      old_spec.cn0 = 45.0;
      old_sat = env.plan_satellite(old_spec);
    end
    start_release();
    env.load_code(0, sat.code, code_base[0]);
    zero_chip[0] = 1'b0;
    env.load_code(0, zero_chip, sec_base);

    // The channel's last use: an open-loop rate ramp on another satellite
    if (ramp) begin
      env.program_channel(0, 3, old_spec, old_sat, old_use, 6);
      env.enable_channel(old_use);
      page = old_use;
    end else begin
      page = new(0, 3, env.chan_abs(0, 3), env.code_words(0));
      page_for(page, code_base[0], 93, 1, sx_tb_trk_test::loop_word(1, 0, 0, 4, 0),
               sx_tb_trk_test::loop_bw(20, 0, 15.6));
    end

    job = new();
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = 1250;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.fine = 1'b1;
    job.reuse = 1'b0;
    job.handover = 1'b1;
    job.chan = 3;
    phase = expected_phase(sat, env.fe.index_now());
    job.start_phase = int'($floor(phase)) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;
    submit_job(0, job, accepted, slot);
    sx_tb_log::check("job accepted", accepted, "hand-over job refused");

    // The capture takes 8 ms, so the ramp ends well before the hand-over.
    // The host then sets the channel up for the new satellite in closed loop
    // and leaves RATE as the ramp left it.
    if (ramp) begin
      run_ms(6.5);
      env.timed_disable(old_use);
      wait_drained(old_use);
      page = next_tenure(old_use);
      void'(env.chans.pop_back());
      page_for(page, code_base[0], 93, 1, sx_tb_trk_test::loop_word(1, 0, 0, 4, 0),
               sx_tb_trk_test::loop_bw(20, 0, 15.6));
      env.bus[0].rd(page_addr(3, PageRate), rate_left);
      sx_tb_log::check("ramp left in RATE",
                       rate_left == page.mirror.ctl.carr_rate && rate_left != 0, $sformatf(
                       "RATE reads 0x%08h, model 0x%08h", rate_left, page.mirror.ctl.carr_rate));
    end

    wait_results(0, 1, 14);
    results(0, got);
    own.replay();
    if (got.size() > 0) adopt_handover(got[0], job, page, tracker, h);
    if (tracker == null) return;
    measure_start();
    run_ms(1.7);
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    own.replay();
    check_run();
  endtask

  // Start errors of the hand-over against the satellite at the start block
  function void measure_start();
    longint code_rate;
    longint init_chip;
    longint init_frac;
    longint init_sec;
    longint init_carr;
    longint carr_freq;
    longint carr_rate;
    real got_chips;
    real want_chips;
    env.nco_for(sat, tracker.start_block, code_rate, init_chip, init_frac, init_sec, init_carr,
                carr_freq, carr_rate);
    got_chips  = real'(h.init_chip) + real'(h.init_frac) / 4294967296.0;
    want_chips = real'(init_chip) + real'(init_frac) / 4294967296.0;
    code_error = got_chips - want_chips;
    if (code_error > 511.5) code_error -= 1023.0;
    if (code_error < -511.5) code_error += 1023.0;
    freq_error  = word_hz(carr_freq) - word_hz(h.carr_word);
    // Carrier phase written as zero, against the satellite; a data channel's
    // discriminator sees it modulo half a cycle
    phase_error = real'(init_carr) / 4294967296.0;
    phase_error = phase_error - 0.5 * $floor((phase_error + 0.25) / 0.5);
    sx_tb_log::info($sformatf(
                    "hand-over start errors: code %0.4f chip, frequency %0.2f Hz, phase %0.3f cycle",
                    code_error,
                    freq_error,
                    phase_error
                    ));
  endfunction

  // Mean phase error over the intervals first to last from the start errors,
  // with ideal discriminators; an invalid interval leaves the filters alone
  function real predicted_phase(sx_ref_loop m, bit valid[$], int first, int last);
    real e = phase_error;
    real u = freq_error;
    real df = freq_error;
    real sum = 0.0;
    for (int k = 0; k <= last; k++) begin
      real p = e + df * m.t / 2.0;
      p = p - 0.5 * $floor((p + 0.25) / 0.5);
      e += df * m.t;
      if (valid[k]) begin
        u -= m.c_vp * p;
        df = u - m.c_op * p;
      end
      if (k >= first) sum += p;
    end
    return sum / real'(last - first + 1);
  endfunction

  function void check_run();
    sx_tb_record recs[$];
    sx_tb_trk_chan tc = new();
    sx_ref_loop m = new();
    trk_cfg_t cfg = '0;
    bit valid[$];
    int valid_count = 0;
    real mean_phase = 0.0;
    real expect_phase;
    real truth;
    real peak;
    real expect_code;
    bit ok;
    longint last_block = env.fe.block_now() - 1;
    env.feed_samples();
    env.predict(last_block, last_block);

    // The old use in open loop, every dump
    if (ramp) begin
      foreach (env.ring[0].records[r]) begin
        sx_tb_record rec = env.ring[0].records[r];
        if (rec.kind() == RecRawDump && rec.chan() == 3 && rec.gen() == int'(old_use.gen)) begin
          old_use.observed.push_back(rec);
        end
      end
      env.compare_chan(old_use);
      sx_tb_epoch_check::check(old_use);
      void'(valid_dumps(old_use, 3));
    end

    // First NCO states and every loop word
    compared_first = compare_until_loop(tracker, "hand-over words");
    words = check_loop_words(tracker, word_hz(h.carr_word));

    // Pull-in from the start errors, with the checks of trk_pullin
    tc.ch = tracker;
    tc.shape = ShapeBpsk;
    foreach (env.ring[0].records[r]) begin
      sx_tb_record rec = env.ring[0].records[r];
      if (rec.kind() == RecRawDump && rec.chan() == 3 && rec.gen() == int'(tracker.gen)) begin
        tc.raws.push_back(rec);
      end
    end
    trk_records(tracker, recs);
    cfg.loop = tracker.mirror.cfg.loop;
    cfg.loop_bw = tracker.mirror.cfg.loop_bw;
    cfg.coh_k = 5'd1;
    cfg.dump_len_m1 = tracker.mirror.cfg.dump_len_m1;
    m.configure(cfg);
    foreach (recs[k]) begin
      sx_tb_trk_rec r = new(recs[k].data);
      valid.push_back(!r.invalid());
      if (!r.invalid()) valid_count++;
    end
    sx_tb_log::check("tracking records", recs.size() >= 15, $sformatf(
                     "%s: %0d tracking records", tracker.name, recs.size()));
    sx_tb_log::check("start within the pull-in bounds", magnitude(code_error) <= 0.2 && magnitude(
                     freq_error) <= 15.0, $sformatf(
                     "code error %0.4f chip, frequency error %0.2f Hz", code_error, freq_error));
    if (recs.size() < 15) return;
    for (int k = recs.size() - 8; k < recs.size(); k++) begin
      sx_tb_trk_rec r = new(recs[k].data);
      mean_phase += r.phase_err() / 8.0;
      sx_tb_log::check("closed loop flag", r.closed(), $sformatf(
                       "%s: tracking record without the closed-loop flag", tracker.name));
    end
    expect_phase = predicted_phase(m, valid, recs.size() - 8, recs.size() - 1);
    // The dumps are 93 chips long, so the fit takes twelve of them to match
    // the signal-to-noise ratio of four 341-chip dumps in trk_pullin
    truth = trk_tools.code_truth(tc, 12, peak);
    expect_code = m.predict_code(magnitude(code_error), valid_count);
    ok = magnitude(mean_phase - expect_phase) < 0.04 && magnitude(truth) < expect_code + 0.05;
    sx_tb_log::check("settled phase", magnitude(mean_phase - expect_phase) < 0.04, $sformatf(
                     "mean phase error %0.4f cycle, loop model %0.4f", mean_phase, expect_phase));
    sx_tb_log::check("code tracking error", magnitude(truth) < expect_code + 0.05, $sformatf(
                     "code error %0.3f chip at the end, loop model %0.3f (start %0.3f)",
                     truth,
                     expect_code,
                     code_error
                     ));
    for (int r = tc.raws.size() / 2; r < tc.raws.size() - 4; r += 4) begin
      sx_tb_trk_chan part = new();
      real part_peak;
      real err;
      part.shape = ShapeBpsk;
      for (int j = 0; j <= r; j++) part.raws.push_back(tc.raws[j]);
      err = trk_tools.code_truth(part, 4, part_peak);
      sx_tb_log::check("no side peak", err < 0.25 && err > -0.25, $sformatf(
                       "%s: code error %0.3f chip at dump %0d", tracker.name, err, r));
      ok &= err < 0.25 && err > -0.25;
    end
    sx_tb_log::info($sformatf(
                    "pull-in: code error %0.3f chip (model %0.3f), phase %0.4f cycle (model %0.4f), %0d records, %0d loop words, %0d dumps before the loop",
                    truth,
                    expect_code,
                    mean_phase,
                    expect_phase,
                    recs.size(),
                    words,
                    compared_first
                    ));
    pulled = ok;
  endfunction

  virtual function bit reached();
    bit ok = tracker != null && pulled && compared_first >= 1 && words >= 10 &&
        own.search_closed >= 4 && sx_tb_cmd_log::orphans == 0;
    if (ramp) ok &= rate_left != 0 && tracker != null && tracker.mirror.ctl.carr_rate == 0;
    sx_tb_log::check("hand-over cases reached", ok, $sformatf(
                     "tenure %0d pulled %0d, %0d dumps before the loop, %0d loop words, %0d search control writes to a closed-loop channel, RATE left 0x%08h, %0d orphan answers",
                     tracker != null,
                     pulled,
                     compared_first,
                     words,
                     own.search_closed,
                     rate_left,
                     sx_tb_cmd_log::orphans
                     ));
    return ok;
  endfunction
endclass

// A closed-loop channel is disabled while its loop update waits behind the
// held intake, and a hand-over to the same channel follows. The intake is
// released at swept points around the hand-over's writes, so the loop's late
// writes for the old satellite reach the executor between them and the
// enable. Every one of them must be dropped.
class sx_tb_test_rel_late_loop extends sx_tb_test_release;
  sx_sat sat;
  sx_sat old_sat;
  sx_tb_chan page;
  sx_tb_chan spare;
  int old_base;
  int trials = 3;
  int trial_offsets[3] = '{0, 12, 24};
  longint calibrated = -1;
  int tenures;
  int compared;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_search_job make_job(int chan, bit reuse);
    sx_tb_search_job job = new();
    real phase;
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = 1250;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.reuse = reuse;
    job.handover = chan >= 0;
    job.chan = chan < 0 ? 0 : chan;
    phase = expected_phase(sat, env.fe.index_now());
    job.start_phase = int'($floor(phase)) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;
    return job;
  endfunction

  // The old satellite in closed loop at K = 1, written while disabled
  task old_satellite(output sx_tb_chan t);
    longint code_rate;
    longint init_chip;
    longint init_frac;
    longint init_sec;
    longint init_carr;
    longint carr_freq;
    longint carr_rate;
    longint start = env.fe.block_now() + 5;
    page = next_tenure(page);
    void'(env.chans.pop_back());
    env.nco_for(old_sat, start, code_rate, init_chip, init_frac, init_sec, init_carr, carr_freq,
                carr_rate);
    env.page_write(page, PagePrim, 32'(old_base) | (32'(1022) << 16), 1'b1);
    env.page_write(page, PageData, 32'(old_base), 1'b1);
    env.page_write(page, PageTrack, 32'd2 | (32'd1 << 3) | (32'h1 << 8), 1'b1);
    env.page_write(page, PageInitCode, 32'(init_chip), 1'b1);
    env.page_write(page, PageInitFrac, 32'(init_frac), 1'b1);
    env.page_write(page, PageInitCarr, 32'(init_carr), 1'b1);
    env.page_write(page, PageStart, 32'(start), 1'b1);
    env.page_write(page, PageFreqLo, carr_freq[31:0], 1'b1);
    env.page_write(page, PageFreqHi, {16'h0, carr_freq[47:32]}, 1'b1);
    env.page_write(page, PageRate, 32'h0, 1'b1);
    env.page_write(page, PageCodeRate, code_rate[31:0], 1'b1);
    t = next_tenure(page);
    env.enable_channel(t);
    page = t;
  endtask

  virtual task run();
    sx_tb_chan_spec s;
    sx_tb_search_job job;
    sx_tb_search_result got[$];
    sx_tb_chan tenure;
    sx_tb_chan old;
    sx_ref_handover h;
    bit zero_chip[] = new[1];
    bit accepted;
    int slot;
    int sec_base;
    longint submitted_at;
    build();
    s = spec(1'b0, 1'b0, 1023, 33, 2, 1370.0, 511.3);
    s.cn0 = 50.0;
    sat = env.plan_satellite(s);
    s = spec(1'b0, 1'b0, 1023, 33, 2, -2100.0, 87.4);
    s.cn0 = 50.0;
    old_sat = env.plan_satellite(s);
    start_release();
    env.load_code(0, sat.code, code_base[0]);
    zero_chip[0] = 1'b0;
    env.load_code(0, zero_chip, sec_base);
    env.load_code(0, old_sat.code, old_base);
    page = new(0, 3, env.chan_abs(0, 3), env.code_words(0));
    page_for(page, code_base[0], 33, 1, sx_tb_trk_test::loop_word(1, 0, 0, 4, 0),
             sx_tb_trk_test::loop_bw(20, 0, 4));
    spare = new(0, 5, env.chan_abs(0, 5), env.code_words(0));
    page_for(spare, code_base[0], 33, 1, sx_tb_trk_test::loop_word(0, 0, 0, 4, 0),
             sx_tb_trk_test::loop_bw(20, 0, 4));

    // The snapshot, then one hand-over to the spare channel for the length
    // of a job on the stored snapshot
    job = make_job(-1, 1'b0);
    submit_job(0, job, accepted, slot);
    old_satellite(old);
    wait_results(0, 1, 14);
    job = make_job(5, 1'b1);
    submit_job(0, job, accepted, slot);
    submitted_at = vifs.ctl.core_cycles;
    wait_results(0, 2, 2);
    own.replay();
    foreach (sx_tb_cmd_log::done[k]) begin
      sx_tb_cmd_entry e = sx_tb_cmd_log::done[k];
      if (calibrated < 0 && e.lane == 2 && e.cmd.op == OpCtlWrite && e.issued > submitted_at) begin
        calibrated = e.answered - submitted_at;
      end
    end
    results(0, got);
    // The spare channel leaves again, so the result held in the update stage
    // is always the old satellite's
    if (got.size() > 1) begin
      adopt_handover(got[1], job, spare, tenure, h);
      if (tenure != null) begin
        env.timed_disable(tenure);
        wait_drained(tenure);
      end
    end
    sx_tb_log::info($sformatf("first hand-over write %0d cycles after the submit", calibrated));
    if (calibrated < 0) return;

    for (int trial = 0; trial < trials; trial++) begin
      longint release_at;
      // Loop writes every interval, then the intake held with one update
      // waiting, and the disable
      if (trial > 0) old_satellite(old);
      run_ms(0.12);
      hold_intake(1'b1);
      run_ms(0.05);
      env.timed_disable(old);
      wait_drained(old);
      page = next_tenure(old);
      void'(env.chans.pop_back());
      env.page_write(page, PagePrim, 32'(code_base[0]) | (32'(1022) << 16), 1'b1);
      env.page_write(page, PageData, 32'(code_base[0]), 1'b1);
      env.page_write(page, PageTrack, 32'd2 | (32'd8 << 3) | (32'h1 << 8), 1'b1);

      // The intake is released so that the loop's first write comes about
      // the given number of cycles after the hand-over's first control write
      job = make_job(3, 1'b1);
      submit_job(0, job, accepted, slot);
      release_at = vifs.ctl.core_cycles + calibrated - 90 + trial_offsets[trial];
      while (vifs.ctl.core_cycles < release_at) @(posedge vifs.ctl.clk);
      hold_intake(1'b0);
      wait_results(0, 3 + trial, 2);
      results(0, got);
      own.replay();
      show_lanes(page.abs, release_at);
      if (got.size() > 2 + trial) adopt_handover(got[2+trial], job, page, tenure, h);
      if (tenure == null) break;
      tenures++;
      run_ms(0.3);
      env.timed_disable(tenure);
      wait_drained(tenure);
      page = tenure;
    end
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    own.replay();
    begin
      longint last_block = env.fe.block_now() - 1;
      env.feed_samples();
      env.predict(last_block, last_block);
      foreach (env.chans[k]) begin
        if (env.chans[k].rel == 3 && env.chans[k].mirror.cfg.prim_base ==
            CodeAddrW'(code_base[0]) && env.chans[k].gen != 0) begin
          compared += compare_until_loop(env.chans[k], "after the late loop writes");
        end
      end
    end
  endtask

  // Loop and search commands to the channel around a release, for tuning
  function void show_lanes(int chan, longint release_at);
    foreach (sx_tb_cmd_log::done[k]) begin
      sx_tb_cmd_entry e = sx_tb_cmd_log::done[k];
      if (int'(e.cmd.chan) != chan || e.lane == 0 || e.answered < release_at - 2000) continue;
      if (e.answered > release_at + 2000) continue;
      sx_tb_log::info($sformatf(
                      "  lane %0d %s word 0x%02h gen %0d answered %0d after the release: %s",
                      e.lane,
                      e.cmd.op.name(),
                      e.cmd.word,
                      e.cmd.gen,
                      e.answered - release_at,
                      e.status.name()
                      ));
    end
  endfunction

  virtual function bit reached();
    bit ok = tenures == trials && own.loop_off >= 3 && own.loop_off_window >= 1 &&
        compared >= 4 * trials && sx_tb_cmd_log::orphans == 0;
    sx_tb_log::check("late loop writes reached", ok, $sformatf(
                     "%0d hand-overs, %0d loop writes to a disabled channel, %0d of them between the hand-over's control writes and its enable, %0d dumps compared, %0d orphan answers",
                     tenures,
                     own.loop_off,
                     own.loop_off_window,
                     compared,
                     sx_tb_cmd_log::orphans
                     ));
    return ok;
  endfunction
endclass

// Refusals that stand: a hand-over to an enabled channel writes nothing, and
// one whose enable is over quota writes back every word, RATE included, on a
// disabled closed-loop channel
class sx_tb_test_rel_refusals extends sx_tb_test_release;
  sx_sat sat;
  sx_tb_chan busy_chan;
  sx_tb_chan quota_chan;
  sx_tb_chan filler;
  int busy_step;
  int quota_step;
  int undo_writes;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_chan_spec s;
    sx_tb_search_job job;
    sx_tb_search_result got[$];
    sx_tb_chan tenure;
    sx_ref_handover h;
    bit zero_chip[] = new[1];
    bit accepted;
    int slot;
    int sec_base;
    longint refused_at = -1;
    real phase;
    build();
    s = spec(1'b0, 1'b0, 1023, 1023, 2, 1370.0, 511.3);
    s.cn0 = 52.0;
    sat = env.plan_satellite(s);
    start_release(8, 188);

    // Two channels spend the quota of 8 quarter units
    env.add_spec(spec(1'b0, 1'b0, 1023, 1023, 2, 600.0, 100.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, -900.0, 300.0));
    env.program_channel(0, 1, env.specs[0], env.sats[0], busy_chan, 6);
    env.enable_channel(busy_chan);
    env.program_channel(0, 6, env.specs[1], env.sats[1], filler, 6);
    env.enable_channel(filler);
    env.load_code(0, sat.code, code_base[0]);
    zero_chip[0] = 1'b0;
    env.load_code(0, zero_chip, sec_base);

    // A disabled closed-loop channel with every control word set
    quota_chan = new(0, 4, env.chan_abs(0, 4), env.code_words(0));
    page_for(quota_chan, code_base[0], 1023, 1, sx_tb_trk_test::loop_word(1, 0, 0, 4, 0),
             sx_tb_trk_test::loop_bw(20, 0, 4));
    env.page_write(quota_chan, PageInitCode, 32'd17, 1'b1);
    env.page_write(quota_chan, PageInitFrac, 32'h1234_5678, 1'b1);
    env.page_write(quota_chan, PageInitCarr, 32'h2000_0000, 1'b1);
    env.page_write(quota_chan, PageStart, 32'd7, 1'b1);
    env.page_write(quota_chan, PageFreqLo, 32'h0ABC_DEF0, 1'b1);
    env.page_write(quota_chan, PageFreqHi, 32'h0000_0012, 1'b1);
    env.page_write(quota_chan, PageRate, 32'h0000_1234, 1'b1);
    env.page_write(quota_chan, PageCodeRate, 32'(NominalCodeRate + 77), 1'b1);

    // Capture with a hand-over to the enabled channel
    job = new();
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = 1250;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.reuse = 1'b0;
    job.handover = 1'b1;
    job.chan = busy_chan.rel;
    phase = expected_phase(sat, env.fe.index_now());
    job.start_phase = int'($floor(phase)) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;
    submit_job(0, job, accepted, slot);
    wait_results(0, 1, 14);
    results(0, got);
    if (got.size() > 0) begin
      adopt_handover(got[0], job, busy_chan, tenure, h);
      busy_step = h.step;
      sx_tb_log::check("busy refusal", tenure == null && h.step == 9 && h.outcome == AdmitBusy,
                       $sformatf("model step %0d outcome %0d", h.step, h.outcome));
    end

    // The same detection into the closed-loop channel, over quota
    job.reuse = 1'b1;
    job.chan  = quota_chan.rel;
    submit_job(0, job, accepted, slot);
    wait_results(0, 2, 2);
    results(0, got);
    own.replay();
    if (got.size() > 1) begin
      adopt_handover(got[1], job, quota_chan, tenure, h);
      quota_step = h.step;
      sx_tb_log::check(
          "quota refusal",
          tenure == null && h.step == 17 && h.outcome == AdmitOverQuota && h.undo_writes == 8,
          $sformatf("model step %0d outcome %0d undo %0d", h.step, h.outcome, h.undo_writes));
    end

    // Undo writes of the search lane after the refused enable
    foreach (sx_tb_cmd_log::done[k]) begin
      sx_tb_cmd_entry e = sx_tb_cmd_log::done[k];
      if (e.lane != 2 || int'(e.cmd.chan) != quota_chan.abs) continue;
      if (e.cmd.op == OpEnable) refused_at = e.answered;
      if (refused_at >= 0 && e.cmd.op inside {OpCfgWrite, OpCtlWrite}) begin
        undo_writes++;
        sx_tb_log::check("undo write taken", e.status == AdmitAccepted, $sformatf(
                         "undo of word 0x%02h answered %0d", e.cmd.word, e.status));
      end
    end
    sx_tb_log::check("undo writes", undo_writes == h.undo_writes, $sformatf(
                     "%0d undo writes, model %0d", undo_writes, h.undo_writes));
    env.bus[0].rd_expect(AddrCost, 32'd8, "COST after the refused hand-overs");
    run_ms(1.0);
    own.replay();
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = busy_step == 9 && quota_step == 17 && undo_writes == 8 && own.search_closed >= 8 &&
        sx_tb_cmd_log::orphans == 0;
    sx_tb_log::check("refusals reached", ok, $sformatf(
                     "busy step %0d, quota step %0d, %0d undo writes, %0d search control writes to a closed-loop channel",
                     busy_step,
                     quota_step,
                     undo_writes,
                     own.search_closed
                     ));
    return ok && valid_dumps(busy_chan, 1);
  endfunction
endclass

// Lost intervals: the owner's count, cause and flag follow the epochs that
// have no tracking record, and the other client sees none of it
class sx_tb_test_rel_lost extends sx_tb_test_release;
  sx_tb_chan lossy[$];
  sx_tb_chan quiet[$];
  int lost_expected[2];
  bit [31:0] lost_read[2];
  bit [31:0] status_read[2];
  bit irq_seen[2];
  int flags;
  sx_tb_record quiet_records[$];
  int quiet_scored;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // An open-loop channel with a tracking record for every interval
  task open_channel(int client, int rel, int dump_len, int coh_k, output sx_tb_chan ch);
    sx_tb_chan_spec s = spec(1'b0, 1'b0, 1023, dump_len, 2, 300.0 * rel - 500.0, 50.0 + 11.3 * rel);
    s.add_satellite = 1'b0;
    s.coh_k = coh_k;
    env.add_spec(s);
    env.program_channel(client, rel, s, env.sats[$], ch, 6);
    env.page_write(ch, PageLoop, sx_tb_trk_test::loop_word(0, 0, 0, 4, 0), 1'b1);
    env.enable_channel(ch);
  endtask

  // Intervals of a tenure without a tracking record, and the flag on the
  // first record after each run of them. An interval starts with every dump
  // whose epoch is a multiple of K and needs its K dumps. Returns the
  // intervals lost up to the last record.
  function int score(sx_tb_chan ch, output int runs);
    sx_tb_record recs[$];
    longint starts[$];
    longint have[longint];
    int k_epochs = int'(ch.mirror.cfg.coh_k);
    int lost = 0;
    int at = 0;
    runs = 0;
    trk_records(ch, recs);
    foreach (ch.observed[k]) have[ch.observed[k].epoch()] = 1;
    foreach (ch.observed[k]) begin
      longint e = ch.observed[k].epoch();
      bit whole = e % k_epochs == 0;
      for (int j = 1; j < k_epochs; j++) whole &= have.exists(e + j);
      if (whole) starts.push_back(e);
    end
    foreach (recs[k]) begin
      int missing = 0;
      while (at < starts.size() && starts[at] < recs[k].epoch()) begin
        missing++;
        at++;
      end
      if (at < starts.size() && starts[at] == recs[k].epoch()) at++;
      sx_tb_log::check("lost interval flag", recs[k].data[TrkLostBit] == (missing > 0), $sformatf(
                       "%s gen %0d record of epoch %0d: flag %0d after %0d missing intervals",
                       ch.name,
                       ch.gen,
                       recs[k].epoch(),
                       recs[k].data[TrkLostBit],
                       missing
                       ));
      if (recs[k].data[TrkLostBit]) flags++;
      if (missing > 0) runs++;
      lost += missing;
    end
    return lost;
  endfunction

  task read_reports();
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd(AddrLostIntervals, lost_read[c]);
      env.bus[c].rd(AddrIrqStatus, status_read[c]);
      irq_seen[c] = vifs.ctl.irq[c];
    end
  endtask

  virtual task run();
    sx_tb_chan ch;
    build(SigRandom);
    start_release(188, 188, 400);
    for (int k = 0; k < 2; k++) begin
      open_channel(0, k, 33, 1, ch);
      lossy.push_back(ch);
    end
    open_channel(1, 0, 1023, 1, ch);
    quiet.push_back(ch);
    open_channel(1, 1, 341, 2, ch);
    quiet.push_back(ch);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h1 << IrqIntervalLost);
    run_ms(0.4);

    // Client 1's channels finish at most one interval each while the intake
    // is held, which its queue entry keeps
    hold_intake(1'b1);
    run_ms(0.06);
    hold_intake(1'b0);
    run_ms(0.3);
    hold_intake(1'b1);
    run_ms(0.3);
    hold_intake(1'b0);
    run_ms(0.4);
    read_reports();
    env.finish();

    foreach (lossy[k]) begin
      int runs;
      int lost = score(lossy[k], runs);
      lost_expected[0] += lost;
      // One run of losses at most per hold
      sx_tb_log::check("intervals lost", lost >= 4 && runs >= 1 && runs <= 2, $sformatf(
                       "%s: %0d intervals lost in %0d runs", lossy[k].name, lost, runs));
    end
    foreach (quiet[k]) begin
      int runs;
      lost_expected[1] += score(quiet[k], runs);
      trk_records(quiet[k], quiet_records);
      quiet_scored += quiet_records.size();
    end
    sx_tb_log::info($sformatf(
                    "lost intervals: client 0 %0d (LOST_INTERVALS %0d, %0d flagged records), client 1 %0d in %0d records (LOST_INTERVALS %0d)",
                    lost_expected[0],
                    lost_read[0],
                    flags,
                    lost_expected[1],
                    quiet_scored,
                    lost_read[1]
                    ));
    check_reports();
  endtask

  function void check_reports();
    for (int c = 0; c < 2; c++) begin
      sx_tb_log::check(
          "LOST_INTERVALS", lost_read[c] == 32'(lost_expected[c]), $sformatf(
          "client %0d reads %0d, %0d intervals without a record", c, lost_read[c], lost_expected[c]
          ));
      sx_tb_log::check(
          "interval lost cause", status_read[c][IrqIntervalLost] == (lost_expected[c] > 0),
          $sformatf(
          "client %0d IRQ_STATUS 0x%03h with %0d lost", c, status_read[c], lost_expected[c]));
    end
    // Only cause 10 is enabled in these tests
    for (int c = 0; c < 2; c++) begin
      sx_tb_log::check("interrupt line", irq_seen[c] == (lost_expected[c] > 0), $sformatf(
                       "client %0d irq_o %0d with %0d lost", c, irq_seen[c], lost_expected[c]));
    end
    sx_tb_log::check("other client quiet",
                     lost_expected[1] == 0 && status_read[1][IrqIntervalLost] == 1'b0, $sformatf(
                     "client 1 lost %0d, IRQ_STATUS 0x%03h", lost_expected[1], status_read[1]));
  endfunction

  virtual function bit reached();
    bit ok = lost_expected[0] >= 8 && flags >= 2 && lost_read[0] == 32'(lost_expected[0]) &&
        quiet_scored >= 3;
    ok &= valid_dumps(quiet[1], 2);
    sx_tb_log::check("lost intervals reached", ok, $sformatf(
                     "%0d lost, %0d flagged records, %0d records of client 1",
                     lost_expected[0],
                     flags,
                     quiet_scored
                     ));
    return ok;
  endfunction
endclass

// A channel disabled and enabled again while an interval of its old
// generation waits in the queue: no loss is counted and no record of the new
// generation carries the flag
class sx_tb_test_rel_lost_reenable extends sx_tb_test_rel_lost;
  sx_tb_chan first_use;
  sx_tb_chan second_use;
  longint held_epoch[$];
  bit held_kept;
  bit held_dropped;
  int new_records;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Last raw sample of each epoch from the enable words: every D chips of
  // the code, counted from the start block
  function void boundaries(sx_tb_chan ch, int count, ref longint out[$]);
    longint rate = longint'(ch.mirror.ctl.code_rate);
    longint phase = (longint'(ch.mirror.cfg.init_chip) << 32) + longint'(ch.mirror.cfg.init_frac);
    longint step = (longint'(ch.mirror.cfg.dump_len_m1) + 1) << 32;
    longint next = (phase / step + 1) * step;
    longint base = ch.start_block * BlockSamples;
    out.delete();
    for (int k = 0; k < count; k++) begin
      out.push_back(base + (next - phase + rate - 1) / rate - 1);
      next += step;
    end
  endfunction

  // Until the dump of an epoch that ends at sample idx has certainly reached
  // the discriminator
  task wait_dump(longint idx);
    env.fe.wait_index(idx + 1);
    repeat (7500) @(posedge vifs.ctl.clk);
  endtask

  virtual task run();
    sx_tb_chan ch;
    longint ends[$];
    longint now;
    int k0 = 0;
    build(SigRandom);
    start_release(188, 188, 400);
    open_channel(0, 2, 33, 1, first_use);
    lossy.push_back(first_use);
    open_channel(1, 0, 1023, 1, ch);
    quiet.push_back(ch);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h1 << IrqIntervalLost);
    run_ms(0.3);

    // Two intervals after the hold: one held as a result, one queued
    boundaries(first_use, 64, ends);
    now = env.fe.index_now();
    while (ends[k0] < now + 300) k0++;
    wait_dump(ends[k0]);
    hold_intake(1'b1);
    wait_dump(ends[k0+2]);
    env.timed_disable(first_use);
    sx_tb_log::check(
        "disable before the next interval", env.fe.index_now() < ends[k0+3] - 256, $sformatf(
        "disable at sample %0d, next epoch ends at %0d", env.fe.index_now(), ends[k0+3]));
    wait_drained(first_use);

    // The new generation's first interval finishes with the old one queued
    second_use = next_tenure(first_use);
    second_use.start_block = env.fe.block_now() + 3;
    env.page_write(second_use, PageStart, 32'(second_use.start_block), 1'b1);
    env.enable_channel(second_use);
    lossy.push_back(second_use);
    boundaries(second_use, 4, ends);
    wait_dump(ends[0]);
    hold_intake(1'b0);
    sx_tb_log::check(
        "release before the second interval", env.fe.index_now() < ends[1] - 256, $sformatf(
        "release at sample %0d, second epoch ends at %0d", env.fe.index_now(), ends[1]));
    run_ms(0.3);
    read_reports();
    env.finish();
    check_generations(k0);
    for (int c = 0; c < 2; c++) lost_expected[c] = 0;
    check_reports();
  endtask

  // The old generation keeps the held result and loses the queued interval
  // to the enable; the new one has a record for every dump, none flagged
  function void check_generations(int k0);
    sx_tb_record recs[$];
    longint epochs[$];
    foreach (first_use.observed[k]) epochs.push_back(first_use.observed[k].epoch());
    trk_records(first_use, recs);
    // The queued interval is the last dump of the old generation
    if (epochs.size() >= 2) begin
      foreach (recs[r]) begin
        if (recs[r].epoch() == epochs[epochs.size()-2]) held_kept = 1'b1;
      end
      held_dropped = 1'b1;
      foreach (recs[r]) if (recs[r].epoch() == epochs[$]) held_dropped = 1'b0;
    end
    sx_tb_log::check("held result kept", held_kept,
                     "no record for the result held in the update stage");
    sx_tb_log::check("queued interval dropped at the enable", held_dropped,
                     "the old generation's queued interval has a record");
    trk_records(second_use, recs);
    new_records = recs.size();
    sx_tb_log::check("new generation complete",
                     recs.size() > 0 && second_use.observed.size() > 0 &&
                     recs[0].epoch() == second_use.observed[0].epoch(),
                     $sformatf("%0d records of the new generation", recs.size()));
    foreach (recs[r]) begin
      sx_tb_log::check("no flag on the new generation", !recs[r].data[TrkLostBit], $sformatf(
                       "record of epoch %0d carries the lost flag", recs[r].epoch()));
    end
  endfunction

  virtual function bit reached();
    bit ok = held_kept && held_dropped && new_records >= 4 && lost_read[0] == 0;
    sx_tb_log::check(
        "pending interval at the enable reached", ok, $sformatf(
        "held kept %0d, queued dropped %0d, %0d new records", held_kept, held_dropped, new_records
        ));
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_release_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "rel_handover_closed": begin
      sx_tb_test_rel_closed test = new(vifs, seed, name, 1'b0);
      return test;
    end
    "rel_handover_late_loop": begin
      sx_tb_test_rel_late_loop test = new(vifs, seed, name);
      return test;
    end
    "rel_handover_ramp": begin
      sx_tb_test_rel_closed test = new(vifs, seed, name, 1'b1);
      return test;
    end
    "rel_handover_refusals": begin
      sx_tb_test_rel_refusals test = new(vifs, seed, name);
      return test;
    end
    "rel_lost_overrun": begin
      sx_tb_test_rel_lost test = new(vifs, seed, name);
      return test;
    end
    "rel_lost_reenable": begin
      sx_tb_test_rel_lost_reenable test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
