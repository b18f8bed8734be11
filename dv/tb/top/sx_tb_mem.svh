// AXI4 subordinate memory behind the record manager

class sx_tb_burst;
  bit            id;
  bit     [31:0] addr;
  bit     [63:0] beat          [RecordBeats];
  int            beats;
  int            delay;
  int            resp;
  longint        issue;
  longint        written_cycle;
  longint        landed_cycle;

  function bit [RecordW-1:0] record();
    bit [RecordW-1:0] value;
    for (int k = 0; k < RecordBeats; k++) value[64*k+:64] = beat[k];
    return value;
  endfunction
endclass

// A client's ring pointers as the interface page defines them. Bursts are
// numbered in issue order, the committed count follows the OKAY responses in
// order until the first error, and a restart rewinds the issue count to it.
class sx_tb_ring_shadow;
  bit active;
  bit [31:0] base;
  int log2_size;
  longint issue;
  longint commit;
  longint read_limit;
  bit halted;
  int late_after_halt;
  int filled_in_flight;

  function void open(bit [31:0] ring_base, int ring_log2_size);
    active = 1'b1;
    base = ring_base;
    log2_size = ring_log2_size;
    issue = 0;
    commit = 0;
    read_limit = 0;
    halted = 1'b0;
  endfunction

  function longint size();
    return longint'(1) << log2_size;
  endfunction

  function bit [31:0] slot(longint number);
    return base + 32'((number % size()) * 64);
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

  // Fixed write-response latency per client, counted from the last beat.
  // With either set, responses of the two IDs pass each other.
  int b_latency[2] = '{0, 0};
  int max_outstanding = 40;

  // Burst ordinals of each client (counted from the last core reset) that get SLVERR
  int error_at[2][$];

  sx_tb_burst wait_data[$];
  sx_tb_burst wait_response[$];
  sx_tb_burst responding;
  int outstanding[2];
  int bursts[2];
  int outstanding_max[2];

  // Bursts answered with OKAY, in order, per client, and the last one at each address
  sx_tb_burst landed[2][$];
  sx_tb_burst slot_writer[bit [31:0]];
  int errors_sent[2];
  int outstanding_at_error[2];
  sx_tb_ring_shadow shadow[2];

  // Previous cycle, for the stability rules
  bit prev_aw_wait;
  bit prev_w_wait;
  bit [31:0] prev_awaddr;
  bit prev_awid;
  bit [63:0] prev_wdata;
  bit prev_wlast;

  function new(virtual sx_tb_axi_if vif, virtual sx_tb_ctl_if ctl);
    this.vif  = vif;
    this.ctl  = ctl;
    shadow[0] = new();
    shadow[1] = new();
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
    shadow[0].active = 1'b0;
    shadow[1].active = 1'b0;
    prev_aw_wait = 0;
    prev_w_wait = 0;
  endfunction

  // Ring hooks for the software view
  function void ring_open(int client, bit [31:0] ring_base, int ring_log2_size);
    shadow[client].open(ring_base, ring_log2_size);
  endfunction

  // Called before the RING_RDPTR write goes out, so the limit is never below the hardware's
  function void ring_read(int client, longint read_pointer);
    shadow[client].read_limit = read_pointer;
  endfunction

  function void ring_restart(int client);
    shadow[client].halted = 1'b0;
    shadow[client].issue  = shadow[client].commit;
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
    sx_tb_log::check(
        "bursts outstanding per client", outstanding[vif.awid] < max_outstanding, $sformatf(
        "%s: %0d bursts of the client already outstanding", where, outstanding[vif.awid]));
  endfunction

  // Issue order against the client's ring. A burst may only go to the slot
  // of the issue count, and only while that slot is not holding a record
  // software has not read.
  function void check_issue(sx_tb_burst burst);
    sx_tb_ring_shadow ring = shadow[burst.id];
    burst.issue = -1;
    if (!ring.active) begin
      sx_tb_log::error($sformatf(
                       "client %0d burst to 0x%08h with no ring open", burst.id, burst.addr));
      return;
    end
    if (ring.halted) ring.late_after_halt++;
    burst.issue = ring.issue;
    sx_tb_log::check("burst to the issue slot", burst.addr == ring.slot(ring.issue), $sformatf(
                     "client %0d burst %0d to 0x%08h, issue slot 0x%08h",
                     burst.id,
                     ring.issue,
                     burst.addr,
                     ring.slot(
                         ring.issue
                     )
                     ));
    sx_tb_log::check("no unread record overwritten", ring.issue < ring.read_limit + ring.size(),
                     $sformatf(
                     "client %0d burst %0d issued with %0d records read, ring of %0d",
                     burst.id,
                     ring.issue,
                     ring.read_limit,
                     ring.size()
                     ));
    ring.issue++;
    if (ring.issue == ring.read_limit + ring.size() && ring.commit < ring.issue) begin
      ring.filled_in_flight++;
    end
  endfunction

  // Turns the oldest burst of a client that waits for its response into an
  // error, as long as its response has not been presented
  function sx_tb_burst fail_oldest(int client);
    if (responding != null && responding.id == 1'(client)) return null;
    foreach (wait_response[k]) begin
      if (wait_response[k].id == 1'(client)) begin
        wait_response[k].resp = RespSlverr;
        return wait_response[k];
      end
    end
    return null;
  endfunction

  function void respond(sx_tb_burst burst);
    sx_tb_ring_shadow ring = shadow[burst.id];
    outstanding[burst.id]--;
    burst.landed_cycle = ctl.core_cycles;
    if (burst.resp == RespOkay) begin
      for (int k = 0; k < RecordBeats; k++) mem[burst.addr+32'(8*k)] = burst.beat[k];
      landed[burst.id].push_back(burst);
      slot_writer[burst.addr] = burst;
      if (ring.active && !ring.halted) ring.commit++;
    end else begin
      errors_sent[burst.id]++;
      outstanding_at_error[burst.id] = outstanding[burst.id];
      if (ring.active) ring.halted = 1'b1;
    end
  endfunction

  // Oldest burst whose response is due, never ahead of an older one of its ID
  function int next_response();
    bit blocked[2] = '{1'b0, 1'b0};
    bit reorder = b_latency[0] > 0 || b_latency[1] > 0;
    if (!reorder) return (wait_response.size() > 0 && wait_response[0].delay == 0) ? 0 : -1;
    foreach (wait_response[k]) begin
      sx_tb_burst burst = wait_response[k];
      if (!blocked[burst.id] && burst.delay == 0) return k;
      blocked[burst.id] = 1'b1;
    end
    return -1;
  endfunction

  function void step();
    bit aw_fire;
    bit w_fire;
    int due;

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
      check_issue(burst);
      bursts[vif.awid]++;
      outstanding[vif.awid]++;
      if (outstanding[vif.awid] > outstanding_max[vif.awid]) begin
        outstanding_max[vif.awid] = outstanding[vif.awid];
      end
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
        burst.written_cycle = ctl.core_cycles;
        burst.delay += b_latency[burst.id];
        wait_response.push_back(burst);
      end
    end

    // Response
    if (responding != null && vif.bvalid && vif.bready) begin
      respond(responding);
      responding = null;
    end
    foreach (wait_response[k]) if (wait_response[k].delay > 0) wait_response[k].delay--;
    due = next_response();
    if (responding == null && due >= 0) begin
      responding = wait_response[due];
      wait_response.delete(due);
    end

    // Outputs for the next cycle
    vif.awready <= chance(aw_ready_percent);
    vif.wready <= chance(w_ready_percent);
    vif.bvalid <= responding != null;
    vif.bid <= responding != null ? responding.id : 1'b0;
    vif.bresp <= responding != null ? 2'(responding.resp) : 2'b00;
  endfunction
endclass
