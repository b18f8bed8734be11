// Weighted deficit round robin between the two job queues, in core cycles.
// A pick offers the turn first to the client that was not served last and
// serves the first backlogged client whose deficit is not negative, and when
// none qualifies every backlogged client gets its quantum. The served job's
// price is taken off its deficit in the next cycle, and the datapath's stage
// starts are taken off what the job may still get back. At the job's end the
// rest is refunded, the idle clients pay off their debt one cycle later, and
// only then is the next pick made.

`include "sx_assert.svh"

module sx_search_wdrr
  import sx_pkg::*;
  import sx_search_pkg::*;
#(
    // Sizes of the search unit, smaller only in the proof of the wait bound
    parameter int unsigned CostW = sx_search_pkg::CostW,
    parameter int unsigned PassCostW = sx_search_pkg::PassCostW,
    parameter int unsigned DeficitW = sx_search_pkg::DeficitW,
    parameter int unsigned MaxJobCost = sx_search_pkg::MaxJobCost,
    parameter int unsigned RefineSetup = sx_search_pkg::RefineSetup,
    parameter int unsigned FinePrice = sx_search_pkg::FinePrice,
    parameter type cost_t = logic [CostW-1:0],
    parameter type pass_cost_t = logic [PassCostW-1:0],
    parameter type deficit_t = logic signed [DeficitW-1:0]
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic       [NumClients-1:0][7:0] weight_i,
    input  logic       [NumClients-1:0]      backlog_i,
    input  logic       [NumClients-1:0]      more_i,
    input  cost_t      [NumClients-1:0]      cost_i,
    input  cost_t      [NumClients-1:0]      price_i,
    input  pass_cost_t [NumClients-1:0]      pass_i,
    input  logic                             stage_valid_i,
    input  stage_e                           stage_i,
    input  logic                             boundary_i,
    input  logic                             pick_i,
    output logic                             grant_o,
    output logic                             grant_client_o,
    output deficit_t   [NumClients-1:0]      deficit_o
);

  localparam int unsigned QuantumW = DeficitW - 1;
  localparam int unsigned RefineW = PassCostW + 2;

  // One level of full adders, carry word above the sum word
  function automatic logic [2*QuantumW-1:0] carry_save(
      logic [QuantumW-1:0] a, logic [QuantumW-1:0] b, logic [QuantumW-1:0] c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  deficit_t [NumClients-1:0] deficit_q;
  deficit_t [NumClients-1:0] deficit_d;
  logic [NumClients-1:0][QuantumW-1:0] quantum_q;
  logic last_q;
  logic last_d;
  logic grant;
  logic grant_client;
  logic [NumClients-1:0] eligible;
  logic first;
  logic second;
  logic settle;
  deficit_t [NumClients-1:0] paid;
  deficit_t spent;
  deficit_t refunded;
  logic spend_q;
  logic spend_client_q;
  logic spend_more_q;
  cost_t spend_cost_q;
  logic payoff_q;

  // Refund bookkeeping of the job in service
  cost_t left_q;
  pass_cost_t pass_q;
  logic [RefineW-1:0] refine_passes_q;
  logic [RefineW-1:0] refine_q;
  cost_t stage_cost;

  // Quantum per client, a weight of zero counts as one
  // The weight is registered off the port, its eight multiples of the job
  // bound are reduced to a sum and a carry word in the next cycle, and the
  // two are added in the third. A new weight therefore takes effect three
  // cycles after it is written.
  logic [NumClients-1:0][7:0] weight_q;
  logic [NumClients-1:0][QuantumW-1:0] quantum_sum_q;
  logic [NumClients-1:0][QuantumW-1:0] quantum_carry_q;
  logic [NumClients-1:0][QuantumW-1:0] quantum_sum;
  logic [NumClients-1:0][QuantumW-1:0] quantum_carry;
  logic [NumClients-1:0][QuantumW-1:0] quantum;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      logic [7:0][QuantumW-1:0] term;
      logic [QuantumW-1:0] sum_a;
      logic [QuantumW-1:0] carry_a;
      logic [QuantumW-1:0] sum_b;
      logic [QuantumW-1:0] carry_b;
      logic [QuantumW-1:0] sum_c;
      logic [QuantumW-1:0] carry_c;
      logic [QuantumW-1:0] sum_d;
      logic [QuantumW-1:0] carry_d;
      logic [QuantumW-1:0] sum_e;
      logic [QuantumW-1:0] carry_e;
      for (int k = 0; k < 8; k++) begin
        term[k] = weight_q[c][k] ? QuantumW'(MaxJobCost) << k : '0;
      end

      // Carry-save tree, eight terms to two
      {carry_a, sum_a} = carry_save(term[0], term[1], term[2]);
      {carry_b, sum_b} = carry_save(term[3], term[4], term[5]);
      {carry_c, sum_c} = carry_save(sum_a, carry_a, sum_b);
      {carry_d, sum_d} = carry_save(carry_b, term[6], term[7]);
      {carry_e, sum_e} = carry_save(sum_c, carry_c, sum_d);
      {quantum_carry[c], quantum_sum[c]} = carry_save(sum_e, carry_e, carry_d);
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_quantum
    sx_search_add_select #(
        .Width(QuantumW)
    ) u_quantum (
        .a_i    (quantum_sum_q[c]),
        .b_i    (quantum_carry_q[c]),
        .carry_i(1'b0),
        .sum_o  (quantum[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q        <= '0;
      quantum_sum_q   <= '0;
      quantum_carry_q <= '0;
      quantum_q       <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        weight_q[c]        <= weight_i[c] == '0 ? 8'd1 : weight_i[c];
        quantum_sum_q[c]   <= quantum_sum[c];
        quantum_carry_q[c] <= quantum_carry[c];
        quantum_q[c]       <= quantum[c];
      end
    end
  end

  // Turn order
  // No pick in the cycle of a job end or the cycle after it, so that every
  // pick sees the refund and the idle pay-off of the job before it.
  assign settle = boundary_i || payoff_q;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      eligible[c] = backlog_i[c] && !deficit_q[c][DeficitW-1];
    end
    first = !last_q;
    second = last_q;
    grant = 1'b0;
    grant_client = first;
    if (pick_i && !settle) begin
      if (eligible[first]) begin
        grant = 1'b1;
        grant_client = first;
      end else if (eligible[second]) begin
        grant = 1'b1;
        grant_client = second;
      end
    end
  end

  // Deficit update, one add per cycle
  // Each add is a carry-select adder of three 12-bit blocks, because a
  // 36-bit ripple with its select and credit test does not fit the cycle.
  deficit_t [NumClients-1:0] gain;
  deficit_t spend_addend;
  deficit_t spend_deficit;
  logic [NumClients-1:0] in_debt;
  logic catch_up;

  // Quantum round in the pay-off cycle
  // When an idle client pays off debt while no backlogged client qualifies,
  // the backlogged clients gain their quantum in the same cycle, each on its
  // own adder. Otherwise a client whose next job is queued just in time for
  // the pick would be served on the cleared debt at every job end and hold
  // the other off without bound.
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      in_debt[c] = deficit_q[c][DeficitW-1];
    end
  end

  assign catch_up = (~backlog_i & in_debt) != '0 && backlog_i != '0 && eligible == '0;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      gain[c] = DeficitW'(quantum_q[c]);
    end
    spend_deficit = deficit_q[spend_client_q];
    spend_addend  = ~DeficitW'(spend_cost_q);
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_paid
    sx_search_add_select u_paid (
        .a_i    (deficit_q[c]),
        .b_i    (gain[c]),
        .carry_i(1'b0),
        .sum_o  (paid[c])
    );
  end

  sx_search_add_select u_spent (
      .a_i    (spend_deficit),
      .b_i    (spend_addend),
      .carry_i(1'b1),
      .sum_o  (spent)
  );

  sx_search_add_select u_refunded (
      .a_i    (spend_deficit),
      .b_i    (DeficitW'(left_q)),
      .carry_i(1'b0),
      .sum_o  (refunded)
  );

  always_comb begin
    deficit_d = deficit_q;
    last_d = last_q;
    if (spend_q) begin
      deficit_d[spend_client_q] = spent;
      if (!spend_more_q && !spent[DeficitW-1]) begin
        deficit_d[spend_client_q] = '0;
      end
    end else if (boundary_i) begin
      deficit_d[spend_client_q] = refunded;
    end else if (payoff_q) begin
      // An idle client pays off one quantum of debt and keeps no credit
      for (int c = 0; c < NumClients; c++) begin
        if (!backlog_i[c]) begin
          deficit_d[c] = deficit_q[c][DeficitW-1] && paid[c][DeficitW-1] ? paid[c] : '0;
        end else if (catch_up) begin
          deficit_d[c] = paid[c];
        end
      end
    end else if (grant) begin
      last_d = grant_client;
    end else if (pick_i && backlog_i != '0) begin
      for (int c = 0; c < NumClients; c++) begin
        if (backlog_i[c]) begin
          deficit_d[c] = paid[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      last_q    <= 1'b1;
      spend_q   <= 1'b0;
      payoff_q  <= 1'b0;
    end else begin
      deficit_q <= deficit_d;
      last_q    <= last_d;
      spend_q   <= grant;
      payoff_q  <= boundary_i;
    end
  end

  // Price of the granted job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spend_client_q <= 1'b0;
      spend_more_q   <= 1'b0;
      spend_cost_q   <= '0;
    end else if (grant) begin
      spend_client_q <= grant_client;
      spend_more_q   <= more_i[grant_client];
      spend_cost_q   <= cost_i[grant_client];
    end
  end

  // What the job in service can still get back
  // The refinement price is formed in the two cycles after the grant, long
  // before the first refinement pass can start.
  always_comb begin
    unique case (stage_i)
      StageGrid: stage_cost = CostW'(pass_q);
      StageRefine: stage_cost = CostW'(refine_q);
      default: stage_cost = CostW'(FinePrice);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q          <= '0;
      pass_q          <= '0;
      refine_passes_q <= '0;
      refine_q        <= '0;
    end else begin
      if (grant) begin
        left_q <= price_i[grant_client];
        pass_q <= pass_i[grant_client];
      end else if (stage_valid_i) begin
        left_q <= left_q - stage_cost;
      end
      refine_passes_q <= RefineW'(pass_q) + RefineW'({pass_q, 1'b0});
      refine_q        <= refine_passes_q + RefineW'(RefineSetup);
    end
  end

  assign grant_o        = grant;
  assign grant_client_o = grant_client;
  assign deficit_o      = deficit_q;

  // Invariants
  `SX_ASSERT(GrantBacklogged, grant_o |-> backlog_i[grant_client_o])
  `SX_ASSERT(SpendAlone, spend_q |-> !pick_i && !boundary_i && !stage_valid_i)
  `SX_ASSERT(GrantNotInDebt, grant_o |-> !deficit_q[grant_client_o][DeficitW-1])
  `SX_ASSERT(NoGrantWhileSettling, settle |-> !grant_o)
  `SX_ASSERT(GrantSeesSettledDeficits, grant_o |-> deficit_d == deficit_q)
  `SX_ASSERT(StageWhileRunning, stage_valid_i |-> !pick_i && !boundary_i)
  `SX_ASSERT(StageWithinPrice, stage_valid_i |-> stage_cost <= left_q)
  `SX_ASSERT(RefundWithinCharge, boundary_i |-> left_q <= spend_cost_q)
  `SX_ASSERT(
      RefinePriced,
      stage_valid_i && stage_i == StageRefine |-> refine_q == RefineW'(pass_q) * RefineW'(3) + RefineW'(RefineSetup))
  `SX_ASSERT(DebtBounded, deficit_q[0] >= -$signed(DeficitW'(MaxJobCost))
             && deficit_q[1] >= -$signed(DeficitW'(MaxJobCost)))
  `SX_ASSERT(CreditBounded, deficit_q[0] <= $signed(DeficitW'(quantum_q[0]))
             && deficit_q[1] <= $signed(DeficitW'(quantum_q[1])))
  `SX_ASSERT(CatchUpClearsDebt, payoff_q && catch_up |=> ($past(backlog_i) & in_debt) == '0)
  `SX_ASSERT_KNOWN(GrantKnown, grant_o)
  `SX_ASSERT_KNOWN(DeficitKnown, deficit_q)

`ifdef SX_ASSERTIONS_ON
  // Wait bound
  // While a backlogged client waits, we add up the other client's charges
  // less its refunds. The other is granted only while that sum is below its
  // quantum, so the waiting client is served before the other has been
  // charged its quantum and one maximal job.
  localparam int unsigned ChargeW = DeficitW + 2;

  typedef logic signed [ChargeW-1:0] charge_t;

  logic [NumClients-1:0] waiting_q;
  charge_t charge_q[NumClients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      for (int c = 0; c < NumClients; c++) begin
        charge_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        waiting_q[c] <= backlog_i[c] && !(grant && grant_client == c[0]);
        if (!waiting_q[c]) begin
          charge_q[c] <= '0;
        end else begin
          charge_q[c] <= charge_q[c] +
              (spend_q && spend_client_q != c[0] ? charge_t'(spend_cost_q) : '0) -
              (boundary_i && spend_client_q != c[0] ? charge_t'(left_q) : '0);
        end
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_wait
    `SX_ASSERT(PassedBelowQuantum, waiting_q[c] && backlog_i[c] && grant && grant_client != 1'(c) |->
                                   charge_q[c] < $signed(charge_t'(quantum_q[1-c])))
    `SX_ASSERT(WaitWithinBound, waiting_q[c] |->
                                charge_q[c] < $signed(charge_t'(quantum_q[1-c]) + charge_t'(MaxJobCost)))
  end
`endif

endmodule
