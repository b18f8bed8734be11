// Block posts lost to a full post queue

// The front end runs at +fast_period_ps for +fast_blocks blocks, long enough
// to fill the scheduler's four posts, so some rounds never start. Every lost
// block must come to both rings as one ring-overrun event, every channel must
// skip it with a span dump, and every other dump must equal the model's.
class sx_tb_test_post_lost extends sx_tb_test_ring_overrun;
  longint lost_blocks[$];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
    fast_blocks = 12;
  endfunction

  virtual task run();
    build(SigRandom);
    env.check_latency = 1'b0;
    void'($value$plusargs("fast_period_ps=%d", fast_period_ps));
    void'($value$plusargs("fast_blocks=%d", fast_blocks));
    vifs.ctl.fe_period_ps = FePeriodPs;
    check_rates();

    boot(12);
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqStatus, 32'h7FF);
    load_clients(full_count, decim_count, code_phase, dump_chips);
    env.wait_blocks(8);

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

    env.wait_blocks(32);
    repeat (2000) @(posedge vifs.ctl.clk);
    settle_and_check_lost();
  endtask

  // A round takes longer than a fast block, and the fast blocks outnumber
  // the posts that the queue and the round in progress can hold
  function void check_rates();
    int  visits = full_count[0] + full_count[1];
    real block_fast = real'(BlockSamples) * real'(fast_period_ps) / real'(CorePeriodPs);
    sx_tb_log::check("front end faster than the engine", block_fast < real'(34 * visits), $sformatf(
                     "+fast_period_ps=%0d gives %.1f cycles per block against %0d per round",
                     fast_period_ps,
                     block_fast,
                     34 * visits
                     ));
    sx_tb_log::check(
        "front end within the ingest rate", fast_period_ps > 4 * CorePeriodPs, $sformatf(
        "+fast_period_ps=%0d is faster than one sample per 4 core cycles", fast_period_ps));
    sx_tb_log::check("more fast blocks than posts held", fast_blocks > 6, $sformatf(
                     "+fast_blocks=%0d cannot fill the post queue", fast_blocks));
  endfunction

  task settle_and_check_lost();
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
    check_lost_events();
    foreach (chans[k]) check_lost_dumps(chans[k]);
    $display("  %0d blocks lost at the fast rate, events %0d per client", lost_blocks.size(),
             events[0].size());
    $display("  dumps equal to the model %0d, span dumps %0d, channels valid again %0d of %0d",
             dumps_exact, dumps_span, recovered_chans, chans.size());
  endtask

  // Only ring-overrun events, the same in both rings, for blocks in rising
  // order from the fast stretch or the few blocks after it that the queue
  // still held
  function void check_lost_events();
    foreach (events[0][k]) begin
      sx_tb_record rec = events[0][k];
      longint index = rec.event_index();
      longint block = index / longint'(BlockSamples);
      bit fields_ok = rec.data[RecordW-1:104] == '0 && rec.data[31:12] == '0 && rec.data[7:4] == '0;
      sx_tb_log::info($sformatf("event %0d: %s", k, rec.describe()));
      sx_tb_log::check("event fields", fields_ok, $sformatf(
                       "event %0d has reserved bits set: %s", k, rec.describe()));
      sx_tb_log::check("lost block event",
                       rec.event_kind() == EvtOverrun && rec.event_count() == 0 &&
                       index % longint'(BlockSamples) == 0,
                       $sformatf("event %0d: %s", k, rec.describe()));
      sx_tb_log::check("lost block in the fast stretch",
                       block >= fast_first_block && block < fast_end_block + 6, $sformatf(
                       "event %0d names block %0d, the fast blocks were %0d to %0d",
                       k,
                       block,
                       fast_first_block,
                       fast_end_block - 1
                       ));
      sx_tb_log::check("lost blocks in order", lost_blocks.size() == 0 || block > lost_blocks[$],
                       $sformatf(
                       "event %0d names block %0d after block %0d",
                       k,
                       block,
                       lost_blocks.size() > 0 ? lost_blocks[$] : -1
                       ));
      lost_blocks.push_back(block);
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

  function bit meets_lost(longint first, longint last);
    foreach (lost_blocks[k]) begin
      longint start = longint'(BlockSamples) * lost_blocks[k];
      if (first < start + longint'(BlockSamples) && last >= start) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every dump without the span flag equals the model's, every span dump's
  // epochs meet a lost block, and no channel has a dump without the span
  // flag of an epoch that holds a sample of a lost block
  function void check_lost_dumps(sx_tb_chan ch);
    int by_epoch[longint];
    longint previous = -1;
    bit valid_after = 1'b0;
    longint last_lost = lost_blocks.size() > 0 ? lost_blocks[$] : fast_end_block;
    foreach (ch.expected[k]) by_epoch[longint'(ch.expected[k].d.epoch)] = k;
    foreach (ch.observed[k]) begin
      sx_tb_record rec = ch.observed[k];
      longint epoch = rec.epoch();
      longint last = epoch_last(ch, epoch);
      longint first_epoch = epoch - rec.skipped();
      longint first = first_epoch == 0 ? longint'(BlockSamples) * ch.start_block : epoch_last(
          ch, first_epoch - 1
      ) + 1;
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
        sx_tb_log::check("span only from a lost block", meets_lost(first, last), $sformatf(
                         "%s span dump of epochs %0d to %0d (samples %0d to %0d) meets no lost block",
                         ch.name,
                         first_epoch,
                         epoch,
                         first,
                         last
                         ));
        dumps_span++;
      end else begin
        bit [RecordW-1:0] want = ch.expected[by_epoch[epoch]].raw_record(
            1'b0, 1'b0, chan_t'(ch.rel)
        );
        sx_tb_log::check("lost block skipped", !meets_lost(first, last), $sformatf(
                         "%s epoch %0d (samples %0d to %0d) holds a lost block without the span flag",
                         ch.name,
                         epoch,
                         first,
                         last
                         ));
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
        if (!rec.invalid() && first > longint'(BlockSamples) * (last_lost + 1)) valid_after = 1'b1;
      end
    end
    sx_tb_log::check("valid after the lost blocks", valid_after, $sformatf(
                     "%s has no valid dump after block %0d", ch.name, last_lost));
    if (valid_after) recovered_chans++;
  endfunction

  virtual function bit reached();
    sx_tb_log::check("lost blocks seen", lost_blocks.size() > 0, "no block post was lost");
    sx_tb_log::check("span dumps seen", dumps_span > 0, "no channel dumped a span");
    return lost_blocks.size() > 0 && dumps_span > 0;
  endfunction
endclass

function automatic sx_tb_test make_lost_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_post_lost": begin
      sx_tb_test_post_lost test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
