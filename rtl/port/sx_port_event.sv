// Event queue of one client. Ingest events and ring overrun reports wait here
// in arrival order, both in one cycle when they come together, the ingest
// event first. Each entry counts the client's dumps that were queued ahead of
// it, so the intake moves events and dumps in arrival order. Only one ingest
// event waits at a time, so the ingest can never crowd out the reports.

`include "sx_assert.svh"

module sx_port_event
  import sx_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned AheadW  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          ingest_valid_i,
    input  ingest_event_t ingest_i,
    input  logic          ingest_gap_i,
    output logic          ingest_take_o,

    input  logic   overrun_valid_i,
    input  block_t overrun_block_i,
    input  logic   overrun_gap_i,
    output logic   overrun_take_o,

    input logic [AheadW-1:0] dumps_queued_i,
    input logic              dump_done_i,

    output logic                       head_valid_o,
    output logic          [AheadW-1:0] head_ahead_o,
    output ingest_event_t              head_o,
    output logic                       head_gap_o,
    input  logic                       leave_i
);

  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(Entries + 1);

  `SX_ASSERT_STATIC(EntriesPowerOfTwo, Entries == 2 ** PtrW)

  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic ingest_waiting_q;
  logic [Entries-1:0] from_ingest_q;
  logic [Entries-1:0] gap_q;
  logic [Entries-1:0][AheadW-1:0] ahead_q;
  ingest_event_t [Entries-1:0] entry_q;

  // Room
  logic [CountW:0] free;
  logic ingest_leaves;
  logic [PtrW-1:0] overrun_slot;
  ingest_event_t overrun_entry;

  assign head_valid_o = count_q != '0;
  assign ingest_leaves = leave_i && from_ingest_q[head_q];
  assign free = (CountW + 1)'(Entries) - (CountW + 1)'(count_q) + (CountW + 1)'(leave_i);

  assign ingest_take_o = ingest_valid_i && (!ingest_waiting_q || ingest_leaves) && free != '0;
  assign overrun_take_o = overrun_valid_i && free > (CountW + 1)'(ingest_take_o);
  assign overrun_slot = tail_q + PtrW'(ingest_take_o);

  always_comb begin
    overrun_entry = '0;
    overrun_entry.kind = EvtOverrun;
    overrun_entry.index = {overrun_block_i, (SampleCountW - BlockW)'(0)};
  end

  // Pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ingest_waiting_q <= 1'b0;
      from_ingest_q <= '0;
      gap_q <= '0;
      ahead_q <= '0;
    end else begin
      head_q  <= head_q + PtrW'(leave_i);
      tail_q  <= tail_q + PtrW'(ingest_take_o) + PtrW'(overrun_take_o);
      count_q <= count_q + CountW'(ingest_take_o) + CountW'(overrun_take_o) - CountW'(leave_i);
      if (ingest_take_o) begin
        ingest_waiting_q <= 1'b1;
      end else if (ingest_leaves) begin
        ingest_waiting_q <= 1'b0;
      end

      for (int e = 0; e < Entries; e++) begin
        if (dump_done_i && ahead_q[e] != '0) begin
          ahead_q[e] <= ahead_q[e] - 1'b1;
        end
      end
      if (ingest_take_o) begin
        from_ingest_q[tail_q] <= 1'b1;
        gap_q[tail_q] <= ingest_gap_i;
        ahead_q[tail_q] <= dumps_queued_i;
      end
      if (overrun_take_o) begin
        from_ingest_q[overrun_slot] <= 1'b0;
        gap_q[overrun_slot] <= overrun_gap_i;
        ahead_q[overrun_slot] <= dumps_queued_i;
      end
    end
  end

  // Payloads need no reset, the count guards them
  always_ff @(posedge clk_i) begin
    if (ingest_take_o) begin
      entry_q[tail_q] <= ingest_i;
    end
    if (overrun_take_o) begin
      entry_q[overrun_slot] <= overrun_entry;
    end
  end

  assign head_ahead_o = ahead_q[head_q];
  assign head_o = entry_q[head_q];
  assign head_gap_o = gap_q[head_q];

  // An overrun report never finds the queue full at the rates of the
  // interface page, and an overflow here means those rates were broken
  `SX_ASSERT(OverrunKept, overrun_valid_i |-> overrun_take_o)
  `SX_ASSERT(OverrunSpaced, overrun_valid_i |=> (!overrun_valid_i) [* OverrunSpacing - 1])
  `SX_ASSERT(CountBounded, count_q <= CountW'(Entries))
  `SX_ASSERT(LeaveOnlyWhenValid, leave_i |-> head_valid_o)
  `SX_ASSERT(OneIngestWaits, ingest_waiting_q |-> head_valid_o)
  `SX_ASSERT_KNOWN(OverrunValidKnown, overrun_valid_i)
  `SX_ASSERT_KNOWN(LeaveKnown, leave_i)

endmodule
