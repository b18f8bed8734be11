// Proof harness for sx_search_wdrr: the pick rule and the deficit bounds
//
// The deficits are modelled from the rules of the search document with plain
// adds and a multiply, and the RTL must match the model in every cycle.
// Queues, prices and job lengths are free. One job runs at a time: picks come
// only between jobs, its stages start from the third cycle after its grant
// while what is left of its price covers them, and it ends once.

module sx_search_wdrr_formal
  import sx_pkg::*;
  import sx_search_pkg::*;
#(
    // Sizes of the round robin, the search unit's unless the wait bound
    // proof sets smaller ones
    parameter int unsigned CostW = sx_search_pkg::CostW,
    parameter int unsigned PassCostW = sx_search_pkg::PassCostW,
    parameter int unsigned DeficitW = sx_search_pkg::DeficitW,
    parameter int unsigned MaxJobCost = sx_search_pkg::MaxJobCost,
    parameter int unsigned JobPrice = sx_search_pkg::JobPrice,
    parameter int unsigned RefineSetup = sx_search_pkg::RefineSetup,
    parameter int unsigned FinePrice = sx_search_pkg::FinePrice,
    parameter type cost_t = logic [CostW-1:0],
    parameter type pass_cost_t = logic [PassCostW-1:0],
    parameter type deficit_t = logic signed [DeficitW-1:0]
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

  // Model values are wider than the RTL's, so an overflow shows as a mismatch
  localparam int unsigned ModelW = DeficitW + 4;
  localparam int unsigned StartCycles = 4;

  typedef logic signed [ModelW-1:0] model_t;

  localparam model_t MaxJob = model_t'(MaxJobCost);

  logic grant;
  logic grant_client;
  deficit_t [NumClients-1:0] deficit;

  sx_search_wdrr #(
      .CostW      (CostW),
      .PassCostW  (PassCostW),
      .DeficitW   (DeficitW),
      .MaxJobCost (MaxJobCost),
      .RefineSetup(RefineSetup),
      .FinePrice  (FinePrice)
  ) u_wdrr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weight_i),
      .backlog_i     (backlog_i),
      .more_i        (more_i),
      .cost_i        (cost_i),
      .price_i       (price_i),
      .pass_i        (pass_i),
      .stage_valid_i (stage_valid_i),
      .stage_i       (stage_i),
      .boundary_i    (boundary_i),
      .pick_i        (pick_i),
      .grant_o       (grant),
      .grant_client_o(grant_client),
      .deficit_o     (deficit)
  );

  // Reset, weights and the job in service
  logic reset_seen_q = 1'b0;
  logic [2:0] start_q;
  logic live;
  logic [NumClients-1:0][7:0] weight_q;
  logic busy_q;
  logic job_client_q;
  logic [1:0] age_q;
  logic spend_q;
  logic spend_more_q;
  model_t spend_cost_q;
  logic payoff_q;
  model_t left_q;
  model_t pass_q;
  model_t stage_cost;

  assign live = start_q == 3'(StartCycles);

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_comb begin
    unique case (stage_i)
      StageGrid: stage_cost = pass_q;
      StageRefine: stage_cost = 3 * pass_q + model_t'(RefineSetup);
      default: stage_cost = model_t'(FinePrice);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= '0;
      weight_q     <= '0;
      busy_q       <= 1'b0;
      job_client_q <= 1'b0;
      age_q        <= '0;
      spend_q      <= 1'b0;
      spend_more_q <= 1'b0;
      spend_cost_q <= '0;
      payoff_q     <= 1'b0;
      left_q       <= '0;
      pass_q       <= '0;
    end else begin
      if (!live) begin
        start_q <= start_q + 1'b1;
      end
      weight_q <= weight_i;
      spend_q  <= grant;
      payoff_q <= boundary_i;
      if (age_q != 2'd3) begin
        age_q <= age_q + 1'b1;
      end
      if (grant) begin
        busy_q       <= 1'b1;
        job_client_q <= grant_client;
        age_q        <= '0;
        spend_more_q <= more_i[grant_client];
        spend_cost_q <= model_t'(cost_i[grant_client]);
        left_q       <= model_t'(price_i[grant_client]);
        pass_q       <= model_t'(pass_i[grant_client]);
      end else if (stage_valid_i) begin
        left_q <= left_q - stage_cost;
      end
      if (boundary_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Environment
  // The partition is locked, so the weights hold, and no job is queued
  // before they have reached the quanta. A job's charge covers its price and
  // the job stage, and no more than a maximal job.
  always_comb begin
    assume (rst_ni == reset_seen_q);
    if (start_q != '0) begin
      assume (weight_i == weight_q);
    end
    if (!live) begin
      assume (backlog_i == '0);
    end
    for (int c = 0; c < NumClients; c++) begin
      assume (cost_i[c] <= cost_t'(MaxJobCost));
      assume (29'(price_i[c]) + 29'(JobPrice) <= 29'(cost_i[c]));
    end
    if (pick_i) begin
      assume (!busy_q);
    end
    if (boundary_i) begin
      assume (busy_q && !spend_q);
    end
    if (stage_valid_i) begin
      assume (busy_q && age_q == 2'd3 && !boundary_i && stage_i != stage_e'(3));
      assume (stage_cost <= left_q);
    end
  end

  // Quantum sum and carry words of the cycle before, which hold once the
  // weights do
  logic [NumClients-1:0][DeficitW-2:0] quantum_sum_q;
  logic [NumClients-1:0][DeficitW-2:0] quantum_carry_q;

  always_ff @(posedge clk_i) begin
    quantum_sum_q   <= u_wdrr.quantum_sum_q;
    quantum_carry_q <= u_wdrr.quantum_carry_q;
  end

  // Deficit model
  model_t [NumClients-1:0] quantum;
  model_t [NumClients-1:0] quantum_q;
  model_t [NumClients-1:0] model_q;
  model_t [NumClients-1:0] model_d;
  logic last_q;
  logic [NumClients-1:0] eligible;
  logic settle;
  logic first;
  logic model_grant;
  logic model_client;
  logic [NumClients-1:0] gain;
  logic [NumClients-1:0] pay;
  logic [NumClients-1:0] indebted;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      quantum[c]  = quantum_q[c];
      eligible[c] = backlog_i[c] && model_q[c] >= 0;
    end
    settle = boundary_i || payoff_q;
    first = !last_q;
    model_grant = pick_i && !settle && eligible != '0;
    model_client = eligible[first] ? first : !first;

    // Pay-off of the idle clients, or the quantum when nobody qualifies. An
    // idle client's debt paid off while no backlogged client qualifies also
    // gives the backlogged clients their quantum.
    pay = payoff_q && !spend_q && !boundary_i ? ~backlog_i : '0;
    indebted = '0;
    for (int c = 0; c < NumClients; c++) begin
      indebted[c] = model_q[c] < 0;
    end
    gain = pick_i && !settle && eligible == '0 ? backlog_i : '0;
    if ((pay & indebted) != '0 && eligible == '0) begin
      gain = backlog_i;
    end

    model_d = model_q;
    for (int c = 0; c < NumClients; c++) begin
      if (spend_q && job_client_q == c[0]) begin
        model_d[c] = model_q[c] - spend_cost_q;
        if (!spend_more_q && model_d[c] >= 0) begin
          model_d[c] = '0;
        end
      end
      if (boundary_i && job_client_q == c[0]) begin
        model_d[c] = model_q[c] + left_q;
      end
      if (pay[c]) begin
        model_d[c] = model_q[c] + quantum[c] < 0 ? model_q[c] + quantum[c] : '0;
      end
      if (gain[c]) begin
        model_d[c] = model_q[c] + quantum[c];
      end
    end
  end

  // The quanta are formed once the weights hold and kept from then on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q <= '0;
    end else if (start_q == 3'd1) begin
      for (int c = 0; c < NumClients; c++) begin
        quantum_q[c] <= model_t'(weight_i[c] == '0 ? 8'd1 : weight_i[c]) * MaxJob;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
      last_q  <= 1'b1;
    end else begin
      model_q <= model_d;
      if (model_grant) begin
        last_q <= model_client;
      end
    end
  end

  // Properties
  always_comb begin
    if (live) begin
      // Picks follow the rule: the client not served last first, and only
      // a backlogged client that is not in debt
      assert (grant == model_grant);
      if (grant) begin
        assert (grant_client == model_client);
        assert (backlog_i[grant_client] && model_q[grant_client] >= 0);
      end

      for (int c = 0; c < NumClients; c++) begin
        // Deficits as the rules give them, with debt of at most one maximal
        // job and no overflow
        assert (model_t'(deficit[c]) == model_q[c]);
        assert (model_q[c] >= -MaxJob);
        assert (model_q[c] < 256 * MaxJob);
      end
    end
  end

  // Induction strengthening: the job in service is the last one granted, its
  // records match the RTL's, and its refund cannot lift its client's deficit
  // past the credit bound
  always_comb begin
    assert (start_q <= 3'(StartCycles));
    if (rst_ni) begin
      assert (u_wdrr.last_q == last_q);
      assert (u_wdrr.spend_q == spend_q && u_wdrr.payoff_q == payoff_q);
      assert (!spend_q || busy_q && age_q == '0);
      assert (!payoff_q || !busy_q);
      // Quantum pipeline, settled from the fourth cycle
      for (int c = 0; c < NumClients; c++) begin
        if (start_q >= 3'd1) begin
          assert (u_wdrr.weight_q[c] == (weight_i[c] == '0 ? 8'd1 : weight_i[c]));
        end
        if (start_q >= 3'd3) begin
          assert (u_wdrr.quantum_sum_q[c] == quantum_sum_q[c]);
          assert (u_wdrr.quantum_carry_q[c] == quantum_carry_q[c]);
          assert (model_t'(u_wdrr.quantum_q[c]) == quantum_q[c]);
        end
      end
      if (!live) begin
        assert (model_q == '0 && !busy_q && !spend_q && !payoff_q);
        if (start_q >= 3'd2) begin
          for (int c = 0; c < NumClients; c++) begin
            assert (quantum_q[c] == model_t'(weight_i[c] == '0 ? 8'd1 : weight_i[c]) * MaxJob);
          end
        end
      end
      if (busy_q || spend_q) begin
        assert (job_client_q == last_q);
        assert (u_wdrr.spend_client_q == job_client_q);
        assert (model_t'(u_wdrr.spend_cost_q) == spend_cost_q);
        assert (u_wdrr.spend_more_q == spend_more_q);
        assert (model_t'(u_wdrr.left_q) == left_q);
        assert (model_t'(u_wdrr.pass_q) == pass_q);
        assert (left_q >= 0 && left_q + model_t'(JobPrice) <= spend_cost_q);
        assert (spend_cost_q <= MaxJob);
        if (age_q >= 2'd2) begin
          assert (model_t'(u_wdrr.refine_q) == 3 * pass_q + model_t'(RefineSetup));
        end
      end
      for (int c = 0; c < NumClients; c++) begin
        assert (model_t'(deficit[c]) == model_q[c]);
        assert (model_q[c] >= -MaxJob);
      end
    end
    if (live) begin
      if (spend_q) begin
        assert (model_q[job_client_q] >= 0 && model_q[job_client_q] < 256 * MaxJob);
      end else if (busy_q) begin
        assert (model_q[job_client_q] + left_q < 256 * MaxJob);
      end
      for (int c = 0; c < NumClients; c++) begin
        assert (quantum[c] >= MaxJob && quantum[c] <= 255 * MaxJob);
      end
    end
  end

endmodule
