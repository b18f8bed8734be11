// Measurement ticks of the two clients. Each client steps through its tick
// sequence, skips ticks whose block has been posted, and issues the next one
// with a wait mask of its enabled channels. The first visit of a masked
// channel that reaches the tick's block carries the tick, and the engine's
// latch goes into the tick store. Once the whole mask has latched, the batch
// is offered to the port and the next tick waits for its done pulse.

`include "sx_assert.svh"

module sx_sched_tick
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic        [        ChanW:0]                  chan_split_i,
    // block posts
    input  logic                                           post_valid_i,
    input  post_t                                          post_i,
    // channel state
    input  logic        [NumChannels-1:0]                  enabled_i,
    input  gen_t        [NumChannels-1:0]                  gen_i,
    // visit evaluation
    input  logic                                           commit_i,
    input  chan_t                                          commit_chan_i,
    input  block_t                                         commit_block_i,
    input  logic                                           load_i,
    input  logic                                           load_decim_i,
    input  logic                                           load_short_i,
    input  block_t                                         load_next_block_i,
    output logic                                           eval_o,
    output logic                                           busy_o,
    output logic                                           done_o,
    output logic                                           tick_o,
    output logic        [TickOffsetW-1:0]                  tick_offset_o,
    // engine latch
    input  logic                                           tick_valid_i,
    input  tick_latch_t                                    tick_i,
    // port
    input  tick_cfg_t   [ NumClients-1:0]                  tick_cfg_i,
    output logic        [ NumClients-1:0]                  tick_batch_valid_o,
    output tick_batch_t [ NumClients-1:0]                  tick_batch_o,
    output logic        [ NumClients-1:0][NumChannels-1:0] tick_batch_mask_o,
    input  logic        [ NumClients-1:0]                  tick_batch_done_i,
    input  logic                                           tick_rd_en_i,
    input  chan_t                                          tick_rd_chan_i,
    output tick_entry_t                                    tick_rd_data_o
);

  typedef logic [NumChannels-1:0] chan_mask_t;
  typedef logic [TickTagW-1:0] tag_t;

  // Client state
  tick_state_e [NumClients-1:0] state_q;
  tick_state_e [NumClients-1:0] state_d;
  logic [NumClients-1:0] enable_q;
  logic [NumClients-1:0] restart_q;
  sample_index_t [NumClients-1:0] index_q;
  sample_index_t [NumClients-1:0] index_next_q;
  logic [NumClients-1:0][31:0] period_q;
  logic [NumClients-1:0] primed_q;
  logic [NumClients-1:0][31:0] number_q;
  tag_t [NumClients-1:0] tag_q;
  logic [NumClients-1:0] settle_q;
  logic [NumClients-1:0] all_latched_q;
  chan_mask_t [NumClients-1:0] mask_q;
  chan_mask_t [NumClients-1:0] owned;
  logic [NumClients-1:0] waiting;
  logic [NumClients-1:0] issue;
  logic [NumClients-1:0] ahead;
  logic [NumClients-1:0] at_block;
  logic [NumClients-1:0] watched_q;
  logic [NumClients-1:0] skip;
  logic post_valid_q;
  post_t post_q;
  block_t next_post_q;

  // Channel flags
  chan_mask_t carried_q;
  chan_mask_t latched_q;
  chan_mask_t late_q;
  chan_mask_t issue_clear;

  // Evaluation stages
  chan_t ev_chan_q;
  logic ev_client_q;
  logic ev_armed_q;
  tag_t ev_tag_q;
  block_t ev_block_q;
  block_t ev_tick_block_q;
  logic [7:0] ev_tick_low_q;
  block_t ev_diff_q;
  logic ev_due_q;
  logic ev_in_group_q;
  logic ev_same_q;
  logic ev1_q;
  logic ev2_q;
  block_t ev_next_q;
  logic ev_decim_q;
  logic ev_short_q;
  block_t ev_behind_q;
  block_t ev_before_q;
  logic commit_client;
  block_t [NumClients-1:0] commit_diff;
  logic short_start;
  logic in_range;
  logic [1:0] first_low;
  logic still_armed;
  logic tick_q;
  logic [TickOffsetW-1:0] tick_offset_q;

  // Store write
  logic latch_valid_q;
  tick_latch_t latch_q;
  logic store_wr;
  tick_entry_t store_entry;
  logic [$bits(tick_entry_t)-1:0] store_rd_data;

  // Channel owners
  for (genvar c = 0; c < NumChannels; c++) begin : gen_owned
    assign owned[1][c] = {1'b0, chan_t'(c)} >= chan_split_i;
    assign owned[0][c] = !owned[1][c];
  end

  // Last posted block
  // The post is registered before its add because it arrives late from the
  // ingest. Issue and skip wait out the cycle in which next_post_q is stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= 1'b0;
      post_q       <= '0;
      next_post_q  <= '0;
    end else begin
      post_valid_q <= post_valid_i;
      if (post_valid_i) begin
        post_q <= post_i;
      end
      if (post_valid_q) begin
        next_post_q <= post_q.span ? post_q.block + post_q.count : post_q.block + 1'b1;
      end
    end
  end

  // Issue and skip
  for (genvar k = 0; k < NumClients; k++) begin : gen_client
    block_t distance;

    assign distance = index_q[k][SampleCountW-1-:BlockW] - next_post_q;
    assign ahead[k] = !distance[BlockW-1];
    assign at_block[k] = index_q[k][SampleCountW-1-:BlockW] == next_post_q;
    assign waiting[k] = state_q[k] == TickWait;

    // We issue as late as we safely can, when the tick's block is the next to
    // be posted, so channels enabled up to then are in the mask. A span that
    // jumps over the block while we wait still issues, and its channels latch
    // as late.
    assign issue[k] = state_q[k] == TickSeek && primed_q[k] && !post_valid_q &&
        (at_block[k] || (!ahead[k] && watched_q[k]));
    assign skip[k] = state_q[k] == TickSeek && primed_q[k] && !post_valid_q && !ahead[k] &&
        !watched_q[k];

    assign tick_batch_valid_o[k] = state_q[k] == TickBatch;
    assign tick_batch_o[k].index = index_q[k];
    assign tick_batch_o[k].number = number_q[k];
    assign tick_batch_mask_o[k] = mask_q[k];
  end

  always_comb begin
    for (int k = 0; k < NumClients; k++) begin
      state_d[k] = state_q[k];
      unique case (state_q[k])
        TickIdle: begin
          if (tick_cfg_i[k].enable) begin
            state_d[k] = TickSeek;
          end
        end
        TickSeek: begin
          if (!tick_cfg_i[k].enable) begin
            state_d[k] = TickIdle;
          end else if (issue[k]) begin
            state_d[k] = TickWait;
          end
        end
        // A mask that empties early still waits for the tick's block, so an
        // idle client gets its batches at tick time and not back to back
        TickWait: begin
          if (settle_q[k] && all_latched_q[k] && !ahead[k]) begin
            state_d[k] = TickBatch;
          end else if (!tick_cfg_i[k].enable) begin
            state_d[k] = TickIdle;
          end
        end
        TickBatch: begin
          if (tick_batch_done_i[k]) begin
            state_d[k] = tick_cfg_i[k].enable ? TickSeek : TickIdle;
          end
        end
        default: state_d[k] = TickIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NumClients{TickIdle}};
      watched_q     <= '0;
      enable_q      <= '0;
      restart_q     <= '0;
      index_q       <= '0;
      index_next_q  <= '0;
      period_q      <= '0;
      primed_q      <= '0;
      number_q      <= '0;
      tag_q         <= '0;
      settle_q      <= '0;
      all_latched_q <= '0;
      mask_q        <= '0;
    end else begin
      for (int k = 0; k < NumClients; k++) begin
        state_q[k] <= state_d[k];
        // Seen ahead of its block on a fresh post count, and kept through
        // the stale cycles of later posts until the tick is issued or skipped
        watched_q[k]     <= state_q[k] == TickSeek && primed_q[k] && !issue[k] && !skip[k] &&
            (watched_q[k] || (!post_valid_q && ahead[k] && !at_block[k]));
        enable_q[k] <= tick_cfg_i[k].enable;
        settle_q[k] <= waiting[k];
        all_latched_q[k] <= (mask_q[k] & ~latched_q) == '0;
        period_q[k] <= tick_cfg_i[k].period;

        // A rising enable restarts at k = 0, even behind a batch
        if (tick_cfg_i[k].enable && !enable_q[k]) begin
          restart_q[k] <= 1'b1;
        end

        // The first Seek cycle only forms T + period, from registered
        // configuration, so no add follows the port's inputs
        if (state_q[k] == TickIdle ||
            (state_q[k] == TickBatch && tick_batch_done_i[k] && restart_q[k])) begin
          index_q[k]      <= tick_cfg_i[k].start;
          index_next_q[k] <= tick_cfg_i[k].start;
          number_q[k]     <= '0;
          primed_q[k]     <= 1'b0;
          if (state_d[k] == TickSeek) begin
            restart_q[k] <= 1'b0;
          end
        end else if (state_q[k] == TickSeek && !primed_q[k]) begin
          index_next_q[k] <= index_next_q[k] + SampleCountW'(period_q[k]);
          primed_q[k]     <= 1'b1;
        end else if (skip[k] || (state_q[k] == TickBatch && tick_batch_done_i[k])) begin
          index_q[k]      <= index_next_q[k];
          index_next_q[k] <= index_next_q[k] + SampleCountW'(period_q[k]);
          number_q[k]     <= number_q[k] + 1'b1;
        end

        if (issue[k]) begin
          tag_q[k]  <= tag_q[k] + 1'b1;
          mask_q[k] <= enabled_i & owned[k];
        end else if (waiting[k]) begin
          mask_q[k] <= mask_q[k] & enabled_i;
        end
      end
    end
  end

  // Commit snapshot
  // Both clients' distances are formed in parallel so that only the owner
  // compare sits in front of the select.
  assign commit_client = {1'b0, commit_chan_i} >= chan_split_i;

  for (genvar k = 0; k < NumClients; k++) begin : gen_diff
    assign commit_diff[k] = index_q[k][SampleCountW-1-:BlockW] - commit_block_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_chan_q       <= '0;
      ev_client_q     <= 1'b0;
      ev_armed_q      <= 1'b0;
      ev_tag_q        <= '0;
      ev_block_q      <= '0;
      ev_tick_block_q <= '0;
      ev_tick_low_q   <= '0;
      ev_diff_q       <= '0;
      ev_due_q        <= 1'b0;
      ev_in_group_q   <= 1'b0;
      ev_same_q       <= 1'b0;
    end else begin
      if (commit_i) begin
        ev_chan_q <= commit_chan_i;
        ev_client_q <= commit_client;
        ev_armed_q <= waiting[commit_client] && mask_q[commit_client][commit_chan_i] &&
            !carried_q[commit_chan_i];
        ev_tag_q <= tag_q[commit_client];
        ev_block_q <= commit_block_i;
        ev_tick_block_q <= index_q[commit_client][SampleCountW-1-:BlockW];
        ev_tick_low_q <= index_q[commit_client][7:0];
        ev_diff_q <= commit_diff[commit_client];
      end

      // The tick block relative to the round block: at or behind it, equal,
      // or within the three blocks before it
      ev_due_q      <= ev_armed_q && (ev_diff_q[BlockW-1] || ev_diff_q == '0);
      ev_same_q     <= ev_diff_q == '0;
      ev_in_group_q <= ev_diff_q == '0 || (ev_diff_q[BlockW-1:2] == '1 && ev_diff_q[1:0] != '0);
    end
  end

  assign eval_o = ev_due_q;

  // Next block of the channel against the round and the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev1_q       <= 1'b0;
      ev2_q       <= 1'b0;
      ev_next_q   <= '0;
      ev_decim_q  <= 1'b0;
      ev_short_q  <= 1'b0;
      ev_behind_q <= '0;
      ev_before_q <= '0;
    end else begin
      ev1_q <= load_i && ev_due_q;
      ev2_q <= ev1_q;
      if (load_i) begin
        ev_next_q  <= load_next_block_i;
        ev_decim_q <= load_decim_i;
        ev_short_q <= load_short_i;
      end
      if (ev1_q) begin
        ev_behind_q <= ev_block_q - ev_next_q;
        ev_before_q <= ev_tick_block_q - ev_next_q;
      end
    end
  end

  // A short visit starts at the channel's next block when that is one to
  // three blocks into the group, as the engine decides it
  assign short_start = ev_short_q && ev_decim_q && ev_behind_q[BlockW-1:2] == '0 &&
      ev_behind_q[1:0] != 2'd3;
  assign in_range = short_start ? !ev_before_q[BlockW-1] : ev_decim_q ? ev_in_group_q : ev_same_q;
  assign first_low = short_start ? ev_next_q[1:0] :
      ev_decim_q ? ev_block_q[1:0] - 2'd3 : ev_block_q[1:0];
  assign still_armed = waiting[ev_client_q] && ev_tag_q == tag_q[ev_client_q] &&
      mask_q[ev_client_q][ev_chan_q];

  // Visit tick fields
  // A channel that reaches a visit already past the tick (a span, a start
  // block after the tick) still carries it at offset 0, and its latch is
  // marked invalid here because the engine may see an ordinary visit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q        <= 1'b0;
      tick_offset_q <= '0;
    end else if (ev2_q) begin
      tick_q        <= still_armed;
      tick_offset_q <= in_range ? {ev_tick_block_q[1:0] - first_low, ev_tick_low_q} : '0;
    end else if (load_i && !ev_due_q) begin
      tick_q        <= 1'b0;
      tick_offset_q <= '0;
    end
  end

  assign busy_o = ev1_q || ev2_q;
  assign done_o = ev2_q;
  assign tick_o = tick_q;
  assign tick_offset_o = tick_offset_q;

  // Latch intake
  // The engine's latch is registered on entry, because its channel number
  // then selects from three masks and the generations before the store.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_valid_q <= 1'b0;
    end else begin
      latch_valid_q <= tick_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_valid_i) begin
      latch_q <= tick_i;
    end
  end

  assign store_wr = latch_valid_q && waiting[latch_q.client] &&
      mask_q[latch_q.client][latch_q.chan] && carried_q[latch_q.chan] && !latched_q[latch_q.chan];

  always_comb begin
    store_entry = '{
        gen: gen_i[latch_q.chan],
        invalid: latch_q.invalid || late_q[latch_q.chan],
        code_chip: latch_q.code_chip,
        code_frac: latch_q.code_frac,
        sec_index: latch_q.sec_index,
        epoch: latch_q.epoch,
        carr_phase: latch_q.carr_phase,
        carr_freq: latch_q.carr_freq
    };
  end

  assign issue_clear = (issue[0] ? owned[0] : '0) | (issue[1] ? owned[1] : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carried_q <= '0;
      latched_q <= '0;
      late_q    <= '0;
    end else begin
      carried_q <= carried_q & ~issue_clear;
      latched_q <= latched_q & ~issue_clear;
      late_q    <= late_q & ~issue_clear;
      if (ev2_q && still_armed) begin
        carried_q[ev_chan_q] <= 1'b1;
        late_q[ev_chan_q]    <= !in_range;
      end
      if (store_wr) begin
        latched_q[latch_q.chan] <= 1'b1;
      end
    end
  end

  // Tick latch store
  sx_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(tick_entry_t))
  ) u_store (
      .clk_i    (clk_i),
      .rd_en_i  (tick_rd_en_i),
      .rd_addr_i(tick_rd_chan_i),
      .rd_data_o(store_rd_data),
      .wr_en_i  (store_wr),
      .wr_addr_i(latch_q.chan),
      .wr_data_i(store_entry)
  );

  assign tick_rd_data_o = tick_entry_t'(store_rd_data);

  // Invariants
`ifdef SX_ASSERTIONS_ON
  chan_mask_t sent_q;

  // Tick visits since each client's last issue, kept apart from the flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q & ~issue_clear;
      if (ev2_q && still_armed) begin
        sent_q[ev_chan_q] <= 1'b1;
      end
    end
  end

  `SX_ASSERT(OneTickVisitPerTick, ev2_q && still_armed |-> !sent_q[ev_chan_q])
  `SX_ASSERT(LatchAfterTickVisit, store_wr |-> sent_q[latch_q.chan])
  `SX_ASSERT(EvaluationOnLoad, ev1_q |-> !load_i && !commit_i)
  `SX_ASSERT(NoCommitWhileBusy, busy_o |-> !commit_i)
  `SX_ASSERT(StoreReadNotWritten, tick_rd_en_i && store_wr |-> tick_rd_chan_i != latch_q.chan)
  `SX_ASSERT(TickOffsetInVisit, done_o && !ev_decim_q |=> tick_offset_q < 10'd256)
`endif

  for (genvar k = 0; k < NumClients; k++) begin : gen_client_checks
    `SX_ASSERT(BatchHeld,
               tick_batch_valid_o[k] && !tick_batch_done_i[k] |=> tick_batch_valid_o[k] && $stable(
                   tick_batch_o[k]
               ) && $stable(
                   tick_batch_mask_o[k]
               ))
    `SX_ASSERT(DoneWithBatch, tick_batch_done_i[k] |-> tick_batch_valid_o[k])
    `SX_ASSERT(BatchAfterLastLatch, tick_batch_valid_o[k] |-> (mask_q[k] & ~latched_q) == '0)
    `SX_ASSERT(MaskWithinOwner, (mask_q[k] & ~owned[k]) == '0)
    `SX_ASSERT(TickOnMultipleOfFour, waiting[k] |-> index_q[k][1:0] == '0)
    `SX_COVER(TickSkipped, skip[k])
    `SX_COVER(TickIssuedAfterSpan, issue[k] && !ahead[k])
    `SX_COVER(EmptyBatch, tick_batch_valid_o[k] && mask_q[k] == '0)
    `SX_COVER(DisableDuringWait, waiting[k] && (mask_q[k] & ~enabled_i) != '0)
  end

  `SX_COVER(TickVisitLate, ev2_q && still_armed && !in_range)
  `SX_COVER(TickVisitShort, ev2_q && still_armed && short_start)

  `SX_ASSERT(LatchedWereCarried, (latched_q & ~carried_q) == '0)
  `SX_ASSERT_KNOWN(BatchValidKnown, tick_batch_valid_o)
  `SX_ASSERT_KNOWN(StoreWriteKnown, store_wr)
  `SX_ASSERT_KNOWN(TickKnown, tick_o)

endmodule
