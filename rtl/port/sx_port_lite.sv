// AXI4-Lite subordinate front end of one client port. It holds the address and
// data of one write and one read, starts one access at a time (a write first
// when both are ready), and walks the access through decode, execute, an
// optional wait on the scheduler, search engine or code memory, and the response.

`include "sx_assert.svh"

module sx_port_lite
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_awvalid_i,
    output logic                   s_awready_o,
    input  logic [  LiteAddrW-1:0] s_awaddr_i,
    input  logic                   s_wvalid_i,
    output logic                   s_wready_o,
    input  logic [  LiteDataW-1:0] s_wdata_i,
    input  logic [LiteDataW/8-1:0] s_wstrb_i,
    output logic                   s_bvalid_o,
    input  logic                   s_bready_i,
    output logic [            1:0] s_bresp_o,
    input  logic                   s_arvalid_i,
    output logic                   s_arready_o,
    input  logic [  LiteAddrW-1:0] s_araddr_i,
    output logic                   s_rvalid_o,
    input  logic                   s_rready_i,
    output logic [  LiteDataW-1:0] s_rdata_o,
    output logic [            1:0] s_rresp_o,

    input logic exec_cmd_i,
    input logic exec_search_i,
    input logic exec_code_i,
    input logic cmd_ready_i,
    input logic rsp_valid_i,
    input logic srch_ready_i,
    input logic srch_rsp_valid_i,
    input logic code_ready_i,
    input logic code_rsp_valid_i,

    input logic [          1:0] resp_i,
    input logic [LiteDataW-1:0] rdata_i,

    output lite_state_e                 state_o,
    output logic                        is_write_o,
    output logic        [LiteAddrW-1:0] addr_o,
    output logic        [LiteDataW-1:0] wdata_o,
    output logic                        strobe_ok_o
);

  localparam logic [LiteDataW/8-1:0] FullStrobe = '1;

  // Held requests
  lite_state_e state_q, state_d;
  logic aw_held_q, aw_held_d;
  logic w_held_q, w_held_d;
  logic ar_held_q, ar_held_d;
  logic [LiteAddrW-1:0] aw_addr_q;
  logic [LiteAddrW-1:0] ar_addr_q;
  logic [LiteDataW-1:0] w_data_q;
  logic [LiteDataW/8-1:0] w_strb_q;
  logic awready_q;
  logic wready_q;
  logic arready_q;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic start_write;
  logic start_read;

  assign aw_take = s_awvalid_i && awready_q;
  assign w_take = s_wvalid_i && wready_q;
  assign ar_take = s_arvalid_i && arready_q;
  assign start_write = state_q == LiteIdle && aw_held_q && w_held_q;
  assign start_read = state_q == LiteIdle && !start_write && ar_held_q;

  // Current access
  logic is_write_q;
  logic [LiteAddrW-1:0] addr_q;
  logic [LiteDataW-1:0] wdata_q;
  logic strobe_ok_q;
  logic response_done;

  assign response_done = state_q == LiteRespond && (is_write_q ? s_bready_i : s_rready_i);

  // Access sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      LiteIdle: begin
        if (start_write || start_read) begin
          state_d = LiteDecode;
        end
      end
      LiteDecode: state_d = LiteExecute;
      LiteExecute: begin
        if (exec_cmd_i) begin
          state_d = LiteCmd;
        end else if (exec_search_i) begin
          state_d = LiteSearch;
        end else if (exec_code_i) begin
          state_d = LiteCode;
        end else begin
          state_d = LiteRespond;
        end
      end
      LiteCmd: begin
        if (cmd_ready_i) begin
          state_d = LiteCmdWait;
        end
      end
      LiteCmdWait: begin
        if (rsp_valid_i) begin
          state_d = LiteRespond;
        end
      end
      LiteSearch: begin
        if (srch_ready_i) begin
          state_d = LiteSearchWait;
        end
      end
      LiteSearchWait: begin
        if (srch_rsp_valid_i) begin
          state_d = LiteRespond;
        end
      end
      LiteCode: begin
        if (code_ready_i) begin
          state_d = LiteCodeWait;
        end
      end
      LiteCodeWait: begin
        if (code_rsp_valid_i) begin
          state_d = LiteRespond;
        end
      end
      LiteRespond: begin
        if (response_done) begin
          state_d = LiteIdle;
        end
      end
      default: state_d = LiteIdle;
    endcase
  end

  always_comb begin
    aw_held_d = aw_held_q;
    w_held_d  = w_held_q;
    ar_held_d = ar_held_q;
    if (aw_take) begin
      aw_held_d = 1'b1;
    end
    if (w_take) begin
      w_held_d = 1'b1;
    end
    if (ar_take) begin
      ar_held_d = 1'b1;
    end
    if (response_done && is_write_q) begin
      aw_held_d = 1'b0;
      w_held_d  = 1'b0;
    end
    if (response_done && !is_write_q) begin
      ar_held_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LiteIdle;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      aw_addr_q <= '0;
      ar_addr_q <= '0;
      w_data_q <= '0;
      w_strb_q <= '0;
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      arready_q <= 1'b0;
      is_write_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      strobe_ok_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      ar_held_q <= ar_held_d;
      awready_q <= state_d == LiteIdle && !aw_held_d;
      wready_q  <= state_d == LiteIdle && !w_held_d;
      arready_q <= state_d == LiteIdle && !ar_held_d;

      if (aw_take) begin
        aw_addr_q <= s_awaddr_i;
      end
      if (w_take) begin
        w_data_q <= s_wdata_i;
        w_strb_q <= s_wstrb_i;
      end
      if (ar_take) begin
        ar_addr_q <= s_araddr_i;
      end

      if (start_write) begin
        is_write_q  <= 1'b1;
        addr_q      <= aw_addr_q;
        wdata_q     <= w_data_q;
        strobe_ok_q <= w_strb_q == FullStrobe;
      end else if (start_read) begin
        is_write_q  <= 1'b0;
        addr_q      <= ar_addr_q;
        wdata_q     <= '0;
        strobe_ok_q <= 1'b1;
      end
    end
  end

  // Outputs
  assign s_awready_o = awready_q;
  assign s_wready_o = wready_q;
  assign s_arready_o = arready_q;
  assign s_bvalid_o = state_q == LiteRespond && is_write_q;
  assign s_bresp_o = resp_i;
  assign s_rvalid_o = state_q == LiteRespond && !is_write_q;
  assign s_rdata_o = rdata_i;
  assign s_rresp_o = resp_i;

  assign state_o = state_q;
  assign is_write_o = is_write_q;
  assign addr_o = addr_q;
  assign wdata_o = wdata_q;
  assign strobe_ok_o = strobe_ok_q;

  // Protocol checks
  `SX_ASSERT(AwHeldStable, s_awvalid_i && !s_awready_o |=> s_awvalid_i && $stable(s_awaddr_i))
  `SX_ASSERT(WHeldStable, s_wvalid_i && !s_wready_o |=> s_wvalid_i && $stable(s_wdata_i) && $stable
                          (s_wstrb_i))
  `SX_ASSERT(ArHeldStable, s_arvalid_i && !s_arready_o |=> s_arvalid_i && $stable(s_araddr_i))
  `SX_ASSERT(BHeldStable, s_bvalid_o && !s_bready_i |=> s_bvalid_o && $stable(s_bresp_o))
  `SX_ASSERT(RHeldStable, s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable(s_rdata_o) && $stable
                          (s_rresp_o))
  `SX_ASSERT(NoTakeWhileBusy, state_q != LiteIdle |-> !aw_take && !w_take && !ar_take)
  `SX_ASSERT(ResponseOnlyWhenWaiting, rsp_valid_i |-> state_q == LiteCmdWait)
  `SX_ASSERT(SearchResponseOnlyWhenWaiting, srch_rsp_valid_i |-> state_q == LiteSearchWait)
  `SX_ASSERT(CodeResponseOnlyWhenWaiting, code_rsp_valid_i |-> state_q == LiteCodeWait)
  `SX_ASSERT_KNOWN(AwAddrKnown, s_awvalid_i ? s_awaddr_i : '0)
  `SX_ASSERT_KNOWN(WDataKnown, s_wvalid_i ? {s_wdata_i, s_wstrb_i} : '0)
  `SX_ASSERT_KNOWN(ArAddrKnown, s_arvalid_i ? s_araddr_i : '0)
  `SX_ASSERT_KNOWN(ReadyKnown, {s_awready_o, s_wready_o, s_arready_o, s_bvalid_o, s_rvalid_o})

endmodule
