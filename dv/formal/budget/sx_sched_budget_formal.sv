// Proof harness for admission: the executor with its budget and rebalancers
//
// Commands, context words, rounds, short visits and writebacks are free, so
// every order of enables, disables, refusals and rebalancing moves is
// covered. The partition is free until the lock and fixed after it, as the
// port keeps it.

module sx_sched_budget_formal
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input part_t                        part_i,
    input logic       [ NumSources-1:0] cmd_valid_i,
    input cmd_t       [ NumSources-1:0] cmd_i,
    input logic                         ctx_ready_i,
    input logic                         ctx_read_gnt_i,
    input logic                         ctx_write_done_i,
    input ctx_words_t                   ctx_words_i,
    input cfg_t                         ctx_cfg_i,
    input ctl_t                         ctx_ctl_i,
    input logic                         round_start_i,
    input logic       [     PhaseW-1:0] round_phase_i,
    input logic                         short_issue_i,
    input chan_t                        issue_chan_i,
    input logic                         writeback_i,
    input chan_t                        writeback_chan_i,
    input logic       [NumChannels-1:0] in_engine_i
);

  localparam int unsigned SumW = QuarterW + 1;
  // Commands name only the first channels, so the proof closes in minutes
  localparam int unsigned UsedChannels = 4;

  typedef logic [QuarterW-1:0] quarter_t;

  logic  reset_seen_q = 1'b0;
  part_t part_q;

  // One reset in the first cycle, then none
  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  // Partition register as in the scheduler
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else begin
      part_q <= part_i;
    end
  end

  // Nothing changes the partition after the lock. The quotas are left free,
  // even above 376 together, so the total check is proved on its own.
  always_comb begin
    assume (rst_ni == reset_seen_q);
    if (rst_ni && part_q.locked) begin
      assume (part_i == part_q);
    end
    for (int s = 0; s < NumSources; s++) begin
      assume (cmd_i[s].chan < ChanW'(UsedChannels));
    end
  end

  logic [NumSources-1:0] cmd_ready;
  logic [NumSources-1:0] rsp_valid;
  rsp_t rsp;
  logic ctx_read;
  chan_t ctx_chan;
  logic ctx_write;
  ctx_index_t ctx_write_index;
  ctx_word_t ctx_write_data;
  logic ctx_write_carr;
  logic ctx_write_slew;
  logic enable_set;
  logic [NumChannels-1:0] enabled;
  logic [NumChannels-1:0] decim;
  logic [NumChannels-1:0][PhaseW-1:0] phase;
  gen_t [NumChannels-1:0] gen;
  logic first_set;
  chan_t first_chan;
  logic [NumClients-1:0] short_armed;
  chan_t [NumClients-1:0] short_chan;
  quarter_t [NumClients-1:0] cost;

  sx_sched_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .locked_i         (part_q.locked),
      .chan_split_i     (part_q.chan_split),
      .chan_split_next_i(part_i.chan_split),
      .quota_i          ({part_q.quota1, part_q.quota0}),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .ctx_ready_i      (ctx_ready_i),
      .ctx_read_o       (ctx_read),
      .ctx_chan_o       (ctx_chan),
      .ctx_read_gnt_i   (ctx_read_gnt_i),
      .ctx_write_o      (ctx_write),
      .ctx_write_index_o(ctx_write_index),
      .ctx_write_data_o (ctx_write_data),
      .ctx_write_carr_o (ctx_write_carr),
      .ctx_write_slew_o (ctx_write_slew),
      .ctx_write_done_i (ctx_write_done_i),
      .ctx_words_i      (ctx_words_i),
      .ctx_cfg_i        (ctx_cfg_i),
      .ctx_ctl_i        (ctx_ctl_i),
      .enable_set_o     (enable_set),
      .round_start_i    (round_start_i),
      .round_phase_i    (round_phase_i),
      .short_issue_i    (short_issue_i),
      .issue_chan_i     (issue_chan_i),
      .writeback_i      (writeback_i),
      .writeback_chan_i (writeback_chan_i),
      .in_engine_i      (in_engine_i),
      .enabled_o        (enabled),
      .decim_o          (decim),
      .phase_o          (phase),
      .gen_o            (gen),
      .first_set_o      (first_set),
      .first_chan_o     (first_chan),
      .short_armed_o    (short_armed),
      .short_chan_o     (short_chan),
      .cost_o           (cost)
  );

  // Admission
  logic [SumW-1:0] total;

  assign total = u_cmd.u_budget.total_q;

  always_comb begin
    if (rst_ni && reset_seen_q) begin
      assert (cost[0] <= part_q.quota0);
      assert (cost[1] <= part_q.quota1);
      assert (SumW'(cost[0]) + SumW'(cost[1]) <= SumW'(TotalQuarters));
      assert (total <= SumW'(TotalQuarters));
    end
  end

  // Induction strengthening
  // Each client's cost is the charge of its enabled channels plus the charge
  // held for its rebalance, the lookup follows the executor's channel, and an
  // enable that passed its checks still fits the quota and the total.
  logic [NumClients-1:0][SumW-1:0] charged;
  logic client;

  always_comb begin
    charged = '0;
    for (int c = 0; c < UsedChannels; c++) begin
      client = {1'b0, ChanW'(c)} >= part_q.chan_split;
      if (enabled[c]) begin
        charged[client] = charged[client] + (decim[c] ? SumW'(DecimatedCost) : SumW'(FullRateCost));
      end
    end
  end

  exec_state_e state;
  logic enabling;
  quarter_t charge;

  assign state = u_cmd.state_q;
  assign enabling = u_cmd.op_q.op == OpEnable && state inside {ExecCapture, ExecDivide, ExecAdmit};
  assign charge = u_cmd.charge;

  always_comb begin
    if (rst_ni && reset_seen_q) begin
      for (int k = 0; k < NumClients; k++) begin
        assert (SumW'(cost[k]) == charged[k] + SumW'(u_cmd.u_budget.held_q[k]));
      end
      assert (total == SumW'(cost[0]) + SumW'(cost[1]));
      assert (enabled[NumChannels-1:UsedChannels] == '0);
      assert (u_cmd.op_q.chan < ChanW'(UsedChannels));
      for (int s = 0; s < NumSources; s++) begin
        assert (u_cmd.u_lanes.lane_cmd_q[s].chan < ChanW'(UsedChannels));
      end
      assert (part_q.locked || (enabled == '0 && u_cmd.u_budget.held_q == '0));
      assert (u_cmd.owner_q == ({1'b0, u_cmd.op_q.chan} >= part_q.chan_split) || !part_q.locked);
      assert (u_cmd.u_budget.chan_enabled_q == enabled[u_cmd.op_q.chan]);
      assert (u_cmd.u_budget.chan_decim_q == decim[u_cmd.op_q.chan]);
      assert (!(state inside {ExecDivide, ExecAdmit}) || u_cmd.op_q.op == OpEnable);
      assert (state != ExecCapture || u_cmd.op_q.op inside {OpEnable, OpCfgRead, OpCtlRead});
      if (enabling) begin
        assert (part_q.locked);
        assert (!enabled[u_cmd.op_q.chan]);
      end
      if (state == ExecAdmit && !u_cmd.over_quota_q) begin
        assert (SumW'(cost[u_cmd.owner_q]) + SumW'(charge) <= SumW'(u_cmd.quota_i[u_cmd.owner_q]));
      end
      if (state == ExecAdmit && !u_cmd.over_total_q) begin
        assert (total + SumW'(charge) <= SumW'(TotalQuarters));
      end
    end
  end

endmodule
