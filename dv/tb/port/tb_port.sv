// Unit testbench of sx_port, checked against the interface page

module tb_port;
  import sx_pkg::*;

  `include "tb_port_spec.svh"

  localparam int unsigned HalfPeriod = 873;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks[string];
  bit abort = 1'b0;
  int unsigned seed = 1;
  bit trace = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MaxCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic void pass(string name);
    if (!checks.exists(name)) begin
      checks[name] = 0;
    end
    checks[name]++;
  endfunction

  task automatic expect_equal(string what, logic [63:0] got, logic [63:0] want);
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
    end else begin
      pass(what);
    end
  endtask

  // DUT
  logic [1:0] s_awvalid = '0;
  logic [1:0] s_awready;
  logic [1:0][19:0] s_awaddr = '0;
  logic [1:0][2:0] s_awprot = '0;
  logic [1:0] s_wvalid = '0;
  logic [1:0] s_wready;
  logic [1:0][31:0] s_wdata = '0;
  logic [1:0][3:0] s_wstrb = '0;
  logic [1:0] s_bvalid;
  logic [1:0] s_bready = '0;
  logic [1:0][1:0] s_bresp;
  logic [1:0] s_arvalid = '0;
  logic [1:0] s_arready;
  logic [1:0][19:0] s_araddr = '0;
  logic [1:0][2:0] s_arprot = '0;
  logic [1:0] s_rvalid;
  logic [1:0] s_rready = '0;
  logic [1:0][31:0] s_rdata;
  logic [1:0][1:0] s_rresp;

  logic m_awvalid;
  logic m_awready = 1'b0;
  logic [0:0] m_awid;
  logic [31:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [3:0] m_awqos;
  logic m_wvalid;
  logic m_wready = 1'b0;
  logic [63:0] m_wdata;
  logic [7:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid = 1'b0;
  logic m_bready;
  logic [0:0] m_bid = '0;
  logic [1:0] m_bresp = '0;
  logic [1:0] irq;
  logic [1:0] interval_lost = '0;

  part_t part;
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  cmd_t cmd;
  logic rsp_valid = 1'b0;
  rsp_t rsp = '0;
  logic [127:0] enabled = '0;
  logic [127:0] draining = '0;
  logic [1:0][8:0] cost = '0;

  logic code_req_valid;
  logic code_req_ready = 1'b0;
  logic code_req_we;
  logic [14:0] code_req_addr;
  logic [31:0] code_req_wdata;
  logic code_rsp_valid = 1'b0;
  logic [31:0] code_rsp_rdata = '0;

  logic dump_valid = 1'b0;
  dump_t dump = '0;
  logic evt_valid = 1'b0;
  ingest_event_t evt = '0;
  logic [39:0] count = '0;
  logic overrun_valid = 1'b0;
  block_t overrun_block = '0;

  logic trk_rec_valid = 1'b0;
  logic trk_rec_ready;
  record_t trk_rec = '0;
  logic srch_rec_valid = 1'b0;
  logic srch_rec_ready;
  record_t srch_rec = '0;
  logic srch_req_valid;
  logic srch_req_ready = 1'b0;
  srch_req_t srch_req;
  logic srch_rsp_valid = 1'b0;
  srch_rsp_t srch_rsp = '0;
  logic [1:0][7:0] srch_queued = '0;
  logic [1:0][7:0] search_weight;

  tick_cfg_t [1:0] tick_cfg;
  logic [1:0] tick_batch_valid = '0;
  tick_batch_t [1:0] tick_batch = '0;
  logic [1:0][127:0] tick_batch_mask = '0;
  logic [1:0] tick_batch_done;
  logic tick_rd_en;
  chan_t tick_rd_chan;
  tick_entry_t tick_rd_data = '0;

  sx_port dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_awvalid_i       (s_awvalid),
      .s_awready_o       (s_awready),
      .s_awaddr_i        (s_awaddr),
      .s_awprot_i        (s_awprot),
      .s_wvalid_i        (s_wvalid),
      .s_wready_o        (s_wready),
      .s_wdata_i         (s_wdata),
      .s_wstrb_i         (s_wstrb),
      .s_bvalid_o        (s_bvalid),
      .s_bready_i        (s_bready),
      .s_bresp_o         (s_bresp),
      .s_arvalid_i       (s_arvalid),
      .s_arready_o       (s_arready),
      .s_araddr_i        (s_araddr),
      .s_arprot_i        (s_arprot),
      .s_rvalid_o        (s_rvalid),
      .s_rready_i        (s_rready),
      .s_rdata_o         (s_rdata),
      .s_rresp_o         (s_rresp),
      .m_awvalid_o       (m_awvalid),
      .m_awready_i       (m_awready),
      .m_awid_o          (m_awid),
      .m_awaddr_o        (m_awaddr),
      .m_awlen_o         (m_awlen),
      .m_awsize_o        (m_awsize),
      .m_awburst_o       (m_awburst),
      .m_awlock_o        (m_awlock),
      .m_awcache_o       (m_awcache),
      .m_awprot_o        (m_awprot),
      .m_awqos_o         (m_awqos),
      .m_wvalid_o        (m_wvalid),
      .m_wready_i        (m_wready),
      .m_wdata_o         (m_wdata),
      .m_wstrb_o         (m_wstrb),
      .m_wlast_o         (m_wlast),
      .m_bvalid_i        (m_bvalid),
      .m_bready_o        (m_bready),
      .m_bid_i           (m_bid),
      .m_bresp_i         (m_bresp),
      .irq_o             (irq),
      .part_o            (part),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .cmd_o             (cmd),
      .rsp_valid_i       (rsp_valid),
      .rsp_i             (rsp),
      .enabled_i         (enabled),
      .draining_i        (draining),
      .cost_i            (cost),
      .code_req_valid_o  (code_req_valid),
      .code_req_ready_i  (code_req_ready),
      .code_req_we_o     (code_req_we),
      .code_req_addr_o   (code_req_addr),
      .code_req_wdata_o  (code_req_wdata),
      .code_rsp_valid_i  (code_rsp_valid),
      .code_rsp_rdata_i  (code_rsp_rdata),
      .dump_valid_i      (dump_valid),
      .dump_i            (dump),
      .evt_valid_i       (evt_valid),
      .evt_i             (evt),
      .count_i           (count),
      .overrun_valid_i   (overrun_valid),
      .overrun_block_i   (overrun_block),
      .trk_rec_valid_i   (trk_rec_valid),
      .trk_rec_ready_o   (trk_rec_ready),
      .trk_rec_i         (trk_rec),
      .srch_rec_valid_i  (srch_rec_valid),
      .srch_rec_ready_o  (srch_rec_ready),
      .srch_rec_i        (srch_rec),
      .srch_req_valid_o  (srch_req_valid),
      .srch_req_ready_i  (srch_req_ready),
      .srch_req_o        (srch_req),
      .srch_rsp_valid_i  (srch_rsp_valid),
      .srch_rsp_i        (srch_rsp),
      .srch_queued_i     (srch_queued),
      .search_weight_o   (search_weight),
      .tick_cfg_o        (tick_cfg),
      .tick_batch_valid_i(tick_batch_valid),
      .tick_batch_i      (tick_batch),
      .tick_batch_mask_i (tick_batch_mask),
      .tick_batch_done_o (tick_batch_done),
      .tick_rd_en_o      (tick_rd_en),
      .tick_rd_chan_o    (tick_rd_chan),
      .tick_rd_data_i    (tick_rd_data),
      .interval_lost_i   (interval_lost)
  );

  // Time base
  always @(negedge clk) begin
    count <= count + 1'b1;
  end

  // Nothing is accepted or offered in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      if (s_awready != 0 || s_wready != 0 || s_arready != 0 || s_bvalid != 0 || s_rvalid != 0 ||
          m_awvalid || m_wvalid || m_bready || cmd_valid || code_req_valid || srch_req_valid ||
          trk_rec_ready || srch_rec_ready) begin
        fail("a ready or valid output is high during reset");
      end else begin
        pass("reset_quiet");
      end
    end
  end

  // AXI4-Lite managers, driven and sampled on the falling edge

  logic [1:0] aw_done = '0;
  logic [1:0] w_done = '0;
  logic [1:0] ar_done = '0;
  int unsigned lite_delay = 3;

  always @(negedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (rst_n && s_bvalid[c] && !(aw_done[c] && w_done[c])) begin
        fail($sformatf("client %0d: write response before address and data", c));
      end
      if (rst_n && s_rvalid[c] && !ar_done[c]) begin
        fail($sformatf("client %0d: read response without a read", c));
      end
    end
  end

  task automatic lite_write(input int c, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] resp,
                            output int unsigned done_cycle);
    int unsigned aw_wait = $urandom_range(0, lite_delay);
    int unsigned w_wait = $urandom_range(0, lite_delay);
    resp = 2'bxx;
    done_cycle = 0;
    fork
      begin
        repeat (aw_wait) @(negedge clk);
        s_awvalid[c] = 1'b1;
        s_awaddr[c]  = addr;
        s_awprot[c]  = 3'($urandom);
        while (!abort) begin
          if (s_awready[c]) begin
            @(negedge clk);
            break;
          end
          @(negedge clk);
        end
        s_awvalid[c] = 1'b0;
        s_awaddr[c]  = 20'($urandom);
        aw_done[c]   = 1'b1;
      end
      begin
        repeat (w_wait) @(negedge clk);
        s_wvalid[c] = 1'b1;
        s_wdata[c]  = data;
        s_wstrb[c]  = strobe;
        while (!abort) begin
          if (s_wready[c]) begin
            @(negedge clk);
            break;
          end
          @(negedge clk);
        end
        s_wvalid[c] = 1'b0;
        s_wdata[c]  = $urandom;
        w_done[c]   = 1'b1;
      end
    join
    while (!abort) begin
      s_bready[c] = $urandom_range(0, 3) != 0;
      if (s_bvalid[c] && s_bready[c]) begin
        resp = s_bresp[c];
        done_cycle = cycle;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_bready[c] = 1'b0;
    aw_done[c]  = 1'b0;
    w_done[c]   = 1'b0;
  endtask

  task automatic lite_read(input int c, input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, output int unsigned done_cycle);
    repeat ($urandom_range(0, lite_delay)) @(negedge clk);
    resp = 2'bxx;
    data = 'x;
    done_cycle = 0;
    s_arvalid[c] = 1'b1;
    s_araddr[c] = addr;
    s_arprot[c] = 3'($urandom);
    while (!abort) begin
      if (s_arready[c]) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_arvalid[c] = 1'b0;
    s_araddr[c]  = 20'($urandom);
    ar_done[c]   = 1'b1;
    while (!abort) begin
      s_rready[c] = $urandom_range(0, 3) != 0;
      if (s_rvalid[c] && s_rready[c]) begin
        resp = s_rresp[c];
        data = s_rdata[c];
        done_cycle = cycle;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_rready[c] = 1'b0;
    ar_done[c]  = 1'b0;
  endtask

  task automatic write_reg(int c, logic [19:0] addr, logic [31:0] data, logic [1:0] want,
                           string what);
    logic [1:0] resp;
    int unsigned done_cycle;
    lite_write(c, addr, data, 4'hF, resp, done_cycle);
    if (!abort) begin
      expect_equal($sformatf("%s (client %0d write resp)", what, c), 64'(resp), 64'(want));
    end
  endtask

  task automatic read_reg(int c, logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    int unsigned done_cycle;
    lite_read(c, addr, data, resp, done_cycle);
    if (!abort && resp !== Okay) begin
      fail($sformatf("client %0d read of 0x%05h: response %0d", c, addr, resp));
    end
  endtask

  task automatic check_reg(int c, logic [19:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    read_reg(c, addr, data);
    if (!abort) begin
      expect_equal($sformatf("%s (client %0d)", what, c), 64'(data), 64'(want));
    end
  endtask

  task automatic check_error_read(int c, logic [19:0] addr, string what);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned done_cycle;
    lite_read(c, addr, data, resp, done_cycle);
    expect_equal($sformatf("%s (client %0d read resp)", what, c), 64'(resp), 64'(SlvErr));
    expect_equal($sformatf("%s (client %0d error data)", what, c), 64'(data), 64'(0));
  endtask

  // Scheduler command port and code memory models

  typedef struct {
    admit_e      status;
    logic [31:0] data;
    int unsigned at;
  } given_t;

  cmd_t expected_cmd[2][$];
  given_t given_rsp[2][$];
  code_access_t expected_code[2][$];
  given_t given_code[2][$];
  bit model_reset = 1'b0;
  int unsigned busy_percent = 15;

  bit rsp_pending = 1'b0;
  int unsigned rsp_wait = 0;
  rsp_t rsp_next;
  int rsp_client;

  always @(negedge clk) begin
    if (!rst_n || model_reset) begin
      cmd_ready   = 1'b0;
      rsp_valid   = 1'b0;
      rsp_pending = 1'b0;
    end else begin
      rsp_valid = 1'b0;
      if (rsp_pending) begin
        if (rsp_wait == 0) begin
          rsp_valid = 1'b1;
          rsp = rsp_next;
          rsp_pending = 1'b0;
          given_rsp[rsp_client].push_back('{rsp_next.status, rsp_next.data, cycle});
        end else begin
          rsp_wait--;
        end
      end
      cmd_ready = $urandom_range(0, 2) == 0;
      if (cmd_valid && cmd_ready) begin
        cmd_t   want;
        admit_e status;
        if (rsp_pending) begin
          fail("host command issued before the previous response");
        end
        if (expected_cmd[cmd.client].size() == 0) begin
          fail($sformatf("unexpected command %p", cmd));
        end else begin
          want = expected_cmd[cmd.client].pop_front();
          if (cmd !== want) begin
            fail($sformatf("command %p, want %p", cmd, want));
          end else begin
            pass("command");
          end
        end
        status = AdmitAccepted;
        if (cmd.op == OpEnable && !part_locked) begin
          status = AdmitNotLocked;
        end else if (cmd.op == OpEnable) begin
          case ($urandom_range(
              0, 7
          ))
            0: status = AdmitOverQuota;
            1: status = AdmitOverTotal;
            2: status = AdmitBusy;
            3: status = AdmitRefused;
            default: status = AdmitAccepted;
          endcase
        end else if ($urandom_range(0, 99) < busy_percent) begin
          status = AdmitBusy;
        end
        rsp_next.src = SrcHost;
        rsp_next.status = status;
        rsp_next.data = cmd.op inside {OpCfgRead, OpCtlRead, OpStateRead} ? $urandom : 32'h0;
        rsp_client = int'(cmd.client);
        rsp_wait = $urandom_range(0, 6);
        rsp_pending = 1'b1;
      end
    end
  end

  logic [31:0] code_mem[32768];
  bit code_pending = 1'b0;
  int unsigned code_wait = 0;
  logic [31:0] code_next;
  int code_client;

  initial begin
    for (int w = 0; w < 32768; w++) begin
      code_mem[w] = $urandom;
    end
  end

  always @(negedge clk) begin
    if (!rst_n || model_reset) begin
      code_req_ready = 1'b0;
      code_rsp_valid = 1'b0;
      code_pending   = 1'b0;
    end else begin
      code_rsp_valid = 1'b0;
      if (code_pending) begin
        if (code_wait == 0) begin
          code_rsp_valid = 1'b1;
          code_rsp_rdata = code_next;
          code_pending   = 1'b0;
          given_code[code_client].push_back('{AdmitAccepted, code_next, cycle});
        end else begin
          code_wait--;
        end
      end
      code_req_ready = $urandom_range(0, 1) == 0;
      if (code_req_valid && code_req_ready) begin
        code_access_t want;
        code_client = int'(code_req_addr) >= int'(word_base(1)) ? 1 : 0;
        if (expected_code[code_client].size() == 0) begin
          fail($sformatf("unexpected code access at 0x%0h", code_req_addr));
        end else begin
          want = expected_code[code_client].pop_front();
          if (code_req_we !== want.we || code_req_addr !== want.addr ||
              (want.we && code_req_wdata !== want.wdata)) begin
            fail($sformatf(
                 "code access we %0d addr 0x%0h data 0x%0h, want %p",
                 code_req_we,
                 code_req_addr,
                 code_req_wdata,
                 want
                 ));
          end else begin
            pass("code_access");
          end
        end
        if (code_req_we) begin
          code_mem[code_req_addr] = code_req_wdata;
          code_next = $urandom;
        end else begin
          code_next = code_mem[code_req_addr];
        end
        code_wait = $urandom_range(0, 5);
        code_pending = 1'b1;
      end
    end
  end

  // AXI4 memory model

  typedef struct {
    logic        id;
    logic [31:0] addr;
    int unsigned at;
    logic [1:0]  resp;
  } burst_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned due;
  } response_t;

  logic [63:0] sysmem[logic [28:0]];
  burst_t bursts[$];
  response_t responses[2][$];
  int unsigned beat = 0;
  logic [511:0] burst_data;
  int unsigned outstanding[2] = '{0, 0};
  int unsigned max_outstanding[2] = '{0, 0};
  bit b_taken = 1'b0;
  int unsigned okay_bursts[2] = '{0, 0};
  int unsigned all_bursts[2] = '{0, 0};
  int unsigned issue_ptr[2] = '{0, 0};
  bit model_halted[2] = '{1'b0, 1'b0};
  bit pre_halt_aw[2] = '{1'b0, 1'b0};
  logic [31:0] sw_rdptr[2] = '{0, 0};
  int error_burst[2] = '{-1, -1};
  bit share_window = 1'b0;
  int unsigned share_bursts[2] = '{0, 0};
  int unsigned aw_percent = 70;
  int unsigned w_percent = 70;
  int unsigned b_delay = 6;
  int unsigned b_latency[2] = '{0, 0};
  logic [31:0] ring_base[2];
  int unsigned ring_size[2];
  bit ring_known[2] = '{1'b0, 1'b0};
  int unsigned outstanding_at_error[2] = '{0, 0};
  logic [31:0] restart_addr[2];
  bit aw_logging = 1'b0;
  int unsigned aw_log[$];
  bit burst_logging = 1'b0;
  logic [4:0] burst_log[$];

  // Responses of one ID return in order, each after its own latency
  always @(negedge clk) begin
    if (!rst_n || model_reset) begin
      m_awready = 1'b0;
      m_wready  = 1'b0;
      m_bvalid  = 1'b0;
      b_taken   = 1'b0;
      bursts.delete();
      beat = 0;
      outstanding = '{0, 0};
      for (int c = 0; c < 2; c++) begin
        responses[c].delete();
        model_halted[c] = 1'b0;
        pre_halt_aw[c]  = 1'b0;
      end
    end else begin
      // Response channel
      if (b_taken) begin
        m_bvalid = 1'b0;
        b_taken  = 1'b0;
      end
      if (!m_bvalid) begin
        automatic int first = $urandom_range(0, 1);
        for (int k = 0; k < 2; k++) begin
          automatic int c = (first + k) % 2;
          if (!m_bvalid && responses[c].size() != 0 && responses[c][0].due <= cycle) begin
            automatic response_t r = responses[c].pop_front();
            m_bvalid = 1'b1;
            m_bid = c[0];
            m_bresp = r.resp;
          end
        end
      end
      if (m_bvalid && m_bready) begin
        automatic int c = int'(m_bid);
        if (trace) begin
          $display("%0d: response client %0d resp %0d", cycle, m_bid, m_bresp);
        end
        b_taken = 1'b1;
        outstanding[c]--;
        if (m_bresp == Okay && !model_halted[c]) begin
          okay_bursts[c]++;
        end else if (m_bresp != Okay && !model_halted[c]) begin
          outstanding_at_error[c] = outstanding[c] + 1;
          model_halted[c] = 1'b1;
          pre_halt_aw[c]  = m_awvalid && m_awid == c[0];
        end
      end

      // Address channel
      m_awready = $urandom_range(0, 99) < aw_percent;
      if (m_awvalid && m_awready) begin
        automatic int c = int'(m_awid);
        logic [31:0] want_addr;
        if (m_awlen != 8'd7 || m_awsize != 3'd3 || m_awburst != 2'b01 || m_awlock ||
            m_awcache != 4'b0011 || m_awprot != 3'b000 || m_awqos != 4'd0 || m_awaddr[5:0] != 0) begin
          fail($sformatf(
               "burst shape len %0d size %0d burst %0d cache %0d addr 0x%0h",
               m_awlen,
               m_awsize,
               m_awburst,
               m_awcache,
               m_awaddr
               ));
        end else begin
          pass("burst_shape");
        end

        // A burst after a halt restarts at the committed pointer
        if (model_halted[c] && !pre_halt_aw[c]) begin
          if (outstanding[c] != 0) begin
            fail($sformatf(
                 "client %0d: ring restarted with %0d responses outstanding", c, outstanding[c]));
          end
          model_halted[c] = 1'b0;
          issue_ptr[c] = okay_bursts[c];
          restart_addr[c] = m_awaddr;
        end
        pre_halt_aw[c] = 1'b0;
        if (aw_logging) begin
          aw_log.push_back(cycle);
        end
        outstanding[c]++;
        if (outstanding[c] > max_outstanding[c]) begin
          max_outstanding[c] = outstanding[c];
        end
        if (outstanding[c] > RingCredits) begin
          fail($sformatf("client %0d: %0d bursts outstanding", c, outstanding[c]));
        end
        if (ring_known[c]) begin
          want_addr = ring_base[c] + 32'(64 * (issue_ptr[c] % (1 << ring_size[c])));
          expect_equal("burst address", 64'(m_awaddr), 64'(want_addr));
          if (issue_ptr[c] - sw_rdptr[c] >= (1 << ring_size[c])) begin
            fail($sformatf(
                 "client %0d: burst %0d overwrites an unread record (read pointer %0d)",
                 c,
                 issue_ptr[c],
                 sw_rdptr[c]
                 ));
          end else begin
            pass("no unread record overwritten");
          end
        end
        if (trace) begin
          $display("%0d: burst client %0d at 0x%0h", cycle, c, m_awaddr);
        end
        issue_ptr[c]++;
        bursts.push_back('{m_awid, m_awaddr, cycle, all_bursts[c] == error_burst[c] ? SlvErr : Okay
                         });
        all_bursts[c]++;
        if (share_window) begin
          share_bursts[c]++;
        end
      end

      // Data channel
      m_wready = $urandom_range(0, 99) < w_percent;
      if (m_wvalid && (bursts.size() == 0 || bursts[0].at == cycle)) begin
        fail("write data before its address was accepted");
      end
      if (m_wvalid && m_wready && bursts.size() != 0) begin
        if (m_wstrb != 8'hFF || m_wlast != (beat == 7)) begin
          fail($sformatf("beat %0d strobe 0x%0h last %0d", beat, m_wstrb, m_wlast));
        end
        burst_data[64*beat+:64] = m_wdata;
        beat++;
        if (beat == 8) begin
          automatic burst_t done = bursts.pop_front();
          automatic int c = int'(done.id);
          automatic int unsigned due = cycle + b_latency[c] + $urandom_range(0, b_delay);
          beat = 0;
          if (burst_logging) begin
            burst_log.push_back({done.id, burst_data[3:0]});
          end
          if (done.resp == Okay) begin
            for (int k = 0; k < 8; k++) begin
              sysmem[29'((done.addr>>3)+k)] = burst_data[64*k+:64];
            end
          end
          if (responses[c].size() != 0 && responses[c][$].due > due) begin
            due = responses[c][$].due;
          end
          responses[c].push_back('{done.resp, due});
        end
      end
    end
  end

  function automatic logic [511:0] memory_record(logic [31:0] addr);
    logic [511:0] record;
    for (int k = 0; k < 8; k++) begin
      logic [28:0] word = 29'((addr >> 3) + k);
      record[64*k+:64] = sysmem.exists(word) ? sysmem[word] : 'x;
    end
    return record;
  endfunction

  // Record streams and checking

  logic [511:0] expected_record[2][$];
  int unsigned skipped[2] = '{0, 0};
  bit gap_owed[2] = '{1'b0, 1'b0};
  logic [31:0] drops_base[2] = '{0, 0};
  int unsigned records_read[2] = '{0, 0};
  int unsigned gaps_seen[2] = '{0, 0};
  int unsigned halts_seen[2] = '{0, 0};
  int unsigned halts_seen_total[2] = '{0, 0};
  bit event_gap_seen = 1'b0;
  bit event_restart_seen = 1'b0;
  bit dropped_any[2] = '{1'b0, 1'b0};

  function automatic dump_t random_dump(int c);
    dump_t d;
    int unsigned chan;
    d = '0;
    if (c < 0) begin
      c = $urandom_range(0, 1);
    end
    if (owned_channels(c) == 0) begin
      c = 1 - c;
    end
    chan = channel_base(c) + $urandom_range(0, owned_channels(c) - 1);
    d.chan = 7'(chan);
    d.client = c[0];
    d.gen = 4'($urandom);
    d.epoch = $urandom;
    d.taps_n = 3'($urandom_range(2, 4));
    d.invalid = 1'($urandom);
    d.saturated = 1'($urandom);
    d.span = 1'($urandom);
    d.skipped = 16'($urandom);
    d.rec_raw = $urandom_range(0, 9) != 0;
    d.trk.pilot = 1'($urandom);
    for (int j = 0; j < 10; j++) begin
      if (j == 9 || (j >= 4 - int'(d.taps_n) && j <= 4 + int'(d.taps_n))) begin
        d.corr[j].i = 24'($urandom);
        d.corr[j].q = 24'($urandom);
      end
    end
    return d;
  endfunction

  function automatic void push_raw(dump_t d);
    record_list_t records = raw_records(d);
    foreach (records[k]) begin
      expected_record[d.client].push_back(records[k]);
    end
  endfunction

  function automatic ingest_event_t random_event();
    ingest_event_t e;
    e.kind  = event_kind_e'($urandom_range(1, 4));
    e.index = {8'($urandom), 32'($urandom)};
    e.count = $urandom;
    return e;
  endfunction

  // An event counts as made before a dump of the same cycle
  task automatic produce(int unsigned cycles, int unsigned dump_percent, int unsigned event_percent,
                         int client);
    repeat (cycles) begin
      if (abort) begin
        break;
      end
      evt_valid  = 1'b0;
      dump_valid = 1'b0;
      if ($urandom_range(0, 999) < inject_permille) begin
        inject_record(client);
      end
      if ($urandom_range(0, 999) < event_percent) begin
        evt = random_event();
        evt_valid = 1'b1;
        event_gap_seen |= evt.kind != EvtFeRestart;
        event_restart_seen |= evt.kind == EvtFeRestart;
        for (int c = 0; c < 2; c++) begin
          expected_record[c].push_back(event_record(evt));
        end
      end
      if ($urandom_range(0, 999) < dump_percent) begin
        dump = random_dump(client);
        dump_valid = 1'b1;
        if (dump.rec_raw) begin
          push_raw(dump);
        end
      end
      @(negedge clk);
    end
    evt_valid  = 1'b0;
    dump_valid = 1'b0;
  endtask

  task automatic check_record(int c, logic [511:0] record);
    int unsigned missed = 0;
    logic [511:0] bare = record;
    bare[4] = 1'b0;
    if (record[3:0] == 4'd1) begin
      check_tick_record(c, record);
      return;
    end
    while (expected_record[c].size() != 0 && expected_record[c][0] !== bare) begin
      void'(expected_record[c].pop_front());
      missed++;
    end
    if (expected_record[c].size() == 0) begin
      fail($sformatf("client %0d: record not expected: %h", c, record));
      return;
    end
    void'(expected_record[c].pop_front());
    skipped[c] += missed;
    records_read[c]++;
    expect_equal("record gap flag", 64'(record[4]), 64'(missed != 0 || gap_owed[c]));
    pass("record");
    if (missed != 0 || gap_owed[c]) begin
      gaps_seen[c]++;
    end
    gap_owed[c] = 1'b0;
  endtask

  `include "tb_port_search.svh"

  // Software reading a ring
  bit consumer_stop = 1'b0;
  int unsigned consumer_pause[2] = '{40, 40};
  bit consumer_toggle[2] = '{1'b0, 1'b0};
  int unsigned consumer_rdptr[2] = '{0, 0};
  int unsigned running = 0;

  task automatic consume(int c);
    logic [31:0] wrptr;
    logic [31:0] ctrl;
    logic [31:0] status;
    int unsigned size = 1 << ring_size[c];
    bit last_pass = 1'b0;
    running++;
    while (!abort) begin
      last_pass = consumer_stop;
      read_reg(c, OffRingWrptr, wrptr);
      if (abort) begin
        break;
      end
      if (wrptr - consumer_rdptr[c] > size) begin
        fail($sformatf(
             "client %0d: write pointer %0d passed read pointer %0d", c, wrptr, consumer_rdptr[c]));
      end
      while (consumer_rdptr[c] != wrptr) begin
        check_record(c, memory_record(ring_base[c] + 32'(64 * (consumer_rdptr[c] % size))));
        consumer_rdptr[c]++;
      end
      sw_rdptr[c] = consumer_rdptr[c];
      write_reg(c, OffRingRdptr, consumer_rdptr[c], Okay, "ring read pointer");
      read_reg(c, OffRingCtrl, ctrl);
      if (ctrl[1]) begin
        read_reg(c, OffIrqStatus, status);
        expect_equal("halt cause", 64'(status[CauseHalt]), 64'(1));
        halts_seen[c]++;
        halts_seen_total[c]++;
        write_reg(c, OffRingCtrl, 32'h3, Okay, "ring restart");
      end
      if (last_pass) begin
        break;
      end
      if (consumer_toggle[c] && $urandom_range(0, 19) == 0) begin
        write_reg(c, OffRingCtrl, 32'h0, Okay, "ring disable");
        repeat ($urandom_range(50, 300)) @(negedge clk);
        write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
      end
      if ($urandom_range(0, 29) == 0) begin
        repeat (consumer_pause[c] * 20) @(negedge clk);
      end else begin
        repeat ($urandom_range(0, consumer_pause[c])) @(negedge clk);
      end
    end
    running--;
  endtask

  task automatic setup_ring(int c, int unsigned size);
    logic [31:0] wrptr;
    write_reg(c, OffRingCtrl, 32'h0, Okay, "ring disable");
    while (!abort && (outstanding[c] != 0 || bursts.size() != 0)) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    read_reg(c, OffRingWrptr, wrptr);
    expect_equal("RING_WRPTR counts OKAY bursts", 64'(wrptr), 64'(okay_bursts[c]));
    if (!model_halted[c]) begin
      issue_ptr[c] = okay_bursts[c];
    end
    ring_base[c] = 32'h4000_0000 + 32'(c) * 32'h0100_0000 + ($urandom_range(0, 1023) << 6);
    ring_size[c] = size;
    ring_known[c] = 1'b1;
    consumer_rdptr[c] = wrptr;
    write_reg(c, OffRingBase, ring_base[c], Okay, "ring base");
    write_reg(c, OffRingSize, size, Okay, "ring size");
    sw_rdptr[c] = wrptr;
    write_reg(c, OffRingRdptr, wrptr, Okay, "ring read pointer");
  endtask

  // Phases

  task automatic check_reset_values(int c);
    logic [31:0] data;
    logic [39:0] low;
    logic [39:0] high;
    check_reg(c, OffId, IdSxg1, "ID");
    check_reg(c, OffClient, 32'(c), "CLIENT");
    check_reg(c, OffPartChan, 64, "PART_CHAN reset");
    check_reg(c, OffPartQuota0, 188, "PART_QUOTA0 reset");
    check_reg(c, OffPartQuota1, 188, "PART_QUOTA1 reset");
    check_reg(c, OffPartCode, 16384, "PART_CODE reset");
    check_reg(c, OffPartSearchW, 32'h0101, "PART_SEARCH_W reset");
    check_reg(c, OffPartBusW, 32'h0101, "PART_BUS_W reset");
    check_reg(c, OffLock, 0, "LOCK reset");
    check_reg(c, OffAllocChan, 64, "ALLOC_CHAN reset");
    check_reg(c, OffAllocQuota, 188, "ALLOC_QUOTA reset");
    check_reg(c, OffAllocCode, 16384, "ALLOC_CODE reset");
    check_reg(c, OffPartMem0Base, 0, "PART_MEM0_BASE reset");
    check_reg(c, OffPartMem0Limit, 0, "PART_MEM0_LIMIT reset");
    check_reg(c, OffPartMem1Base, 0, "PART_MEM1_BASE reset");
    check_reg(c, OffPartMem1Limit, 0, "PART_MEM1_LIMIT reset");
    check_reg(c, OffAllocMemBase, 0, "ALLOC_MEM_BASE reset");
    check_reg(c, OffAllocMemLimit, 0, "ALLOC_MEM_LIMIT reset");
    check_reg(c, OffChEnable, 0, "CH_ENABLE read");
    check_reg(c, OffChDisable, 0, "CH_DISABLE read");
    check_reg(c, OffAdmitStatus, 0, "ADMIT_STATUS reset");
    check_reg(c, OffCost, 0, "COST reset");
    for (int k = 0; k < 4; k++) begin
      check_reg(c, OffEnabled0 + 20'(4 * k), 0, "ENABLED reset");
    end
    check_reg(c, OffRingBase, 0, "RING_BASE reset");
    check_reg(c, OffRingSize, 0, "RING_SIZE reset");
    check_reg(c, OffRingRdptr, 0, "RING_RDPTR reset");
    check_reg(c, OffRingWrptr, 0, "RING_WRPTR reset");
    check_reg(c, OffRingCtrl, CtrlIdle, "RING_CTRL reset");
    check_reg(c, OffRingDrops, 0, "RING_DROPS reset");
    check_reg(c, OffLostIntervals, 0, "LOST_INTERVALS reset");
    check_reg(c, OffIrqStatus, 0, "IRQ_STATUS reset");
    check_reg(c, OffIrqEnable, 0, "IRQ_ENABLE reset");
    check_reg(c, OffIrqThreshold, 1, "IRQ_THRESHOLD reset");
    check_reg(c, OffTimeHi, 0, "TIME_HI reset");

    // Time base, read between two samples of the counter
    low = count;
    read_reg(c, OffTimeLo, data);
    high = count;
    if (data < low[31:0] || data > high[31:0]) begin
      fail($sformatf("TIME_LO 0x%0h outside 0x%0h..0x%0h", data, low[31:0], high[31:0]));
    end else begin
      pass("TIME_LO");
    end
    check_reg(c, OffTimeHi, 32'(high[39:32]), "TIME_HI latched");
    low = count;
    read_reg(c, OffBlock, data);
    high = count;
    if (data < low[39:8] || data > high[39:8]) begin
      fail($sformatf("BLOCK 0x%0h outside 0x%0h..0x%0h", data, low[39:8], high[39:8]));
    end else begin
      pass("BLOCK");
    end
    if (irq[c] !== 1'b0) begin
      fail("interrupt high after reset");
    end
  endtask

  // Access types of the client registers, before the lock
  task automatic check_access_types(int c);
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned done_cycle;
    logic [19:0] read_only[] = '{
        OffId,
        OffClient,
        OffAllocChan,
        OffAllocQuota,
        OffAllocCode,
        OffAllocMemBase,
        OffAllocMemLimit,
        OffAdmitStatus,
        OffCost,
        OffEnabled0,
        OffEnabled0 + 4,
        OffEnabled0 + 8,
        OffEnabled0 + 12,
        OffRingWrptr,
        OffRingDrops,
        OffLostIntervals,
        OffTimeHi,
        OffBlock
    };
    logic [19:0] unlisted[] = '{
        20'h008,
        20'h00C,
        20'h028,
        20'h03C,
        20'h07C,
        20'h08C,
        20'h09C,
        20'h0B8,
        20'h0BC,
        20'h0D0,
        20'hFFC,
        20'h01000,
        20'h0F000,
        20'h18000,
        20'h1FFFC,
        20'h40000,
        20'hFFFFC
    };
    foreach (read_only[k]) begin
      logic [31:0] old;
      read_reg(c, read_only[k], old);
      write_reg(c, read_only[k], $urandom, SlvErr, "write to read-only register");
      if (read_only[k] != OffBlock) begin
        check_reg(c, read_only[k], old, "read-only register unchanged");
      end
    end
    write_reg(c, OffTimeLo, $urandom, SlvErr, "write to TIME_LO");
    foreach (unlisted[k]) begin
      write_reg(c, unlisted[k], $urandom, SlvErr, "write to unlisted address");
      check_error_read(c, unlisted[k], "read of unlisted address");
    end
    check_error_read(c, OffRingBase + 1, "unaligned read");
    write_reg(c, OffRingBase + 2, $urandom, SlvErr, "unaligned write");

    // Read-write registers
    value = $urandom;
    write_reg(c, OffRingBase, value, Okay, "RING_BASE");
    check_reg(c, OffRingBase, value & 32'hFFFF_FFC0, "RING_BASE");
    lite_write(c, OffRingBase, ~value, 4'b0111, resp, done_cycle);
    expect_equal("partial strobe", 64'(resp), 64'(SlvErr));
    check_reg(c, OffRingBase, value & 32'hFFFF_FFC0, "RING_BASE after partial strobe");
    for (int size = 18; size < 24; size++) begin
      write_reg(c, OffRingSize, size, size <= 20 ? Okay : SlvErr, "RING_SIZE range");
    end
    check_reg(c, OffRingSize, 20, "RING_SIZE keeps last legal value");
    write_reg(c, OffRingSize, 32'hFFFF_FF05, Okay, "RING_SIZE upper bits");
    check_reg(c, OffRingSize, 5, "RING_SIZE upper bits ignored");
    value = $urandom;
    write_reg(c, OffRingRdptr, value, Okay, "RING_RDPTR");
    check_reg(c, OffRingRdptr, value, "RING_RDPTR");
    write_reg(c, OffRingCtrl, 32'hFFFF_FFFD, SlvErr, "ring enable before the lock");
    check_reg(c, OffRingCtrl, CtrlIdle, "RING_CTRL after a refused enable");
    write_reg(c, OffRingCtrl, 32'hFFFF_FFFE, Okay, "RING_CTRL");
    check_reg(c, OffRingCtrl, CtrlIdle, "RING_CTRL halted clear and enable off");
    write_reg(c, OffRingCtrl, 32'h0, Okay, "RING_CTRL zero");
    check_reg(c, OffRingCtrl, CtrlIdle, "RING_CTRL idle bit ignores a write");
    value = $urandom;
    write_reg(c, OffIrqEnable, value, Okay, "IRQ_ENABLE");
    check_reg(c, OffIrqEnable, value & 32'h7FF, "IRQ_ENABLE");
    value = $urandom;
    write_reg(c, OffIrqThreshold, value, Okay, "IRQ_THRESHOLD");
    check_reg(c, OffIrqThreshold, value & 32'hFFFF, "IRQ_THRESHOLD");
    write_reg(c, OffIrqStatus, 32'hFFFF_FFFF, Okay, "IRQ_STATUS W1C");
    check_reg(c, OffIrqStatus, 0, "IRQ_STATUS stays clear");
    if (irq[c] !== 1'b0) begin
      fail("interrupt high with no cause");
    end

    // Back to reset values for the later phases
    write_reg(c, OffRingBase, 0, Okay, "RING_BASE restore");
    write_reg(c, OffRingSize, 0, Okay, "RING_SIZE restore");
    write_reg(c, OffRingRdptr, 0, Okay, "RING_RDPTR restore");
    write_reg(c, OffIrqEnable, 0, Okay, "IRQ_ENABLE restore");
    write_reg(c, OffIrqThreshold, 1, Okay, "IRQ_THRESHOLD restore");

    // The write is taken before a read that arrives in the same cycle
    value = $urandom;
    s_awvalid[c] = 1'b1;
    s_awaddr[c] = OffRingRdptr;
    s_wvalid[c] = 1'b1;
    s_wdata[c] = value;
    s_wstrb[c] = 4'hF;
    s_arvalid[c] = 1'b1;
    s_araddr[c] = OffRingRdptr;
    while (!(s_awready[c] && s_wready[c] && s_arready[c])) begin
      @(negedge clk);
    end
    @(negedge clk);
    s_awvalid[c] = 1'b0;
    s_wvalid[c] = 1'b0;
    s_arvalid[c] = 1'b0;
    aw_done[c] = 1'b1;
    w_done[c] = 1'b1;
    ar_done[c] = 1'b1;
    s_bready[c] = 1'b1;
    s_rready[c] = 1'b1;
    begin
      int unsigned b_at = 0;
      int unsigned r_at = 0;
      logic [31:0] read_value;
      while (b_at == 0 || r_at == 0) begin
        if (s_bvalid[c]) begin
          b_at = cycle;
          expect_equal("same-cycle write resp", 64'(s_bresp[c]), 64'(Okay));
        end
        if (s_rvalid[c]) begin
          r_at = cycle;
          read_value = s_rdata[c];
        end
        @(negedge clk);
      end
      expect_equal("same-cycle read returns the written value", 64'(read_value), 64'(value));
      if (b_at >= r_at) begin
        fail("same-cycle write answered after the read");
      end
    end
    s_bready[c] = 1'b0;
    s_rready[c] = 1'b0;
    aw_done[c]  = 1'b0;
    w_done[c]   = 1'b0;
    ar_done[c]  = 1'b0;
    write_reg(c, OffRingRdptr, 0, Okay, "RING_RDPTR restore");
  endtask

  // One host access through the prediction, with every outcome checked
  int admit_expected[2] = '{0, 0};
  bit admit_refused [2] = '{1'b0, 1'b0};

  task automatic host_access(int c, bit write, logic [19:0] addr, logic [31:0] data,
                             logic [3:0] strobe);
    cmd_t want_cmd;
    code_access_t want_code;
    outcome_e outcome;
    logic [1:0] resp;
    logic [31:0] rdata;
    int unsigned done_cycle;
    outcome = predict(c, write, addr, data, strobe, enabled, draining, want_cmd, want_code);
    if (outcome == OutCommand) begin
      expected_cmd[c].push_back(want_cmd);
    end
    if (outcome == OutCode) begin
      expected_code[c].push_back(want_code);
    end
    if (write) begin
      lite_write(c, addr, data, strobe, resp, done_cycle);
    end else begin
      lite_read(c, addr, rdata, resp, done_cycle);
    end
    if (abort) begin
      return;
    end

    case (outcome)
      OutError: begin
        expect_equal($sformatf("SLVERR at 0x%05h", addr), 64'(resp), 64'(SlvErr));
        if (!write) begin
          expect_equal("error read data", 64'(rdata), 64'(0));
        end
      end
      OutLocal: begin
        expect_equal("write-only register read", 64'(resp), 64'(Okay));
        expect_equal("write-only register read data", 64'(rdata), 64'(0));
      end
      OutCommand: begin
        given_t given;
        if (expected_cmd[c].size() != 0 || given_rsp[c].size() != 1) begin
          fail($sformatf("client %0d: access at 0x%05h answered without its command", c, addr));
          expected_cmd[c].delete();
          given_rsp[c].delete();
          return;
        end
        given = given_rsp[c].pop_front();
        if (done_cycle <= given.at) begin
          fail("host response before the scheduler answered");
        end
        expect_equal("command response", 64'(resp),
                     64'(given.status == AdmitAccepted ? Okay : SlvErr));
        if (!write) begin
          expect_equal("command read data", 64'(rdata),
                       64'(given.status == AdmitAccepted ? given.data : 0));
        end
        if (want_cmd.op inside {OpEnable, OpDisable}) begin
          admit_expected[c] = int'(given.status);
          if (want_cmd.op == OpEnable && given.status != AdmitAccepted) begin
            admit_refused[c] = 1'b1;
          end
        end
      end
      default: begin
        given_t given;
        if (expected_code[c].size() != 0 || given_code[c].size() != 1) begin
          fail($sformatf("client %0d: code access at 0x%05h answered without memory", c, addr));
          expected_code[c].delete();
          given_code[c].delete();
          return;
        end
        given = given_code[c].pop_front();
        if (done_cycle <= given.at) begin
          fail("code access answered before the memory");
        end
        expect_equal("code access response", 64'(resp), 64'(Okay));
        if (!write) begin
          expect_equal("code read data", 64'(rdata), 64'(given.data));
        end
      end
    endcase
  endtask

  task automatic random_host_accesses(int c, int unsigned count_accesses);
    logic [31:0] value;
    for (int n = 0; n < count_accesses && !abort; n++) begin
      bit write = $urandom_range(0, 2) != 0;
      logic [19:0] addr;
      logic [31:0] data = $urandom;
      logic [3:0] strobe = $urandom_range(0, 15) == 0 ? 4'($urandom) : 4'hF;
      int unsigned rel;
      logic [7:0] offsets[] = '{
          8'h00,
          8'h04,
          8'h08,
          8'h0C,
          8'h10,
          8'h14,
          8'h18,
          8'h1C,
          8'h20,
          8'h40,
          8'h80,
          8'h84,
          8'h88,
          8'h8C,
          8'h90,
          8'hC0,
          8'h24,
          8'h44,
          8'h48,
          8'h4C,
          8'hFC
      };
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4: begin
          logic [7:0] offset = offsets[$urandom_range(0, offsets.size()-1)];
          rel  = $urandom_range(0, owned_channels(c) + 4);
          addr = ChanPages + 20'(rel * 256) + 20'(offset);
          if (!(offset == 8'h04 || offset == 8'h08 || offset == 8'h0C || offset == 8'h40) &&
              $urandom_range(
                  0, 3
              ) != 0) begin
            data = data & ~page_reserved(offset);
          end
          if (offset == 8'h04 || offset == 8'h08 || offset == 8'h0C) begin
            data = data & ~page_reserved(offset);
            data[14:0] = 15'($urandom_range(0, owned_words(c) + 8));
            if ($urandom_range(0, 1) == 0) begin
              data[14:0] = 15'(owned_words(c) - $urandom_range(0, 20));
            end

            // Code that ends exactly at the partition end, or one word past it
            if (offset != 8'h08 && $urandom_range(0, 1) == 0) begin
              int unsigned words = owned_words(c) - int'(data[14:0]) + $urandom_range(0, 1);
              int unsigned max_words = offset == 8'h04 ? 512 : 128;
              if (words >= 1 && words <= max_words) begin
                int unsigned length = 32 * words - $urandom_range(0, 31);
                if (offset == 8'h04) begin
                  data[29:16] = 14'(length - 1);
                end else begin
                  data[27:16] = 12'(length - 1);
                end
              end
            end
          end
          if (offset == 8'h40) begin
            data = $urandom_range(0, 3) == 0 ? $urandom : 32'($urandom_range(0, 511));
          end
        end
        5, 6: begin
          rel = $urandom_range(0, owned_words(c) + 4);
          if ($urandom_range(0, 3) == 0) begin
            rel = owned_words(c) - 1 + $urandom_range(0, 2);
          end
          addr = CodeWindow + 20'(rel * 4);
        end
        7, 8: begin
          addr = $urandom_range(0, 1) != 0 ? OffChEnable : OffChDisable;
          data = 32'($urandom_range(0, owned_channels(c) + 3));
          if ($urandom_range(0, 9) == 0) begin
            data = data | 32'h8000_0000;
          end
        end
        default: begin
          addr = 20'($urandom);
          addr[1:0] = $urandom_range(0, 3) == 0 ? 2'($urandom) : 2'b00;
          if (addr < 20'h01000) begin
            addr = addr | 20'h18000;
          end
        end
      endcase
      host_access(c, write, addr, data, strobe);
      if ($urandom_range(0, 5) == 0) begin
        check_reg(c, OffAdmitStatus, admit_expected[c], "ADMIT_STATUS");
      end
    end
  endtask

  task automatic check_partition_registers(int c, int unsigned search_w, int unsigned bus_w);
    check_reg(c, OffPartChan, part_chan, "PART_CHAN");
    check_reg(c, OffPartQuota0, part_quota[0], "PART_QUOTA0");
    check_reg(c, OffPartQuota1, part_quota[1], "PART_QUOTA1");
    check_reg(c, OffPartCode, part_code, "PART_CODE");
    check_reg(c, OffPartSearchW, search_w, "PART_SEARCH_W");
    check_reg(c, OffPartBusW, bus_w, "PART_BUS_W");
    check_reg(c, OffLock, 32'(part_locked), "LOCK");
    check_reg(c, OffAllocChan, owned_channels(c), "ALLOC_CHAN");
    check_reg(c, OffAllocQuota, part_quota[c], "ALLOC_QUOTA");
    check_reg(c, OffAllocCode, owned_words(c), "ALLOC_CODE");
    check_reg(c, OffPartMem0Base, win_base[0], "PART_MEM0_BASE");
    check_reg(c, OffPartMem0Limit, win_limit[0], "PART_MEM0_LIMIT");
    check_reg(c, OffPartMem1Base, win_base[1], "PART_MEM1_BASE");
    check_reg(c, OffPartMem1Limit, win_limit[1], "PART_MEM1_LIMIT");
    check_reg(c, OffAllocMemBase, win_base[c], "ALLOC_MEM_BASE");
    check_reg(c, OffAllocMemLimit, win_limit[c], "ALLOC_MEM_LIMIT");
  endtask

  // Window registers take 64-byte aligned addresses
  task automatic write_window(int c, logic [31:0] base, logic [31:0] limit);
    write_reg(0, c == 0 ? OffPartMem0Base : OffPartMem1Base, base | 32'($urandom_range(0, 63)),
              Okay, "window base");
    write_reg(0, c == 0 ? OffPartMem0Limit : OffPartMem1Limit, limit | 32'($urandom_range(0, 63)),
              Okay, "window limit");
    win_base[c]  = base & 32'hFFFF_FFC0;
    win_limit[c] = limit & 32'hFFFF_FFC0;
  endtask

  task automatic lock_refused(string what);
    if (windows_ok()) begin
      fail($sformatf("bench windows would lock: %s", what));
    end
    write_reg(0, OffLock, 1, SlvErr, what);
    check_reg(1, OffLock, 0, "LOCK after a refused lock");
  endtask

  task automatic partition_and_lock(int unsigned split, int unsigned code_split,
                                    int unsigned quota0, int unsigned quota1, int unsigned search_w,
                                    int unsigned bus_w);
    logic [19:0] rw0[] = '{
        OffPartChan,
        OffPartQuota0,
        OffPartQuota1,
        OffPartCode,
        OffPartSearchW,
        OffPartBusW,
        OffPartMem0Base,
        OffPartMem0Limit,
        OffPartMem1Base,
        OffPartMem1Limit,
        OffLock
    };
    logic [31:0] low_limit;
    logic [31:0] high_base;

    // Client 1 never writes the partition
    foreach (rw0[k]) begin
      write_reg(1, rw0[k], 32'h1, SlvErr, "client 1 partition write");
    end
    check_partition_registers(1, 32'h0101, 32'h0101);

    // Before the lock only the client registers answer
    fork
      random_host_accesses(0, 40);
      random_host_accesses(1, 40);
    join
    check_reg(0, OffAdmitStatus, admit_expected[0], "ADMIT_STATUS before lock");

    // Refused locks leave the block unlocked
    write_reg(0, OffPartChan, 32'hFFFF_FF00 | 200, Okay, "PART_CHAN");
    part_chan = 200;
    write_reg(0, OffLock, 1, SlvErr, "lock with chan_split above 128");
    check_reg(0, OffLock, 0, "LOCK after refusal");
    write_reg(0, OffPartChan, split, Okay, "PART_CHAN");
    part_chan = split;
    write_reg(0, OffPartCode, 32769, Okay, "PART_CODE");
    write_reg(0, OffLock, 1, SlvErr, "lock with code_split above 32768");
    write_reg(0, OffPartCode, code_split, Okay, "PART_CODE");
    part_code = code_split;
    write_reg(0, OffPartQuota0, 377 - quota1, Okay, "PART_QUOTA0");
    write_reg(0, OffPartQuota1, quota1, Okay, "PART_QUOTA1");
    write_reg(0, OffLock, 1, SlvErr, "lock with quotas over 376");
    check_reg(1, OffLock, 0, "LOCK after quota refusal");
    write_reg(0, OffPartQuota0, quota0, Okay, "PART_QUOTA0");
    part_quota = '{quota0, quota1};
    write_reg(0, OffPartSearchW, search_w, Okay, "PART_SEARCH_W");
    write_reg(0, OffPartBusW, bus_w, Okay, "PART_BUS_W");

    // Windows that are inverted or share an address refuse the lock. Client 0
    // ends at 0x4100_0000 and client 1 starts there, so the final pair touches.
    low_limit = 32'h4100_0000;
    high_base = 32'h4100_0000;
    write_window(0, 32'h4000_0000 - 32'($urandom_range(0, 15) << 6), low_limit);
    write_window(1, high_base, high_base - 32'h40);
    lock_refused("lock with an inverted window");
    write_window(1, high_base - 32'h40, 32'h4200_0000 + 32'($urandom_range(0, 15) << 6));
    lock_refused("lock with windows sharing one record");
    write_window(1, 32'h0, 32'hFFFF_FFC0);
    lock_refused("lock with one window inside the other");
    write_window(1, high_base, 32'h4200_0000 + 32'($urandom_range(0, 15) << 6));

    // Ring enable waits for the lock, even for a ring inside the window
    write_reg(0, OffRingBase, win_base[0], Okay, "ring base before the lock");
    write_reg(0, OffRingCtrl, 1, SlvErr, "ring enable inside the window before the lock");
    check_reg(0, OffRingCtrl, CtrlIdle, "RING_CTRL after a refused enable");
    write_reg(0, OffRingBase, 0, Okay, "RING_BASE restore");
    write_reg(0, OffLock, 0, Okay, "LOCK write of zero");
    check_reg(0, OffLock, 0, "LOCK stays clear");
    if (part.locked !== 1'b0) begin
      fail("part_o locked before the lock");
    end
    write_reg(0, OffLock, 1, Okay, "lock");
    part_locked = 1'b1;
    expect_equal("part_o", 64'(part), 64'({1'b1, 8'(split), 9'(quota0), 9'(quota1), 16'(code_split)
                 }));

    // Locked partition is read-only for both
    foreach (rw0[k]) begin
      write_reg(0, rw0[k], 32'h0, SlvErr, "partition write after lock");
    end
    for (int c = 0; c < 2; c++) begin
      check_partition_registers(c, search_w, bus_w);
    end
  endtask

  task automatic check_status_inputs();
    enabled = {$urandom, $urandom, $urandom, $urandom};
    draining = {$urandom, $urandom, $urandom, $urandom} & ~enabled;
    cost = {9'($urandom), 9'($urandom)};
    for (int c = 0; c < 2; c++) begin
      check_reg(c, OffCost, 32'(cost[c]), "COST");
      for (int k = 0; k < 4; k++) begin
        logic [31:0] want = '0;
        for (int j = 0; j < 32; j++) begin
          if (32 * k + j < int'(owned_channels(c))) begin
            want[j] = enabled[channel_base(c)+32*k+j];
          end
        end
        check_reg(c, OffEnabled0 + 20'(4 * k), want, "ENABLED");
      end
    end
  endtask

  task automatic command_phase(int unsigned per_client);
    for (int c = 0; c < 2; c++) begin
      write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
      admit_refused[c] = 1'b0;
    end
    fork
      random_host_accesses(0, per_client);
      random_host_accesses(1, per_client);
    join
    for (int c = 0; c < 2; c++) begin
      logic [31:0] status;
      check_reg(c, OffAdmitStatus, admit_expected[c], "ADMIT_STATUS");
      read_reg(c, OffIrqStatus, status);
      expect_equal("admission cause", 64'(status[CauseAdmit]), 64'(admit_refused[c]));
      write_reg(c, OffIrqEnable, 32'h20, Okay, "IRQ_ENABLE admission");
      repeat (2) @(negedge clk);
      expect_equal("irq_o admission", 64'(irq[c]), 64'(admit_refused[c]));
      write_reg(c, OffIrqStatus, 32'h20, Okay, "IRQ_STATUS clear admission");
      repeat (2) @(negedge clk);
      expect_equal("irq_o after W1C", 64'(irq[c]), 64'(0));
      write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
    end
  endtask

  // Ring registers as software last set them, for the window rule
  logic [31:0] model_base[2];
  int unsigned model_size[2];
  bit model_enable[2];

  // One RING_BASE, RING_SIZE or RING_CTRL write, predicted from the ring rule.
  // A directed case also states the outcome it was written for.
  task automatic ring_access(int c, logic [19:0] addr, logic [31:0] data, int want, string what);
    logic [31:0] base = model_base[c];
    int unsigned size = model_size[c];
    bit enable = model_enable[c];
    bit ok;
    case (addr)
      OffRingBase: base = data & 32'hFFFF_FFC0;
      OffRingSize: size = int'(data[4:0]);
      default: enable = data[0];
    endcase
    ok = !(addr == OffRingSize && size > 20) && !(enable && !ring_inside(c, base, size));
    if (want >= 0 && ok != bit'(want)) begin
      fail($sformatf("bench rule disagrees with the case: %s", what));
    end
    write_reg(c, addr, data, ok ? Okay : SlvErr, $sformatf("ring window: %s", what));
    if (ok) begin
      model_base[c]   = base;
      model_size[c]   = size;
      model_enable[c] = enable;
    end
    check_reg(c, OffRingBase, model_base[c], "ring window: RING_BASE");
    check_reg(c, OffRingSize, model_size[c], "ring window: RING_SIZE");
    check_reg(c, OffRingCtrl, 32'(model_enable[c]) | CtrlIdle, "ring window: RING_CTRL");
  endtask

  function automatic logic [31:0] ring_span(int unsigned size);
    return 32'h40 << size;
  endfunction

  // Boundary cases of the window, then random writes near its edges
  task automatic window_phase(int c, int unsigned accesses);
    int other = 1 - c;
    int unsigned size = $urandom_range(0, 6);
    logic [31:0] top = win_limit[c] - ring_span(size);
    read_reg(c, OffRingBase, model_base[c]);
    read_reg(c, OffRingSize, model_size[c]);
    model_enable[c] = 1'b0;
    ring_access(c, OffRingCtrl, 32'h0, 1, "disable");

    ring_access(c, OffRingSize, size, 1, "size while disabled");
    ring_access(c, OffRingBase, top, 1, "base while disabled");
    ring_access(c, OffRingCtrl, 32'h1, 1, "enable a ring ending at LIMIT");
    ring_access(c, OffRingBase, top + 32'h40, 0, "move one record past LIMIT");
    ring_access(c, OffRingSize, size + 1, 0, "grow past LIMIT");
    ring_access(c, OffRingBase, win_base[other], 0, "move into the other window");
    ring_access(c, OffRingBase, win_base[c], 1, "move to BASE");
    ring_access(c, OffRingSize, size + 1, 1, "grow from BASE");
    ring_access(c, OffRingBase, win_base[c] - 32'h40, 0, "move one record below BASE");
    ring_access(c, OffRingCtrl, 32'h0, 1, "disable");
    ring_access(c, OffRingBase, win_base[other], 1, "base in the other window while disabled");
    ring_access(c, OffRingCtrl, 32'h1, 0, "enable in the other window");
    ring_access(c, OffRingBase, top + 32'h40, 1, "base one record late while disabled");
    ring_access(c, OffRingSize, size, 1, "size while disabled");
    ring_access(c, OffRingCtrl, 32'h3, 0, "enable one record past LIMIT");
    ring_access(c, OffRingBase, win_base[c] - 32'h40, 1, "base one record early while disabled");
    ring_access(c, OffRingCtrl, 32'h1, 0, "enable one record below BASE");

    for (int n = 0; n < accesses && !abort; n++) begin
      logic [19:0] addr;
      logic [31:0] data;
      logic [31:0] edges[] = '{
          win_base[c],
          win_base[c] - 32'h40,
          win_limit[c] - ring_span(model_size[c]),
          win_limit[c] - ring_span(model_size[c]) + 32'h40,
          win_base[other],
          win_limit[other] - 32'h40,
          win_base[c] + ($urandom_range(0, 4095) << 6)
      };
      case ($urandom_range(
          0, 2
      ))
        0: begin
          addr = OffRingBase;
          data = $urandom_range(0, 7) == 0 ? $urandom : edges[$urandom_range(0, edges.size()-1)];
          data = data | 32'($urandom_range(0, 63));
        end
        1: begin
          addr = OffRingSize;
          data = 32'($urandom_range(0, 22));
        end
        default: begin
          addr = OffRingCtrl;
          data = 32'($urandom_range(0, 1));
        end
      endcase
      ring_access(c, addr, data, -1, "random");
    end
    ring_access(c, OffRingCtrl, 32'h0, 1, "disable");
  endtask

  // Client 1 never writes a window, and the locked windows hold for both
  task automatic window_registers_locked();
    logic [19:0] window_regs[] = '{
        OffPartMem0Base,
        OffPartMem0Limit,
        OffPartMem1Base,
        OffPartMem1Limit
    };
    foreach (window_regs[k]) begin
      write_reg(1, window_regs[k], win_base[0], SlvErr, "client 1 window write after lock");
      write_reg(0, window_regs[k], win_base[1], SlvErr, "client 0 window write after lock");
    end
  endtask

  // Record threshold, reached by the fourth unread record
  task automatic threshold_phase(int c);
    logic [31:0] status;
    logic [31:0] wrptr;
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    write_reg(c, OffIrqThreshold, 4, Okay, "IRQ_THRESHOLD");
    write_reg(c, OffIrqEnable, 32'h1, Okay, "IRQ_ENABLE record");
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    for (int n = 0; n < 4; n++) begin
      dump = random_dump(c);
      dump.rec_raw = 1'b1;
      dump.trk.pilot = 1'b0;
      dump_valid = 1'b1;
      push_raw(dump);
      @(negedge clk);
      dump_valid = 1'b0;
      repeat (200) @(negedge clk);
      read_reg(c, OffRingWrptr, wrptr);
      expect_equal("threshold records written", 64'(wrptr), 64'(n + 1));
      read_reg(c, OffIrqStatus, status);
      expect_equal("record cause", 64'(status[CauseRecord]), 64'(n == 3));
      expect_equal("irq_o record", 64'(irq[c]), 64'(n == 3));
    end
    write_reg(c, OffIrqStatus, 32'h1, Okay, "IRQ_STATUS clear record");
    repeat (2) @(negedge clk);
    expect_equal("irq_o after record clear", 64'(irq[c]), 64'(0));
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
    write_reg(c, OffIrqThreshold, 1, Okay, "IRQ_THRESHOLD");
  endtask

  task automatic drain_and_check(int unsigned settle);
    repeat (settle) @(negedge clk);
    consumer_stop = 1'b1;
    wait (running == 0);
    consumer_stop = 1'b0;
    for (int c = 0; c < 2; c++) begin
      logic [31:0] drops;
      logic [31:0] status;
      read_reg(c, OffRingDrops, drops);
      expect_equal("RING_DROPS", 64'(drops), 64'(skipped[c] + expected_record[c].size()));
      dropped_any[c] = drops != drops_base[c];
      read_reg(c, OffIrqStatus, status);
      expect_equal("drop cause", 64'(status[CauseDrop]), 64'(dropped_any[c]));
      expect_equal("gap cause", 64'(status[CauseGap]), 64'(event_gap_seen));
      expect_equal("restart cause", 64'(status[CauseRestart]), 64'(event_restart_seen));
      expect_equal("halt cause kept", 64'(status[CauseHalt]), 64'(halts_seen[c] != 0));
      check_engine_causes(c, status);
    end
  endtask

  task automatic record_phase();
    for (int c = 0; c < 2; c++) begin
      setup_ring(c, c == 0 ? 3 : 4);
    end

    // Records of a disabled ring are dropped and counted
    inject_permille = 8;
    fork
      produce(300, 20, 5, -1);
    join
    repeat (50) @(negedge clk);
    for (int c = 0; c < 2; c++) begin
      check_reg(c, OffRingDrops, skipped[c] + expected_record[c].size(),
                "drops of a disabled ring");
      skipped[c] += expected_record[c].size();
      gap_owed[c] = expected_record[c].size() != 0;
      expected_record[c].delete();
      write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
      clear_engine_causes(c);
      read_reg(c, OffRingDrops, drops_base[c]);
    end
    event_gap_seen = 1'b0;
    event_restart_seen = 1'b0;
    threshold_phase(0);
    write_reg(1, OffRingCtrl, 32'h1, Okay, "ring enable");

    // Mixed traffic with slow readers, an error response per client and ring toggling
    error_burst[0] = int'(all_bursts[0]) + 60;
    error_burst[1] = int'(all_bursts[1]) + 25;
    consumer_toggle[0] = 1'b1;
    consumer_pause = '{60, 40};
    aw_percent = 60;
    w_percent = 70;
    b_delay = 8;
    fork
      consume(0);
      consume(1);
      begin
        produce(6000, 60, 4, -1);
        produce(200, 800, 40, -1);
        produce(4000, 40, 2, -1);
        drain_and_check(3000);
      end
    join
    consumer_toggle[0] = 1'b0;
    inject_permille = 0;
    for (int c = 0; c < 2; c++) begin
      if (okay_bursts[c] <= (1 << ring_size[c])) begin
        fail($sformatf("client %0d: ring never wrapped", c));
      end else begin
        pass("ring_wrap");
      end
    end
  endtask

  // Bus share with both clients backlogged
  task automatic share_phase(int unsigned weight0, int unsigned weight1);
    real share;
    real want;
    for (int c = 0; c < 2; c++) begin
      write_reg(c, OffRingCtrl, 32'h0, Okay, "ring disable");
      setup_ring(c, 10);
      write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    end
    consumer_pause = '{20, 20};
    aw_percent = 90;
    w_percent = 90;
    b_delay = 2;
    error_burst = '{-1, -1};
    share_bursts = '{0, 0};
    fork
      consume(0);
      consume(1);
      begin
        fork
          produce(8000, 1000, 0, -1);
          begin
            repeat (1000) @(negedge clk);
            share_window = 1'b1;
            repeat (6000) @(negedge clk);
            share_window = 1'b0;
          end
        join
        drain_and_check(2000);
      end
    join
    share = real'(share_bursts[0]) / real'(share_bursts[0] + share_bursts[1]);
    want  = real'(weight0) / real'(weight0 + weight1);
    $display("bus share: client 0 %0d bursts, client 1 %0d bursts, share %0.3f, weights %0d:%0d",
             share_bursts[0], share_bursts[1], share, weight0, weight1);
    if (share_bursts[0] + share_bursts[1] < 200 || share < want - 0.03 || share > want + 0.03) begin
      fail($sformatf("bus share %0.3f, want %0.3f", share, want));
    end else begin
      pass("bus_share");
    end
  endtask

  // One round of dumps at the engine's visit pace, one every 36 cycles.
  // Client 1's dumps can be two-record pilot dumps.
  task automatic produce_round(int unsigned client1_every, bit client1_pairs = 1'b0);
    for (int n = 0; n < 95 && !abort; n++) begin
      automatic int c = client1_every != 0 && n % client1_every == 0 ? 1 : 0;
      dump = c == 1 && client1_pairs ? pair_dump(c) : random_dump(c);
      dump.rec_raw = 1'b1;
      dump.trk.pilot = c == 1 && client1_pairs;
      dump_valid = 1'b1;
      push_raw(dump);
      @(negedge clk);
      dump_valid = 1'b0;
      repeat (35) @(negedge clk);
    end
  endtask

  // Slow memory. Client 0 at peak dump load with a 500-cycle response loses
  // nothing while client 1 answers after 2,000 cycles and holds every credit.
  task automatic latency_phase();
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    for (int c = 0; c < 2; c++) begin
      setup_ring(c, 7);
      write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    end
    for (int c = 0; c < 2; c++) begin
      write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
      clear_engine_causes(c);
      read_reg(c, OffRingDrops, drops_base[c]);
      halts_seen[c] = 0;
    end
    event_gap_seen = 1'b0;
    event_restart_seen = 1'b0;
    b_latency = '{500, 2000};
    b_delay = 20;
    aw_percent = 90;
    w_percent = 90;
    consumer_pause = '{10, 400};
    max_outstanding = '{0, 0};
    error_burst = '{-1, -1};
    read_reg(0, OffRingDrops, drops_before);
    fork
      consume(0);
      consume(1);
      begin
        produce_round(0);
        produce_round(3, 1'b1);
        produce_round(2, 1'b1);
        drain_and_check(8000);
      end
    join
    read_reg(0, OffRingDrops, drops_after);
    expect_equal("no drop at a 500-cycle response", 64'(drops_after), 64'(drops_before));
    expect_equal("client 1 holds all its credits", 64'(max_outstanding[1]), 64'(RingCredits));
    if (max_outstanding[0] < 8) begin
      fail($sformatf("client 0 kept only %0d bursts outstanding", max_outstanding[0]));
    end else begin
      pass("several bursts outstanding");
    end
    $display("latency: client 0 up to %0d bursts outstanding, client 1 up to %0d",
             max_outstanding[0], max_outstanding[1]);

    // An error response with many bursts outstanding halts the ring, the
    // later responses advance nothing, and the restart rewinds the issue pointer
    consumer_pause = '{10, 10};
    error_burst[0] = int'(all_bursts[0]) + 20;
    error_burst[1] = int'(all_bursts[1]) + 10;
    halts_seen = '{0, 0};
    fork
      consume(0);
      consume(1);
      begin
        produce_round(2);
        produce_round(2);
        drain_and_check(8000);
      end
    join
    for (int c = 0; c < 2; c++) begin
      if (halts_seen[c] == 0) begin
        fail($sformatf("client %0d: no halt after an error with bursts outstanding", c));
      end else begin
        pass("halt with bursts outstanding");
      end
    end
    b_latency   = '{0, 0};
    error_burst = '{-1, -1};
  endtask

  // Core reset in mid-traffic and an access in the first cycle after it
  task automatic reset_in_traffic();
    logic [31:0] data[2];
    logic [1:0] resp[2];
    int unsigned done[2];
    for (int c = 0; c < 2; c++) begin
      setup_ring(c, 6);
      write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    end
    fork
      consume(1);
      begin
        running++;
        inject_permille = 5;
        tick_queue(0, owned_mask(0));
        produce(3000, 300, 5, -1);
        running--;
      end

      begin
        running++;
        for (int n = 0; n < 1000 && !abort; n++) begin
          if ($urandom_range(0, 3) == 0) begin
            search_phase(0, 1);
          end else begin
            random_host_accesses(0, 1);
          end
        end
        running--;
      end
      begin
        repeat ($urandom_range(800, 1500)) @(negedge clk);
        #($urandom_range(0, 1) * HalfPeriod + $urandom_range(1, HalfPeriod - 1));
        rst_n = 1'b0;
        $display("%0d: core reset in traffic", cycle);
        abort = 1'b1;
        model_reset = 1'b1;
      end
    join_any
    wait (abort);
    wait (running == 0);
    pass("reset_in_traffic");
    repeat (5) @(negedge clk);
    $display("%0d: core reset released", cycle);

    // Start the second pass from a clean bench
    s_awvalid = '0;
    s_wvalid = '0;
    s_arvalid = '0;
    s_bready = '0;
    s_rready = '0;
    aw_done = '0;
    w_done = '0;
    ar_done = '0;
    dump_valid = 1'b0;
    evt_valid = 1'b0;
    trk_rec_valid = 1'b0;
    srch_rec_valid = 1'b0;
    inject_permille = 0;
    clear_search_state();
    clear_tick_state();
    for (int c = 0; c < 2; c++) begin
      clear_engine_causes(c);
      expected_cmd[c].delete();
      given_rsp[c].delete();
      expected_code[c].delete();
      given_code[c].delete();
      expected_record[c].delete();
      skipped[c] = 0;
      gap_owed[c] = 1'b0;
      drops_base[c] = 0;
      halts_seen[c] = 0;
      admit_expected[c] = 0;
      okay_bursts[c] = 0;
      all_bursts[c] = 0;
      issue_ptr[c] = 0;
      sw_rdptr[c] = 0;
      b_latency[c] = 0;
      ring_known[c] = 1'b0;
    end
    error_burst = '{-1, -1};
    part_chan = 64;
    part_code = 16384;
    part_quota = '{188, 188};
    part_locked = 1'b0;
    win_base = '{0, 0};
    win_limit = '{0, 0};
    enabled = '0;
    draining = '0;
    cost = '0;
    model_reset = 1'b0;
    abort = 1'b0;
    rst_n = 1'b1;
    lite_delay = 0;
    fork
      lite_read(0, OffId, data[0], resp[0], done[0]);
      lite_read(1, OffId, data[1], resp[1], done[1]);
    join
    lite_delay = 3;
    for (int c = 0; c < 2; c++) begin
      expect_equal("first access after reset", 64'({resp[c], data[c]}), 64'({Okay, IdSxg1}));
    end
  endtask

  `include "tb_port_tick.svh"
  `include "tb_port_lost.svh"
  `include "tb_port_pace.svh"
  `include "tb_port_overrun.svh"

  // Test

  initial begin
    int unsigned weights[2][2];
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    count = {8'hA5, 32'h0000_0100};

    repeat ($urandom_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    weights[0] = '{$urandom_range(2, 4), 1};
    weights[1] = '{0, $urandom_range(2, 3)};
    for (int round = 0; round < 2; round++) begin
      automatic int unsigned split = round == 0 ? $urandom_range(20, 100) : $urandom_range(1, 127);
      automatic int unsigned code_split = $urandom_range(1000, 31000);
      automatic int unsigned quota1 = $urandom_range(0, 188);
      automatic int unsigned quota0 = round == 0 ? 376 - quota1 : $urandom_range(0, 376 - quota1);
      automatic int unsigned bus_w = weights[round][0] | (weights[round][1] << 8);
      automatic int unsigned search_w = $urandom_range(0, 65535);
      $display("pass %0d: chan_split %0d, code_split %0d, quotas %0d and %0d, bus weights %0d:%0d",
               round, split, code_split, quota0, quota1, weights[round][0], weights[round][1]);

      fork
        check_reset_values(0);
        check_reset_values(1);
      join
      fork
        check_access_types(0);
        check_access_types(1);
      join
      fork
        search_before_lock(0);
        search_before_lock(1);
      join
      partition_and_lock(split, code_split, quota0, quota1, search_w, bus_w);
      expect_equal("search weights", 64'(search_weight), 64'(search_w));
      fork
        search_phase(0, 150);
        search_phase(1, 150);
      join
      for (int k = 0; k < 4; k++) begin
        enabled[32*k+:32]  = $urandom & $urandom & $urandom;
        draining[32*k+:32] = $urandom & $urandom & $urandom & $urandom & ~enabled[32*k+:32];
      end
      command_phase(300);
      check_status_inputs();
      window_registers_locked();
      fork
        window_phase(0, 60);
        window_phase(1, 60);
      join
      for (int c = 0; c < 2; c++) begin
        check_partition_registers(c, search_w, bus_w);
      end
      record_phase();
      share_phase(weights[round][0] == 0 ? 1 : weights[round][0],
                  weights[round][1] == 0 ? 1 : weights[round][1]);
      latency_phase();
      visit_pace_phase();
      credit_halt_phase();
      class_phase();
      if (trace) begin
        $display("%0d: tick registers", cycle);
      end
      fork
        tick_register_phase(0);
        tick_register_phase(1);
      join
      tick_traffic_phase();
      lost_interval_phase();
      overrun_phase();
      if (round == 0) begin
        reset_in_traffic();
      end
    end

    // Every check must have run
    begin
      static
      string
      required[] = '{
          "reset_quiet",
          "overrun event",
          "overrun with ingest event",
          "overrun burst",
          "overrun burst with ingest",
          "command",
          "code_access",
          "burst_shape",
          "burst address",
          "record",
          "record gap flag",
          "RING_DROPS",
          "ring_wrap",
          "bus_share",
          "reset_in_traffic",
          "first access after reset",
          "SLVERR at 0x",
          "halt cause",
          "TIME_LO",
          "BLOCK",
          "ENABLED",
          "ring window: enable a ring ending at LIMIT",
          "ring window: move one record past LIMIT",
          "ring window: move into the other window",
          "ring window: random",
          "lock with windows sharing one record",
          "lock with an inverted window",
          "client 1 window write after lock",
          "search request",
          "search_phase",
          "refused submit",
          "submit response",
          "cancel response",
          "SEARCH_STATUS",
          "job staging read back",
          "record input ready",
          "search weights",
          "no unread record overwritten",
          "no drop at a 500-cycle response",
          "client 1 holds all its credits",
          "several bursts outstanding",
          "halt with bursts outstanding",
          "visit pace: no drop",
          "visit pace: every record read",
          "backlog: addresses every eight cycles",
          "full credits: nothing committed after the error",
          "full credits: restart at the committed slot",
          "full credits: gap flag after the restart",
          "classes: dumps ahead of the tick",
          "RING_CTRL idle bit ignores a write",
          "dump queue overflow counted",
          "tick register",
          "tick store read",
          "tick done",
          "tick reads interleaved",
          "tick batch not held up by the other client",
          "tick record",
          "tick no drop at peak load",
          "tick cause",
          "LOST_INTERVALS reset",
          "lost interval count",
          "lost interval cause",
          "lost interval isolation",
          "lost interval saturation",
          "tracking record beside ticks waited"
      };
      foreach (required[k]) begin
        automatic bit found = 1'b0;
        foreach (checks[name]) begin
          if (name.substr(0, required[k].len() - 1) == required[k]) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf("check never ran: %s", required[k]));
        end
      end
      for (int c = 0; c < 2; c++) begin
        $display("client %0d: %0d records read, %0d gaps, %0d halts", c, records_read[c],
                 gaps_seen[c], halts_seen_total[c]);
        if (gaps_seen[c] == 0 || halts_seen_total[c] == 0) begin
          fail($sformatf("client %0d: no gap flag or no halt seen", c));
        end
      end
    end
    $display("checks: %0d commands, %0d code accesses, %0d records, %0d bursts", checks["command"],
             checks["code_access"], checks["record"], checks["burst_shape"]);
    $display("checks: %0d search requests, %0d engine records", checks["search request"],
             checks["record input ready"]);
    $display("checks: %0d tick records, %0d tick batches", checks["tick record"],
             checks["tick done"]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
