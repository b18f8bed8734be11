// AXI4 write manager for the record rings. The record at each FIFO head is
// either dropped (ring off, halted or full) or taken for one 64-byte burst.
// Engine-side records go ahead of tick records, and within a class the
// clients that hold a free credit share the bursts by weighted round robin.
// The next burst's address goes out while the current beats do, so bursts
// follow each other every eight cycles, and the responses of one client
// return in order under its own AWID.

`include "sx_assert.svh"

module sx_port_axi
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ring_cfg_t [NumClients-1:0]              ring_i,
    input logic      [NumClients-1:0]              ring_write_i,
    input logic      [NumClients-1:0]              halt_clear_i,
    input logic      [NumClients-1:0][WeightW-1:0] weight_i,

    input  logic [NumClients-1:0]               head_valid_i,
    input  logic [NumClients-1:0]               head_tick_i,
    output logic [NumClients-1:0]               head_take_o,
    output logic [NumClients-1:0]               rd_en_o,
    output logic [     BeatW-1:0]               rd_beat_o,
    input  logic [NumClients-1:0][AxiDataW-1:0] rd_data_i,
    output logic [NumClients-1:0]               head_pop_o,

    output logic [NumClients-1:0]               accept_o,
    output logic [NumClients-1:0]               late_drop_o,
    output logic [NumClients-1:0]               lost_o,
    output logic [NumClients-1:0][RingPtrW-1:0] wrptr_o,
    output logic [NumClients-1:0]               halted_o,
    output logic [NumClients-1:0]               idle_o,
    output logic [NumClients-1:0]               halt_irq_o,
    output logic [NumClients-1:0]               threshold_irq_o,

    output logic                  m_awvalid_o,
    input  logic                  m_awready_i,
    output logic [    AxiIdW-1:0] m_awid_o,
    output logic [  AxiAddrW-1:0] m_awaddr_o,
    output logic [           7:0] m_awlen_o,
    output logic [           2:0] m_awsize_o,
    output logic [           1:0] m_awburst_o,
    output logic                  m_awlock_o,
    output logic [           3:0] m_awcache_o,
    output logic [           2:0] m_awprot_o,
    output logic [           3:0] m_awqos_o,
    output logic                  m_wvalid_o,
    input  logic                  m_wready_i,
    output logic [  AxiDataW-1:0] m_wdata_o,
    output logic [AxiDataW/8-1:0] m_wstrb_o,
    output logic                  m_wlast_o,
    input  logic                  m_bvalid_i,
    output logic                  m_bready_o,
    input  logic [    AxiIdW-1:0] m_bid_i,
    input  logic [           1:0] m_bresp_i
);

  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);
  localparam int unsigned SettleCycles = 2;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;
  localparam logic [CreditW-1:0] AllCredits = CreditW'(MaxOutstanding);
  localparam int unsigned BeatBufferDepth = 4;
  localparam int unsigned BeatCountW = $clog2(BeatBufferDepth + 1);
  localparam int unsigned OrderDepth = 2;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam logic [OrderCountW-1:0] OrderFull = OrderCountW'(OrderDepth);
  localparam int unsigned AheadW = $clog2(OrderDepth + 2);

  `SX_ASSERT_STATIC(OrderOfTwo, OrderDepth == 2)

  function automatic logic [RingPtrW-1:0] low_mask(logic [RingSizeW-1:0] size);
    return ~({RingPtrW{1'b1}} << size);
  endfunction

  // Ring position per client. The issue pointer counts bursts sent, the write
  // pointer those answered OKAY in order.
  logic [NumClients-1:0][RingPtrW-1:0] wrptr_q;
  logic [NumClients-1:0][RingPtrW-1:0] issue_q;
  logic [NumClients-1:0][CreditW-1:0] outstanding_q;
  logic [NumClients-1:0] halted_q;
  logic [NumClients-1:0] restart_q;
  logic [NumClients-1:0] gap_take_q;
  logic [NumClients-1:0] threshold_pending_q;
  logic [NumClients-1:0][RingPtrW-1:0] occupancy_q;
  logic [NumClients-1:0][RingPtrW-1:0] in_use_q;
  logic [NumClients-1:0][AxiAddrW-1:0] slot_addr_q;
  logic [NumClients-1:0] full_q;
  logic [NumClients-1:0] above_threshold_q;
  logic [NumClients-1:0][SettleCycles-1:0] stale_q;
  logic [NumClients-1:0][SettleCycles-1:0] level_stale_q;
  logic [NumClients-1:0] settled;
  logic [NumClients-1:0] level_settled;

  // Response channel
  logic bready_q;
  logic b_valid_q;
  logic [AxiIdW-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic [NumClients-1:0] error_now;
  logic b_take;
  logic b_okay;
  logic [NumClients-1:0] b_client;
  logic [NumClients-1:0] advance;
  logic [NumClients-1:0] error_halt;
  logic [NumClients-1:0] lost;
  logic [NumClients-1:0] resume;

  // Responses are registered at the input and update the ring a cycle after
  // their handshake, because the pointer logic behind them is too deep for
  // the input delay. Only the grant still looks at the raw response, so no
  // burst is granted in the cycle of an error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= m_bvalid_i && bready_q;
      if (m_bvalid_i && bready_q) begin
        b_id_q   <= m_bid_i;
        b_resp_q <= m_bresp_i;
      end
    end
  end

  assign b_take = b_valid_q;
  assign b_okay = b_resp_q == RespOkay;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      error_now[c] = m_bvalid_i && bready_q && m_bid_i == AxiIdW'(c) && m_bresp_i != RespOkay;
      b_client[c] = b_take && b_id_q == AxiIdW'(c);
      advance[c] = b_client[c] && b_okay && !halted_q[c];
      error_halt[c] = b_client[c] && !b_okay && !halted_q[c];
      lost[c] = b_client[c] && (!b_okay || halted_q[c]);
      resume[c] = halted_q[c] && restart_q[c] && outstanding_q[c] == '0;
    end
  end

  // Bursts taken and not yet fetched, in the order of their addresses. Each
  // entry names the client and whether its first beat carries the gap flag.
  typedef struct packed {
    logic client;
    logic gap;
  } order_t;

  order_t [OrderDepth-1:0] order_q;
  logic [OrderCountW-1:0] order_count_q;
  logic order_slot;
  logic [NumClients-1:0] queued;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      queued[c] = 1'b0;
      for (int k = 0; k < OrderDepth; k++) begin
        if (OrderCountW'(k) < order_count_q && order_q[k].client == c[0]) begin
          queued[c] = 1'b1;
        end
      end
    end
  end

  // Take or drop the record at each FIFO head. A record is dropped only when
  // no burst of its client waits to be fetched, because slots are freed in
  // order.
  logic awvalid_q;
  logic path_free;
  logic [NumClients-1:0] waiting;
  logic [NumClients-1:0] ring_ok;
  logic [NumClients-1:0] candidate;
  logic [NumClients-1:0] drop_take;

  assign path_free = !awvalid_q && order_count_q != OrderFull;

  // A burst is never granted in the cycle of an error response or in the
  // cycle it takes effect, so no burst leaves after the one that failed.
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      settled[c] = stale_q[c] == '0;
      level_settled[c] = level_stale_q[c] == '0;
      waiting[c] = head_valid_i[c] && settled[c];
      ring_ok[c] = ring_i[c].enable && !halted_q[c] && !full_q[c] && !error_halt[c];
      candidate[c] = waiting[c] && ring_ok[c] && outstanding_q[c] != AllCredits;
      drop_take[c] = waiting[c] && !ring_ok[c] && !queued[c];
    end
  end

  // Weighted round robin among clients with a record and a free credit, over
  // the engine-side records first and the tick records when none waits
  typedef struct packed {
    logic valid;
    logic client;
    logic turn;
    logic [WeightW-1:0] used;
  } arb_t;

  function automatic arb_t arbitrate(logic [NumClients-1:0] candidates,
                                     logic [NumClients-1:0] tick_only, logic turn,
                                     logic [WeightW-1:0] used,
                                     logic [NumClients-1:0][WeightW-1:0] weight);
    arb_t result;
    logic [NumClients-1:0] ready;
    logic [WeightW-1:0] weight_granted;
    logic [WeightW-1:0] used_next;

    ready = candidates & ~tick_only;
    if (ready == '0) begin
      ready = candidates;
    end

    result = '{valid: 1'b0, client: turn, turn: turn, used: used};
    if (ready[turn]) begin
      result.valid = 1'b1;
    end else if (ready[!turn]) begin
      result.valid  = 1'b1;
      result.client = !turn;
    end

    weight_granted = weight[result.client] == '0 ? WeightW'(1) : weight[result.client];
    used_next = result.client == turn ? used + 1'b1 : WeightW'(1);
    if (result.valid) begin
      if (used_next >= weight_granted) begin
        result.turn = !result.client;
        result.used = '0;
      end else begin
        result.turn = result.client;
        result.used = used_next;
      end
    end
    return result;
  endfunction

  logic turn_q, turn_d;
  logic [WeightW-1:0] used_q, used_d;
  logic grant_valid;
  logic grant_client;
  logic [NumClients-1:0] granted;
  logic [NumClients-1:0] offered;
  arb_t [NumClients:0] arb_choice;
  arb_t arb;

  assign offered = path_free ? candidate : '0;

  // The response arrives late in the cycle, so we arbitrate once without an
  // error and once for an error of each client, and let it pick the result.
  always_comb begin
    arb_choice[NumClients] = arbitrate(offered, head_tick_i, turn_q, used_q, weight_i);
    for (int c = 0; c < NumClients; c++) begin
      arb_choice[c] =
          arbitrate(offered & ~(NumClients'(1) << c), head_tick_i, turn_q, used_q, weight_i);
    end

    arb = arb_choice[NumClients];
    for (int c = 0; c < NumClients; c++) begin
      if (error_now[c]) begin
        arb = arb_choice[c];
      end
    end

    grant_valid  = arb.valid;
    grant_client = arb.client;
    turn_d       = arb.turn;
    used_d       = arb.used;
    for (int c = 0; c < NumClients; c++) begin
      granted[c] = grant_valid && grant_client == c[0];
    end
  end

  // Beat fetch from the FIFO into a small buffer ahead of the W channel
  logic [BeatW-1:0] fetch_beat_q;
  logic fetch_valid_q;
  logic fetch_last_q;
  logic fetch_first_q;
  logic fetch_gap_q;
  logic fetch_client_q;
  logic fetching;
  logic fetch;
  logic fetch_done;
  logic beat_ready;
  logic [BeatCountW-1:0] buffer_count;
  logic buffer_valid;
  logic [AxiDataW:0] buffer_out;
  logic [AxiDataW-1:0] fetched;

  assign fetching = order_count_q != '0;
  assign fetch = fetching && 32'(buffer_count) + 32'(fetch_valid_q) < BeatBufferDepth;
  assign fetch_done = fetch && fetch_beat_q == LastBeat;
  assign order_slot = order_count_q == OrderCountW'(1) && !fetch_done;

  always_comb begin
    fetched = rd_data_i[fetch_client_q];
    if (fetch_first_q) begin
      fetched[RecGapBit] = fetched[RecGapBit] || fetch_gap_q;
    end
  end

  sx_fifo #(
      .Width(AxiDataW + 1),
      .Depth(BeatBufferDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fetch_valid_q),
      .in_ready_o (beat_ready),
      .in_data_i  ({fetch_last_q, fetched}),
      .out_valid_o(buffer_valid),
      .out_ready_i(m_wready_i && m_wvalid_o),
      .out_data_o (buffer_out),
      .count_o    (buffer_count)
  );

  // Address and data channels. A beat goes out only once the address of its
  // burst has been accepted.
  logic [AxiAddrW-1:0] awaddr_q;
  logic awid_q;
  logic [AheadW-1:0] aw_ahead_q;
  logic aw_take;
  logic w_take;
  logic last_take;

  assign aw_take = awvalid_q && m_awready_i;
  assign w_take = m_wvalid_o && m_wready_i;
  assign last_take = w_take && m_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      used_q <= '0;
      awvalid_q <= 1'b0;
      awaddr_q <= '0;
      awid_q <= 1'b0;
      aw_ahead_q <= '0;
      order_q <= '0;
      order_count_q <= '0;
      fetch_beat_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_last_q <= 1'b0;
      fetch_first_q <= 1'b0;
      fetch_gap_q <= 1'b0;
      fetch_client_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      turn_q   <= turn_d;
      used_q   <= used_d;

      if (grant_valid) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= slot_addr_q[grant_client];
        awid_q    <= grant_client;
      end else if (aw_take) begin
        awvalid_q <= 1'b0;
      end
      aw_ahead_q <= aw_ahead_q + AheadW'(aw_take) - AheadW'(last_take);

      // Order queue, shifted on each finished fetch
      if (fetch_done) begin
        order_q[0] <= order_q[1];
      end
      if (grant_valid) begin
        order_q[order_slot] <= '{
            client: grant_client,
            gap: gap_take_q[grant_client]
        };
      end
      order_count_q <= order_count_q + OrderCountW'(grant_valid) - OrderCountW'(fetch_done);

      fetch_valid_q <= fetch;
      fetch_last_q  <= fetch_done;
      fetch_first_q <= fetch && fetch_beat_q == '0;
      if (fetch) begin
        fetch_beat_q   <= fetch_beat_q + 1'b1;
        fetch_client_q <= order_q[0].client;
        fetch_gap_q    <= order_q[0].gap;
      end
    end
  end

  // Ring state per client. An OKAY response only moves the write pointer,
  // which the take does not read, so it holds no take back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrptr_q <= '0;
      issue_q <= '0;
      outstanding_q <= '0;
      halted_q <= '0;
      restart_q <= '0;
      gap_take_q <= '0;
      threshold_pending_q <= '0;
      occupancy_q <= '0;
      in_use_q <= '0;
      slot_addr_q <= '0;
      full_q <= '0;
      above_threshold_q <= '0;
      stale_q <= '0;
      level_stale_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (advance[c]) begin
          wrptr_q[c] <= wrptr_q[c] + 1'b1;
        end

        if (resume[c]) begin
          issue_q[c] <= wrptr_q[c];
        end else if (granted[c]) begin
          issue_q[c] <= issue_q[c] + 1'b1;
        end

        outstanding_q[c] <= outstanding_q[c] + CreditW'(granted[c]) - CreditW'(b_client[c]);

        if (error_halt[c]) begin
          halted_q[c] <= 1'b1;
        end else if (resume[c]) begin
          halted_q[c] <= 1'b0;
        end
        if (resume[c]) begin
          restart_q[c] <= 1'b0;
        end else if (halt_clear_i[c] && halted_q[c]) begin
          restart_q[c] <= 1'b1;
        end

        if (drop_take[c] || lost[c]) begin
          gap_take_q[c] <= 1'b1;
        end else if (granted[c]) begin
          gap_take_q[c] <= 1'b0;
        end

        if (advance[c]) begin
          threshold_pending_q[c] <= 1'b1;
        end else if (level_settled[c]) begin
          threshold_pending_q[c] <= 1'b0;
        end

        occupancy_q[c] <= wrptr_q[c] - ring_i[c].rdptr;
        in_use_q[c] <= issue_q[c] - ring_i[c].rdptr;
        slot_addr_q[c] <= {
          ring_i[c].base + RingBaseW'(issue_q[c] & low_mask(ring_i[c].size)),
          {RecordBytesLog2{1'b0}}
        };
        full_q[c] <= (in_use_q[c] & ~low_mask(ring_i[c].size)) != '0;
        above_threshold_q[c] <= occupancy_q[c] >= RingPtrW'(ring_i[c].threshold);
        stale_q[c] <= {stale_q[c][SettleCycles-2:0], ring_write_i[c] || granted[c] || resume[c]};
        level_stale_q[c] <= {level_stale_q[c][SettleCycles-2:0], ring_write_i[c] || advance[c]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      head_take_o[c] = granted[c] || drop_take[c];
      rd_en_o[c] = fetch && order_q[0].client == c[0];
      head_pop_o[c] = drop_take[c] || (fetch_done && order_q[0].client == c[0]);
      threshold_irq_o[c] = threshold_pending_q[c] && level_settled[c] && above_threshold_q[c];
      accept_o[c] = ring_i[c].enable && !halted_q[c];
      idle_o[c] = outstanding_q[c] == '0;
    end
  end
  assign rd_beat_o = fetch_beat_q;
  assign late_drop_o = drop_take;
  assign lost_o = lost;
  assign wrptr_o = wrptr_q;
  assign halted_o = halted_q;
  assign halt_irq_o = error_halt;

  assign m_awvalid_o = awvalid_q;
  assign m_awid_o = AxiIdW'(awid_q);
  assign m_awaddr_o = awaddr_q;
  assign m_awlen_o = 8'(RecordBeats - 1);
  assign m_awsize_o = 3'($clog2(AxiDataW / 8));
  assign m_awburst_o = BurstIncr;
  assign m_awlock_o = 1'b0;
  assign m_awcache_o = CacheModifiableBufferable;
  assign m_awprot_o = 3'b000;
  assign m_awqos_o = 4'd0;
  assign m_wvalid_o = buffer_valid && aw_ahead_q != '0;
  assign m_wdata_o = buffer_out[AxiDataW-1:0];
  assign m_wstrb_o = '1;
  assign m_wlast_o = buffer_out[AxiDataW];
  assign m_bready_o = bready_q;

  // Protocol and ring invariants
  `SX_ASSERT(AwHeld, m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(m_awaddr_o) && $stable
                     (m_awid_o))
  `SX_ASSERT(WHeld, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(m_wdata_o) && $stable
                    (m_wlast_o))
  `SX_ASSERT(BHeldBySubordinate, m_bvalid_i && !m_bready_o |=> m_bvalid_i && $stable(m_bid_i)
                                 && $stable(m_bresp_i))
  `SX_ASSERT(WriteAfterAddress, m_wvalid_o |-> aw_ahead_q != '0)
  `SX_ASSERT(AddressesAheadBounded, 32'(aw_ahead_q) <= OrderDepth + 1)
  `SX_ASSERT(AddressAligned, m_awvalid_o |-> m_awaddr_o[RecordBytesLog2-1:0] == '0)
  `SX_ASSERT(CreditAvailable, grant_valid |-> outstanding_q[grant_client] != AllCredits)
  `SX_ASSERT(ResponseForOutstanding, b_take |-> outstanding_q[b_id_q] != '0)
  `SX_ASSERT(BeatBufferNeverOverflows, fetch_valid_q |-> 32'(buffer_count) < BeatBufferDepth)
  `SX_ASSERT(OrderBounded, order_count_q <= OrderFull)
  `SX_ASSERT(GrantIntoFreePath, grant_valid |-> path_free)
  `SX_ASSERT(
      IssueNeverPassesReader,
      grant_valid |-> {1'b0, in_use_q[grant_client]} < ((RingPtrW + 1)'(1) << ring_i[grant_client].size))
  `SX_ASSERT(TakenHeadValid, (head_take_o & ~head_valid_i) == '0)
  `SX_ASSERT(DropBehindNoBurst, (drop_take & queued) == '0)
  `SX_ASSERT(EngineBeforeTick, grant_valid && head_tick_i[grant_client] |->
                              (offered & ~head_tick_i & ~error_now) == '0)
  `SX_ASSERT(BeatBufferReady, fetch_valid_q |-> beat_ready)
  `SX_ASSERT_KNOWN(ValidKnown, {m_awvalid_o, m_wvalid_o, m_bready_o})
  `SX_ASSERT_KNOWN(ResponseKnown, m_bvalid_i ? {m_bid_i, m_bresp_i} : '0)

  // Issued bursts are either committed or outstanding while the ring runs
  for (genvar c = 0; c < NumClients; c++) begin : g_check
    `SX_ASSERT(IssueIsCommitPlusOutstanding,
               !halted_q[c] |-> issue_q[c] - wrptr_q[c] == RingPtrW'(outstanding_q[c]))
  end

`ifdef SX_ASSERTIONS_ON
  // Ring order per client
  // We keep the ring pointers of the bursts in flight, oldest first. Each
  // OKAY must commit the oldest one, a grant must not reuse the slot of any,
  // and from an error response on nothing commits or is granted until a
  // restart that software asked for.
  logic [NumClients-1:0][MaxOutstanding-1:0][RingPtrW-1:0] flight_q;
  logic [NumClients-1:0] slot_in_flight;
  logic [NumClients-1:0] clear_seen_q;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      slot_in_flight[c] = 1'b0;
      for (int k = 0; k < MaxOutstanding; k++) begin
        if (CreditW'(k) < outstanding_q[c] &&
            ((flight_q[c][k] ^ issue_q[c]) & low_mask(ring_i[c].size)) == '0) begin
          slot_in_flight[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      clear_seen_q <= '0;
    end else begin
      clear_seen_q <= halted_q & (clear_seen_q | halt_clear_i);
      for (int c = 0; c < NumClients; c++) begin
        logic [MaxOutstanding-1:0][RingPtrW-1:0] flight;
        int unsigned tail;
        flight = flight_q[c];
        tail = int'(outstanding_q[c]);
        if (b_client[c]) begin
          flight = flight >> RingPtrW;
          tail = tail - 1;
        end
        if (granted[c] && tail < MaxOutstanding) begin
          flight[tail] = issue_q[c];
        end
        flight_q[c] <= flight;
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_order
    `SX_ASSERT(CommitOldestInFlight, advance[c] |-> flight_q[c][0] == wrptr_q[c])
    `SX_ASSERT(NoSlotIssuedTwice, granted[c] |-> !slot_in_flight[c])
    `SX_ASSERT(ErrorHalts, error_halt[c] |=> halted_q[c])
    `SX_ASSERT(NoCommitAfterError, error_halt[c] || halted_q[c] |=> $stable(wrptr_q[c]))
    `SX_ASSERT(NoGrantAfterError, granted[c] |-> !error_now[c] && !error_halt[c] && !halted_q[c])
    `SX_ASSERT(RestartOnRequest, halted_q[c] && !(clear_seen_q[c] && outstanding_q[c] == '0) |=>
                                 halted_q[c])
  end
`endif

endmodule
