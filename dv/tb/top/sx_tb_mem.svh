// AXI4 subordinate memory behind the record manager

class sx_tb_burst;
  bit            id;
  bit     [31:0] addr;
  bit     [63:0] beat         [RecordBeats];
  int            beats;
  int            delay;
  int            resp;
  longint        landed_cycle;

  function bit [RecordW-1:0] record();
    bit [RecordW-1:0] value;
    for (int k = 0; k < RecordBeats; k++) value[64*k+:64] = beat[k];
    return value;
  endfunction
endclass

class sx_tb_axi_mem;
  virtual sx_tb_axi_if vif;
  virtual sx_tb_ctl_if ctl;

  bit [63:0] mem[bit [31:0]];

  // Backpressure in percent of cycles with ready or valid high, response delay in cycles
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_delay_max = 0;

  // Burst ordinals of each client (counted from the last core reset) that get SLVERR
  int error_at[2][$];

  sx_tb_burst wait_data[$];
  sx_tb_burst wait_response[$];
  sx_tb_burst responding;
  int outstanding[2];
  int bursts[2];

  // Bursts answered with OKAY, in order, per client
  sx_tb_burst landed[2][$];
  int errors_sent[2];

  // Previous cycle, for the stability rules
  bit prev_aw_wait;
  bit prev_w_wait;
  bit [31:0] prev_awaddr;
  bit prev_awid;
  bit [63:0] prev_wdata;
  bit prev_wlast;

  function new(virtual sx_tb_axi_if vif, virtual sx_tb_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void clear();
    wait_data.delete();
    wait_response.delete();
    responding = null;
    outstanding = '{0, 0};
    bursts = '{0, 0};
    errors_sent = '{0, 0};
    landed[0].delete();
    landed[1].delete();
    prev_aw_wait = 0;
    prev_w_wait  = 0;
  endfunction

  function bit [RecordW-1:0] read_record(bit [31:0] addr);
    bit [RecordW-1:0] value;
    for (int k = 0; k < RecordBeats; k++) begin
      bit [31:0] a = addr + 32'(8 * k);
      value[64*k+:64] = mem.exists(a) ? mem[a] : 64'h0;
    end
    return value;
  endfunction

  function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= 1'b0;
    vif.bresp <= 2'b00;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void check_shape(sx_tb_burst burst);
    string where = $sformatf("client %0d burst to 0x%08h", vif.awid, vif.awaddr);
    sx_tb_log::check("burst shape", vif.awlen == 8'd7, {where, ": AWLEN not 7"});
    sx_tb_log::check("burst shape", vif.awsize == 3'd3, {where, ": AWSIZE not 3"});
    sx_tb_log::check("burst shape", vif.awburst == 2'b01, {where, ": not INCR"});
    sx_tb_log::check("burst shape", vif.awaddr[5:0] == 6'd0, {where, ": not 64-byte aligned"});
    sx_tb_log::check("burst shape", vif.awcache == 4'b0011, {where, ": AWCACHE not 0011"});
    sx_tb_log::check("burst shape", vif.awprot == 3'b000 && !vif.awlock && vif.awqos == 4'd0, {
                     where, ": AWPROT, AWLOCK or AWQOS not zero"});
    sx_tb_log::check("credits per client", outstanding[vif.awid] < 16, {
                     where, ": seventeenth burst outstanding for the client"});
  endfunction

  function void step();
    bit aw_fire;
    bit w_fire;

    // The first edge after time zero is exempt, for the reason given in the
    // front-end driver
    if (!vif.rst_n) begin
      if (ctl.core_cycles > 0) begin
        sx_tb_log::check("manager quiet in reset", !vif.awvalid && !vif.wvalid,
                         "AWVALID or WVALID high during core reset");
      end
      clear();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.bvalid  <= 1'b0;
      return;
    end

    // Stability while waiting for ready
    if (prev_aw_wait) begin
      sx_tb_log::check("AXI stability",
                       vif.awvalid && vif.awaddr == prev_awaddr && vif.awid == prev_awid,
                       "AW changed or dropped before AWREADY");
    end
    if (prev_w_wait) begin
      sx_tb_log::check("AXI stability",
                       vif.wvalid && vif.wdata == prev_wdata && vif.wlast == prev_wlast,
                       "W changed or dropped before WREADY");
    end
    prev_aw_wait = vif.awvalid && !vif.awready;
    prev_w_wait = vif.wvalid && !vif.wready;
    prev_awaddr = vif.awaddr;
    prev_awid = vif.awid;
    prev_wdata = vif.wdata;
    prev_wlast = vif.wlast;

    // Address
    aw_fire = vif.awvalid && vif.awready;
    if (aw_fire) begin
      sx_tb_burst burst = new();
      check_shape(burst);
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.beats = 0;
      burst.delay = b_delay_max > 0 ? $urandom_range(b_delay_max) : 0;
      burst.resp = RespOkay;
      foreach (error_at[vif.awid][k]) begin
        if (error_at[vif.awid][k] == bursts[vif.awid]) burst.resp = RespSlverr;
      end
      bursts[vif.awid]++;
      outstanding[vif.awid]++;
      wait_data.push_back(burst);
    end

    // Data, which may only follow an accepted address
    if (vif.wvalid) begin
      sx_tb_log::check("beat after address", wait_data.size() > 0,
                       "WVALID high with no accepted address waiting for data");
    end
    w_fire = vif.wvalid && vif.wready && wait_data.size() > 0;
    if (w_fire) begin
      sx_tb_burst burst = wait_data[0];
      sx_tb_log::check("burst shape", vif.wstrb == 8'hFF, "WSTRB not all ones");
      sx_tb_log::check("burst shape", vif.wlast == (burst.beats == RecordBeats - 1), $sformatf(
                       "WLAST %0d on beat %0d", vif.wlast, burst.beats));
      burst.beat[burst.beats] = vif.wdata;
      burst.beats++;
      if (burst.beats == RecordBeats) begin
        void'(wait_data.pop_front());
        wait_response.push_back(burst);
      end
    end

    // Response
    if (responding != null && vif.bvalid && vif.bready) begin
      outstanding[responding.id]--;
      responding.landed_cycle = ctl.core_cycles;
      if (responding.resp == RespOkay) begin
        for (int k = 0; k < RecordBeats; k++) mem[responding.addr+32'(8*k)] = responding.beat[k];
        landed[responding.id].push_back(responding);
      end else begin
        errors_sent[responding.id]++;
      end
      responding = null;
    end
    foreach (wait_response[k]) if (wait_response[k].delay > 0) wait_response[k].delay--;
    if (responding == null && wait_response.size() > 0 && wait_response[0].delay == 0) begin
      responding = wait_response.pop_front();
    end

    // Outputs for the next cycle
    vif.awready <= chance(aw_ready_percent);
    vif.wready <= chance(w_ready_percent);
    vif.bvalid <= responding != null;
    vif.bid <= responding != null ? responding.id : 1'b0;
    vif.bresp <= responding != null ? 2'(responding.resp) : 2'b00;
  endfunction
endclass
