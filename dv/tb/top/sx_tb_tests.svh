// Top-level tests, selected with +test=NAME

class sx_tb_vifs;
  virtual sx_tb_ctl_if  ctl;
  virtual sx_tb_axil_if lite0;
  virtual sx_tb_axil_if lite1;
  virtual sx_tb_axi_if  axi;
  virtual sx_tb_fe_if   fe;
  virtual sx_tb_axil_if lite  [2];
endclass

class sx_tb_test;
  sx_tb_vifs vifs;
  sx_tb_env env;
  longint seed;
  string name;

  function new(sx_tb_vifs vifs, longint seed, string name);
    this.vifs = vifs;
    this.seed = seed;
    this.name = name;
  endfunction

  function void build(sig_mode_e mode = SigNoisy);
    env = new(vifs.ctl, vifs.lite0, vifs.lite1, vifs.axi, vifs.fe, seed, mode);
  endfunction

  virtual task run();
  endtask

  // Test-specific proof that the run reached its cases
  virtual function bit reached();
    return 1'b1;
  endfunction

  // Power-on, partition, rings and interrupts; readers run in the background
  task boot(int ring_log2 = 10, int poll_cycles = 400, int quota0 = 188, int quota1 = 188);
    env.start();
    env.power_on();
    check_ids();
    env.lock_partition(env.boot_split, quota0, quota1);
    env.open_rings(ring_log2);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F);
    env.start_readers(poll_cycles);
    sx_tb_log::info($sformatf("booted, sample %0d", env.fe.index_now()));
  endtask

  // Enabled and not halted; the idle bit follows the traffic
  task expect_running(int client, string what);
    bit [31:0] ctrl;
    env.bus[client].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check("register read value", ctrl[31:3] == '0 && ctrl[1:0] == 2'b01, $sformatf(
                     "client %0d RING_CTRL 0x%0h %s, expected enabled and running",
                     client,
                     ctrl,
                     what
                     ));
  endtask

  task check_ids();
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd_expect(AddrId, IdValue, "ID");
      env.bus[c].rd_expect(AddrClient, 32'(c), "CLIENT");
    end
  endtask

  function sx_tb_chan_spec spec(bit boc, bit decim, int code_len, int dump_len, int taps_n,
                                real doppler, real code_phase);
    sx_tb_chan_spec s = new();
    s.boc = boc;
    s.decim = decim;
    s.code_len = code_len;
    s.dump_len = dump_len;
    s.taps_n = taps_n;
    s.doppler = doppler;
    s.code_phase = code_phase;
    return s;
  endfunction

  task run_ms(real ms);
    env.wait_blocks(int'(ms * real'(SamplesPerMs) / real'(BlockSamples)));
  endtask

  // Channels with at least one span dump followed by valid dumps
  function bit recovered(sx_tb_chan ch, int valid_after);
    int span_at = -1;
    int valid = 0;
    foreach (ch.observed[k]) begin
      if (ch.observed[k].span()) span_at = k;
      else if (span_at >= 0 && !ch.observed[k].invalid()) valid++;
    end
    sx_tb_log::check("recovery after gap", span_at >= 0 && valid >= valid_after, $sformatf(
                     "%s: span dump at %0d, %0d valid dumps after it", ch.name, span_at, valid));
    return span_at >= 0 && valid >= valid_after;
  endfunction

  function bit valid_dumps(sx_tb_chan ch, int least);
    int valid = 0;
    foreach (ch.observed[k]) if (!ch.observed[k].invalid()) valid++;
    sx_tb_log::check("valid dumps reached", valid >= least, $sformatf(
                     "%s: %0d valid dumps, expected at least %0d", ch.name, valid, least));
    return valid >= least;
  endfunction
endclass

// One BPSK(1) and one BOC(1,1) channel from the front-end port to raw dumps
class sx_tb_test_e2e extends sx_tb_test;
  real run_time = 4.2;
  int least_valid = 3;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 1023, 2, 1250.0, 311.4));
    env.add_spec(spec(1'b1, 1'b0, 1023, 1023, 3, -2130.0, 707.8));
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    run_ms(run_time);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], least_valid);
    return ok;
  endfunction
endclass

// A BPSK(1) channel of client 0 and a BOC(1,1) channel of client 1 with 93-chip
// dumps, short enough for the gate-level build to land valid records in both rings
class sx_tb_test_clients extends sx_tb_test;
  real run_time = 0.5;
  int least_valid = 3;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 93, 2, 1250.0, 311.4));
    env.add_spec(spec(1'b1, 1'b0, 1023, 93, 3, -2130.0, 707.8));
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    run_ms(run_time);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], least_valid);
    return ok;
  endfunction
endclass

// Channels of both clients, full rate and decimated, sharing rounds
class sx_tb_test_multi extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    int clients[] = '{0, 0, 0, 0, 0, 1, 1, 1, 1};
    int rels[] = '{0, 1, 2, 5, 6, 0, 3, 1, 2};
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 800.0, 12.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 4, -1500.0, 500.5));
    env.add_spec(spec(1'b0, 1'b0, 1023, 93, 3, 3100.0, 901.2));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 2, -600.0, 44.9));
    env.add_spec(spec(1'b0, 1'b1, 1023, 1023, 3, 2200.0, 1000.1));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, 150.0, 77.7));
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, -3300.0, 250.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 4, 1900.0, 640.3));
    env.add_spec(spec(1'b0, 1'b1, 1023, 93, 2, -50.0, 3.3));
    boot();
    env.bring_up(clients, rels, chans);
    run_ms(3.0);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], env.specs[k].dump_len == 1023 ? 2 : 5);
    return ok;
  endfunction
endclass

// Epochs that end on the first and on the last sample of a block. A code
// rate of 2^26 is 1/64 chip per raw sample, so 32-chip epochs are 8 blocks
// (full rate) or 2 groups (decimated) long. A start at chip 0 puts every
// boundary after the last sample, and a start one raw (or decimated) sample
// before chip 32 puts it after the first sample.
class sx_tb_test_edges extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_chan_spec edge_spec(bit boc, bit decim, bit first_sample);
    sx_tb_chan_spec s = spec(boc, decim, 1024, 32, 3, 0.0, 0.0);
    s.direct = 1'b1;
    s.align_group = 1'b1;
    s.add_satellite = 1'b0;
    s.code_rate = 64'h400_0000;
    s.carr_freq = 64'h0000_1234_5678_9ABC;
    s.carr_rate = 0;
    if (first_sample) begin
      s.init_chip = 31;
      s.init_frac = 64'h1_0000_0000 - (decim ? 64'h1000_0000 : 64'h400_0000);
    end else begin
      s.init_chip = 0;
      s.init_frac = 0;
    end
    return s;
  endfunction

  virtual task run();
    build(SigRandom);
    env.add_spec(edge_spec(1'b1, 1'b0, 1'b0));
    env.add_spec(edge_spec(1'b0, 1'b0, 1'b1));
    env.add_spec(edge_spec(1'b0, 1'b1, 1'b0));
    env.add_spec(edge_spec(1'b1, 1'b1, 1'b1));
    boot();
    env.bring_up('{0, 0, 1, 1}, '{0, 1, 0, 1}, chans);
    run_ms(1.5);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) begin
      int cases = (k % 2 == 0) ? chans[k].boundary_last : chans[k].boundary_first;
      sx_tb_log::check("edge epochs reached", cases >= 3, $sformatf(
                       "%s: %0d epochs ending on the %s sample of a block",
                       chans[k].name,
                       cases,
                       k % 2 == 0 ? "last" : "first"
                       ));
      ok &= cases >= 3 && valid_dumps(chans[k], 5);
    end
    return ok;
  endfunction
endclass

// Core clock held so the front-end FIFO overflows in mid-epoch
class sx_tb_test_overflow extends sx_tb_test;
  longint stall_samples;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name, longint stall_samples);
    super.new(vifs, seed, name);
    this.stall_samples = stall_samples;
  endfunction

  virtual task run();
    longint stop_index;
    longint restart_index;
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 900.0, 100.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, -1700.0, 600.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 2, 2500.0, 900.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 33, 4, -350.0, 40.0));
    boot();
    env.bring_up('{0, 1, 1, 0}, '{0, 0, 1, 1}, chans);
    run_ms(0.8);

    // The FIFO fills within a few tens of samples and the gap ends a few
    // samples after the clock returns; both windows stay inside one block.
    env.fe.wait_block_offset(40);
    stop_index = env.fe.index_now();
    env.stop_core_clock(stall_samples);
    restart_index = env.fe.index_now();
    env.expect_gap_between(stop_index, stop_index + 48, restart_index, restart_index + 48);
    sx_tb_log::info($sformatf("core clock held from sample %0d to %0d", stop_index, restart_index));

    run_ms(0.2);
    for (int c = 0; c < 2; c++) env.check_irq_cause(c, IrqGap, "ingest gap");
    run_ms(1.3);
    env.finish();
  endtask

  // A stall longer than the ring spans whole 33-chip epochs
  virtual function bit reached();
    bit ok = 1'b1;
    int skipped = 0;
    foreach (chans[k]) begin
      ok &= recovered(chans[k], 2);
      foreach (chans[k].matched[j]) begin
        dump_t d = chans[k].expected[chans[k].matched[j]].d;
        if (d.span && int'(d.skipped) > skipped) skipped = int'(d.skipped);
      end
    end
    if (stall_samples > RingBlocks * BlockSamples) begin
      sx_tb_log::check("epochs skipped in a span", skipped >= 1, $sformatf(
                       "largest skipped count of a span dump %0d", skipped));
      ok &= skipped >= 1;
    end
    return ok;
  endfunction
endclass

// fe_valid_i low for 1,000 cycles in mid-epoch
class sx_tb_test_valid_gap extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    longint first_cycle;
    longint first_index;
    bit [31:0] time_lo;
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 1100.0, 10.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 4, -900.0, 400.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 3, 300.0, 800.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 33, 2, 1900.0, 140.0));
    boot();
    env.bring_up('{0, 1, 0, 1}, '{0, 0, 1, 1}, chans);
    run_ms(0.8);

    env.fe.wait_block_offset(100);
    first_cycle = env.fe.cycle + 20;
    first_index = env.fe.index_now() + 20;
    env.fe.drop_valid(first_cycle, 1000);
    env.expect_gap_exact(first_index, 1000);
    sx_tb_log::info($sformatf("valid low from sample %0d for 1000 cycles", first_index));

    env.fe.wait_index(first_index + 1100);
    env.bus[0].rd(AddrTimeLo, time_lo);
    sx_tb_log::check("time base across gap",
                     longint'(time_lo) >= first_index + 1000 &&
                     longint'(time_lo) <= env.fe.index_now(),
                     $sformatf(
                     "TIME_LO %0d after a gap ending at %0d (now %0d)",
                     time_lo,
                     first_index + 1000,
                     env.fe.index_now()
                     ));
    run_ms(0.2);
    for (int c = 0; c < 2; c++) env.check_irq_cause(c, IrqGap, "ingest gap");
    run_ms(1.2);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= recovered(chans[k], 2);
    return ok;
  endfunction
endclass

// Open-loop frequency ramp, slews applied once, and control writes that
// must not disturb pending or running state
class sx_tb_test_ramp extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Two writes in one block window, so one visit sees both
  task paired_writes(sx_tb_chan ch, bit [7:0] first_offset, bit [31:0] first_data,
                     bit [7:0] second_offset, bit [31:0] second_data);
    longint block;
    env.fe.wait_block_offset(96);
    block = env.fe.block_now();
    write_in_window(ch, first_offset, first_data, block);
    write_in_window(ch, second_offset, second_data, block);
    sx_tb_log::check("bench write timing",
                     env.fe.block_now() == block && env.fe.index_now() % 256 < 224, $sformatf(
                     "%s paired writes in block %0d finished late", ch.name, block));
  endtask

  task write_in_window(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, longint block);
    bit ok = ch.mirror.write_reg(page_word(offset), data);
    env.bus[ch.client].wr(page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
                          "%s live page 0x%02h", ch.name, offset));
    if (ok) begin
      ch.live_offset.push_back(offset);
      ch.live_data.push_back(data);
      ch.live_block.push_back(block);
    end
  endtask

  virtual task run();
    sx_tb_chan_spec full;
    sx_tb_chan_spec decim;
    sx_tb_chan a;
    sx_tb_chan b;
    longint freq;
    build();
    full = spec(1'b0, 1'b0, 1023, 341, 3, 1500.0, 200.0);
    full.doppler_rate = 60000.0;
    decim = spec(1'b0, 1'b1, 1023, 341, 2, -800.0, 650.0);
    decim.doppler_rate = -45000.0;
    env.add_spec(full);
    env.add_spec(decim);
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    a = chans[0];
    b = chans[1];
    run_ms(0.6);

    // A quarter-chip slew on each
    env.timed_write(a, PageSlew, 32'h0000_4000);
    env.timed_write(b, PageSlew, 32'hFFFF_C000);
    run_ms(0.4);

    // Slew and then a code rate write before the visit
    paired_writes(a, PageSlew, 32'hFFFF_8000, PageCodeRate, a.mirror.ctl.code_rate + 27'd40);
    paired_writes(b, PageSlew, 32'h0000_2000, PageCodeRate, b.mirror.ctl.code_rate - 27'd25);
    run_ms(0.4);

    // Rate alone: the running frequency keeps its integrated value
    env.timed_write(a, PageRate, a.mirror.ctl.carr_rate * 2);
    env.timed_write(b, PageRate, 32'h0);
    run_ms(0.4);

    // A new carrier command on the decimated channel, low word first
    freq = longint'($signed(b.mirror.ctl.carr_freq)) + 64'sd1_000_000_000;
    paired_writes(b, PageFreqLo, freq[31:0], PageFreqHi, {16'h0, freq[47:32]});
    run_ms(0.9);
    env.finish();
  endtask

  // The rate-only write must meet a running frequency that has moved away
  // from the commanded one, or a reload would not change any dump
  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 4);
    ok &= sensitive(chans[0]);
    return ok;
  endfunction

  function bit sensitive(sx_tb_chan ch);
    sx_ref_channel model = new(ch.abs, 1'(ch.client));
    int live = 0;
    longint rate_block = -1;
    longint moved = 0;
    foreach (ch.live_offset[k]) if (ch.live_offset[k] == PageRate) rate_block = ch.live_block[k];
    model.code_words_owned = env.code_words(ch.client);
    foreach (ch.setup_offset[k])
    void'(model.write_reg(page_word(ch.setup_offset[k]), ch.setup_data[k]));
    model.enabled(ch.gen);
    for (longint b = ch.enable_block + 1; b < rate_block; b++) begin
      while (live < ch.live_block.size() && ch.live_block[live] <= b) begin
        void'(model.write_reg(page_word(ch.live_offset[live]), ch.live_data[live]));
        live++;
      end
      if (!env.samples.readable(b)) continue;
      void'(model.run(env.engine, b));
    end
    moved = longint'($signed(model.nco.carr_freq)) - longint'($signed(model.ctl.carr_freq));
    if (moved < 0) moved = -moved;
    // 2^48 / 40.92e6 units per Hz, so 20 Hz is about 137,600,000 units
    sx_tb_log::check("ramp sensitivity", moved > 64'd137_600_000, $sformatf(
                     "%s: running frequency only %0d units from the command", ch.name, moved));
    return moved > 64'd137_600_000;
  endfunction
endclass

// Galileo E1 and GPS L1C pilots dumping every 1,023 chips
class sx_tb_test_pilots extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_chan_spec e1;
    sx_tb_chan_spec l1c;
    build();
    // Code phases put a code period end about 2.2 ms (E1) and 2.5 ms (L1C) into the run
    e1 = spec(1'b1, 1'b0, 4092, 1023, 4, 1800.0, 4092.0 - 1023.0 * 2.2);
    e1.pilot = 1'b1;
    e1.sec_len = 25;
    e1.with_data_code = 1'b1;
    l1c = spec(1'b1, 1'b0, 10230, 1023, 3, -2600.0, 10230.0 - 1023.0 * 2.5);
    l1c.pilot = 1'b1;
    l1c.sec_len = 1800;
    l1c.with_data_code = 1'b1;
    env.add_spec(e1);
    env.add_spec(l1c);
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    run_ms(4.0);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 3);
    return ok;
  endfunction
endclass

// Reset of one clock domain alone in mid-traffic
class sx_tb_test_reset extends sx_tb_test;
  bit core;
  sx_tb_chan chans[$];
  sx_tb_chan after[$];

  function new(sx_tb_vifs vifs, longint seed, string name, bit core);
    super.new(vifs, seed, name);
    this.core = core;
  endfunction

  virtual task run();
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 700.0, 55.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 4, -2400.0, 505.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 3, 1600.0, 955.0));
    boot();
    env.bring_up('{0, 1, 1}, '{0, 0, 2}, chans);
    run_ms(1.0);
    if (core) core_reset_case();
    else fe_reset_case();
  endtask

  // Ports are quiet while the core reset is asserted, take an access
  // presented in the first cycle after it, and come back with their reset
  // values
  task core_reset_case();
    bit [31:0] data;
    int read_resp;
    int write_resp;
    bit ar_first;
    bit aw_first;
    env.finish();
    env.start_readers();
    run_ms(0.1);

    // Asserted between clock edges, in mid-traffic
    @(posedge vifs.ctl.clk);
    #(CorePeriodPs / 3);
    vifs.ctl.rst_n = 1'b0;
    env.fe.note_core_reset();
    env.stop_readers();
    env.new_phase();
    repeat (80) begin
      @(posedge vifs.ctl.clk);
      for (int c = 0; c < 2; c++) begin
        sx_tb_log::check("ports quiet in reset",
                         !vifs.lite[c].awready && !vifs.lite[c].wready &&
                         !vifs.lite[c].arready && !vifs.lite[c].bvalid && !vifs.lite[c].rvalid,
                         $sformatf("client %0d port ready or valid high during core reset", c));
      end
    end
    sx_tb_log::check("front end held in core reset", vifs.fe.accept === 1'b0,
                     "fe_accept_o high during core reset");

    // Release on an edge and present both accesses in the next cycle. The
    // core reset is released through a two-flop synchronizer, so the ports
    // must stay unready at the first two edges and take the access after.
    @(posedge vifs.ctl.clk);
    vifs.ctl.rst_n <= 1'b1;
    fork
      env.bus[0].read(AddrId, data, read_resp, 1'b0);
      env.bus[1].write(AddrIrqEnable, 32'h15, write_resp, 4'hF, 1'b0);
      begin
        ar_first = 1'b0;
        aw_first = 1'b0;
        repeat (2) begin
          @(posedge vifs.ctl.clk);
          ar_first |= vifs.lite[0].arready;
          aw_first |= vifs.lite[1].awready || vifs.lite[1].wready;
        end
      end
    join
    sx_tb_log::check("access after core reset", read_resp == RespOkay && data == IdValue, $sformatf(
                     "ID read in the first cycle: response %0d data 0x%08h", read_resp, data));
    sx_tb_log::check("access after core reset", write_resp == RespOkay, $sformatf(
                     "IRQ_ENABLE write in the first cycle: response %0d", write_resp));
    sx_tb_log::check("no accept while the reset synchronizer releases", !ar_first && !aw_first,
                     $sformatf(
                     "ready within two edges of the core reset release (ARREADY %0d, AWREADY or WREADY %0d)",
                     ar_first,
                     aw_first
                     ));
    env.bus[1].rd_expect(AddrIrqEnable, 32'h15, "IRQ_ENABLE written in the first cycle");
    check_reset_values();

    // Everything comes back from scratch on a new time base
    env.lock_partition();
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F);
    env.start_readers();
    env.bring_up('{0, 1, 1}, '{0, 0, 2}, after);
    run_ms(1.5);
    env.finish();
  endtask

  task check_reset_values();
    for (int c = 0; c < 2; c++) begin
      bit [31:0] data;
      env.bus[c].rd_expect(AddrId, IdValue, "ID");
      env.bus[c].rd_expect(AddrClient, 32'(c), "CLIENT");
      env.bus[c].rd_expect(AddrPartChan, 32'd64, "PART_CHAN");
      env.bus[c].rd_expect(AddrPartQuota0, 32'd188, "PART_QUOTA0");
      env.bus[c].rd_expect(AddrPartQuota1, 32'd188, "PART_QUOTA1");
      env.bus[c].rd_expect(AddrPartCode, 32'd16384, "PART_CODE");
      env.bus[c].rd_expect(AddrPartSearchW, 32'h0101, "PART_SEARCH_W");
      env.bus[c].rd_expect(AddrPartBusW, 32'h0101, "PART_BUS_W");
      env.bus[c].rd_expect(AddrLock, 32'h0, "LOCK");
      env.bus[c].rd_expect(AddrPartMem0Base, 32'h0, "PART_MEM0_BASE");
      env.bus[c].rd_expect(AddrPartMem0Limit, 32'h0, "PART_MEM0_LIMIT");
      env.bus[c].rd_expect(AddrPartMem1Base, 32'h0, "PART_MEM1_BASE");
      env.bus[c].rd_expect(AddrPartMem1Limit, 32'h0, "PART_MEM1_LIMIT");
      env.bus[c].rd_expect(AddrAllocMemBase, 32'h0, "ALLOC_MEM_BASE");
      env.bus[c].rd_expect(AddrAllocMemLimit, 32'h0, "ALLOC_MEM_LIMIT");
      env.bus[c].rd_expect(AddrAdmitStatus, 32'h0, "ADMIT_STATUS");
      env.bus[c].rd_expect(AddrCost, 32'h0, "COST");
      for (int w = 0; w < 4; w++) env.bus[c].rd_expect(AddrEnabled0 + 20'(4 * w), 32'h0, "ENABLED");
      env.bus[c].rd_expect(AddrRingBase, 32'h0, "RING_BASE");
      env.bus[c].rd_expect(AddrRingSize, 32'h0, "RING_SIZE");
      env.bus[c].rd_expect(AddrRingRdptr, 32'h0, "RING_RDPTR");
      env.bus[c].rd_expect(AddrRingWrptr, 32'h0, "RING_WRPTR");
      env.bus[c].rd_expect(AddrRingCtrl, 32'h4, "RING_CTRL");
      env.bus[c].rd_expect(AddrRingDrops, 32'h0, "RING_DROPS");
      env.bus[c].rd_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS");
      env.bus[c].rd_expect(AddrIrqThreshold, 32'h1, "IRQ_THRESHOLD");
      if (c == 0) env.bus[c].rd_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE");
      sx_tb_log::check("interrupt line", vifs.ctl.irq[c] == 1'b0, $sformatf(
                       "client %0d irq_o high after core reset", c));

      // The counter restarted at the first sample after the reset
      env.bus[c].rd(AddrTimeLo, data);
      sx_tb_log::check("time base after core reset",
                       longint'(data) <= env.fe.index_now() && env.fe.index_now() >= 0, $sformatf(
                       "TIME_LO %0d, bench index %0d", data, env.fe.index_now()));

      // Before the lock only client registers answer
      env.bus[c].rd(page_addr(0, PageMode), data, RespSlverr);
      env.bus[c].wr(AddrCodeMem, 32'h1234_5678, RespSlverr, "code word before lock");
    end
  endtask

  // A front-end reset flushes the FIFO and restarts the time base from the
  // counter's value; channels and registers stay as they were
  task fe_reset_case();
    longint last_index;
    sx_tb_event_expect restart;
    bit [31:0] data;
    env.fe.wait_block_offset(128);
    last_index = env.fe.index_now();
    @(posedge vifs.ctl.fe_clk);
    #(FePeriodPs / 3);
    vifs.ctl.fe_rst_n = 1'b0;
    repeat (20) begin
      @(posedge vifs.ctl.fe_clk);
      sx_tb_log::check("front end held in its reset", vifs.fe.accept === 1'b0,
                       "fe_accept_o high during the front-end reset");
    end
    @(posedge vifs.ctl.fe_clk);
    vifs.ctl.fe_rst_n <= 1'b1;
    restart = env.expect_restart(last_index - 24, last_index + 1);
    env.resolve_restart(restart);
    sx_tb_log::info($sformatf(
                    "sample in the first cycle after the front-end reset: offered %0d, taken %0d",
                    env.fe.first_sample_offered,
                    env.fe.first_sample_taken
                    ));
    sx_tb_log::check("sample after front-end reset", env.fe.first_sample_offered,
                     "the bench did not present a sample in the first cycle after the reset");

    for (int c = 0; c < 2; c++) env.check_irq_cause(c, IrqRestart, "front-end restart");
    env.bus[0].rd_expect(AddrLock, 32'h1, "LOCK after front-end reset");
    foreach (chans[k]) begin
      env.bus[chans[k].client].rd(page_addr(chans[k].rel, PageState), data);
      sx_tb_log::check("channel kept", data[0] == 1'b1, $sformatf(
                       "%s not enabled after the front-end reset", chans[k].name));
      env.bus[chans[k].client].rd_expect(page_addr(chans[k].rel, PageDump),
                                         chans[k].mirror.cfg.dump_len_m1, "DUMP kept");
    end
    env.bus[0].rd(AddrTimeLo, data);
    sx_tb_log::check("time base kept", longint'(data) >= restart.index_lo, $sformatf(
                     "TIME_LO %0d after a restart near %0d", data, restart.index_lo));
    run_ms(1.5);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    if (core) begin
      foreach (after[k]) ok &= valid_dumps(after[k], 3);
    end else begin
      foreach (chans[k]) ok &= recovered(chans[k], 2);
    end
    return ok;
  endfunction
endclass

// Heavy backpressure on the manager and a 16-record ring that wraps
class sx_tb_test_backpressure extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    build();
    env.mem.aw_ready_percent = 20;
    env.mem.w_ready_percent = 30;
    env.mem.b_delay_max = 60;
    env.check_latency = 1'b0;
    env.add_spec(spec(1'b0, 1'b0, 1023, 33, 2, 500.0, 30.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 33, 3, -700.0, 530.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 33, 4, 1300.0, 230.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 33, 2, -100.0, 830.0));
    boot(4, 250);
    env.bring_up('{0, 0, 1, 1}, '{0, 1, 0, 1}, chans);
    run_ms(2.0);
    env.finish();
    for (int c = 0; c < 2; c++) env.bus[c].rd_expect(AddrRingDrops, 32'h0, "RING_DROPS");
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 40);
    for (int c = 0; c < 2; c++) begin
      sx_tb_log::check("ring wrapped", env.ring[c].rd >= 48, $sformatf(
                       "client %0d read only %0d records from a 16-record ring", c, env.ring[c].rd
                       ));
      ok &= env.ring[c].rd >= 48;
    end
    return ok;
  endfunction
endclass

// An error response halts client 0's ring; records are dropped and counted
// until software restarts it, and client 1 sees none of it
class sx_tb_test_slverr extends sx_tb_test;
  sx_tb_chan chans[$];
  int error_burst = 6;
  bit [31:0] drops;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    bit [31:0] ctrl;
    build();
    env.mem.error_at[0].push_back(error_burst);
    env.drop_tolerant[0] = 1'b1;
    env.add_spec(spec(1'b0, 1'b0, 1023, 93, 2, 400.0, 20.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 93, 3, -1200.0, 420.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 93, 2, 2000.0, 820.0));
    boot();
    env.bring_up('{0, 0, 1}, '{0, 1, 0}, chans);
    while (env.mem.errors_sent[0] == 0) @(posedge vifs.ctl.clk);
    run_ms(0.3);

    // Halted, interrupting, and counting what it drops
    env.bus[0].rd_expect(AddrRingCtrl, 32'h7, "RING_CTRL halted and idle");
    env.check_irq_cause(0, IrqHalted, "ring halted");
    env.check_irq_cause(0, IrqDrops, "records dropped");
    env.bus[0].rd(AddrRingDrops, drops);
    sx_tb_log::check("drops counted", drops > 0, "RING_DROPS zero on a halted ring");
    expect_running(1, "with client 0 halted");
    env.bus[1].rd_expect(AddrRingDrops, 32'h0, "client 1 RING_DROPS");

    // Restart, which clears the halt and keeps the ring enabled
    env.mem.ring_restart(0);
    env.bus[0].wr(AddrRingCtrl, 32'h3);
    env.bus[0].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check("ring restarted", ctrl[1:0] == 2'b01, $sformatf(
                     "RING_CTRL 0x%0h after restart", ctrl));
    env.bus[0].rd(AddrRingDrops, drops);
    run_ms(1.0);
    env.finish();
  endtask

  // Every dump the model predicts either arrived or was counted as dropped,
  // and the first record after the restart carries the gap flag
  virtual function bit reached();
    int skipped = 0;
    bit ok;
    foreach (chans[k]) if (chans[k].client == 0) skipped += chans[k].skipped;
    sx_tb_log::info($sformatf(
                    "client 0: %0d predicted dumps missing, RING_DROPS %0d", skipped, drops));
    env.check_gap_flags(0, error_burst);
    sx_tb_log::check("drops counted", drops == skipped || drops + 1 == skipped, $sformatf(
                     "RING_DROPS %0d with %0d predicted dumps missing", drops, skipped));
    ok = skipped > 0 && env.mem.errors_sent[0] == 1;
    sx_tb_log::check("error response reached", ok, $sformatf(
                     "%0d dumps missing, %0d error responses sent", skipped, env.mem.errors_sent[0]
                     ));
    foreach (chans[k]) ok &= valid_dumps(chans[k], 10);
    return ok;
  endfunction
endclass

// Client 1 points its enabled ring at client 0's ring after the lock. Every
// attempt gets SLVERR and changes nothing, and both clients keep their records.
class sx_tb_test_ring_window extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task attempt(bit [19:0] addr, bit [31:0] data, string what);
    env.bus[1].wr(addr, data, RespSlverr, what);
    env.bus[1].rd_expect(AddrRingBase, WindowBase[1], "client 1 RING_BASE kept");
    env.bus[1].rd_expect(AddrRingSize, 32'(env.ring[1].log2_size), "client 1 RING_SIZE kept");
    expect_running(1, "kept");
  endtask

  virtual task run();
    bit [31:0] span = 32'h40 << 10;
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 1400.0, 210.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, -1900.0, 615.0));
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    run_ms(0.8);

    // Each client reads its own window
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd_expect(AddrAllocMemBase, WindowBase[c], "ALLOC_MEM_BASE");
      env.bus[c].rd_expect(AddrAllocMemLimit, WindowLimit[c], "ALLOC_MEM_LIMIT");
    end

    // Moves and growth that leave client 1's window, in mid-traffic
    attempt(AddrRingBase, WindowBase[0], "client 1 ring onto client 0's ring");
    attempt(AddrRingBase, WindowLimit[0] - span, "client 1 ring at the top of client 0's window");
    attempt(AddrRingBase, WindowLimit[1] - span + 32'h40,
            "client 1 ring one record past its LIMIT");
    attempt(AddrRingBase, WindowBase[1] - 32'h40, "client 1 ring one record below its BASE");
    attempt(AddrRingSize, 32'd20, "client 1 ring grown past its LIMIT");
    env.bus[1].wr(AddrRingCtrl, 32'h1, RespOkay, "client 1 enable of a ring inside its window");
    attempt(AddrPartMem1Limit, WindowLimit[0], "client 1 widens its window");
    attempt(AddrPartMem0Base, WindowBase[1], "client 1 moves client 0's window");
    env.bus[0].wr(AddrPartMem1Base, WindowBase[0], RespSlverr, "client 0 window write after lock");
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd_expect(AddrPartMem0Base, WindowBase[0], "PART_MEM0_BASE");
      env.bus[c].rd_expect(AddrPartMem0Limit, WindowLimit[0], "PART_MEM0_LIMIT");
      env.bus[c].rd_expect(AddrPartMem1Base, WindowBase[1], "PART_MEM1_BASE");
      env.bus[c].rd_expect(AddrPartMem1Limit, WindowLimit[1], "PART_MEM1_LIMIT");
    end
    run_ms(1.2);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 3);
    for (int c = 0; c < 2; c++) begin
      int outside = 0;
      foreach (env.mem.landed[c][k]) begin
        bit [31:0] addr = env.mem.landed[c][k].addr;
        if (addr < WindowBase[c] || addr + 32'h40 > WindowLimit[c]) outside++;
      end
      sx_tb_log::check(
          "bursts inside the window", outside == 0 && env.mem.landed[c].size() > 0, $sformatf(
          "client %0d: %0d of %0d bursts outside its window", c, outside, env.mem.landed[c].size()
          ));
      ok &= outside == 0 && env.mem.landed[c].size() > 0;
    end
    return ok;
  endfunction
endclass

// Exactly 94 units over both clients, full-rate and decimated channels with
// 1 ms dumps whose epochs end close together, so each millisecond a burst of
// dumps meets in a few rounds. Every valid dump is checked for latency.
class sx_tb_test_full_load extends sx_tb_test;
  real run_time = 3.0;
  int full_count[2] = '{44, 42};
  int decim_count[2] = '{12, 20};
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_chan_spec load_spec(bit decim);
    sx_tb_chan_spec s;
    bit boc = !decim && env.rng.flip();
    real doppler = real'(env.rng.below(8001)) - 4000.0;
    real code_phase = 200.0 + 0.25 * real'(env.rng.below(16));
    s = spec(boc, decim, 1023, 1023, 2 + int'(env.rng.below(3)), doppler, code_phase);
    s.add_satellite = 1'b0;
    return s;
  endfunction

  virtual task run();
    int clients[$];
    int rels[$];
    bit [31:0] cost;
    build(SigRandom);

    // Decimated channels spread through each client's range
    for (int c = 0; c < 2; c++) begin
      int total = full_count[c] + decim_count[c];
      for (int k = 0; k < total; k++) begin
        bit decim = (k + 1) * decim_count[c] / total != k * decim_count[c] / total;
        env.add_spec(load_spec(decim));
        clients.push_back(c);
        rels.push_back(k);
      end
    end
    boot();

    // Each channel is enabled right after its page, so its start block is near
    foreach (env.specs[k]) begin
      sx_tb_chan ch;
      env.program_channel(clients[k], rels[k], env.specs[k], env.sats[k], ch, 6);
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd(AddrCost, cost);
      sx_tb_log::check("quota charged", cost == 32'(env.admission.cost[c]) && cost == 188,
                       $sformatf("client %0d COST %0d, model %0d", c, cost, env.admission.cost[c]));
    end
    sx_tb_log::info($sformatf(
                    "%0d channels enabled, %0d quarter units, block %0d",
                    chans.size(),
                    env.admission.cost[0] + env.admission.cost[1],
                    env.fe.block_now()
                    ));

    run_ms(run_time);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    int phases[2][4];
    ok &= env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    foreach (phases[c, p]) phases[c][p] = 0;
    foreach (chans[k]) begin
      ok &= chans[k].enabled && valid_dumps(chans[k], 2);
      if (chans[k].decim) phases[chans[k].client][chans[k].phase]++;
    end
    foreach (phases[c, p]) begin
      sx_tb_log::check("every phase loaded", phases[c][p] > 0, $sformatf(
                       "client %0d phase %0d holds no decimated channel", c, p));
      ok &= phases[c][p] > 0;
    end
    sx_tb_log::check("every valid dump timed",
                     env.latency_unmeasured == 0 && env.latency_checked == env.dumps_valid,
                     $sformatf(
                     "%0d of %0d valid dumps timed, %0d without a measurement",
                     env.latency_checked,
                     env.dumps_valid,
                     env.latency_unmeasured
                     ));
    ok &= env.latency_unmeasured == 0 && env.latency_checked == env.dumps_valid;
    return ok;
  endfunction
endclass

// Client 0 holds 32 decimated channels, eight in each phase, and 39
// full-rate ones. It disables the 24 decimated channels that started in
// phases 0 to 2 and spends the freed units on full-rate channels, one
// enable after every fourth disable, which is the disable that starts a
// move. The enable meets the move and is retried once a block until the
// held units are released, every answer against the model's rebalancer. In
// the first half each disable waits for the rebalance before it, and in the
// second half the next disable goes ahead during the move and the enable
// follows it. Client 1 tracks at its full quota throughout, so the block
// stays at 94 units apart from the few blocks between a disable and its
// enable.
class sx_tb_test_churn extends sx_tb_test;
  int chan_split = 78;
  int full_count[2] = '{39, 46};
  int decim_count[2] = '{32, 4};
  int extra_count = 7;
  sx_tb_chan chans[$];
  sx_tb_chan extra[$];
  int refused;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_chan_spec churn_spec(bit decim);
    sx_tb_chan_spec s;
    bit boc = !decim && env.rng.flip();
    real doppler = real'(env.rng.below(8001)) - 4000.0;
    real code_phase = 500.0 + 0.25 * real'(env.rng.below(16));
    s = spec(boc, decim, 1023, 1023, 2 + int'(env.rng.below(3)), doppler, code_phase);
    s.add_satellite = 1'b0;
    return s;
  endfunction

  virtual task run();
    int clients[$];
    int rels[$];
    sx_tb_chan leaving[3][$];
    int order = 0;
    int pending = -1;
    build(SigRandom);
    env.start();
    env.power_on();
    check_ids();
    env.lock_partition(chan_split, 188, 188);
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F);
    env.start_readers();

    for (int c = 0; c < 2; c++) begin
      int total = full_count[c] + decim_count[c];
      for (int k = 0; k < total; k++) begin
        bit decim = (k + 1) * decim_count[c] / total != k * decim_count[c] / total;
        env.add_spec(churn_spec(decim));
        clients.push_back(c);
        rels.push_back(k);
      end
    end
    for (int k = 0; k < extra_count; k++) begin
      env.add_spec(churn_spec(1'b0));
      clients.push_back(0);
      rels.push_back(full_count[0] + decim_count[0] + k);
    end

    foreach (rels[k]) begin
      sx_tb_chan ch;
      if (k >= rels.size() - extra_count) break;
      env.program_channel(clients[k], rels[k], env.specs[k], env.sats[k], ch, 6);
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    sx_tb_log::info($sformatf(
                    "%0d channels enabled, %0d quarter units, block %0d",
                    chans.size(),
                    env.admission.cost[0] + env.admission.cost[1],
                    env.fe.block_now()
                    ));

    run_ms(1.0);

    // The new channels are paged before the churn and start after it
    for (int k = rels.size() - extra_count; k < rels.size(); k++) begin
      sx_tb_chan ch;
      env.program_channel(clients[k], rels[k], env.specs[k], env.sats[k], ch, 40);
      extra.push_back(ch);
    end

    // Bulk disable, phases taken in turn
    foreach (chans[k]) begin
      if (chans[k].client == 0 && chans[k].decim && chans[k].phase < 3) begin
        leaving[chans[k].phase].push_back(chans[k]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int p = 0; p < 3; p++) begin
        sx_tb_chan ch;
        if (k >= leaving[p].size()) continue;
        ch = leaving[p][k];
        env.rebalance_sync(env.fe.index_now());
        if (k < 4 || (env.admission.balancing(1'b0) && env.admission.move[0].chan == ch.abs)) begin
          env.wait_rebalance();
        end
        env.timed_disable(ch);
        order++;
        if (pending >= 0) begin
          enable_extra(extra[pending]);
          pending = -1;
        end
        if (order % 4 == 0 && order / 4 <= extra.size()) begin
          if (k < 4) enable_extra(extra[order/4-1]);
          else pending = order / 4 - 1;
        end
      end
    end
    if (pending >= 0) enable_extra(extra[pending]);
    env.wait_rebalance();

    // One more than the freed units pay for
    for (int k = order / 4; k < extra.size(); k++) enable_extra(extra[k]);
    sx_tb_log::info($sformatf(
                    "churn done in block %0d: %0d moves, %0d busy answers, %0d refused",
                    env.fe.block_now(),
                    env.moves,
                    env.enable_busy,
                    refused
                    ));
    check_phases();

    run_ms(2.5);
    env.finish();
  endtask

  // A new start block ahead of the retries, then the enable
  task enable_extra(sx_tb_chan ch);
    ch.start_block = env.fe.block_now() + 16;
    env.page_write(ch, PageStart, 32'(ch.start_block), 1'b1);
    env.enable_channel(ch, 1'b1);
    if (!ch.enabled) refused++;
  endtask

  // STATE shows every enabled decimated channel in the phase the bench expects
  task check_phases();
    foreach (chans[k]) begin
      bit [31:0] state;
      if (!chans[k].decim || chans[k].disable_block >= 0) continue;
      env.bus[chans[k].client].rd(page_addr(chans[k].rel, PageState), state);
      sx_tb_log::check(
          "phase after rebalance", state[0] && state[7:6] == 2'(chans[k].phase), $sformatf(
          "%s STATE 0x%02h, expected phase %0d", chans[k].name, state[7:0], chans[k].phase));
    end
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    int moved_spans = 0;
    int moved_short = 0;
    int moved = 0;
    int counts[4] = '{0, 0, 0, 0};
    foreach (chans[k]) begin
      if (chans[k].client == 0 && chans[k].decim && chans[k].disable_block < 0) begin
        counts[chans[k].phase]++;
      end
      if (chans[k].move_block.size() > 0) begin
        int spans = 0;
        moved++;
        foreach (chans[k].matched[j]) begin
          int at = chans[k].matched[j];
          if (chans[k].expected[at].d.span && chans[k].expected_block[at] >= chans[k].move_block[0])
            spans++;
        end
        if (spans > 0) moved_spans++;
        if (chans[k].short_visits == chans[k].move_block.size()) moved_short++;
      end
      if (chans[k].disable_block < 0) ok &= valid_dumps(chans[k], 2);
    end
    foreach (extra[k]) if (extra[k].enabled) ok &= valid_dumps(extra[k], 1);
    // A move hands the channel over with a short visit, so no epoch is lost
    sx_tb_log::check("moves made", moved >= 1 && moved_spans == 0 && moved_short == moved,
                     $sformatf(
                     "%0d channels moved, %0d with a span dump, %0d with their short visits",
                     moved,
                     moved_spans,
                     moved_short
                     ));
    ok &= moved >= 1 && moved_spans == 0 && moved_short == moved;
    sx_tb_log::check("disables during a move", env.disables_during_move >= 2, $sformatf(
                     "%0d disables while client 0 rebalanced", env.disables_during_move));
    ok &= env.disables_during_move >= 2;
    foreach (counts[p]) begin
      sx_tb_log::check("phases balanced", counts[p] == 2, $sformatf(
                       "client 0 phase %0d holds %0d decimated channels", p, counts[p]));
      ok &= counts[p] == 2;
    end
    sx_tb_log::check("freed units spent", refused == 1 && env.admission.cost[0] == 188, $sformatf(
                     "%0d enables refused, client 0 cost %0d", refused, env.admission.cost[0]));
    ok &= refused == 1 && env.admission.cost[0] == 188;
    sx_tb_log::check("every valid dump timed",
                     env.latency_unmeasured == 0 && env.latency_checked == env.dumps_valid,
                     $sformatf(
                     "%0d of %0d valid dumps timed, %0d without a measurement",
                     env.latency_checked,
                     env.dumps_valid,
                     env.latency_unmeasured
                     ));
    ok &= env.latency_unmeasured == 0 && env.latency_checked == env.dumps_valid;
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "bpsk_boc_e2e": begin
      sx_tb_test_e2e test = new(vifs, seed, name);
      return test;
    end
    "two_client_dumps": begin
      sx_tb_test_clients test = new(vifs, seed, name);
      return test;
    end
    "random_init": begin
      sx_tb_test_e2e test = new(vifs, seed, name);
      test.run_time = 2.2;
      test.least_valid = 1;
      return test;
    end
    "multi_round": begin
      sx_tb_test_multi test = new(vifs, seed, name);
      return test;
    end
    "epoch_edges": begin
      sx_tb_test_edges test = new(vifs, seed, name);
      return test;
    end
    "overflow_short": begin
      sx_tb_test_overflow test = new(vifs, seed, name, 300);
      return test;
    end
    "overflow_long": begin
      sx_tb_test_overflow test = new(vifs, seed, name, 6000);
      return test;
    end
    "valid_low_gap": begin
      sx_tb_test_valid_gap test = new(vifs, seed, name);
      return test;
    end
    "rate_ramp_slew": begin
      sx_tb_test_ramp test = new(vifs, seed, name);
      return test;
    end
    "e1_l1c_1ms": begin
      sx_tb_test_pilots test = new(vifs, seed, name);
      return test;
    end
    "reset_core": begin
      sx_tb_test_reset test = new(vifs, seed, name, 1'b1);
      return test;
    end
    "reset_fe": begin
      sx_tb_test_reset test = new(vifs, seed, name, 1'b0);
      return test;
    end
    "axi_slverr": begin
      sx_tb_test_slverr test = new(vifs, seed, name);
      return test;
    end
    "ring_window": begin
      sx_tb_test_ring_window test = new(vifs, seed, name);
      return test;
    end
    "axi_backpressure": begin
      sx_tb_test_backpressure test = new(vifs, seed, name);
      return test;
    end
    "full_load": begin
      sx_tb_test_full_load test = new(vifs, seed, name);
      return test;
    end
    "churn": begin
      sx_tb_test_churn test = new(vifs, seed, name);
      return test;
    end
    default: begin
      sx_tb_test test = make_trk_test(name, vifs, seed);
      if (test == null) test = make_sys_test(name, vifs, seed);
      if (test == null) test = make_mode_test(name, vifs, seed);
      if (test == null) test = make_tick_test(name, vifs, seed);
      if (test == null) test = make_fair_test(name, vifs, seed);
      if (test == null) test = make_release_test(name, vifs, seed);
      if (test == null) test = make_load_test(name, vifs, seed);
      if (test == null) test = make_rec_test(name, vifs, seed);
      if (test == null) test = make_overrun_test(name, vifs, seed);
      if (test == null) test = make_lost_test(name, vifs, seed);
      if (test == null) test = make_search_rec_test(name, vifs, seed);
      if (test == null) test = make_slew_test(name, vifs, seed);
      return test;
    end
  endcase
endfunction
