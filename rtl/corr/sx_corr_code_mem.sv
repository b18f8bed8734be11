// The 1-Mbit code memory and its one port. Engine window reads win, host
// accesses come next and search reads take what is left. The window reads of
// a visit come as one burst of at most eleven, and bursts are at least five
// cycles apart, which bounds the host wait. Engine addresses are relative to
// the visit owner's partition, and a read outside it returns zero without
// touching the RAM. The granted request is registered before it reaches the
// RAM, so a response arrives two cycles after its grant.

`include "sx_assert.svh"

module sx_corr_code_mem
  import sx_pkg::*;
#(
    localparam int unsigned RelAddrW = CodeAddrW + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [  CodeAddrW:0] code_split_i,
    // Engine window reads
    input  logic                 eng_req_valid_i,
    output logic                 eng_req_ready_o,
    input  logic                 eng_req_client_i,
    input  logic [ RelAddrW-1:0] eng_req_addr_i,
    output logic                 eng_rsp_valid_o,
    output logic [CodeWordW-1:0] eng_rsp_rdata_o,
    // Host accesses, global word address
    input  logic                 host_req_valid_i,
    output logic                 host_req_ready_o,
    input  logic                 host_req_we_i,
    input  logic [CodeAddrW-1:0] host_req_addr_i,
    input  logic [CodeWordW-1:0] host_req_wdata_i,
    output logic                 host_rsp_valid_o,
    output logic [CodeWordW-1:0] host_rsp_rdata_o,
    // Search replica reads, global word address
    input  logic                 search_req_valid_i,
    output logic                 search_req_ready_o,
    input  logic [CodeAddrW-1:0] search_req_addr_i,
    output logic                 search_rsp_valid_o,
    output logic [CodeWordW-1:0] search_rsp_rdata_o
);

  localparam int unsigned GlobalW = RelAddrW + 1;

  logic active_q;
  logic eng_grant;
  logic host_grant;
  logic search_grant;
  logic [GlobalW-1:0] eng_global;
  logic eng_inside;
  logic ram_req_d;
  logic [CodeAddrW-1:0] ram_addr_d;
  logic ram_req_q;
  logic ram_we_q;
  logic [CodeAddrW-1:0] ram_addr_q;
  logic [CodeWordW-1:0] ram_wdata_q;
  logic issue_eng_q;
  logic issue_zero_q;
  logic issue_host_q;
  logic issue_search_q;
  logic [CodeWordW-1:0] ram_rdata;
  logic eng_rsp_q;
  logic eng_zero_q;
  logic host_rsp_q;
  logic search_rsp_q;

  // Ports stay closed in the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Partition check
  always_comb begin
    if (eng_req_client_i) begin
      eng_global = GlobalW'(code_split_i) + GlobalW'(eng_req_addr_i);
      eng_inside = eng_global < GlobalW'(CodeWords);
    end else begin
      eng_global = GlobalW'(eng_req_addr_i);
      eng_inside = eng_req_addr_i < RelAddrW'(code_split_i);
    end
  end

  // Arbitration
  assign eng_req_ready_o = active_q;
  assign host_req_ready_o = active_q && !eng_req_valid_i;
  assign search_req_ready_o = active_q && !eng_req_valid_i && !host_req_valid_i;
  assign eng_grant = eng_req_valid_i && eng_req_ready_o;
  assign host_grant = host_req_valid_i && host_req_ready_o;
  assign search_grant = search_req_valid_i && search_req_ready_o;

  always_comb begin
    ram_req_d  = 1'b0;
    ram_addr_d = search_req_addr_i;
    if (eng_grant) begin
      ram_req_d  = eng_inside;
      ram_addr_d = eng_global[CodeAddrW-1:0];
    end else if (host_grant) begin
      ram_req_d  = 1'b1;
      ram_addr_d = host_req_addr_i;
    end else if (search_grant) begin
      ram_req_d = 1'b1;
    end
  end

  // Issue stage
  // The RAM is driven from flops because its enable, address and data fan out
  // to every macro tile, and that net does not fit behind the arbitration.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      ram_we_q <= 1'b0;
      issue_eng_q <= 1'b0;
      issue_zero_q <= 1'b0;
      issue_host_q <= 1'b0;
      issue_search_q <= 1'b0;
    end else begin
      ram_req_q <= ram_req_d;
      ram_we_q <= host_grant && host_req_we_i;
      issue_eng_q <= eng_grant;
      issue_zero_q <= eng_grant && !eng_inside;
      issue_host_q <= host_grant;
      issue_search_q <= search_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_addr_q  <= ram_addr_d;
    ram_wdata_q <= host_req_wdata_i;
  end

  sx_ram_1p #(
      .Depth(CodeWords),
      .Width(CodeWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // Responses one cycle after the issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_rsp_q <= 1'b0;
      eng_zero_q <= 1'b0;
      host_rsp_q <= 1'b0;
      search_rsp_q <= 1'b0;
    end else begin
      eng_rsp_q <= issue_eng_q;
      eng_zero_q <= issue_zero_q;
      host_rsp_q <= issue_host_q;
      search_rsp_q <= issue_search_q;
    end
  end

  assign eng_rsp_valid_o = eng_rsp_q;
  assign eng_rsp_rdata_o = eng_zero_q ? '0 : ram_rdata;
  assign host_rsp_valid_o = host_rsp_q;
  assign host_rsp_rdata_o = ram_rdata;
  assign search_rsp_valid_o = search_rsp_q;
  assign search_rsp_rdata_o = ram_rdata;

  `SX_ASSERT(OneGrant, $onehot0({eng_grant, host_grant, search_grant}))
  `SX_ASSERT(OneIssue, $onehot0({issue_eng_q, issue_host_q, issue_search_q}))
  `SX_ASSERT(RamOnlyForIssue,
             ram_req_q |-> issue_eng_q && !issue_zero_q || issue_host_q || issue_search_q)
  `SX_ASSERT(WriteOnlyForHost, ram_we_q |-> ram_req_q && issue_host_q)
`ifdef SX_ASSERTIONS_ON
  logic [6:0] host_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wait_q <= '0;
    end else if (host_req_valid_i && !host_grant) begin
      host_wait_q <= host_wait_q + 1'b1;
    end else begin
      host_wait_q <= '0;
    end
  end

  `SX_ASSERT(HostNotStarved, host_wait_q < 7'd64)
`endif
  `SX_ASSERT(EngineHeld, eng_req_valid_i && !eng_req_ready_o |=> eng_req_valid_i && $stable
                         ({eng_req_client_i, eng_req_addr_i}))
  `SX_ASSERT(HostHeld, host_req_valid_i && !host_req_ready_o |=> host_req_valid_i && $stable
                       ({host_req_we_i, host_req_addr_i, host_req_wdata_i}))
  `SX_ASSERT(SearchHeld, search_req_valid_i && !search_req_ready_o |=> search_req_valid_i && $stable
                         (search_req_addr_i))
  `SX_ASSERT_KNOWN(ReadyKnown, {eng_req_ready_o, host_req_ready_o, search_req_ready_o})
  `SX_ASSERT_KNOWN(ResponseKnown, {eng_rsp_valid_o, host_rsp_valid_o, search_rsp_valid_o})
  `SX_ASSERT_KNOWN(EngineValidKnown, eng_req_valid_i)
  `SX_ASSERT_KNOWN(HostValidKnown, host_req_valid_i)
  `SX_ASSERT_KNOWN(SearchValidKnown, search_req_valid_i)

endmodule
