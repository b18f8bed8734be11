// Core side of the sample ingest. We take a FIFO entry at most once every four
// cycles, which is ample at 14 cycles per sample, so every entry walks the
// same four stages without hazards: add its gap to the counter, count the
// blocks the gap crosses, mark them void, then write the sample and post the
// block it ends. A front-end restart enters the same stages as an empty gap.

`include "sx_assert.svh"

module sx_ingest_core
  import sx_pkg::*;
#(
    localparam int unsigned EntryW = 1 + GapCountW + 2 * RawSampleW
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // FIFO read side
    input  logic                                          fifo_live_i,
    input  logic                                          fifo_valid_i,
    output logic                                          fifo_ready_o,
    input  logic          [    EntryW-1:0]                fifo_data_i,
    // Ring writes
    output logic                                          raw_wr_en_o,
    output logic          [  RawAddrW-1:0]                raw_wr_addr_o,
    output logic          [  RawWordW-1:0]                raw_wr_data_o,
    output logic                                          dec_wr_en_o,
    output logic          [  DecAddrW-1:0]                dec_wr_addr_o,
    output logic          [  DecWordW-1:0]                dec_wr_data_o,
    // Ring slots and time base
    output logic          [RingBlocks-1:0][BlockTagW-1:0] blk_tag_o,
    output logic          [RingBlocks-1:0]                blk_void_o,
    output block_t                                        fill_block_o,
    output sample_index_t                                 count_o,
    // Posts, events and snapshot tap
    output logic                                          post_valid_o,
    output post_t                                         post_o,
    output logic                                          evt_valid_o,
    output ingest_event_t                                 evt_o,
    output logic                                          snap_valid_o,
    output snap_tap_t                                     snap_o,
    output logic                                          snap_cut_o
);

  localparam int unsigned IssueCycles = 4;
  localparam int unsigned CooldownW = $clog2(IssueCycles);
  localparam int unsigned SettleStages = 3;
  localparam int unsigned SlotW = $clog2(RingBlocks);
  localparam int unsigned LaneW = $clog2(LanesPerWord);
  localparam int unsigned OffsetW = $clog2(BlockSamples);
  localparam int unsigned DecShift = 2;
  localparam int unsigned DecLaneLsb = DecShift;
  localparam int unsigned DecWordLsb = DecShift + LaneW;
  localparam int unsigned TagLsb = OffsetW + SlotW;
  localparam int unsigned LastLane = LanesPerWord - 1;
  localparam logic [OffsetW-1:0] LastOffset = '1;
  localparam logic [CooldownW-1:0] CooldownStart = CooldownW'(IssueCycles - 1);
  localparam block_t EverySlot = block_t'(RingBlocks - 1);

  typedef struct packed {
    logic      valid;
    logic      restart;
    fe_entry_t entry;
  } settle_t;

  // Stage 1: counter at the entry and position of its sample
  typedef struct packed {
    logic                 valid;
    logic                 restart;
    logic                 gap;
    logic                 time_break;
    logic [GapCountW-1:0] missing;
    raw_sample_t sample;
    sample_index_t        start;
    sample_index_t        index;
  } sum_stage_t;

  // Stage 2: block ends the gap moves past, and the tags of the block where
  // it ends and of the one before
  typedef struct packed {
    logic                 valid;
    logic                 restart;
    logic                 gap;
    logic                 time_break;
    logic [GapCountW-1:0] missing;
    raw_sample_t sample;
    sample_index_t        start;
    sample_index_t        index;
    block_t               crossed;
    logic [BlockTagW-1:0] end_tag;
    logic [BlockTagW-1:0] prev_tag;
  } cross_stage_t;

  // Stage 4 input: one sample at its counter position
  typedef struct packed {
    logic                valid;
    raw_sample_t sample;
    sample_index_t       index;
  } write_stage_t;

  sample_index_t count_q;
  sample_index_t count_d;
  logic [RingBlocks-1:0][BlockTagW-1:0] tag_q;
  logic [RingBlocks-1:0][BlockTagW-1:0] tag_d;
  logic [RingBlocks-1:0] void_q;
  logic [RingBlocks-1:0] void_d;
  logic keep_void_q;
  logic keep_void_d;
  logic span_valid_q;
  logic span_valid_d;
  block_t span_first_q;
  block_t span_first_d;
  block_t span_count_q;
  block_t span_count_d;

  // Entry pacing
  logic [CooldownW-1:0] cooldown_q;
  logic fifo_live_q;
  logic restart_pending_q;
  logic restart_seen;
  logic take_entry;
  logic take_restart;

  assign fifo_ready_o = cooldown_q == '0 && !restart_pending_q && fifo_live_i;
  assign take_entry   = fifo_ready_o && fifo_valid_i;
  assign take_restart = cooldown_q == '0 && restart_pending_q;
  assign restart_seen = fifo_live_q && !fifo_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cooldown_q <= '0;
      fifo_live_q <= 1'b0;
      restart_pending_q <= 1'b0;
    end else begin
      if (take_entry || take_restart) begin
        cooldown_q <= CooldownStart;
      end else if (cooldown_q != '0) begin
        cooldown_q <= cooldown_q - 1'b1;
      end
      fifo_live_q <= fifo_live_i;
      restart_pending_q <= restart_seen || (restart_pending_q && !take_restart);
    end
  end

  // Settling stages
  // The FIFO read side is reset asynchronously by a front-end reset, so an
  // entry taken in the cycle it asserts can be corrupt. We hold each entry
  // until the synchronized reset state has caught up and drop it if the read
  // side went down meanwhile. Entries lost this way were flushed anyway.
  settle_t [SettleStages-1:0] settle_q;
  settle_t [SettleStages-1:0] settle_d;
  logic commit;

  always_comb begin
    settle_d[0].valid   = take_entry || take_restart;
    settle_d[0].restart = take_restart;
    settle_d[0].entry   = take_restart ? '0 : fe_entry_t'(fifo_data_i);
    for (int stage = 1; stage < SettleStages; stage++) begin
      settle_d[stage] = settle_q[stage-1];
      settle_d[stage].valid = settle_q[stage-1].valid && (settle_q[stage-1].restart || fifo_live_i);
    end
  end

  assign commit = settle_q[SettleStages-1].valid &&
      (settle_q[SettleStages-1].restart || fifo_live_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= settle_d;
    end
  end

  // Stage 1, counter sum
  sum_stage_t sum_q;
  sum_stage_t sum_d;
  fe_entry_t  commit_entry;

  assign commit_entry = settle_q[SettleStages-1].entry;

  always_comb begin
    sum_d.valid = commit;
    sum_d.restart = settle_q[SettleStages-1].restart;
    sum_d.gap = settle_q[SettleStages-1].restart || commit_entry.time_break ||
        commit_entry.missing != '0;
    sum_d.time_break = commit_entry.time_break;
    sum_d.missing = commit_entry.missing;
    sum_d.sample = commit_entry.sample;
    sum_d.start = count_q;
    sum_d.index = count_q + SampleCountW'(commit_entry.missing);
  end

  // Stage 2, blocks crossed
  cross_stage_t cross_q;
  cross_stage_t cross_d;
  block_t start_block;
  block_t end_block;

  assign start_block = sum_q.start[SampleCountW-1:OffsetW];
  assign end_block   = sum_q.index[SampleCountW-1:OffsetW];

  always_comb begin
    cross_d.valid = sum_q.valid;
    cross_d.restart = sum_q.restart;
    cross_d.gap = sum_q.gap;
    cross_d.time_break = sum_q.time_break;
    cross_d.missing = sum_q.missing;
    cross_d.sample = sum_q.sample;
    cross_d.start = sum_q.start;
    cross_d.index = sum_q.index;
    cross_d.crossed = end_block - start_block;
    cross_d.end_tag = end_block[SlotW+:BlockTagW];
    cross_d.prev_tag = end_block[SlotW+:BlockTagW] - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      cross_q <= '0;
    end else begin
      sum_q   <= sum_d;
      cross_q <= cross_d;
    end
  end

  // Stage 3, void marks
  // Every block from the one at the gap start to the one holding the next
  // sample is void. Each slot takes the tag of the last of those blocks that
  // lands on it.
  logic mark;
  logic [SlotW-1:0] mark_start_slot;
  logic [SlotW-1:0] mark_end_slot;
  logic mark_every_slot;
  logic [RingBlocks-1:0] touched;
  block_t mark_start_block;

  assign mark = cross_q.valid && cross_q.gap;
  assign mark_start_block = cross_q.start[SampleCountW-1:OffsetW];
  assign mark_start_slot = mark_start_block[SlotW-1:0];
  assign mark_end_slot = cross_q.index[OffsetW+:SlotW];
  assign mark_every_slot = cross_q.crossed >= EverySlot;

  always_comb begin
    for (int slot = 0; slot < RingBlocks; slot++) begin
      touched[slot] = mark_every_slot ||
          (SlotW'(slot) - mark_start_slot) <= cross_q.crossed[SlotW-1:0];
    end
  end

  // Stage 4, sample write
  write_stage_t write_q;
  write_stage_t write_d;

  assign write_d.valid  = cross_q.valid && !cross_q.restart;
  assign write_d.sample = cross_q.sample;
  assign write_d.index  = cross_q.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_d;
    end
  end

  logic [LaneW-1:0] lane;
  logic [SlotW-1:0] write_slot;
  block_t write_block;
  logic block_start;
  logic block_end;
  logic end_void;

  assign lane = write_q.index[LaneW-1:0];
  assign write_block = write_q.index[SampleCountW-1:OffsetW];
  assign write_slot = write_block[SlotW-1:0];
  assign block_start = write_q.valid && write_q.index[OffsetW-1:0] == '0;
  assign block_end = write_q.valid && write_q.index[OffsetW-1:0] == LastOffset;
  assign end_void = void_q[write_slot];

  // Raw word assembly
  raw_sample_t [LastLane-1:0] raw_lane_q;
  raw_sample_t [LanesPerWord-1:0] raw_word;

  always_ff @(posedge clk_i) begin
    if (write_q.valid && lane != LaneW'(LastLane)) begin
      raw_lane_q[lane] <= write_q.sample;
    end
  end

  assign raw_word = {write_q.sample, raw_lane_q};
  assign raw_wr_en_o = write_q.valid && lane == LaneW'(LastLane);
  assign raw_wr_addr_o = write_q.index[LaneW+:RawAddrW];
  assign raw_wr_data_o = raw_word;

  // Decimation by four
  // A group cut by a gap keeps whatever it had summed, which only ever lands
  // in a void block.
  logic [DecShift-1:0] group_pos;
  logic [LaneW-1:0] dec_lane;
  dec_sample_t dec_sum_q;
  dec_sample_t dec_base;
  dec_sample_t dec_value;
  dec_sample_t [LastLane-1:0] dec_lane_q;
  dec_sample_t [LanesPerWord-1:0] dec_word;
  logic group_done;

  assign group_pos = write_q.index[DecShift-1:0];
  assign dec_lane = write_q.index[DecLaneLsb+:LaneW];
  assign group_done = write_q.valid && group_pos == '1;
  assign dec_base = group_pos == '0 ? '0 : dec_sum_q;
  assign dec_value.i = dec_base.i +
      {{(DecSampleW - RawSampleW) {write_q.sample.i[RawSampleW-1]}}, write_q.sample.i};
  assign dec_value.q = dec_base.q +
      {{(DecSampleW - RawSampleW) {write_q.sample.q[RawSampleW-1]}}, write_q.sample.q};

  // The running sum is reset, because a netlist started from X would
  // otherwise carry the unknown through the group-position mask.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_sum_q <= '0;
    end else if (write_q.valid) begin
      dec_sum_q <= dec_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_done && dec_lane != LaneW'(LastLane)) begin
      dec_lane_q[dec_lane] <= dec_value;
    end
  end

  assign dec_word = {dec_value, dec_lane_q};
  assign dec_wr_en_o = group_done && dec_lane == LaneW'(LastLane);
  assign dec_wr_addr_o = write_q.index[DecWordLsb+:DecAddrW];
  assign dec_wr_data_o = dec_word;

  // Slot state, pending span and counter
  always_comb begin
    count_d = count_q;
    tag_d = tag_q;
    void_d = void_q;
    keep_void_d = keep_void_q;
    span_valid_d = span_valid_q;
    span_first_d = span_first_q;
    span_count_d = span_count_q;

    if (mark) begin
      for (int slot = 0; slot < RingBlocks; slot++) begin
        if (touched[slot]) begin
          tag_d[slot]  = SlotW'(slot) <= mark_end_slot ? cross_q.end_tag : cross_q.prev_tag;
          void_d[slot] = 1'b1;
        end
      end
      keep_void_d = 1'b1;
      if (cross_q.crossed != '0) begin
        span_valid_d = 1'b1;
        span_first_d = span_valid_q ? span_first_q : mark_start_block;
        span_count_d = (span_valid_q ? span_count_q : '0) + cross_q.crossed;
      end
    end

    if (write_q.valid) begin
      count_d = write_q.index + 1'b1;
      keep_void_d = 1'b0;
    end

    // A block whose first sample follows a gap straight away is already void
    if (block_start) begin
      tag_d[write_slot]  = write_q.index[TagLsb+:BlockTagW];
      void_d[write_slot] = keep_void_q;
    end

    if (block_end) begin
      if (end_void) begin
        span_valid_d = 1'b1;
        span_first_d = span_valid_q ? span_first_q : write_block;
        span_count_d = (span_valid_q ? span_count_q : '0) + 1'b1;
      end else begin
        span_valid_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tag_q <= '0;
      void_q <= '0;
      keep_void_q <= 1'b0;
      span_valid_q <= 1'b0;
      span_first_q <= '0;
      span_count_q <= '0;
    end else begin
      count_q <= count_d;
      tag_q <= tag_d;
      void_q <= void_d;
      keep_void_q <= keep_void_d;
      span_valid_q <= span_valid_d;
      span_first_q <= span_first_d;
      span_count_q <= span_count_d;
    end
  end

  // Posts
  // A block that is not void flushes the pending span first and follows it
  // in the next cycle.
  logic   post_valid_q;
  logic   post_valid_d;
  post_t  post_q;
  post_t  post_d;
  logic   self_pending_q;
  logic   self_pending_d;
  block_t self_block_q;
  block_t self_block_d;

  always_comb begin
    post_valid_d = 1'b0;
    post_d = post_q;
    self_pending_d = 1'b0;
    self_block_d = self_block_q;

    if (self_pending_q) begin
      post_valid_d = 1'b1;
      post_d.block = self_block_q;
      post_d.count = block_t'(1);
      post_d.span  = 1'b0;
    end

    if (block_end && !end_void) begin
      post_valid_d = 1'b1;
      if (span_valid_q) begin
        post_d.block = span_first_q;
        post_d.count = span_count_q;
        post_d.span = 1'b1;
        self_pending_d = 1'b1;
        self_block_d = write_block;
      end else begin
        post_d.block = write_block;
        post_d.count = block_t'(1);
        post_d.span  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= 1'b0;
      post_q <= '0;
      self_pending_q <= 1'b0;
      self_block_q <= '0;
    end else begin
      post_valid_q <= post_valid_d;
      post_q <= post_d;
      self_pending_q <= self_pending_d;
      self_block_q <= self_block_d;
    end
  end

  // Events and snapshot tap
  logic evt_valid_q;
  ingest_event_t evt_q;
  logic snap_cut_q;
  logic snap_valid_q;
  snap_tap_t snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
      snap_cut_q <= 1'b0;
      snap_valid_q <= 1'b0;
      snap_q <= '0;
    end else begin
      evt_valid_q <= mark;
      snap_cut_q  <= mark;
      if (mark) begin
        if (cross_q.restart) begin
          evt_q.kind <= EvtFeRestart;
        end else if (cross_q.time_break) begin
          evt_q.kind <= EvtBreak;
        end else begin
          evt_q.kind <= EvtGap;
        end
        evt_q.index <= cross_q.start;
        evt_q.count <= 32'(cross_q.missing);
      end

      snap_valid_q <= group_done;
      if (group_done) begin
        snap_q.sample <= dec_value;
        snap_q.index  <= {write_q.index[SampleCountW-1:DecShift], DecShift'(0)};
      end
    end
  end

  // Outputs
  assign blk_tag_o = tag_q;
  assign blk_void_o = void_q;
  assign fill_block_o = count_q[SampleCountW-1:OffsetW];
  assign count_o = count_q;
  assign post_valid_o = post_valid_q;
  assign post_o = post_q;
  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;
  assign snap_valid_o = snap_valid_q;
  assign snap_o = snap_q;
  assign snap_cut_o = snap_cut_q;

  // Invariants
  localparam sample_index_t MaxStep = SampleCountW'(1) << GapCountW;

`ifdef SX_ASSERTIONS_ON
  block_t next_post_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_post_q <= '0;
    end else if (post_valid_q) begin
      next_post_q <= post_q.block + post_q.count;
    end
  end

  `SX_ASSERT(PostsInBlockOrder, post_valid_o |-> post_o.block == next_post_q)
`endif

  `SX_ASSERT(FifoPopOnlyWhenLive, fifo_ready_o |-> fifo_live_i && cooldown_q == '0)
  `SX_ASSERT(EntriesSpaced, commit |-> !sum_q.valid && !cross_q.valid && !write_q.valid)
  `SX_ASSERT(RestartIsEmptyGap, sum_q.valid && sum_q.restart |-> sum_q.index == sum_q.start)
  `SX_ASSERT(CounterForward, !$stable(count_q) |-> count_q - $past(count_q) <= MaxStep)
  `SX_ASSERT(SampleAtCounter, write_q.valid |-> write_q.index - count_q < MaxStep)
  `SX_ASSERT(MarkApartFromWrite, !(mark && write_q.valid))
  `SX_ASSERT(
      SpanExtendsInOrder,
      mark && span_valid_q && cross_q.crossed != '0 |-> span_first_q + span_count_q == mark_start_block)
  `SX_ASSERT(SpanEndsInOrder,
             block_end && end_void && span_valid_q |-> span_first_q + span_count_q == write_block)
  `SX_ASSERT(OnePostPerCycle, !(self_pending_q && block_end && !end_void))
  `SX_ASSERT(PostShape,
             post_valid_o |-> post_o.count != '0 && (post_o.span || post_o.count == block_t'(1)))
  `SX_ASSERT(SpanThenBlock, post_valid_o && post_o.span |=> post_valid_o && !post_o.span)
  `SX_ASSERT(BlockStartTagged, block_start |=> blk_tag_o[$past(write_slot)] == $past
                               (write_q.index[TagLsb+:BlockTagW]))
  `SX_ASSERT(TapAligned, snap_valid_o |-> snap_o.index[DecShift-1:0] == '0)
  `SX_ASSERT_KNOWN(ReadyKnown, fifo_ready_o)
  `SX_ASSERT_KNOWN(PostValidKnown, post_valid_o)
  `SX_ASSERT_KNOWN(EventValidKnown, evt_valid_o)
  `SX_ASSERT_KNOWN(TapValidKnown, snap_valid_o)

endmodule
