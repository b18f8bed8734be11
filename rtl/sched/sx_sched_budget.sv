// Channel masks, generations and the quarter-unit budget. Enables and
// disables from the executor change the masks and charges here, and each
// client's rebalancer moves decimated channels between phases. A phase count
// changes when round membership does, at the enable, the disable or the round
// start at which a moved channel leaves its old phase.

`include "sx_assert.svh"

module sx_sched_budget
  import sx_pkg::*;
  import sx_sched_pkg::*;
#(
    localparam int unsigned SumW = QuarterW + 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic  [        ChanW:0]                            chan_split_i,
    // commits from the executor for channel chan_i of client owner_i
    input  logic                                               lookup_i,
    input  chan_t                                              lookup_chan_i,
    input  chan_t                                              chan_i,
    input  logic                                               owner_i,
    input  logic                                               enable_commit_i,
    input  logic                                               enable_decim_i,
    input  logic  [     PhaseW-1:0]                            enable_phase_i,
    input  logic                                               disable_commit_i,
    // round and engine events
    input  logic                                               round_start_i,
    input  logic  [     PhaseW-1:0]                            round_phase_i,
    input  logic                                               short_issue_i,
    input  chan_t                                              issue_chan_i,
    input  logic                                               writeback_i,
    input  chan_t                                              writeback_chan_i,
    // state
    output logic  [NumChannels-1:0]                            enabled_o,
    output logic  [NumChannels-1:0]                            decim_o,
    output logic  [NumChannels-1:0][               PhaseW-1:0] phase_o,
    output gen_t  [NumChannels-1:0]                            gen_o,
    output logic                                               chan_enabled_o,
    output logic                                               chan_decim_o,
    output logic  [     PhaseW-1:0]                            chan_phase_o,
    output gen_t                                               chan_gen_o,
    output logic  [ NumClients-1:0][PhaseCountW*NumPhases-1:0] phase_count_o,
    output logic  [ NumClients-1:0][             QuarterW-1:0] cost_o,
    output logic  [       SumW-1:0]                            total_o,
    output logic  [ NumClients-1:0]                            balancing_o,
    output logic  [ NumClients-1:0]                            planning_o,
    output logic  [ NumClients-1:0]                            short_armed_o,
    output chan_t [ NumClients-1:0]                            short_chan_o
);

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [PhaseCountW-1:0] phase_count_t;
  typedef logic [QuarterW-1:0] quarter_t;

  function automatic quarter_t charge_of(logic decimated);
    return decimated ? QuarterW'(DecimatedCost) : QuarterW'(FullRateCost);
  endfunction

  // Count after a raise and up to two lowers
  function automatic phase_count_t stepped_count(phase_count_t count, logic raise,
                                                 logic [1:0] lower);
    logic [2:0] steps;
    steps = {raise, lower};
    case (steps)
      3'b1_00: return count + phase_count_t'(1);
      3'b0_01, 3'b1_10: return count - phase_count_t'(1);
      3'b0_10: return count - phase_count_t'(2);
      default: return count;
    endcase
  endfunction

  logic [NumChannels-1:0] enabled_q;
  logic [NumChannels-1:0] decim_q;
  phase_t [NumChannels-1:0] phase_q;
  gen_t [NumChannels-1:0] gen_q;
  quarter_t [NumClients-1:0] cost_q;
  quarter_t [NumClients-1:0] cost_d;
  logic [SumW-1:0] total_q;
  logic [SumW-1:0] total_d;
  phase_count_t [NumClients-1:0][NumPhases-1:0] phase_count_q;
  phase_count_t [NumClients-1:0][NumPhases-1:0] phase_count_d;
  quarter_t [NumClients-1:0] held_q;
  quarter_t [NumClients-1:0] held_d;
  quarter_t enable_charge;
  logic [NumClients-1:0] owner_hit;
  logic [SumW-1:0] total_step;
  logic [SumW-1:0] total_base;
  quarter_t [NumClients-1:0] cost_base;
  quarter_t [NumClients-1:0] cost_step;
  quarter_t [NumClients-1:0] held_up;
  logic chan_enabled_q;
  logic chan_decim_q;
  phase_t chan_phase_q;
  gen_t chan_gen_q;
  chan_t moved_chan;

  logic [NumClients-1:0] balance_start;
  logic [NumClients-1:0] balance_abort;
  logic [NumClients-1:0] balance_release;
  logic [NumClients-1:0] move;
  chan_t [NumClients-1:0] move_chan;
  phase_t [NumClients-1:0] move_from;
  phase_t [NumClients-1:0] move_to;

  assign enable_charge = charge_of(enable_decim_i);

  // Rebalancers
  // A decimated disable starts its client's rebalancer when that is idle. One
  // that lands while a move waits for its round or short visit is picked up by
  // the plan that follows the move.
  for (genvar k = 0; k < NumClients; k++) begin : gen_balance
    assign owner_hit[k] = owner_i == 1'(k);
    assign balance_start[k] = disable_commit_i && chan_decim_q && owner_hit[k] && !balancing_o[k];
    assign balance_abort[k] = disable_commit_i && owner_hit[k] && chan_i == short_chan_o[k];

    sx_sched_balance #(
        .Client(1'(k))
    ) u_balance (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .chan_split_i    (chan_split_i),
        .start_i         (balance_start[k]),
        .abort_i         (balance_abort[k] && balancing_o[k] && !planning_o[k]),
        .round_start_i   (round_start_i),
        .round_phase_i   (round_phase_i),
        .short_issue_i   (short_issue_i),
        .issue_chan_i    (issue_chan_i),
        .writeback_i     (writeback_i),
        .writeback_chan_i(writeback_chan_i),
        .enabled_i       (enabled_q),
        .decim_i         (decim_q),
        .phase_i         (phase_q),
        .count_i         (phase_count_q[k]),
        .active_o        (balancing_o[k]),
        .planning_o      (planning_o[k]),
        .release_o       (balance_release[k]),
        .short_armed_o   (short_armed_o[k]),
        .move_o          (move[k]),
        .move_chan_o     (move_chan[k]),
        .move_from_o     (move_from[k]),
        .move_to_o       (move_to[k])
    );

    assign short_chan_o[k] = move_chan[k];
  end

  // Charges
  // A decimated disable keeps its quarter unit charged in held_q until the
  // client's phases are within one again. Each charge is a base formed from
  // the flops plus one step that the commits select.
  assign total_step = enable_commit_i ? SumW'(enable_charge) :
      disable_commit_i && !chan_decim_q ? -SumW'(FullRateCost) : '0;

  always_comb begin
    total_base = total_q;
    for (int k = 0; k < NumClients; k++) begin
      if (balance_release[k]) begin
        total_base = total_base - SumW'(held_q[k]);
      end
    end
  end

  assign total_d = total_base + total_step;

  for (genvar k = 0; k < NumClients; k++) begin : gen_charges
    assign cost_base[k] = balance_release[k] ? cost_q[k] - held_q[k] : cost_q[k];
    assign cost_step[k] = owner_hit[k] ? QuarterW'(total_step) : '0;
    assign cost_d[k] = cost_base[k] + cost_step[k];
    assign held_up[k] = held_q[k] + QuarterW'(DecimatedCost);
    assign held_d[k] = balance_release[k] ? '0 :
        owner_hit[k] && disable_commit_i && chan_decim_q ? held_up[k] : held_q[k];
  end

  // Phase counts
  // Every count picks its next value from copies stepped ahead from the flops,
  // so the commits and the owner reach the count flops through a multiplexer
  // only. A move never meets an enable of its client, but it can meet a
  // disable, which then lowers the old phase by two.
  for (genvar k = 0; k < NumClients; k++) begin : gen_client_counts
    for (genvar p = 0; p < NumPhases; p++) begin : gen_phase_counts
      logic raise;
      logic [1:0] lower;

      assign raise = (owner_hit[k] && enable_commit_i && enable_decim_i &&
          enable_phase_i == phase_t'(p)) || (move[k] && move_to[k] == phase_t'(p));
      assign lower = 2'(owner_hit[k] && disable_commit_i && chan_decim_q &&
          chan_phase_q == phase_t'(p)) + 2'(move[k] && move_from[k] == phase_t'(p));
      assign phase_count_d[k][p] = stepped_count(phase_count_q[k][p], raise, lower);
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
      if (enable_commit_i) begin
        enabled_q[chan_i] <= 1'b1;
        decim_q[chan_i]   <= enable_decim_i;
        gen_q[chan_i]     <= gen_q[chan_i] + 1'b1;
        if (enable_decim_i) begin
          phase_q[chan_i] <= enable_phase_i;
        end
      end
      if (disable_commit_i) begin
        enabled_q[chan_i] <= 1'b0;
      end
      for (int k = 0; k < NumClients; k++) begin
        if (move[k]) begin
          phase_q[move_chan[k]] <= move_to[k];
        end
      end
    end
  end

  // Command channel lookup
  // The executor's channel is looked up when its command is taken, a cycle
  // before any commit, and then follows every change of that channel. No
  // commit falls in the take cycle, but a move can, so it is forwarded.
  assign moved_chan = lookup_i ? lookup_chan_i : chan_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_enabled_q <= 1'b0;
      chan_decim_q   <= 1'b0;
      chan_phase_q   <= '0;
      chan_gen_q     <= '0;
    end else begin
      if (lookup_i) begin
        chan_enabled_q <= enabled_q[lookup_chan_i];
        chan_decim_q   <= decim_q[lookup_chan_i];
        chan_phase_q   <= phase_q[lookup_chan_i];
        chan_gen_q     <= gen_q[lookup_chan_i];
      end else begin
        if (enable_commit_i) begin
          chan_enabled_q <= 1'b1;
          chan_decim_q   <= enable_decim_i;
          chan_gen_q     <= chan_gen_q + 1'b1;
          if (enable_decim_i) begin
            chan_phase_q <= enable_phase_i;
          end
        end
        if (disable_commit_i) begin
          chan_enabled_q <= 1'b0;
        end
      end
      for (int k = 0; k < NumClients; k++) begin
        if (move[k] && move_chan[k] == moved_chan) begin
          chan_phase_q <= move_to[k];
        end
      end
    end
  end

  assign chan_enabled_o = chan_enabled_q;
  assign chan_decim_o   = chan_decim_q;
  assign chan_phase_o   = chan_phase_q;
  assign chan_gen_o     = chan_gen_q;

  assign enabled_o      = enabled_q;
  assign decim_o        = decim_q;
  assign phase_o        = phase_q;
  assign gen_o          = gen_q;
  assign cost_o         = cost_q;
  assign total_o        = total_q;

  for (genvar k = 0; k < NumClients; k++) begin : gen_counts
    assign phase_count_o[k] = phase_count_q[k];
  end

  `SX_ASSERT(NoCommitTogether, !(enable_commit_i && disable_commit_i))
  `SX_ASSERT(NoCommitOnLookup, lookup_i |-> !enable_commit_i && !disable_commit_i)
  `SX_ASSERT(
      LookupFollowsChannel,
      chan_enabled_q == enabled_q[chan_i] && chan_decim_q == decim_q[chan_i] && chan_phase_q == phase_q[chan_i] && chan_gen_q == gen_q[chan_i])
  `SX_ASSERT(EnableOfDisabled, enable_commit_i |-> !enabled_q[chan_i])
  `SX_ASSERT(DisableOfEnabled, disable_commit_i |-> enabled_q[chan_i])
  `SX_ASSERT(EnableNotBalancing, enable_commit_i |-> !balancing_o[owner_i])
  `SX_ASSERT(EnableNotMoving, enable_commit_i |-> !move[owner_i])
  `SX_ASSERT(DecimatedDisableNotPlanning,
             disable_commit_i && decim_q[chan_i] |-> !planning_o[owner_i])
  `SX_ASSERT(MoveNotDisabled, !(move[0] && balance_abort[0]) && !(move[1] && balance_abort[1]))

`ifdef SX_ASSERTIONS_ON
  // Charge of the enabled channels
  // A client's cost is what its enabled channels cost plus its held charge,
  // so no sequence of commits and moves can leak or lose a quarter unit.
  logic [NumClients-1:0][SumW-1:0] charged;

  always_comb begin
    logic client;
    charged = '0;
    for (int c = 0; c < NumChannels; c++) begin
      client = {1'b0, ChanW'(c)} >= chan_split_i;
      if (enabled_q[c]) begin
        charged[client] = charged[client] + SumW'(charge_of(decim_q[c]));
      end
    end
  end

  for (genvar k = 0; k < NumClients; k++) begin : gen_cost_checks
    `SX_ASSERT(CostMatchesChannels, SumW'(cost_q[k]) == charged[k] + SumW'(held_q[k]))
  end
`endif

  `SX_ASSERT(TotalMatchesCosts, total_q == SumW'(cost_q[0]) + SumW'(cost_q[1]))
  `SX_ASSERT(TotalWithinBudget, total_q <= SumW'(TotalQuarters))
  `SX_ASSERT(MovesStayInClient0, move[0] |-> {1'b0, move_chan[0]} < chan_split_i)
  `SX_ASSERT(MovesStayInClient1, move[1] |-> {1'b0, move_chan[1]} >= chan_split_i)
  `SX_ASSERT(HeldOnlyWhileBalancing0, held_q[0] != '0 |-> balancing_o[0])
  `SX_ASSERT(HeldOnlyWhileBalancing1, held_q[1] != '0 |-> balancing_o[1])
  `SX_ASSERT_KNOWN(EnabledKnown, enabled_o)

endmodule
