// Invariant checkers on the record streams

// Every sample enters each enabled channel's epoch exactly once
//
// A dump's epoch count is the previous dump's plus one plus the dump's own
// skipped count, which only an invalid dump that overlaps a span or a slew
// can carry. A slew back across a boundary drops the epoch in progress
// without counting it, so on a channel that slews an invalid dump may also
// step by less, even backwards.
class sx_tb_epoch_check;
  localparam longint RecEpochMask = 64'hFFFF_FFFF;

  static function bit slews(sx_tb_chan ch);
    foreach (ch.live_offset[k]) if (ch.live_offset[k] == PageSlew) return 1'b1;
    return 1'b0;
  endfunction

  static function void check(sx_tb_chan ch);
    int prev_gen = -1;
    longint prev_epoch = 0;
    bit slewed = slews(ch);
    foreach (ch.observed[k]) begin
      sx_tb_record rec = ch.observed[k];
      longint epoch = rec.epoch();
      longint skipped = rec.skipped();
      longint moved;
      bit ok;
      if (rec.gen() != prev_gen) prev_epoch = RecEpochMask;
      moved = (epoch - prev_epoch) & RecEpochMask;
      ok = moved == ((skipped + 1) & RecEpochMask);
      if (slewed && rec.invalid()) ok |= sext32(moved) <= skipped + 1;
      sx_tb_log::check("epoch continuity", ok, $sformatf(
                       "%s gen %0d: epoch %0d after %0d with skipped count %0d",
                       ch.name,
                       rec.gen(),
                       epoch,
                       rec.gen() != prev_gen ? -1 : prev_epoch,
                       skipped
                       ));
      sx_tb_log::check(
          "skipped only on a span or slew dump",
          skipped == 0 || (rec.invalid() && (rec.span() || slewed)), $sformatf(
          "%s: skipped count %0d on a valid dump or one without a span or slew", ch.name, skipped));
      prev_gen   = rec.gen();
      prev_epoch = epoch;
    end
  endfunction
endclass

// One client's measurement tick as the bench programmed it
class sx_tb_tick_plan;
  sx_ref_tick tick;
  bit configured;

  // Sample index as the TICK_CTRL write that set the enable started, the
  // first tick number the scheduler issues, and the last one before a clear
  // (-1 while the tick runs)
  longint on_index = -1;
  longint first_number;
  longint last_number = -1;

  function longint index(longint k);
    return tick.index(k);
  endfunction

  function longint block(longint k);
    return tick.block(k);
  endfunction

  function bit issued(longint k);
    return configured && k >= first_number && (last_number < 0 || k <= last_number);
  endfunction
endclass

// All records of one tick carry one sample index, and a tick has one record
// for every channel of its wait mask
//
// The scheduler may issue tick k at any point between the end of batch k - 1
// (or the enable) and the post of the tick's block, so a channel enabled in
// that window may or may not be in the mask. A channel disabled after its
// latch loses its record unless the batch was already written. In both
// cases we accept a record or none, but a record must match the model.
class sx_tb_tick_check;
  localparam int MaskNever = 0;
  localparam int MaskMaybe = 1;
  localparam int MaskAlways = 2;

  // Samples between the last sample of a block and its post at the latest
  localparam longint PostMargin = 8;

  // Blocks after the tick's block by which its batch must be complete, and
  // core cycles after its last record by which the port has finished it
  localparam longint SettleBlocks = 4;
  localparam longint BatchCycles = 4096;

  static int records;
  static int compared;
  static int batches[2];
  static int valid_records[2];
  static int invalid_records[2];

  static function int membership(sx_tb_tick_plan plan, sx_tb_chan ch, longint k,
                                 longint batch_cycle);
    longint tick_block = plan.block(k);
    longint post_index = (tick_block + 1) * BlockSamples;

    // The round that visits the tick's samples; a disable accepted in it or
    // before it leaves the channel without a latch
    longint earliest;
    int in_mask;
    earliest = (k == plan.first_number) ? plan.on_index : (plan.block(k - 1) + 1) * BlockSamples;
    if (ch.enable_index < 0) return MaskMaybe;
    if (ch.enable_done_index >= 0 && ch.enable_done_index < earliest) in_mask = MaskAlways;
    else if (ch.enable_index > post_index + PostMargin) in_mask = MaskNever;
    else in_mask = MaskMaybe;
    if (in_mask == MaskNever || ch.disable_block < 0) return in_mask;
    if (ch.decim) begin
      while (int'(tick_block % 4) != ch.phase_at(tick_block)) tick_block++;
    end
    if (ch.disable_block <= tick_block) return MaskNever;
    if (batch_cycle >= 0 && ch.disable_cycle > batch_cycle) return in_mask;
    return MaskMaybe;
  endfunction

  // The tenure of a channel that a record names by channel and generation
  static function sx_tb_chan tenure(sx_tb_chan chans[$], int client, int rel, int gen);
    foreach (chans[k]) begin
      if (chans[k].client == client && chans[k].rel == rel && int'(chans[k].gen) == gen) begin
        return chans[k];
      end
    end
    return null;
  endfunction

  // A disable this long after the last record of a batch has landed comes
  // after the port finished the batch
  static function longint batch_end(sx_tb_record group[$]);
    longint last = -1;
    foreach (group[k]) if (group[k].landed_cycle > last) last = group[k].landed_cycle;
    return last + BatchCycles;
  endfunction

  // A latch of a visit that computed is compared in full, and any other
  // only in its header with the invalid flag
  static function void compare_record(sx_tb_tick_plan plan, sx_tb_chan ch, longint number,
                                      sx_tb_record rec);
    bit [RecordW-1:0] want;
    bit [RecordW-1:0] mask;
    tick_latch_t latch;
    bit full;
    bit ok;
    latch = '0;
    latch.invalid = 1'b1;
    full = 1'b0;
    if (ch.tick_result.exists(number) && ch.tick_result[number].tick_valid) begin
      latch = ch.tick_result[number].tick;
      full  = ch.tick_result[number].mode == VisitCompute;
    end
    want = sx_ref_tick::record(latch, ch.gen, chan_t'(ch.rel), number, plan.index(number), 1'b0);
    mask = full ? '1 : sx_ref_tick::header_mask();
    mask[4] = 1'b0;
    ok = (rec.data & mask) == (want & mask);
    sx_tb_log::check("tick record", ok, $sformatf(
                     "%s tick %0d\n    got  %s\n    want %s",
                     ch.name,
                     number,
                     rec.describe(),
                     sx_tb_record::describe_tick(
                         want
                     )
                     ));
    if (full) compared++;
    if (rec.invalid()) invalid_records[ch.client]++;
    else valid_records[ch.client]++;
  endfunction

  static function void check(int client, sx_tb_tick_plan plan, sx_tb_chan chans[$],
                             sx_tb_record ticks[$], longint settled_block);
    sx_tb_record by_number[longint][$];
    records += ticks.size();
    if (plan == null || !plan.configured) begin
      foreach (ticks[k]) begin
        sx_tb_log::check("tick record only while enabled", 1'b0, $sformatf(
                         "client %0d: %s", client, ticks[k].describe()));
      end
      return;
    end
    foreach (ticks[k]) by_number[ticks[k].tick_number()].push_back(ticks[k]);

    // One sample index per tick, one record per channel, the model's state
    foreach (by_number[number]) begin
      bit seen[int];
      longint batch_cycle = batch_end(by_number[number]);
      sx_tb_log::check("tick number issued", plan.issued(number), $sformatf(
                       "client %0d: %0d records of tick %0d, the first issued is %0d",
                       client,
                       by_number[number].size(),
                       number,
                       plan.first_number
                       ));
      foreach (by_number[number][j]) begin
        sx_tb_record rec = by_number[number][j];
        sx_tb_chan   ch;
        sx_tb_log::check("tick one index",
                         rec.tick_index() == by_number[number][0].tick_index() &&
                         rec.tick_index() == plan.index(
                         number), $sformatf(
                         "client %0d tick %0d: record at sample %0d, first at %0d, tick at %0d",
                         client,
                         number,
                         rec.tick_index(),
                         by_number[number][0].tick_index(),
                         plan.index(
                             number
                         )
                         ));
        sx_tb_log::check("tick one record per channel", !seen.exists(rec.chan()), $sformatf(
                         "client %0d tick %0d: channel %0d twice", client, number, rec.chan()));
        seen[rec.chan()] = 1'b1;
        ch = tenure(chans, client, rec.chan(), rec.gen());
        if (ch == null) begin
          sx_tb_log::error($sformatf(
                           "client %0d tick %0d: record of no enabled channel: %s",
                           client,
                           number,
                           rec.describe()
                           ));
          continue;
        end
        sx_tb_log::check(
            "tick record inside the mask", membership(plan, ch, number, batch_cycle) != MaskNever,
            $sformatf(
            "%s gen %0d: record of tick %0d, which it was never part of", ch.name, ch.gen, number));
        compare_record(plan, ch, number, rec);
      end
    end

    // Every channel that must be in the mask of a settled tick has its record
    for (
        longint k = plan.first_number;
        plan.issued(k) && plan.block(k) + SettleBlocks <= settled_block;
        k++
    ) begin
      int must = 0;
      int maybe = 0;
      int missing = 0;
      int present = by_number.exists(k) ? by_number[k].size() : 0;
      longint batch_cycle = by_number.exists(k) ? batch_end(by_number[k]) : -1;
      foreach (chans[j]) begin
        int member;
        bit found = 1'b0;
        if (chans[j].client != client) continue;
        member = membership(plan, chans[j], k, batch_cycle);
        if (by_number.exists(k)) begin
          foreach (by_number[k][r]) begin
            if (by_number[k][r].chan() == chans[j].rel && by_number[k][r].gen() == chans[j].gen) begin
              found = 1'b1;
            end
          end
        end
        if (member == MaskMaybe) maybe++;
        if (member != MaskAlways) continue;
        must++;
        if (!found) missing++;
        sx_tb_log::check("tick record per mask channel", found, $sformatf(
                         "%s gen %0d: no record of tick %0d at sample %0d",
                         chans[j].name,
                         chans[j].gen,
                         k,
                         plan.index(
                             k
                         )
                         ));
      end
      sx_tb_log::check("tick records equal the mask", present >= must && present <= must + maybe,
                       $sformatf(
                       "client %0d tick %0d: %0d records, mask of %0d (%0d more may be)",
                       client,
                       k,
                       present,
                       must,
                       maybe
                       ));
      if (must > 0 && missing == 0) batches[client]++;
    end
  endfunction
endclass
