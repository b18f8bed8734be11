// Cover points of the client ports' error cases

`include "sx_assert.svh"

module sx_cover_port
  import sx_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input part_t                                 part_o,
    input logic  [NumClients-1:0]                s_awvalid_i,
    input logic  [NumClients-1:0]                s_awready_o,
    input logic  [NumClients-1:0][LiteAddrW-1:0] s_awaddr_i,
    input logic  [NumClients-1:0]                s_bvalid_o,
    input logic  [NumClients-1:0]                s_bready_i,
    input logic  [NumClients-1:0][          1:0] s_bresp_o,
    input logic  [NumClients-1:0]                s_arvalid_i,
    input logic  [NumClients-1:0]                s_arready_o,
    input logic  [NumClients-1:0][LiteAddrW-1:0] s_araddr_i,
    input logic  [NumClients-1:0]                s_rvalid_o,
    input logic  [NumClients-1:0]                s_rready_i,
    input logic  [NumClients-1:0][          1:0] s_rresp_o,
    input logic  [NumClients-1:0]                drop,
    input logic                                  m_bvalid_i,
    input logic                                  m_bready_o,
    input logic  [           1:0]                m_bresp_i
);

`ifdef SX_ASSERTIONS_ON
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [LiteAddrW-1:0] ChanBase = LiteAddrW'('h10000);
  localparam logic [LiteAddrW-1:0] CodeBase = LiteAddrW'('h20000);
  localparam logic [LiteAddrW-1:0] JobSubmit = LiteAddrW'('h120);

  // Does the address name a channel or code word beyond the client's share?
  function automatic logic outside(logic client, logic [LiteAddrW-1:0] addr, part_t part);
    int unsigned chans;
    int unsigned words;
    chans = client ? NumChannels - int'(part.chan_split) : int'(part.chan_split);
    words = client ? CodeWords - int'(part.code_split) : int'(part.code_split);
    if (addr >= CodeBase) return int'(32'(addr - CodeBase) >> 2) >= words;
    if (addr >= ChanBase && addr < ChanBase + LiteAddrW'('h8000)) begin
      return int'(32'(addr - ChanBase) >> 8) >= chans;
    end
    return 1'b0;
  endfunction

  // Partition registers of client 0, PART_CHAN to LOCK and the memory windows
  function automatic logic partition_register(logic [LiteAddrW-1:0] addr);
    return (addr >= LiteAddrW'('h010) && addr <= LiteAddrW'('h02C)) ||
        (addr >= LiteAddrW'('h0A0) && addr <= LiteAddrW'('h0AC));
  endfunction

  logic [NumClients-1:0][LiteAddrW-1:0] write_addr_q;
  logic [NumClients-1:0][LiteAddrW-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (s_awvalid_i[c] && s_awready_o[c]) write_addr_q[c] <= s_awaddr_i[c];
        if (s_arvalid_i[c] && s_arready_o[c]) read_addr_q[c] <= s_araddr_i[c];
      end
    end
  end

  logic [NumClients-1:0] write_error;
  logic [NumClients-1:0] read_error;
  for (genvar c = 0; c < NumClients; c++) begin : gen_resp
    assign write_error[c] = s_bvalid_o[c] && s_bready_i[c] && s_bresp_o[c] == RespSlvErr;
    assign read_error[c]  = s_rvalid_o[c] && s_rready_i[c] && s_rresp_o[c] == RespSlvErr;
  end

  `SX_COVER(WriteOutsidePartition0, write_error[0] && outside(1'b0, write_addr_q[0], part_o))
  `SX_COVER(WriteOutsidePartition1, write_error[1] && outside(1'b1, write_addr_q[1], part_o))
  `SX_COVER(ReadOutsidePartition, |(read_error &{outside(1'b1, read_addr_q[1], part_o), outside(
            1'b0, read_addr_q[0], part_o)}))
  `SX_COVER(WriteLockedRegister, write_error[0] && part_o.locked && partition_register(
            write_addr_q[0]))
  `SX_COVER(JobRefused,
            |(write_error &{write_addr_q[1] == JobSubmit, write_addr_q[0] == JobSubmit}))
  `SX_COVER(RecordDropped, |drop)
  `SX_COVER(WriteErrorResponse, m_bvalid_i && m_bready_o && m_bresp_i[1])
`endif

endmodule

bind sx_port sx_cover_port u_cover_port (.*);
