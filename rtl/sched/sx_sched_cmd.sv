// Command executor of the scheduler. It runs one command from the lanes at a
// time to its response: register reads, register writes as a read, merge and
// write of one context word, state reads, disables, and enables with their
// limit check, divisibility test and admission against the quotas. The loop
// owns the control words of an enabled closed-loop channel, the host otherwise.

`include "sx_assert.svh"

module sx_sched_cmd
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       locked_i,
    input  logic       [        ChanW:0]               chan_split_i,
    input  logic       [        ChanW:0]               chan_split_next_i,
    input  logic       [ NumClients-1:0][QuarterW-1:0] quota_i,
    // command lanes
    input  logic       [ NumSources-1:0]               cmd_valid_i,
    output logic       [ NumSources-1:0]               cmd_ready_o,
    input  cmd_t       [ NumSources-1:0]               cmd_i,
    output logic       [ NumSources-1:0]               rsp_valid_o,
    output rsp_t                                       rsp_o,
    // context stores
    input  logic                                       ctx_ready_i,
    output logic                                       ctx_read_o,
    output chan_t                                      ctx_chan_o,
    input  logic                                       ctx_read_gnt_i,
    output logic                                       ctx_write_o,
    output ctx_index_t                                 ctx_write_index_o,
    output ctx_word_t                                  ctx_write_data_o,
    output logic                                       ctx_write_carr_o,
    output logic                                       ctx_write_slew_o,
    input  logic                                       ctx_write_done_i,
    input  ctx_words_t                                 ctx_words_i,
    input  cfg_t                                       ctx_cfg_i,
    input  ctl_t                                       ctx_ctl_i,
    output logic                                       enable_set_o,
    // round and engine events
    input  logic                                       round_start_i,
    input  logic       [     PhaseW-1:0]               round_phase_i,
    input  logic                                       short_issue_i,
    input  chan_t                                      issue_chan_i,
    input  logic                                       writeback_i,
    input  chan_t                                      writeback_chan_i,
    // channel state
    input  logic       [NumChannels-1:0]               in_engine_i,
    output logic       [NumChannels-1:0]               enabled_o,
    output logic       [NumChannels-1:0]               decim_o,
    output logic       [NumChannels-1:0][  PhaseW-1:0] phase_o,
    output gen_t       [NumChannels-1:0]               gen_o,
    output logic                                       first_set_o,
    output chan_t                                      first_chan_o,
    output logic       [ NumClients-1:0]               short_armed_o,
    output chan_t      [ NumClients-1:0]               short_chan_o,
    output logic       [ NumClients-1:0][QuarterW-1:0] cost_o
);

  localparam int unsigned LaneW = $clog2(NumSources);
  localparam int unsigned DivW = ChipW + 1;
  localparam int unsigned StepW = $clog2(DivW);
  localparam int unsigned SumW = QuarterW + 1;
  localparam logic [ChipW-1:0] MinPrimLenM1 = ChipW'(63);
  localparam logic [ChipW-1:0] MinDumpLenM1 = ChipW'(31);
  localparam logic [TapsW-1:0] MinTaps = TapsW'(2);
  localparam logic [TapsW-1:0] MaxTaps = TapsW'(4);

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [PhaseCountW-1:0] phase_count_t;
  typedef logic [QuarterW-1:0] quarter_t;

  // Lanes
  logic any_cmd;
  logic take;
  logic [LaneW-1:0] grant_lane;
  cmd_t grant_cmd;

  // Executor
  exec_state_e state_q;
  exec_state_e state_d;
  cmd_t op_q;
  logic [LaneW-1:0] op_lane_q;
  chan_t chan;
  chan_reg_e word;
  logic owner;
  logic owner_q;
  chan_t chan_next;
  logic chan_enabled;
  logic chan_decim;
  phase_t chan_phase;
  gen_t chan_gen;
  logic chan_busy;
  logic bad_owner;
  logic stale;
  logic wrong_mode;
  logic unused_source;
  logic word_matches;
  logic respond;
  admit_e status;
  reg_t data;
  reg_t state_image;
  ctx_word_t merged_q;
  logic [NumChannels-1:0] closed_q;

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
  logic [NumClients-1:0] over_quota;
  logic over_total;
  logic over_quota_q;
  logic over_total_q;
  phase_t [NumClients-1:0] best_phase;
  phase_t best_phase_q;

  // Budget
  logic enable_commit;
  logic disable_commit;
  quarter_t [NumClients-1:0] cost;
  logic [SumW-1:0] total;
  logic [NumClients-1:0][PhaseCountW*NumPhases-1:0] phase_count;
  logic [NumClients-1:0] balancing;
  logic [NumClients-1:0] planning;
  logic [NumChannels-1:0] enabled;
  logic [NumChannels-1:0] decim;
  phase_t [NumChannels-1:0] phase;
  gen_t [NumChannels-1:0] gen;

  // Response register
  logic [NumSources-1:0] rsp_valid_q;
  rsp_t rsp_q;

  sx_sched_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (cmd_valid_i),
      .cmd_ready_o (cmd_ready_o),
      .cmd_i       (cmd_i),
      .any_o       (any_cmd),
      .take_i      (take),
      .grant_lane_o(grant_lane),
      .grant_cmd_o (grant_cmd)
  );

  assign take = state_q == ExecIdle && ctx_ready_i && any_cmd;

  // Channel lookups
  // The lane index is the source, so the command's own source field is only
  // checked at intake. Search configuration writes and enables carry no
  // generation.
  assign unused_source = ^op_q.src;
  assign chan = op_q.chan;
  assign word = op_q.word;
  assign owner = owner_q;
  assign chan_busy = chan_enabled || in_engine_i[chan];
  assign bad_owner = op_q.client != owner;
  assign stale = op_q.gen != chan_gen && (op_lane_q == LaneW'(SrcLoop) ||
      (op_lane_q == LaneW'(SrcSearch) && op_q.op == OpCtlWrite));
  assign wrong_mode = (op_lane_q == LaneW'(SrcLoop)) != (chan_enabled && closed_q[chan]);
  assign word_matches = reg_stored(
      word
  ) && reg_is_cfg(
      word
  ) == (op_q.op == OpCfgWrite || op_q.op == OpCfgRead);
  assign charge = new_decim_q ? QuarterW'(DecimatedCost) : QuarterW'(FullRateCost);

  always_comb begin
    state_image = '0;
    state_image[0] = chan_enabled;
    state_image[1] = in_engine_i[chan] && !chan_enabled;
    state_image[5:2] = chan_gen;
    state_image[7:6] = chan_decim ? chan_phase : '0;
  end

  // Executor
  always_comb begin
    state_d        = state_q;
    respond        = 1'b0;
    status         = AdmitAccepted;
    data           = '0;
    ctx_read_o     = 1'b0;
    ctx_write_o    = 1'b0;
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
              if (!word_matches || reg_reserved_set(word, op_q.data[31:28])) begin
                respond = 1'b1;
                status  = AdmitRefused;
              end else if (reg_is_structural(word) && chan_busy) begin
                respond = 1'b1;
                status  = AdmitBusy;
              end else if (op_q.op == OpCtlWrite && wrong_mode) begin
                respond = 1'b1;
                status  = AdmitStale;
              end else begin
                ctx_read_o = 1'b1;
                if (ctx_read_gnt_i) begin
                  state_d = ExecMerge;
                end
              end
            end

            OpCfgRead, OpCtlRead: begin
              if (!word_matches) begin
                respond = 1'b1;
                status  = AdmitRefused;
              end else begin
                ctx_read_o = 1'b1;
                if (ctx_read_gnt_i) begin
                  state_d = ExecCapture;
                end
              end
            end

            // A decimated disable waits out its client's planning, so the
            // moves are planned from counts that no command changes under them.
            OpDisable: begin
              if (!chan_enabled) begin
                respond = 1'b1;
                status  = AdmitBusy;
              end else if (!(chan_decim && planning[owner])) begin
                respond        = 1'b1;
                disable_commit = 1'b1;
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
                ctx_read_o = 1'b1;
                if (ctx_read_gnt_i) begin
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
            data    = reg_image(word, ctx_cfg_i, ctx_ctl_i);
          end
          default: begin
            capture = 1'b1;
            state_d = ExecDivide;
          end
        endcase
      end

      ExecMerge: begin
        state_d = ExecWrite;
      end

      ExecWrite: begin
        ctx_write_o = 1'b1;
        respond     = ctx_write_done_i;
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
        end else if (over_quota_q) begin
          status = AdmitOverQuota;
        end else if (over_total_q) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ExecIdle;
      op_q      <= '0;
      op_lane_q <= '0;
    end else begin
      state_q <= state_d;
      if (take) begin
        op_q      <= grant_cmd;
        op_lane_q <= grant_lane;
      end
    end
  end

  // Channel owner
  // The owner is formed a cycle early from the next channel and the next
  // split, so the commits see a flop rather than the split compare.
  assign chan_next = take ? grant_cmd.chan : op_q.chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= 1'b1;
    end else begin
      owner_q <= {1'b0, chan_next} >= chan_split_next_i;
    end
  end

  // Read-modify-write
  always_ff @(posedge clk_i) begin
    if (state_q == ExecMerge) begin
      merged_q <= reg_merge(word, ctx_words_i[reg_word(word)], op_q.data);
    end
  end

  assign ctx_chan_o        = chan;
  assign ctx_write_index_o = reg_word(word);
  assign ctx_write_data_o  = merged_q;
  assign ctx_write_carr_o  = word == RegFreqHi;
  assign ctx_write_slew_o  = word == RegSlew;
  assign enable_set_o      = enable_commit;

  // Loop mode mirror of LOOP[0]
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
    end else if (state_q == ExecWrite && ctx_write_done_i && word == RegLoop) begin
      closed_q[chan] <= op_q.data[0];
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

  // Least loaded phase, lowest number on a tie
  function automatic phase_t least_loaded(phase_count_t [NumPhases-1:0] counts);
    phase_t low_pair;
    phase_t high_pair;
    low_pair  = counts[1] < counts[0] ? phase_t'(1) : phase_t'(0);
    high_pair = counts[3] < counts[2] ? phase_t'(3) : phase_t'(2);
    return counts[high_pair] < counts[low_pair] ? high_pair : low_pair;
  endfunction

  // Admission checks of both clients
  // We check both clients from the budget's flops and let the owner pick the
  // result, which keeps the owner flop off the adders and compares.
  for (genvar k = 0; k < NumClients; k++) begin : gen_client_checks
    assign over_quota[k] = SumW'(cost[k]) + SumW'(charge) > SumW'(quota_i[k]);
    assign best_phase[k] = least_loaded(phase_count[k]);
  end

  assign over_total = total + SumW'(charge) > SumW'(TotalQuarters);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_fail_q <= 1'b0;
      dividend_q   <= '0;
      divisor_q    <= '0;
      remainder_q  <= '0;
      step_q       <= '0;
      new_decim_q  <= 1'b0;
      over_quota_q <= 1'b0;
      over_total_q <= 1'b0;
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
      over_quota_q <= over_quota[owner];
      over_total_q <= over_total;
      best_phase_q <= best_phase[owner];
    end
  end

  sx_sched_budget u_budget (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chan_split_i    (chan_split_i),
      .lookup_i        (take),
      .lookup_chan_i   (grant_cmd.chan),
      .chan_i          (chan),
      .owner_i         (owner),
      .enable_commit_i (enable_commit),
      .enable_decim_i  (new_decim_q),
      .enable_phase_i  (best_phase_q),
      .disable_commit_i(disable_commit),
      .round_start_i   (round_start_i),
      .round_phase_i   (round_phase_i),
      .short_issue_i   (short_issue_i),
      .issue_chan_i    (issue_chan_i),
      .writeback_i     (writeback_i),
      .writeback_chan_i(writeback_chan_i),
      .enabled_o       (enabled),
      .decim_o         (decim),
      .phase_o         (phase),
      .gen_o           (gen),
      .chan_enabled_o  (chan_enabled),
      .chan_decim_o    (chan_decim),
      .chan_phase_o    (chan_phase),
      .chan_gen_o      (chan_gen),
      .phase_count_o   (phase_count),
      .cost_o          (cost),
      .total_o         (total),
      .balancing_o     (balancing),
      .planning_o      (planning),
      .short_armed_o   (short_armed_o),
      .short_chan_o    (short_chan_o)
  );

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

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign enabled_o    = enabled;
  assign decim_o      = decim;
  assign phase_o      = phase;
  assign gen_o        = gen;
  assign first_set_o  = enable_commit;
  assign first_chan_o = chan;
  assign cost_o       = cost;

  `SX_ASSERT(OneResponse, $onehot0(rsp_valid_o))
  `SX_ASSERT(OwnerFollowsSplit, owner_q == ({1'b0, chan} >= chan_split_i))
  `SX_ASSERT(Client0WithinQuota, cost[0] <= quota_i[0])
  `SX_ASSERT(Client1WithinQuota, cost[1] <= quota_i[1])
  `SX_ASSERT(EnableOfIdleChannel, enable_commit |-> !enabled[chan] && !in_engine_i[chan])
  `SX_ASSERT(EnableWhenLocked, enable_commit |-> locked_i)
  `SX_ASSERT(
      ControlWriteOwned,
      state_q == ExecWrite && op_q.op == OpCtlWrite |-> (op_lane_q == LaneW'(SrcLoop)) == (enabled[chan] && closed_q[chan]))
  `SX_ASSERT(WriteFollowsMerge, state_q == ExecMerge |=> state_q == ExecWrite)

  // The owner's cost and quota hold still through an enable, so its quota
  // check is exact. The total can only fall in that time.
  `SX_ASSERT(
      QuotaCheckCurrent,
      state_q == ExecAdmit |-> over_quota_q == (SumW'(cost[owner]) + SumW'(charge) > SumW'(quota_i[owner])))
  `SX_ASSERT(
      TotalCheckSafe,
      state_q == ExecAdmit && !over_total_q |-> total + SumW'(charge) <= SumW'(TotalQuarters))
  `SX_ASSERT_KNOWN(ResponseKnown, rsp_valid_o)

endmodule
