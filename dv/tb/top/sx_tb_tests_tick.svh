// Measurement tick tests

// Tick registers of each client's map
localparam bit [19:0] AddrTickStartLo = 20'h000C0;
localparam bit [19:0] AddrTickStartHi = 20'h000C4;
localparam bit [19:0] AddrTickPeriod = 20'h000C8;
localparam bit [19:0] AddrTickCtrl = 20'h000CC;
localparam int IrqTick = 9;
localparam longint TickPeriodMin = 40920;

// Tick set-up and the tick interrupt as client software sees them
class sx_tb_tick_driver;
  sx_tb_env env;
  virtual sx_tb_ctl_if ctl;
  int raised[2];
  bit watching[2];
  int watch_runs[2];

  function new(sx_tb_env env, virtual sx_tb_ctl_if ctl);
    this.env = env;
    this.ctl = ctl;
  endfunction

  task read_back(int client, longint start, longint period, bit enable, string what);
    env.bus[client].rd_expect(AddrTickStartLo, start[31:0], {"TICK_START_LO ", what});
    env.bus[client].rd_expect(AddrTickStartHi, {24'h0, start[39:32]}, {"TICK_START_HI ", what});
    env.bus[client].rd_expect(AddrTickPeriod, period[31:0], {"TICK_PERIOD ", what});
    env.bus[client].rd_expect(AddrTickCtrl, {31'h0, enable}, {"TICK_CTRL ", what});
  endtask

  // Start, period and enable. The first tick is the first whose block the
  // ingest has not posted when the enable lands, and no tick block may sit
  // so close to the write that the bench cannot tell.
  task start(int client, longint start_index, longint period);
    sx_tb_tick_plan plan = env.tick_plan[client];
    longint first_block;
    longint last_block;
    env.bus[client].wr(AddrTickStartLo, start_index[31:0], RespOkay, "TICK_START_LO");
    env.bus[client].wr(AddrTickStartHi, {24'h0, start_index[39:32]}, RespOkay, "TICK_START_HI");
    env.bus[client].wr(AddrTickPeriod, period[31:0], RespOkay, "TICK_PERIOD");
    plan.tick = new(start_index, period);
    plan.on_index = env.fe.index_now();
    first_block = env.fe.block_now();
    env.bus[client].wr(AddrTickCtrl, 32'h1, RespOkay, "TICK_CTRL enable");
    last_block = env.fe.block_now();
    plan.first_number = plan.tick.first_number(last_block - 1);
    plan.configured = 1'b1;
    sx_tb_log::check("bench tick margin", plan.tick.first_number(first_block - 2
                     ) == plan.first_number, $sformatf(
                     "client %0d: a tick block lies next to the enable in blocks %0d to %0d",
                     client,
                     first_block,
                     last_block
                     ));
    sx_tb_log::info($sformatf(
                    "client %0d tick from sample %0d every %0d, first number %0d at %0d",
                    client,
                    start_index,
                    period,
                    plan.first_number,
                    plan.index(
                        plan.first_number
                    )
                    ));
  endtask

  // Counts every rise of the tick cause and clears it, as an interrupt
  // handler would
  task watch(int client, int poll_cycles);
    int run = ++watch_runs[client];
    watching[client] = 1'b1;
    fork
      begin
        while (watching[client] && watch_runs[client] == run) begin
          repeat (poll_cycles) @(posedge ctl.clk);
          take(client);
        end
      end
    join_none
  endtask

  task take(int client);
    bit [31:0] status;
    env.bus[client].rd(AddrIrqStatus, status);
    if (!status[IrqTick]) return;
    sx_tb_log::check("interrupt line", ctl.irq[client] == 1'b1, $sformatf(
                     "client %0d irq_o low with the tick cause enabled and set", client));
    raised[client]++;
    env.bus[client].wr(AddrIrqStatus, 32'h1 << IrqTick);
  endtask

  task stop_watch(int client);
    watching[client] = 1'b0;
    take(client);
  endtask

  // Ticks that must have completed by the end of the run
  function int settled(int client);
    sx_tb_tick_plan plan = env.tick_plan[client];
    int count = 0;
    for (
        longint k = plan.first_number;
        plan.issued(k) && plan.block(k) + sx_tb_tick_check::SettleBlocks <= env.tick_settled_block;
        k++
    ) begin
      count++;
    end
    return count;
  endfunction

  // Distinct tick numbers among the client's records
  function int numbers_seen(int client);
    bit seen[longint];
    foreach (env.ring[client].records[k]) begin
      if (env.ring[client].records[k].kind() == RecTick) begin
        seen[env.ring[client].records[k].tick_number()] = 1'b1;
      end
    end
    return seen.num();
  endfunction

  function bit batches_reached(int client, int least);
    bit ok = sx_tb_tick_check::batches[client] >= least;
    sx_tb_log::check("tick batches checked", ok, $sformatf(
                     "client %0d: %0d complete tick batches checked, expected %0d or more",
                     client,
                     sx_tb_tick_check::batches[client],
                     least
                     ));
    return ok;
  endfunction

  function bit no_tick_late(int client);
    sx_tb_tick_plan plan = env.tick_plan[client];
    longint next = plan.first_number + settled(client);
    bit ok = plan.block(next) > env.tick_settled_block;
    sx_tb_log::check("bench run ends between ticks", ok, $sformatf(
                     "client %0d: tick %0d at block %0d is still being written at the end",
                     client,
                     next,
                     plan.block(
                         next
                     )
                     ));
    return ok;
  endfunction
endclass

// Both clients with ticks of their own, at 1 ms and at 1.5 ms, over full-rate
// and decimated channels. Client 1 starts in the past, so its first ticks are
// skipped, and it disables every channel before its last tick, which must
// still complete with no record. The register rules are checked first.
class sx_tb_test_tick_basic extends sx_tb_test_sys;
  sx_tb_tick_driver ticks;
  int expected_raises[2];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task register_rules();
    // Reset values
    ticks.read_back(1, 0, 0, 1'b0, "at reset");

    // Alignment, minimum period and an enable before a period
    env.bus[1].wr(AddrTickStartLo, 32'h0001_0002, RespSlverr, "TICK_START_LO unaligned");
    env.bus[1].wr(AddrTickPeriod, 32'(TickPeriodMin - 4), RespSlverr, "TICK_PERIOD short");
    env.bus[1].wr(AddrTickPeriod, 32'(TickPeriodMin + 2), RespSlverr, "TICK_PERIOD unaligned");
    env.bus[1].wr(AddrTickCtrl, 32'h1, RespSlverr, "TICK_CTRL without a period");
    ticks.read_back(1, 0, 0, 1'b0, "after refused writes");

    // Accepted values read back, and the other client's map is untouched
    env.bus[1].wr(AddrTickStartLo, 32'h0001_0004, RespOkay, "TICK_START_LO");
    env.bus[1].wr(AddrTickStartHi, 32'h0000_00A5, RespOkay, "TICK_START_HI");
    env.bus[1].wr(AddrTickPeriod, 32'(TickPeriodMin), RespOkay, "TICK_PERIOD minimum");
    ticks.read_back(1, 64'hA5_0001_0004, TickPeriodMin, 1'b0, "after accepted writes");
    ticks.read_back(0, 0, 0, 1'b0, "of the other client");
  endtask

  // While enabled the start and the period are locked, and setting the
  // enable again does not restart the count
  task locked_writes(int client, longint start, longint period);
    env.bus[client].wr(AddrTickStartLo, 32'h0000_1000, RespSlverr, "TICK_START_LO while enabled");
    env.bus[client].wr(AddrTickStartHi, 32'h0000_0001, RespSlverr, "TICK_START_HI while enabled");
    env.bus[client].wr(AddrTickPeriod, 32'(2 * TickPeriodMin), RespSlverr,
                       "TICK_PERIOD while enabled");
    env.bus[client].wr(AddrTickCtrl, 32'h1, RespOkay, "TICK_CTRL set again");
    ticks.read_back(client, start, period, 1'b1, "after writes while enabled");
  endtask

  virtual task run();
    int clients[] = '{0, 0, 0, 0, 1, 1, 1};
    int rels[] = '{0, 1, 2, 3, 0, 1, 2};
    longint start0;
    longint start1;
    longint period1 = 61380;
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 800.0, 12.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 1023, 4, -1500.0, 500.5));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 3, -600.0, 44.9));
    env.add_spec(spec(1'b0, 1'b1, 1023, 1023, 2, 2200.0, 1000.1));
    env.add_spec(spec(1'b0, 1'b0, 1023, 93, 3, 3100.0, 901.2));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, 150.0, 77.7));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 4, 1900.0, 640.3));
    foreach (env.specs[k]) env.specs[k].align_group = env.specs[k].decim;
    boot();
    ticks = new(env, vifs.ctl);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3FF);
    register_rules();
    env.bring_up(clients, rels, chans);

    // Client 1 starts 0.6 of a period in the past, so tick 0 is skipped
    env.fe.wait_index(period1 * 7 / 10);
    start0 = (env.fe.block_now() + 12) * BlockSamples + 4 * longint'(env.rng.below(64));
    start1 = (env.fe.index_now() - (period1 * 6) / 10) / 4 * 4;
    ticks.start(0, start0, TickPeriodMin);
    ticks.start(1, start1, period1);
    sx_tb_log::check("bench skipped tick", env.tick_plan[1].first_number == 1, $sformatf(
                     "client 1 begins at tick %0d", env.tick_plan[1].first_number));
    for (int c = 0; c < 2; c++) ticks.watch(c, 500);
    locked_writes(0, start0, TickPeriodMin);

    // Three ticks of client 1 with channels, then one with an empty mask
    env.fe.wait_index(env.tick_plan[1].index(3) + 12 * BlockSamples);
    foreach (chans[k]) if (chans[k].client == 1) env.timed_disable(chans[k]);
    env.fe.wait_index(env.tick_plan[1].index(4) + 16 * BlockSamples);
    env.finish();
    for (int c = 0; c < 2; c++) ticks.stop_watch(c);
    for (int c = 0; c < 2; c++) expected_raises[c] = ticks.settled(c);
  endtask

  // Every settled tick raised the cause once, including the empty one
  virtual function bit reached();
    bit ok = 1'b1;
    for (int c = 0; c < 2; c++) begin
      sx_tb_log::check("tick cause once per batch", ticks.raised[c] == expected_raises[c],
                       $sformatf(
                       "client %0d: tick cause raised %0d times for %0d ticks",
                       c,
                       ticks.raised[c],
                       expected_raises[c]
                       ));
      ok &= ticks.raised[c] == expected_raises[c];
      ok &= ticks.no_tick_late(c);
    end
    ok &= ticks.batches_reached(0, 4);
    ok &= ticks.batches_reached(1, 3);
    sx_tb_log::check("empty tick without records", ticks.numbers_seen(1) == 3, $sformatf(
                     "client 1: records of %0d ticks, expected 3", ticks.numbers_seen(1)));
    ok &= ticks.numbers_seen(1) == 3;
    foreach (chans[k]) if (chans[k].client == 0) ok &= valid_dumps(chans[k], 2);
    return ok;
  endfunction
endclass

// One satellite on a full-rate channel and two decimated BPSK(1) channels.
// The first decimated channel has the full-rate channel's NCO settings at
// its own start block, so its replica leads its samples by 1.5 raw samples
// and its latch must differ by exactly the 3/8-step correction. The second
// starts 1.5 raw samples later in code and carrier, where a decimated loop
// settles because its samples are centred there, and its tick code phase
// must agree with the full-rate channel within 0.002 chip.
class sx_tb_test_tick_decim extends sx_tb_test_sys;
  sx_tb_tick_driver ticks;
  sx_sat sat;
  int agreed;
  int modelled;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Satellite code phase at a raw sample, in chips modulo the code length
  function real true_chips(longint index);
    real chips = env.sat_chips(sat, index);
    return chips - 1023.0 * $floor(chips / 1023.0);
  endfunction

  function real wrapped(real chips);
    while (chips > 511.5) chips -= 1023.0;
    while (chips < -511.5) chips += 1023.0;
    return chips;
  endfunction

  function real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Moves a decimated channel's initial code and carrier 1.5 raw samples on
  task centre(sx_tb_chan ch);
    longint code_rate = longint'(ch.mirror.ctl.code_rate);
    longint step = (longint'($signed(ch.mirror.ctl.carr_freq)) >>> 16) & 64'hFFFF_FFFF;
    longint pos = longint'(ch.mirror.cfg.init_chip) * 64'h1_0000_0000 +
        longint'(ch.mirror.cfg.init_frac) + (3 * code_rate) / 2;
    longint carr = (longint'(ch.mirror.cfg.init_carr) + (3 * step) / 2) & 64'hFFFF_FFFF;
    pos = pos % (64'd1023 * 64'h1_0000_0000);
    env.page_write(ch, PageInitCode, 32'(pos >> 32), 1'b1);
    env.page_write(ch, PageInitFrac, pos[31:0], 1'b1);
    env.page_write(ch, PageInitCarr, carr[31:0], 1'b1);
  endtask

  virtual task run();
    sx_tb_chan_spec full;
    sx_tb_chan_spec decim;
    build();
    full = spec(1'b0, 1'b0, 1023, 1023, 2, 1250.0, 311.4);
    sat  = env.plan_satellite(full);
    boot();
    ticks = new(env, vifs.ctl);
    for (int k = 0; k < 3; k++) begin
      sx_tb_chan ch;
      sx_tb_chan_spec s = spec(1'b0, k > 0, 1023, 1023, 2, 1250.0, 311.4);
      s.align_group = k > 0;
      env.program_channel(0, k, s, sat, ch, 5, k > 0 ? k - 1 : 0);
      chans.push_back(ch);
    end
    centre(chans[2]);
    foreach (chans[k]) env.enable_channel(chans[k]);
    ticks.start(0, (env.fe.block_now() + 12) * BlockSamples + 20, TickPeriodMin);
    env.fe.wait_index(env.tick_plan[0].index(3) + 12 * BlockSamples);
    env.finish();
    compare_phases();
  endtask

  function real latch_chips(sx_tb_chan ch, longint number);
    tick_latch_t latch = ch.tick_result[number].tick;
    return real'(latch.code_chip) + real'(latch.code_frac) / 4294967296.0;
  endfunction

  // The model's latches against the satellite first, so the expectation
  // itself is checked, then the records
  function void compare_phases();
    sx_tb_record got[3][longint];
    foreach (chans[0].tick_result[number]) begin
      if (!chans[1].tick_result.exists(number) || !chans[2].tick_result.exists(number)) continue;
      check_phases("model", number, latch_chips(chans[0], number), latch_chips(chans[1], number),
                   latch_chips(chans[2], number));
      modelled++;
    end
    foreach (env.ring[0].records[k]) begin
      sx_tb_record rec = env.ring[0].records[k];
      if (rec.kind() == RecTick && rec.chan() < 3) got[rec.chan()][rec.tick_number()] = rec;
    end
    foreach (got[0][number]) begin
      if (!got[1].exists(number) || !got[2].exists(number)) continue;
      check_phases("record", number, got[0][number].tick_chips(), got[1][number].tick_chips(),
                   got[2][number].tick_chips());
      if (!got[0][number].invalid() && !got[2][number].invalid()) agreed++;
    end
  endfunction

  function void check_phases(string source, longint number, real full_chips, real equal_chips,
                             real centred_chips);
    real rate_chips = real'(chans[0].mirror.ctl.code_rate) / 4294967296.0;
    real truth = true_chips(env.tick_plan[0].index(number));
    sx_tb_log::info($sformatf(
                    "%s tick %0d: full rate %0.6f, decimated %0.6f and %0.6f, satellite %0.6f chip",
                    source,
                    number,
                    full_chips,
                    equal_chips,
                    centred_chips,
                    truth
                    ));
    sx_tb_log::check(
        "full-rate tick phase", magnitude(wrapped(full_chips - truth)) <= 0.002, $sformatf(
        "%s tick %0d: %0.6f chip, satellite at %0.6f", source, number, full_chips, truth));
    sx_tb_log::check("decimated tick phase agrees", magnitude(wrapped(centred_chips - full_chips)
                     ) <= 0.002, $sformatf(
                     "%s tick %0d: decimated %0.6f chip, full rate %0.6f",
                     source,
                     number,
                     centred_chips,
                     full_chips
                     ));
    sx_tb_log::check("decimated tick correction", magnitude(
                     wrapped(full_chips - equal_chips) - 1.5 * rate_chips) <= 0.002, $sformatf(
                     "%s tick %0d: full rate %0.6f minus decimated %0.6f, expected %0.6f",
                     source,
                     number,
                     full_chips,
                     equal_chips,
                     1.5 * rate_chips
                     ));
  endfunction

  virtual function bit reached();
    bit ok = agreed >= 3 && modelled >= 3;
    sx_tb_log::check(
        "tick phases compared", ok, $sformatf(
        "%0d ticks with valid records of all three channels, %0d modelled", agreed, modelled));
    ok &= ticks.batches_reached(0, 3);
    foreach (chans[k]) ok &= valid_dumps(chans[k], 2);
    return ok;
  endfunction
endclass

// Ticks of both clients in the round where every channel dumps, at 94 units
// with raw records, a 500-cycle write response and AW and W backpressure.
// Every tick record must arrive and no dump may be dropped.
class sx_tb_test_tick_peak extends sx_tb_test_sys;
  int full_count[2] = '{44, 42};
  int decim_count[2] = '{12, 20};
  sx_tb_tick_driver ticks;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Raw sample at which most channels close a 1,023-chip epoch, in the
  // first such round at least a millisecond ahead
  function longint dump_round(longint after);
    longint ends[$];
    foreach (chans[k]) begin
      cfg_t cfg = chans[k].mirror.cfg;
      real  rate = real'(chans[k].mirror.ctl.code_rate) / 4294967296.0;
      real  pos = real'(cfg.init_chip) + real'(cfg.init_frac) / 4294967296.0;
      real  at = real'(longint'(cfg.start_block) * BlockSamples) + (1023.0 - pos) / rate;
      while (at < real'(after)) at += 1023.0 / rate;
      ends.push_back(longint'(at));
    end
    ends.sort();
    return ends[ends.size()/2] / 4 * 4;
  endfunction

  virtual task run();
    longint start;
    build(SigRandom);
    env.mem.b_latency = '{500, 500};
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    boot();
    ticks = new(env, vifs.ctl);
    load_clients(full_count, decim_count, 300.0);
    start = dump_round(env.fe.index_now() + SamplesPerMs / 2);
    ticks.start(0, start, TickPeriodMin);
    ticks.start(1, start + 4, TickPeriodMin);
    env.fe.wait_index(start + 2 * TickPeriodMin + 10 * BlockSamples);
    env.finish();
    for (int c = 0; c < 2; c++) expect_drops(c, 0, "ticks at the peak round");
  endtask

  virtual function bit reached();
    bit ok = env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    for (int c = 0; c < 2; c++) begin
      ok &= ticks.batches_reached(c, 3);
      ok &= no_gap_flags(c);
    end
    ok &= every_dump_timed();
    return ok;
  endfunction
endclass

// The core clock is held so the front-end FIFO overflows across client 0's
// tick, and client 1's tick falls in the first block after the gap, whose
// visit first spans the void blocks. Both records carry the invalid flag,
// and the next ticks are valid again.
class sx_tb_test_tick_span extends sx_tb_test_sys;
  sx_tb_tick_driver ticks;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    longint stall_block;
    longint stop_index;
    longint restart_index;
    build();
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 900.0, 100.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, -1700.0, 600.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 2, 2500.0, 900.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 33, 4, -350.0, 40.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 1200.0, 300.0));
    boot();
    ticks = new(env, vifs.ctl);
    env.bring_up('{0, 1, 1, 0, 1}, '{0, 0, 1, 1, 2}, chans);
    run_ms(0.4);

    // A 300-sample stall from offset 40 of a block voids it and the next one
    stall_block = env.fe.block_now() + 10;
    ticks.start(0, stall_block * BlockSamples + 160, TickPeriodMin);
    ticks.start(1, (stall_block + 2) * BlockSamples + 100, TickPeriodMin);
    env.fe.wait_index(stall_block * BlockSamples);
    env.fe.wait_block_offset(40);
    stop_index = env.fe.index_now();
    env.stop_core_clock(300);
    restart_index = env.fe.index_now();
    env.expect_gap_between(stop_index, stop_index + 48, restart_index, restart_index + 48);
    sx_tb_log::check("bench gap placement", stop_index + 48 < env.tick_plan[0].index(0
                     ) && env.tick_plan[0].index(0
                     ) < restart_index && restart_index + 48 < env.tick_plan[1].block(0
                     ) * BlockSamples && restart_index > (stall_block + 1) * BlockSamples,
                     $sformatf(
                     "gap from %0d to %0d, ticks at %0d and %0d",
                     stop_index,
                     restart_index,
                     env.tick_plan[0].index(
                         0
                     ),
                     env.tick_plan[1].index(
                         0
                     )
                     ));
    run_ms(0.2);
    for (int c = 0; c < 2; c++) env.check_irq_cause(c, IrqGap, "ingest gap");
    env.fe.wait_index(env.tick_plan[1].index(1) + 12 * BlockSamples);
    env.finish();
  endtask

  // Tick 0 of each client has only invalid records, tick 1 only valid ones
  function bit flags_of(int client, longint number, bit invalid);
    int right = 0;
    int wrong = 0;
    foreach (env.ring[client].records[k]) begin
      sx_tb_record rec = env.ring[client].records[k];
      if (rec.kind() != RecTick || rec.tick_number() != number) continue;
      if (rec.invalid() == invalid) right++;
      else wrong++;
    end
    sx_tb_log::check("tick flags across a gap", right > 0 && wrong == 0, $sformatf(
                     "client %0d tick %0d: %0d records with invalid %0d, %0d without",
                     client,
                     number,
                     right,
                     invalid,
                     wrong
                     ));
    return right > 0 && wrong == 0;
  endfunction

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) ok &= recovered(chans[k], 2);
    for (int c = 0; c < 2; c++) begin
      ok &= flags_of(c, 0, 1'b1);
      ok &= flags_of(c, 1, 1'b0);
      ok &= ticks.batches_reached(c, 2);
    end
    return ok;
  endfunction
endclass

// Enables, disables and a search hand-over around client 0's ticks. With
// tick 0 in block B: one channel is disabled in block B - 1, one in block B
// before its latch, and two in block B + 1, one of them decimated with its
// group still open. One channel is enabled just before the tick enable and
// one in block B + 1, after the issue. A channel that latched tick 0 is
// then disabled and handed over by the search to a new satellite, and a
// disabled channel is enabled again with a new generation. Client 1's own
// ticks carry on untouched.
class sx_tb_test_tick_churn extends sx_tb_test_search;
  sx_tb_tick_driver ticks;
  sx_sat search_sat;
  sx_tb_chan steady[$];
  sx_tb_chan handed;
  sx_tb_chan again;
  bit handed_enabled;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task wait_block(longint block);
    env.fe.wait_index(block * BlockSamples);
  endtask

  // Until a disabled channel has drained
  task drain(sx_tb_chan ch);
    bit [31:0] state;
    int tries = 0;
    do begin
      repeat (200) @(posedge vifs.ctl.clk);
      env.bus[ch.client].rd(page_addr(ch.rel, PageState), state);
      tries++;
    end while (state[1] && tries < 50);
    sx_tb_log::check("channel drained", !state[1], $sformatf("%s still draining", ch.name));
    env.admission.drained(ch.abs);
  endtask

  // Records of a tick that have reached the ring
  function int tick_records(int client, longint number);
    int count = 0;
    foreach (env.ring[client].records[k]) begin
      if (env.ring[client].records[k].kind() == RecTick &&
          env.ring[client].records[k].tick_number() == number) begin
        count++;
      end
    end
    return count;
  endfunction

  // Structural page of the hand-over channel for the searched code
  task prepare_handover(int rel, output sx_tb_chan ch);
    ch = new(0, rel, env.chan_abs(0, rel), env.code_words(0));
    env.chans.push_back(ch);
    env.page_write(ch, PageMode, 32'h0, 1'b1);
    env.page_write(ch, PagePrim, 32'(code_base[0]) | (32'(1022) << 16), 1'b1);
    env.page_write(ch, PageData, 32'(code_base[0]), 1'b1);
    env.page_write(ch, PageSec, 32'(code_base[0] + 32), 1'b1);
    env.page_write(ch, PageDump, 32'd1022, 1'b1);
    env.page_write(ch, PageTrack, 32'd2 | (32'd1 << 3) | (32'h1 << 8), 1'b1);
  endtask

  // Polls the channel state until the search enables it, then reads back the
  // words the hand-over wrote so the model can follow the channel
  task await_handover(sx_tb_chan ch, int limit_ms);
    bit [31:0] state;
    longint polled = env.fe.index_now();
    longint previous;
    longint deadline = env.fe.block_now() + longint'(limit_ms) * SamplesPerMs / BlockSamples;
    bit [7:0] offsets[$] = '{
        PageInitCode,
        PageInitFrac,
        PageInitCarr,
        PageStart,
        PageFreqLo,
        PageFreqHi,
        PageRate,
        PageCodeRate
    };
    do begin
      repeat (300) @(posedge vifs.ctl.clk);
      previous = polled;
      polled   = env.fe.index_now();
      env.bus[0].rd(page_addr(ch.rel, PageState), state);
    end while (!state[0] && env.fe.block_now() < deadline);
    handed_enabled = state[0];
    sx_tb_log::check("hand-over enabled the channel", handed_enabled, $sformatf(
                     "%s not enabled by the search", ch.name));
    if (!handed_enabled) return;
    ch.enable_index = previous;
    ch.enable_done_index = env.fe.index_now();
    foreach (offsets[k]) begin
      bit [31:0] value;
      env.bus[0].rd(page_addr(ch.rel, offsets[k]), value);
      void'(ch.mirror.write_reg(page_word(offsets[k]), value));
      ch.setup_offset.push_back(offsets[k]);
      ch.setup_data.push_back(value);
    end
    env.rebalance_sync(ch.enable_index);
    sx_tb_log::check("hand-over admission", env.score_enable(
                     ch, ch.enable_index, ch.enable_done_index, AdmitAccepted) == AdmitAccepted,
                     $sformatf("%s enabled by the search, refused by the model", ch.name));
    void'(env.admission.enable_chan(ch.abs, ch.mirror.cfg, ch.mirror.ctl));
    ch.gen = env.admission.gen[ch.abs];
    sx_tb_log::check("hand-over generation", state[5:2] == ch.gen, $sformatf(
                     "%s STATE 0x%02h, model generation %0d", ch.name, state[7:0], ch.gen));
    ch.mirror.enabled(ch.gen);
    ch.enabled = 1'b1;
    ch.start_block = longint'(ch.mirror.cfg.start_block);
    ch.enable_block = ch.start_block - 1;
    sx_tb_log::info($sformatf(
                    "%s handed over in samples %0d to %0d, start block %0d",
                    ch.name,
                    ch.enable_index,
                    ch.enable_done_index,
                    ch.start_block
                    ));
  endtask

  virtual task run();
    sx_tb_chan_spec s;
    sx_tb_chan_spec late_specs[3];
    sx_sat late_sats[3];
    sx_tb_chan before_tick;
    sx_tb_chan after_issue;
    sx_tb_search_job job;
    bit zero_chip[] = new[1];
    bit accepted;
    int slot;
    int sec_base;
    int decim_phase;
    longint tick_block;
    build();

    // Steady and churned channels, channel 7 to be handed over later
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, 700.0, 20.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 2, -900.0, 130.0));
    env.add_spec(spec(1'b1, 1'b0, 1023, 341, 3, 1600.0, 250.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, -2100.0, 380.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 4, 2600.0, 470.0));
    env.add_spec(spec(1'b0, 1'b1, 1023, 341, 2, 400.0, 590.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 341, 2, -300.0, 660.0));
    env.add_spec(spec(1'b0, 1'b0, 1023, 1023, 3, 3300.0, 720.0));
    foreach (env.specs[k]) env.specs[k].align_group = env.specs[k].decim;
    for (int k = 0; k < 3; k++) begin
      late_specs[k] = spec(1'b0, 1'b0, 1023, 341, 2, -1200.0 + 900.0 * k, 800.0 + 60.0 * k);
      late_sats[k]  = env.plan_satellite(late_specs[k]);
    end
    s = spec(1'b0, 1'b0, 1023, 1023, 2, 1370.0, 511.3);
    s.cn0 = 52.0;
    search_sat = env.plan_satellite(s);
    boot();
    ticks = new(env, vifs.ctl);
    env.bring_up('{0, 0, 0, 0, 0, 0, 0, 1}, '{0, 1, 2, 3, 4, 5, 7, 0}, steady);

    // Tick 0 two to three blocks before the decimated channel 5's group ends
    decim_phase = steady[5].phase;
    tick_block  = env.fe.block_now() + 14;
    while ((decim_phase - int'(tick_block % 4) + 4) % 4 < 2) tick_block++;

    // Enabled just before the tick enable, so it is in the first mask
    env.program_channel(0, 6, late_specs[0], late_sats[0], before_tick, 3);
    env.enable_channel(before_tick);
    ticks.start(0, tick_block * BlockSamples + 44, TickPeriodMin);
    ticks.start(1, (tick_block + 37) * BlockSamples + 8, TickPeriodMin);

    // Disables one block before the tick, in its block and one block after
    wait_block(tick_block - 1);
    env.timed_disable(steady[2]);
    wait_block(tick_block);
    env.timed_disable(steady[3]);
    wait_block(tick_block + 1);
    env.timed_disable(steady[4]);
    env.timed_disable(steady[5]);

    // Enabled after the issue, so not in tick 0
    env.program_channel(0, 8, late_specs[1], late_sats[1], after_issue, 3);
    env.enable_channel(after_issue);

    // Once tick 0 has landed, channel 7 leaves, and channel 3 returns with a
    // new generation before tick 1
    while (tick_records(
        0, 0
    ) == 0 && env.fe.block_now() < tick_block + 40) begin
      repeat (1000) @(posedge vifs.ctl.clk);
    end
    repeat (2 * sx_tb_tick_check::BatchCycles) @(posedge vifs.ctl.clk);
    env.timed_disable(steady[6]);
    drain(steady[3]);
    env.program_channel(0, 3, late_specs[2], late_sats[2], again, 3);
    env.enable_channel(again);
    drain(steady[6]);

    // The search hands its satellite over to channel 7 while ticks run
    env.load_code(0, search_sat.code, code_base[0]);
    zero_chip[0] = 1'b0;
    env.load_code(0, zero_chip, sec_base);
    prepare_handover(7, handed);
    job = new();
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = 1250;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.fine = 1'b1;
    job.handover = 1'b1;
    job.chan = handed.rel;
    job.start_phase = int'($floor(expected_phase(search_sat, env.fe.index_now()))) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;
    submit_job(0, job, accepted, slot);
    sx_tb_log::check("job accepted", accepted, "hand-over job refused");
    await_handover(handed, 14);
    env.fe.wait_index(env.fe.index_now() + 2 * TickPeriodMin + 8 * BlockSamples);
    env.finish();
  endtask

  // Tick records of one tenure
  function int in_ticks(sx_tb_chan ch);
    int count = 0;
    foreach (env.ring[0].records[k]) begin
      sx_tb_record rec = env.ring[0].records[k];
      if (rec.kind() == RecTick && rec.chan() == ch.rel && rec.gen() == ch.gen) count++;
    end
    return count;
  endfunction

  // Which channels tick 0 and tick 1 reached, for the log
  function void report(longint number);
    string names = "";
    foreach (env.ring[0].records[k]) begin
      sx_tb_record rec = env.ring[0].records[k];
      if (rec.kind() == RecTick && rec.tick_number() == number) begin
        names = {names, $sformatf(" %0d/%0d", rec.chan(), rec.gen())};
      end
    end
    sx_tb_log::info($sformatf("tick %0d has records of channels%s", number, names));
  endfunction

  virtual function bit reached();
    bit ok = ticks.batches_reached(0, 6);
    report(0);
    report(1);
    ok &= ticks.batches_reached(1, 6);
    ok &= handed_enabled;
    sx_tb_log::check("hand-over tenure ticked", handed_enabled && in_ticks(handed) > 0, $sformatf(
                     "%s gen %0d has %0d tick records", handed.name, handed.gen, in_ticks(handed)));
    ok &= handed_enabled && in_ticks(handed) > 0;
    sx_tb_log::check("old tenure ticked", in_ticks(steady[6]) > 0, $sformatf(
                     "%s gen %0d has no tick record", steady[6].name, steady[6].gen));
    ok &= in_ticks(steady[6]) > 0;
    sx_tb_log::check("returned tenure ticked", in_ticks(again) > 0, $sformatf(
                     "%s gen %0d has no tick record", again.name, again.gen));
    ok &= in_ticks(again) > 0;
    ok &= valid_dumps(steady[0], 3);
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_tick_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_tick_basic": begin
      sx_tb_test_tick_basic test = new(vifs, seed, name);
      return test;
    end
    "sys_tick_decim": begin
      sx_tb_test_tick_decim test = new(vifs, seed, name);
      return test;
    end
    "sys_tick_peak": begin
      sx_tb_test_tick_peak test = new(vifs, seed, name);
      return test;
    end
    "sys_tick_span": begin
      sx_tb_test_tick_span test = new(vifs, seed, name);
      return test;
    end
    "sys_tick_churn": begin
      sx_tb_test_tick_churn test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
