// Decimation phase rebalancing for one client. A decimated disable of the
// client starts a plan from its four phase counts. While the fullest phase
// holds two or more channels over the emptiest, the lowest channel of the
// fullest phase is moved to the emptiest one. The move waits for the next
// round of the channel's old phase to start and then for the channel's short
// visit to write back, and once the phases are within one the charge held
// back by the disables is released.

`include "sx_assert.svh"

module sx_sched_balance
  import sx_pkg::*;
  import sx_sched_pkg::*;
#(
    parameter logic Client = 1'b0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic  [        ChanW:0]                  chan_split_i,
    input  logic                                     start_i,
    input  logic                                     abort_i,
    input  logic                                     round_start_i,
    input  logic  [     PhaseW-1:0]                  round_phase_i,
    input  logic                                     short_issue_i,
    input  chan_t                                    issue_chan_i,
    input  logic                                     writeback_i,
    input  chan_t                                    writeback_chan_i,
    input  logic  [NumChannels-1:0]                  enabled_i,
    input  logic  [NumChannels-1:0]                  decim_i,
    input  logic  [NumChannels-1:0][     PhaseW-1:0] phase_i,
    input  logic  [  NumPhases-1:0][PhaseCountW-1:0] count_i,
    output logic                                     active_o,
    output logic                                     planning_o,
    output logic                                     release_o,
    output logic                                     short_armed_o,
    output logic                                     move_o,
    output chan_t                                    move_chan_o,
    output logic  [     PhaseW-1:0]                  move_from_o,
    output logic  [     PhaseW-1:0]                  move_to_o
);

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [PhaseCountW-1:0] phase_count_t;

  typedef enum logic [2:0] {
    BalanceIdle   = 3'd0,
    BalancePlan   = 3'd1,
    BalancePick   = 3'd2,
    BalanceSelect = 3'd3,
    BalanceSwitch = 3'd4,
    BalanceIssue  = 3'd5,
    BalanceShort  = 3'd6
  } balance_state_e;

  balance_state_e state_q;
  balance_state_e state_d;

  // Plan
  phase_t low_pair_max;
  phase_t high_pair_max;
  phase_t fullest;
  phase_t low_pair_min;
  phase_t high_pair_min;
  phase_t emptiest;
  logic balanced;
  phase_t from_q;
  phase_t to_q;

  // Pick
  logic [NumChannels-1:0] candidates;
  logic [NumGroups-1:0] group_any_q;
  logic [NumGroups-1:0][MemberW-1:0] group_low_q;
  logic [GroupIndexW-1:0] first_group;
  chan_t pick_q;
  logic pick_valid_q;
  logic switch_now;

  // Fullest and emptiest phase, lowest number on a tie
  assign low_pair_max = count_i[1] > count_i[0] ? phase_t'(1) : phase_t'(0);
  assign high_pair_max = count_i[3] > count_i[2] ? phase_t'(3) : phase_t'(2);
  assign fullest = count_i[high_pair_max] > count_i[low_pair_max] ? high_pair_max : low_pair_max;
  assign low_pair_min = count_i[1] < count_i[0] ? phase_t'(1) : phase_t'(0);
  assign high_pair_min = count_i[3] < count_i[2] ? phase_t'(3) : phase_t'(2);
  assign emptiest = count_i[high_pair_min] < count_i[low_pair_min] ? high_pair_min : low_pair_min;
  assign balanced = count_i[fullest] - count_i[emptiest] < phase_count_t'(2);

  // Client's channels in the phase we take from
  for (genvar c = 0; c < NumChannels; c++) begin : gen_candidates
    assign candidates[c] = enabled_i[c] && decim_i[c] && phase_i[c] == from_q &&
        (({1'b0, chan_t'(c)} >= chan_split_i) == Client);
  end

  assign first_group = lowest_group(group_any_q);
  assign switch_now = state_q == BalanceSwitch && !abort_i && round_start_i &&
      round_phase_i == from_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      BalanceIdle: begin
        if (start_i) begin
          state_d = BalancePlan;
        end
      end
      BalancePlan: begin
        state_d = balanced ? BalanceIdle : BalancePick;
      end
      BalancePick: begin
        state_d = BalanceSelect;
      end
      BalanceSelect: begin
        state_d = BalanceSwitch;
      end

      // A disable of the moving channel ends the move before its short visit
      BalanceSwitch: begin
        if (abort_i) begin
          state_d = BalancePlan;
        end else if (switch_now) begin
          state_d = BalanceIssue;
        end
      end
      BalanceIssue: begin
        if (abort_i) begin
          state_d = BalancePlan;
        end else if (short_issue_i && issue_chan_i == pick_q) begin
          state_d = BalanceShort;
        end
      end
      BalanceShort: begin
        if (writeback_i && writeback_chan_i == pick_q) begin
          state_d = BalancePlan;
        end
      end
      default: begin
        state_d = BalanceIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= BalanceIdle;
      from_q       <= '0;
      to_q         <= '0;
      group_any_q  <= '0;
      group_low_q  <= '0;
      pick_q       <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == BalancePlan) begin
        from_q <= fullest;
        to_q   <= emptiest;
      end
      if (state_q == BalancePick) begin
        for (int g = 0; g < NumGroups; g++) begin
          group_any_q[g] <= |candidates[g*GroupW+:GroupW];
          group_low_q[g] <= lowest_member(candidates[g*GroupW+:GroupW]);
        end
      end
      if (state_q == BalanceSelect) begin
        pick_q       <= {first_group, group_low_q[first_group]};
        pick_valid_q <= |group_any_q;
      end
    end
  end

  assign active_o      = state_q != BalanceIdle;
  assign planning_o    = state_q inside {BalancePlan, BalancePick, BalanceSelect};
  assign release_o     = state_q == BalancePlan && balanced;
  assign short_armed_o = state_q == BalanceIssue;
  assign move_o        = switch_now;
  assign move_chan_o   = pick_q;
  assign move_from_o   = from_q;
  assign move_to_o     = to_q;

  // A phase two over another always has a channel to give, and the command
  // port holds the client's enables and disables off while we plan. Disables
  // during the waits only empty phases, so the picked channel stays in the
  // fullest phase until it moves or is disabled.
  `SX_ASSERT(MoveHasChannel, state_q == BalanceSwitch |-> pick_valid_q)
  `SX_ASSERT(MoveStillCandidate, move_o |-> candidates[pick_q])
  `SX_ASSERT(MoveChangesPhase, move_o |-> from_q != to_q)
  `SX_ASSERT(StartWhileIdle, start_i |-> state_q == BalanceIdle)
  `SX_ASSERT(NoStartWhilePlanning, planning_o |-> !start_i && !abort_i)
  `SX_ASSERT_KNOWN(ActiveKnown, active_o)
  `SX_ASSERT_KNOWN(MoveKnown, move_o)

endmodule
