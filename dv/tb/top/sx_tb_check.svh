// Invariant checkers on the record streams

// Every sample enters each enabled channel's epoch exactly once
//
// A dump's epoch count is the previous dump's plus one plus the dump's own
// skipped count, which only a span dump can carry.
class sx_tb_epoch_check;
  localparam longint RecEpochMask = 64'hFFFF_FFFF;

  static function void check(sx_tb_chan ch);
    int prev_gen = -1;
    longint prev_epoch = 0;
    foreach (ch.observed[k]) begin
      sx_tb_record rec = ch.observed[k];
      longint epoch = rec.epoch();
      longint skipped = rec.skipped();
      if (rec.gen() != prev_gen) begin
        sx_tb_log::check("epoch continuity", epoch == (skipped & RecEpochMask), $sformatf(
                         "%s gen %0d: first dump has epoch %0d and skipped count %0d",
                         ch.name,
                         rec.gen(),
                         epoch,
                         skipped
                         ));
      end else begin
        longint moved = (epoch - prev_epoch) & RecEpochMask;
        sx_tb_log::check("epoch continuity", moved == ((skipped + 1) & RecEpochMask), $sformatf(
                         "%s gen %0d: epoch %0d after %0d with skipped count %0d",
                         ch.name,
                         rec.gen(),
                         epoch,
                         prev_epoch,
                         skipped
                         ));
      end
      sx_tb_log::check(
          "skipped only on a span dump", skipped == 0 || (rec.span() && rec.invalid()), $sformatf(
          "%s: skipped count %0d on a dump without the span and invalid flags", ch.name, skipped));
      prev_gen   = rec.gen();
      prev_epoch = epoch;
    end
  endfunction
endclass

// All records of one tick carry one sample index
//
// Records of one tick arrive together, so we group them by index in arrival
// order. A tick whose records carried two indices shows up as two groups
// less than the 1 ms tick period apart.
class sx_tb_tick_check;
  static int records;

  static function void check(int client, sx_tb_record ticks[$]);
    longint group_index = -1;
    bit seen[int];
    foreach (ticks[k]) begin
      longint index = ticks[k].tick_index();
      records++;
      sx_tb_log::check("tick one index", index % 4 == 0, $sformatf(
                       "client %0d tick record at sample %0d, not a multiple of four", client, index
                       ));
      if (index != group_index) begin
        if (group_index >= 0) begin
          sx_tb_log::check(
              "tick one index", index >= group_index + SamplesPerMs, $sformatf(
              "client %0d tick records at samples %0d and %0d", client, group_index, index));
        end
        group_index = index;
        seen.delete();
      end
      sx_tb_log::check(
          "tick one index", !seen.exists(ticks[k].chan()), $sformatf(
          "client %0d channel %0d twice in the tick at sample %0d", client, ticks[k].chan(), index
          ));
      seen[ticks[k].chan()] = 1'b1;
    end
  endfunction
endclass
