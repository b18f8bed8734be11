// Rounds and visit issue. Each posted block starts a round once the previous
// one has issued all its visits, and the round's members are fixed from the
// enable and phase masks when it starts. A two-stage priority encoder picks
// the lowest pending channel, which is issued only when its previous visit
// has written back, so the round keeps channel order and simply waits.

`include "sx_assert.svh"

module sx_sched_round
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic   [        ChanW:0]             chan_split_i,
    // block posts
    input  logic                                 post_valid_i,
    input  post_t                                post_i,
    output logic                                 lost_valid_o,
    output block_t                               lost_block_o,
    // channel masks from the command port
    input  logic   [NumChannels-1:0]             enabled_i,
    input  logic   [NumChannels-1:0]             decim_i,
    input  logic   [NumChannels-1:0][PhaseW-1:0] phase_i,
    input  gen_t   [NumChannels-1:0]             gen_i,
    input  logic                                 first_set_i,
    input  chan_t                                first_chan_i,
    input  logic   [ NumClients-1:0]             short_armed_i,
    input  chan_t  [ NumClients-1:0]             short_chan_i,
    output logic   [NumChannels-1:0]             in_engine_o,
    // round starts and short visit issue, for the rebalancers
    output logic                                 round_start_o,
    output logic   [     PhaseW-1:0]             round_phase_o,
    output logic                                 short_issue_o,
    output chan_t                                issue_chan_o,
    // context read
    output logic                                 ctx_read_o,
    output chan_t                                ctx_chan_o,
    input  logic                                 ctx_fire_i,
    input  cfg_t                                 cfg_i,
    input  ctl_t                                 ctl_i,
    input  nco_t                                 nco_i,
    // engine writeback
    input  logic                                 nco_wr_valid_i,
    input  chan_t                                nco_wr_chan_i,
    // visits
    output logic                                 visit_valid_o,
    input  logic                                 visit_ready_i,
    output visit_t                               visit_o,
    // tick evaluation
    output logic                                 commit_o,
    output block_t                               round_block_o,
    output logic                                 load_o,
    output logic                                 load_decim_o,
    output logic                                 load_short_o,
    output block_t                               load_next_block_o,
    input  logic                                 tick_eval_i,
    input  logic                                 tick_busy_i,
    input  logic                                 tick_done_i,
    input  logic                                 tick_i,
    input  logic   [TickOffsetW-1:0]             tick_offset_i
);

  localparam int unsigned PostDepth = 4;

  typedef logic [NumChannels-1:0] chan_mask_t;

  // Post queue
  logic post_ready;
  logic head_valid;
  post_t head;
  logic head_pop;
  logic [$clog2(PostDepth+1)-1:0] post_count;
  logic unused_head;
  logic lost_valid_q;
  block_t lost_block_q;

  // Round state
  chan_mask_t pending_q;
  chan_mask_t pending_d;
  chan_mask_t live;
  chan_mask_t eligible;
  block_t round_block_q;
  logic round_start;
  logic [1:0] settle_q;

  // Encoder stages
  logic [NumGroups-1:0] group_any_q;
  logic [NumGroups-1:0][MemberW-1:0] group_low_q;
  chan_t cand_q;
  logic cand_valid_q;
  logic [GroupIndexW-1:0] first_group;

  // Issue
  chan_mask_t in_engine_q;
  chan_mask_t first_q;
  logic commit;
  logic read_q;
  logic load_q;
  chan_t read_chan_q;
  gen_t read_gen_q;
  logic read_init_q;
  logic read_short_q;
  logic short_issue;
  block_t read_block_q;
  logic read_client_q;
  logic visit_valid_q;
  cfg_t visit_cfg_q;
  ctl_t visit_ctl_q;

  sx_fifo #(
      .Width($bits(post_t)),
      .Depth(PostDepth)
  ) u_posts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (post_valid_i),
      .in_ready_o (post_ready),
      .in_data_i  (post_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (post_count)
  );

  assign unused_head = ^{head.count, post_count};

  // Lost posts
  // The ingest cannot be stalled, so a block post that finds the queue full
  // is dropped and its block reported. A lost span needs no report, because
  // the ingest has reported its gap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= 1'b0;
      lost_block_q <= '0;
    end else begin
      lost_valid_q <= post_valid_i && !post_ready && !post_i.span;
      if (post_valid_i && !post_ready) begin
        lost_block_q <= post_i.block;
      end
    end
  end

  assign lost_valid_o = lost_valid_q;
  assign lost_block_o = lost_block_q;

  // Round start
  assign live = pending_q & enabled_i;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_eligible
    assign eligible[c] = enabled_i[c] && (!decim_i[c] || phase_i[c] == head.block[PhaseW-1:0]);
  end

  assign round_start = head_valid && !head.span && live == '0;
  assign head_pop = head_valid && (head.span || round_start);

  always_comb begin
    pending_d = live;
    if (round_start) begin
      pending_d = eligible;
    end else if (commit) begin
      pending_d[cand_q] = 1'b0;
    end
  end

  // Encoder
  // The candidate is two cycles older than the masks. Inside a round the
  // pending set only shrinks, so a candidate that is still pending is still
  // the lowest one. After a round start we wait out the two stale cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q  <= '0;
      group_low_q  <= '0;
      cand_q       <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        group_any_q[g] <= |live[g*GroupW+:GroupW];
        group_low_q[g] <= lowest_member(live[g*GroupW+:GroupW]);
      end
      cand_q       <= {first_group, group_low_q[first_group]};
      cand_valid_q <= |group_any_q;
    end
  end

  assign first_group = lowest_group(group_any_q);

  // Commit
  assign commit = cand_valid_q && live[cand_q] && !in_engine_q[cand_q] && settle_q == '0 &&
      !read_q && !load_q && !visit_valid_q && !tick_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      round_block_q <= '0;
      settle_q      <= '0;
    end else begin
      pending_q <= pending_d;
      settle_q  <= {settle_q[0], round_start};
      if (round_start) begin
        round_block_q <= head.block;
      end
    end
  end

  // Short visit of a moved channel, its first in the new phase
  always_comb begin
    short_issue = 1'b0;
    for (int k = 0; k < NumClients; k++) begin
      if (commit && short_armed_i[k] && short_chan_i[k] == cand_q &&
          round_block_q[PhaseW-1:0] == phase_i[cand_q]) begin
        short_issue = 1'b1;
      end
    end
  end

  // Channel flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_engine_q <= '0;
      first_q     <= '0;
    end else begin
      if (commit) begin
        in_engine_q[cand_q] <= 1'b1;
        first_q[cand_q]     <= 1'b0;
      end
      if (nco_wr_valid_i) begin
        in_engine_q[nco_wr_chan_i] <= 1'b0;
      end
      if (first_set_i) begin
        first_q[first_chan_i] <= 1'b1;
      end
    end
  end

  // Context read and visit slot
  // The NCO state goes out straight from the RAM, which reads only for a visit
  // and holds its data until the next visit read. The banks also serve the
  // command port, so their words are copied.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      load_q        <= 1'b0;
      read_chan_q   <= '0;
      read_gen_q    <= '0;
      read_init_q   <= 1'b0;
      read_short_q  <= 1'b0;
      read_block_q  <= '0;
      read_client_q <= 1'b0;
      visit_valid_q <= 1'b0;
      visit_cfg_q   <= '0;
      visit_ctl_q   <= '0;
    end else begin
      load_q <= read_q && ctx_fire_i;
      if (commit) begin
        read_q        <= 1'b1;
        read_chan_q   <= cand_q;
        read_gen_q    <= gen_i[cand_q];
        read_init_q   <= first_q[cand_q];
        read_short_q  <= short_issue;
        read_block_q  <= round_block_q;
        read_client_q <= {1'b0, cand_q} >= chan_split_i;
      end else if (ctx_fire_i) begin
        read_q <= 1'b0;
      end

      if (load_q) begin
        visit_cfg_q <= cfg_i;
        visit_ctl_q <= ctl_i;
      end

      // A tick candidate waits a few cycles for its tick evaluation
      if ((load_q && !tick_eval_i) || tick_done_i) begin
        visit_valid_q <= 1'b1;
      end else if (visit_ready_i) begin
        visit_valid_q <= 1'b0;
      end
    end
  end

  assign ctx_read_o = read_q;
  assign ctx_chan_o = read_chan_q;

  always_comb begin
    visit_o             = '0;
    visit_o.chan        = read_chan_q;
    visit_o.client      = read_client_q;
    visit_o.gen         = read_gen_q;
    visit_o.block       = read_block_q;
    visit_o.init        = read_init_q;
    visit_o.short_group = read_short_q;
    visit_o.tick        = tick_i;
    visit_o.tick_offset = tick_offset_i;
    visit_o.cfg         = visit_cfg_q;
    visit_o.ctl         = visit_ctl_q;
    visit_o.nco         = nco_i;
  end

  assign visit_valid_o     = visit_valid_q;
  assign in_engine_o       = in_engine_q;
  assign round_start_o     = round_start;
  assign round_phase_o     = head.block[PhaseW-1:0];
  assign short_issue_o     = short_issue;
  assign issue_chan_o      = cand_q;

  // Tick evaluation taps
  assign commit_o          = commit;
  assign round_block_o     = round_block_q;
  assign load_o            = load_q;
  assign load_decim_o      = cfg_i.decim;
  assign load_short_o      = read_short_q;
  assign load_next_block_o = read_init_q ? cfg_i.start_block : nco_i.next_block;

  // Invariants
`ifdef SX_ASSERTIONS_ON
  block_t next_post_q;
  block_t post_ahead;
  logic posted_q;
  logic [ChanW:0] round_visits_q;

  // Visits per round, which stay within the engine's block time while at most
  // 376 quarter units are admitted and every client's phases are within one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_visits_q <= '0;
    end else if (round_start) begin
      round_visits_q <= '0;
    end else if (commit) begin
      round_visits_q <= round_visits_q + 1'b1;
    end
  end

  `SX_ASSERT(RoundWithinBudget, round_visits_q <= (ChanW + 1)'(MaxRoundVisits))

  assign post_ahead = post_i.block - next_post_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_post_q <= '0;
      posted_q    <= 1'b0;
    end else if (post_valid_i) begin
      next_post_q <= post_i.span ? post_i.block + post_i.count : post_i.block + 1'b1;
      posted_q    <= 1'b1;
    end
  end

  `SX_ASSERT(PostTakenOrLost, post_valid_i && !post_i.span |=> lost_valid_o ^ $past(post_ready))
  `SX_ASSERT(LostOnlyBlockPost, lost_valid_o |-> $past(post_valid_i && !post_i.span))
  `SX_ASSERT(LostBlockNamed, lost_valid_o |-> lost_block_o == $past(post_i.block))
  `SX_ASSERT(PostBlocksIncrease, post_valid_i && posted_q |-> !post_ahead[BlockW-1])
  `SX_ASSERT(SpanNotEmpty, post_valid_i && post_i.span |-> post_i.count != '0)
`endif

  `SX_ASSERT(CommitLowest, commit |-> (live & ((chan_mask_t'(1) << cand_q) - 1'b1)) == '0)
  `SX_ASSERT(OneVisitPerChannel, commit |-> !in_engine_q[cand_q])
  `SX_ASSERT(CommitEnabled, commit |-> enabled_i[cand_q])
  `SX_ASSERT(WritebackInEngine, nco_wr_valid_i |-> in_engine_q[nco_wr_chan_i])
  `SX_ASSERT(VisitInEngine, visit_valid_o |-> in_engine_q[visit_o.chan])
  `SX_ASSERT(VisitHeld, visit_valid_o && !visit_ready_i |=> visit_valid_o && $stable(visit_o))
  `SX_ASSERT(FirstSetWhileIdle,
             first_set_i |-> !in_engine_q[first_chan_i] && !enabled_i[first_chan_i])
  `SX_ASSERT_KNOWN(VisitValidKnown, visit_valid_o)
  `SX_ASSERT_KNOWN(ReadKnown, ctx_read_o)
  `SX_ASSERT(TickDoneAfterLoad, tick_done_i |-> !load_q && !visit_valid_q)

endmodule
