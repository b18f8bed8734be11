// Proof harness for the wait bound of sx_search_wdrr
//
// The environment, the deficit model and its invariants are those of the
// wdrr harness, which runs inside. We add, for each client, the other
// client's charges less its refunds since the client started to wait, and
// bound them by the other client's quantum and one maximal job.

module sx_search_wdrr_wait_formal
  import sx_pkg::*;
  import sx_search_pkg::*;
#(
    parameter int unsigned CostW = sx_search_pkg::CostW,
    parameter int unsigned PassCostW = sx_search_pkg::PassCostW,
    parameter int unsigned DeficitW = sx_search_pkg::DeficitW,
    parameter int unsigned MaxJobCost = sx_search_pkg::MaxJobCost,
    parameter int unsigned JobPrice = sx_search_pkg::JobPrice,
    parameter int unsigned RefineSetup = sx_search_pkg::RefineSetup,
    parameter int unsigned FinePrice = sx_search_pkg::FinePrice,
    parameter type cost_t = logic [CostW-1:0],
    parameter type pass_cost_t = logic [PassCostW-1:0]
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic       [NumClients-1:0][7:0] weight_i,
    input logic       [NumClients-1:0]      backlog_i,
    input logic       [NumClients-1:0]      more_i,
    input cost_t      [NumClients-1:0]      cost_i,
    input cost_t      [NumClients-1:0]      price_i,
    input pass_cost_t [NumClients-1:0]      pass_i,
    input logic                             stage_valid_i,
    input stage_e                           stage_i,
    input logic                             boundary_i,
    input logic                             pick_i
);

  // Two bits above the harness's model, so no sum of charges wraps
  localparam int unsigned ChargeW = DeficitW + 6;

  typedef logic signed [ChargeW-1:0] charge_t;

  localparam charge_t MaxJob = charge_t'(MaxJobCost);

  sx_search_wdrr_formal #(
      .CostW      (CostW),
      .PassCostW  (PassCostW),
      .DeficitW   (DeficitW),
      .MaxJobCost (MaxJobCost),
      .JobPrice   (JobPrice),
      .RefineSetup(RefineSetup),
      .FinePrice  (FinePrice)
  ) u_harness (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weight_i     (weight_i),
      .backlog_i    (backlog_i),
      .more_i       (more_i),
      .cost_i       (cost_i),
      .price_i      (price_i),
      .pass_i       (pass_i),
      .stage_valid_i(stage_valid_i),
      .stage_i      (stage_i),
      .boundary_i   (boundary_i),
      .pick_i       (pick_i)
  );

  // Grants, job records and deficits
  logic live;
  logic grant;
  logic grant_client;
  logic last;
  logic busy;
  logic spend;
  logic job_client;
  charge_t spend_cost;
  charge_t left;
  charge_t [NumClients-1:0] deficit;
  charge_t [NumClients-1:0] quantum;

  assign live         = u_harness.live;
  assign grant        = u_harness.grant;
  assign grant_client = u_harness.grant_client;
  assign last         = u_harness.u_wdrr.last_q;
  assign busy         = u_harness.busy_q;
  assign spend        = u_harness.spend_q;
  assign job_client   = u_harness.job_client_q;
  assign spend_cost   = charge_t'(u_harness.spend_cost_q);
  assign left         = charge_t'(u_harness.left_q);

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      deficit[c] = charge_t'(u_harness.deficit[c]);
      quantum[c] = charge_t'(u_harness.quantum_q[c]);
    end
  end

  // Charges of the other client while a client waits
  // A client waits from the cycle after it is backlogged and not granted.
  // The count starts at zero in the first cycle of the wait, so the charge
  // of a job granted just before the wait is not in it, but its refund is.
  logic [NumClients-1:0] waiting_q;
  charge_t [NumClients-1:0] charge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      charge_q  <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        waiting_q[c] <= backlog_i[c] && !(grant && grant_client == c[0]);
        if (!waiting_q[c]) begin
          charge_q[c] <= '0;
        end else begin
          charge_q[c] <= charge_q[c] +
              (spend && job_client != c[0] ? spend_cost : '0) -
              (boundary_i && job_client != c[0] ? left : '0);
        end
      end
    end
  end

  // Wait bound
  always_comb begin
    if (rst_ni && live) begin
      for (int c = 0; c < NumClients; c++) begin
        if (waiting_q[c]) begin
          if (backlog_i[c] && grant && grant_client != c[0]) begin
            assert (charge_q[c] < quantum[1-c]);
          end
          assert (charge_q[c] < quantum[1-c] + MaxJob);
        end
      end
    end
  end

  // Reach of the bounds
  always_comb begin
    if (rst_ni && live) begin
      for (int c = 0; c < NumClients; c++) begin
        cover (waiting_q[c] && backlog_i[c] && grant && grant_client != c[0]
               && charge_q[c] == quantum[1-c] - 1);
        cover (waiting_q[c] && charge_q[c] == quantum[1-c] + MaxJob - 1);
      end
    end
  end

  // Induction strengthening
  // No deficit reaches its quantum, because a quantum is gained only in
  // debt. While a client waits, the other client's charges stay at zero as
  // long as the waiting client was served last. While the waiting client
  // is in debt no quantum round has come, so the other client's deficit
  // and its charges add up to less than its quantum. A refund never takes
  // more than one maximal job off the count.
  always_comb begin
    if (rst_ni && !live) begin
      assert (waiting_q == '0);
    end
    if (rst_ni && live) begin
      for (int c = 0; c < NumClients; c++) begin
        assert (deficit[c] < quantum[c]);
        if (busy && !spend && job_client == c[0]) begin
          assert (deficit[c] + left < quantum[c]);
        end
        if (waiting_q[c]) begin
          assert (charge_q[c] >= -MaxJob);
          if (last == c[0]) begin
            assert (charge_q[c] == '0);
          end
          if (deficit[c] < 0) begin
            assert (deficit[1-c] + charge_q[c] < quantum[1-c]);
          end
          if (spend && job_client != c[0]) begin
            assert (deficit[c] < 0 || charge_q[c] == '0);
          end
          if (busy && !spend && job_client != c[0]) begin
            assert (charge_q[c] - left >= -MaxJob);
          end
        end
      end
    end
  end

endmodule
