// Record credits, manager throughput, small rings and the ring halt under
// pilot load

// One record the model gives a client, placed in the order the client's
// records leave its FIFO: round, then channel, then part
class sx_tb_rec_entry;
  longint block;
  int abs;
  bit second;
  longint seq = -1;

  function longint key();
    return block * 512 + longint'(abs) * 2 + longint'(second);
  endfunction
endclass

// The 33-chip dumps of every channel end in the same rounds, 1,320 samples
// apart, so a 1 ms tick (31 such periods) falls in the same phase of that
// cycle every time. The helpers here place records in the model's order,
// so that the records dropped between two written ones are known.
class sx_tb_test_rec_load extends sx_tb_test_rec_pace;
  int bus_weight[2] = '{1, 1};
  int ring_log2 = 10;
  int poll_cycles = 400;
  int b_latency[2] = '{500, 500};
  longint cut_block = -1;
  bit [31:0] cut_drops[2];
  int missing_at_cut[2];
  int gaps_flagged[2];
  int gaps_wanted[2];
  int seconds_compared;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
    pilots = full_count;
    steps = 0;
    least_short = 0;
  endfunction

  // A write-response latency for both clients from the command line, to
  // try a load against a shorter response
  function void latency_override();
    int latency;
    if ($value$plusargs("b_latency=%d", latency)) b_latency = '{latency, latency};
  endfunction

  task setup();
    build(SigRandom);
    env.check_latency = 1'b0;
    latency_override();
    env.mem.b_latency = b_latency;
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    env.bus_weight = bus_weight;
    boot(ring_log2, poll_cycles, quota[0], quota[1]);
    env.bus[1].rd_expect(AddrPartBusW, 32'(bus_weight[0]) | (32'(bus_weight[1]) << 8),
                         "PART_BUS_W");
    load_clients(full_count, decim_count, 300.0, dump_len);
  endtask

  // First block in which a full-rate channel closes an epoch after the
  // sample index
  function longint next_dump_block(longint after);
    longint first = -1;
    foreach (chans[k]) begin
      longint block;
      if (chans[k].decim) continue;
      block = next_boundary(chans[k], after) / BlockSamples;
      if (first < 0 || block < first) first = block;
    end
    return first;
  endfunction

  // Block in which most full-rate channels close an epoch, in the first
  // dump round after the sample index
  function longint peak_block(longint after);
    int count[longint];
    longint best = -1;
    longint first = next_dump_block(after);
    foreach (chans[k]) begin
      longint block;
      if (chans[k].decim) continue;
      block = next_boundary(chans[k], first * BlockSamples) / BlockSamples;
      if (block > first + 2) continue;
      if (!count.exists(block)) count[block] = 0;
      count[block]++;
    end
    foreach (count[b]) if (best < 0 || count[b] > count[best]) best = b;
    return best;
  endfunction

  // Drop counters read in the fill of the block before a dump round, when
  // every record of earlier rounds has been taken and no later one exists.
  // Only full-rate channels take part, so the other rounds are quiet.
  task read_drops_at_cut();
    longint next = next_dump_block(env.fe.index_now() + 2 * BlockSamples);
    env.wait_blocks(int'(next - env.fe.block_now()));
    for (int c = 0; c < 2; c++) env.bus[c].rd(AddrRingDrops, cut_drops[c]);
    sx_tb_log::check(
        "bench drop cut", env.fe.block_now() == next, $sformatf(
        "RING_DROPS read until block %0d, the round of block %0d dumps", env.fe.block_now(), next));
    cut_block = next - 1;
    sx_tb_log::info($sformatf(
                    "RING_DROPS %0d and %0d with every record up to block %0d taken",
                    cut_drops[0],
                    cut_drops[1],
                    cut_block
                    ));
  endtask

  // Second records of dumps are compared here when a ring may drop them
  function sx_tb_chan owner(int client, sx_tb_record rec);
    return env.find_chan(client, rec.chan(), rec.gen());
  endfunction

  function int second_at(sx_tb_chan ch, sx_tb_record rec, int from);
    bit [RecordW-1:0] got = rec.data;
    got[4] = 1'b0;
    for (int i = from; i < ch.expected.size(); i++) begin
      if (ch.expected[i].has_second_record() && ch.expected[i].raw_second_record(
              chan_t'(ch.rel)
          ) == got)
        return i;
    end
    return -1;
  endfunction

  // The model's records of the client in FIFO order, with every ring record
  // placed in it. Records must keep that order, a record carries the gap
  // flag exactly when some record between it and the one written before it
  // is missing, and the missing records up to the cut must equal the drop
  // counter read there.
  function void check_ledger(int client);
    sx_tb_rec_entry by_key[longint];
    longint keys[$];
    int next_second[int];
    longint last_pos = -1;
    longint placed[longint];
    int unplaced = 0;
    int disorder = 0;
    foreach (env.chans[k]) begin
      sx_tb_chan ch = env.chans[k];
      if (ch.client != client) continue;
      foreach (ch.expected[i]) begin
        for (int part = 0; part < (ch.expected[i].has_second_record() ? 2 : 1); part++) begin
          sx_tb_rec_entry e = new();
          e.block  = ch.expected_block[i];
          e.abs    = ch.abs;
          e.second = part[0];
          by_key[e.key()] = e;
          keys.push_back(e.key());
        end
      end
      foreach (ch.matched[j]) begin
        longint key = ch.expected_block[ch.matched[j]] * 512 + longint'(ch.abs) * 2;
        if (by_key.exists(key)) by_key[key].seq = ch.observed[j].seq;
      end
    end
    keys.sort();

    // Second records against the model, in order per channel
    foreach (env.ring[client].records[r]) begin
      sx_tb_record rec = env.ring[client].records[r];
      sx_tb_chan ch;
      int at;
      if (rec.kind() != RecRawDump || !rec.data[8]) continue;
      ch = owner(client, rec);
      if (ch == null) continue;
      if (!next_second.exists(ch.abs)) next_second[ch.abs] = 0;
      at = second_at(ch, rec, next_second[ch.abs]);
      sx_tb_log::check("raw dump data arm", at >= 0, $sformatf(
                       "%s: second record %0d matches no dump of the model after dump %0d",
                       ch.name,
                       rec.seq,
                       next_second[ch.abs]
                       ));
      if (at < 0) continue;
      seconds_compared++;
      next_second[ch.abs] = at + 1;
      by_key[ch.expected_block[at]*512+longint'(ch.abs)*2+1].seq = rec.seq;
    end

    // Position of each ring record in the model's order
    foreach (keys[p]) if (by_key[keys[p]].seq >= 0) placed[by_key[keys[p]].seq] = p;
    gaps_flagged[client] = 0;
    gaps_wanted[client]  = 0;
    foreach (env.ring[client].records[r]) begin
      sx_tb_record rec = env.ring[client].records[r];
      longint pos;
      int missing = 0;
      if (!placed.exists(rec.seq)) begin
        unplaced++;
        sx_tb_log::error($sformatf(
                         "client %0d record %0d has no place in the model's records: %s",
                         client,
                         rec.seq,
                         rec.describe()
                         ));
        continue;
      end
      pos = placed[rec.seq];
      if (pos <= last_pos) begin
        disorder++;
        sx_tb_log::error($sformatf(
                         "client %0d record %0d written out of the FIFO order: %s",
                         client,
                         rec.seq,
                         rec.describe()
                         ));
      end
      for (longint p = last_pos + 1; p < pos; p++) if (by_key[keys[p]].seq < 0) missing++;
      if (missing > 0) gaps_wanted[client]++;
      if (rec.gap()) gaps_flagged[client]++;
      sx_tb_log::check("gap flag after a drop", rec.gap() == (missing > 0), $sformatf(
                       "client %0d record %0d gap flag %0d with %0d records missing before it: %s",
                       client,
                       rec.seq,
                       rec.gap(),
                       missing,
                       rec.describe()
                       ));
      if (pos > last_pos) last_pos = pos;
    end

    missing_at_cut[client] = 0;
    foreach (keys[p]) begin
      if (by_key[keys[p]].block <= cut_block && by_key[keys[p]].seq < 0) missing_at_cut[client]++;
    end
    if (cut_block >= 0) begin
      sx_tb_log::check("drops counted", cut_drops[client] == 32'(missing_at_cut[client]), $sformatf(
                       "client %0d RING_DROPS %0d at block %0d, the model misses %0d records",
                       client,
                       cut_drops[client],
                       cut_block,
                       missing_at_cut[client]
                       ));
    end
    $display(
        "  client %0d: %0d records in the model's order, %0d gap flags, %0d missing at the cut",
        client, keys.size(), gaps_flagged[client], missing_at_cut[client]);
  endfunction

  // Dumps of each client that end in a given round
  function int dumps_in(int client, longint block);
    int count = 0;
    foreach (env.chans[k]) begin
      if (env.chans[k].client != client) continue;
      foreach (env.chans[k].matched[j]) begin
        if (env.chans[k].expected_block[env.chans[k].matched[j]] == block) count++;
      end
    end
    return count;
  endfunction
endclass

// Every channel an N = 4 pilot with raw records at 94 units and both
// clients' ticks in a round where every channel dumps, at the bus weights
// given. No record may be dropped and every dump must meet its target.
class sx_tb_test_rec_ticks extends sx_tb_test_rec_load;
  sx_tb_tick_driver ticks;
  int tick_count = 3;
  int peak_dumps[2];
  int crossed[2];

  function new(sx_tb_vifs vifs, longint seed, string name, int weight0, int weight1);
    super.new(vifs, seed, name);
    bus_weight = '{weight0, weight1};
  endfunction

  virtual task run();
    longint start;
    setup();
    ticks = new(env, vifs.ctl);
    start = peak_block(env.fe.index_now() + SamplesPerMs / 2) * BlockSamples + 128;
    ticks.start(0, start, TickPeriodMin);
    ticks.start(1, start + 4, TickPeriodMin);
    env.fe.wait_index(start + (tick_count - 1) * TickPeriodMin + 10 * BlockSamples);
    env.finish();
    read_drops(1'b1);
    count_records();
    dump_latency();
    for (int c = 0; c < 2; c++) begin
      sx_tb_tick_plan plan = env.tick_plan[c];
      for (int k = 0; k < tick_count; k++) begin
        longint block = plan.block(plan.first_number + k);
        int here = dumps_in(c, block - 1) + dumps_in(c, block);
        $display(
            "  client %0d tick %0d in round %0d, %0d of the client's dumps in it and the one before",
            c, plan.first_number + k, block, here);
        if (k == 0 || here < peak_dumps[c]) peak_dumps[c] = here;
        crossed[c] += crossing(c, plan.first_number + k);
      end
    end
  endtask

  // Raw records of the other client whose last beat falls between the
  // first and the last record of one of the client's tick batches
  function int crossing(int client, longint number);
    longint first = -1;
    longint last = -1;
    int count = 0;
    foreach (env.ring[client].records[r]) begin
      sx_tb_record rec = env.ring[client].records[r];
      if (rec.kind() != RecTick || rec.tick_number() != number) continue;
      if (first < 0 || rec.written_cycle < first) first = rec.written_cycle;
      if (rec.written_cycle > last) last = rec.written_cycle;
    end
    foreach (env.ring[1-client].records[r]) begin
      sx_tb_record rec = env.ring[1-client].records[r];
      if (rec.kind() == RecRawDump && rec.written_cycle >= first && rec.written_cycle <= last)
        count++;
    end
    $display(
        "  client %0d tick %0d written over cycles %0d to %0d, %0d raw records of the other client in between",
        client, number, first, last, count);
    return count;
  endfunction

  virtual function bit reached();
    bit ok = super.reached();
    for (int c = 0; c < 2; c++) begin
      ok &= ticks.batches_reached(c, tick_count);
      sx_tb_log::check("ticks in the dump round", peak_dumps[c] >= full_count[c] * 3 / 4, $sformatf(
                       "client %0d: %0d dumps in the round of a tick and the one before, %0d full-rate channels",
                       c,
                       peak_dumps[c],
                       full_count[c]
                       ));
      ok &= peak_dumps[c] >= full_count[c] * 3 / 4;
    end
    return ok;
  endfunction
endclass

// Client 0 owns 90 N = 4 pilots with raw records and a tracking record every
// second interval, client 1 four pilots
class sx_tb_test_rec_pilot90 extends sx_tb_test_rec_load;
  longint loop_block[int];
  int tracking[int];
  bit [31:0] lost;
  int tracking_short;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
    full_count = '{90, 4};
    decim_count = '{0, 0};
    pilots = full_count;
    quota = '{360, 16};
  endfunction

  virtual task run();
    build(SigRandom);
    env.boot_split = 90;
    env.check_latency = 1'b0;
    latency_override();
    env.mem.b_latency = b_latency;
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    boot(ring_log2, poll_cycles, quota[0], quota[1]);
    load_clients(full_count, decim_count, 300.0, dump_len);

    // Open loop, tracking records on, one every second interval
    foreach (chans[k]) begin
      if (chans[k].client != 0) continue;
      env.page_write(chans[k], PageLoop, (32'h1 << 3) | (32'h1 << 4) | (32'h4 << 8), 1'b0);
      loop_block[chans[k].abs] = env.fe.block_now();
    end
    run_ms(1.5);
    env.finish();
    read_drops(1'b1);
    env.bus[0].rd(AddrLostIntervals, lost);
    sx_tb_log::check("no interval lost", lost == 0, $sformatf("client 0 LOST_INTERVALS %0d", lost));
    count_records();
    dump_latency();
    count_tracking();
  endtask

  // One tracking record per two intervals from the LOOP write on, each
  // interval one dump
  function void count_tracking();
    foreach (env.ring[0].records[r]) begin
      sx_tb_record rec = env.ring[0].records[r];
      sx_tb_chan   ch;
      if (rec.kind() != RecTracking) continue;
      ch = env.find_chan(0, rec.chan(), rec.gen());
      if (ch == null) continue;
      if (!tracking.exists(ch.abs)) tracking[ch.abs] = 0;
      tracking[ch.abs]++;
    end
    foreach (chans[k]) begin
      sx_tb_chan ch = chans[k];
      int after = 0;
      int got;
      if (!loop_block.exists(ch.abs)) continue;
      got = tracking.exists(ch.abs) ? tracking[ch.abs] : 0;
      foreach (ch.matched[j])
      if (ch.expected_block[ch.matched[j]] > loop_block[ch.abs] + 1) after++;
      if (got < after / 2 - 1) begin
        tracking_short++;
        sx_tb_log::error(
            $sformatf(
            "%s: %0d tracking records for %0d intervals after the LOOP write", ch.name, got, after
            ));
      end
    end
    $display("  %0d tracking records of client 0", env.tracking_records);
  endfunction

  virtual function bit reached();
    bit ok = env.admission.cost[0] + env.admission.cost[1] == int'(TotalQuarters);
    sx_tb_log::check("full load admitted", ok, $sformatf(
                     "%0d quarter units admitted", env.admission.cost[0] + env.admission.cost[1]));
    for (int c = 0; c < 2; c++) begin
      ok &= no_gap_flags(c) && drops[c] == 0 && records_seen[c] == records_want[c];
    end
    ok &= outstanding_reached(0, 24);
    ok &= env.tracking_records > 0 && tracking_short == 0 && lost == 0;
    sx_tb_log::check("every valid dump timed", timed == valid_dumps && timed > 0, $sformatf(
                     "%0d of %0d valid dumps timed", timed, valid_dumps));
    ok &= timed == valid_dumps && timed > 0;
    return ok;
  endfunction
endclass

// Rings of 16 or 32 records under the pilot load of full-rate channels,
// read slowly. Bursts in flight hold slots, so the ring fills with bursts
// outstanding and records are dropped, counted and flagged.
class sx_tb_test_rec_ring extends sx_tb_test_rec_load;
  function new(sx_tb_vifs vifs, longint seed, string name, int ring_log2);
    super.new(vifs, seed, name);
    this.ring_log2 = ring_log2;
    full_count = '{47, 47};
    decim_count = '{0, 0};
    pilots = full_count;
    quota = '{188, 188};
    poll_cycles = 1500;
  endfunction

  virtual task run();
    build(SigRandom);
    env.check_latency = 1'b0;
    env.drop_tolerant = '{1'b1, 1'b1};
    env.tail_drops = '{1'b1, 1'b1};
    env.drop_windows_allowed = 1 << 20;
    latency_override();
    env.mem.b_latency = b_latency;
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 75;
    boot(ring_log2, poll_cycles, quota[0], quota[1]);
    load_clients(full_count, decim_count, 300.0, dump_len);
    run_ms(1.0);
    read_drops_at_cut();
    run_ms(0.2);
    env.finish();
    read_drops(1'b0);
    dump_latency();
    for (int c = 0; c < 2; c++) check_ledger(c);
  endtask

  virtual function bit reached();
    bit ok = 1'b1;
    for (int c = 0; c < 2; c++) begin
      bit filled = env.mem.shadow[c].filled_in_flight > 0;
      sx_tb_log::check("ring full with bursts in flight", filled, $sformatf(
                       "client %0d ring never filled by the issue pointer", c));
      sx_tb_log::check("drops at the cut", cut_drops[c] > 0 && gaps_flagged[c] > 0, $sformatf(
                       "client %0d: RING_DROPS %0d, %0d gap flags", c, cut_drops[c], gaps_flagged[c]
                       ));
      ok &= filled && cut_drops[c] > 0 && gaps_flagged[c] > 0;
      ok &= cut_drops[c] == 32'(missing_at_cut[c]) && gaps_flagged[c] == gaps_wanted[c];
    end
    sx_tb_log::check("every valid dump timed", timed + half_dropped == valid_dumps && timed > 0,
                     $sformatf(
                     "%0d of %0d valid dumps timed, %0d lost their second record",
                     timed,
                     valid_dumps,
                     half_dropped
                     ));
    ok &= timed + half_dropped == valid_dumps && timed > 0 && seconds_compared > 0;
    return ok;
  endfunction
endclass

// An error response to the oldest of client 0's bursts while it holds every
// credit. Client 0's ring sits in memory that answers after 2,000 cycles, so
// its one-record dumps of one round use up the credits before the first
// response returns. Client 1 keeps its own ring at 500 cycles.
class sx_tb_test_rec_halt extends sx_tb_test_rec_load;
  sx_tb_burst failed;
  longint error_issue = -1;
  longint restart_cycle;
  int outstanding_then;
  int rewritten;
  bit [31:0] wrptr_halted;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
    full_count = '{50, 8};
    decim_count = '{0, 0};
    pilots = '{0, 4};
    quota = '{200, 176};
    dump_len = 341;
    b_latency = '{2000, 500};
  endfunction

  // Idle bit with the bursts of client 0 outstanding on both sides of the read
  task read_ctrl_busy(bit [31:0] want, string what);
    bit [31:0] ctrl;
    int earlier = env.mem.outstanding[0];
    env.bus[0].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check(
        "bench idle read", earlier > 1 && env.mem.outstanding[0] > 0, $sformatf(
        "%0d and %0d bursts outstanding around the RING_CTRL read", earlier, env.mem.outstanding[0]
        ));
    sx_tb_log::check("ring idle bit", ctrl == want, $sformatf(
                     "RING_CTRL 0x%0h %s, expected 0x%0h", ctrl, what, want));
  endtask

  virtual task run();
    bit [31:0] ctrl;
    bit [31:0] wrptr;
    build(SigRandom);
    env.check_latency = 1'b0;
    env.drop_tolerant[0] = 1'b1;
    env.drop_windows_allowed = 2;
    env.mem.b_latency = b_latency;
    void'($value$plusargs("credits=%d", env.mem.max_outstanding));
    boot(ring_log2, poll_cycles, quota[0], quota[1]);
    load_clients(full_count, decim_count, 300.0, dump_len);

    // Running ring with bursts outstanding
    while (env.mem.outstanding[0] < 8) @(posedge vifs.ctl.clk);
    read_ctrl_busy(32'h1, "while running");

    // Every credit in use, then the error on the oldest burst
    for (int k = 0; k < 2 * SamplesPerMs * 14; k++) begin
      if (env.mem.outstanding[0] == env.mem.max_outstanding) break;
      @(posedge vifs.ctl.clk);
    end
    if (env.mem.outstanding[0] < env.mem.max_outstanding) begin
      sx_tb_log::error($sformatf(
                       "client 0 never held %0d bursts outstanding, at most %0d",
                       env.mem.max_outstanding,
                       env.mem.outstanding_max[0]
                       ));
      return;
    end
    failed = env.mem.fail_oldest(0);
    if (failed == null) begin
      sx_tb_log::error("no burst of client 0 waiting for its response");
      return;
    end
    error_issue = failed.issue;
    while (env.mem.errors_sent[0] == 0) @(posedge vifs.ctl.clk);
    outstanding_then = env.mem.outstanding_at_error[0];
    sx_tb_log::info(
        $sformatf(
        "error response to burst %0d with %0d more outstanding", error_issue, outstanding_then));
    read_ctrl_busy(32'h3, "halted with bursts outstanding");
    env.check_irq_cause(0, IrqHalted, "ring halted");
    env.bus[0].rd(AddrRingWrptr, wrptr);
    sx_tb_log::check("write pointer at the error", wrptr == 32'(error_issue), $sformatf(
                     "RING_WRPTR %0d after an error on burst %0d", wrptr, error_issue));
    expect_running(1, "with client 0 halted");

    // Every burst back, nothing committed after the error
    while (env.mem.outstanding[0] > 0) @(posedge vifs.ctl.clk);
    repeat (8) @(posedge vifs.ctl.clk);
    env.bus[0].rd_expect(AddrRingCtrl, 32'h7, "RING_CTRL halted and idle");
    env.pause_reader(0);
    env.bus[0].rd(AddrRingWrptr, wrptr_halted);
    sx_tb_log::check(
        "write pointer at the error", wrptr_halted == 32'(error_issue), $sformatf(
        "RING_WRPTR %0d with every response back, error on burst %0d", wrptr_halted, error_issue));
    sx_tb_log::check("no burst on a halted ring", env.mem.shadow[0].late_after_halt == 0, $sformatf(
                     "%0d bursts issued after the error response", env.mem.shadow[0].late_after_halt
                     ));
    run_ms(0.4);
    env.bus[0].rd_expect(AddrRingWrptr, wrptr_halted, "RING_WRPTR held while halted");
    env.bus[0].rd_expect(AddrRingCtrl, 32'h7, "RING_CTRL halted and idle");

    // Restart from the committed slot
    env.poll(0);
    env.mem.ring_restart(0);
    restart_cycle = vifs.ctl.core_cycles;
    env.bus[0].wr(AddrRingCtrl, 32'h3);
    env.bus[0].rd(AddrRingCtrl, ctrl);
    sx_tb_log::check("ring restarted", ctrl[1:0] == 2'b01, $sformatf(
                     "RING_CTRL 0x%0h after restart", ctrl));
    env.resume_reader(0);
    run_ms(0.8);
    read_drops_at_cut();
    run_ms(0.1);
    env.finish();
    read_drops(1'b0);
    dump_latency();
    for (int c = 0; c < 2; c++) check_ledger(c);

    // The slots of the lost records written again after the restart
    for (longint k = error_issue; k < error_issue + outstanding_then + 1; k++) begin
      bit [31:0] addr = env.mem.shadow[0].slot(k);
      if (env.mem.slot_writer.exists(
              addr
          ) && env.mem.slot_writer[addr].issue == k &&
              env.mem.slot_writer[addr].written_cycle > restart_cycle)
        rewritten++;
    end
    sx_tb_log::check("lost slots written again", rewritten == outstanding_then + 1, $sformatf(
                     "%0d of the %0d slots from %0d written after the restart",
                     rewritten,
                     outstanding_then + 1,
                     error_issue
                     ));
  endtask

  virtual function bit reached();
    bit ok = outstanding_then == env.mem.max_outstanding - 1 && env.mem.errors_sent[0] == 1;
    sx_tb_log::check("every credit outstanding at the error", ok, $sformatf(
                     "%0d bursts outstanding behind the error, %0d errors sent",
                     outstanding_then,
                     env.mem.errors_sent[0]
                     ));
    if (error_issue < 0) return 1'b0;
    env.check_gap_flags(0, error_issue);
    ok &= no_gap_flags(1) && drops[1] == 0;
    sx_tb_log::check("ring drops", drops[1] == 0, $sformatf(
                     "client 1 dropped %0d records with client 0 halted", drops[1]));
    ok &= cut_drops[0] == 32'(missing_at_cut[0]) && cut_drops[0] > 32'(outstanding_then);
    ok &= rewritten == outstanding_then + 1;
    foreach (chans[k]) ok &= sx_tb_test::valid_dumps(chans[k], 2);
    sx_tb_log::check("every valid dump timed", timed == valid_dumps && timed > 0, $sformatf(
                     "%0d of %0d valid dumps timed", timed, valid_dumps));
    ok &= timed == valid_dumps && timed > 0;
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_rec_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_rec_pilot_ticks_w11": begin
      sx_tb_test_rec_ticks test = new(vifs, seed, name, 1, 1);
      return test;
    end
    "sys_rec_pilot_ticks_w31": begin
      sx_tb_test_rec_ticks test = new(vifs, seed, name, 3, 1);
      return test;
    end
    "sys_rec_pilot_ticks_w13": begin
      sx_tb_test_rec_ticks test = new(vifs, seed, name, 1, 3);
      return test;
    end
    "sys_rec_pilot90_trk": begin
      sx_tb_test_rec_pilot90 test = new(vifs, seed, name);
      return test;
    end
    "sys_rec_ring16": begin
      sx_tb_test_rec_ring test = new(vifs, seed, name, 4);
      return test;
    end
    "sys_rec_ring32": begin
      sx_tb_test_rec_ring test = new(vifs, seed, name, 5);
      return test;
    end
    "sys_rec_halt_restart": begin
      sx_tb_test_rec_halt test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
