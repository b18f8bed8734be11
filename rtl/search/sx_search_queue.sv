// Job queues of both clients, eight slots each. Submit takes the lowest free
// slot, and an age matrix per client gives the oldest queued job as the head.
// A new job is priced in a six-stage pipeline and can only become the head
// once its price and pass cost are stored. A cancelled queued job stays in its slot until its
// record has gone out, and the running job keeps its slot until the top frees
// it.

`include "sx_assert.svh"

module sx_search_queue
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          req_valid_i,
    output logic                                          req_ready_o,
    input  srch_req_t                                     req_i,
    output logic                                          rsp_valid_o,
    output srch_rsp_t                                     rsp_o,
    output logic       [ NumClients-1:0][SearchSlots-1:0] queued_o,
    output logic       [ NumClients-1:0]                  head_valid_o,
    output logic       [ NumClients-1:0]                  head_more_o,
    output logic       [ NumClients-1:0][SearchSlotW-1:0] head_slot_o,
    output srch_job_t  [ NumClients-1:0]                  head_job_o,
    output cost_t      [ NumClients-1:0]                  head_cost_o,
    output logic       [ NumClients-1:0]                  head_reuse_o,
    output pass_cost_t [ NumClients-1:0]                  head_pass_o,
    input  logic                                          dispatch_i,
    input  logic                                          dispatch_client_i,
    input  logic                                          finish_i,
    input  logic                                          finish_client_i,
    input  logic       [SearchSlotW-1:0]                  finish_slot_i,
    output logic                                          cancel_run_o,
    output logic                                          drop_valid_o,
    output logic                                          drop_client_o,
    output logic       [SearchSlotW-1:0]                  drop_slot_o,
    output srch_job_t                                     drop_job_o,
    input  logic                                          drop_take_i
);

  localparam int unsigned BlockPhasesW = 6;
  localparam int unsigned PriceStages = 6;
  localparam int unsigned CellsW = 11;
  localparam int unsigned FillCyclesW = 14;
  localparam int unsigned SplitW = 9;
  localparam int unsigned FinishW = 20;
  localparam int unsigned FlagDelay = 4;

  typedef struct packed {
    logic                   valid;
    logic                   client;
    logic [SearchSlotW-1:0] slot;
  } price_tag_t;

  slot_state_e [NumClients-1:0][SearchSlots-1:0] state_q;
  slot_state_e [NumClients-1:0][SearchSlots-1:0] state_d;
  srch_job_t [NumClients-1:0][SearchSlots-1:0] job_q;
  cost_t [NumClients-1:0][SearchSlots-1:0] cost_q;
  pass_cost_t [NumClients-1:0][SearchSlots-1:0] pass_q;
  logic [NumClients-1:0][SearchSlots-1:0][SearchSlots-1:0] older_q;
  logic [NumClients-1:0][SearchSlots-1:0][SearchSlots-1:0] older_d;
  logic ready_q;
  logic rsp_valid_q;
  srch_rsp_t rsp_q;
  srch_rsp_t rsp_d;
  logic cancel_run_d;
  logic cancel_run_q;

  logic accept;
  logic [NumClients-1:0][SearchSlots-1:0] queued;
  logic [NumClients-1:0][SearchSlots-1:0] ready;
  logic [NumClients-1:0][SearchSlots-1:0] priced_q;
  logic [NumClients-1:0][SearchSlots-1:0] free;
  logic [NumClients-1:0][SearchSlots-1:0] is_head;
  logic [NumClients-1:0][SearchSlots-1:0] is_second;
  logic [NumClients-1:0] second_valid;
  cost_t [NumClients-1:0] second_cost;
  logic [NumClients-1:0] second_reuse;
  cost_t [NumClients-1:0] head_cost;
  cost_t [NumClients-1:0] head_cost_q;
  cost_t [NumClients-1:0] head_cost_d;
  logic [NumClients-1:0] head_reuse_q;
  logic [NumClients-1:0] head_reuse_d;
  logic [SearchSlotW-1:0] free_slot;
  logic free_found;
  logic store;
  logic kill;
  logic [NumClients*SearchSlots-1:0] dropped;
  logic [NumClients*SearchSlots-1:0] running;
  logic [$clog2(NumClients * SearchSlots)-1:0] drop_index;

  assign accept = req_valid_i && ready_q;

  // Slot views
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      for (int s = 0; s < SearchSlots; s++) begin
        queued[c][s] = state_q[c][s] == SlotQueued;
        ready[c][s] = queued[c][s] && priced_q[c][s];
        free[c][s] = state_q[c][s] == SlotFree;
        queued_o[c][s] = !free[c][s];
      end
    end
  end

  // Oldest and second-oldest priced job of each client. Jobs are priced in
  // submission order, so an unpriced job is never older than a priced one.
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      head_valid_o[c] = 1'b0;
      head_slot_o[c]  = '0;
      second_cost[c]  = '0;
      second_reuse[c] = 1'b0;
      for (int s = 0; s < SearchSlots; s++) begin
        logic [SearchSlots-1:0] ahead;
        for (int t = 0; t < SearchSlots; t++) begin
          ahead[t] = t != s && ready[c][t] && older_q[c][t][s];
        end
        is_head[c][s]   = ready[c][s] && ahead == '0;
        is_second[c][s] = ready[c][s] && ahead != '0 && (ahead & (ahead - 1'b1)) == '0;
        second_cost[c]  = second_cost[c] | (cost_q[c][s] & {CostW{is_second[c][s]}});
        second_reuse[c] = second_reuse[c] | (job_q[c][s].reuse & is_second[c][s]);
      end
      second_valid[c] = is_second[c] != '0;
      for (int s = SearchSlots - 1; s >= 0; s--) begin
        if (is_head[c][s]) begin
          head_valid_o[c] = 1'b1;
          head_slot_o[c]  = SearchSlotW'(s);
        end
      end
      head_more_o[c] = (ready[c] & (ready[c] - 1'b1)) != '0;
      head_job_o[c]  = job_q[c][head_slot_o[c]];
      head_cost[c]   = cost_q[c][head_slot_o[c]];
      head_pass_o[c] = pass_q[c][head_slot_o[c]];
    end
  end

  // Lowest free slot of the requesting client
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SearchSlots - 1; s >= 0; s--) begin
      if (free[req_i.client][s]) begin
        free_found = 1'b1;
        free_slot  = SearchSlotW'(s);
      end
    end
  end

  // Job pricing
  // The stored price is the grid passes, the refinement and, with the flag,
  // fine frequency. The pick adds the job and capture prices. The 11 x 17 bit
  // grid product is taken in two halves so that each stage holds one small
  // multiply or one add.
  price_tag_t [PriceStages-1:0] price_q;
  logic [6:0] bins_q;
  logic [BlockPhasesW-1:0] blocks_q;
  logic [3:0] sums_q;
  logic [7:0] step_q;
  logic [FlagDelay-1:0] fine_q;
  logic [CellsW-1:0] cells2_q;
  pass_cost_t sum_cycles_q;
  logic [FillCyclesW-1:0] fill_cycles_q;
  logic [CellsW-1:0] cells3_q;
  pass_cost_t pass3_q;
  logic [CellsW+SplitW-1:0] grid_low_q;
  logic [CellsW+PassCostW-SplitW-1:0] grid_high_q;
  logic [FinishW-1:0] refine_q;
  pass_cost_t pass4_q;
  cost_t grid_q;
  logic [FinishW-1:0] finish_q;
  pass_cost_t pass5_q;
  cost_t price6_q;
  pass_cost_t pass6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      price_q <= '0;
    end else begin
      price_q[0] <= '{valid: store, client: req_i.client, slot: free_slot};
      for (int k = 1; k < PriceStages; k++) begin
        price_q[k] <= price_q[k-1];
        if (kill && price_q[k-1].client == req_i.client && price_q[k-1].slot == req_i.slot) begin
          price_q[k].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bins_q <= 7'(req_i.job.bins_m1) + 1'b1;
    blocks_q <= BlockPhasesW'(req_i.job.phases_m1[10:6]) + 1'b1;
    sums_q <= 4'(req_i.job.noncoh_m1) + 1'b1;
    step_q <= req_i.job.step;
    fine_q <= {fine_q[FlagDelay-2:0], req_i.job.fine};

    // Cells, sample cycles and fill
    cells2_q <= CellsW'(bins_q * blocks_q);
    sum_cycles_q <= PassCostW'(sums_q * PassCostW'(MsCycles));
    fill_cycles_q <= (FillCyclesW'(step_q) << 6) - FillCyclesW'(step_q) + FillCyclesW'(PassSetup);

    // One pass
    cells3_q <= cells2_q;
    pass3_q <= sum_cycles_q + PassCostW'(fill_cycles_q);

    // Grid halves and three refinement passes
    grid_low_q <= cells3_q * pass3_q[SplitW-1:0];
    grid_high_q <= cells3_q * pass3_q[PassCostW-1:SplitW];
    refine_q <= FinishW'(pass3_q) + FinishW'({pass3_q, 1'b0});
    pass4_q <= pass3_q;

    // Grid, and the refinement with fine frequency
    grid_q <= CostW'(grid_low_q) + CostW'({grid_high_q, SplitW'(0)});
    finish_q <= refine_q + FinishW'(fine_q[FlagDelay-1] ? RefineSetup + FinePrice : RefineSetup);
    pass5_q <= pass4_q;

    price6_q <= grid_q + CostW'(finish_q);
    pass6_q <= pass5_q;
  end

  // Head price and reuse flag, registered
  // The pick adds the job and capture prices to the head's price in the grant
  // cycle, which leaves no time after the age matrix. So we load these
  // registers with the values of the next cycle's head, which is the
  // second-oldest job when the head is cancelled, and the job whose price is
  // being stored when the client has no priced job. A dispatch is left out,
  // because no pick follows it before the registers have been reloaded.
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      logic cancel_head;

      cancel_head = accept && req_i.op == SrchCancel && req_i.client == 1'(c) &&
          head_valid_o[c] && req_i.slot == head_slot_o[c];
      if (cancel_head && second_valid[c]) begin
        head_cost_d[c]  = second_cost[c];
        head_reuse_d[c] = second_reuse[c];
      end else if (cancel_head || !head_valid_o[c]) begin
        head_cost_d[c]  = price6_q;
        head_reuse_d[c] = job_q[c][price_q[PriceStages-1].slot].reuse;
      end else begin
        head_cost_d[c]  = head_cost[c];
        head_reuse_d[c] = head_job_o[c].reuse;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_cost_q  <= '0;
      head_reuse_q <= '0;
    end else begin
      head_cost_q  <= head_cost_d;
      head_reuse_q <= head_reuse_d;
    end
  end

  assign head_cost_o  = head_cost_q;
  assign head_reuse_o = head_reuse_q;

  // Requests, dispatch and release
  always_comb begin
    logic dispatched_now;
    state_d = state_q;
    older_d = older_q;
    rsp_d = '0;
    cancel_run_d = 1'b0;
    store = 1'b0;

    if (dispatch_i) begin
      state_d[dispatch_client_i][head_slot_o[dispatch_client_i]] = SlotRunning;
    end
    if (finish_i) begin
      state_d[finish_client_i][finish_slot_i] = SlotFree;
    end
    if (drop_valid_o && drop_take_i) begin
      state_d[drop_client_o][drop_slot_o] = SlotFree;
    end

    dispatched_now = dispatch_i && dispatch_client_i == req_i.client &&
        head_slot_o[dispatch_client_i] == req_i.slot;

    kill = 1'b0;
    if (accept) begin
      if (req_i.op == SrchSubmit) begin
        if (free_found) begin
          store = 1'b1;
          state_d[req_i.client][free_slot] = SlotQueued;
          rsp_d.status = JobAccepted;
          rsp_d.slot = free_slot;
          for (int t = 0; t < SearchSlots; t++) begin
            older_d[req_i.client][free_slot][t] = 1'b0;
            older_d[req_i.client][t][free_slot] = t != int'(free_slot);
          end
        end else begin
          rsp_d.status = JobQueueFull;
        end
      end else begin
        rsp_d.slot = req_i.slot;
        if (state_q[req_i.client][req_i.slot] == SlotQueued && !dispatched_now) begin
          state_d[req_i.client][req_i.slot] = SlotDropped;
          rsp_d.status = JobAccepted;
          kill = 1'b1;
        end else if ((state_q[req_i.client][req_i.slot] == SlotRunning || dispatched_now) &&
                     !(finish_i && finish_client_i == req_i.client &&
                       finish_slot_i == req_i.slot)) begin
          cancel_run_d = 1'b1;
          rsp_d.status = JobAccepted;
        end else begin
          rsp_d.status = JobNoSuchJob;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClients; c++) begin
        for (int s = 0; s < SearchSlots; s++) begin
          state_q[c][s] <= SlotFree;
        end
      end
      older_q      <= '0;
      ready_q      <= 1'b0;
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      cancel_run_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      older_q      <= older_d;
      ready_q      <= 1'b1;
      rsp_valid_q  <= accept;
      rsp_q        <= rsp_d;
      cancel_run_q <= cancel_run_d;
    end
  end

  // Job storage
  always_ff @(posedge clk_i) begin
    if (store) begin
      job_q[req_i.client][free_slot] <= req_i.job;
    end
    if (price_q[PriceStages-1].valid) begin
      cost_q[price_q[PriceStages-1].client][price_q[PriceStages-1].slot] <= price6_q;
      pass_q[price_q[PriceStages-1].client][price_q[PriceStages-1].slot] <= pass6_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priced_q <= '0;
    end else begin
      if (price_q[PriceStages-1].valid) begin
        priced_q[price_q[PriceStages-1].client][price_q[PriceStages-1].slot] <= 1'b1;
      end
      if (store) begin
        priced_q[req_i.client][free_slot] <= 1'b0;
      end
    end
  end

  // Cancelled queued jobs waiting for their record
  always_comb begin
    drop_valid_o = 1'b0;
    drop_index   = '0;
    for (int k = NumClients * SearchSlots - 1; k >= 0; k--) begin
      dropped[k] = state_q[k/SearchSlots][k%SearchSlots] == SlotDropped;
      running[k] = state_q[k/SearchSlots][k%SearchSlots] == SlotRunning;
      if (dropped[k]) begin
        drop_valid_o = 1'b1;
        drop_index   = ($clog2(NumClients * SearchSlots))'(k);
      end
    end
    drop_client_o = drop_index[SearchSlotW];
    drop_slot_o   = drop_index[SearchSlotW-1:0];
    drop_job_o    = job_q[drop_client_o][drop_slot_o];
  end

  assign req_ready_o  = ready_q;
  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign cancel_run_o = cancel_run_q;

  // Invariants
  `SX_ASSERT(BinsInRange, accept && req_i.op == SrchSubmit |-> req_i.job.bins_m1 <= 6'd40)
  `SX_ASSERT(DispatchHasHead, dispatch_i |-> head_valid_o[dispatch_client_i])
  `SX_ASSERT(
      PricedWhileQueued,
      price_q[PriceStages-1].valid |-> state_q[price_q[PriceStages-1].client][price_q[PriceStages-1].slot] == SlotQueued)
  `SX_ASSERT(CostInRange,
             price_q[PriceStages-1].valid |-> 32'(price6_q) + JobPrice + CapturePrice <= MaxJobCost)
  `SX_ASSERT(FinishRunning, finish_i |-> state_q[finish_client_i][finish_slot_i] == SlotRunning)
  `SX_ASSERT(OneRunning, $onehot0(running))
  `SX_ASSERT(ResponseFollowsRequest, accept |=> rsp_valid_o)
  `SX_ASSERT(NoResponseWithoutRequest, !accept |=> !rsp_valid_o)
  `SX_ASSERT_KNOWN(ReadyKnown, req_ready_o)
  `SX_ASSERT_KNOWN(ResponseKnown, rsp_valid_o)
  `SX_ASSERT_KNOWN(QueuedKnown, queued_o)

`ifdef SX_ASSERTIONS_ON
  // Head registers
  // They match the head in every cycle but the one after their client's
  // dispatch.
  logic [NumClients-1:0] dispatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        dispatched_q[c] <= dispatch_i && dispatch_client_i == 1'(c);
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_head
    `SX_ASSERT(HeadRegistersCurrent,
               head_valid_o[c] && !dispatched_q[c] |->
                                     head_cost_o[c] == head_cost[c] &&
                                     head_reuse_o[c] == head_job_o[c].reuse)
  end
`endif

endmodule
