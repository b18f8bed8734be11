// A round meets a block that the ring has overwritten

// The specification's engine is never late enough to meet an overwritten
// block while the scheduler's four posts hold, so a block is overwritten
// before its visit only when a gap moves the ring on under a round in
// progress. Each client holds 47 full-rate channels whose epochs all end in
// one block. We stop the core clock in the block after that, twice, until
// the gap reaches 13 blocks further on, so the ingest starts the 15th block
// after it while its round still runs. Each stall gives a gap event and,
// several hundred cycles later, a ring-overrun event. Before that the front
// end runs at +fast_period_ps for a few blocks, which makes the engine late
// by up to three rounds without any overrun.
class sx_tb_test_ring_overrun extends sx_tb_test_sys;
  int full_count[2] = '{47, 47};
  int decim_count[2] = '{0, 0};
  int dump_chips = 33;
  real code_phase = 211.0;
  int fast_period_ps = 7200;
  int fast_blocks = 4;
  int stall_offset[2] = '{16, 32};
  int restart_offset[2] = '{100, 150};

  // Blocks delivered at the fast rate, and per stall the block of the round
  // in progress, the core cycles of the stop and the restart, and the visits
  // that may have read the block before the ingest started the 15th block
  // after it
  longint fast_first_block;
  longint fast_end_block;
  longint overrun_block[2];
  longint stall_cycle[2];
  longint resume_cycle[2];
  int visits_before_max[2];
  int visits_before_min[2];
  bit in_stall;

  // Client 0 enables cause 3 alone, so irq_o[0] is its cause 3. Its level
  // changes and the spans of its own W1C writes, in core cycles.
  bit monitoring;
  bit irq_level;
  longint irq_rise[$];
  longint irq_fall[$];
  longint clear_first[$];
  longint clear_last[$];
  int irq_other_high;

  // Client 1 enables no cause and polls IRQ_STATUS
  longint status_cycle[$];
  bit status_gap[$];

  sx_tb_record events[2][$];
  int time_reads;
  int tracking_records;
  int lost_count[2];
  int dumps_exact;
  int dumps_span;
  int recovered_chans;
  longint fast_latency_max;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  // One code phase for every channel, so every epoch ends within a sample
  // of the others
  virtual function sx_tb_chan_spec load_spec(int client, int index, bit decim, real code_phase,
                                             int dump_len);
    sx_tb_chan_spec s = aligned_spec(decim, 0.0, dump_len);
    s.code_phase = this.code_phase;
    return s;
  endfunction

  virtual task run();
    build(SigRandom);
    env.check_latency = 1'b0;
    void'($value$plusargs("fast_period_ps=%d", fast_period_ps));
    void'($value$plusargs("fast_blocks=%d", fast_blocks));
    vifs.ctl.fe_period_ps = FePeriodPs;
    report_rates();

    boot(12);
    env.bus[0].wr(AddrIrqEnable, 32'h1 << IrqGap);
    env.bus[1].wr(AddrIrqEnable, 32'h0);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqStatus, 32'h7FF);
    load_clients(full_count, decim_count, code_phase, dump_chips);
    env.wait_blocks(8);

    monitoring = 1'b1;
    fork
      watch_irq();
      serve_irq();
      poll_client1();
    join_none

    // The period changes on the next front-end edge
    env.fe.wait_block_offset(0);
    fast_first_block = env.fe.block_now() + 1;
    vifs.ctl.fe_period_ps = fast_period_ps;
    env.wait_blocks(fast_blocks);
    env.fe.wait_block_offset(0);
    vifs.ctl.fe_period_ps = FePeriodPs;
    fast_end_block = env.fe.block_now() + 1;
    sx_tb_log::info($sformatf(
                    "front end at %0d ps for blocks %0d to %0d",
                    fast_period_ps,
                    fast_first_block,
                    fast_end_block - 1
                    ));

    // Three rounds behind, the engine gains 388 cycles a block
    env.wait_blocks(32);
    for (int k = 0; k < 2; k++) begin
      stall(k);
      env.wait_blocks(16);
    end
    env.wait_blocks(16);
    monitoring = 1'b0;
    repeat (2000) @(posedge vifs.ctl.clk);
    settle_and_check();
  endtask

  // Visits per round against the block time at both rates
  function void report_rates();
    int  visits = full_count[0] + full_count[1] + (decim_count[0] + decim_count[1]) / 4;
    real block_fast = real'(BlockSamples) * real'(fast_period_ps) / real'(CorePeriodPs);
    real block_nominal = real'(BlockSamples) * real'(FePeriodPs) / real'(CorePeriodPs);
    sx_tb_log::info($sformatf(
                    "%0d visits per round take at least %0d core cycles; a block takes %.1f at the fast rate and %.1f at the specified rate",
                    visits,
                    34 * visits,
                    block_fast,
                    block_nominal
                    ));
    sx_tb_log::check("front end faster than the engine",
                     fast_period_ps < FePeriodPs && block_fast < real'(34 * visits), $sformatf(
                     "+fast_period_ps=%0d gives %.1f cycles per block against %0d per round",
                     fast_period_ps,
                     block_fast,
                     34 * visits
                     ));
    // The ingest takes one sample every four core cycles at most
    sx_tb_log::check(
        "front end within the ingest rate", fast_period_ps > 4 * CorePeriodPs, $sformatf(
        "+fast_period_ps=%0d is faster than one sample per 4 core cycles", fast_period_ps));
    // Four posts wait at most, and each fast block adds at most one
    sx_tb_log::check("posts within the queue", fast_blocks <= 4, $sformatf(
                     "+fast_blocks=%0d can queue more posts than the scheduler holds", fast_blocks
                     ));
  endfunction

  // Stops the core clock in the block after the one in which every epoch
  // ends, for long enough that the gap lands in the 14th block after that
  // one. Its round is then in progress, because 94 visits take at least
  // 3,196 cycles, and the ring still holds the block. A few hundred
  // samples later the ingest starts the 15th block, and the visits left
  // find the block overwritten.
  task stall(int k);
    sx_tb_chan first = chans[0];
    longint epoch = epoch_at(first, longint'(BlockSamples) * (env.fe.block_now() + 2));
    longint end_index;
    longint stop_index;
    longint restart_index;
    forever begin
      end_index = epoch_last(first, epoch);
      if (end_index % longint'(BlockSamples) >= 16 && end_index % longint'(BlockSamples) < 240)
        break;
      epoch++;
    end
    overrun_block[k] = end_index / longint'(BlockSamples);
    env.fe.wait_index(longint'(BlockSamples) * (overrun_block[k] + 1) + stall_offset[k]);
    stop_index = env.fe.index_now();
    stall_cycle[k] = vifs.ctl.core_cycles;
    in_stall = 1'b1;
    env.stop_core_clock(
        longint'(BlockSamples) * (overrun_block[k] + longint'(RingBlocks) - 2) + restart_offset[k] - stop_index);
    resume_cycle[k] = vifs.ctl.core_cycles;
    restart_index   = env.fe.index_now();
    env.expect_gap_between(stop_index, stop_index + 48, restart_index, restart_index + 48);
    sx_tb_log::check("bench gap placement",
                     (restart_index + 48) / longint'(BlockSamples) ==
                     overrun_block[k] + longint'(RingBlocks) - 2,
                     $sformatf(
                     "gap may end past block %0d", overrun_block[k] + longint'(RingBlocks) - 2));
    sx_tb_log::info($sformatf(
                    "epochs end at sample %0d in block %0d; core clock held from sample %0d to %0d",
                    end_index,
                    overrun_block[k],
                    stop_index,
                    restart_index
                    ));
    repeat (500) @(posedge vifs.ctl.clk);
    in_stall = 1'b0;
  endtask

  task watch_irq();
    while (monitoring) begin
      @(posedge vifs.ctl.clk);
      if (vifs.ctl.irq[1] !== 1'b0) irq_other_high++;
      if (vifs.ctl.irq[0] !== irq_level) begin
        irq_level = vifs.ctl.irq[0];
        if (irq_level) irq_rise.push_back(vifs.ctl.core_cycles);
        else irq_fall.push_back(vifs.ctl.core_cycles);
      end
    end
  endtask

  // Client 0 clears its cause some cycles after the line rises
  task serve_irq();
    while (monitoring) begin
      @(posedge vifs.ctl.clk);
      if (vifs.ctl.irq[0] !== 1'b1) continue;
      repeat (env.rng.below(200)) @(posedge vifs.ctl.clk);
      clear_first.push_back(vifs.ctl.core_cycles);
      env.bus[0].wr(AddrIrqStatus, 32'h1 << IrqGap);
      clear_last.push_back(vifs.ctl.core_cycles);
    end
  endtask

  // Client 1 reads its causes and the time base, and clears the causes it
  // finds set, which must leave client 0's alone. While the gap of a stall
  // waits in the FIFO the counter lags the front end, so the time base is
  // not compared then.
  task poll_client1();
    while (monitoring) begin
      bit [31:0] status;
      bit [31:0] time_lo;
      longint index_first;
      longint index_last;
      repeat (250 + env.rng.below(100)) @(posedge vifs.ctl.clk);
      env.bus[1].rd(AddrIrqStatus, status);
      status_cycle.push_back(vifs.ctl.core_cycles);
      status_gap.push_back(status[IrqGap]);
      if (status != 0) env.bus[1].wr(AddrIrqStatus, status);

      index_first = env.fe.index_now();
      env.bus[1].rd(AddrTimeLo, time_lo);
      index_last = env.fe.index_now();
      if (in_stall) continue;
      sx_tb_log::check("time base",
                       longint'(time_lo) <= index_last && longint'(time_lo) + 24 >= index_first,
                       $sformatf(
                       "TIME_LO %0d with samples %0d to %0d presented during the read",
                       time_lo,
                       index_first,
                       index_last
                       ));
      time_reads++;
    end
  endtask

  // Core cycle at which the front end presented a sample, or -1
  function longint presented_at(longint index);
    longint cycle = env.fe.cycle_of(index);
    return cycle < 0 ? -1 : env.fe.core_cycle_at[cycle];
  endfunction

  // Epoch count of a channel's sample at a raw index, from its set-up words.
  // With no rate and no slew the code NCO is linear in samples, spans included.
  function longint epoch_at(sx_tb_chan ch, longint index);
    longint m = ch.decim ? 4 : 1;
    longint dlen = longint'(ch.mirror.cfg.dump_len_m1) + 1;
    longint p0 = (longint'(ch.mirror.cfg.init_chip) << 32) + longint'(ch.mirror.cfg.init_frac);
    longint n = floor_div(index - longint'(BlockSamples) * ch.start_block, m);
    longint p = p0 + n * m * longint'(ch.mirror.ctl.code_rate);
    return floor_div(p, dlen << 32) - floor_div(p0, dlen << 32);
  endfunction

  // Last raw sample of an epoch
  function longint epoch_last(sx_tb_chan ch, longint epoch);
    longint m = ch.decim ? 4 : 1;
    longint dlen = longint'(ch.mirror.cfg.dump_len_m1) + 1;
    longint p0 = (longint'(ch.mirror.cfg.init_chip) << 32) + longint'(ch.mirror.cfg.init_frac);
    longint step = m * longint'(ch.mirror.ctl.code_rate);
    longint limit = (floor_div(p0, dlen << 32) + epoch + 1) * (dlen << 32) - p0;
    longint n = (limit + step - 1) / step - 1;
    return longint'(BlockSamples) * ch.start_block + m * n + m - 1;
  endfunction

  task settle_and_check();
    longint last_block;
    env.stop_readers();
    env.poll(0);
    env.poll(1);
    last_block = env.fe.block_now() - 1;
    env.feed_samples();
    env.predict(last_block, last_block);
    for (int c = 0; c < 2; c++) begin
      expect_drops(c, 0, "large rings");
      void'(no_gap_flags(c));
    end
    sort_records();
    check_events();
    check_causes();
    foreach (chans[k]) check_dumps(chans[k]);
    for (int k = 0; k < 2; k++) check_lost_visits(k);
    $display("  events %0d per client, overrun blocks %0d and %0d", events[0].size(),
             overrun_block[0], overrun_block[1]);
    $display(
        "  channels that lost the overrun block %0d and %0d, visits before the overwrite %0d to %0d and %0d to %0d",
        lost_count[0], lost_count[1], visits_before_min[0], visits_before_max[0],
        visits_before_min[1], visits_before_max[1]);
    $display(
        "  dumps equal to the model %0d, span dumps %0d, channels valid again %0d of %0d, time reads %0d",
        dumps_exact, dumps_span, recovered_chans, chans.size(), time_reads);
    $display("  worst latency of a dump that ended at the fast rate %0d cycles", fast_latency_max);
  endtask

  // Events by client, dumps by channel
  function void sort_records();
    foreach (chans[k]) chans[k].observed.delete();
    for (int c = 0; c < 2; c++) begin
      foreach (env.ring[c].records[k]) begin
        sx_tb_record rec = env.ring[c].records[k];
        case (rec.kind())
          RecEvent: events[c].push_back(rec);
          RecRawDump: begin
            sx_tb_chan ch = env.find_chan(c, rec.chan(), rec.gen());
            if (ch == null) begin
              sx_tb_log::error($sformatf("client %0d dump of unknown channel: %s", c, rec.describe()
                               ));
            end else begin
              ch.observed.push_back(rec);
            end
          end
          RecTracking: tracking_records++;
          default: begin
            sx_tb_log::error($sformatf("client %0d unexpected record: %s", c, rec.describe()));
          end
        endcase
      end
    end
  endfunction

  // Per stall a gap event and then a ring-overrun event for the first
  // sample of the block whose round was in progress, the same records in
  // both rings. The overrun follows the gap that caused it, and the next
  // stall's gap follows both.
  function void check_events();
    for (int c = 0; c < 2; c++) begin
      int gap_at[$];
      int overrun_at[$];
      foreach (events[c][k]) begin
        sx_tb_record rec = events[c][k];
        bit fields_ok = rec.data[RecordW-1:104] == '0 && rec.data[31:12] == '0 &&
            rec.data[7:4] == '0;
        sx_tb_log::info($sformatf("client %0d event %0d: %s", c, k, rec.describe()));
        sx_tb_log::check("event fields", fields_ok, $sformatf(
                         "client %0d event %0d has reserved bits set: %s", c, k, rec.describe()));
        if (rec.event_kind() == EvtGap) gap_at.push_back(k);
        else if (rec.event_kind() == EvtOverrun) overrun_at.push_back(k);
        else sx_tb_log::error($sformatf("client %0d event %0d: %s", c, k, rec.describe()));
      end
      sx_tb_log::check("gap event count", gap_at.size() == 2, $sformatf(
                       "client %0d received %0d gap events for two stalls", c, gap_at.size()));
      sx_tb_log::check(
          "overrun event count", overrun_at.size() == 2, $sformatf(
          "client %0d received %0d ring-overrun events for two stalls", c, overrun_at.size()));
      foreach (gap_at[k]) begin
        sx_tb_record rec = events[c][gap_at[k]];
        sx_tb_event_expect want;
        longint index = rec.event_index();
        longint count = rec.event_count();
        if (k > 1) break;
        want = env.events[k];
        sx_tb_log::check("gap event",
                         index >= want.index_lo && index <= want.index_hi &&
                         index + count >= want.end_lo && index + count <= want.end_hi,
                         $sformatf(
                         "client %0d stall %0d: %s; expected a gap from %0d..%0d to %0d..%0d",
                         c,
                         k,
                         rec.describe(),
                         want.index_lo,
                         want.index_hi,
                         want.end_lo,
                         want.end_hi
                         ));
      end
      foreach (overrun_at[k]) begin
        sx_tb_record rec = events[c][overrun_at[k]];
        longint want_index;
        if (k > 1) break;
        want_index = longint'(BlockSamples) * overrun_block[k];
        sx_tb_log::check(
            "overrun event", rec.event_index() == want_index && rec.event_count() == 0, $sformatf(
            "client %0d stall %0d: %s; expected sample %0d", c, k, rec.describe(), want_index));
        sx_tb_log::check("overrun after its gap",
                         k < gap_at.size() && overrun_at[k] > gap_at[k] &&
                         (k + 1 >= gap_at.size() || overrun_at[k] < gap_at[k+1]),
                         $sformatf(
                         "client %0d stall %0d: ring-overrun event at position %0d among the events",
                         c,
                         k,
                         overrun_at[k]
                         ));
        sx_tb_log::check("overrun landed after the overwrite", rec.landed_cycle > overwrite_cycle(k
                         ), $sformatf(
                         "client %0d ring-overrun event landed in cycle %0d, block %0d began in cycle %0d",
                         c,
                         rec.landed_cycle,
                         overrun_block[k] + longint'(RingBlocks) - 1,
                         overwrite_cycle(
                             k
                         )
                         ));
      end
    end
    sx_tb_log::check(
        "event count on both clients", events[0].size() == events[1].size(), $sformatf(
        "client 0 received %0d events and client 1 %0d", events[0].size(), events[1].size()));
    for (int k = 0; k < events[0].size() && k < events[1].size(); k++) begin
      sx_tb_log::check(
          "event on both clients", events[0][k].data == events[1][k].data, $sformatf(
          "event %0d differs: %s / %s", k, events[0][k].describe(), events[1][k].describe()));
    end
  endfunction

  // Core cycle at which the front end presented the last sample before the
  // 15th block after the overrun block, from which that block counts as
  // overwritten
  function longint overwrite_cycle(int stall_number);
    return presented_at(
        longint'(BlockSamples) * (overrun_block[stall_number] + longint'(RingBlocks) - 1) - 1);
  endfunction

  // Landing cycle of a client's event of one kind after a stall, or -1
  function longint landed(int client, int stall_number, event_kind_e kind);
    foreach (events[client][k]) begin
      if (events[client][k].event_kind() != kind) continue;
      if (events[client][k].landed_cycle < stall_cycle[stall_number]) continue;
      if (stall_number == 0 && events[client][k].landed_cycle >= stall_cycle[1]) continue;
      return events[client][k].landed_cycle;
    end
    return -1;
  endfunction

  // The line starts low, so it is high while more rises than falls lie behind
  function bit irq_level_at(longint cycle);
    int rises = 0;
    int falls = 0;
    foreach (irq_rise[j]) if (irq_rise[j] <= cycle) rises++;
    foreach (irq_fall[j]) if (irq_fall[j] <= cycle) falls++;
    return rises > falls;
  endfunction

  function bit irq_rose_in(longint first, longint last);
    foreach (irq_rise[j]) if (irq_rise[j] >= first && irq_rise[j] <= last) return 1'b1;
    return 1'b0;
  endfunction

  // Client 1's IRQ_STATUS shows cause 3 in a read from the first cycle on,
  // up to the first read after the last cycle
  function bit status_seen(longint first, longint last);
    foreach (status_cycle[j]) begin
      if (status_cycle[j] < first) continue;
      if (status_gap[j]) return 1'b1;
      if (status_cycle[j] > last) return 1'b0;
    end
    return 1'b0;
  endfunction

  // The gap sets cause 3 as its record is posted, and the ring overrun
  // several hundred cycles later, once the ingest reaches the 15th block.
  // Both clients clear the gap's cause in between, so the overrun must set
  // it again: irq_o[0] rises and client 1 reads the cause between the
  // overwrite and the landing of the event. irq_o[1] never rises, irq_o[0]
  // rises only in a stall and falls only in client 0's own clears.
  function void check_causes();
    sx_tb_log::check("irq of a disabled cause", irq_other_high == 0, $sformatf(
                     "irq_o[1] high in %0d cycles with IRQ_ENABLE zero", irq_other_high));
    foreach (irq_fall[k]) begin
      bit own = 1'b0;
      foreach (clear_first[j]) begin
        if (irq_fall[k] >= clear_first[j] && irq_fall[k] <= clear_last[j] + 2) own = 1'b1;
      end
      sx_tb_log::check("cause cleared by its owner", own, $sformatf(
                       "irq_o[0] fell in cycle %0d outside client 0's clears", irq_fall[k]));
    end
    foreach (irq_rise[j]) begin
      bit in_window = 1'b0;
      for (int k = 0; k < 2; k++) begin
        longint last = landed(0, k, EvtOverrun);
        if (last < 0) last = landed(0, k, EvtGap);
        if (irq_rise[j] >= resume_cycle[k] && irq_rise[j] <= last) in_window = 1'b1;
      end
      sx_tb_log::check("cause 3 only from events", in_window, $sformatf(
                       "irq_o[0] rose in cycle %0d outside the stalls", irq_rise[j]));
    end
    for (int k = 0; k < 2; k++) begin
      longint overwrite = overwrite_cycle(k);
      longint gap0 = landed(0, k, EvtGap);
      longint gap1 = landed(1, k, EvtGap);
      longint overrun0 = landed(0, k, EvtOverrun);
      longint overrun1 = landed(1, k, EvtOverrun);
      sx_tb_log::check(
          "cause 3 of client 0, gap", irq_rose_in(resume_cycle[k], gap0), $sformatf(
          "stall %0d: irq_o[0] did not rise from cycle %0d to %0d", k, resume_cycle[k], gap0));
      sx_tb_log::check("cause 3 of client 1, gap", status_seen(resume_cycle[k], gap1), $sformatf(
                       "stall %0d: client 1 IRQ_STATUS without cause 3 from cycle %0d past %0d",
                       k,
                       resume_cycle[k],
                       gap1
                       ));
      sx_tb_log::check("bench cleared the gap's cause", !irq_level_at(overwrite) && status_seen(
                       resume_cycle[k], overwrite - 1), $sformatf(
                       "stall %0d: cause 3 of the gap not cleared by cycle %0d", k, overwrite));
      sx_tb_log::check(
          "cause 3 of client 0, overrun", irq_rose_in(overwrite, overrun0), $sformatf(
          "stall %0d: irq_o[0] did not rise from cycle %0d to %0d", k, overwrite, overrun0));
      sx_tb_log::check("cause 3 of client 1, overrun", status_seen(overwrite, overrun1), $sformatf(
                       "stall %0d: client 1 IRQ_STATUS without cause 3 from cycle %0d past %0d",
                       k,
                       overwrite,
                       overrun1
                       ));
    end
  endfunction

  // First sample after the gap of a stall
  function longint gap_end(int stall_number);
    return env.events[stall_number].end_hi;
  endfunction

  // A span dump's epochs, the skipped ones included, meet a stall: from the
  // overrun block to the end of its gap
  function bit span_from_stall(sx_tb_chan ch, sx_tb_record rec);
    longint first_epoch = rec.epoch() - rec.skipped();
    longint first = first_epoch == 0 ? longint'(BlockSamples) * ch.start_block : epoch_last(
        ch, first_epoch - 1
    ) + 1;
    longint last = epoch_last(ch, rec.epoch());
    for (int k = 0; k < 2; k++) begin
      if (first <= gap_end(k) && last >= longint'(BlockSamples) * overrun_block[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every dump without the span flag equals the model's dump of its epoch.
  // The model reads every block, and with no rate and no slew a span
  // advances the NCO state exactly as the visits would, so only epochs that
  // lost samples can differ, and those must carry the span flag.
  function void check_dumps(sx_tb_chan ch);
    int by_epoch[longint];
    longint previous = -1;
    bit valid_after = 1'b0;
    foreach (ch.expected[k]) begin
      longint epoch = longint'(ch.expected[k].d.epoch);
      by_epoch[epoch] = k;
      if (ch.expected_last[k] >= 0) begin
        sx_tb_log::check("bench epoch bounds", epoch_last(ch, epoch) == ch.expected_last[k],
                         $sformatf(
                         "%s epoch %0d: model ends at sample %0d, the bench at %0d",
                         ch.name,
                         epoch,
                         ch.expected_last[k],
                         epoch_last(
                             ch, epoch
                         )
                         ));
      end
    end
    foreach (ch.observed[k]) begin
      sx_tb_record rec = ch.observed[k];
      longint epoch = rec.epoch();
      longint last = epoch_last(ch, epoch);
      longint due = presented_at(last);
      sx_tb_log::check("epoch numbering", epoch == previous + 1 + rec.skipped(), $sformatf(
                       "%s dump of epoch %0d with %0d skipped follows epoch %0d",
                       ch.name,
                       epoch,
                       rec.skipped(),
                       previous
                       ));
      sx_tb_log::check("dump after its last sample", due >= 0 && due < rec.landed_cycle, $sformatf(
                       "%s epoch %0d landed in cycle %0d, its last sample %0d came in cycle %0d",
                       ch.name,
                       epoch,
                       rec.landed_cycle,
                       last,
                       due
                       ));
      previous = epoch;
      if (!by_epoch.exists(epoch)) begin
        sx_tb_log::error($sformatf("%s dump of epoch %0d beyond the model's", ch.name, epoch));
        continue;
      end
      if (rec.span()) begin
        sx_tb_log::check("span dump flags",
                         rec.invalid() && rec.taps() == int'(ch.mirror.cfg.taps_n) &&
                         rec.gen() == int'(ch.gen) && !rec.data[8],
                         $sformatf("%s span dump: %s", ch.name, rec.describe()));
        sx_tb_log::check("span only from a stall", span_from_stall(ch, rec), $sformatf(
                         "%s span dump of epoch %0d with %0d skipped meets no stall",
                         ch.name,
                         epoch,
                         rec.skipped()
                         ));
        dumps_span++;
        valid_after = 1'b0;
      end else begin
        bit [RecordW-1:0] want = ch.expected[by_epoch[epoch]].raw_record(
            1'b0, 1'b0, chan_t'(ch.rel)
        );
        sx_tb_log::check("raw dump", rec.data == want, $sformatf(
                         "%s epoch %0d\n    got  %s\n    want %s",
                         ch.name,
                         epoch,
                         rec.describe(),
                         env.describe_raw(
                             want
                         )
                         ));
        dumps_exact++;
        if (!rec.invalid() && epoch_at(ch, gap_end(1)) < epoch) valid_after = 1'b1;
        if (last >= longint'(BlockSamples) * fast_first_block && last < longint'(BlockSamples) * fast_end_block &&
            rec.landed_cycle - due > fast_latency_max) begin
          fast_latency_max = rec.landed_cycle - due;
        end
      end
    end
    sx_tb_log::check("valid after the stalls", valid_after, $sformatf(
                     "%s has no valid dump after sample %0d", ch.name, gap_end(1)));
    if (valid_after) recovered_chans++;
  endfunction

  // Rounds visit channels in channel order, so the channels that lost the
  // overrun block are the last ones of the round, as many as the visits
  // left once the ingest started the 15th block after it. Every epoch ends
  // inside that block, so a channel lost it exactly when the epoch that
  // ends there has no dump or a span dump.
  function void check_lost_visits(int stall_number);
    longint block = overrun_block[stall_number];
    longint post = presented_at(longint'(BlockSamples) * (block + 1) - 1);
    longint overwrite = overwrite_cycle(stall_number);
    int lost = 0;
    bit suffix = 1'b1;

    // A visit's block is checked in its preparation, up to one visit ahead,
    // against the block being filled a few cycles after the front end
    visits_before_max[stall_number] = int'((overwrite + 40 - post) / 34) + 2;
    visits_before_min[stall_number] = int'((overwrite - post - 14 * PostLag - 7) / 36);
    foreach (chans[j]) begin
      sx_tb_chan ch = chans[j];
      longint epoch = epoch_at(ch, longint'(BlockSamples) * block);
      bit dumped = 1'b0;
      sx_tb_log::check("bench epoch alignment", epoch_last(ch, epoch
                       ) < longint'(BlockSamples) * (block + 1) && ch.start_block < block - 8,
                       $sformatf("%s epoch %0d does not end in block %0d", ch.name, epoch, block));
      foreach (ch.observed[i])
      if (ch.observed[i].epoch() == epoch && !ch.observed[i].span()) dumped = 1;
      if (!dumped) begin
        lost++;
        lost_count[stall_number]++;
      end else if (lost > 0) begin
        suffix = 1'b0;
      end
    end
    sx_tb_log::check(
        "lost visits in channel order", suffix, $sformatf(
        "stall %0d: a channel visited after one that lost block %0d read it", stall_number, block));
    sx_tb_log::check("lost visits counted",
                     lost >= chans.size() - visits_before_max[stall_number] &&
                     lost <= chans.size() - visits_before_min[stall_number],
                     $sformatf(
                     "stall %0d: %0d channels lost block %0d, expected %0d to %0d",
                     stall_number,
                     lost,
                     block,
                     chans.size() - visits_before_max[stall_number],
                     chans.size() - visits_before_min[stall_number]
                     ));
  endfunction

  virtual function bit reached();
    int overruns[2] = '{0, 0};
    bit ok;
    for (int c = 0; c < 2; c++) begin
      foreach (events[c][k]) if (events[c][k].event_kind() == EvtOverrun) overruns[c]++;
    end
    ok = overruns[0] == 2 && overruns[1] == 2;
    sx_tb_log::check(
        "kind-4 events seen", ok, $sformatf(
        "%0d and %0d ring-overrun events, expected two in each ring", overruns[0], overruns[1]));
    sx_tb_log::check("span dumps seen", dumps_span > 0, "no channel dumped a span");
    sx_tb_log::check("irq rose", irq_rise.size() > 0, "irq_o[0] never rose");
    ok &= dumps_span > 0 && irq_rise.size() > 0 && time_reads > 0 && lost_count[0] > 0 &&
        lost_count[1] > 0;
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_overrun_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_ring_overrun": begin
      sx_tb_test_ring_overrun test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
