// Formats raw dump and event records and queues them per client. A dump and an
// event each wait in a slot until their client's FIFO takes them, oldest first
// and the event first when both came in one cycle. A record that meets a full
// slot, a full FIFO or a ring that does not accept records is dropped and
// counted, and the next record behind it in the same step carries the gap flag.

`include "sx_assert.svh"

module sx_port_rec
  import sx_pkg::*;
  import sx_port_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] chan_split_i,

    input logic          dump_valid_i,
    input dump_t         dump_i,
    input logic          evt_valid_i,
    input ingest_event_t evt_i,

    input logic [NumClients-1:0] accept_i,

    output logic [NumClients-1:0]              head_valid_o,
    output logic [NumClients-1:0][RecordW-1:0] head_data_o,
    input  logic [NumClients-1:0]              head_pop_i,

    input  logic [NumClients-1:0]               late_drop_i,
    output logic [NumClients-1:0]               drop_o,
    output logic [NumClients-1:0][RingPtrW-1:0] drops_o
);

  localparam int unsigned DropIncW = 3;

  // Record layouts
  function automatic logic [RecordW-1:0] dump_record(dump_t dump, logic [ChanW-1:0] chan_split);
    logic [RecordW-1:0] record;
    logic [  ChanW-1:0] chan;
    chan = dump.client ? dump.chan - chan_split : dump.chan;
    record = '0;
    record[RecTypeLsb+:4] = RecRawDump;
    record[RawInvalidBit] = dump.invalid;
    record[RawSaturatedBit] = dump.saturated;
    record[RawSpanBit] = dump.span;
    record[RawTapsLsb+:TapsW] = dump.taps_n;
    record[RawChanLsb+:ChanW] = chan;
    record[RawGenLsb+:GenW] = dump.gen;
    record[RawEpochLsb+:RawEpochW] = dump.epoch[RawEpochW-1:0];
    record[RecordW-1:RawCorrLsb] = dump.corr;
    return record;
  endfunction

  function automatic logic [RecordW-1:0] event_record(ingest_event_t event_in, logic gap);
    logic [RecordW-1:0] record;
    record = '0;
    record[RecTypeLsb+:4] = RecEvent;
    record[RecGapBit] = gap;
    record[EventKindLsb+:4] = event_in.kind;
    if (event_in.kind == EvtGap || event_in.kind == EvtBreak) begin
      record[EventCountLsb+:32] = event_in.count;
    end
    record[EventIndexLsb+:SampleCountW] = event_in.index;
    return record;
  endfunction

  // Slots
  logic dump_in;
  logic event_in;
  logic [NumClients-1:0] dump_pending_q, dump_pending_d;
  logic [RecordW-1:0] dump_record_q;
  logic dump_gap_q;
  logic [NumClients-1:0] event_pending_q, event_pending_d;
  ingest_event_t [NumClients-1:0] event_q;
  logic [NumClients-1:0] event_gap_q;
  logic [NumClients-1:0] dump_older_q, dump_older_d;
  logic [NumClients-1:0] load_gap_q, load_gap_d;
  logic [NumClients-1:0] push_gap_q, push_gap_d;

  // Leaving the slots
  logic [NumClients-1:0] leave_dump;
  logic [NumClients-1:0] leave_event;
  logic [NumClients-1:0] fifo_ready;
  logic [NumClients-1:0] fifo_write;
  logic [NumClients-1:0][RecordW-1:0] fifo_data;
  logic [NumClients-1:0] push_drop;

  // Arrivals
  logic dump_free;
  logic [NumClients-1:0] event_load;
  logic [NumClients-1:0] event_drop;
  logic [NumClients-1:0] dump_load;
  logic [NumClients-1:0] dump_drop;
  logic [NumClients-1:0] gap_for_event;
  logic [NumClients-1:0] gap_for_dump;

  assign dump_in  = dump_valid_i && dump_i.rec_raw;
  assign event_in = evt_valid_i && evt_i.kind != EvtNone;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      leave_dump[c]  = dump_pending_q[c] && (!event_pending_q[c] || dump_older_q[c]);
      leave_event[c] = event_pending_q[c] && !leave_dump[c];
      fifo_write[c]  = (leave_dump[c] || leave_event[c]) && accept_i[c] && fifo_ready[c];
      push_drop[c]   = (leave_dump[c] || leave_event[c]) && !fifo_write[c];
      if (leave_dump[c]) begin
        fifo_data[c] = dump_record_q;
        fifo_data[c][RecGapBit] = dump_gap_q || push_gap_q[c];
      end else begin
        fifo_data[c] = event_record(event_q[c], event_gap_q[c] || push_gap_q[c]);
      end
      push_gap_d[c] = push_drop[c] || (push_gap_q[c] && !fifo_write[c]);
    end
  end

  // One dump slot serves both clients. The engine sends dumps at least 32 cycles
  // apart, so the slot is free when a dump arrives, and a dump that finds it
  // taken is dropped and counted.
  assign dump_free = !(|dump_pending_q) || |(dump_pending_q & leave_dump);

  // Event before dump within a cycle, each taking the gap left by earlier drops
  always_comb begin
    load_gap_d = load_gap_q;
    event_load = '0;
    event_drop = '0;
    dump_load = '0;
    dump_drop = '0;
    gap_for_event = '0;
    gap_for_dump = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (event_in) begin
        if (!event_pending_q[c] || leave_event[c]) begin
          event_load[c] = 1'b1;
          gap_for_event[c] = load_gap_d[c];
          load_gap_d[c] = 1'b0;
        end else begin
          event_drop[c] = 1'b1;
          load_gap_d[c] = 1'b1;
        end
      end
      if (dump_in && dump_i.client == c[0]) begin
        if (dump_free) begin
          dump_load[c] = 1'b1;
          gap_for_dump[c] = load_gap_d[c];
          load_gap_d[c] = 1'b0;
        end else begin
          dump_drop[c]  = 1'b1;
          load_gap_d[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      dump_pending_d[c]  = dump_load[c] || (dump_pending_q[c] && !leave_dump[c]);
      event_pending_d[c] = event_load[c] || (event_pending_q[c] && !leave_event[c]);
      if (dump_load[c]) begin
        dump_older_d[c] = 1'b0;
      end else if (event_load[c] && dump_pending_q[c] && !leave_dump[c]) begin
        dump_older_d[c] = 1'b1;
      end else begin
        dump_older_d[c] = dump_older_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_pending_q <= '0;
      event_pending_q <= '0;
      dump_older_q <= '0;
      load_gap_q <= '0;
      push_gap_q <= '0;
      dump_gap_q <= 1'b0;
      event_gap_q <= '0;
    end else begin
      dump_pending_q <= dump_pending_d;
      event_pending_q <= event_pending_d;
      dump_older_q <= dump_older_d;
      load_gap_q <= load_gap_d;
      push_gap_q <= push_gap_d;
      if (|dump_load) begin
        dump_gap_q <= |(gap_for_dump & dump_load);
      end
      for (int c = 0; c < NumClients; c++) begin
        if (event_load[c]) begin
          event_gap_q[c] <= gap_for_event[c];
        end
      end
    end
  end

  // Slot payloads need no reset, their pending flags guard them
  always_ff @(posedge clk_i) begin
    if (|dump_load) begin
      dump_record_q <= dump_record(dump_i, chan_split_i);
    end
    for (int c = 0; c < NumClients; c++) begin
      if (event_load[c]) begin
        event_q[c] <= evt_i;
      end
    end
  end

  // Record FIFOs
  for (genvar c = 0; c < NumClients; c++) begin : g_fifo
    sx_fifo #(
        .Width(RecordW),
        .Depth(Depth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (fifo_write[c]),
        .in_ready_o (fifo_ready[c]),
        .in_data_i  (fifo_data[c]),
        .out_valid_o(head_valid_o[c]),
        .out_ready_i(head_pop_i[c]),
        .out_data_o (head_data_o[c]),
        .count_o    ()
    );
  end

  // Drop counters
  logic [NumClients-1:0][DropIncW-1:0] drop_inc_q, drop_inc_d;
  logic [NumClients-1:0][RingPtrW-1:0] drops_q;
  logic [NumClients-1:0][  RingPtrW:0] drops_sum;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      drop_inc_d[c] = DropIncW'(event_drop[c]) + DropIncW'(dump_drop[c]) +
          DropIncW'(push_drop[c]) + DropIncW'(late_drop_i[c]);
      drops_sum[c] = {1'b0, drops_q[c]} + (RingPtrW + 1)'(drop_inc_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_inc_q <= '0;
      drops_q <= '0;
    end else begin
      drop_inc_q <= drop_inc_d;
      for (int c = 0; c < NumClients; c++) begin
        drops_q[c] <= drops_sum[c][RingPtrW] ? '1 : drops_sum[c][RingPtrW-1:0];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      drop_o[c] = drop_inc_q[c] != '0;
    end
  end

  assign drops_o = drops_q;

  // Engine contract and invariants
  function automatic logic [NumTaps*$bits(corr_t)-1:0] unreported_taps(logic [TapsW-1:0] taps_n);
    logic [NumTaps*$bits(corr_t)-1:0] mask;
    mask = '0;
    for (int j = 0; j < NumTaps; j++) begin
      if (j < 4 - int'(taps_n) || j > 4 + int'(taps_n)) begin
        mask[j*$bits(corr_t)+:$bits(corr_t)] = '1;
      end
    end
    return mask;
  endfunction

  `SX_ASSERT(DumpTapsOutsideZero, dump_valid_i |-> (dump_i.corr[NumTaps-1:0] & unreported_taps(
                                  dump_i.taps_n)) == '0)
  `SX_ASSERT(PopOnlyWhenValid, (head_pop_i & ~head_valid_o) == '0)
  `SX_ASSERT(SlotsLeaveOneAtATime, (leave_dump & leave_event) == '0)
  `SX_ASSERT(DumpSlotOneClient, $countones(dump_pending_q) <= 1)
  `SX_ASSERT_KNOWN(EventKindKnown, evt_valid_i ? evt_i.kind : EvtNone)

endmodule
