// AXI4 write manager for the record rings. Each record at a FIFO head is either
// dropped (ring off, halted or full) or written as one 64-byte burst, and the
// clients share the bursts by weighted round robin. Each client has at most one
// burst outstanding, and its write pointer advances on the OKAY response.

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

    input  logic [NumClients-1:0]              head_valid_i,
    input  logic [NumClients-1:0][RecordW-1:0] head_data_i,
    output logic [NumClients-1:0]              head_pop_o,

    output logic [NumClients-1:0]               accept_o,
    output logic [NumClients-1:0]               late_drop_o,
    output logic [NumClients-1:0][RingPtrW-1:0] wrptr_o,
    output logic [NumClients-1:0]               halted_o,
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

  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);
  localparam int unsigned SettleCycles = 2;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiableBufferable = 4'b0011;

  // Ring position, two pipeline stages behind the pointers
  logic [NumClients-1:0][RingPtrW-1:0] wrptr_q;
  logic [NumClients-1:0] halted_q;
  logic [NumClients-1:0] outstanding_q;
  logic [NumClients-1:0] gap_take_q;
  logic [NumClients-1:0] threshold_pending_q;
  logic [NumClients-1:0][RingPtrW-1:0] occupancy_q;
  logic [NumClients-1:0][AxiAddrW-1:0] slot_addr_q;
  logic [NumClients-1:0] full_q;
  logic [NumClients-1:0] above_threshold_q;
  logic [NumClients-1:0][SettleCycles-1:0] stale_q;
  logic [NumClients-1:0] settled;

  function automatic logic [RingPtrW-1:0] low_mask(logic [RingSizeW-1:0] size);
    return ~({RingPtrW{1'b1}} << size);
  endfunction

  // Response channel
  logic bready_q;
  logic b_take;
  logic b_okay;
  logic [NumClients-1:0] b_client;
  logic [NumClients-1:0] advance;
  logic [NumClients-1:0] error_halt;

  assign b_take = m_bvalid_i && bready_q;
  assign b_okay = m_bresp_i == RespOkay;
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      b_client[c] = b_take && m_bid_i == AxiIdW'(c);
      advance[c] = b_client[c] && b_okay;
      error_halt[c] = b_client[c] && !b_okay;
    end
  end

  // Take or drop the record at each FIFO head
  logic [NumClients-1:0] eligible;
  logic [NumClients-1:0] ring_ok;
  logic [NumClients-1:0] candidate;
  logic [NumClients-1:0] drop_take;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      settled[c]   = stale_q[c] == '0;
      eligible[c]  = head_valid_i[c] && !outstanding_q[c] && settled[c];
      ring_ok[c]   = ring_i[c].enable && !halted_q[c] && !full_q[c];
      candidate[c] = eligible[c] && ring_ok[c];
      drop_take[c] = eligible[c] && !ring_ok[c];
    end
  end

  // Weighted round robin over bursts. The turn holder keeps its turn while its
  // previous burst waits for the response, otherwise one outstanding burst per
  // client would turn any weights into plain alternation.
  logic idle_q;
  logic turn_q, turn_d;
  logic [WeightW-1:0] used_q, used_d;
  logic grant_valid;
  logic grant_client;
  logic [WeightW-1:0] weight_granted;
  logic [WeightW-1:0] used_next;
  logic [NumClients-1:0] granted;

  always_comb begin
    grant_valid  = 1'b0;
    grant_client = turn_q;
    if (idle_q) begin
      if (head_valid_i[turn_q]) begin
        grant_valid = candidate[turn_q];
      end else if (candidate[!turn_q]) begin
        grant_valid  = 1'b1;
        grant_client = !turn_q;
      end
    end

    for (int c = 0; c < NumClients; c++) begin
      granted[c] = grant_valid && grant_client == c[0];
    end

    weight_granted = weight_i[grant_client] == '0 ? WeightW'(1) : weight_i[grant_client];
    used_next = grant_client == turn_q ? used_q + 1'b1 : WeightW'(1);
    turn_d = turn_q;
    used_d = used_q;
    if (grant_valid) begin
      if (used_next >= weight_granted) begin
        turn_d = !grant_client;
        used_d = '0;
      end else begin
        turn_d = grant_client;
        used_d = used_next;
      end
    end
  end

  // Burst datapath
  logic active_q;
  logic awvalid_q;
  logic [AxiAddrW-1:0] awaddr_q;
  logic wvalid_q;
  logic [AxiDataW-1:0] wdata_q;
  logic [BeatW-1:0] beat_q;
  logic burst_gap_q;
  logic aw_take;
  logic w_take;
  logic last_take;
  logic [RecordW-1:0] burst_record;
  logic [BeatW-1:0] next_beat;
  logic [AxiDataW-1:0] next_wdata;

  assign aw_take = awvalid_q && m_awready_i;
  assign w_take = wvalid_q && m_wready_i;
  assign last_take = w_take && beat_q == LastBeat;
  assign next_beat = aw_take ? '0 : beat_q + 1'b1;

  always_comb begin
    burst_record = head_data_i[active_q];
    burst_record[RecGapBit] = burst_record[RecGapBit] || burst_gap_q;
    next_wdata = burst_record[next_beat*AxiDataW+:AxiDataW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
      turn_q <= 1'b0;
      used_q <= '0;
      active_q <= 1'b0;
      awvalid_q <= 1'b0;
      awaddr_q <= '0;
      wvalid_q <= 1'b0;
      wdata_q <= '0;
      beat_q <= '0;
      burst_gap_q <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      turn_q   <= turn_d;
      used_q   <= used_d;
      if (grant_valid) begin
        idle_q <= 1'b0;
        active_q <= grant_client;
        awvalid_q <= 1'b1;
        awaddr_q <= slot_addr_q[grant_client];
        burst_gap_q <= gap_take_q[grant_client];
      end else if (last_take) begin
        idle_q <= 1'b1;
      end
      if (aw_take) begin
        awvalid_q <= 1'b0;
        wvalid_q  <= 1'b1;
      end else if (last_take) begin
        wvalid_q <= 1'b0;
      end
      if (aw_take || w_take) begin
        beat_q  <= next_beat;
        wdata_q <= next_wdata;
      end
    end
  end

  // Ring state per client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrptr_q <= '0;
      halted_q <= '0;
      outstanding_q <= '0;
      gap_take_q <= '0;
      threshold_pending_q <= '0;
      occupancy_q <= '0;
      slot_addr_q <= '0;
      full_q <= '0;
      above_threshold_q <= '0;
      stale_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (advance[c]) begin
          wrptr_q[c] <= wrptr_q[c] + 1'b1;
        end
        halted_q[c] <= (halted_q[c] && !halt_clear_i[c]) || error_halt[c];
        if (granted[c]) begin
          outstanding_q[c] <= 1'b1;
        end else if (b_client[c]) begin
          outstanding_q[c] <= 1'b0;
        end
        if (drop_take[c] || error_halt[c]) begin
          gap_take_q[c] <= 1'b1;
        end else if (granted[c]) begin
          gap_take_q[c] <= 1'b0;
        end

        if (advance[c]) begin
          threshold_pending_q[c] <= 1'b1;
        end else if (settled[c]) begin
          threshold_pending_q[c] <= 1'b0;
        end

        occupancy_q[c] <= wrptr_q[c] - ring_i[c].rdptr;
        slot_addr_q[c] <= {
          ring_i[c].base + RingBaseW'(wrptr_q[c] & low_mask(ring_i[c].size)),
          {RecordBytesLog2{1'b0}}
        };
        full_q[c] <= (occupancy_q[c] & ~low_mask(ring_i[c].size)) != '0;
        above_threshold_q[c] <= occupancy_q[c] >= RingPtrW'(ring_i[c].threshold);
        stale_q[c] <= {stale_q[c][SettleCycles-2:0], ring_write_i[c] || advance[c]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      head_pop_o[c] = drop_take[c] || (last_take && active_q == c[0]);
      threshold_irq_o[c] = threshold_pending_q[c] && settled[c] && above_threshold_q[c];
      accept_o[c] = ring_i[c].enable && !halted_q[c];
    end
  end
  assign late_drop_o = drop_take | error_halt;
  assign wrptr_o = wrptr_q;
  assign halted_o = halted_q;
  assign halt_irq_o = error_halt;

  assign m_awvalid_o = awvalid_q;
  assign m_awid_o = AxiIdW'(active_q);
  assign m_awaddr_o = awaddr_q;
  assign m_awlen_o = 8'(RecordBeats - 1);
  assign m_awsize_o = 3'($clog2(AxiDataW / 8));
  assign m_awburst_o = BurstIncr;
  assign m_awlock_o = 1'b0;
  assign m_awcache_o = CacheModifiableBufferable;
  assign m_awprot_o = 3'b000;
  assign m_awqos_o = 4'd0;
  assign m_wvalid_o = wvalid_q;
  assign m_wdata_o = wdata_q;
  assign m_wstrb_o = '1;
  assign m_wlast_o = wvalid_q && beat_q == LastBeat;
  assign m_bready_o = bready_q;

  // Protocol and ring invariants
  `SX_ASSERT(AwHeld, m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(m_awaddr_o) && $stable
                     (m_awid_o))
  `SX_ASSERT(WHeld, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(m_wdata_o) && $stable
                    (m_wlast_o))
  `SX_ASSERT(BHeldBySubordinate, m_bvalid_i && !m_bready_o |=> m_bvalid_i && $stable(m_bid_i)
                                 && $stable(m_bresp_i))
  `SX_ASSERT(WriteAfterAddress, m_wvalid_o |-> !m_awvalid_o)
  `SX_ASSERT(AddressAligned, m_awvalid_o |-> m_awaddr_o[RecordBytesLog2-1:0] == '0)
  `SX_ASSERT(LastOnEighthBeat, m_wvalid_o && m_wlast_o |-> beat_q == LastBeat)
  `SX_ASSERT(OneBurstPerClient, grant_valid |-> !outstanding_q[grant_client])
  `SX_ASSERT(ResponseForOutstanding, b_take |-> outstanding_q[m_bid_i])
  `SX_ASSERT(ResponseAfterLastBeat, b_take |-> idle_q || active_q != m_bid_i)
  `SX_ASSERT(
      PointersNeverPass,
      grant_valid |-> {1'b0, occupancy_q[grant_client]} < ((RingPtrW + 1)'(1) << ring_i[grant_client].size))
  `SX_ASSERT(HeadHeldDuringBurst, !idle_q |-> head_valid_i[active_q])
  `SX_ASSERT_KNOWN(ValidKnown, {m_awvalid_o, m_wvalid_o, m_bready_o})
  `SX_ASSERT_KNOWN(ResponseKnown, m_bvalid_i ? {m_bid_i, m_bresp_i} : '0)

endmodule
