// Code and carrier discriminators. The intake adds every dump into its
// channel's coherent sums, and the update stage turns each finished interval
// into code, phase and frequency errors for the loop engine. The iterative
// divider here also serves the loop engine, which takes turns with the update
// stage at the divider's request port.

`include "sx_assert.svh"

module sx_disc
  import sx_pkg::*;
  import sx_disc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    dump_valid_i,
    input dump_t                   dump_i,
    input logic  [NumChannels-1:0] enabled_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output disc_out_t out_o,

    input  logic     div_req_valid_i,
    output logic     div_req_ready_o,
    input  div_req_t div_req_i,

    output logic                div_rsp_valid_o,
    output logic [DivQuotW-1:0] div_rsp_quot_o,

    output logic lost_valid_o,
    output logic lost_client_o
);

  // Intake
  logic finished_valid;
  logic finished_ready;
  finished_t finished;
  logic finished_stale;
  logic upd_rd_valid;
  logic upd_rd_ready;
  logic [CohAddrW-1:0] upd_rd_addr;
  coh_entry_t rd_data;

  sx_disc_intake u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dump_valid_i  (dump_valid_i),
      .dump_i        (dump_i),
      .enabled_i     (enabled_i),
      .done_valid_o  (finished_valid),
      .done_ready_i  (finished_ready),
      .done_o        (finished),
      .done_stale_o  (finished_stale),
      .upd_rd_valid_i(upd_rd_valid),
      .upd_rd_ready_o(upd_rd_ready),
      .upd_rd_addr_i (upd_rd_addr),
      .rd_data_o     (rd_data),
      .lost_valid_o  (lost_valid_o),
      .lost_client_o (lost_client_o)
  );

  // Update stage
  logic upd_div_valid;
  logic upd_div_ready;
  div_req_t upd_div_req;
  logic upd_div_rsp_valid;

  sx_disc_update u_update (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enabled_i      (enabled_i),
      .done_valid_i   (finished_valid),
      .done_ready_o   (finished_ready),
      .done_i         (finished),
      .done_stale_i   (finished_stale),
      .rd_valid_o     (upd_rd_valid),
      .rd_ready_i     (upd_rd_ready),
      .rd_addr_o      (upd_rd_addr),
      .rd_data_i      (rd_data),
      .div_req_valid_o(upd_div_valid),
      .div_req_ready_i(upd_div_ready),
      .div_req_o      (upd_div_req),
      .div_rsp_valid_i(upd_div_rsp_valid),
      .div_rsp_quot_i (div_rsp_quot_o),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o)
  );

  // Divider turns: after a grant the other requester goes first
  logic div_ready;
  logic div_valid;
  logic div_rsp_valid;
  logic loop_turn_q;
  logic loop_owns_q;
  logic grant_loop;
  logic grant_update;
  div_req_t div_req;

  assign grant_loop      = div_req_valid_i && (!upd_div_valid || loop_turn_q);
  assign grant_update    = upd_div_valid && !grant_loop;
  assign div_valid       = grant_loop || grant_update;
  assign div_req         = grant_loop ? div_req_i : upd_div_req;
  assign div_req_ready_o = div_ready && grant_loop;
  assign upd_div_ready   = div_ready && grant_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_turn_q <= 1'b0;
      loop_owns_q <= 1'b0;
    end else if (div_valid && div_ready) begin
      loop_turn_q <= !grant_loop;
      loop_owns_q <= grant_loop;
    end
  end

  sx_div #(
      .NumW (DivNumW),
      .DenW (DivDenW),
      .QuotW(DivQuotW)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(div_valid),
      .req_ready_o(div_ready),
      .req_num_i  (div_req.num),
      .req_den_i  (div_req.den),
      .rsp_valid_o(div_rsp_valid),
      .rsp_quot_o (div_rsp_quot_o)
  );

  assign div_rsp_valid_o   = div_rsp_valid && loop_owns_q;
  assign upd_div_rsp_valid = div_rsp_valid && !loop_owns_q;

  `SX_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `SX_ASSERT_KNOWN(DivReadyKnown, div_req_ready_o)
  `SX_ASSERT_KNOWN(DivResponseKnown, div_rsp_valid_o)
  `SX_ASSERT_KNOWN(LostKnown, lost_valid_o)
  `SX_ASSERT(LoopRequestHeld, div_req_valid_i && !div_req_ready_o |=> div_req_valid_i)
  `SX_ASSERT(OneGrant, !(grant_loop && grant_update))
  `SX_ASSERT(LoopWaitsAtMostOneTurn,
             div_req_valid_i && !div_req_ready_o && div_ready |=> !upd_div_ready)

endmodule
