// Front-end parallel sample interface
interface sx_tb_fe_if (
    input logic clk,
    input logic rst_n
);
  logic       valid;
  logic [3:0] i;
  logic [3:0] q;
  logic       accept;
endinterface
