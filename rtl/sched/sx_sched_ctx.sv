// Channel context stores. Every register word has its own bank, so a command
// writes one word without a mask and a visit reads all banks in one cycle,
// with the command numbers kept in flops beside them. Visit reads win the
// banks and engine writebacks win the NCO port. After reset the banks are
// swept to zero before the command port gets them.

`include "sx_assert.svh"

module sx_sched_ctx
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    output logic  ready_o,
    // visit context read
    input  logic  visit_read_i,
    input  chan_t visit_chan_i,
    output logic  visit_fire_o,
    // command access to one word, or a read of every bank
    input  logic  cmd_req_i,
    input  logic  cmd_we_i,
    input  chan_t cmd_chan_i,
    input  bank_e cmd_bank_i,
    input  reg_t  cmd_wdata_i,
    output logic  cmd_gnt_o,
    // read data, valid the cycle after a visit read or command read
    output cfg_t  cfg_o,
    output ctl_t  ctl_o,
    output nco_t  nco_o,
    // engine writeback
    input  logic  nco_wr_valid_i,
    input  chan_t nco_wr_chan_i,
    input  nco_t  nco_wr_data_i
);

  logic clearing_q;
  logic clearing_d;
  chan_t clear_chan_q;
  chan_t clear_chan_d;

  logic bank_req;
  logic bank_we_any;
  logic bank_read;
  logic [NumChannels-1:0][CmdNumW-1:0] carr_number_q;
  logic [NumChannels-1:0][CmdNumW-1:0] slew_number_q;
  logic [CmdNumW-1:0] carr_number_rd_q;
  logic [CmdNumW-1:0] slew_number_rd_q;
  chan_t bank_addr;
  bank_data_t cmd_bank_data;
  logic [NumBanks-1:0] bank_we;
  bank_data_t [NumBanks-1:0] bank_wdata;
  bank_data_t [NumBanks-1:0] bank_rdata;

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

  // Bank port arbitration
  // The command side is held off for the whole cycle of a visit read request,
  // even when the NCO writeback delays that read, so the grant depends on
  // registered signals only.
  assign visit_fire_o = visit_read_i && !nco_wr_valid_i;
  assign cmd_gnt_o = cmd_req_i && !visit_read_i && !clearing_q;

  assign bank_req = visit_fire_o || cmd_gnt_o || clearing_q;
  assign bank_we_any = clearing_q || (cmd_gnt_o && cmd_we_i);
  assign bank_read = bank_req && !bank_we_any;
  assign cmd_bank_data = bank_pack(cmd_bank_i, cmd_wdata_i);

  always_comb begin
    bank_addr = cmd_chan_i;
    if (clearing_q) begin
      bank_addr = clear_chan_q;
    end else if (visit_fire_o) begin
      bank_addr = visit_chan_i;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    localparam int unsigned Width = bank_width(bank_e'(b));

    logic [Width-1:0] rdata;

    assign bank_we[b] = clearing_q || (cmd_gnt_o && cmd_we_i && cmd_bank_i == bank_e'(b));
    assign bank_wdata[b] = clearing_q ? '0 : cmd_bank_data;

    // A command write enables only its own bank, so the others keep the data
    // of their last read.
    sx_ram_1p #(
        .Depth(NumChannels),
        .Width(Width)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req && (bank_we[b] || !bank_we_any)),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata[b][Width-1:0]),
        .rdata_o(rdata)
    );

    assign bank_rdata[b] = BankMaxW'(rdata);
  end

  // Command numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carr_number_q    <= '0;
      slew_number_q    <= '0;
      carr_number_rd_q <= '0;
      slew_number_rd_q <= '0;
    end else begin
      if (bank_we[BankFreqHi] && !clearing_q) begin
        carr_number_q[bank_addr] <= carr_number_q[bank_addr] + 1'b1;
      end
      if (bank_we[BankSlew] && !clearing_q) begin
        slew_number_q[bank_addr] <= slew_number_q[bank_addr] + 1'b1;
      end
      if (bank_read) begin
        carr_number_rd_q <= carr_number_q[bank_addr];
        slew_number_rd_q <= slew_number_q[bank_addr];
      end
    end
  end

  // Context assembly
  always_comb begin
    cfg_o = '0;
    cfg_o.boc = bank_rdata[BankMode][0];
    cfg_o.pilot = bank_rdata[BankMode][1];
    cfg_o.decim = bank_rdata[BankMode][2];
    {cfg_o.prim_len_m1, cfg_o.prim_base} = bank_rdata[BankPrim][CodeAddrW+ChipW-1:0];
    cfg_o.data_base = bank_rdata[BankData][CodeAddrW-1:0];
    {cfg_o.sec_len_m1, cfg_o.sec_base} = bank_rdata[BankSec][CodeAddrW+SecW-1:0];
    cfg_o.dump_len_m1 = bank_rdata[BankDump][ChipW-1:0];
    {cfg_o.init_sec, cfg_o.init_chip} = bank_rdata[BankInitCode][ChipW+SecW-1:0];
    cfg_o.init_frac = bank_rdata[BankInitFrac][CodeFracW-1:0];
    cfg_o.init_carr = bank_rdata[BankInitCarr][CarrPhaseW-1:0];
    cfg_o.start_block = bank_rdata[BankStart][BlockW-1:0];
    cfg_o.taps_n = bank_rdata[BankTrack][2:0];
    cfg_o.coh_k = bank_rdata[BankTrack][7:3];
    cfg_o.rec_raw = bank_rdata[BankTrack][8];
    cfg_o.coh_offset = bank_rdata[BankTrack][13:9];
    cfg_o.loop = '0;
    cfg_o.loop_bw = '0;

    ctl_o = '0;
    ctl_o.carr_freq[31:0] = bank_rdata[BankFreqLo][31:0];
    ctl_o.carr_freq[47:32] = bank_rdata[BankFreqHi][15:0];
    ctl_o.carr_cmd = carr_number_rd_q;
    ctl_o.carr_rate = bank_rdata[BankRate][CarrRateW-1:0];
    ctl_o.code_rate = CodeRateW'(bank_rdata[BankCodeRate][26:0]);
    ctl_o.slew = bank_rdata[BankSlew][SlewW-1:0];
    ctl_o.slew_cmd = slew_number_rd_q;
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

  `SX_ASSERT(CmdWaitsForSweep, clearing_q |-> !cmd_gnt_o)
  `SX_ASSERT(NoVisitDuringSweep, clearing_q |-> !visit_read_i)
  `SX_ASSERT(CmdBankKnown, cmd_gnt_o && cmd_we_i |-> cmd_bank_i != BankNone)
  `SX_ASSERT(VisitReadFires, visit_read_i && !nco_wr_valid_i |-> visit_fire_o)
  `SX_ASSERT_KNOWN(ReadyKnown, ready_o)
  `SX_ASSERT_KNOWN(GrantKnown, cmd_gnt_o)

endmodule
