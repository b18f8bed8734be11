// System tests of the record path, the control words and client isolation

class sx_tb_test_sys extends sx_tb_test;
  sx_tb_chan chans[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // A channel with 1,023-chip dumps whose epochs end in the same round as
  // every other channel built with the same code phase
  function sx_tb_chan_spec aligned_spec(bit decim, real code_phase, int dump_len = 1023);
    sx_tb_chan_spec s;
    bit boc = !decim && env.rng.flip();
    real doppler = real'(env.rng.below(8001)) - 4000.0;
    s = spec(
        boc,
        decim,
        1023,
        dump_len,
        2 + int'(env.rng.below(
            3
        )),
        doppler,
        code_phase + 0.25 * real'(env.rng.below(
            16))
    );
    s.add_satellite = 1'b0;
    return s;
  endfunction

  // Full-rate and decimated channels of both clients, decimated ones spread
  // through each client's range, each enabled right after its page
  task load_clients(int full_count[2], int decim_count[2], real code_phase, int dump_len = 1023);
    int clients[$];
    int rels[$];
    for (int c = 0; c < 2; c++) begin
      int total = full_count[c] + decim_count[c];
      for (int k = 0; k < total; k++) begin
        bit decim = (k + 1) * decim_count[c] / total != k * decim_count[c] / total;
        env.add_spec(aligned_spec(decim, code_phase, dump_len));
        clients.push_back(c);
        rels.push_back(k);
      end
    end
    foreach (env.specs[k]) begin
      sx_tb_chan ch;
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
  endtask

  task expect_drops(int client, bit [31:0] want, string what);
    bit [31:0] drops;
    env.bus[client].rd(AddrRingDrops, drops);
    sx_tb_log::check("ring drops", drops == want, $sformatf(
                     "client %0d RING_DROPS %0d, expected %0d (%s)", client, drops, want, what));
  endtask

  function bit no_gap_flags(int client);
    int flagged = 0;
    foreach (env.ring[client].records[k]) if (env.ring[client].records[k].gap()) flagged++;
    sx_tb_log::check("gap flag", flagged == 0, $sformatf(
                     "client %0d: %0d records with the gap flag", client, flagged));
    return flagged == 0;
  endfunction

  function bit every_dump_timed();
    bit ok = env.latency_unmeasured == 0 && env.latency_checked == env.dumps_valid;
    sx_tb_log::check("every valid dump timed", ok, $sformatf(
                     "%0d of %0d valid dumps timed, %0d without a measurement",
                     env.latency_checked,
                     env.dumps_valid,
                     env.latency_unmeasured
                     ));
    return ok;
  endfunction

  function bit outstanding_reached(int client, int least);
    bit ok = env.mem.outstanding_max[client] >= least;
    sx_tb_log::check("bursts outstanding reached", ok, $sformatf(
                     "client %0d had at most %0d bursts outstanding, expected %0d or more",
                     client,
                     env.mem.outstanding_max[client],
                     least
                     ));
    return ok;
  endfunction

  // Dumps the model predicts for a client's channels that never arrived
  function int missing_dumps(int client);
    int missing = 0;
    foreach (chans[k]) if (chans[k].client == client) missing += chans[k].skipped;
    return missing;
  endfunction
endclass

// Exactly 94 units with every channel dumping in one round, raw records on,
// a 500-cycle write response and random AW and W backpressure. Nothing may
// be dropped and every valid dump must land within its target.
class sx_tb_test_burst_latency extends sx_tb_test_sys;
  int full_count [2] = '{44, 42};
  int decim_count[2] = '{12, 20};

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    build(SigRandom);
    env.mem.b_latency = '{500, 500};
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    boot();
    load_clients(full_count, decim_count, 300.0);
    run_ms(3.0);
    env.finish();
    for (int c = 0; c < 2; c++) expect_drops(c, 0, "peak round at 500 cycles");
  endtask

  virtual function bit reached();
    bit ok = env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    foreach (chans[k]) ok &= valid_dumps(chans[k], 2);
    for (int c = 0; c < 2; c++) begin
      ok &= no_gap_flags(c);
      ok &= outstanding_reached(c, 4);
    end
    ok &= every_dump_timed();
    return ok;
  endfunction
endclass

// Client 1's ring sits in memory that answers after 2,000 cycles, while
// client 0 meets its peak dump load at 500 cycles. Client 1 drops records,
// and client 0 must drop none and keep its latency.
class sx_tb_test_slow_client extends sx_tb_test_sys;
  int full_count[2] = '{44, 42};
  int decim_count[2] = '{12, 20};
  bit [31:0] drops1;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    build(SigRandom);
    env.mem.b_latency = '{500, 2000};
    env.mem.aw_ready_percent = 80;
    env.mem.w_ready_percent = 80;
    env.drop_tolerant[1] = 1'b1;
    env.drop_windows_allowed = 8;
    boot();
    load_clients(full_count, decim_count, 300.0);
    run_ms(3.0);
    env.finish();
    expect_drops(0, 0, "client 1 at 2,000 cycles");
    env.bus[1].rd(AddrRingDrops, drops1);
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    int missing = missing_dumps(1);
    foreach (chans[k]) if (chans[k].client == 0) ok &= valid_dumps(chans[k], 2);
    ok &= no_gap_flags(0);
    ok &= every_dump_timed();
    ok &= outstanding_reached(1, 16);
    sx_tb_log::check("slow client drops counted", drops1 > 0 && drops1 >= 32'(missing), $sformatf(
                     "client 1 RING_DROPS %0d with %0d predicted dumps missing", drops1, missing));
    ok &= drops1 > 0;
    return ok;
  endfunction
endclass

// An error response with several of client 0's bursts outstanding. The ring
// halts, RING_WRPTR stops after the last OKAY before the error, later OKAY
// responses do not move it, and the halt interrupts. A restart then writes
// on from that slot.
class sx_tb_test_error_outstanding extends sx_tb_test_sys;
  int error_burst = 37;
  int full_count[2] = '{24, 4};
  int decim_count[2] = '{0, 0};
  bit [31:0] drops;
  bit [31:0] wrptr_halted;
  int outstanding_then;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    bit [31:0] wrptr;
    bit [31:0] ctrl;
    build(SigRandom);
    env.mem.b_latency = '{400, 100};
    env.mem.error_at[0].push_back(error_burst);
    env.drop_tolerant[0] = 1'b1;
    boot();
    load_clients(full_count, decim_count, 300.0, 341);
    while (env.mem.errors_sent[0] == 0) @(posedge vifs.ctl.clk);
    outstanding_then = env.mem.outstanding_at_error[0];
    sx_tb_log::info(
        $sformatf(
        "error response to burst %0d with %0d more outstanding", error_burst, outstanding_then));

    // Every burst issued before the halt has been answered
    while (env.mem.outstanding[0] > 0) @(posedge vifs.ctl.clk);
    run_ms(0.2);
    env.pause_reader(0);
    env.bus[0].rd(AddrRingWrptr, wrptr_halted);
    sx_tb_log::check("write pointer at the last OKAY", wrptr_halted == 32'(error_burst), $sformatf(
                     "RING_WRPTR %0d after an error on burst %0d", wrptr_halted, error_burst));
    sx_tb_log::check("no burst on a halted ring", env.mem.shadow[0].late_after_halt == 0, $sformatf(
                     "%0d bursts issued after the error response", env.mem.shadow[0].late_after_halt
                     ));
    env.bus[0].rd_expect(AddrRingCtrl, 32'h3, "RING_CTRL halted");
    env.check_irq_cause(0, IrqHalted, "ring halted");
    env.bus[1].rd_expect(AddrRingCtrl, 32'h1, "client 1 RING_CTRL");
    expect_drops(1, 0, "client 0 halted");
    run_ms(0.1);
    env.bus[0].rd_expect(AddrRingWrptr, wrptr_halted, "RING_WRPTR held while halted");

    // Restart from the committed slot
    env.poll(0);
    env.mem.ring_restart(0);
    env.bus[0].wr(AddrRingCtrl, 32'h3);
    env.bus[0].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check("ring restarted", ctrl == 32'h1, $sformatf(
                     "RING_CTRL 0x%0h after restart", ctrl));
    env.bus[0].rd(AddrRingDrops, drops);
    env.resume_reader(0);
    run_ms(0.8);
    env.bus[0].rd(AddrRingWrptr, wrptr);
    sx_tb_log::check("ring writes after restart", wrptr > wrptr_halted, $sformatf(
                     "RING_WRPTR %0d after restart, %0d at the halt", wrptr, wrptr_halted));
    env.finish();
  endtask

  // Every predicted dump that did not arrive was counted as dropped: the
  // errored burst, the bursts behind it and the records made while halted.
  virtual function bit reached();
    int missing = missing_dumps(0);
    bit ok;
    sx_tb_log::info($sformatf(
                    "client 0: %0d predicted dumps missing, RING_DROPS %0d", missing, drops));
    env.check_gap_flags(0, error_burst);
    sx_tb_log::check("drops counted", drops == 32'(missing), $sformatf(
                     "RING_DROPS %0d with %0d predicted dumps missing", drops, missing));
    ok = outstanding_then >= 3 && env.mem.errors_sent[0] == 1 && drops == 32'(missing);
    sx_tb_log::check("several bursts outstanding at the error", outstanding_then >= 3, $sformatf(
                     "%0d bursts outstanding behind the error", outstanding_then));
    foreach (chans[k]) ok &= valid_dumps(chans[k], 10);
    ok &= no_gap_flags(1);
    return ok;
  endfunction
endclass

// A 16-record ring filled to its last slot while bursts are in flight and
// responses are slow. No burst may go to a slot that holds an unread record,
// the ring reads full exactly, and what overflows is dropped and counted.
class sx_tb_test_ring_last_slot extends sx_tb_test_sys;
  int full_count[2] = '{6, 2};
  int decim_count[2] = '{2, 0};
  bit [31:0] unread_full;
  bit [31:0] drops;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    bit [31:0] wrptr;
    build(SigRandom);
    env.mem.b_latency = '{1500, 0};
    env.mem.aw_ready_percent = 70;
    env.drop_tolerant[0] = 1'b1;
    env.drop_windows_allowed = 4;
    env.check_latency = 1'b0;
    boot(4, 200);
    load_clients(full_count, decim_count, 300.0, 93);
    run_ms(0.4);

    // Client 0 stops reading; its ring fills behind bursts still in flight
    env.pause_reader(0);
    run_ms(0.6);
    env.bus[0].rd(AddrRingWrptr, wrptr);
    unread_full = wrptr - 32'(env.ring[0].rd);
    sx_tb_log::check("ring filled to the last slot", unread_full == 32'd16, $sformatf(
                     "%0d unread records in a 16-record ring", unread_full));
    env.bus[0].rd(AddrRingDrops, drops);
    sx_tb_log::check("drops while full", drops > 0, "RING_DROPS zero with the ring full");
    env.check_irq_cause(0, IrqDrops, "records dropped");

    env.resume_reader(0);
    run_ms(0.8);
    env.finish();
    expect_drops(1, 0, "client 0 full");
  endtask

  virtual function bit reached();
    int missing = missing_dumps(0);
    bit ok = unread_full == 32'd16;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 10);
    ok &= outstanding_reached(0, 8);
    ok &= no_gap_flags(1);
    sx_tb_log::check("drops counted", drops > 0 && missing > 0, $sformatf(
                     "RING_DROPS %0d during the stall, %0d predicted dumps missing", drops, missing
                     ));
    return ok && drops > 0;
  endfunction
endclass

// A slew followed by a frequency write in one window, a frequency write one
// visit after a slew, and exactly sixteen slews between two visits of a
// decimated channel. Each slew acts once, the sixteen with the last word.
class sx_tb_test_slew_freq extends sx_tb_test_sys;
  int slews_in_window;
  longint window_first;
  longint window_last;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task write_live(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data, longint block);
    bit ok = ch.mirror.write_reg(page_word(offset), data);
    env.bus[ch.client].wr(page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
                          "%s live page 0x%02h", ch.name, offset));
    if (ok) begin
      ch.live_offset.push_back(offset);
      ch.live_data.push_back(data);
      ch.live_block.push_back(block);
    end
  endtask

  // Writes placed after one block's round has read the contexts and done
  // before the next round starts
  task window_writes(sx_tb_chan ch, bit [7:0] offsets[$], bit [31:0] values[$]);
    longint block;
    env.fe.wait_block_offset(96);
    block = env.fe.block_now();
    foreach (offsets[k]) write_live(ch, offsets[k], values[k], block);
    sx_tb_log::check("bench write timing",
                     env.fe.block_now() == block && env.fe.index_now() % 256 < 240, $sformatf(
                     "%s writes in block %0d finished late", ch.name, block));
  endtask

  virtual task run();
    sx_tb_chan a;
    sx_tb_chan b;
    sx_tb_chan_spec full;
    sx_tb_chan_spec decim;
    longint freq;
    longint block;
    build();
    full = spec(1'b0, 1'b0, 1023, 93, 3, 1300.0, 120.0);
    full.doppler_rate = 30000.0;
    decim = spec(1'b1, 1'b1, 1023, 93, 2, -700.0, 480.0);
    env.add_spec(full);
    env.add_spec(decim);
    boot();
    env.bring_up('{0, 1}, '{0, 0}, chans);
    a = chans[0];
    b = chans[1];
    run_ms(0.5);

    // Slew, then a new frequency before the same visit
    freq = longint'($signed(a.mirror.ctl.carr_freq)) + 64'sd700_000_000;
    window_writes(a, '{PageSlew, PageFreqLo, PageFreqHi},
                  '{32'h0000_6000, freq[31:0], {16'h0, freq[47:32]}});
    run_ms(0.3);

    // Slew, one visit, then a frequency write that must not repeat the slew
    window_writes(a, '{PageSlew}, '{32'hFFFF_B000});
    env.wait_blocks(2);
    freq = freq - 64'sd400_000_000;
    window_writes(a, '{PageFreqLo, PageFreqHi}, '{freq[31:0], {16'h0, freq[47:32]}});
    run_ms(0.3);

    // Sixteen slews between two visits of the decimated channel. Its round
    // of block p (p = phase mod 4) reads the context at the start of block
    // p + 1, so writes from block p + 1 on are seen by the round of p + 4.
    while (int'(env.fe.block_now() % 4) != (b.phase + 1) % 4) env.wait_blocks(1);
    env.fe.wait_block_offset(96);
    block = env.fe.block_now();
    window_first = block;
    for (int k = 0; k < 16; k++) begin
      write_live(b, PageSlew, k == 15 ? 32'h0000_5000 : 32'(k + 1) << 12, block);
      slews_in_window++;
    end
    window_last = env.fe.block_now();
    sx_tb_log::check("bench write timing", window_last < block + 3, $sformatf(
                     "sixteen slews from block %0d ran to block %0d", block, window_last));
    run_ms(0.8);
    env.finish();
  endtask

  // The decimated channel must dump valid epochs after its slews, and a
  // model that skipped the sixteenth slew would predict other dumps
  virtual function bit reached();
    bit ok = slews_in_window == 16;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 4);
    ok &= slew_visible(chans[1]);
    return ok;
  endfunction

  function bit slew_visible(sx_tb_chan ch);
    int after = 0;
    foreach (ch.expected_block[k]) begin
      if (ch.expected_block[k] > window_last + 4 && !ch.expected[k].d.invalid) after++;
    end
    sx_tb_log::check("valid dumps after the slews", after >= 2, $sformatf(
                     "%s: %0d valid dumps predicted after the sixteen slews", ch.name, after));
    return after >= 2;
  endfunction
endclass

// Client 1 cycles its channel enables, lets its ring fill and gets AXI error
// responses. Client 0's pages, quota, channel states and records stay exactly
// as it left them, checked while client 1 works.
class sx_tb_test_isolation extends sx_tb_test_sys;
  sx_tb_chan victims[$];
  sx_tb_chan cyclers[$];
  int cycles_done;
  int context_checks;
  bit stop_checks;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Every register client 0 wrote reads back as written, and its channel
  // states, cost and allocation are as the model has them
  task check_victim();
    bit [31:0] value;
    foreach (victims[k]) begin
      sx_tb_chan ch = victims[k];
      bit [31:0] last[bit [7:0]];
      foreach (ch.setup_offset[j]) last[ch.setup_offset[j]] = ch.setup_data[j];
      foreach (ch.live_offset[j]) last[ch.live_offset[j]] = ch.live_data[j];
      foreach (last[offset]) begin
        env.bus[0].rd(page_addr(ch.rel, offset), value);
        sx_tb_log::check(
            "victim context", value == last[offset], $sformatf(
            "%s page 0x%02h reads 0x%08h, written 0x%08h", ch.name, offset, value, last[offset]));
      end
      env.bus[0].rd(page_addr(ch.rel, PageState), value);
      sx_tb_log::check("victim context", value[0] && !value[1] && value[5:2] == ch.gen, $sformatf(
                       "%s STATE 0x%02h, expected enabled with gen %0d", ch.name, value[7:0], ch.gen
                       ));
    end
    env.bus[0].rd_expect(AddrCost, 32'(env.admission.cost[0]), "client 0 COST");
    env.bus[0].rd_expect(AddrAllocQuota, 32'(env.part.quota0), "client 0 ALLOC_QUOTA");
    env.bus[0].rd_expect(AddrRingCtrl, 32'h1, "client 0 RING_CTRL");
    env.bus[0].rd_expect(AddrRingDrops, 32'h0, "client 0 RING_DROPS");
    env.bus[0].rd(AddrIrqStatus, value);
    sx_tb_log::check("victim interrupts", value[IrqHalted] == 1'b0 && value[IrqDrops] == 1'b0,
                     $sformatf("client 0 IRQ_STATUS 0x%02h", value[7:0]));
    context_checks++;
  endtask

  // Disable, wait for the drain, move the start block and enable again
  task cycle(sx_tb_chan ch);
    bit [31:0] state;
    int resp;
    int tries = 0;
    env.bus[1].write(AddrChDisable, 32'(ch.rel), resp);
    sx_tb_log::check("aggressor disable", resp == RespOkay, $sformatf(
                     "%s disable response %0d", ch.name, resp));
    void'(env.admission.disable_chan(ch.abs));
    ch.mirror.disabled();
    do begin
      repeat (200) @(posedge vifs.ctl.clk);
      env.bus[1].rd(page_addr(ch.rel, PageState), state);
      tries++;
    end while (state[1] && tries < 50);
    sx_tb_log::check("aggressor drained", !state[1], $sformatf("%s still draining", ch.name));
    env.admission.drained(ch.abs);
    ch.start_block = env.fe.block_now() + 4;
    env.page_write(ch, PageStart, 32'(ch.start_block), 1'b0);
    env.enable_channel(ch);
    cycles_done++;
  endtask

  virtual task run();
    int clients[$];
    int rels[$];
    build(SigRandom);
    env.mem.b_latency = '{200, 900};
    env.mem.error_at[1] = '{30, 31, 95};
    env.ignore_client[1] = 1'b1;

    // Client 0 tracks eight channels, client 1 runs twenty and cycles six
    for (int k = 0; k < 8; k++) begin
      env.add_spec(aligned_spec(k % 4 == 3, 200.0, 341));
      clients.push_back(0);
      rels.push_back(k);
    end
    for (int k = 0; k < 20; k++) begin
      env.add_spec(aligned_spec(k % 5 == 4, 200.0, 93));
      clients.push_back(1);
      rels.push_back(k);
    end
    boot();
    foreach (env.specs[k]) begin
      sx_tb_chan ch;
      env.program_channel(clients[k], rels[k], env.specs[k], env.sats[k], ch, 6);
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    foreach (chans[k]) begin
      if (chans[k].client == 0) victims.push_back(chans[k]);
      else if (!chans[k].decim && cyclers.size() < 6) cyclers.push_back(chans[k]);
    end
    run_ms(0.3);
    check_victim();

    fork
      begin
        while (!stop_checks) begin
          run_ms(0.2);
          if (!stop_checks) check_victim();
        end
      end
      begin
        // Client 1 stops reading, so its ring fills, and cycles its channels
        env.pause_reader(1);
        for (int round = 0; round < 3; round++) begin
          foreach (cyclers[k]) cycle(cyclers[k]);
          run_ms(0.3);
          if (round == 1) begin
            bit [31:0] ctrl;
            env.bus[1].rd(AddrRingCtrl, ctrl);
            if (ctrl[1]) begin
              env.mem.ring_restart(1);
              env.bus[1].wr(AddrRingCtrl, 32'h3);
            end
            env.resume_reader(1);
          end
        end
        stop_checks = 1'b1;
      end
    join
    check_victim();
    run_ms(0.3);
    env.finish();
    check_victim();
  endtask

  // Client 0's records are compared bit-exactly by the scoreboard, with no
  // drop allowed, while client 1 hit every kind of trouble
  virtual function bit reached();
    bit ok = cycles_done == 18 && context_checks >= 5;
    sx_tb_log::check("aggressor activity", ok && env.mem.errors_sent[1] > 0, $sformatf(
                     "%0d enable cycles, %0d context checks, %0d error responses to client 1",
                     cycles_done,
                     context_checks,
                     env.mem.errors_sent[1]
                     ));
    ok &= env.mem.errors_sent[1] > 0;
    foreach (victims[k]) ok &= valid_dumps(victims[k], 4);
    ok &= no_gap_flags(0);
    ok &= every_dump_timed();
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_sys_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_burst_latency": begin
      sx_tb_test_burst_latency test = new(vifs, seed, name);
      return test;
    end
    "sys_slow_client": begin
      sx_tb_test_slow_client test = new(vifs, seed, name);
      return test;
    end
    "sys_error_outstanding": begin
      sx_tb_test_error_outstanding test = new(vifs, seed, name);
      return test;
    end
    "sys_ring_last_slot": begin
      sx_tb_test_ring_last_slot test = new(vifs, seed, name);
      return test;
    end
    "sys_slew_freq": begin
      sx_tb_test_slew_freq test = new(vifs, seed, name);
      return test;
    end
    "sys_isolation": begin
      sx_tb_test_isolation test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
