// AXI4-Lite manager for one client port

class sx_tb_axil;
  virtual sx_tb_axil_if vif;
  int client;
  semaphore busy;
  int timeout_cycles = 20000;

  function new(virtual sx_tb_axil_if vif, int client);
    this.vif = vif;
    this.client = client;
    busy = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  // With aligned = 0 the request is driven at once, so a caller that has just
  // seen a clock edge presents it in the cycle that follows that edge.
  task write(input bit [19:0] addr, input bit [31:0] data, output int resp,
             input bit [3:0] strb = 4'hF, input bit aligned = 1'b1);
    bit aw_done;
    bit w_done;
    int waited;
    busy.get();
    if (aligned) @(posedge vif.clk);
    vif.awaddr  <= addr;
    vif.awprot  <= 3'b010;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    resp = RespAborted;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.bvalid) begin
        if (aw_done && w_done) begin
          resp = int'(vif.bresp);
          break;
        end
        sx_tb_log::error($sformatf("client %0d: BVALID before the write was accepted", client));
      end
      if (!aw_done && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (!w_done && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (++waited > timeout_cycles) begin
        sx_tb_log::error($sformatf("client %0d: write of 0x%05h timed out", client, addr));
        break;
      end
    end
    idle();
    busy.put();
  endtask

  task read(input bit [19:0] addr, output bit [31:0] data, output int resp,
            input bit aligned = 1'b1);
    bit ar_done;
    int waited;
    busy.get();
    if (aligned) @(posedge vif.clk);
    vif.araddr  <= addr;
    vif.arprot  <= 3'b010;
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b1;
    ar_done = 1'b0;
    resp = RespAborted;
    data = '0;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.rvalid) begin
        if (ar_done) begin
          resp = int'(vif.rresp);
          data = vif.rdata;
          break;
        end
        sx_tb_log::error($sformatf("client %0d: RVALID before the read was accepted", client));
      end
      if (!ar_done && vif.arready) begin
        ar_done = 1'b1;
        vif.arvalid <= 1'b0;
      end
      if (++waited > timeout_cycles) begin
        sx_tb_log::error($sformatf("client %0d: read of 0x%05h timed out", client, addr));
        break;
      end
    end
    idle();
    busy.put();
  endtask

  // Access with an expected response; a read with SLVERR must return zero
  task wr(bit [19:0] addr, bit [31:0] data, int expect_resp = RespOkay, string what = "");
    int resp;
    write(addr, data, resp);
    sx_tb_log::check("register write response", resp == expect_resp, $sformatf(
                     "client %0d write 0x%05h = 0x%08h %s: response %0d, expected %0d",
                     client,
                     addr,
                     data,
                     what,
                     resp,
                     expect_resp
                     ));
  endtask

  task rd(bit [19:0] addr, output bit [31:0] data, input int expect_resp = RespOkay);
    int resp;
    read(addr, data, resp);
    sx_tb_log::check(
        "register read response", resp == expect_resp, $sformatf(
        "client %0d read 0x%05h: response %0d, expected %0d", client, addr, resp, expect_resp));
    if (resp == RespSlverr) begin
      sx_tb_log::check("slverr read data", data == 0, $sformatf(
                       "client %0d read 0x%05h with SLVERR returned 0x%08h", client, addr, data));
    end
  endtask

  task rd_expect(bit [19:0] addr, bit [31:0] expect_data, string what = "");
    bit [31:0] data;
    rd(addr, data);
    sx_tb_log::check(
        "register read value", data == expect_data, $sformatf(
        "client %0d read 0x%05h %s: 0x%08h, expected 0x%08h", client, addr, what, data, expect_data
        ));
  endtask
endclass
