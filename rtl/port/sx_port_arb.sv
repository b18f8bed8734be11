// Shares one request port between the two register maps. Each request is
// held in a register until the port takes it, and the next one is granted
// only after its response, so the owner of a response is always known.
// Grants alternate when both clients ask.

`include "sx_assert.svh"

module sx_port_arb
  import sx_pkg::*;
#(
    parameter int unsigned Width = 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // requests of the register maps
    input  logic [NumClients-1:0]            req_i,
    input  logic [NumClients-1:0][Width-1:0] data_i,
    output logic [NumClients-1:0]            grant_o,
    // shared port
    output logic                             valid_o,
    input  logic                             ready_i,
    output logic [     Width-1:0]            data_o,
    input  logic                             rsp_valid_i,
    // response routing
    output logic [NumClients-1:0]            rsp_route_o,
    output logic                             owner_o
);

  logic valid_q;
  logic [Width-1:0] data_q;
  logic wait_q;
  logic owner_q;
  logic pick;

  assign pick = req_i[!owner_q] ? !owner_q : owner_q;

  always_comb begin
    grant_o = '0;
    rsp_route_o = '0;
    if (!valid_q && !wait_q && req_i != '0) begin
      grant_o[pick] = 1'b1;
    end
    rsp_route_o[owner_q] = rsp_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      wait_q  <= 1'b0;
      owner_q <= 1'b1;
    end else begin
      if (grant_o != '0) begin
        valid_q <= 1'b1;
        data_q  <= data_i[pick];
        owner_q <= pick;
      end else if (valid_q && ready_i) begin
        valid_q <= 1'b0;
        wait_q  <= 1'b1;
      end else if (rsp_valid_i) begin
        wait_q <= 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;
  assign owner_o = owner_q;

  `SX_ASSERT(RequestHeld, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `SX_ASSERT(ResponseExpected, rsp_valid_i |-> wait_q)
  `SX_ASSERT(OneGrant, $onehot0(grant_o))

endmodule
