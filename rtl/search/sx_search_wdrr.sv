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
(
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        quantum_q[c] <= QuantumW'(weight_i[c] == '0 ? 8'd1 : weight_i[c]) * QuantumW'(MaxJobCost);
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
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      paid[c] = deficit_q[c] + DeficitW'(quantum_q[c]);
    end
    spent = deficit_q[spend_client_q] - DeficitW'(spend_cost_q);
    refunded = deficit_q[spend_client_q] + DeficitW'(left_q);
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
          deficit_d[c] = paid[c][DeficitW-1] ? paid[c] : '0;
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
  `SX_ASSERT_KNOWN(GrantKnown, grant_o)
  `SX_ASSERT_KNOWN(DeficitKnown, deficit_q)

endmodule
