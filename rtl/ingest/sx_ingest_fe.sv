// Front-end side of the ingest. Every fe_clk_i cycle after the first sample is
// one sample period, and a period whose sample does not reach the FIFO is
// counted as missing. The count travels to the core with the next sample that
// gets in.

`include "sx_assert.svh"

module sx_ingest_fe
  import sx_pkg::*;
#(
    localparam int unsigned EntryW = 1 + GapCountW + 2 * RawSampleW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [RawSampleW-1:0] i_i,
    input  logic [RawSampleW-1:0] q_i,
    output logic                  accept_o,
    output logic                  fifo_valid_o,
    input  logic                  fifo_ready_i,
    output logic [    EntryW-1:0] fifo_data_o
);

  localparam logic [GapCountW-1:0] MissingMax = '1;

  logic accept_q;
  logic started_q;
  logic started_d;
  logic [GapCountW-1:0] missing_q;
  logic [GapCountW-1:0] missing_d;
  logic time_break_q;
  logic time_break_d;
  logic push;
  logic period_lost;
  fe_entry_t entry;

  assign push = accept_q && valid_i && fifo_ready_i;
  assign period_lost = started_q && !push;

  // Missing count
  always_comb begin
    started_d = started_q;
    missing_d = missing_q;
    time_break_d = time_break_q;

    if (push) begin
      started_d = 1'b1;
      missing_d = '0;
      time_break_d = 1'b0;
    end else if (period_lost) begin
      if (missing_q == MissingMax) begin
        time_break_d = 1'b1;
      end else begin
        missing_d = missing_q + 1'b1;
      end
    end
  end

  // The FIFO leaves reset full, so accept_q rises in the same cycle as its
  // ready and the first sample shown with accept_o high always gets in.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      started_q <= 1'b0;
      missing_q <= '0;
      time_break_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
      started_q <= started_d;
      missing_q <= missing_d;
      time_break_q <= time_break_d;
    end
  end

  // FIFO entry
  assign entry.time_break = time_break_q;
  assign entry.missing = missing_q;
  assign entry.sample.i = i_i;
  assign entry.sample.q = q_i;

  assign fifo_valid_o = accept_q && valid_i;
  assign fifo_data_o = entry;
  assign accept_o = accept_q;

  // Invariants
  `SX_ASSERT(FirstSampleTaken, accept_q && !started_q && valid_i |-> fifo_ready_i)
  `SX_ASSERT(NoCountBeforeStart, !started_q |-> missing_q == '0 && !time_break_q)
  `SX_ASSERT(BreakOnlySaturated, time_break_q |-> missing_q == MissingMax)
  `SX_ASSERT(LostPeriodCounted, period_lost && missing_q != MissingMax |=> missing_q == $past
                                (missing_q) + 1'b1)
  `SX_ASSERT(PushClearsCount, push |=> missing_q == '0 && !time_break_q)
  `SX_ASSERT_KNOWN(AcceptKnown, accept_o)
  `SX_ASSERT_KNOWN(FifoValidKnown, fifo_valid_o)

endmodule
