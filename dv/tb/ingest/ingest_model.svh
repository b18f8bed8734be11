// Time base, ring and post model of the ingest, written from its specification

class ingest_model;

  localparam longint GapMax = (longint'(1) << 24) - 1;
  localparam longint BlockSamples = 256;
  localparam longint RingBlocks = 16;
  localparam int MaxErrors = 50;
  localparam int MaxLostAtRestart = 2;

  typedef struct {
    int     kind;
    longint index;
    longint count;
  } event_t;

  typedef struct {
    bit                 valid;
    logic [7:0] sample;
    bit                 maybe;
  } item_t;

  int           errors;
  int           checks[string];

  // Front-end view
  bit           started;
  longint       next_index;
  longint       run_start;
  longint       run_length;
  longint       segment_base;
  bit           awaiting_restart;
  bit           quiet_restart;
  item_t        deferred           [$];

  // Samples that reached the counter, and those that may have been dropped
  logic   [7:0] sample_at[longint];
  bit           maybe_at[longint];
  longint       restart_at         [$];
  longint       first_after_restart[$];

  // Expected and reported time-base events
  event_t       expected           [$];
  longint       void_first         [$];
  longint       void_last          [$];
  int           events_seen;
  int           cuts_seen;

  // Posts
  longint       next_post;
  bit           span_last_cycle;
  int           posts_since_prune;

  // Tap
  longint       last_tap;
  bit           cut_since_tap;

  // Bumped by every core reset, so checks in flight can tell that their
  // samples are gone
  int           generation;

  function new();
    generation = 0;
    core_reset();
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR: %0t: %s", $time, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function void check(string kind, bit ok, string message);
    if (checks.exists(kind)) checks[kind]++;
    else checks[kind] = 1;
    if (!ok) fail({kind, ": ", message});
  endfunction

  function int count(string kind);
    return checks.exists(kind) ? checks[kind] : 0;
  endfunction

  function int slot_of(longint block);
    return int'(block % RingBlocks);
  endfunction

  // Resets
  function void core_reset();
    started = 1'b0;
    next_index = 0;
    run_start = 0;
    run_length = 0;
    segment_base = 0;
    awaiting_restart = 1'b0;
    quiet_restart = 1'b0;
    deferred.delete();
    sample_at.delete();
    maybe_at.delete();
    restart_at.delete();
    first_after_restart.delete();
    expected.delete();
    void_first.delete();
    void_last.delete();
    next_post = 0;
    span_last_cycle = 1'b0;
    posts_since_prune = 0;
    last_tap = -1;
    cut_since_tap = 1'b0;
    generation++;
  endfunction

  // A pending run of missing periods is lost with the front-end state
  function void fe_reset(bit quiet);
    started = 1'b0;
    next_index -= run_length;
    run_length = 0;
    awaiting_restart = 1'b1;
    quiet_restart = quiet;
  endfunction

  // Counter value once every sample shown so far has been taken
  function longint committed();
    return next_index - run_length;
  endfunction

  // One front-end cycle as the ingest sees it at the next fe_clk_i edge
  function void fe_cycle(bit valid, logic [7:0] sample, bit accept, bit maybe);
    item_t item;
    if (!accept) begin
      return;
    end
    if (!started && !valid) begin
      return;
    end
    started = 1'b1;
    if (awaiting_restart) begin
      item.valid  = valid;
      item.sample = sample;
      item.maybe  = maybe;
      deferred.push_back(item);
      return;
    end
    take(valid, sample, maybe);
  endfunction

  // Many cycles with fe_valid_i low while the front end is running
  function void fe_idle(longint cycles);
    if (!started || awaiting_restart) begin
      fail("bench: bulk idle cycles before the first sample");
      return;
    end
    if (run_length == 0) begin
      run_start = next_index;
    end
    run_length += cycles;
    next_index += cycles;
  endfunction

  function void take(bit valid, logic [7:0] sample, bit maybe);
    event_t gap;
    if (!valid) begin
      if (run_length == 0) begin
        run_start = next_index;
      end
      run_length++;
      next_index++;
      return;
    end

    if (run_length != 0) begin
      gap.index = run_start;
      if (run_length > GapMax) begin
        gap.kind   = 3;
        gap.count  = GapMax;
        next_index = run_start + GapMax;
      end else begin
        gap.kind  = 1;
        gap.count = run_length;
      end
      expected.push_back(gap);
      run_length = 0;
      if (maybe) begin
        fail("bench: a possible drop right after missing periods");
      end
    end

    sample_at[next_index] = sample;
    if (maybe) begin
      maybe_at[next_index] = 1'b1;
    end
    next_index++;
  endfunction

  // Void blocks
  function void add_void(longint first, longint last);
    void_first.push_back(first);
    void_last.push_back(last);
  endfunction

  function bit void_covers(longint first, longint last);
    longint position = first;
    bit moved;
    while (position <= last) begin
      moved = 1'b0;
      foreach (void_first[k]) begin
        if (void_first[k] <= position && void_last[k] >= position) begin
          position = void_last[k] + 1;
          moved = 1'b1;
        end
      end
      if (!moved) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function bit is_void(longint block);
    return void_covers(block, block);
  endfunction

  // Events
  function void on_event(int kind, longint index, longint count_field);
    event_t head;
    events_seen++;
    case (kind)
      1, 3: begin
        add_void(index >> 8, (index + count_field) >> 8);
        if (expected.size() != 0 && expected[0].index == index) begin
          head = expected.pop_front();
          check(kind == 3 ? "event_break" : "event_gap",
                head.kind == kind && head.count == count_field, $sformatf(
                "event kind %0d count %0d at %0d, expected kind %0d count %0d",
                kind,
                count_field,
                index,
                head.kind,
                head.count
                ));
          return;
        end
        if (expected.size() != 0 && expected[0].index < index) begin
          fail($sformatf("no event for the gap of %0d at %0d", expected[0].count, expected[0].index
               ));
          void'(expected.pop_front());
        end
        // Otherwise the gap must consist of samples that could overflow
        check("event_overflow", kind == 1 && count_field > 0, "overflow reported as a break");
        for (longint position = index; position < index + count_field; position++) begin
          if (!maybe_at.exists(position)) begin
            fail($sformatf(
                 "gap at %0d count %0d covers index %0d, which was not dropped",
                 index,
                 count_field,
                 position
                 ));
            break;
          end
          sample_at.delete(position);
          maybe_at.delete(position);
        end
      end
      2: begin
        check("event_restart", awaiting_restart && count_field == 0, $sformatf(
              "unexpected restart event at %0d", index));
        restart(index);
      end
      default: fail($sformatf("unknown event kind %0d", kind));
    endcase
  endfunction

  // The restart index is where the counter stopped: after one of the last
  // samples taken, since those still in the FIFO are flushed
  function void restart(longint index);
    int lost;
    item_t replay[$];
    bit at_sample;

    lost = 0;
    foreach (sample_at[position]) begin
      if (position >= index) begin
        lost++;
      end
    end
    at_sample = index == segment_base || sample_at.exists(index - 1);
    check("restart_index",
          index <= committed() && at_sample && lost <= (quiet_restart ? 0 : MaxLostAtRestart),
          $sformatf("restart at %0d, counter %0d, %0d samples lost", index, committed(), lost));

    for (longint position = index; position < next_index; position++) begin
      sample_at.delete(position);
      maybe_at.delete(position);
    end
    while (expected.size() != 0 && expected[$].index >= index) begin
      void'(expected.pop_back());
    end

    next_index   = index;
    run_length   = 0;
    segment_base = index;
    restart_at.push_back(index);
    first_after_restart.push_back(index);
    add_void(index >> 8, index >> 8);
    awaiting_restart = 1'b0;

    replay = deferred;
    deferred.delete();
    foreach (replay[k]) begin
      take(replay[k].valid, replay[k].sample, replay[k].maybe);
    end
  endfunction

  function void on_cut();
    cuts_seen++;
    cut_since_tap = 1'b1;
  endfunction

  // A group is clean when its four samples arrived with no restart between them
  function bit group_clean(longint group);
    for (longint position = 4 * group; position < 4 * group + 4; position++) begin
      if (!sample_at.exists(position)) begin
        return 1'b0;
      end
    end
    foreach (restart_at[k]) begin
      if (restart_at[k] > 4 * group && restart_at[k] < 4 * group + 4) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function logic [11:0] group_sum(longint group);
    int sum_i = 0;
    int sum_q = 0;
    logic [5:0] i6;
    logic [5:0] q6;
    for (longint position = 4 * group; position < 4 * group + 4; position++) begin
      sum_i += int'($signed(sample_at[position][3:0]));
      sum_q += int'($signed(sample_at[position][7:4]));
    end
    i6 = 6'(sum_i);
    q6 = 6'(sum_q);
    return {q6, i6};
  endfunction

  function void on_tap(logic [11:0] value, longint index);
    longint group = index >> 2;
    check("tap_aligned", index % 4 == 0, $sformatf("tap index %0d", index));
    if (last_tap >= 0) begin
      check("tap_order", index > last_tap, $sformatf("tap %0d after %0d", index, last_tap));
    end
    if (!cut_since_tap) begin
      check("tap_next", index == (last_tap < 0 ? 0 : last_tap + 4), $sformatf(
            "tap %0d after %0d without a cut", index, last_tap));
    end
    if (group_clean(group)) begin
      check("tap_value", value == group_sum(group), $sformatf(
            "tap %0d is %03h, expected %03h", index, value, group_sum(group)));
      foreach (first_after_restart[k]) begin
        if (first_after_restart[k] == index) begin
          check("first_after_fe_reset", 1'b1, "");
        end
      end
    end else begin
      check("tap_cut", cut_since_tap, $sformatf("tap %0d of a cut group without a strobe", index));
    end
    last_tap = index;
    cut_since_tap = 1'b0;
  endfunction

  // Posts; returns 1 when the block's ring contents should be read back
  function bit on_post(longint block, longint count_field, bit span,
                       logic [RingBlocks-1:0][7:0] tags, logic [RingBlocks-1:0] voids);
    check("post_order", block == next_post, $sformatf(
          "post of %0d (count %0d), expected %0d", block, count_field, next_post));
    if (span_last_cycle) begin
      check("post_span_then_block", !span, "two spans in a row");
    end
    span_last_cycle = span;
    if (span) begin
      check("post_span", count_field >= 1 && void_covers(block, block + count_field - 1), $sformatf(
            "span of %0d from %0d is not all void", count_field, block));
      next_post = block + count_field;
      return 1'b0;
    end
    check("post_block", count_field == 1 && !is_void(block), $sformatf(
          "block %0d posted alone with count %0d (void %0d)", block, count_field, is_void(block)));
    check("post_slot", tags[slot_of(block)] == 8'(block >> 4) && !voids[slot_of(block)], $sformatf(
          "slot of block %0d has tag %02h void %0d",
          block,
          tags[slot_of(
              block
          )],
          voids[slot_of(
              block
          )]
          ));
    next_post = block + 1;
    posts_since_prune++;
    if (posts_since_prune >= 64) begin
      prune(BlockSamples * (block - 24));
      posts_since_prune = 0;
    end
    return 1'b1;
  endfunction

  function void no_post();
    if (span_last_cycle) begin
      fail("a span was not followed by its block");
    end
    span_last_cycle = 1'b0;
  endfunction

  function void prune(longint below);
    longint position;
    if (sample_at.first(position) == 0) begin
      return;
    end
    while (position < below) begin
      sample_at.delete(position);
      maybe_at.delete(position);
      if (sample_at.first(position) == 0) begin
        return;
      end
    end
  endfunction

  // Ring contents of a posted block
  function void check_raw(longint block, int word, logic [63:0] data);
    longint position;
    for (int lane = 0; lane < 8; lane++) begin
      position = BlockSamples * block + longint'(8 * word) + longint'(lane);
      if (!sample_at.exists(position)) begin
        fail($sformatf("block %0d posted but sample %0d is missing", block, position));
        return;
      end
      check("ring_raw", data[8*lane+:8] == sample_at[position], $sformatf(
            "raw sample %0d is %02h, expected %02h", position, data[8*lane+:8], sample_at[position]
            ));
      if (position == 0) begin
        check("first_after_core_reset", 1'b1, "");
      end
    end
  endfunction

  function void check_dec(longint block, int word, logic [95:0] data);
    longint group;
    for (int lane = 0; lane < 8; lane++) begin
      group = BlockSamples / 4 * block + longint'(8 * word) + longint'(lane);
      if (!group_clean(group)) begin
        fail($sformatf("block %0d posted but group %0d is not whole", block, group));
        return;
      end
      check(
          "ring_dec", data[12*lane+:12] == group_sum(group), $sformatf(
          "decimated sample %0d is %03h, expected %03h", group, data[12*lane+:12], group_sum(group)
          ));
    end
  endfunction

  // Slot state and counter while nothing is in flight
  function void check_quiet(longint counter, longint fill, logic [RingBlocks-1:0][7:0] tags,
                            logic [RingBlocks-1:0] voids);
    longint current = counter >> 8;
    check("counter", counter == committed(), $sformatf(
          "counter %0d, expected %0d", counter, committed()));
    check("fill_block", fill == current, $sformatf("fill block %0d, counter %0d", fill, counter));
    check("events_done", expected.size() == 0, $sformatf(
          "%0d expected events not seen, first at %0d",
          expected.size(),
          expected.size() != 0 ? expected[0].index : -1
          ));
    for (longint block = current - RingBlocks + 1; block <= current; block++) begin
      if (block < 0) continue;
      if (block == current && counter % BlockSamples == 0 && !is_void(block)) continue;
      check("slot", tags[slot_of(block)] == 8'(block >> 4) && voids[slot_of(block)] == is_void(block
            ), $sformatf(
            "slot of block %0d has tag %02h void %0d, expected void %0d",
            block,
            tags[slot_of(
                block
            )],
            voids[slot_of(
                block
            )],
            is_void(
                block
            )
            ));
    end
    // Every finished block is posted except a trailing void span
    check("posts_done", next_post <= current && (next_post == current || void_covers(
          next_post, current - 1)), $sformatf(
          "posted up to %0d, counter in block %0d", next_post, current));
  endfunction

endclass
