// System tests of the record path, the control words and client isolation

// Search registers of each client's map
localparam bit [19:0] AddrJobCode = 20'h00100;
localparam bit [19:0] AddrJobCodeRate = 20'h00104;
localparam bit [19:0] AddrJobPhase = 20'h00108;
localparam bit [19:0] AddrJobGrid = 20'h0010C;
localparam bit [19:0] AddrJobFreq = 20'h00110;
localparam bit [19:0] AddrJobSpacing = 20'h00114;
localparam bit [19:0] AddrJobThreshold = 20'h00118;
localparam bit [19:0] AddrJobFlags = 20'h0011C;
localparam bit [19:0] AddrJobSubmit = 20'h00120;
localparam bit [19:0] AddrJobCancel = 20'h00124;
localparam bit [19:0] AddrSearchStatus = 20'h00128;
localparam int IrqSearchDone = 6;
localparam int IrqSearchCancelled = 7;

// Nominal code rate, 1.023 Mchip/s at 40.92 Msps in 2^-32 chip per raw sample
localparam longint NominalCodeRate = 64'd107374182;

// One search job as a client stages it
class sx_tb_search_job;
  int code_base;
  int code_len = 1023;
  bit boc;
  longint code_rate = NominalCodeRate;
  int start_phase;
  int phases = 64;
  int step = 1;
  int bin_count = 1;
  int center_hz;
  int spacing_hz = 500;
  int sums = 1;
  int threshold = 16'hFFFF;
  bit fine;
  bit reuse = 1'b1;
  bit handover;
  int chan;
endclass

// A search result as the client reads it from its ring
class sx_tb_search_result;
  sx_tb_record rec;
  longint landed;

  function bit detected();
    return rec.data[5];
  endfunction

  function bit cancelled();
    return rec.data[6];
  endfunction

  function bit invalid_snap();
    return rec.data[7];
  endfunction

  function int slot();
    return int'(rec.data[10:8]);
  endfunction

  function bit attempted();
    return rec.data[12];
  endfunction

  function bit fine_valid();
    return rec.data[13];
  endfunction

  function bit captured();
    return rec.data[14];
  endfunction

  function admit_e outcome();
    return admit_e'(rec.data[26:24]);
  endfunction

  function int step();
    return int'(rec.data[31:27]);
  endfunction

  // Projected channel state of an attempted hand-over
  function bit [31:0] start_block();
    return rec.data[351:320];
  endfunction

  function bit [13:0] init_chip();
    return rec.data[365:352];
  endfunction

  function bit [31:0] init_frac();
    return rec.data[415:384];
  endfunction

  function bit [47:0] carr_word();
    return rec.data[463:416];
  endfunction

  function bit [31:0] code_rate();
    return rec.data[511:480];
  endfunction
endclass

class sx_tb_test_sys extends sx_tb_test;
  sx_tb_chan chans[$];
  int submitted[2];
  int refused_submits[2];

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

  virtual function sx_tb_chan_spec load_spec(int client, int index, bit decim, real code_phase,
                                             int dump_len);
    return aligned_spec(decim, code_phase, dump_len);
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
        env.add_spec(load_spec(c, k, decim, code_phase, dump_len));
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

  // Disable, wait for the drain, move the start block and enable again
  task cycle(sx_tb_chan ch);
    bit [31:0] state;
    int resp;
    int tries = 0;
    env.bus[ch.client].write(AddrChDisable, 32'(ch.rel), resp);
    sx_tb_log::check("aggressor disable", resp == RespOkay, $sformatf(
                     "%s disable response %0d", ch.name, resp));
    void'(env.admission.disable_chan(ch.abs));
    ch.mirror.disabled();
    do begin
      repeat (200) @(posedge vifs.ctl.clk);
      env.bus[ch.client].rd(page_addr(ch.rel, PageState), state);
      tries++;
    end while (state[1] && tries < 50);
    sx_tb_log::check("aggressor drained", !state[1], $sformatf("%s still draining", ch.name));
    env.admission.drained(ch.abs);
    ch.start_block = env.fe.block_now() + 4;
    env.page_write(ch, PageStart, 32'(ch.start_block), 1'b0);
    env.enable_channel(ch);
  endtask

  // Stages a job and submits it; the slot comes from SEARCH_STATUS
  task submit_job(int client, sx_tb_search_job job, output bit accepted, output int slot);
    bit [31:0] status;
    int resp;
    env.bus[client].wr(AddrJobCode,
                       32'(job.code_base) | (32'(job.code_len - 1) << 16) | (32'(job.boc) << 31));
    env.bus[client].wr(AddrJobCodeRate, job.code_rate[31:0]);
    env.bus[client].wr(AddrJobPhase, 32'(job.start_phase));
    env.bus[client].wr(AddrJobGrid,
                       32'(job.phases - 1) | (32'(job.step) << 11) |
                       (32'(job.bin_count - 1) << 19) | (32'(job.sums - 1) << 25));
    env.bus[client].wr(AddrJobFreq, 32'(job.center_hz));
    env.bus[client].wr(AddrJobSpacing, 32'(job.spacing_hz));
    env.bus[client].wr(AddrJobThreshold, 32'(job.threshold));
    env.bus[client].wr(
        AddrJobFlags,
        32'(job.fine) | (32'(job.reuse) << 1) | (32'(job.handover) << 2) | (32'(job.chan) << 4));
    env.bus[client].write(AddrJobSubmit, 32'h1, resp);
    env.bus[client].rd(AddrSearchStatus, status);
    accepted = resp == RespOkay;
    slot = int'(status[6:4]);
    sx_tb_log::check(
        "submit outcome", accepted == (status[1:0] == 2'd0), $sformatf(
        "client %0d JOB_SUBMIT response %0d with SEARCH_STATUS 0x%04h", client, resp, status[15:0]
        ));
    if (accepted) submitted[client]++;
    else refused_submits[client]++;
  endtask

  task cancel_job(int client, int slot, output bit found);
    int resp;
    env.bus[client].write(AddrJobCancel, 32'(slot), resp);
    found = resp == RespOkay;
  endtask

  // Search results that have reached the client's ring, in order
  function void results(int client, ref sx_tb_search_result out[$]);
    out.delete();
    foreach (env.ring[client].records[k]) begin
      if (env.ring[client].records[k].kind() == RecSearch) begin
        sx_tb_search_result r = new();
        r.rec = env.ring[client].records[k];
        r.landed = r.rec.written_cycle;
        out.push_back(r);
      end
    end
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
// client 0 meets its peak dump load at 500 cycles. Client 1 holds every one
// of its credits, and client 0 must drop nothing and keep its latency.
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
    // Client 1 may lose records and its dumps may land late, so only its
    // credits are checked
    env.ignore_client[1] = 1'b1;
    boot();
    load_clients(full_count, decim_count, 300.0);
    run_ms(3.0);
    env.finish();
    expect_drops(0, 0, "client 1 at 2,000 cycles");
    env.bus[1].rd(AddrRingDrops, drops1);
    sx_tb_log::info($sformatf("client 1 RING_DROPS %0d", drops1));
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    foreach (chans[k]) if (chans[k].client == 0) ok &= valid_dumps(chans[k], 2);
    ok &= no_gap_flags(0);
    ok &= every_dump_timed();
    ok &= outstanding_reached(1, env.mem.max_outstanding);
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
    env.bus[0].rd_expect(AddrRingCtrl, 32'h7, "RING_CTRL halted and idle");
    env.check_irq_cause(0, IrqHalted, "ring halted");
    expect_running(1, "with client 0 halted");
    expect_drops(1, 0, "client 0 halted");
    run_ms(0.1);
    env.bus[0].rd_expect(AddrRingWrptr, wrptr_halted, "RING_WRPTR held while halted");

    // Restart from the committed slot
    env.poll(0);
    env.mem.ring_restart(0);
    env.bus[0].wr(AddrRingCtrl, 32'h3);
    env.bus[0].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check("ring restarted", ctrl[1:0] == 2'b01, $sformatf(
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
    foreach (chans[k]) ok &= valid_dumps(chans[k], 3);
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
    ok &= outstanding_reached(0, 4);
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

// Client 1 cycles its channel enables, lets its ring fill, gets AXI error
// responses and fills its search queue. Client 0's pages, quota, channel
// states and records stay exactly as it left them, checked while client 1
// works.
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
    expect_running(0, "of the victim");
    env.bus[0].rd_expect(AddrRingDrops, 32'h0, "client 0 RING_DROPS");
    env.bus[0].rd(AddrIrqStatus, value);
    sx_tb_log::check("victim interrupts",
                     value[IrqHalted] == 1'b0 && value[IrqDrops] == 1'b0 &&
                     value[IrqSearchDone] == 1'b0 && value[IrqSearchCancelled] == 1'b0,
                     $sformatf("client 0 IRQ_STATUS 0x%03h", value[9:0]));
    env.bus[0].rd_expect(AddrSearchStatus, 32'h0, "client 0 SEARCH_STATUS");
    context_checks++;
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

    // Client 1 fills its search queue, cancels one job and resubmits
    begin
      sx_tb_search_job job = new();
      bit accepted;
      bit found;
      int slot;
      int rel_base;
      env.load_code(1, env.sats[0].code, rel_base);
      job.code_base = rel_base;
      for (int k = 0; k < 9; k++) begin
        job.start_phase = int'(env.rng.below(10000));
        submit_job(1, job, accepted, slot);
        if (k == 7) cancel_job(1, slot, found);
      end
      sx_tb_log::check("aggressor search queue", submitted[1] == 9, $sformatf(
                       "client 1 had %0d of 9 jobs accepted", submitted[1]));
      submit_job(1, job, accepted, slot);
      sx_tb_log::check("aggressor search queue", !accepted,
                       "client 1 job accepted into a full queue");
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
          foreach (cyclers[k]) begin
            cycle(cyclers[k]);
            cycles_done++;
          end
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
    sx_tb_log::check("no search record for client 0",
                     env.ring[0].records.size() > 0 && search_records(0) == 0, $sformatf(
                     "client 0 received %0d search records", search_records(0)));
  endtask

  function int search_records(int client);
    sx_tb_search_result got[$];
    results(client, got);
    return got.size();
  endfunction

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

// Live words of a tracking channel: the interval offset in TRACK, LOOP and
// LOOP_BW with and without reserved bits, and the control words, which the
// host owns only in open loop. Every answer and read-back comes from the model.
class sx_tb_test_loop_words extends sx_tb_test_sys;
  int dropped;
  int taken;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // A host write with the answer the model gives, then the read-back
  task host_write(sx_tb_chan ch, bit [7:0] offset, bit [31:0] data);
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit ok;
    env.bus[ch.client].rd(page_addr(ch.rel, offset), old_value);
    ok = ch.mirror.write_reg(page_word(offset), data);
    env.bus[ch.client].wr(
        page_addr(ch.rel, offset), data, ok ? RespOkay : RespSlverr, $sformatf(
        "%s page 0x%02h in %s loop", ch.name, offset, ch.mirror.cfg.loop.closed ? "closed" : "open"
        ));
    env.bus[ch.client].rd(page_addr(ch.rel, offset), new_value);
    sx_tb_log::check("page read-back", new_value == (ok ? data : old_value), $sformatf(
                     "%s page 0x%02h reads 0x%08h after writing 0x%08h (%s)",
                     ch.name,
                     offset,
                     new_value,
                     data,
                     ok ? "taken" : "refused"
                     ));
    if (ok) begin
      ch.live_offset.push_back(offset);
      ch.live_data.push_back(data);
      ch.live_block.push_back(env.fe.block_now());
      taken++;
    end else begin
      dropped++;
    end
  endtask

  virtual task run();
    sx_tb_chan ch;
    build(SigRandom);
    boot();
    env.add_spec(aligned_spec(1'b0, 40.0, 1023));
    env.program_channel(0, 5, env.specs[0], env.sats[0], ch, 6);
    env.enable_channel(ch);
    chans.push_back(ch);
    run_ms(0.2);

    // Interval offset, then loop words with and without reserved bits
    host_write(ch, PageTrack,
               32'(ch.mirror.cfg.taps_n) | (32'd4 << 3) | (32'h1 << 8) | (32'd3 << 9));
    host_write(ch, PageTrack,
               32'(ch.mirror.cfg.taps_n) | (32'd1 << 3) | (32'h1 << 8) | (32'h1 << 14));
    host_write(ch, PageLoop, 32'h0120_3F18);
    host_write(ch, PageLoop, 32'h1000_0000);
    host_write(ch, PageLoopBw, 32'h0A12_3456);
    host_write(ch, PageLoopBw, 32'h4000_0000);

    // Closed loop: the host's control writes are dropped
    host_write(ch, PageLoop, 32'h0120_3F19);
    host_write(ch, PageFreqLo, 32'h1234_5678);
    host_write(ch, PageFreqHi, 32'h0000_0001);
    host_write(ch, PageCodeRate, 32'(NominalCodeRate + 10));
    host_write(ch, PageSlew, 32'h0000_4000);
    run_ms(0.1);

    // Open loop again: the host owns them
    host_write(ch, PageLoop, 32'h0120_3F18);
    host_write(ch, PageCodeRate, 32'(NominalCodeRate + 10));
    host_write(ch, PageSlew, 32'h0000_4000);

    // The first epoch starts mid-code and the slew spoils the second, so the
    // first valid 1 ms dump ends about 1.96 ms after the first sample.
    run_ms(1.9);
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = dropped >= 6 && taken >= 6;
    sx_tb_log::check("loop words reached", ok, $sformatf(
                     "%0d writes taken, %0d refused or dropped", taken, dropped));
    return ok && valid_dumps(chans[0], 1);
  endfunction
endclass

class sx_tb_test_search extends sx_tb_test_sys;
  int code_base[2];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  task wait_results(int client, int count, int limit_ms);
    sx_tb_search_result got[$];
    longint deadline = env.fe.block_now() + longint'(limit_ms) * SamplesPerMs / BlockSamples;
    forever begin
      env.poll(client);
      results(client, got);
      if (got.size() >= count || env.fe.block_now() > deadline) break;
      repeat (2000) @(posedge vifs.ctl.clk);
    end
    sx_tb_log::check("search results arrived", got.size() >= count, $sformatf(
                     "client %0d: %0d search results, expected %0d", client, got.size(), count));
  endtask

  function real chips_at(sx_sat sat, longint index);
    return env.sat_chips(sat, index);
  endfunction

  // Decimated code phase of a satellite for a snapshot that starts at raw
  // sample start: the code period begins at raw sample start + 4 p
  function real expected_phase(sx_sat sat, longint start);
    real len = real'(sat.code.size());
    real chips = chips_at(sat, start);
    real ahead = len - (chips - len * $floor(chips / len));
    return ahead * SampleRate / ChipRate / 4.0;
  endfunction
endclass

// A detection hands the satellite over to a channel that then tracks it, and
// a second detection on the same snapshot is refused by admission because
// the client's quota is spent. The hand-over channel's dumps are compared
// bit-exactly against the model from the state the search wrote.
class sx_tb_test_search_handover extends sx_tb_test_search;
  sx_sat sat;
  sx_tb_chan tracker;
  sx_tb_chan refused;
  bit first_detected;
  bit second_detected;
  bit tracker_enabled;
  bit refused_enabled;
  real code_error;
  real freq_error;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // Structural page of a disabled channel for the satellite, no NCO words
  task prepare_channel(int rel, output sx_tb_chan ch);
    int data_base;
    ch = new(0, rel, env.chan_abs(0, rel), env.code_words(0));
    env.chans.push_back(ch);
    chans.push_back(ch);
    env.page_write(ch, PageMode, 32'h0, 1'b1);
    env.page_write(ch, PagePrim, 32'(code_base[0]) | (32'(1022) << 16), 1'b1);
    env.page_write(ch, PageData, 32'(code_base[0]), 1'b1);
    env.page_write(ch, PageSec, 32'(code_base[0] + 32), 1'b1);
    env.page_write(ch, PageDump, 32'd1022, 1'b1);
    env.page_write(ch, PageTrack, 32'd2 | (32'd1 << 3) | (32'h1 << 8), 1'b1);
  endtask

  // Reads back what the hand-over wrote and lets the model follow the channel
  task adopt(sx_tb_chan ch, output bit enabled);
    bit [31:0] state;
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
    env.bus[0].rd(page_addr(ch.rel, PageState), state);
    enabled = state[0];
    if (!enabled) return;
    foreach (offsets[k]) begin
      bit [31:0] value;
      env.bus[0].rd(page_addr(ch.rel, offsets[k]), value);
      void'(ch.mirror.write_reg(page_word(offsets[k]), value));
      ch.setup_offset.push_back(offsets[k]);
      ch.setup_data.push_back(value);
    end
    sx_tb_log::check("hand-over admission", env.admission.enable_chan(
                     ch.abs, ch.mirror.cfg, ch.mirror.ctl) == AdmitAccepted, $sformatf(
                     "%s enabled by the search, refused by the model", ch.name));
    ch.gen = env.admission.gen[ch.abs];
    sx_tb_log::check("hand-over generation", state[5:2] == ch.gen, $sformatf(
                     "%s STATE 0x%02h, model generation %0d", ch.name, state[7:0], ch.gen));
    ch.mirror.enabled(ch.gen);
    ch.enabled = 1'b1;
    ch.start_block = longint'(ch.mirror.cfg.start_block);
    ch.enable_block = ch.start_block - 1;
  endtask

  virtual task run();
    sx_tb_chan_spec s;
    sx_tb_search_job job;
    sx_tb_search_result got[$];
    bit zero_chip[] = new[1];
    bit accepted;
    int slot;
    int sec_base;
    longint submit_index;
    real phase;
    build();
    s = spec(1'b0, 1'b0, 1023, 1023, 2, 1370.0, 511.3);
    s.cn0 = 52.0;
    sat = env.plan_satellite(s);
    env.start();
    env.power_on();
    check_ids();
    env.lock_partition(64, 4, 188);
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3FF);
    env.start_readers();
    env.load_code(0, sat.code, code_base[0]);
    zero_chip[0] = 1'b0;
    env.load_code(0, zero_chip, sec_base);
    prepare_channel(3, tracker);
    prepare_channel(4, refused);

    // A window of 64 decimated phases around the satellite, with fine frequency
    job = new();
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = 1250;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.fine = 1'b1;
    job.handover = 1'b1;
    job.chan = tracker.rel;
    submit_index = env.fe.index_now();
    phase = expected_phase(sat, submit_index);
    job.start_phase = int'($floor(phase)) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;
    submit_job(0, job, accepted, slot);
    sx_tb_log::check("job accepted", accepted, "hand-over job refused");
    wait_results(0, 1, 14);
    results(0, got);
    if (got.size() > 0) first_detected = got[0].detected() && !got[0].cancelled();
    adopt(tracker, tracker_enabled);
    if (got.size() > 0 && tracker_enabled) check_record(got[0], tracker);
    sx_tb_log::check("hand-over enabled the channel", tracker_enabled, $sformatf(
                     "%s not enabled after a detection", tracker.name));
    if (tracker_enabled) measure_projection();
    env.check_irq_cause(0, IrqSearchDone, "search done");

    // The same satellite again into a channel the spent quota cannot pay for
    job.chan = refused.rel;
    submit_job(0, job, accepted, slot);
    wait_results(0, 2, 4);
    results(0, got);
    if (got.size() > 1) begin
      second_detected = got[1].detected();
      sx_tb_log::check("refused hand-over record",
                       got[1].attempted() && got[1].outcome() == AdmitOverQuota &&
                       got[1].step() == 17 && !got[1].captured(),
                       $sformatf(
                       "attempted %0d outcome %0d step %0d captured %0d",
                       got[1].attempted(),
                       got[1].outcome(),
                       got[1].step(),
                       got[1].captured()
                       ));
    end
    adopt(refused, refused_enabled);
    foreach (refused.setup_offset[k]) begin
      env.bus[0].rd_expect(page_addr(refused.rel, refused.setup_offset[k]), refused.setup_data[k],
                           "refused channel page restored");
    end
    env.bus[0].rd_expect(page_addr(refused.rel, PageInitCode), 32'h0, "INIT_CODE restored");
    env.bus[0].rd_expect(page_addr(refused.rel, PageStart), 32'h0, "START restored");
    sx_tb_log::check("hand-over refused", !refused_enabled, $sformatf(
                     "%s enabled over the quota", refused.name));
    env.bus[0].rd_expect(AddrCost, 32'd4, "COST after the refused hand-over");
    run_ms(2.0);
    env.finish();
  endtask

  // The record names what the hand-over wrote into the channel
  function void check_record(sx_tb_search_result r, sx_tb_chan ch);
    cfg_t cfg = ch.mirror.cfg;
    ctl_t ctl = ch.mirror.ctl;
    bit   ok;
    ok = r.attempted() && r.outcome() == AdmitAccepted && r.step() == 31 && r.captured() &&
        r.fine_valid() && r.start_block() == cfg.start_block && r.init_chip() == cfg.init_chip &&
        r.init_frac() == cfg.init_frac && r.carr_word() == ctl.carr_freq &&
        r.code_rate() == ctl.code_rate && cfg.init_carr == 0 && cfg.init_sec == 0;
    sx_tb_log::check("hand-over record", ok, $sformatf(
                     "%s: record start %0d chip %0d frac 0x%08h F 0x%012h C 0x%08h step %0d, page start %0d chip %0d frac 0x%08h F 0x%012h C 0x%08h",
                     ch.name,
                     r.start_block(),
                     r.init_chip(),
                     r.init_frac(),
                     r.carr_word(),
                     r.code_rate(),
                     r.step(),
                     cfg.start_block,
                     cfg.init_chip,
                     cfg.init_frac,
                     ctl.carr_freq,
                     ctl.code_rate
                     ));
  endfunction

  // Projected code phase and frequency against the satellite at the start block
  function void measure_projection();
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
    got_chips = real'(tracker.mirror.cfg.init_chip) + real'(tracker.mirror.cfg.init_frac) /
        4294967296.0;
    want_chips = real'(init_chip) + real'(init_frac) / 4294967296.0;
    code_error = got_chips - want_chips;
    if (code_error > 511.5) code_error -= 1023.0;
    if (code_error < -511.5) code_error += 1023.0;
    freq_error = real'(longint'($signed(tracker.mirror.ctl.carr_freq)) - carr_freq) * SampleRate /
        281474976710656.0;
    sx_tb_log::info(
        $sformatf(
        "hand-over: code error %0.4f chip, frequency error %0.1f Hz", code_error, freq_error));
  endfunction

  virtual function bit reached();
    bit ok = first_detected && tracker_enabled && second_detected && !refused_enabled;
    sx_tb_log::check("hand-over cases reached", ok, $sformatf(
                     "detections %0d and %0d, tracker enabled %0d, refused channel enabled %0d",
                     first_detected,
                     second_detected,
                     tracker_enabled,
                     refused_enabled
                     ));
    sx_tb_log::check(
        "hand-over accuracy",
        code_error < 0.25 && code_error > -0.25 && freq_error < 100.0 && freq_error > -100.0,
        $sformatf("code error %0.4f chip, frequency error %0.1f Hz", code_error, freq_error));
    ok &= code_error < 0.25 && code_error > -0.25 && freq_error < 100.0 && freq_error > -100.0;
    if (tracker_enabled) ok &= valid_dumps(tracker, 1);
    return ok;
  endfunction
endclass

// A fine-frequency job cancelled while its FFT runs. A first identical job on
// the same snapshot gives the job's length, and the second is cancelled a
// little before that length has passed, after its fine pass has ended.
class sx_tb_test_search_cancel_fft extends sx_tb_test_search;
  longint calibrated;
  longint cancel_cycle;
  longint result_cycle;
  bit cancel_found;
  bit cancelled;
  // The FFT takes about 950 cycles, and the scan, interpolation and record
  // after it a few hundred, so 700 cycles before the end lies inside it
  int fft_margin = 700;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_chan_spec s;
    sx_sat sat;
    sx_tb_search_job job;
    sx_tb_search_result got[$];
    bit accepted;
    int slot;
    longint started;
    build();
    s = spec(1'b0, 1'b0, 1023, 1023, 2, -820.0, 207.9);
    s.cn0 = 52.0;
    sat = env.plan_satellite(s);
    boot();
    env.load_code(0, sat.code, code_base[0]);
    job = new();
    job.code_base = code_base[0];
    job.bin_count = 3;
    job.center_hz = -750;
    job.spacing_hz = 250;
    job.threshold = 16'h0040;
    job.fine = 1'b1;
    job.start_phase = int'($floor(expected_phase(sat, env.fe.index_now()))) - 32;
    if (job.start_phase < 0) job.start_phase += 10230;

    // Capture, then the calibration job alone on the same snapshot
    submit_job(0, job, accepted, slot);
    wait_results(0, 1, 14);
    started = vifs.ctl.core_cycles;
    submit_job(0, job, accepted, slot);
    wait_results(0, 2, 3);
    results(0, got);
    if (got.size() > 1) calibrated = got[1].landed - started;
    sx_tb_log::info($sformatf("fine-frequency job on a stored snapshot: %0d cycles", calibrated));

    // The same job, cancelled inside its FFT
    started = vifs.ctl.core_cycles;
    submit_job(0, job, accepted, slot);
    while (vifs.ctl.core_cycles < started + calibrated - fft_margin) @(posedge vifs.ctl.clk);
    cancel_cycle = vifs.ctl.core_cycles;
    cancel_job(0, slot, cancel_found);
    wait_results(0, 3, 2);
    results(0, got);
    if (got.size() > 2) begin
      cancelled = got[2].cancelled() && got[2].detected() && !got[2].fine_valid();
      result_cycle = got[2].landed;
      sx_tb_log::check("record of the job cancelled in its FFT", cancelled, $sformatf(
                       "cancelled %0d detected %0d fine valid %0d",
                       got[2].cancelled(),
                       got[2].detected(),
                       got[2].fine_valid()
                       ));
    end
    sx_tb_log::info($sformatf(
                    "cancel at cycle %0d, result written at %0d", cancel_cycle, result_cycle));
    env.check_irq_cause(0, IrqSearchCancelled, "search cancelled");

    // The engine takes the next job as usual
    submit_job(0, job, accepted, slot);
    wait_results(0, 4, 3);
    env.finish();
  endtask

  virtual function bit reached();
    sx_tb_search_result got[$];
    bit ok;
    results(0, got);
    ok = calibrated > fft_margin && cancel_found && cancelled;
    sx_tb_log::check("cancel during the FFT", ok, $sformatf(
                     "job length %0d, cancel accepted %0d, result cancelled %0d",
                     calibrated,
                     cancel_found,
                     cancelled
                     ));
    sx_tb_log::check("cancel within 64 cycles", result_cycle - cancel_cycle < 64 + 200, $sformatf(
                     "result written %0d cycles after the cancel", result_cycle - cancel_cycle));
    ok &= result_cycle - cancel_cycle < 64 + 200;
    ok &= got.size() == 4 && got[1].fine_valid() && got[3].detected() && !got[3].cancelled();
    return ok;
  endfunction
endclass

// Client 1 keeps its queue full, cancels and resubmits, resubmits after
// every result and cycles channel enables. Client 0 queues one job while it
// has nothing queued or running, during client 1's first job, and that job
// must start as soon as client 1's job ends. The clients then take turns, so
// every job captures its own 8 ms snapshot, and each job costs about 8.2 ms of
// simulated time. We measure the share over these two jobs, which is good to
// the difference of their lengths; the 200-job figures for weights 1:1 and
// 3:1 come from the search unit bench, whose datapath does not capture.
class sx_tb_test_search_fairness extends sx_tb_test_search;
  longint first_submit;
  longint idle_submit;
  real victim_share = -1.0;
  int flooder_before_victim = -1;
  int cycled;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function sx_tb_search_job small_job(int client);
    sx_tb_search_job job = new();
    job.code_base   = code_base[client];
    job.start_phase = int'(env.rng.below(10000));
    return job;
  endfunction

  virtual task run();
    sx_tb_chan_spec s;
    sx_sat sat;
    sx_tb_search_result got[2][$];
    bit accepted;
    bit found;
    int slot;
    int last_slot;
    bit done = 1'b0;
    build(SigRandom);
    s = spec(1'b0, 1'b0, 1023, 1023, 2, 0.0, 0.0);
    s.add_satellite = 1'b0;
    sat = env.plan_satellite(s);
    boot();
    for (int c = 0; c < 2; c++) env.load_code(c, sat.code, code_base[c]);
    for (int k = 0; k < 2; k++) begin
      sx_tb_chan ch;
      env.add_spec(aligned_spec(1'b0, 100.0, 341));
      env.program_channel(1, k, env.specs[k], env.sats[k], ch, 6);
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    env.ignore_client[1] = 1'b1;

    // Flooder fills its queue, cancels its last job and submits again
    first_submit = vifs.ctl.core_cycles;
    for (int k = 0; k < 8; k++) submit_job(1, small_job(1), accepted, last_slot);
    submit_job(1, small_job(1), accepted, slot);
    sx_tb_log::check("queue full", !accepted, "a ninth job was queued");
    cancel_job(1, last_slot, found);
    sx_tb_log::check("cancel of a queued job", found, "JOB_CANCEL of a queued job refused");
    submit_job(1, small_job(1), accepted, slot);
    sx_tb_log::check("resubmit after cancel", accepted, "resubmit after a cancel refused");

    fork
      // Flooder: resubmit after each result and cycle an enable
      begin
        int seen = 0;
        while (!done) begin
          repeat (3000) @(posedge vifs.ctl.clk);
          env.poll(1);
          results(1, got[1]);
          while (seen < got[1].size()) begin
            submit_job(1, small_job(1), accepted, slot);
            seen++;
          end
          if (cycled < 8) begin
            cycle(chans[cycled%2]);
            cycled++;
          end
        end
      end
      // Victim: idle through the start of the flooder's job, then one job
      begin
        run_ms(1.0);
        idle_submit = vifs.ctl.core_cycles;
        submit_job(0, small_job(0), accepted, slot);
        wait_results(0, 1, 20);
        done = 1'b1;
      end
    join
    env.poll(1);
    results(0, got[0]);
    results(1, got[1]);
    if (got[0].size() > 0) begin
      flooder_before_victim = 0;
      foreach (got[1][k]) begin
        if (!got[1][k].cancelled() && got[1][k].landed > idle_submit &&
            got[1][k].landed < got[0][0].landed)
          flooder_before_victim++;
      end
    end
    sx_tb_log::check("idle job starts next", flooder_before_victim == 1, $sformatf(
                     "%0d flooder jobs ended between the idle submit and the victim's result",
                     flooder_before_victim
                     ));
    measure_share(got);
    for (int k = 0; k < 8; k++) cancel_job(1, k, found);
    env.finish();
  endtask

  // Search time per job is the time since the previous job end of either
  // client, or since the first submit. Records of jobs removed from a queue
  // ran no search and are left out, and so are jobs after the victim's.
  function void measure_share(sx_tb_search_result got[2][$]);
    longint last = first_submit;
    longint spent[2] = '{0, 0};
    longint victim_end;
    if (got[0].size() == 0) return;
    victim_end = got[0][0].landed;
    foreach (got[1][k]) begin
      if (!got[1][k].cancelled() && got[1][k].landed < victim_end) begin
        spent[1] += got[1][k].landed - last;
        last = got[1][k].landed;
      end
    end
    spent[0] = victim_end - last;
    victim_share = real'(spent[0]) / real'(spent[0] + spent[1]);
    sx_tb_log::info($sformatf(
                    "search time: client 0 %0d cycles, client 1 %0d cycles, share %0.3f",
                    spent[0],
                    spent[1],
                    victim_share
                    ));
  endfunction

  virtual function bit reached();
    bit ok = victim_share >= 0.45 && victim_share <= 0.55;
    sx_tb_log::check("victim share", ok, $sformatf(
                     "client 0 share of search time %0.3f, weight share 0.5", victim_share));
    return ok && flooder_before_victim == 1 && cycled > 0;
  endfunction
endclass

// The full 94 units with a maximal search job of client 0 running from the
// start: the capture and then the grid, whose replica reads take the code
// memory port's lowest priority. No epoch may be lost or late.
class sx_tb_test_full_load_search extends sx_tb_test_sys;
  int full_count  [2] = '{44, 42};
  int decim_count [2] = '{12, 20};
  bit accepted;
  bit busy_at_end;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  virtual task run();
    sx_tb_search_job job = new();
    int slot;
    bit [31:0] status;
    build(SigRandom);
    boot();
    job.phases = 2048;
    job.step = 5;
    job.bin_count = 41;
    job.sums = 8;
    job.reuse = 1'b0;
    submit_job(0, job, accepted, slot);
    load_clients(full_count, decim_count, 300.0);

    // The capture takes 8 ms, so the last 3 ms run beside the grid
    run_ms(11.0);
    env.bus[0].rd(AddrSearchStatus, status);
    busy_at_end = status[8+slot];
    env.finish();
    for (int c = 0; c < 2; c++) expect_drops(c, 0, "full load beside a search");
  endtask

  virtual function bit reached();
    bit ok = env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    sx_tb_log::check("search job accepted", accepted, "JOB_SUBMIT refused");
    sx_tb_log::check("search busy to the end", busy_at_end, "the job left its slot early");
    ok &= accepted && busy_at_end;
    foreach (chans[k]) ok &= valid_dumps(chans[k], 8);
    for (int c = 0; c < 2; c++) ok &= no_gap_flags(c);
    ok &= every_dump_timed();
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_sys_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_full_load_search": begin
      sx_tb_test_full_load_search test = new(vifs, seed, name);
      return test;
    end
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
    "sys_loop_words": begin
      sx_tb_test_loop_words test = new(vifs, seed, name);
      return test;
    end
    "sys_search_handover": begin
      sx_tb_test_search_handover test = new(vifs, seed, name);
      return test;
    end
    "sys_search_cancel_fft": begin
      sx_tb_test_search_cancel_fft test = new(vifs, seed, name);
      return test;
    end
    "sys_search_fairness": begin
      sx_tb_test_search_fairness test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
