// AXI4 write-only manager port, as seen by the bench memory
interface sx_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  logic        awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic [ 3:0] awqos;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic        bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
endinterface
