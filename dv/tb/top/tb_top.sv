// Top-level testbench of sx_top
module tb_top;
  import sx_tb_pkg::*;

  sx_tb_ctl_if ctl ();

  // Clocks at exactly 14 core cycles per front-end cycle. The core clock can
  // be held low to back up the front-end FIFO.
  initial begin
    ctl.clk = 1'b0;
    ctl.core_run = 1'b1;
    forever begin
      #(CorePeriodPs / 2);
      if (ctl.core_run || ctl.clk) ctl.clk = ~ctl.clk;
    end
  end

  // A test can run the front end faster than the specified sample rate
  initial begin
    ctl.fe_period_ps = FePeriodPs;
    void'($value$plusargs("fe_period_ps=%d", ctl.fe_period_ps));
    ctl.fe_clk = 1'b0;
    forever #(ctl.fe_period_ps / 2) ctl.fe_clk = ~ctl.fe_clk;
  end

  // Both resets fall shortly after time zero, so every asynchronous reset
  // sees an edge before the first clock edge
  initial begin
    ctl.rst_n = 1'b1;
    ctl.fe_rst_n = 1'b1;
    ctl.core_cycles = 0;
    #1;
    ctl.rst_n = 1'b0;
    ctl.fe_rst_n = 1'b0;
  end

  always @(posedge ctl.clk) ctl.core_cycles <= ctl.core_cycles + 1;

  sx_tb_axil_if lite0 (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );
  sx_tb_axil_if lite1 (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );
  sx_tb_axi_if axi (
      .clk  (ctl.clk),
      .rst_n(ctl.rst_n)
  );
  sx_tb_fe_if fe (
      .clk  (ctl.fe_clk),
      .rst_n(ctl.fe_rst_n)
  );

  logic [1:0] irq;
  assign ctl.irq = irq;

  sx_top u_dut (
      .clk_i       (ctl.clk),
      .rst_ni      (ctl.rst_n),
      .fe_clk_i    (ctl.fe_clk),
      .fe_rst_ni   (ctl.fe_rst_n),
      .fe_valid_i  (fe.valid),
      .fe_i_i      (fe.i),
      .fe_q_i      (fe.q),
      .fe_accept_o (fe.accept),
      .s0_awvalid_i(lite0.awvalid),
      .s0_awready_o(lite0.awready),
      .s0_awaddr_i (lite0.awaddr),
      .s0_awprot_i (lite0.awprot),
      .s0_wvalid_i (lite0.wvalid),
      .s0_wready_o (lite0.wready),
      .s0_wdata_i  (lite0.wdata),
      .s0_wstrb_i  (lite0.wstrb),
      .s0_bvalid_o (lite0.bvalid),
      .s0_bready_i (lite0.bready),
      .s0_bresp_o  (lite0.bresp),
      .s0_arvalid_i(lite0.arvalid),
      .s0_arready_o(lite0.arready),
      .s0_araddr_i (lite0.araddr),
      .s0_arprot_i (lite0.arprot),
      .s0_rvalid_o (lite0.rvalid),
      .s0_rready_i (lite0.rready),
      .s0_rdata_o  (lite0.rdata),
      .s0_rresp_o  (lite0.rresp),
      .s1_awvalid_i(lite1.awvalid),
      .s1_awready_o(lite1.awready),
      .s1_awaddr_i (lite1.awaddr),
      .s1_awprot_i (lite1.awprot),
      .s1_wvalid_i (lite1.wvalid),
      .s1_wready_o (lite1.wready),
      .s1_wdata_i  (lite1.wdata),
      .s1_wstrb_i  (lite1.wstrb),
      .s1_bvalid_o (lite1.bvalid),
      .s1_bready_i (lite1.bready),
      .s1_bresp_o  (lite1.bresp),
      .s1_arvalid_i(lite1.arvalid),
      .s1_arready_o(lite1.arready),
      .s1_araddr_i (lite1.araddr),
      .s1_arprot_i (lite1.arprot),
      .s1_rvalid_o (lite1.rvalid),
      .s1_rready_i (lite1.rready),
      .s1_rdata_o  (lite1.rdata),
      .s1_rresp_o  (lite1.rresp),
      .m_awid_o    (axi.awid),
      .m_awaddr_o  (axi.awaddr),
      .m_awlen_o   (axi.awlen),
      .m_awsize_o  (axi.awsize),
      .m_awburst_o (axi.awburst),
      .m_awlock_o  (axi.awlock),
      .m_awcache_o (axi.awcache),
      .m_awprot_o  (axi.awprot),
      .m_awqos_o   (axi.awqos),
      .m_awvalid_o (axi.awvalid),
      .m_awready_i (axi.awready),
      .m_wdata_o   (axi.wdata),
      .m_wstrb_o   (axi.wstrb),
      .m_wlast_o   (axi.wlast),
      .m_wvalid_o  (axi.wvalid),
      .m_wready_i  (axi.wready),
      .m_bid_i     (axi.bid),
      .m_bresp_i   (axi.bresp),
      .m_bvalid_i  (axi.bvalid),
      .m_bready_o  (axi.bready),
      .irq_o       (irq)
  );

  // The netlist keeps no RTL names inside the units, so the probes below are
  // left out of the gate-level build and a test that needs them stops there.
`ifdef SX_GLS
  initial begin
    ctl.hold_intake = 1'b0;
    @(posedge ctl.hold_intake);
    $fatal(1, "loop intake hold needs the RTL build");
  end
`else
  // Loop engine intake held by a test. The flop behind in_ready_o also gates
  // the loop queue's own push, so forcing it stops both sides of the handshake.
  initial begin
    ctl.hold_intake = 1'b0;
    forever begin
      @(posedge ctl.hold_intake);
      force u_dut.u_loop.u_queue.ready_q = 1'b0;
      @(negedge ctl.hold_intake);
      release u_dut.u_loop.u_queue.ready_q;
    end
  end

  // Commands and answers on the scheduler's three lanes
  always @(posedge ctl.clk) begin
    if (!ctl.rst_n) begin
      sx_tb_cmd_log::reset();
    end else begin
      for (int lane = 0; lane < 3; lane++) begin
        if (u_dut.rsp_valid[lane]) sx_tb_cmd_log::answer(lane, u_dut.rsp, ctl.core_cycles);
        if (u_dut.cmd_valid[lane] && u_dut.cmd_ready[lane]) begin
          sx_tb_cmd_log::issue(lane, u_dut.cmd[lane], ctl.core_cycles);
        end
      end
    end
  end
`endif

  // Test selection, result and watchdog
  initial begin
    sx_tb_vifs vifs;
    sx_tb_test test;
    string name;
    longint seed;
    longint limit_us;
    bit reached;
    vifs = new();
    vifs.ctl = ctl;
    vifs.lite0 = lite0;
    vifs.lite1 = lite1;
    vifs.lite[0] = lite0;
    vifs.lite[1] = lite1;
    vifs.axi = axi;
    vifs.fe = fe;
    seed = 1;
    limit_us = 15000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("limit_us=%d", limit_us));
    void'($urandom(32'(seed)));
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=NAME given");
    test = make_test(name, vifs, seed);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s seed %0d", name, seed);
    fork
      test.run();
      begin
        #(limit_us * 1_000_000);
        sx_tb_log::error($sformatf("watchdog: %0d us of simulated time", limit_us));
      end
    join_any
    reached = sx_tb_log::errors == 0 && test.reached();
    sx_tb_log::summary();
    if (sx_tb_log::errors == 0 && reached) begin
      $display("%s: %0d core cycles", name, ctl.core_cycles);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s", name);
    end
  end
endmodule
