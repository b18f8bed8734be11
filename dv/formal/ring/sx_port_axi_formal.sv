// Proof harness for sx_port_axi: commit order, halt on error and slot reuse
//
// The subordinate answers any burst whose address it has taken, in order per
// ID and in any order between the two IDs, with OKAY, SLVERR or DECERR, so
// it may even answer before the last beat, which AXI4 forbids. Every order
// that AXI4 allows is therefore covered. One burst is picked freely at its
// address handshake and followed to its response.

module sx_port_axi_formal
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input ring_cfg_t [NumClients-1:0]               ring_i,
    input logic      [NumClients-1:0]               ring_write_i,
    input logic      [NumClients-1:0]               halt_clear_i,
    input logic      [NumClients-1:0][ WeightW-1:0] weight_i,
    input logic      [NumClients-1:0]               head_valid_i,
    input logic      [NumClients-1:0]               head_tick_i,
    input logic      [NumClients-1:0][AxiDataW-1:0] rd_data_i,
    input logic                                     m_awready_i,
    input logic                                     m_wready_i,
    input logic                                     m_bvalid_i,
    input logic      [    AxiIdW-1:0]               m_bid_i,
    input logic      [           1:0]               m_bresp_i,
    input logic                                     watch_i
);

  typedef logic [RingPtrW-1:0] ptr_t;
  typedef logic [RingBaseW-1:0] slot_t;
  typedef logic [CreditW-1:0] count_t;

  function automatic slot_t slot_mask(logic [RingSizeW-1:0] size);
    return ~({RingBaseW{1'b1}} << size);
  endfunction

  // Slot that an address names in its client's ring
  function automatic slot_t slot_of(logic [AxiAddrW-1:0] addr, ring_cfg_t ring);
    return (addr[AxiAddrW-1:RecordBytesLog2] - ring.base) & slot_mask(ring.size);
  endfunction

  function automatic slot_t ptr_slot(ptr_t ptr, ring_cfg_t ring);
    return slot_t'(ptr) & slot_mask(ring.size);
  endfunction

  logic [NumClients-1:0] head_take;
  logic [NumClients-1:0] rd_en;
  logic [BeatW-1:0] rd_beat;
  logic [NumClients-1:0] head_pop;
  logic [NumClients-1:0] accept;
  logic [NumClients-1:0] late_drop;
  logic [NumClients-1:0] lost;
  ptr_t [NumClients-1:0] wrptr;
  logic [NumClients-1:0] halted;
  logic [NumClients-1:0] idle;
  logic [NumClients-1:0] halt_irq;
  logic [NumClients-1:0] threshold_irq;
  logic m_awvalid;
  logic [AxiIdW-1:0] m_awid;
  logic [AxiAddrW-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [3:0] m_awqos;
  logic m_wvalid;
  logic [AxiDataW-1:0] m_wdata;
  logic [AxiDataW/8-1:0] m_wstrb;
  logic m_wlast;
  logic m_bready;

  sx_port_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_i         (ring_i),
      .ring_write_i   (ring_write_i),
      .halt_clear_i   (halt_clear_i),
      .weight_i       (weight_i),
      .head_valid_i   (head_valid_i),
      .head_tick_i    (head_tick_i),
      .head_take_o    (head_take),
      .rd_en_o        (rd_en),
      .rd_beat_o      (rd_beat),
      .rd_data_i      (rd_data_i),
      .head_pop_o     (head_pop),
      .accept_o       (accept),
      .late_drop_o    (late_drop),
      .lost_o         (lost),
      .wrptr_o        (wrptr),
      .halted_o       (halted),
      .idle_o         (idle),
      .halt_irq_o     (halt_irq),
      .threshold_irq_o(threshold_irq),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (m_awready_i),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_awaddr),
      .m_awlen_o      (m_awlen),
      .m_awsize_o     (m_awsize),
      .m_awburst_o    (m_awburst),
      .m_awlock_o     (m_awlock),
      .m_awcache_o    (m_awcache),
      .m_awprot_o     (m_awprot),
      .m_awqos_o      (m_awqos),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast),
      .m_bvalid_i     (m_bvalid_i),
      .m_bready_o     (m_bready),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i)
  );

  // Handshakes and the values of the cycle before
  logic reset_seen_q = 1'b0;
  logic [NumClients-1:0] clear_q;
  count_t [NumClients-1:0] taken_q;
  logic [NumClients-1:0][CreditW+1:0] in_flight;
  logic aw_take;
  logic b_take;
  logic [NumClients-1:0] aw_of;
  logic [NumClients-1:0] b_of;
  logic [NumClients-1:0] new_aw;
  logic [NumClients-1:0] error_take;
  logic [NumClients-1:0] okay_seen;
  logic [NumClients-1:0] error_seen;
  logic live_q;
  logic awvalid_q;
  logic aw_take_q;
  ring_cfg_t [NumClients-1:0] ring_q;
  logic [NumClients-1:0] ring_write_q;
  logic [NumClients-1:0] idle_q;
  logic [NumClients-1:0] halted_q;
  ptr_t [NumClients-1:0] wrptr_q;
  logic [NumClients-1:0] error_take_q;
  logic [NumClients-1:0] error_seen_q;
  logic [NumClients-1:0] commit_q;
  logic [NumClients-1:0] release_q;
  logic bvalid_q;
  logic bready_q;
  logic [AxiIdW-1:0] bid_q;
  logic [1:0] bresp_q;

  // Responses as the manager registers them
  logic seen_valid_q;
  logic [AxiIdW-1:0] seen_id_q;
  logic [1:0] seen_resp_q;

  assign aw_take = m_awvalid && m_awready_i;
  assign b_take  = m_bvalid_i && m_bready;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      aw_of[c] = aw_take && m_awid == AxiIdW'(c);
      b_of[c] = b_take && m_bid_i == AxiIdW'(c);
      new_aw[c] = m_awvalid && (!awvalid_q || aw_take_q) && m_awid == AxiIdW'(c);
      error_take[c] = b_of[c] && m_bresp_i != RespOkay;
      okay_seen[c] = seen_valid_q && seen_id_q == AxiIdW'(c) && seen_resp_q == RespOkay;
      error_seen[c] = seen_valid_q && seen_id_q == AxiIdW'(c) && seen_resp_q != RespOkay;
    end
  end

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      awvalid_q    <= 1'b0;
      aw_take_q    <= 1'b0;
      ring_q       <= '0;
      ring_write_q <= '0;
      idle_q       <= '0;
      halted_q     <= '0;
      wrptr_q      <= '0;
      error_take_q <= '0;
      error_seen_q <= '0;
      commit_q     <= '0;
      release_q    <= '0;
      bvalid_q     <= 1'b0;
      bready_q     <= 1'b0;
      bid_q        <= '0;
      bresp_q      <= '0;
      seen_valid_q <= 1'b0;
      seen_id_q    <= '0;
      seen_resp_q  <= '0;
    end else begin
      live_q       <= 1'b1;
      awvalid_q    <= m_awvalid;
      aw_take_q    <= aw_take;
      ring_q       <= ring_i;
      ring_write_q <= ring_write_i;
      idle_q       <= idle;
      halted_q     <= halted;
      wrptr_q      <= wrptr;
      error_take_q <= error_take;
      error_seen_q <= error_seen;
      commit_q     <= okay_seen & ~halted;
      for (int c = 0; c < NumClients; c++) begin
        release_q[c] <= clear_q[c] && in_flight[c] == '0;
      end
      bvalid_q     <= m_bvalid_i;
      bready_q     <= m_bready;
      bid_q        <= m_bid_i;
      bresp_q      <= m_bresp_i;
      seen_valid_q <= b_take;
      if (b_take) begin
        seen_id_q   <= m_bid_i;
        seen_resp_q <= m_bresp_i;
      end
    end
  end

  // Subordinate: bursts whose address was taken and not yet answered, per ID

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        taken_q[c] <= taken_q[c] + count_t'(aw_of[c]) - count_t'(b_of[c]);
      end
    end
  end

  // Environment
  // One reset in the first cycle, with the ring registers at their reset
  // values. A response names a burst of its ID that
  // was taken and not yet answered, and waits for its handshake. Ring
  // registers change only in the cycle after their write, base and size only
  // while the ring is disabled and idle, and the read pointer only forward
  // and never past the write pointer.
  always_comb begin
    assume (rst_ni == reset_seen_q);
    assume (m_bresp_i != RespExOkay);
    if (m_bvalid_i) begin
      assume (taken_q[m_bid_i] != '0);
    end
    if (bvalid_q && !bready_q) begin
      assume (m_bvalid_i && m_bid_i == bid_q && m_bresp_i == bresp_q);
    end
    if (!live_q) begin
      assume (ring_i == '0);
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (ring_i[c] != ring_q[c]) begin
          assume (ring_write_q[c]);
        end
        if (ring_i[c].base != ring_q[c].base || ring_i[c].size != ring_q[c].size) begin
          assume (!ring_q[c].enable && idle_q[c]);
        end
        assume (ring_i[c].rdptr - ring_q[c].rdptr <= wrptr_q[c] - ring_q[c].rdptr);
        assume (ring_i[c].size <= RingSizeW'(MaxRingSize));
      end
    end
  end

  // Watched burst, from its address handshake to its response
  logic   watch_q;
  logic   watch_client_q;
  slot_t  watch_slot_q;
  count_t watch_ahead_q;
  logic   answer_q;
  logic   answer_client_q;
  slot_t  answer_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q         <= 1'b0;
      watch_client_q  <= 1'b0;
      watch_slot_q    <= '0;
      watch_ahead_q   <= '0;
      answer_q        <= 1'b0;
      answer_client_q <= 1'b0;
      answer_slot_q   <= '0;
    end else begin
      answer_q <= 1'b0;
      if (watch_q && b_of[watch_client_q]) begin
        if (watch_ahead_q == '0) begin
          watch_q         <= 1'b0;
          answer_q        <= 1'b1;
          answer_client_q <= watch_client_q;
          answer_slot_q   <= watch_slot_q;
        end else begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
      end
      if (!watch_q && aw_take && watch_i) begin
        watch_q        <= 1'b1;
        watch_client_q <= m_awid[0];
        watch_slot_q   <= slot_of(m_awaddr, ring_i[m_awid]);
        watch_ahead_q  <= taken_q[m_awid] - count_t'(b_of[m_awid]);
      end
    end
  end

  // Restart requests seen while halted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (halt_clear_i[c] && halted[c]) begin
          clear_q[c] <= 1'b1;
        end else if (!halted[c]) begin
          clear_q[c] <= 1'b0;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (live_q) begin
      for (int c = 0; c < NumClients; c++) begin
        // Each OKAY of a running ring commits exactly one record, and
        // nothing else moves the write pointer
        assert (wrptr[c] == wrptr_q[c] + ptr_t'(commit_q[c]));

        // The first error halts the ring, and only a restart request with
        // nothing outstanding lifts the halt
        if (!halted_q[c]) begin
          assert (halted[c] == error_seen_q[c]);
        end else if (!halted[c]) begin
          assert (release_q[c]);
        end

        // No burst is taken in the cycle of an error response or later
        if (new_aw[c]) begin
          assert (!halted_q[c] && !error_take_q[c] && !error_seen_q[c]);
        end

        // No slot is issued again while its burst awaits its response
        if (new_aw[c] && watch_q && watch_client_q == c[0]) begin
          assert (slot_of(m_awaddr, ring_i[c]) != watch_slot_q);
        end
      end

      // The watched burst commits exactly its own slot, so every earlier
      // burst of its client has committed and no later one has
      if (answer_q && !halted[answer_client_q]) begin
        assert (ptr_slot(wrptr[answer_client_q], ring_i[answer_client_q]) == answer_slot_q);
      end
    end
  end

  // Induction strengthening: the manager's response register and credits
  // match the subordinate's view, a running ring's pointers span exactly the
  // bursts in flight, the address waiting for its handshake names the last
  // slot issued, the read pointer stays behind the write pointer, and the
  // watched burst sits at its place in the line
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      in_flight[c] = (CreditW+2)'(taken_q[c]) + (CreditW+2)'(m_awvalid && m_awid == AxiIdW'(c)) +
          (CreditW+2)'(seen_valid_q && seen_id_q == AxiIdW'(c));
    end
  end

  always_comb begin
    if (live_q) begin
      assert (u_axi.bready_q);
      assert (u_axi.b_valid_q == seen_valid_q);
      if (seen_valid_q) begin
        assert (u_axi.b_id_q == seen_id_q && u_axi.b_resp_q == seen_resp_q);
      end
      for (int c = 0; c < NumClients; c++) begin
        assert ((CreditW + 2)'(u_axi.outstanding_q[c]) == in_flight[c]);
        assert (u_axi.outstanding_q[c] <= count_t'(MaxOutstanding));
        assert (u_axi.halted_q[c] == halted[c]);
        assert (!u_axi.restart_q[c] || clear_q[c] && halted[c]);
        assert (u_axi.wrptr_q[c] - ring_i[c].rdptr <= u_axi.issue_q[c] - ring_i[c].rdptr);
        if (!halted[c]) begin
          assert (u_axi.issue_q[c] - u_axi.wrptr_q[c] == ptr_t'(in_flight[c]));
        end
        if (u_axi.awvalid_q && u_axi.awid_q == c[0]) begin
          assert (slot_of(u_axi.awaddr_q, ring_i[c]) ==
                  ptr_slot(u_axi.issue_q[c] - 1'b1, ring_i[c]));
        end
      end
      if (watch_q) begin
        assert (watch_ahead_q < taken_q[watch_client_q]);
        if (!halted[watch_client_q]) begin
          assert (watch_slot_q == ptr_slot(
              wrptr[watch_client_q] + ptr_t'(watch_ahead_q) +
              ptr_t'(seen_valid_q && seen_id_q == AxiIdW'(watch_client_q)),
              ring_i[watch_client_q]
          ));
        end
      end
      if (answer_q) begin
        assert (seen_valid_q && seen_id_q == AxiIdW'(answer_client_q));
      end
    end
  end

endmodule
