// Reset from unknown state of the synthesized block, for Icarus with four-state cells

`timescale 1ps / 1ps

module tb_top_reset_x;

  localparam int CoreHalf = 873;
  localparam int FeHalf = 12219;
  localparam int ResetCycles = 16;
  localparam int WatchCycles = 2000;
  localparam int TimeoutCycles = 20000;
  localparam int NumPorts = 2;
  localparam int AddrW = 20;
  localparam int DataW = 32;
  localparam logic [AddrW-1:0] AddrId = 20'h00000;
  localparam logic [AddrW-1:0] AddrClient = 20'h00004;
  localparam logic [AddrW-1:0] AddrPartChan = 20'h00010;
  localparam logic [AddrW-1:0] AddrAllocQuota = 20'h00034;
  localparam logic [AddrW-1:0] AddrIrqEnable = 20'h00084;
  localparam logic [AddrW-1:0] AddrIrqThreshold = 20'h00088;
  localparam logic [DataW-1:0] IdValue = 32'h53584731;
  localparam logic [1:0] RespOkay = 2'b00;

  logic clk_i = 1'b0;
  logic fe_clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic fe_rst_ni = 1'b1;

  // Subordinate ports, driven by the tasks below
  logic [NumPorts-1:0] awvalid = '0;
  logic [NumPorts-1:0][AddrW-1:0] awaddr = '0;
  logic [NumPorts-1:0] wvalid = '0;
  logic [NumPorts-1:0][DataW-1:0] wdata = '0;
  logic [NumPorts-1:0] bready = '0;
  logic [NumPorts-1:0] arvalid = '0;
  logic [NumPorts-1:0][AddrW-1:0] araddr = '0;
  logic [NumPorts-1:0] rready = '0;
  wire [NumPorts-1:0] awready;
  wire [NumPorts-1:0] wready;
  wire [NumPorts-1:0] bvalid;
  wire [NumPorts-1:0][1:0] bresp;
  wire [NumPorts-1:0] arready;
  wire [NumPorts-1:0] rvalid;
  wire [NumPorts-1:0][DataW-1:0] rdata;
  wire [NumPorts-1:0][1:0] rresp;

  // Manager, never answered
  wire m_awid_o;
  wire [31:0] m_awaddr_o;
  wire [7:0] m_awlen_o;
  wire [2:0] m_awsize_o;
  wire [1:0] m_awburst_o;
  wire m_awlock_o;
  wire [3:0] m_awcache_o;
  wire [2:0] m_awprot_o;
  wire [3:0] m_awqos_o;
  wire m_awvalid_o;
  wire [63:0] m_wdata_o;
  wire [7:0] m_wstrb_o;
  wire m_wlast_o;
  wire m_wvalid_o;
  wire m_bready_o;
  wire fe_accept_o;
  wire [1:0] irq_o;

  always #(CoreHalf) clk_i = ~clk_i;

  initial begin
    #(CoreHalf / 3);
    forever #(FeHalf) fe_clk_i = ~fe_clk_i;
  end

  sx_top u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fe_clk_i    (fe_clk_i),
      .fe_rst_ni   (fe_rst_ni),
      .fe_valid_i  (1'b0),
      .fe_i_i      (4'd0),
      .fe_q_i      (4'd0),
      .fe_accept_o (fe_accept_o),
      .s0_awvalid_i(awvalid[0]),
      .s0_awready_o(awready[0]),
      .s0_awaddr_i (awaddr[0]),
      .s0_awprot_i (3'd0),
      .s0_wvalid_i (wvalid[0]),
      .s0_wready_o (wready[0]),
      .s0_wdata_i  (wdata[0]),
      .s0_wstrb_i  (4'hF),
      .s0_bvalid_o (bvalid[0]),
      .s0_bready_i (bready[0]),
      .s0_bresp_o  (bresp[0]),
      .s0_arvalid_i(arvalid[0]),
      .s0_arready_o(arready[0]),
      .s0_araddr_i (araddr[0]),
      .s0_arprot_i (3'd0),
      .s0_rvalid_o (rvalid[0]),
      .s0_rready_i (rready[0]),
      .s0_rdata_o  (rdata[0]),
      .s0_rresp_o  (rresp[0]),
      .s1_awvalid_i(awvalid[1]),
      .s1_awready_o(awready[1]),
      .s1_awaddr_i (awaddr[1]),
      .s1_awprot_i (3'd0),
      .s1_wvalid_i (wvalid[1]),
      .s1_wready_o (wready[1]),
      .s1_wdata_i  (wdata[1]),
      .s1_wstrb_i  (4'hF),
      .s1_bvalid_o (bvalid[1]),
      .s1_bready_i (bready[1]),
      .s1_bresp_o  (bresp[1]),
      .s1_arvalid_i(arvalid[1]),
      .s1_arready_o(arready[1]),
      .s1_araddr_i (araddr[1]),
      .s1_arprot_i (3'd0),
      .s1_rvalid_o (rvalid[1]),
      .s1_rready_i (rready[1]),
      .s1_rdata_o  (rdata[1]),
      .s1_rresp_o  (rresp[1]),
      .m_awid_o    (m_awid_o),
      .m_awaddr_o  (m_awaddr_o),
      .m_awlen_o   (m_awlen_o),
      .m_awsize_o  (m_awsize_o),
      .m_awburst_o (m_awburst_o),
      .m_awlock_o  (m_awlock_o),
      .m_awcache_o (m_awcache_o),
      .m_awprot_o  (m_awprot_o),
      .m_awqos_o   (m_awqos_o),
      .m_awvalid_o (m_awvalid_o),
      .m_awready_i (1'b0),
      .m_wdata_o   (m_wdata_o),
      .m_wstrb_o   (m_wstrb_o),
      .m_wlast_o   (m_wlast_o),
      .m_wvalid_o  (m_wvalid_o),
      .m_wready_i  (1'b0),
      .m_bid_i     (1'b0),
      .m_bresp_i   (2'd0),
      .m_bvalid_i  (1'b0),
      .m_bready_o  (m_bready_o),
      .irq_o       (irq_o)
  );

  integer errors = 0;
  integer checked = 0;
  bit in_reset = 1'b0;
  bit watching = 1'b0;

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 20) begin
      $display("ERROR: %0t: %s", $time, message);
    end
  endtask

  wire [20:0] control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    m_awvalid_o,
    m_wvalid_o,
    m_bready_o,
    irq_o,
    fe_accept_o
  };

  // Output checks
  always @(negedge clk_i) begin
    if (watching) begin
      checked = checked + 1;
      if ((^control) === 1'bx) begin
        fail($sformatf(
             "control output unknown: awready %b wready %b bvalid %b arready %b rvalid %b",
             awready,
             wready,
             bvalid,
             arready,
             rvalid
             ));
        fail($sformatf(
             "  m_awvalid %b m_wvalid %b m_bready %b irq %b fe_accept %b",
             m_awvalid_o,
             m_wvalid_o,
             m_bready_o,
             irq_o,
             fe_accept_o
             ));
      end
      if (m_awvalid_o !== 1'b0 || m_wvalid_o !== 1'b0) begin
        fail("manager request without a record to write");
      end
      if (irq_o !== 2'b00) fail("interrupt with every cause disabled");
    end

    if (in_reset) begin
      if ({awready, wready, arready, bvalid, rvalid} !== '0) fail("subordinate handshake in reset");
      if (fe_accept_o !== 1'b0) fail("fe_accept_o not low in reset");
    end
  end

  // AXI4-Lite single transfers, driven after the falling edge
  task automatic read_reg(input int port, input logic [AddrW-1:0] addr,
                          output logic [DataW-1:0] data);
    @(negedge clk_i);
    araddr[port] = addr;
    arvalid[port] = 1'b1;
    rready[port] = 1'b1;
    @(posedge clk_i);
    while (arready[port] !== 1'b1) @(posedge clk_i);
    #1 arvalid[port] = 1'b0;
    while (rvalid[port] !== 1'b1) @(posedge clk_i);
    data = rdata[port];
    if (rresp[port] !== RespOkay) fail($sformatf("port %0d read %h: RRESP %b", port, addr, rresp[port]));
    #1 rready[port] = 1'b0;
  endtask

  task automatic write_reg(input int port, input logic [AddrW-1:0] addr,
                           input logic [DataW-1:0] data);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    @(negedge clk_i);
    awaddr[port] = addr;
    awvalid[port] = 1'b1;
    wdata[port] = data;
    wvalid[port] = 1'b1;
    bready[port] = 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge clk_i);
      if (awready[port] === 1'b1) address_done = 1'b1;
      if (wready[port] === 1'b1) data_done = 1'b1;
      #1;
      if (address_done) awvalid[port] = 1'b0;
      if (data_done) wvalid[port] = 1'b0;
    end
    while (bvalid[port] !== 1'b1) @(posedge clk_i);
    if (bresp[port] !== RespOkay) fail($sformatf("port %0d write %h: BRESP %b", port, addr, bresp[port]));
    #1 bready[port] = 1'b0;
  endtask

  task automatic expect_reg(input int port, input logic [AddrW-1:0] addr,
                            input logic [DataW-1:0] expected, input string name);
    logic [DataW-1:0] data;
    read_reg(port, addr, data);
    if (data !== expected) begin
      fail($sformatf("port %0d %s read %h, expected %h", port, name, data, expected));
    end
  endtask

  // A port that never answers ends the run
  initial begin
    #(2 * CoreHalf * TimeoutCycles);
    fail("no answer on a register port");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    // Both resets from power-up, the core one released first
    #1;
    rst_ni = 1'b0;
    fe_rst_ni = 1'b0;
    repeat (2) @(negedge clk_i);
    watching = 1'b1;
    in_reset = 1'b1;
    repeat (ResetCycles) @(negedge clk_i);
    @(negedge fe_clk_i);
    in_reset = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge fe_clk_i);
    fe_rst_ni = 1'b1;

    // Idle, then the reset values and a write on both ports
    repeat (WatchCycles) @(negedge clk_i);
    for (int port = 0; port < NumPorts; port++) begin
      expect_reg(port, AddrId, IdValue, "ID");
      expect_reg(port, AddrClient, DataW'(port), "CLIENT");
      expect_reg(port, AddrPartChan, 32'd64, "PART_CHAN");
      expect_reg(port, AddrAllocQuota, 32'd188, "ALLOC_QUOTA");
      expect_reg(port, AddrIrqThreshold, 32'd1, "IRQ_THRESHOLD");
      expect_reg(port, AddrIrqEnable, 32'd0, "IRQ_ENABLE");
      write_reg(port, AddrIrqThreshold, 32'd5 + port);
      expect_reg(port, AddrIrqThreshold, 32'd5 + port, "IRQ_THRESHOLD after a write");
    end
    repeat (20) @(negedge clk_i);

    $display("%0d cycles checked, %0d errors", checked, errors);
    if (errors == 0 && checked > WatchCycles) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
