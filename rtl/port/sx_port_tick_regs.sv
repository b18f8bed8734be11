// Measurement tick registers of one client port

`include "sx_assert.svh"

module sx_port_tick_regs
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  write_i,
    input logic [ClientRegW-1:0] offset_i,
    input logic [ LiteDataW-1:0] wdata_i,

    output logic                 error_o,
    output logic [LiteDataW-1:0] rdata_o,

    output tick_cfg_t tick_cfg_o
);

  logic enable_q;
  logic [SampleCountW-1:0] start_q;
  logic [LiteDataW-1:0] period_q;

  // Write checks
  logic aligned;
  logic period_ok;
  logic enable_ok;

  assign aligned   = wdata_i[TickAlignW-1:0] == '0;
  assign period_ok = aligned && wdata_i >= MinTickPeriod;
  assign enable_ok = !wdata_i[0] || period_q >= MinTickPeriod;

  always_comb begin
    error_o = 1'b0;
    case (offset_i)
      RegTickStartLo: error_o = enable_q || !aligned;
      RegTickStartHi: error_o = enable_q;
      RegTickPeriod: error_o = enable_q || !period_ok;
      RegTickCtrl: error_o = !enable_ok;
      default: error_o = 1'b1;
    endcase
  end

  always_comb begin
    case (offset_i)
      RegTickStartLo: rdata_o = start_q[LiteDataW-1:0];
      RegTickStartHi: rdata_o = LiteDataW'(start_q[SampleCountW-1:LiteDataW]);
      RegTickPeriod: rdata_o = period_q;
      RegTickCtrl: rdata_o = LiteDataW'(enable_q);
      default: rdata_o = '0;
    endcase
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      start_q  <= '0;
      period_q <= '0;
    end else if (write_i) begin
      case (offset_i)
        RegTickStartLo: start_q[LiteDataW-1:0] <= wdata_i;
        RegTickStartHi: start_q[SampleCountW-1:LiteDataW] <= wdata_i[TickStartHiW-1:0];
        RegTickPeriod: period_q <= wdata_i;
        RegTickCtrl: enable_q <= wdata_i[0];
        default: ;
      endcase
    end
  end

  assign tick_cfg_o.enable = enable_q;
  assign tick_cfg_o.start  = start_q;
  assign tick_cfg_o.period = period_q;

  `SX_ASSERT(WriteOnlyChecked, write_i |-> !error_o)
  `SX_ASSERT(StartAligned, start_q[TickAlignW-1:0] == '0)
  `SX_ASSERT(EnabledPeriodValid,
             enable_q |-> period_q >= MinTickPeriod && period_q[TickAlignW-1:0] == '0)
  `SX_ASSERT(FixedWhileEnabled, enable_q |=> $stable(start_q) && $stable(period_q))

endmodule
