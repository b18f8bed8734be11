// Environment: drivers, memory, rings, model and the end-of-run comparison

// Samples from the last sample of a block at the front-end port to its post
// in the scheduler, with margin for the FIFO crossing
localparam longint PostLag = 16;

// An ingest event we expect both clients to receive
class sx_tb_event_expect;
  event_kind_e kind;
  longint index_lo;
  longint index_hi;
  longint count;
  longint end_lo;
  longint end_hi;
endclass

class sx_tb_env;
  virtual sx_tb_ctl_if ctl;

  sx_tb_axil bus[2];
  sx_tb_axi_mem mem;
  sx_tb_fe fe;
  sx_signal sig;
  sx_rng rng;
  sx_tb_ring_reader ring[2];
  semaphore poll_lock[2];

  sx_ref_code_mem code;
  sx_ref_samples samples;
  sx_ref_engine engine;
  sx_ref_admission admission;
  part_t part;

  sx_tb_chan chans[$];
  sx_tb_chan_spec specs[$];
  sx_sat sats[$];
  int code_next[2];
  sx_tb_event_expect events[$];
  sx_tb_tick_plan tick_plan[2];
  longint tick_settled_block = -1;

  // Sample ranges that a gap may have taken, as first index and count, and
  // blocks voided by a front-end restart
  longint lost_first[$];
  longint lost_count[$];
  longint void_blocks[$];

  bit check_latency = 1'b1;

  // Channel split and bus weights that boot locks in
  int boot_split = 64;
  int bus_weight[2] = '{1, 1};
  bit drop_tolerant[2];
  bit tail_drops[2];
  int drop_windows_allowed = 1;
  bit ignore_client[2];
  longint seed;
  int first_segment;
  int tracking_records;
  int search_records;
  int dumps_compared;
  int dumps_valid;
  int dumps_span;
  int latency_checked;
  int latency_unmeasured;
  int enable_busy;
  int moves;
  int moves_taken;
  int disables_during_move;
  int admit_decisions;
  int admit_decisions_open;
  int admit_busy;
  int admit_busy_open;
  longint latency_max[2];
  longint written_max[2];
  int events_compared;

  function new(virtual sx_tb_ctl_if ctl, virtual sx_tb_axil_if lite0, virtual sx_tb_axil_if lite1,
               virtual sx_tb_axi_if axi, virtual sx_tb_fe_if fe_vif, longint seed, sig_mode_e mode);
    this.ctl = ctl;
    this.seed = seed;
    rng = new(seed);
    sig = new(mode, seed);
    bus[0] = new(lite0, 0);
    bus[1] = new(lite1, 1);
    mem = new(axi, ctl);
    fe = new(fe_vif, ctl, sig);
    for (int c = 0; c < 2; c++) begin
      ring[c] = new(bus[c], mem, ctl, c);
      poll_lock[c] = new(1);
    end
    new_phase();
  endfunction

  // Model state for a fresh time base, after power-on or a core reset
  function void new_phase();
    code = new();
    samples = new();
    engine = new(code, samples);
    admission = new();
    moves_taken = 0;
    part = admission.part;
    engine.part = part;
    chans.delete();
    events.delete();
    lost_first.delete();
    lost_count.delete();
    void_blocks.delete();
    code_next = '{0, 0};
    for (int c = 0; c < 2; c++) tick_plan[c] = new();
    first_segment = fe.segments.size();
    for (int c = 0; c < 2; c++) begin
      ring[c].records.delete();
      ring[c].rd = 0;
      ring[c].enabled = 1'b0;
    end
  endfunction

  task start();
    bus[0].idle();
    bus[1].idle();
    fork
      fe.run();
      mem.run();
    join_none
  endtask

  task power_on();
    repeat (4) @(posedge ctl.fe_clk);
    ctl.fe_rst_n <= 1'b1;
    repeat (20) @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    repeat (4) @(posedge ctl.clk);
  endtask

  // Ring readers in the background, as client software would run
  task start_readers(int poll_cycles = 400);
    for (int c = 0; c < 2; c++) begin
      automatic int client = c;
      ring[client].poll_cycles = poll_cycles;
      fork
        reader_loop(client);
      join_none
    end
  endtask

  // A loop left over from an earlier start ends at its next wake-up
  task reader_loop(int client);
    int run = ++ring[client].runs;
    ring[client].running = 1'b1;
    while (ring[client].running && ring[client].runs == run) begin
      repeat (ring[client].poll_cycles) @(posedge ctl.clk);
      if (ring[client].running && ring[client].runs == run && ctl.rst_n) poll(client);
    end
  endtask

  task poll(int client);
    poll_lock[client].get();
    ring[client].poll();
    poll_lock[client].put();
  endtask

  // One client's reader alone, so its ring fills while the other keeps reading
  task pause_reader(int client);
    ring[client].stop();
    poll_lock[client].get();
    poll_lock[client].put();
  endtask

  task resume_reader(int client);
    fork
      reader_loop(client);
    join_none
  endtask

  task stop_readers();
    for (int c = 0; c < 2; c++) ring[c].stop();
    for (int c = 0; c < 2; c++) begin
      poll_lock[c].get();
      poll_lock[c].put();
    end
  endtask

  // Partition, memory windows and lock through client 0
  task lock_partition(int chan_split = 64, int quota0 = 188, int quota1 = 188,
                      int code_split = 16384);
    bus[0].wr(AddrPartChan, 32'(chan_split));
    bus[0].wr(AddrPartQuota0, 32'(quota0));
    bus[0].wr(AddrPartQuota1, 32'(quota1));
    bus[0].wr(AddrPartCode, 32'(code_split));
    bus[0].wr(AddrPartMem0Base, WindowBase[0]);
    bus[0].wr(AddrPartMem0Limit, WindowLimit[0]);
    bus[0].wr(AddrPartMem1Base, WindowBase[1]);
    bus[0].wr(AddrPartMem1Limit, WindowLimit[1]);
    if (bus_weight[0] != 1 || bus_weight[1] != 1) begin
      bus[0].wr(AddrPartBusW, 32'(bus_weight[0]) | (32'(bus_weight[1]) << 8));
    end
    bus[0].wr(AddrLock, 32'h1);
    bus[0].rd_expect(AddrLock, 32'h1, "LOCK");
    part.locked = 1'b1;
    part.chan_split = (ChanW + 1)'(chan_split);
    part.quota0 = QuarterW'(quota0);
    part.quota1 = QuarterW'(quota1);
    part.code_split = (CodeAddrW + 1)'(code_split);
    engine.part = part;
    admission.part = part;
  endtask

  task open_rings(int log2_size = 10);
    ring[0].open(WindowBase[0], log2_size);
    ring[1].open(WindowBase[1], log2_size);
  endtask

  function int code_words(int client);
    return client ? int'(CodeWords) - int'(part.code_split) : int'(part.code_split);
  endfunction

  function int chan_abs(int client, int rel);
    return client ? int'(part.chan_split) + rel : rel;
  endfunction

  // Writes a code into the client's partition and into the model; returns the relative base
  task load_code(int client, bit chips[], output int rel_base);
    int words = (chips.size() + 31) / 32;
    int global_base;
    rel_base = code_next[client];
    code_next[client] += words;
    global_base = (client ? int'(part.code_split) : 0) + rel_base;
    code.place(global_base, chips);
    for (int w = 0; w < words; w++) begin
      bus[client].wr(AddrCodeMem + 20'(4 * (rel_base + w)), code.word[global_base+w], RespOkay,
                     "code word");
    end
  endtask

  // Satellites must be in the signal before its first sample is made
  function sx_sat plan_satellite(sx_tb_chan_spec spec);
    sx_sat sat = new();
    sat.random_codes(rng, spec.code_len, spec.sec_len > 1 ? spec.sec_len : 0, 0,
                     spec.with_data_code);
    sat.boc = spec.boc;
    sat.doppler = spec.doppler;
    sat.doppler_rate = spec.doppler_rate;
    sat.code_phase = spec.code_phase;
    sat.carr_phase = real'(rng.below(1000)) / 1000.0;
    sat.cn0 = spec.cn0;
    if (spec.add_satellite) sig.add_sat(sat);
    return sat;
  endfunction

  // Page write with the response the model expects
  task page_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, bit setup);
    bit ok = ch.mirror.write_reg(page_word(offset), data);
    bus[ch.client].wr(page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
                      "%s page 0x%02h", ch.name, offset));
    if (!ok) return;
    if (setup) begin
      ch.setup_offset.push_back(offset);
      ch.setup_data.push_back(data);
    end
  endtask

  // Live write placed in the middle of a block, after the previous block's
  // round has read its contexts and before this block's round starts
  task timed_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data);
    longint block;
    bit ok;
    fe.wait_block_offset(96);
    block = fe.block_now();
    ok = ch.mirror.write_reg(page_word(offset), data);
    bus[ch.client].wr(page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
                      "%s live page 0x%02h", ch.name, offset));
    sx_tb_log::check("bench write timing", fe.block_now() == block && fe.index_now() % 256 < 224,
                     $sformatf("%s write at block %0d finished late", ch.name, block));
    if (ok) begin
      ch.live_offset.push_back(offset);
      ch.live_data.push_back(data);
      ch.live_block.push_back(block);
    end
  endtask

  // Channel page, codes and NCO words; the channel is not enabled yet
  task program_channel(int client, int rel, sx_tb_chan_spec spec, sx_sat sat, output sx_tb_chan ch,
                       input int start_margin = 5, input int predicted_phase = 0);
    int prim_base;
    int data_base;
    int sec_base;
    int sec_len;
    bit zero_chip[] = new[1];
    longint code_rate;
    longint init_chip;
    longint init_frac;
    longint init_sec;
    longint init_carr;
    longint carr_freq;
    longint carr_rate;

    ch = new(client, rel, chan_abs(client, rel), code_words(client));
    chans.push_back(ch);

    load_code(client, sat.code, prim_base);
    if (sat.data_code.size() > 0) load_code(client, sat.data_code, data_base);
    else data_base = prim_base;
    if (sat.sec.size() > 0) begin
      load_code(client, sat.sec, sec_base);
      sec_len = sat.sec.size();
    end else begin
      zero_chip[0] = 1'b0;
      load_code(client, zero_chip, sec_base);
      sec_len = 1;
    end

    ch.start_block = fe.block_now() + start_margin;
    ch.decim = spec.decim;
    if (spec.decim && spec.align_group) begin
      while (int'((ch.start_block + 3) % 4) != predicted_phase) ch.start_block++;
    end
    if (spec.direct) begin
      code_rate = spec.code_rate;
      init_chip = spec.init_chip;
      init_frac = spec.init_frac;
      init_sec  = 0;
      init_carr = 0;
      carr_freq = spec.carr_freq;
      carr_rate = spec.carr_rate;
    end else begin
      nco_for(sat, ch.start_block, code_rate, init_chip, init_frac, init_sec, init_carr, carr_freq,
              carr_rate);
    end

    page_write(ch, PageMode, {29'h0, spec.decim, spec.pilot, spec.boc}, 1'b1);
    page_write(ch, PagePrim, 32'(prim_base) | (32'(spec.code_len - 1) << 16), 1'b1);
    page_write(ch, PageData, 32'(data_base), 1'b1);
    page_write(ch, PageSec, 32'(sec_base) | (32'(sec_len - 1) << 16), 1'b1);
    page_write(ch, PageDump, 32'(spec.dump_len - 1), 1'b1);
    page_write(ch, PageInitCode, 32'(init_chip) | (32'(init_sec) << 16), 1'b1);
    page_write(ch, PageInitFrac, 32'(init_frac), 1'b1);
    page_write(ch, PageInitCarr, 32'(init_carr), 1'b1);
    page_write(ch, PageStart, 32'(ch.start_block), 1'b1);
    page_write(ch, PageTrack, 32'(spec.taps_n) | (32'(spec.coh_k) << 3) | (32'h1 << 8), 1'b1);
    page_write(ch, PageFreqLo, carr_freq[31:0], 1'b1);
    page_write(ch, PageFreqHi, {16'h0, carr_freq[47:32]}, 1'b1);
    page_write(ch, PageRate, carr_rate[31:0], 1'b1);
    page_write(ch, PageCodeRate, code_rate[31:0], 1'b1);
  endtask

  // NCO words that follow a satellite from the first sample of a block
  function void nco_for(sx_sat sat, longint block, output longint code_rate,
                        output longint init_chip, output longint init_frac, output longint init_sec,
                        output longint init_carr, output longint carr_freq,
                        output longint carr_rate);
    sx_tb_segment segment = fe.segments[$];
    real cycle_at;
    real t;
    real excess;
    real chips;
    real cycles;
    real doppler_now;
    real len = real'(sat.code.size());
    real periods;
    // The band-limit filter delays the satellites by half its length
    cycle_at = real'(block * BlockSamples - segment.base + segment.first_cycle);
    if (sig.band_limit) cycle_at -= 15.0;
    t = cycle_at / SampleRate;
    excess = sat.doppler * t + 0.5 * sat.doppler_rate * t * t;
    chips = sat.code_phase + ChipRate * (t + excess / CarrierL1);
    periods = $floor(chips / len);
    chips = chips - len * periods;
    init_chip = longint'($floor(chips));
    init_frac = longint'($floor((chips - $floor(chips)) * 4294967296.0));
    if (init_chip >= longint'(len)) init_chip = 0;
    init_sec = sat.sec.size() > 0 ? longint'(periods) % sat.sec.size() : 0;
    if (init_sec < 0) init_sec += sat.sec.size();
    cycles = sat.carr_phase + excess;
    init_carr = longint'($floor((cycles - $floor(cycles)) * 4294967296.0)) & 64'hFFFF_FFFF;
    doppler_now = sat.doppler + sat.doppler_rate * t;
    code_rate = longint
        '($floor(4294967296.0 * ChipRate * (1.0 + doppler_now / CarrierL1) / SampleRate + 0.5));
    carr_freq = longint'($floor(doppler_now / SampleRate * 281474976710656.0 + 0.5));
    carr_rate = longint
        '($floor(sat.doppler_rate * 256.0 / SampleRate / SampleRate * 281474976710656.0 + 0.5));
  endfunction

  // Code chips of a satellite at a raw sample, as the channel set-up derives them
  function real sat_chips(sx_sat sat, longint index);
    longint code_rate;
    longint init_chip;
    longint init_frac;
    longint init_sec;
    longint init_carr;
    longint carr_freq;
    longint carr_rate;
    longint block = index / BlockSamples;
    nco_for(sat, block, code_rate, init_chip, init_frac, init_sec, init_carr, carr_freq, carr_rate);
    return real'(init_chip) + real'(init_frac) / 4294967296.0 +
        real'(code_rate) / 4294967296.0 * real'(index - block * BlockSamples);
  endfunction

  // Model rebalancer stepped to the rounds that surely started before the
  // sample index, and the moves that switched copied to their channels
  function void rebalance_sync(longint index);
    if (index >= 0) admission.advance(floor_div(index - PostLag, BlockSamples) - 1);
    take_moves();
  endfunction

  function void take_moves();
    while (moves_taken < admission.log.size()) begin
      sx_ref_move_t m = admission.log[moves_taken];
      sx_tb_chan mover = null;
      moves_taken++;
      foreach (chans[j]) begin
        if (chans[j].abs == m.chan && chans[j].enabled && chans[j].disable_block < 0) begin
          mover = chans[j];
        end
      end
      if (mover == null) begin
        sx_tb_log::error($sformatf("rebalance moves channel %0d, unknown to the bench", m.chan));
        continue;
      end
      mover.move_block.push_back(m.switch_block + 1);
      mover.move_phase.push_back(m.to);
      mover.short_block.push_back(m.short_block);
      mover.phase = m.to;
      moves++;
      sx_tb_log::info($sformatf(
                      "%s moves from phase %0d to %0d in round %0d, short visit in round %0d",
                      mover.name,
                      m.from,
                      m.to,
                      m.switch_block,
                      m.short_block
                      ));
    end
  endfunction

  // Model outcome of an enable decided between sample indices first and
  // last. A short visit may write back in the round of its block, so while
  // that round may have started and the next surely has not, the answer can
  // come from either side of the plan step that follows the writeback.
  function admit_e score_enable(sx_tb_chan ch, longint first, longint last, admit_e got);
    longint sure = floor_div(first - PostLag, BlockSamples) - 1;
    longint maybe = floor_div(last, BlockSamples) - 1;
    bit open[2];
    admit_e want = admission.check_enable(ch.abs, ch.mirror.cfg, ch.mirror.ctl);
    for (int k = 0; k < 2; k++) begin
      open[k] = admission.balance[k] == BalanceShort && admission.move[k].short_block <= maybe &&
          admission.move[k].short_block + 1 > sure;
    end
    if (open[0] || open[1]) begin
      admit_decisions_open++;
      if (got == AdmitBusy) admit_busy_open++;
      if (got != want) begin
        for (int k = 0; k < 2; k++) if (open[k]) admission.short_done(1'(k));
        take_moves();
        want = admission.check_enable(ch.abs, ch.mirror.cfg, ch.mirror.ctl);
      end
    end
    admit_decisions++;
    if (got == AdmitBusy) admit_busy++;
    return want;
  endfunction

  // Enable with the admission outcome the model expects. With retry_busy a
  // busy answer is retried once a block, each answer against the model.
  task enable_channel(sx_tb_chan ch, bit retry_busy = 1'b0);
    admit_e expect_status;
    bit [31:0] status;
    bit [31:0] state;
    int resp;
    int tries = 0;
    forever begin
      ch.enable_index = fe.index_now();
      rebalance_sync(ch.enable_index);
      bus[ch.client].write(AddrChEnable, 32'(ch.rel), resp);
      bus[ch.client].rd(AddrAdmitStatus, status);
      expect_status = score_enable(ch, ch.enable_index, fe.index_now(), admit_e'(status[2:0]));
      if (expect_status == AdmitAccepted)
        void'(admission.enable_chan(ch.abs, ch.mirror.cfg, ch.mirror.ctl));
      sx_tb_log::check("register write response",
                       resp == (expect_status == AdmitAccepted ? RespOkay : RespSlverr), $sformatf(
                       "enable of %s: response %0d, model status %0d", ch.name, resp, expect_status
                       ));
      sx_tb_log::check(
          "register read value", status == 32'(expect_status), $sformatf(
          "enable of %s: ADMIT_STATUS %0d, expected %0d", ch.name, status, expect_status));
      if (!retry_busy || expect_status != AdmitBusy || status != 32'(AdmitBusy) || tries == 40) begin
        break;
      end
      tries++;
      enable_busy++;
      wait_blocks(1);
      fe.wait_block_offset(32);
    end
    if (expect_status != AdmitAccepted) return;
    ch.gen = admission.gen[ch.abs];
    ch.phase = admission.phase[ch.abs];
    ch.enable_phase = ch.phase;
    ch.mirror.enabled(ch.gen);
    ch.enabled = 1'b1;
    ch.enable_block = fe.block_now();
    ch.enable_done_index = fe.index_now();
    sx_tb_log::check(
        "bench start margin", ch.start_block >= ch.enable_block + 2, $sformatf(
        "%s enabled in block %0d, start block %0d", ch.name, ch.enable_block, ch.start_block));
    bus[ch.client].rd(page_addr(ch.rel, PageState), state);
    sx_tb_log::check("channel state",
                     state[0] == 1'b1 && state[1] == 1'b0 &&
                     state[5:2] == ch.gen && (!ch.decim || state[7:6] == 2'(ch.phase)),
                     $sformatf(
                     "%s STATE 0x%02h, expected enabled, gen %0d, phase %0d",
                     ch.name,
                     state[7:0],
                     ch.gen,
                     ch.phase
                     ));
  endtask

  // Disable placed in the middle of a block, after the round of the block
  // before has started and before the next round starts, so a move it
  // plans waits for the next round of its old phase from this block on.
  // The response alone tells the outcome, so an enable can follow within
  // the rebalance.
  task timed_disable(sx_tb_chan ch);
    admit_e expect_status;
    longint block;
    int resp;
    int planned;
    if (fe.index_now() < 0 || fe.index_now() % BlockSamples < 32 ||
        fe.index_now() % BlockSamples > 200) begin
      fe.wait_block_offset(32);
    end
    block = fe.block_now();
    rebalance_sync(fe.index_now());
    // The short visit of a move is issued somewhere in its round, so a
    // disable of the moving channel then may or may not drop the move
    if (ch.decim && admission.balance[ch.client] == BalanceShort &&
        admission.move[ch.client].chan == ch.abs &&
        admission.move[ch.client].short_block == block - 1) begin
      sx_tb_log::error($sformatf(
                       "bench timing: %s disabled in the round of its short visit", ch.name));
    end
    planned = admission.planned[ch.client];
    if (ch.decim && admission.balancing(1'(ch.client))) disables_during_move++;
    expect_status = admission.disable_chan(ch.abs);
    ch.disable_index = fe.index_now();
    ch.disable_cycle = ctl.core_cycles;
    bus[ch.client].write(AddrChDisable, 32'(ch.rel), resp);
    sx_tb_log::check(
        "register write response", resp == (expect_status == AdmitAccepted ? RespOkay : RespSlverr),
        $sformatf("disable of %s: response %0d, model status %0d", ch.name, resp, expect_status));
    sx_tb_log::check("bench disable timing",
                     fe.block_now() == block && fe.index_now() % BlockSamples < 240, $sformatf(
                     "%s disable in block %0d finished late", ch.name, block));
    if (expect_status != AdmitAccepted) return;
    ch.disable_block = block;
    ch.mirror.disabled();
    if (admission.planned[ch.client] != planned) begin
      sx_ref_move_t ahead[$];
      admission.rebalance(1'(ch.client), ahead);
      sx_tb_log::info($sformatf(
                      "client %0d plans to move channel %0d from phase %0d to %0d in block %0d, %0d moves ahead",
                      ch.client,
                      admission.move[ch.client].chan,
                      admission.move[ch.client].from,
                      admission.move[ch.client].to,
                      block,
                      ahead.size()
                      ));
    end
  endtask

  // Plans, programs and enables the channels of specs in order; satellites
  // must already be planned
  task bring_up(int clients[], int rels[], output sx_tb_chan out[$]);
    int load[2][4] = admission.phase_count;
    out.delete();
    foreach (specs[k]) begin
      sx_tb_chan ch;
      int phase = 0;
      // Least loaded phase of the client, lowest on a tie, as the enable will pick it
      if (specs[k].decim) begin
        for (int p = 1; p < 4; p++) if (load[clients[k]][p] < load[clients[k]][phase]) phase = p;
        load[clients[k]][phase]++;
      end
      program_channel(clients[k], rels[k], specs[k], sats[k], ch, 5, phase);
      out.push_back(ch);
    end
    foreach (out[k]) enable_channel(out[k]);
    sx_tb_log::info($sformatf("%0d channels enabled, block %0d", out.size(), fe.block_now()));
  endtask

  function void add_spec(sx_tb_chan_spec spec);
    specs.push_back(spec);
    sats.push_back(plan_satellite(spec));
  endfunction

  // Until both rebalancers have released their held charge
  task wait_rebalance();
    forever begin
      rebalance_sync(fe.index_now());
      if (!admission.balancing(1'b0) && !admission.balancing(1'b1)) break;
      wait_blocks(1);
      fe.wait_block_offset(32);
    end
  endtask

  task stop_core_clock(longint fe_cycles);
    ctl.core_run = 1'b0;
    repeat (fe_cycles) @(posedge ctl.fe_clk);
    ctl.core_run = 1'b1;
  endtask

  task wait_blocks(int blocks);
    longint target = fe.block_now() + blocks;
    while (fe.block_now() < target) @(posedge ctl.fe_clk);
  endtask

  // Interrupt cause as seen in IRQ_STATUS and on irq_o, then cleared
  task check_irq_cause(int client, int cause, string what);
    bit [31:0] status;
    bit [31:0] enable;
    bus[client].rd(AddrIrqStatus, status);
    bus[client].rd(AddrIrqEnable, enable);
    sx_tb_log::check(
        "interrupt cause", status[cause] == 1'b1, $sformatf(
        "client %0d IRQ_STATUS 0x%02h without cause %0d (%s)", client, status, cause, what));
    if (enable[cause]) begin
      sx_tb_log::check("interrupt line", ctl.irq[client] == 1'b1, $sformatf(
                       "client %0d irq_o low with cause %0d enabled and set", client, cause));
    end
    bus[client].wr(AddrIrqStatus, 32'h1 << cause);
  endtask

  // Waits for the restart event and fixes the index base of the segment after it
  task resolve_restart(sx_tb_event_expect expected);
    int seen = 0;
    longint index = -1;
    repeat (200) begin
      repeat (500) @(posedge ctl.clk);
      poll(0);
      foreach (ring[0].records[k]) begin
        if (ring[0].records[k].kind() == RecEvent &&
            ring[0].records[k].event_kind() == EvtFeRestart) begin
          index = ring[0].records[k].event_index();
        end
      end
      if (index >= 0) break;
    end
    sx_tb_log::check("restart event", index >= 0, "no front-end restart event arrived");
    if (index < 0) return;
    sx_tb_log::check(
        "restart index", index >= expected.index_lo && index <= expected.index_hi, $sformatf(
        "restart at sample %0d, expected %0d to %0d", index, expected.index_lo, expected.index_hi));
    foreach (fe.segments[k]) begin
      if (!fe.segments[k].resolved) begin
        fe.segments[k].base = index;
        fe.segments[k].resolved = 1'b1;
      end
    end
    void_blocks.push_back(index / BlockSamples);
  endtask

  // Model input from what the bench presented
  function void feed_samples();
    for (int k = first_segment; k < fe.segments.size(); k++) begin
      sx_tb_segment segment = fe.segments[k];
      longint length = segment.length >= 0 ? segment.length : fe.cycle - segment.first_cycle;
      if (!segment.resolved) begin
        sx_tb_log::error($sformatf("segment %0d has no sample index", k));
        continue;
      end
      for (longint j = 0; j < length; j++) begin
        longint at = segment.first_cycle + j;
        if (fe.valid_at[at]) samples.set(segment.base + j, sig.sample(at));
        else samples.set_missing(segment.base + j, 1);
      end
    end
    foreach (lost_first[k]) samples.set_missing(lost_first[k], lost_count[k]);
    foreach (void_blocks[k]) samples.mark_void(void_blocks[k]);
  endfunction

  // Boundary sample of a visit in the plain case: no init, span or slew.
  // A short visit starts at the channel's next block.
  function int boundary_of(nco_t prior, ctl_t ctl_words, cfg_t cfg, longint block, bit short_group,
                           output longint b0);
    longint m = cfg.decim ? 4 : 1;
    longint cs = longint'(ctl_words.code_rate) * m;
    longint dlen = longint'(cfg.dump_len_m1) + 1;
    longint c0 = longint'(prior.code_chip);
    longint f0 = longint'(prior.code_frac);
    int visit_samples;
    b0 = cfg.decim ? block - 3 : block;
    if (short_group && cfg.decim && longint'(prior.next_block) >= block - 2 &&
        longint'(prior.next_block) <= block) begin
      b0 = longint'(prior.next_block);
    end
    visit_samples = int'(BlockSamples * (block - b0 + 1) / m);
    if (b0 != longint'(prior.next_block) || ctl_words.slew_pending) return -1;
    for (int n = 1; n <= visit_samples; n++) begin
      longint here = (c0 + ((f0 + n * cs) >> 32)) / dlen;
      longint previous = (c0 + ((f0 + (n - 1) * cs) >> 32)) / dlen;
      if (here > previous) return n;
    end
    return 0;
  endfunction

  // Runs the model over every round block up to last_block
  function void predict(longint must_block, longint last_block);
    admission.advance(last_block);
    take_moves();
    foreach (chans[i]) begin
      sx_tb_chan ch = chans[i];
      sx_ref_channel model = new(ch.abs, 1'(ch.client));
      int live = 0;
      ch.clear_prediction();
      if (ignore_client[ch.client]) continue;
      if (!ch.enabled && ch.disable_block < 0) continue;
      model.code_words_owned = code_words(ch.client);
      foreach (ch.setup_offset[k])
      void'(model.write_reg(page_word(ch.setup_offset[k]), ch.setup_data[k]));
      model.enabled(ch.gen);
      for (longint b = ch.enable_block + 1; b <= last_block; b++) begin
        sx_ref_result res;
        nco_t prior;
        bit was_first;
        bit short_group;
        longint b0;
        int boundary;
        longint tick_number;
        int tick_offset;
        while (live < ch.live_block.size() && ch.live_block[live] <= b) begin
          void'(model.write_reg(page_word(ch.live_offset[live]), ch.live_data[live]));
          live++;
        end
        // A disable can meet the round of the block before it either way
        if (ch.disable_block >= 0 && b >= ch.disable_block) break;
        if (!samples.readable(b)) continue;
        if (ch.decim && int'(b % 4) != ch.phase_at(b)) continue;
        prior = model.nco;
        was_first = model.first_visit;
        short_group = ch.short_at(b);
        boundary = was_first ? -1 : boundary_of(prior, model.ctl, model.cfg, b, short_group, b0);
        tick_number = tick_in_visit(ch, model, b, short_group, tick_offset);
        res = model.run(engine, b, tick_number >= 0, tick_offset, short_group);
        if (tick_number >= 0) begin
          ch.tick_result[tick_number] = res;
          ch.tick_block[tick_number]  = b;
        end
        if (short_group && res.mode == VisitCompute) ch.short_visits++;
        foreach (res.dumps[k]) begin
          longint last = -1;
          if (k == res.dumps.size() - 1 && res.mode == VisitCompute && boundary > 0) begin
            last = ch.decim ? 4 * (64 * b0 + boundary - 1) + 3 : BlockSamples * b + boundary - 1;
            if (boundary == 1) ch.boundary_first++;
            if (boundary == BlockSamples) ch.boundary_last++;
          end
          ch.expected.push_back(res.dumps[k]);
          ch.expected_block.push_back(b);
          ch.expected_last.push_back(last);
        end
        if (b <= must_block && (ch.disable_block < 0 || b < ch.disable_block - 1)) begin
          ch.must_count = ch.expected.size();
        end
      end
    end
  endfunction

  // Tick of the channel's client inside the raw samples of the visit of round b
  function longint tick_in_visit(sx_tb_chan ch, sx_ref_channel model, longint b, bit short_group,
                                 output int offset);
    sx_tb_tick_plan plan = tick_plan[ch.client];
    longint b0 = model.cfg.decim ? b - 3 : b;
    longint next = model.first_visit ? longint'(model.cfg.start_block) :
        longint'(model.nco.next_block);
    offset = 0;
    if (plan == null || !plan.configured) return -1;
    if (short_group && model.cfg.decim && next >= b - 2 && next <= b) b0 = next;
    return plan.tick.number_in(b0, b, plan.first_number, offset);
  endfunction

  // A channel enabled again is a new tenure with its own generation
  function sx_tb_chan find_chan(int client, int rel, int gen = -1);
    sx_tb_chan found = null;
    foreach (chans[k]) begin
      if (chans[k].client != client || chans[k].rel != rel) continue;
      if (found == null || int'(chans[k].gen) == gen) found = chans[k];
      if (int'(found.gen) == gen) break;
    end
    return found;
  endfunction

  // Every record of both rings against the model and the invariants
  function void compare();
    sx_tb_record client_events[2][$];
    sx_tb_record ticks[2][$];
    foreach (chans[k]) begin
      chans[k].observed.delete();
      chans[k].observed_second.delete();
    end
    for (int c = 0; c < 2; c++) begin
      foreach (ring[c].records[k]) begin
        sx_tb_record rec = ring[c].records[k];
        if (ignore_client[c] && rec.kind() != RecEvent) continue;
        case (rec.kind())
          RecRawDump: begin
            sx_tb_chan ch = find_chan(c, rec.chan(), rec.gen());
            if (ch == null) begin
              sx_tb_log::error($sformatf(
                               "client %0d raw dump of unknown channel: %s", c, rec.describe()));
            end else if (rec.data[8]) begin
              ch.observed_second.push_back(rec);
            end else begin
              ch.observed.push_back(rec);
            end
          end
          RecEvent: client_events[c].push_back(rec);
          RecTick: ticks[c].push_back(rec);
          RecTracking: tracking_records++;
          RecSearch: search_records++;
          default: begin
            sx_tb_log::error($sformatf("client %0d unexpected record: %s", c, rec.describe()));
          end
        endcase
      end
    end

    foreach (chans[k]) if (!ignore_client[chans[k].client]) compare_chan(chans[k]);
    foreach (chans[k]) if (!drop_tolerant[chans[k].client]) sx_tb_epoch_check::check(chans[k]);
    for (int c = 0; c < 2; c++) begin
      if (ignore_client[c]) continue;
      sx_tb_tick_check::check(c, tick_plan[c], chans, ticks[c], tick_settled_block);
    end
    compare_events(client_events);
    $display(
        "  admission: %0d enable decisions against the model, %0d busy, %0d in a short-visit window (%0d busy)",
        admit_decisions, admit_busy, admit_decisions_open, admit_busy_open);
  endfunction

  function void compare_chan(sx_tb_chan ch);
    int observed = ch.observed.size();
    int next = 0;
    int windows = 0;
    int least;
    ch.matched.delete();
    ch.skipped = 0;

    // Where a ring drops records, each record is looked up further on in the
    // model's list, and the gap flag is checked by check_gap_flags
    for (int k = 0; k < observed; k++) begin
      sx_tb_record rec = ch.observed[k];
      bit [RecordW-1:0] got = rec.data;
      bit [RecordW-1:0] want;
      int at = next;
      bit ok;
      if (drop_tolerant[ch.client]) begin
        got[4] = 1'b0;
        while (at < ch.expected.size() && got != ch.expected[at].raw_record(
            1'b0, 1'b0, chan_t'(ch.rel)
        ))
        at++;
        if (at == ch.expected.size()) at = next;
        if (at > next) begin
          windows++;
          ch.skipped += at - next;
        end
      end
      if (at >= ch.expected.size()) begin
        sx_tb_log::check("dump count", 1'b0, $sformatf(
                         "%s: dump %0d beyond the %0d predicted", ch.name, k, ch.expected.size()));
        break;
      end
      want = ch.expected[at].raw_record(1'b0, 1'b0, chan_t'(ch.rel));
      ok   = got == want;
      sx_tb_log::check("raw dump", ok, $sformatf(
                       "%s dump %0d (round %0d)\n    got  %s\n    want %s",
                       ch.name,
                       k,
                       ch.expected_block[at],
                       rec.describe(),
                       describe_raw(
                           want
                       )
                       ));
      if (!ok && sx_tb_log::errors < 6) begin
        $display("    model: %s", ch.expected[at].sprint());
        for (int j = 0; j < NumTaps; j++) begin
          $display("    slot %0d got %0d,%0d want %0d,%0d", j, $signed(rec.data[80+48*j+:24]),
                   $signed(rec.data[104+48*j+:24]), $signed(want[80+48*j+:24]),
                   $signed(want[104+48*j+:24]));
        end
      end
      if (ch.expected[at].has_second_record() && !drop_tolerant[ch.client]) begin
        bit [RecordW-1:0] second_want = ch.expected[at].raw_second_record(chan_t'(ch.rel));
        bit [RecordW-1:0] second_got = '0;
        if (ch.observed_second.size() != 0) second_got = ch.observed_second.pop_front().data;
        sx_tb_log::check("raw dump data arm", second_got == second_want, $sformatf(
                         "%s dump %0d: second record differs from the model", ch.name, k));
      end
      ch.matched.push_back(at);
      next = at + 1;
      dumps_compared++;
      if (!ch.expected[at].d.invalid) dumps_valid++;
      if (ch.expected[at].d.span) dumps_span++;
      if (check_latency && !ch.expected[at].d.invalid && (ch.expected_last[at] < 0 || fe.cycle_of(
              ch.expected_last[at]
          ) < 0)) begin
        latency_unmeasured++;
      end
      if (check_latency && ch.expected_last[at] >= 0 && !ch.expected[at].d.invalid) begin
        longint cycle = fe.cycle_of(ch.expected_last[at]);
        longint latency;
        longint limit = ch.decim ? 17920 : 7168;
        if (cycle < 0) continue;
        latency = rec.landed_cycle - fe.core_cycle_at[cycle];
        if (rec.written_cycle - fe.core_cycle_at[cycle] > written_max[ch.decim]) begin
          written_max[ch.decim] = rec.written_cycle - fe.core_cycle_at[cycle];
        end
        sx_tb_log::check("dump latency", latency <= limit, $sformatf(
                         "%s dump %0d landed %0d cycles after its last sample (limit %0d)",
                         ch.name,
                         k,
                         latency,
                         limit
                         ));
        latency_checked++;
        if (latency > latency_max[ch.decim]) latency_max[ch.decim] = latency;
      end
    end

    // A ring that drops to the end of the run can lose a channel's last
    // dumps, and the test then accounts for every missing record itself
    least = tail_drops[ch.client] ? 0 : ch.must_count;
    sx_tb_log::check("dump count", next >= least && next <= ch.expected.size(), $sformatf(
                     "%s: %0d dumps reach model position %0d, expected %0d to %0d",
                     ch.name,
                     observed,
                     next,
                     least,
                     ch.expected.size()
                     ));
    sx_tb_log::check("one drop window", windows <= drop_windows_allowed, $sformatf(
                     "%s: records missing in %0d places", ch.name, windows));
  endfunction

  // A client's first record after the drops has the gap flag and no other does
  function void check_gap_flags(int client, longint first_after);
    foreach (ring[client].records[k]) begin
      sx_tb_record rec = ring[client].records[k];
      bit want = rec.seq == first_after;
      sx_tb_log::check(
          "gap flag", rec.gap() == want, $sformatf(
          "client %0d record %0d gap flag %0d: %s", client, rec.seq, rec.gap(), rec.describe()));
    end
  endfunction

  function string describe_raw(bit [RecordW-1:0] data);
    sx_tb_record rec = new();
    rec.data = data;
    return rec.describe();
  endfunction

  function void compare_events(sx_tb_record got[2][$]);
    for (int c = 0; c < 2; c++) begin
      sx_tb_log::check(
          "event count", got[c].size() == events.size(), $sformatf(
          "client %0d received %0d events, expected %0d", c, got[c].size(), events.size()));
      for (int k = 0; k < got[c].size() && k < events.size(); k++) begin
        sx_tb_record rec = got[c][k];
        sx_tb_event_expect want = events[k];
        longint index = rec.event_index();
        longint count = rec.event_count();
        bit ok = rec.event_kind() == want.kind && index >= want.index_lo && index <= want.index_hi;
        if (want.count >= 0) ok &= count == want.count;
        if (want.end_lo >= 0) ok &= index + count >= want.end_lo && index + count <= want.end_hi;
        ok &= rec.data[RecordW-1:104] == '0 && rec.data[31:12] == '0 && rec.data[7:5] == '0;
        ok &= !rec.gap();
        if (c == 0) begin
          sx_tb_log::info($sformatf("event %0d: %s", k, rec.describe()));
        end
        sx_tb_log::check("event record", ok, $sformatf(
                         "client %0d event %0d: %s; expected kind %0d index %0d..%0d",
                         c,
                         k,
                         rec.describe(),
                         want.kind,
                         want.index_lo,
                         want.index_hi
                         ));
        events_compared++;
      end
    end
    for (int k = 0; k < got[0].size() && k < got[1].size(); k++) begin
      sx_tb_log::check("event on both clients", got[0][k].data == got[1][k].data, $sformatf(
                       "event %0d differs: %s / %s", k, got[0][k].describe(), got[1][k].describe()
                       ));
    end
  endfunction

  // Lets every dump of the rounds so far land, then compares
  task finish(int settle_blocks = 7);
    longint must_block = fe.block_now() - 1;
    longint last_block;
    sx_tb_log::info($sformatf("settling from block %0d", must_block + 1));
    wait_blocks(settle_blocks);
    stop_readers();
    poll(0);
    poll(1);
    last_block = fe.block_now() - 1;
    feed_samples();
    predict(must_block, last_block);
    tick_settled_block = must_block;
    compare();
    $display("  compared %0d dumps (%0d valid, %0d span), %0d events, latency checks %0d",
             dumps_compared, dumps_valid, dumps_span, events_compared, latency_checked);
    $display("  worst dump latency: full rate %0d cycles, decimated %0d cycles", latency_max[0],
             latency_max[1]);
    $display("  worst last-beat latency: full rate %0d cycles, decimated %0d cycles",
             written_max[0], written_max[1]);
    if (latency_unmeasured > 0) begin
      $display("  %0d valid dumps without a latency measurement", latency_unmeasured);
    end
    if (tracking_records > 0) $display("  %0d tracking records ignored", tracking_records);
    $display("  tick records %0d, %0d compared in full, complete batches %0d and %0d",
             sx_tb_tick_check::records, sx_tb_tick_check::compared, sx_tb_tick_check::batches[0],
             sx_tb_tick_check::batches[1]);
  endtask

  // Gap expectations
  function void expect_gap_exact(longint index, longint count);
    sx_tb_event_expect want = new();
    want.kind = EvtGap;
    want.index_lo = index;
    want.index_hi = index;
    want.count = count;
    want.end_lo = -1;
    events.push_back(want);
  endfunction

  function void expect_gap_between(longint first_lo, longint first_hi, longint end_lo,
                                   longint end_hi);
    sx_tb_event_expect want = new();
    want.kind = EvtGap;
    want.index_lo = first_lo;
    want.index_hi = first_hi;
    want.count = -1;
    want.end_lo = end_lo;
    want.end_hi = end_hi;
    events.push_back(want);
    lost_first.push_back(first_lo);
    lost_count.push_back(end_hi - first_lo);
  endfunction

  function sx_tb_event_expect expect_restart(longint index_lo, longint index_hi);
    sx_tb_event_expect want = new();
    want.kind = EvtFeRestart;
    want.index_lo = index_lo;
    want.index_hi = index_hi;
    want.count = -1;
    want.end_lo = -1;
    events.push_back(want);
    return want;
  endfunction
endclass
