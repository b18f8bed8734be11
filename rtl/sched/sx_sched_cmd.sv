// Command port of the scheduler. Host, loop and search commands wait in one
// register per source and are served round robin, except that a command never
// passes an older one to the same channel. One executor runs each command to
// its response: register reads and writes, state reads, disables, and enables
// with their limit check, divisibility test and admission against the quotas.
// A decimated disable also starts its client's phase rebalancer.

`include "sx_assert.svh"

module sx_sched_cmd
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  locked_i,
    input  logic  [        ChanW:0]               chan_split_i,
    input  logic  [ NumClients-1:0][QuarterW-1:0] quota_i,
    // command lanes
    input  logic  [ NumSources-1:0]               cmd_valid_i,
    output logic  [ NumSources-1:0]               cmd_ready_o,
    input  cmd_t  [ NumSources-1:0]               cmd_i,
    output logic  [ NumSources-1:0]               rsp_valid_o,
    output rsp_t                                  rsp_o,
    // context stores
    input  logic                                  ctx_ready_i,
    output logic                                  ctx_req_o,
    output logic                                  ctx_we_o,
    output chan_t                                 ctx_chan_o,
    output bank_e                                 ctx_bank_o,
    output reg_t                                  ctx_wdata_o,
    input  logic                                  ctx_gnt_i,
    input  cfg_t                                  ctx_cfg_i,
    input  ctl_t                                  ctx_ctl_i,
    // channel state
    input  logic  [NumChannels-1:0]               in_engine_i,
    output logic  [NumChannels-1:0]               enabled_o,
    output logic  [NumChannels-1:0]               decim_o,
    output logic  [NumChannels-1:0][  PhaseW-1:0] phase_o,
    output gen_t  [NumChannels-1:0]               gen_o,
    output logic                                  first_set_o,
    output chan_t                                 first_chan_o,
    output logic  [ NumClients-1:0][QuarterW-1:0] cost_o
);

  localparam int unsigned LaneW = $clog2(NumSources);
  localparam int unsigned DivW = ChipW + 1;
  localparam int unsigned StepW = $clog2(DivW);
  localparam int unsigned SumW = QuarterW + 1;
  localparam logic [LaneW-1:0] LastLane = LaneW'(NumSources - 1);
  localparam logic [ChipW-1:0] MinPrimLenM1 = ChipW'(63);
  localparam logic [ChipW-1:0] MinDumpLenM1 = ChipW'(31);
  localparam logic [TapsW-1:0] MinTaps = TapsW'(2);
  localparam logic [TapsW-1:0] MaxTaps = TapsW'(4);

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [PhaseCountW-1:0] phase_count_t;
  typedef logic [QuarterW-1:0] quarter_t;

  function automatic quarter_t charge_of(logic decimated);
    return decimated ? QuarterW'(DecimatedCost) : QuarterW'(FullRateCost);
  endfunction

  // Lanes
  logic [NumSources-1:0] lane_valid_q;
  logic [NumSources-1:0] lane_valid_d;
  logic [NumSources-1:0] lane_ready_q;
  cmd_t [NumSources-1:0] lane_cmd_q;
  logic [NumSources-1:0][NumSources-1:0] older_q;
  logic [NumSources-1:0][NumSources-1:0] older_d;
  logic [NumSources-1:0] accept;
  logic [NumSources-1:0] held;
  logic [NumSources-1:0] blocked;
  logic [NumSources-1:0] eligible;
  logic [NumSources-1:0] grant;
  logic [LaneW-1:0] grant_lane;
  logic [LaneW-1:0] rr_q;
  logic take;

  // Executor
  exec_state_e state_q;
  exec_state_e state_d;
  cmd_t op_q;
  logic [LaneW-1:0] op_lane_q;
  chan_t chan;
  bank_e bank;
  logic owner;
  logic chan_enabled;
  logic chan_busy;
  logic bad_owner;
  logic stale;
  logic unused_source;
  logic bank_matches;
  logic respond;
  admit_e status;
  reg_t data;
  reg_t state_image;

  // Enable check
  logic limit_fail_q;
  logic limit_fail_d;
  logic [DivW-1:0] dividend_q;
  logic [DivW-1:0] divisor_q;
  logic [DivW-1:0] remainder_q;
  logic [DivW:0] shifted;
  logic [DivW+1:0] difference;
  logic [StepW-1:0] step_q;
  logic capture;
  logic dividing;
  logic new_decim_q;
  quarter_t charge;
  quarter_t quota;
  logic [SumW-1:0] owner_sum_q;
  logic [SumW-1:0] total_sum_q;
  phase_t best_phase_q;
  phase_t low_pair;
  phase_t high_pair;
  phase_t best_phase;

  // Channel and budget state
  logic [NumChannels-1:0] enabled_q;
  logic [NumChannels-1:0] decim_q;
  phase_t [NumChannels-1:0] phase_q;
  gen_t [NumChannels-1:0] gen_q;
  quarter_t [NumClients-1:0] cost_q;
  logic [SumW-1:0] total_q;
  phase_count_t [NumClients-1:0][NumPhases-1:0] phase_count_q;
  logic enable_commit;
  logic disable_commit;
  quarter_t release_charge;
  phase_count_t [NumClients-1:0][NumPhases-1:0] phase_count_d;
  quarter_t [NumClients-1:0] cost_d;
  logic [SumW-1:0] total_d;

  // Rebalancing
  quarter_t [NumClients-1:0] held_q;
  quarter_t [NumClients-1:0] held_d;
  logic [NumClients-1:0] balance_start;
  logic [NumClients-1:0] balancing;
  logic [NumClients-1:0] balance_release;
  logic [NumClients-1:0] move;
  chan_t [NumClients-1:0] move_chan;
  phase_t [NumClients-1:0] move_from;
  phase_t [NumClients-1:0] move_to;

  // Response register
  logic [NumSources-1:0] rsp_valid_q;
  rsp_t rsp_q;

  // Lane intake and age
  // A lane that takes a command becomes younger than every lane still holding
  // one. Lanes filled in the same cycle are ordered host, loop, search.
  assign accept = cmd_valid_i & lane_ready_q;
  assign held   = lane_valid_q & ~grant;

  always_comb begin
    lane_valid_d = held | accept;
    older_d      = older_q;
    for (int i = 0; i < NumSources; i++) begin
      for (int j = 0; j < NumSources; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (accept[i] && accept[j]) begin
          older_d[i][j] = i < j;
        end else if (accept[i]) begin
          older_d[i][j] = 1'b0;
        end else if (accept[j]) begin
          older_d[i][j] = held[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_ready_q <= '0;
      lane_cmd_q   <= '0;
      older_q      <= '0;
    end else begin
      lane_valid_q <= lane_valid_d;
      lane_ready_q <= ~lane_valid_d;
      older_q      <= older_d;
      for (int i = 0; i < NumSources; i++) begin
        if (accept[i]) begin
          lane_cmd_q[i] <= cmd_i[i];
        end
      end
    end
  end

  // Arbitration
  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < NumSources; j++) begin
        if (j != i && lane_valid_q[j] && older_q[j][i] &&
            lane_cmd_q[j].chan == lane_cmd_q[i].chan) begin
          blocked[i] = 1'b1;
        end
      end
    end
  end

  assign eligible = lane_valid_q & ~blocked;
  assign take = state_q == ExecIdle && ctx_ready_i && eligible != '0;

  always_comb begin
    logic [LaneW-1:0] lane;
    logic found;
    grant      = '0;
    grant_lane = '0;
    found      = 1'b0;
    lane       = rr_q;
    for (int k = 0; k < NumSources; k++) begin
      lane = lane == LastLane ? '0 : lane + 1'b1;
      if (!found && eligible[lane]) begin
        found      = 1'b1;
        grant_lane = lane;
      end
    end
    if (take) begin
      grant[grant_lane] = 1'b1;
    end
  end

  // Channel lookups
  // The lane index is the source, so the command's own source field is only
  // checked at intake.
  assign unused_source = ^op_q.src;
  assign chan = op_q.chan;
  assign bank = word_bank(op_q.word);
  assign owner = {1'b0, chan} >= chan_split_i;
  assign chan_enabled = enabled_q[chan];
  assign chan_busy = chan_enabled || in_engine_i[chan];
  assign bad_owner = op_q.client != owner;
  assign stale = op_lane_q != LaneW'(SrcHost) && op_q.gen != gen_q[chan];
  assign bank_matches = bank != BankNone && bank_is_cfg(
      bank
  ) == (op_q.op == OpCfgWrite || op_q.op == OpCfgRead);
  assign quota = quota_i[owner];
  assign charge = charge_of(new_decim_q);

  always_comb begin
    state_image = '0;
    state_image[0] = chan_enabled;
    state_image[1] = in_engine_i[chan] && !chan_enabled;
    state_image[5:2] = gen_q[chan];
    state_image[7:6] = decim_q[chan] ? phase_q[chan] : '0;
  end

  // Executor
  always_comb begin
    state_d        = state_q;
    respond        = 1'b0;
    status         = AdmitAccepted;
    data           = '0;
    ctx_req_o      = 1'b0;
    ctx_we_o       = 1'b0;
    capture        = 1'b0;
    dividing       = 1'b0;
    enable_commit  = 1'b0;
    disable_commit = 1'b0;

    case (state_q)
      ExecIdle: begin
        if (take) begin
          state_d = ExecStart;
        end
      end

      ExecStart: begin
        if (bad_owner) begin
          respond = 1'b1;
          status  = AdmitRefused;
        end else if (stale) begin
          respond = 1'b1;
          status  = AdmitStale;
        end else begin
          case (op_q.op)
            OpStateRead: begin
              respond = 1'b1;
              data    = state_image;
            end

            OpCfgWrite, OpCtlWrite: begin
              if (!bank_matches) begin
                respond = 1'b1;
                status  = AdmitRefused;
              end else if (bank_is_structural(bank) && chan_busy) begin
                respond = 1'b1;
                status  = AdmitBusy;
              end else begin
                ctx_req_o = 1'b1;
                ctx_we_o  = 1'b1;
                respond   = ctx_gnt_i;
              end
            end

            OpCfgRead, OpCtlRead: begin
              if (!bank_matches) begin
                respond = 1'b1;
                status  = AdmitRefused;
              end else begin
                ctx_req_o = 1'b1;
                if (ctx_gnt_i) begin
                  state_d = ExecCapture;
                end
              end
            end

            // A disable waits out its client's rebalancing, so the moves
            // are planned from counts that no command changes under them.
            OpDisable: begin
              if (!balancing[owner]) begin
                respond = 1'b1;
                if (!chan_enabled) begin
                  status = AdmitBusy;
                end else begin
                  disable_commit = 1'b1;
                end
              end
            end

            OpEnable: begin
              if (!locked_i) begin
                respond = 1'b1;
                status  = AdmitNotLocked;
              end else if (chan_busy || balancing[owner]) begin
                respond = 1'b1;
                status  = AdmitBusy;
              end else begin
                ctx_req_o = 1'b1;
                if (ctx_gnt_i) begin
                  state_d = ExecCapture;
                end
              end
            end

            default: begin
              respond = 1'b1;
              status  = AdmitRefused;
            end
          endcase
        end
      end

      // Read data is valid for this one cycle only
      ExecCapture: begin
        case (op_q.op)
          OpCfgRead, OpCtlRead: begin
            respond = 1'b1;
            data    = reg_image(bank, ctx_cfg_i, ctx_ctl_i);
          end
          default: begin
            capture = 1'b1;
            state_d = ExecDivide;
          end
        endcase
      end

      ExecDivide: begin
        dividing = 1'b1;
        if (step_q == StepW'(DivW - 1)) begin
          state_d = ExecAdmit;
        end
      end

      ExecAdmit: begin
        respond = 1'b1;
        if (limit_fail_q || remainder_q != '0) begin
          status = AdmitRefused;
        end else if (owner_sum_q > SumW'(quota)) begin
          status = AdmitOverQuota;
        end else if (total_sum_q > SumW'(TotalQuarters)) begin
          status = AdmitOverTotal;
        end else begin
          enable_commit = 1'b1;
        end
      end

      default: begin
        state_d = ExecIdle;
      end
    endcase

    if (respond) begin
      state_d = ExecIdle;
    end
  end

  assign ctx_chan_o  = chan;
  assign ctx_bank_o  = bank;
  assign ctx_wdata_o = op_q.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ExecIdle;
      op_q      <= '0;
      op_lane_q <= '0;
      rr_q      <= LastLane;
    end else begin
      state_q <= state_d;
      if (take) begin
        op_q      <= lane_cmd_q[grant_lane];
        op_lane_q <= grant_lane;
        rr_q      <= grant_lane;
      end
    end
  end

  // Configuration limits
  always_comb begin
    limit_fail_d = 1'b0;
    if (ctx_cfg_i.prim_len_m1 < MinPrimLenM1) limit_fail_d = 1'b1;
    if (ctx_cfg_i.dump_len_m1 < MinDumpLenM1) limit_fail_d = 1'b1;
    if (ctx_cfg_i.dump_len_m1 > ctx_cfg_i.prim_len_m1) limit_fail_d = 1'b1;
    if (ctx_cfg_i.taps_n < MinTaps || ctx_cfg_i.taps_n > MaxTaps) limit_fail_d = 1'b1;
    if (ctx_cfg_i.init_chip > ctx_cfg_i.prim_len_m1) limit_fail_d = 1'b1;
    if (ctx_cfg_i.init_sec > ctx_cfg_i.sec_len_m1) limit_fail_d = 1'b1;
  end

  // Restoring division of L by D, one quotient bit per cycle
  assign shifted = {remainder_q, dividend_q[DivW-1]};
  assign difference = {1'b0, shifted} - {2'b0, divisor_q};

  // Least loaded phase of the owner, lowest number on a tie
  assign low_pair = phase_count_q[owner][1] < phase_count_q[owner][0] ? phase_t'(1) : phase_t'(0);
  assign high_pair = phase_count_q[owner][3] < phase_count_q[owner][2] ? phase_t'(3) : phase_t'(2);
  assign best_phase = phase_count_q[owner][high_pair] < phase_count_q[owner][low_pair] ?
      high_pair : low_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_fail_q <= 1'b0;
      dividend_q   <= '0;
      divisor_q    <= '0;
      remainder_q  <= '0;
      step_q       <= '0;
      new_decim_q  <= 1'b0;
      owner_sum_q  <= '0;
      total_sum_q  <= '0;
      best_phase_q <= '0;
    end else if (capture) begin
      limit_fail_q <= limit_fail_d;
      dividend_q   <= DivW'(ctx_cfg_i.prim_len_m1) + 1'b1;
      divisor_q    <= DivW'(ctx_cfg_i.dump_len_m1) + 1'b1;
      remainder_q  <= '0;
      step_q       <= '0;
      new_decim_q  <= ctx_cfg_i.decim;
    end else if (dividing) begin
      dividend_q   <= dividend_q << 1;
      remainder_q  <= difference[DivW+1] ? shifted[DivW-1:0] : difference[DivW-1:0];
      step_q       <= step_q + 1'b1;
      owner_sum_q  <= SumW'(cost_q[owner]) + SumW'(charge);
      total_sum_q  <= total_q + SumW'(charge);
      best_phase_q <= best_phase;
    end
  end

  // Channel and budget state
  // A decimated disable keeps its quarter unit charged in held_q until the
  // client's phases are within one again.
  assign release_charge = charge_of(decim_q[chan]);

  for (genvar k = 0; k < NumClients; k++) begin : gen_balance
    assign balance_start[k] = disable_commit && decim_q[chan] && owner == 1'(k);

    sx_sched_balance #(
        .Client(1'(k))
    ) u_balance (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .chan_split_i(chan_split_i),
        .start_i     (balance_start[k]),
        .enabled_i   (enabled_q),
        .decim_i     (decim_q),
        .phase_i     (phase_q),
        .count_i     (phase_count_q[k]),
        .active_o    (balancing[k]),
        .release_o   (balance_release[k]),
        .move_o      (move[k]),
        .move_chan_o (move_chan[k]),
        .move_from_o (move_from[k]),
        .move_to_o   (move_to[k])
    );
  end

  always_comb begin
    phase_count_d = phase_count_q;
    cost_d        = cost_q;
    total_d       = total_q;
    held_d        = held_q;

    if (enable_commit) begin
      cost_d[owner] = cost_d[owner] + charge;
      total_d       = total_d + SumW'(charge);
      if (new_decim_q) begin
        phase_count_d[owner][best_phase_q] = phase_count_d[owner][best_phase_q] + 1'b1;
      end
    end

    if (disable_commit) begin
      if (decim_q[chan]) begin
        held_d[owner] = held_d[owner] + release_charge;
        phase_count_d[owner][phase_q[chan]] = phase_count_d[owner][phase_q[chan]] - 1'b1;
      end else begin
        cost_d[owner] = cost_d[owner] - release_charge;
        total_d       = total_d - SumW'(release_charge);
      end
    end

    for (int k = 0; k < NumClients; k++) begin
      if (move[k]) begin
        phase_count_d[k][move_from[k]] = phase_count_d[k][move_from[k]] - 1'b1;
        phase_count_d[k][move_to[k]]   = phase_count_d[k][move_to[k]] + 1'b1;
      end
      if (balance_release[k]) begin
        cost_d[k] = cost_d[k] - held_q[k];
        total_d   = total_d - SumW'(held_q[k]);
        held_d[k] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q     <= '0;
      decim_q       <= '0;
      phase_q       <= '0;
      gen_q         <= '0;
      cost_q        <= '0;
      total_q       <= '0;
      phase_count_q <= '0;
      held_q        <= '0;
    end else begin
      cost_q        <= cost_d;
      total_q       <= total_d;
      phase_count_q <= phase_count_d;
      held_q        <= held_d;
      if (enable_commit) begin
        enabled_q[chan] <= 1'b1;
        decim_q[chan]   <= new_decim_q;
        gen_q[chan]     <= gen_q[chan] + 1'b1;
        if (new_decim_q) begin
          phase_q[chan] <= best_phase_q;
        end
      end
      if (disable_commit) begin
        enabled_q[chan] <= 1'b0;
      end
      for (int k = 0; k < NumClients; k++) begin
        if (move[k]) begin
          phase_q[move_chan[k]] <= move_to[k];
        end
      end
    end
  end

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (respond) begin
        rsp_valid_q[op_lane_q] <= 1'b1;
        rsp_q.src              <= cmd_src_e'(op_lane_q);
        rsp_q.status           <= status;
        rsp_q.data             <= data;
      end
    end
  end

  assign cmd_ready_o  = lane_ready_q;
  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign enabled_o    = enabled_q;
  assign decim_o      = decim_q;
  assign phase_o      = phase_q;
  assign gen_o        = gen_q;
  assign first_set_o  = enable_commit;
  assign first_chan_o = chan;
  assign cost_o       = cost_q;

  // Handshakes and budget invariants
  for (genvar s = 0; s < NumSources; s++) begin : gen_lane_checks
    `SX_ASSERT(CmdHeld, cmd_valid_i[s] && !cmd_ready_o[s] |=> cmd_valid_i[s] && $stable(cmd_i[s]))
    `SX_ASSERT(CmdSource, cmd_valid_i[s] |-> cmd_i[s].src == cmd_src_e'(s))
  end

  `SX_ASSERT(OneResponse, $onehot0(rsp_valid_o))
  `SX_ASSERT(OneGrant, $onehot0(grant))
  `SX_ASSERT(GrantEligible, take |-> eligible[grant_lane])
  `SX_ASSERT(TotalMatchesCosts, total_q == SumW'(cost_q[0]) + SumW'(cost_q[1]))
  `SX_ASSERT(TotalWithinBudget, total_q <= SumW'(TotalQuarters))
  `SX_ASSERT(Client0WithinQuota, cost_q[0] <= quota_i[0])
  `SX_ASSERT(Client1WithinQuota, cost_q[1] <= quota_i[1])
  `SX_ASSERT(EnableOfIdleChannel, enable_commit |-> !enabled_q[chan] && !in_engine_i[chan])
  `SX_ASSERT(NoCommitTogether, !(enable_commit && disable_commit))
  `SX_ASSERT(EnableWhenLocked, enable_commit |-> locked_i)
  `SX_ASSERT(EnableNotBalancing, enable_commit |-> !balancing[owner])
  `SX_ASSERT(DisableNotBalancing, disable_commit |-> !balancing[owner])
  `SX_ASSERT(MovesStayInClient0, move[0] |-> {1'b0, move_chan[0]} < chan_split_i)
  `SX_ASSERT(MovesStayInClient1, move[1] |-> {1'b0, move_chan[1]} >= chan_split_i)
  `SX_ASSERT(HeldOnlyWhileBalancing0, held_q[0] != '0 |-> balancing[0])
  `SX_ASSERT(HeldOnlyWhileBalancing1, held_q[1] != '0 |-> balancing[1])
  `SX_ASSERT_KNOWN(ReadyKnown, cmd_ready_o)
  `SX_ASSERT_KNOWN(ResponseKnown, rsp_valid_o)

endmodule
