// Cover points of the code discriminator's case table

`include "sx_assert.svh"

module sx_cover_disc
  import sx_pkg::*;
  import sx_disc_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_i,
    input logic [NumTaps-1:0][UW-1:0] env_i,
    input logic [  TapsW-1:0]         taps_n_i,
    input logic [        5:0]         eps_i,
    input logic                       done_o
);

`ifdef SX_ASSERTIONS_ON
  localparam int unsigned Centre = NumTaps / 2;

  typedef logic [UW-1:0] env_t;
  typedef logic [UW+6:0] product_t;

  // Case of the table, written from the method rather than the datapath
  typedef struct packed {
    logic [3:0] code_case;
    logic       eps_exact;
    logic       between_right;
    logic       between_left;
    logic       beyond_right;
    logic       beyond_left;
  } verdict_t;

  function automatic verdict_t classify(logic [NumTaps-1:0][UW-1:0] env, int n, logic [5:0] eps);
    verdict_t v;
    int left;
    int right;
    int m;
    int t;
    env_t top;
    logic fails;
    v = '0;
    left = Centre - n;
    right = Centre + n;
    m = left;
    top = env[left];
    for (int k = left + 1; k <= right; k++) begin
      if (env[k] > top) begin
        top = env[k];
        m   = k;
      end
    end
    if (top == '0) return v;

    // Epsilon test on the tap one chip inside the near edge
    t = m >= right - 1 ? right - 4 : left + 4;
    fails = product_t'(env[t]) * 64 < product_t'(eps) * product_t'(top);
    v.eps_exact = (m >= right - 1 || m <= left + 1) && env[t] != '0 &&
        product_t'(env[t]) * 64 == product_t'(eps) * product_t'(top);

    if (m >= right - 1) begin
      if (fails) v.code_case = 4'd1;
      else if (m == right) v.code_case = 4'd2;
      else if (env[right] > env[right-2]) v.code_case = 4'd3;
      else v.code_case = 4'd4;
    end else if (m <= left + 1) begin
      if (fails) v.code_case = 4'd10;
      else if (m == left) v.code_case = 4'd9;
      else if (env[left] > env[left+2]) v.code_case = 4'd8;
      else v.code_case = 4'd7;
    end else if (env[m+1] > env[m-1] || (env[m+1] == env[m-1] && m < Centre)) begin
      v.code_case = 4'd5;
    end else begin
      v.code_case = 4'd6;
    end

    // Peak between the two edge taps: those two are the largest of the array
    v.between_right = m >= right - 1;
    v.between_left  = m <= left + 1;
    for (int k = left; k <= right; k++) begin
      if (k < right - 1 && env[k] >= env[right] && env[k] >= env[right-1]) v.between_right = 1'b0;
      if (k > left + 1 && env[k] >= env[left] && env[k] >= env[left+1]) v.between_left = 1'b0;
    end

    // Peak beyond the edge tap: the virtual correlator outside the array is
    // at least the tap inside it
    v.beyond_right = m == right &&
        (UW + 2)'(env[right-2]) + (UW + 2)'(env[right]) >= (UW + 2)'(2 * env[right-1]);
    v.beyond_left = m == left &&
        (UW + 2)'(env[left+2]) + (UW + 2)'(env[left]) >= (UW + 2)'(2 * env[left+1]);
    return v;
  endfunction

  logic busy_q;
  logic [2:0] n_q;
  verdict_t verdict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      n_q <= '0;
      verdict_q <= '0;
    end else begin
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        n_q <= 3'(taps_n_i);
        verdict_q <= classify(
            env_i, int'(taps_n_i) < 2 ? 2 : int'(taps_n_i) > 4 ? 4 : int'(taps_n_i), eps_i
        );
      end
      if (done_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  logic result;
  assign result = done_o && busy_q;

  // Every case of the table at every N
  `define SX_CASE_AT(n, c) (result && n_q == 3'(n) && verdict_q.code_case == 4'(c))
  `SX_COVER(Case0N2, `SX_CASE_AT(2, 0))
  `SX_COVER(Case1N2, `SX_CASE_AT(2, 1))
  `SX_COVER(Case2N2, `SX_CASE_AT(2, 2))
  `SX_COVER(Case3N2, `SX_CASE_AT(2, 3))
  `SX_COVER(Case4N2, `SX_CASE_AT(2, 4))
  `SX_COVER(Case5N2, `SX_CASE_AT(2, 5))
  `SX_COVER(Case6N2, `SX_CASE_AT(2, 6))
  `SX_COVER(Case7N2, `SX_CASE_AT(2, 7))
  `SX_COVER(Case8N2, `SX_CASE_AT(2, 8))
  `SX_COVER(Case9N2, `SX_CASE_AT(2, 9))
  `SX_COVER(Case10N2, `SX_CASE_AT(2, 10))
  `SX_COVER(Case0N3, `SX_CASE_AT(3, 0))
  `SX_COVER(Case1N3, `SX_CASE_AT(3, 1))
  `SX_COVER(Case2N3, `SX_CASE_AT(3, 2))
  `SX_COVER(Case3N3, `SX_CASE_AT(3, 3))
  `SX_COVER(Case4N3, `SX_CASE_AT(3, 4))
  `SX_COVER(Case5N3, `SX_CASE_AT(3, 5))
  `SX_COVER(Case6N3, `SX_CASE_AT(3, 6))
  `SX_COVER(Case7N3, `SX_CASE_AT(3, 7))
  `SX_COVER(Case8N3, `SX_CASE_AT(3, 8))
  `SX_COVER(Case9N3, `SX_CASE_AT(3, 9))
  `SX_COVER(Case10N3, `SX_CASE_AT(3, 10))
  `SX_COVER(Case0N4, `SX_CASE_AT(4, 0))
  `SX_COVER(Case1N4, `SX_CASE_AT(4, 1))
  `SX_COVER(Case2N4, `SX_CASE_AT(4, 2))
  `SX_COVER(Case3N4, `SX_CASE_AT(4, 3))
  `SX_COVER(Case4N4, `SX_CASE_AT(4, 4))
  `SX_COVER(Case5N4, `SX_CASE_AT(4, 5))
  `SX_COVER(Case6N4, `SX_CASE_AT(4, 6))
  `SX_COVER(Case7N4, `SX_CASE_AT(4, 7))
  `SX_COVER(Case8N4, `SX_CASE_AT(4, 8))
  `SX_COVER(Case9N4, `SX_CASE_AT(4, 9))
  `SX_COVER(Case10N4, `SX_CASE_AT(4, 10))
  `undef SX_CASE_AT

  `SX_COVER(PeakBetweenEdgeTapsRight, result && verdict_q.between_right)
  `SX_COVER(PeakBetweenEdgeTapsLeft, result && verdict_q.between_left)
  `SX_COVER(PeakBeyondEdgeRight, result && verdict_q.beyond_right)
  `SX_COVER(PeakBeyondEdgeLeft, result && verdict_q.beyond_left)
  `SX_COVER(EpsilonMetExactly, result && verdict_q.eps_exact)
`endif

endmodule

bind sx_disc_code sx_cover_disc u_cover_disc (.*);
