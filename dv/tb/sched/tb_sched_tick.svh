// Measurement tick side of the scheduler bench

// Enable and disable responses come a few cycles after the masks change,
// and the tick issue a few cycles after its sequence point, so membership
// this close to the issue is left open.
localparam int TickSlack = 16;
localparam int TickJudgeDelay = Defer + TickSlack + 4;

typedef struct {
  longint at;
  visit_t visit;
} seen_visit_t;

typedef struct {
  longint at;
  bit     on;
} edge_t;

typedef struct {
  longint      at;
  tick_latch_t latch;
  gen_t        gen;
} latch_rec_t;

typedef struct {
  int                     client;
  longint                 at;
  tick_batch_t            batch;
  logic [NumChannels-1:0] mask;
} batch_rec_t;

// Sequence state per client, as the bench drives it
bit tick_ever[2];
bit tick_running[2];
bit tick_restart[2];
longint tick_from[2];
longint tick_first[2];
longint tick_stop_at[2];
bit tick_prev_enable[2];
sample_index_t tick_start[2];
longint tick_period[2];
int batches_done[2];

// Channel history
seen_visit_t tick_seen[NumChannels][$];
latch_rec_t tick_latched[NumChannels];
bit tick_has_latch[NumChannels];
edge_t en_hist[NumChannels][$];
longint post_at[longint];
longint post_hist_at[$];
block_t post_hist_next[$];

// Engine latch model
visit_t wb_visit[$];
visit_t latch_queue[$];
longint latch_due[$];

// Port model
batch_rec_t judge_queue[$];
bit batch_open[2];
batch_rec_t open_batch[2];
tick_entry_t expect_entry[NumChannels];
int port_client = -1;
int port_list[$];
int port_pending = -1;
longint port_ready_at[2];
bit port_judged[2];
int port_delay_max = 60;
bit done_pulse[2];

function automatic longint wrap_diff(block_t a, block_t b);
  block_t difference;
  difference = a - b;
  return longint'($signed(difference));
endfunction

// First block the engine processes and its kind of visit, from the
// channel's next block
function automatic void visit_shape(visit_t v, output block_t first, output bit noop,
                                    output bit spanned);
  block_t next;
  block_t group_first;
  longint ahead;
  bit short_start;
  next = v.init ? v.cfg.start_block : v.nco.next_block;
  group_first = v.cfg.decim ? v.block - 3 : v.block;
  ahead = wrap_diff(group_first, next);
  short_start = v.short_group && v.cfg.decim && ahead >= -3 && ahead <= -1;
  first = short_start ? next : group_first;
  noop = ahead < 0 && !short_start;
  spanned = ahead > 0;
endfunction

function automatic block_t engine_next_block(visit_t v);
  block_t first;
  bit noop;
  bit spanned;
  visit_shape(v, first, noop, spanned);
  return noop ? (v.init ? v.cfg.start_block : v.nco.next_block) : v.block + 1;
endfunction

function automatic tick_latch_t engine_latch(visit_t v);
  tick_latch_t latch;
  block_t first;
  bit noop;
  bit spanned;
  logic [$bits(tick_latch_t)+31:0] bits;
  for (int i = 0; i < $bits(tick_latch_t); i += 32) bits[i+:32] = $urandom;
  latch = tick_latch_t'(bits[$bits(tick_latch_t)-1:0]);
  visit_shape(v, first, noop, spanned);
  latch.chan = v.chan;
  latch.client = v.client;
  latch.invalid = noop || spanned;
  return latch;
endfunction

// Whether block b had been posted by cycle t, as the scheduler counts it:
// everything before the block that follows the last post
function automatic bit posted_by(block_t b, longint t);
  block_t next;
  next = '0;
  foreach (post_hist_at[i]) begin
    if (post_hist_at[i] <= t) next = post_hist_next[i];
  end
  return wrap_diff(b, next) < 0;
endfunction

// First cycle from t0 on at which block b is the next to be posted or has
// been passed by a span, which is when a waiting tick is issued
function automatic longint reached_at(block_t b, longint t0);
  block_t next;
  next = '0;
  foreach (post_hist_at[i]) begin
    if (post_hist_at[i] <= t0) begin
      next = post_hist_next[i];
      continue;
    end
    if (wrap_diff(b, next) <= 0) return t0;
    next = post_hist_next[i];
    if (wrap_diff(b, next) <= 0) return post_hist_at[i];
  end
  return t0;
endfunction

function automatic sample_index_t tick_index(int k, longint number);
  return tick_start[k] + sample_index_t'(number * tick_period[k]);
endfunction

function automatic bit enabled_at(int c, longint t);
  bit on;
  on = 1'b0;
  foreach (en_hist[c][i]) begin
    if (en_hist[c][i].at <= t) on = en_hist[c][i].on;
  end
  return on;
endfunction

function automatic bit changed_in(int c, longint lo, longint hi, int which);
  foreach (en_hist[c][i]) begin
    if (en_hist[c][i].at >= lo && en_hist[c][i].at <= hi &&
          (which < 0 || en_hist[c][i].on == which)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic void tick_reset();
  for (int k = 0; k < 2; k++) begin
    tick_ever[k] = 1'b0;
    tick_running[k] = 1'b0;
    tick_restart[k] = 1'b0;
    tick_prev_enable[k] = 1'b0;
    tick_stop_at[k] = -Never;
    batch_open[k] = 1'b0;
    done_pulse[k] = 1'b0;
    port_judged[k] = 1'b0;
  end
  for (int c = 0; c < NumChannels; c++) begin
    tick_seen[c].delete();
    en_hist[c].delete();
    tick_has_latch[c] = 1'b0;
  end
  post_at.delete();
  post_hist_at.delete();
  post_hist_next.delete();
  wb_visit.delete();
  latch_queue.delete();
  latch_due.delete();
  judge_queue.delete();
  port_client  = -1;
  port_pending = -1;
  port_list.delete();
endfunction

// Judge of one batch, from the tick rules
function automatic void judge_batch(batch_rec_t r);
  int k;
  longint number;
  longint skips;
  longint issue_lo;
  longint issue_hi;
  block_t tick_block;
  sample_index_t index;
  k = r.client;
  number = longint'(r.batch.number);
  index = r.batch.index;
  tick_block = block_t'(index >> 8);
  check(index == tick_index(k, number), $sformatf(
        "client %0d: tick %0d at %0d, expected %0d", k, number, index, tick_index(k, number)));
  check(number >= tick_first[k], $sformatf(
        "client %0d: tick %0d, expected %0d or later", k, number, tick_first[k]));
  skips = number - tick_first[k];
  if (skips < 0) skips = 0;

  // Skipped ticks had their block posted, and the issued one had not
  for (longint j = tick_first[k]; j < number; j++) begin
    block_t skipped;
    skipped = block_t'(tick_index(k, j) >> 8);
    check(posted_by(skipped, tick_from[k] + (j - tick_first[k]) + 4), $sformatf(
          "client %0d: tick %0d skipped while its block was ahead", k, j));
  end
  check(!posted_by(tick_block, tick_from[k] + skips - 2), $sformatf(
        "client %0d: tick %0d issued after its block was posted", k, number));
  if (skips > 0) count(batches_done[k] == 0 ? "tick_start_past" : "tick_skipped");
  if (skips > 1000) count("tick_long_skip");
  issue_lo = reached_at(tick_block, tick_from[k] + skips);
  issue_hi = issue_lo + 4;

  for (int c = 0; c < NumChannels; c++) begin
    bit in_expected;
    bit out_expected;
    bit on_at_issue;
    int ticks;
    int tick_at;
    if (adm.owner(c) != k) begin
      check(!r.mask[c], $sformatf("client %0d: foreign chan %0d in the tick mask", k, c));
      continue;
    end
    on_at_issue = enabled_at(c, issue_lo - TickSlack) ||
        changed_in(c, issue_lo - TickSlack, issue_hi + TickSlack, 1);
    in_expected = enabled_at(c, issue_lo - TickSlack) &&
        !changed_in(c, issue_lo - TickSlack, r.at, -1);
    out_expected = !on_at_issue || changed_in(c, issue_hi + TickSlack, r.at - TickSlack, 0);
    if (in_expected) begin
      check(r.mask[c], $sformatf("client %0d: enabled chan %0d missing from the tick mask", k, c));
    end
    if (out_expected) begin
      check(!r.mask[c], $sformatf("client %0d: chan %0d in the tick mask", k, c));
      if (changed_in(c, issue_hi + TickSlack, r.at - TickSlack, 0)) count("tick_disabled_out");
      else if (changed_in(c, issue_hi + TickSlack, r.at - TickSlack, 1)) count("tick_enabled_out");
    end

    // Tick visits since the sequence point
    ticks   = 0;
    tick_at = -1;
    foreach (tick_seen[c][i]) begin
      seen_visit_t s;
      s = tick_seen[c][i];
      if (s.at <= tick_from[k] || s.at > r.at) continue;
      if (s.visit.tick) begin
        ticks++;
        tick_at = i;
      end
    end
    if (!on_at_issue) begin
      check(ticks == 0, $sformatf("chan %0d: tick visit although enabled after the issue", c));
    end else begin
      check(ticks <= 1, $sformatf("chan %0d: %0d tick visits for one tick", c, ticks));
    end
    if (r.mask[c]) begin
      check(ticks == 1, $sformatf("chan %0d: %0d tick visits for tick %0d", c, ticks, number));
    end
    if (tick_at >= 0) begin
      visit_t v;
      block_t first;
      bit noop;
      bit spanned;
      bit late;
      longint expected_offset;
      v = tick_seen[c][tick_at].visit;
      visit_shape(v, first, noop, spanned);
      check(wrap_diff(v.block, tick_block) >= 0, $sformatf(
            "chan %0d: tick visit of block %0d before the tick block %0d", c, v.block, tick_block));
      late = wrap_diff(tick_block, first) < 0;
      expected_offset = late ? 0 : longint'(index) - longint'({first, 8'b0});
      check(longint'(v.tick_offset) == expected_offset, $sformatf(
            "chan %0d: tick offset %0d, expected %0d (block %0d, first %0d, tick %0d)",
            c,
            v.tick_offset,
            expected_offset,
            v.block,
            first,
            index
            ));
      foreach (tick_seen[c][i]) begin
        if (i < tick_at && tick_seen[c][i].at > issue_hi) begin
          check(wrap_diff(tick_seen[c][i].visit.block, tick_block) < 0, $sformatf(
                "chan %0d: visit of block %0d reached the tick without carrying it",
                c,
                tick_seen[c][i].visit.block
                ));
        end
      end
      if (r.mask[c]) begin
        check(tick_has_latch[c] && tick_latched[c].at < r.at, $sformatf(
              "chan %0d: batch raised before its latch", c));
        expect_entry[c] = '{
            gen: v.gen,
            invalid: tick_latched[c].latch.invalid || late,
            code_chip: tick_latched[c].latch.code_chip,
            code_frac: tick_latched[c].latch.code_frac,
            sec_index: tick_latched[c].latch.sec_index,
            epoch: tick_latched[c].latch.epoch,
            carr_phase: tick_latched[c].latch.carr_phase,
            carr_freq: tick_latched[c].latch.carr_freq
        };
      end
      count("tick_visit");
      if (late) count("tick_visit_late");
      if (v.cfg.decim) count("tick_visit_decimated");
      if (v.short_group && first != v.block - 3) count("tick_visit_short");
      if (!late && (noop || spanned)) count("tick_visit_invalid");
    end

    // Older history is no longer needed
    while (tick_seen[c].size() > 0 && tick_seen[c][0].at < r.at - 400000) begin
      void'(tick_seen[c].pop_front());
    end
  end
  if (r.mask == '0) count("tick_empty_batch");
  check(posted_by(tick_block, r.at - 2), $sformatf(
        "client %0d: batch of tick %0d raised before its block was posted", k, number));
  count("tick_batch");
endfunction

// Sampled at every clock edge, before the bench drives new values
task automatic tick_monitor();
  // Sequence points seen by the scheduler
  for (int k = 0; k < 2; k++) begin
    if (tick_cfg[k].enable && !tick_prev_enable[k]) begin
      tick_ever[k] = 1'b1;
      if (batch_open[k]) begin
        tick_restart[k] = 1'b1;
      end else begin
        tick_running[k] = 1'b1;
        tick_from[k] = cycle;
        tick_first[k] = 0;
        batches_done[k] = 0;
        tick_start[k] = tick_cfg[k].start;
        tick_period[k] = longint'(tick_cfg[k].period);
      end
      count("tick_enable");
    end
    if (!tick_cfg[k].enable && tick_prev_enable[k]) begin
      tick_running[k] = 1'b0;
      tick_restart[k] = 1'b0;
      tick_stop_at[k] = cycle;
    end
    tick_prev_enable[k] = tick_cfg[k].enable;

    if (tick_batch_valid[k] && !batch_open[k]) begin
      batch_rec_t r;
      check(tick_running[k] || cycle <= tick_stop_at[k] + 3, $sformatf(
            "client %0d: batch raised with its tick disabled", k));
      r.client = k;
      r.at = cycle;
      r.batch = tick_batch[k];
      r.mask = tick_batch_mask[k];
      batch_open[k] = 1'b1;
      open_batch[k] = r;
      port_judged[k] = 1'b0;
      port_ready_at[k] = cycle + TickJudgeDelay + $urandom_range(port_delay_max);
      judge_queue.push_back(r);
    end else if (batch_open[k]) begin
      check(
          tick_batch_valid[k] && tick_batch[k] == open_batch[k].batch &&
                  tick_batch_mask[k] == open_batch[k].mask,
          $sformatf("client %0d: batch changed before done", k));
    end

    if (tick_batch_done[k]) begin
      batch_open[k] = 1'b0;
      batches_done[k]++;
      tick_from[k] = cycle;
      if (tick_restart[k]) begin
        tick_restart[k] = 1'b0;
        tick_running[k] = 1'b1;
        tick_first[k]   = 0;
        batches_done[k] = 0;
        tick_start[k]   = tick_cfg[k].start;
        tick_period[k]  = longint'(tick_cfg[k].period);
        count("tick_restart");
      end else begin
        tick_first[k] = longint'(open_batch[k].batch.number) + 1;
      end
    end
  end

  if (visit_valid && visit.tick) begin
    check(!batch_open[visit.client], $sformatf(
          "chan %0d: tick visit while the client's previous batch is not done", visit.chan));
  end

  // Latches reach the scheduler
  if (tick_valid) begin
    tick_latched[tick_latch.chan]   = '{cycle, tick_latch, '0};
    tick_has_latch[tick_latch.chan] = 1'b1;
  end

  // Store reads
  if (port_pending >= 0) begin
    check(tick_rd_data == expect_entry[port_pending], $sformatf(
          "chan %0d: tick store holds %p, expected %p",
          port_pending,
          tick_rd_data,
          expect_entry[port_pending]
          ));
    count("tick_store_read");
    port_pending = -1;
  end
  if (tick_rd_en) port_pending = int'(tick_rd_chan);

  // Posts, with every block of a span
  if (post_valid) begin
    post_hist_at.push_back(cycle);
    post_hist_next.push_back(post.span ? post.block + post.count : post.block + 1);
    if (post_hist_at.size() > 4000) begin
      void'(post_hist_at.pop_front());
      void'(post_hist_next.pop_front());
    end
    if (post.span) begin
      for (longint j = 0; j < longint'(post.count); j++) begin
        post_at[longint'(post.block)+j] = cycle;
      end
    end else begin
      post_at[longint'(post.block)] = cycle;
    end
  end

  while (judge_queue.size() > 0 && judge_queue[0].at <= cycle - TickJudgeDelay) begin
    batch_rec_t r;
    r = judge_queue.pop_front();
    judge_batch(r);
    port_judged[r.client] = 1'b1;
  end
endtask

// Drives the engine's latches and the port side, after the monitor
task automatic tick_drive();
  tick_valid <= 1'b0;
  if (latch_queue.size() > 0 && latch_due[0] <= cycle + 1) begin
    tick_valid <= 1'b1;
    tick_latch <= engine_latch(latch_queue.pop_front());
    void'(latch_due.pop_front());
  end

  for (int k = 0; k < 2; k++) begin
    tick_batch_done[k] <= 1'b0;
    if (done_pulse[k]) begin
      tick_batch_done[k] <= 1'b1;
      done_pulse[k] = 1'b0;
    end
  end

  // One batch at a time through the read port, channels in ascending order
  tick_rd_en <= 1'b0;
  if (port_client < 0) begin
    for (int j = 0; j < 2; j++) begin
      int k;
      k = (j + int'(cycle % 2)) % 2;
      if (port_client < 0 && batch_open[k] && port_judged[k] && cycle >= port_ready_at[k] &&
            !tick_batch_done[k]) begin
        port_client = k;
        port_list.delete();
        for (int c = 0; c < NumChannels; c++) begin
          if (open_batch[k].mask[c]) port_list.push_back(c);
        end
      end
    end
  end
  if (port_client >= 0) begin
    if (port_list.size() > 0) begin
      tick_rd_en   <= 1'b1;
      tick_rd_chan <= chan_t'(port_list.pop_front());
    end else if (port_pending < 0 && !tick_rd_en) begin
      done_pulse[port_client] = 1'b1;
      port_judged[port_client] = 1'b0;
      port_client = -1;
    end
  end
endtask

task automatic tick_config(int k, bit enable, longint start_block, int start_low, int period);
  @(posedge clk);
  tick_cfg[k].enable <= enable;
  if (enable) begin
    tick_cfg[k].start  <= sample_index_t'(start_block * 256 + start_low);
    tick_cfg[k].period <= 32'(period);
  end
endtask

function automatic int tick_period_random();
  return 4 * $urandom_range(1600, 500);
endfunction

// Ticks on both clients under enable and disable traffic, decimated moves,
// spans, restarts, a start in the past and a port that is sometimes slower
// than the period
task automatic tick_run(int variant);
  part_t p;
  p = '0;
  p.chan_split = 8'd64;
  p.quota0 = 9'd180;
  p.quota1 = 9'd180;
  p.code_split = 16'd16384;
  reset_with(p);
  present_percent = 100;
  ready_percent = variant == 0 ? 100 : 60;
  wb_delay_max = 40;
  @(posedge clk);
  lock_now();
  next_block = 200000 + $urandom_range(1000);
  for (int c = 0; c < 24; c++) begin
    int channel;
    channel = c < 14 ? c : 50 + c;
    push_page(channel, c % 4 == 1);
    push_write(0, channel, RegStart, 32'(next_block + $urandom_range(12)));
    todo[0].push_back(make_cmd(0, OpEnable, channel, RegMode, '0));
  end
  wait_judged();

  last_post_cycle = cycle;
  post_gap = 200;
  posting = 1'b1;
  port_delay_max = 60;
  host_percent = 3;
  loop_percent = 2;
  search_percent = 1;
  repeat (6000) @(posedge clk);

  // Client 0 starts ahead, client 1 forty blocks in the past
  tick_config(0, 1'b1, next_block + 6, 4 * $urandom_range(63), tick_period_random());
  tick_config(1, 1'b1, next_block - 40, 4 * $urandom_range(63), 2048 + 4 * $urandom_range(50));
  stimulus_on = 1'b1;
  repeat (40000) @(posedge clk);

  // A port slower than the period makes ticks go by while it writes
  port_delay_max = 6000;
  repeat (40000) @(posedge clk);
  port_delay_max = 60;

  // Restart during a wait and during a batch
  tick_config(0, 1'b0, 0, 0, 0);
  repeat ($urandom_range(40, 2)) @(posedge clk);
  tick_config(0, 1'b1, next_block + 2, 0, tick_period_random());
  wait (tick_batch_valid[1]);
  tick_config(1, 1'b0, 0, 0, 0);
  repeat (3) @(posedge clk);
  tick_config(1, 1'b1, next_block + 3, 4 * $urandom_range(63), tick_period_random());
  repeat (30000) @(posedge clk);

  // A start far in the past takes thousands of skip steps, and every later
  // tick goes on from where the sequence stands
  tick_config(0, 1'b0, 0, 0, 0);
  repeat (20) @(posedge clk);
  tick_config(0, 1'b1, next_block - 160000, 8, 2048);
  repeat (60000) @(posedge clk);

  // Client 1 without channels still gets its batches
  stimulus_on = 1'b0;
  wait_judged();
  for (int c = 64; c < NumChannels; c++) begin
    if (adm.enabled[c]) todo[0].push_back(make_cmd(0, OpDisable, c, RegMode, '0));
  end
  wait_judged();
  repeat (30000) @(posedge clk);
  tick_config(0, 1'b0, 0, 0, 0);
  tick_config(1, 1'b0, 0, 0, 0);
  repeat (TickJudgeDelay + 7000) @(posedge clk);
  quiet_end();
  present_percent = 70;
endtask
