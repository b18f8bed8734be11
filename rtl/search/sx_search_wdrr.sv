// Weighted deficit round robin between the two job queues, in cost steps.
// A pick offers the turn first to the client that was not served last and
// serves the first backlogged client whose deficit is not negative. When no
// backlogged client qualifies, every backlogged client gets its quantum and
// the pick tries again in the next cycle. The served job's cost is taken off
// the deficit one cycle after the grant, while the job is being issued.

`include "sx_assert.svh"

module sx_search_wdrr
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic     [NumClients-1:0][7:0] weight_i,
    input  logic     [NumClients-1:0]      backlog_i,
    input  logic     [NumClients-1:0]      more_i,
    input  cost_t    [NumClients-1:0]      cost_i,
    input  logic                           boundary_i,
    input  logic                           pick_i,
    output logic                           grant_o,
    output logic                           grant_client_o,
    output deficit_t [NumClients-1:0]      deficit_o
);

  localparam int unsigned QuantumW = CostW + 8;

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
  deficit_t [NumClients-1:0] paid;
  deficit_t spent;
  logic spend_q;
  logic spend_client_q;
  logic spend_more_q;
  cost_t spend_cost_q;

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
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      eligible[c] = backlog_i[c] && !deficit_q[c][DeficitW-1];
    end
    first = !last_q;
    second = last_q;
    grant = 1'b0;
    grant_client = first;
    if (pick_i && !boundary_i) begin
      if (eligible[first]) begin
        grant = 1'b1;
        grant_client = first;
      end else if (eligible[second]) begin
        grant = 1'b1;
        grant_client = second;
      end
    end
  end

  // Deficit update
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      paid[c] = deficit_q[c] + DeficitW'(quantum_q[c]);
    end
    spent = deficit_q[spend_client_q] - DeficitW'(spend_cost_q);
    deficit_d = deficit_q;
    last_d = last_q;
    if (spend_q) begin
      deficit_d[spend_client_q] = spent;
      if (!spend_more_q && !spent[DeficitW-1]) begin
        deficit_d[spend_client_q] = '0;
      end
    end else if (boundary_i) begin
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
          deficit_d[c] = deficit_q[c] + DeficitW'(quantum_q[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      last_q    <= 1'b1;
      spend_q   <= 1'b0;
    end else begin
      deficit_q <= deficit_d;
      last_q    <= last_d;
      spend_q   <= grant;
    end
  end

  // Cost of the granted job
  always_ff @(posedge clk_i) begin
    if (grant) begin
      spend_client_q <= grant_client;
      spend_more_q   <= more_i[grant_client];
      spend_cost_q   <= cost_i[grant_client];
    end
  end

  assign grant_o        = grant;
  assign grant_client_o = grant_client;
  assign deficit_o      = deficit_q;

  // Invariants
  `SX_ASSERT(GrantBacklogged, grant_o |-> backlog_i[grant_client_o])
  `SX_ASSERT(SpendAlone, spend_q |-> !pick_i && !boundary_i)
  `SX_ASSERT(GrantNotInDebt, grant_o |-> !deficit_q[grant_client_o][DeficitW-1])
  `SX_ASSERT(DebtBounded, deficit_q[0] >= -$signed(DeficitW'(MaxJobCost))
             && deficit_q[1] >= -$signed(DeficitW'(MaxJobCost)))
  `SX_ASSERT_KNOWN(GrantKnown, grant_o)

endmodule
