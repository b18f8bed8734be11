// Invariant checkers on the record streams

// Every sample enters each enabled channel's epoch exactly once
//
// The raw dump record has no skipped count, so the step after a span dump
// (skipped + 1) is taken from the model's dump at the same position.
class sx_tb_epoch_check;
  static function void check(sx_tb_chan ch);
    int prev_gen = -1;
    int prev_epoch = 0;
    bit prev_span = 1'b0;
    int prev_pos = -1;
    foreach (ch.observed[k]) begin
      sx_tb_record rec = ch.observed[k];
      int epoch = rec.epoch9();
      if (rec.gen() != prev_gen) begin
        sx_tb_log::check(
            "epoch continuity", epoch == 0, $sformatf(
            "%s gen %0d: first dump has epoch %0d, expected 0", ch.name, rec.gen(), epoch));
      end else begin
        int step = 1;
        int moved = (epoch - prev_epoch + 512) % 512;
        if (prev_span) begin
          if (prev_pos < ch.expected.size()) step = int'(ch.expected[prev_pos].d.skipped) + 1;
          else step = -1;
        end
        if (step > 0) begin
          sx_tb_log::check("epoch continuity", moved == step % 512, $sformatf(
                           "%s gen %0d: epoch %0d after %0d%s, expected a step of %0d",
                           ch.name,
                           rec.gen(),
                           epoch,
                           prev_epoch,
                           prev_span ? " (span)" : "",
                           step
                           ));
        end else begin
          sx_tb_log::check("epoch continuity", moved != 0, $sformatf(
                           "%s gen %0d: epoch %0d repeated after a span", ch.name, rec.gen(), epoch
                           ));
        end
      end
      prev_gen   = rec.gen();
      prev_epoch = epoch;
      prev_span  = rec.span();
      prev_pos   = k;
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
