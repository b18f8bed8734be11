// Correlator-array code discriminator. From the tap envelopes of one interval
// we pick the case of the table, gather the four fit nodes (with a virtual
// node at either edge) or the two taps of the outer cases, ask the shared
// divider for the one quotient, and turn it into the code error. Envelopes
// and the peak must hold still from start_i until done_o.

`include "sx_assert.svh"

module sx_disc_code
  import sx_pkg::*;
  import sx_disc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       start_i,
    input logic [NumTaps-1:0][UW-1:0] env_i,
    input logic [     UW-1:0]         peak_i,
    input logic [        3:0]         peak_tap_i,
    input logic [  TapsW-1:0]         taps_n_i,
    input logic [        5:0]         eps_i,

    output logic                    div_req_valid_o,
    input  logic                    div_req_ready_i,
    output div_req_t                div_req_o,
    input  logic                    div_rsp_valid_i,
    input  logic     [DivQuotW-1:0] div_rsp_quot_i,

    output logic               done_o,
    output logic        [ 3:0] code_case_o,
    output logic signed [15:0] code_err_o
);

  localparam int unsigned NodeW = UW + 2;
  localparam int unsigned SumW = UW + 4;
  localparam int unsigned TauW = 20;
  // The vertex is kept one output LSB (2^-12 chip) inside the interval, so a
  // peak held on a tap by the clamp still reports the side it lies on.
  localparam int unsigned FitLimit = (1 << 13) - (1 << 4);
  localparam int unsigned FitShift = 15;
  localparam int unsigned OuterShift = 16;

  typedef logic [UW-1:0] env_t;
  typedef logic signed [NodeW-1:0] node_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [TauW-1:0] tau_t;

  typedef enum logic [3:0] {
    StIdle,
    StSide,
    StCase,
    StNodes,
    StSums,
    StDiff,
    StRequest,
    StWait,
    StClamp,
    StTau,
    StRound
  } state_e;

  state_e state_q;

  // Taps in use and the side of the peak
  logic [2:0] n_q;
  logic [3:0] left_q;
  logic [3:0] right_q;
  logic [2:0] n_in;

  assign n_in = taps_n_i < 3'd2 ? 3'd2 : taps_n_i > 3'd4 ? 3'd4 : taps_n_i;

  function automatic env_t tap(logic [NumTaps-1:0][UW-1:0] env, logic [3:0] index);
    return index < 4'(NumTaps) ? env[index] : '0;
  endfunction

  // Taps that the table compares, picked from the peak's position
  logic [3:0] left_in;
  logic [3:0] right_in;
  logic on_right_in;
  env_t env_up;
  env_t env_down;
  env_t env_right;
  env_t env_right_inner;
  env_t env_left;
  env_t env_left_inner;
  env_t env_test;

  assign left_in         = 4'd4 - 4'(n_in);
  assign right_in        = 4'd4 + 4'(n_in);
  assign on_right_in     = peak_tap_i >= right_in - 4'd1;
  assign env_up          = tap(env_i, peak_tap_i + 4'd1);
  assign env_down        = tap(env_i, peak_tap_i - 4'd1);
  assign env_right       = tap(env_i, right_in);
  assign env_right_inner = tap(env_i, right_in - 4'd2);
  assign env_left        = tap(env_i, left_in);
  assign env_left_inner  = tap(env_i, left_in + 4'd2);
  assign env_test        = on_right_in ? tap(env_i, right_in - 4'd4) : tap(env_i, left_in + 4'd4);

  // Side of the peak, the eps product and the comparisons of the table
  logic on_right_q;
  logic on_left_q;
  logic all_zero_q;
  env_t test_q;
  logic [UW+5:0] eps_peak_q;
  logic right_wins_q;
  logic left_wins_q;
  logic inner_right_q;
  node_t edge_sum_right_q;
  node_t edge_sum_left_q;
  env_t next_right_q;
  env_t next_left_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      n_q <= n_in;
      left_q <= left_in;
      right_q <= right_in;
      on_right_q <= on_right_in;
      on_left_q <= peak_tap_i <= left_in + 4'd1;
      all_zero_q <= peak_i == '0;
      test_q <= env_test;
      eps_peak_q <= (UW + 6)'(eps_i) * (UW + 6)'(peak_i);
      right_wins_q <= env_right > env_right_inner;
      left_wins_q <= env_left > env_left_inner;
      inner_right_q <= env_up > env_down || (env_up == env_down && peak_tap_i < 4'(Prompt));
      edge_sum_right_q <= node_t'(env_right_inner) + node_t'(env_right);
      edge_sum_left_q <= node_t'(env_left_inner) + node_t'(env_left);
      next_right_q <= tap(env_i, right_in - 4'd1);
      next_left_q <= tap(env_i, left_in + 4'd1);
    end
  end

  // Case and interval
  logic [3:0] case_q;
  logic [3:0] low_q;
  logic virtual_right_q;
  logic virtual_left_q;
  logic outer_q;
  node_t virtual_node_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StSide) begin
      logic fails;
      fails = {test_q, 6'd0} < eps_peak_q;
      virtual_right_q <= 1'b0;
      virtual_left_q <= 1'b0;
      outer_q <= 1'b0;
      if (all_zero_q) begin
        case_q <= 4'd0;
        low_q  <= 4'(Prompt);
      end else if (on_right_q) begin
        if (fails) begin
          case_q  <= 4'd1;
          outer_q <= 1'b1;
        end else if (peak_tap_i == right_q || right_wins_q) begin
          case_q <= peak_tap_i == right_q ? 4'd2 : 4'd3;
          virtual_right_q <= 1'b1;
        end else begin
          case_q <= 4'd4;
        end
        low_q <= peak_tap_i == right_q || right_wins_q ? right_q - 4'd1 : right_q - 4'd2;
      end else if (on_left_q) begin
        if (fails) begin
          case_q  <= 4'd10;
          outer_q <= 1'b1;
        end else if (peak_tap_i == left_q || left_wins_q) begin
          case_q <= peak_tap_i == left_q ? 4'd9 : 4'd8;
          virtual_left_q <= 1'b1;
        end else begin
          case_q <= 4'd7;
        end
        low_q <= peak_tap_i == left_q || left_wins_q ? left_q : left_q + 4'd1;
      end else begin
        case_q <= inner_right_q ? 4'd5 : 4'd6;
        low_q  <= inner_right_q ? peak_tap_i : peak_tap_i - 4'd1;
      end
      virtual_node_q <= on_right_q ? edge_sum_right_q - node_t'(next_right_q) :
          edge_sum_left_q - node_t'(next_left_q);
    end
  end

  // Fit nodes V0 .. V3, or the two taps of cases 1 and 10 in V1 and V2
  node_t node_q[4];

  always_ff @(posedge clk_i) begin
    if (state_q == StCase) begin
      for (int index = 0; index < 4; index++) begin
        node_q[index] <= node_t'(tap(env_i, low_q - 4'd1 + 4'(index)));
      end
      if (virtual_right_q) begin
        node_q[3] <= virtual_node_q;
      end
      if (virtual_left_q) begin
        node_q[0] <= virtual_node_q;
      end
      if (outer_q && case_q == 4'd1) begin
        node_q[1] <= node_t'(tap(env_i, 4'(n_q) + 4'd1));
        node_q[2] <= node_t'(tap(env_i, 4'(n_q)));
      end
      if (outer_q && case_q == 4'd10) begin
        node_q[1] <= node_t'(tap(env_i, 4'd7 - 4'(n_q)));
        node_q[2] <= node_t'(tap(env_i, 4'd8 - 4'(n_q)));
      end
    end
  end

  // Numerator V2 - V1 and the denominator V1 + V2 - V0 - V3
  sum_t diff_q;
  sum_t inner_q;
  sum_t outer_sum_q;
  sum_t den_q;
  logic [SumW-1:0] magnitude_q;
  logic negative_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StNodes) begin
      diff_q      <= sum_t'(node_q[2]) - sum_t'(node_q[1]);
      inner_q     <= sum_t'(node_q[1]) + sum_t'(node_q[2]);
      outer_sum_q <= sum_t'(node_q[0]) + sum_t'(node_q[3]);
    end
    if (state_q == StSums) begin
      den_q       <= inner_q - outer_sum_q;
      magnitude_q <= diff_q < 0 ? SumW'(-diff_q) : SumW'(diff_q);
      negative_q  <= diff_q < 0;
    end
  end

  // One divide, unless the answer is already known
  logic need_divide_q;
  logic req_valid_q;
  logic [DivQuotW-1:0] quot_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StDiff) begin
      if (outer_q) begin
        div_req_o.num <= DivNumW'(magnitude_q) << OuterShift;
        div_req_o.den <= DivDenW'(peak_i);
        need_divide_q <= 1'b1;
      end else begin
        div_req_o.num <= DivNumW'(magnitude_q) << FitShift;
        div_req_o.den <= DivDenW'(den_q);
        need_divide_q <= !all_zero_q && den_q > 0 && magnitude_q != '0;
      end
      quot_q <= magnitude_q == '0 ? '0 : '1;
    end
    if (state_q == StWait && div_rsp_valid_i) begin
      quot_q <= div_rsp_quot_i;
    end
  end

  // Clamp, then the estimate in 2^-16 chip
  tau_t fraction_q;
  tau_t outer_tau_q;
  tau_t tau_q;
  tau_t outer_ratio;
  tau_t middle;

  assign outer_ratio = quot_q > DivQuotW'(1 << OuterShift) ? tau_t'(1 << OuterShift) :
      tau_t'(quot_q);
  assign middle = tau_t'(2 * int'(low_q) - 7) <<< 13;

  always_ff @(posedge clk_i) begin
    if (state_q == StClamp) begin
      fraction_q  <= quot_q > DivQuotW'(FitLimit) ? tau_t'(FitLimit) : tau_t'(quot_q);
      outer_tau_q <= outer_ratio * tau_t'(n_q);
    end
    if (state_q == StTau) begin
      if (all_zero_q) begin
        tau_q <= '0;
      end else if (outer_q) begin
        tau_q <= case_q == 4'd10 ? -outer_tau_q : outer_tau_q;
      end else begin
        tau_q <= negative_q ? middle - fraction_q : middle + fraction_q;
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      req_valid_q <= 1'b0;
      done_o      <= 1'b0;
      code_case_o <= '0;
      code_err_o  <= '0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        StIdle:  if (start_i) state_q <= StSide;
        StSide:  state_q <= StCase;
        StCase:  state_q <= StNodes;
        StNodes: state_q <= StSums;
        StSums:  state_q <= StDiff;
        StDiff:  state_q <= StRequest;
        StRequest: begin
          if (!need_divide_q) begin
            state_q <= StClamp;
          end else if (!req_valid_q) begin
            req_valid_q <= 1'b1;
          end else if (div_req_ready_i) begin
            req_valid_q <= 1'b0;
            state_q     <= StWait;
          end
        end
        StWait:  if (div_rsp_valid_i) state_q <= StClamp;
        StClamp: state_q <= StTau;
        StTau:   state_q <= StRound;
        StRound: begin
          code_err_o  <= 16'((tau_q + tau_t'(8)) >>> 4);
          code_case_o <= case_q;
          done_o      <= 1'b1;
          state_q     <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign div_req_valid_o = req_valid_q;

  `SX_ASSERT_KNOWN(StateKnown, state_q)
  `SX_ASSERT_KNOWN(RequestKnown, div_req_valid_o)
  `SX_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == StIdle)
  `SX_ASSERT(RequestHeld, div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable
                          (div_req_o))
  `SX_ASSERT(EnvelopesHeld, state_q != StIdle |-> $stable(env_i) && $stable(peak_i))
  `SX_ASSERT(DenominatorFits,
             state_q == StRequest && need_divide_q && !outer_q |-> den_q < (sum_t'(1) <<< DivDenW))
  `SX_ASSERT(CaseInRange, done_o |-> code_case_o <= 4'd10)

endmodule
