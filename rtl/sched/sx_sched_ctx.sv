// Channel context stores. Configuration and control are eight 64-bit words per
// channel, one register file each, so a visit reads a whole context at once
// and a command writes one word after reading and merging it. The carrier and
// slew pending bits sit in flops beside them and a visit read clears them.
// After reset every word is swept to zero before the command port gets them.

`include "sx_assert.svh"

module sx_sched_ctx
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       ready_o,
    // visit context read
    input  logic       visit_read_i,
    input  chan_t      visit_chan_i,
    output logic       visit_fire_o,
    // command read of a whole context
    input  logic       cmd_read_i,
    input  chan_t      cmd_read_chan_i,
    output logic       cmd_read_gnt_o,
    // command write of one word, with the pending bits it sets
    input  logic       cmd_write_i,
    input  chan_t      cmd_write_chan_i,
    input  ctx_index_t cmd_write_index_i,
    input  ctx_word_t  cmd_write_data_i,
    input  logic       cmd_write_carr_i,
    input  logic       cmd_write_slew_i,
    output logic       cmd_write_done_o,
    // an accepted enable sets both pending bits
    input  logic       enable_set_i,
    input  chan_t      enable_chan_i,
    // read data, valid the cycle after a visit read or command read
    output ctx_words_t words_o,
    output cfg_t       cfg_o,
    output ctl_t       ctl_o,
    output nco_t       nco_o,
    // engine writeback
    input  logic       nco_wr_valid_i,
    input  chan_t      nco_wr_chan_i,
    input  nco_t       nco_wr_data_i
);

  logic clearing_q;
  logic clearing_d;
  chan_t clear_chan_q;
  chan_t clear_chan_d;

  logic read_en;
  chan_t read_chan;
  logic write_en;
  chan_t write_chan;
  logic [NumCtxWords-1:0] word_we;
  ctx_word_t write_data;
  logic [NumChannels-1:0] carr_pending_q;
  logic [NumChannels-1:0] slew_pending_q;
  logic carr_pending_rd_q;
  logic slew_pending_rd_q;

  // Sweep after reset
  always_comb begin
    clearing_d   = clearing_q;
    clear_chan_d = clear_chan_q;
    if (clearing_q) begin
      clear_chan_d = clear_chan_q + 1'b1;
      if (clear_chan_q == chan_t'(NumChannels - 1)) begin
        clearing_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      clear_chan_q <= '0;
    end else begin
      clearing_q   <= clearing_d;
      clear_chan_q <= clear_chan_d;
    end
  end

  assign ready_o = !clearing_q;

  // Read port
  // The command side is held off for the whole cycle of a visit read request,
  // even when the NCO writeback delays that read, so the grant depends on
  // registered signals only.
  assign visit_fire_o = visit_read_i && !nco_wr_valid_i;
  assign cmd_read_gnt_o = cmd_read_i && !visit_read_i && !clearing_q;
  assign read_en = visit_fire_o || cmd_read_gnt_o;
  assign read_chan = visit_fire_o ? visit_chan_i : cmd_read_chan_i;

  // Write port
  // A register file read and write of one address in one cycle is undefined,
  // so a command write waits while a visit asks for the same channel.
  assign cmd_write_done_o = cmd_write_i && !clearing_q &&
      !(visit_read_i && visit_chan_i == cmd_write_chan_i);
  assign write_en = clearing_q || cmd_write_done_o;
  assign write_chan = clearing_q ? clear_chan_q : cmd_write_chan_i;
  assign write_data = clearing_q ? '0 : cmd_write_data_i;

  for (genvar w = 0; w < NumCtxWords; w++) begin : gen_word
    assign word_we[w] = clearing_q || (cmd_write_done_o && cmd_write_index_i == ctx_index_t'(w));

    sx_ram_1r1w #(
        .Depth(NumChannels),
        .Width(CtxWordW)
    ) u_word (
        .clk_i    (clk_i),
        .rd_en_i  (read_en),
        .rd_addr_i(read_chan),
        .rd_data_o(words_o[w]),
        .wr_en_i  (word_we[w]),
        .wr_addr_i(write_chan),
        .wr_data_i(write_data)
    );
  end

  // Pending bits, set wins over the clear of a visit read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carr_pending_q    <= '0;
      slew_pending_q    <= '0;
      carr_pending_rd_q <= 1'b0;
      slew_pending_rd_q <= 1'b0;
    end else begin
      if (visit_fire_o) begin
        carr_pending_rd_q <= carr_pending_q[visit_chan_i];
        slew_pending_rd_q <= slew_pending_q[visit_chan_i];
        carr_pending_q[visit_chan_i] <= 1'b0;
        slew_pending_q[visit_chan_i] <= 1'b0;
      end
      if (cmd_write_done_o && cmd_write_carr_i) begin
        carr_pending_q[cmd_write_chan_i] <= 1'b1;
      end
      if (cmd_write_done_o && cmd_write_slew_i) begin
        slew_pending_q[cmd_write_chan_i] <= 1'b1;
      end
      if (enable_set_i) begin
        carr_pending_q[enable_chan_i] <= 1'b1;
        slew_pending_q[enable_chan_i] <= 1'b1;
      end
    end
  end

  // Context assembly
  always_comb begin
    cfg_o = unpack_cfg(words_o[NumCfgWords-1:0]);
    ctl_o = unpack_ctl(words_o[NumCtxWords-1:NumCfgWords]);
    ctl_o.carr_pending = carr_pending_rd_q;
    ctl_o.slew_pending = slew_pending_rd_q;
  end

  // NCO state
  sx_ram_1p #(
      .Depth(NumChannels),
      .Width($bits(nco_t))
  ) u_nco (
      .clk_i  (clk_i),
      .req_i  (nco_wr_valid_i || visit_fire_o),
      .we_i   (nco_wr_valid_i),
      .addr_i (nco_wr_valid_i ? nco_wr_chan_i : visit_chan_i),
      .wdata_i(nco_wr_data_i),
      .rdata_o(nco_o)
  );

  `SX_ASSERT(CmdWaitsForSweep, clearing_q |-> !cmd_read_gnt_o && !cmd_write_done_o)
  `SX_ASSERT(NoVisitDuringSweep, clearing_q |-> !visit_read_i)
  `SX_ASSERT(NoReadWriteCollision, read_en && write_en |-> read_chan != write_chan)
  `SX_ASSERT(VisitReadFires, visit_read_i && !nco_wr_valid_i |-> visit_fire_o)
  `SX_ASSERT(WriteHeldBriefly,
             cmd_write_i && !cmd_write_done_o && !clearing_q |=> ##[0:1] cmd_write_done_o)
  `SX_ASSERT(EnableNotDuringVisitRead,
             enable_set_i && visit_fire_o |-> enable_chan_i != visit_chan_i)
  `SX_ASSERT_KNOWN(ReadyKnown, ready_o)
  `SX_ASSERT_KNOWN(GrantKnown, cmd_read_gnt_o)
  `SX_ASSERT_KNOWN(WriteDoneKnown, cmd_write_done_o)

endmodule
