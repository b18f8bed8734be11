// Intake of the record paths. Raw dumps, ingest events and ring overrun
// reports are formatted here, tracking and search records come whole. Each
// client queues up to two dumps and eight events, so the engine's dumps are
// taken at visit pace whatever their record count, and one record per client
// and cycle moves into the client's FIFO in a fixed order. A record that meets
// a full FIFO, a ring that does not accept records, or a full dump or event
// queue is dropped and counted, and the next record carries the gap flag. Tick
// records come last and wait for room instead of being dropped.

`include "sx_assert.svh"

module sx_port_rec
  import sx_pkg::*;
  import sx_port_pkg::*;
#(
    parameter int unsigned Depth = RecordSlots
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] chan_split_i,

    input logic          dump_valid_i,
    input dump_t         dump_i,
    input logic          evt_valid_i,
    input ingest_event_t evt_i,
    input logic          ovr_valid_i,
    input block_t        ovr_block_i,

    input  logic    trk_valid_i,
    output logic    trk_ready_o,
    input  record_t trk_i,
    input  logic    srch_valid_i,
    output logic    srch_ready_o,
    input  record_t srch_i,
    input  logic    [NumClients-1:0] tick_valid_i,
    output logic    [NumClients-1:0] tick_ready_o,
    input  record_t [NumClients-1:0] tick_i,

    input logic [NumClients-1:0] accept_i,

    output logic [NumClients-1:0]               head_valid_o,
    output logic [NumClients-1:0]               head_tick_o,
    input  logic [NumClients-1:0]               head_take_i,
    input  logic [NumClients-1:0]               rd_en_i,
    input  logic [     BeatW-1:0]               rd_beat_i,
    output logic [NumClients-1:0][AxiDataW-1:0] rd_data_o,
    input  logic [NumClients-1:0]               head_pop_i,

    input  logic [NumClients-1:0]               late_drop_i,
    input  logic [NumClients-1:0]               lost_i,
    output logic [NumClients-1:0]               drop_o,
    output logic [NumClients-1:0][RingPtrW-1:0] drops_o
);

  localparam int unsigned DropIncW = 3;
  localparam int unsigned DumpEntries = 2;
  localparam int unsigned DumpCountW = $clog2(DumpEntries + 1);
  localparam logic [DumpCountW-1:0] DumpFull = DumpCountW'(DumpEntries);
  localparam int unsigned TakenW = $clog2(Depth) + 1;
  localparam logic [TakenW-1:0] TickRoom = TakenW'(Depth - TickReserve);

  `SX_ASSERT_STATIC(ReserveBelowDepth, TickReserve < Depth)

  // Record layouts. The reported taps are packed from the first slot, and a
  // pilot channel's data arm follows them, or goes to a second record at N = 4.
  function automatic logic [RecordW-1:0] dump_record(logic [RawHeaderW-1:0] header,
                                                     corr_t [NumCorr-1:0] corr,
                                                     logic [TapsW-1:0] taps_n, logic pilot);
    logic [RecordW-1:0] record;
    logic [RawSlots*CorrW-1:0] slots;
    record = '0;
    record[RawHeaderW-1:0] = header;

    slots = '0;
    case (taps_n)
      TapsW'(2): begin
        slots[0+:5*CorrW] = corr[6:2];
        if (pilot) begin
          slots[5*CorrW+:CorrW] = corr[DataArm];
        end
      end
      TapsW'(3): begin
        slots[0+:7*CorrW] = corr[7:1];
        if (pilot) begin
          slots[7*CorrW+:CorrW] = corr[DataArm];
        end
      end
      default: slots = corr[NumTaps-1:0];
    endcase
    record[RawSlotLsb+:RawSlots*CorrW] = slots;
    return record;
  endfunction

  function automatic logic [RecordW-1:0] dump_second_record(logic [RawHeaderW-1:0] header,
                                                            corr_t data_arm);
    logic [RecordW-1:0] record;
    record = '0;
    record[RawHeaderW-1:0] = header;
    record[RawPartBit] = 1'b1;
    record[RawSlotLsb+:CorrW] = data_arm;
    return record;
  endfunction

  function automatic logic [RecordW-1:0] event_record(ingest_event_t event_in);
    logic [RecordW-1:0] record;
    record = '0;
    record[RecTypeLsb+:4] = RecEvent;
    record[EventKindLsb+:4] = event_in.kind;
    if (event_in.kind == EvtGap || event_in.kind == EvtBreak) begin
      record[EventCountLsb+:32] = event_in.count;
    end
    record[EventIndexLsb+:SampleCountW] = event_in.index;
    return record;
  endfunction

  // Slots and dump queues
  logic dump_in;
  logic event_in;
  logic [NumClients-1:0][DumpCountW-1:0] dump_count_q;
  logic [NumClients-1:0] dump_head_q;
  logic [NumClients-1:0] dump_tail_q;
  logic [NumClients-1:0] dump_part_q;
  logic [NumClients-1:0][DumpEntries-1:0] dump_gap_q;
  logic [NumClients-1:0][DumpEntries-1:0] dump_two_q;
  logic [NumClients-1:0][DumpEntries-1:0][RecordW-1:0] dump_record_q;
  corr_t [NumClients-1:0][DumpEntries-1:0] dump_arm_q;
  logic [NumClients-1:0] event_waiting;
  logic [NumClients-1:0][DumpCountW-1:0] event_ahead;
  logic [NumClients-1:0] event_head_gap;
  ingest_event_t [NumClients-1:0] event_head;
  logic trk_pending_q;
  logic trk_gap_q;
  record_t trk_q;
  logic srch_pending_q;
  logic srch_gap_q;
  record_t srch_q;
  logic [NumClients-1:0][DumpCountW-1:0] dumps_queued;
  logic [NumClients-1:0] load_gap_q, load_gap_d;
  logic [NumClients-1:0] push_gap_q, push_gap_d;

  assign dump_in = dump_valid_i && dump_i.rec_raw;

  // Raw dump header, with the channel relative to its client
  logic [RawHeaderW-1:0] dump_header;

  always_comb begin
    dump_header = '0;
    dump_header[RecTypeLsb+:4] = RecRawDump;
    dump_header[RawInvalidBit] = dump_i.invalid;
    dump_header[RawSaturatedBit] = dump_i.saturated;
    dump_header[RawSpanBit] = dump_i.span;
    dump_header[RawTapsLsb+:TapsW] = dump_i.taps_n;
    dump_header[RawChanLsb+:ChanW] = dump_i.client ? dump_i.chan - chan_split_i : dump_i.chan;
    dump_header[RawGenLsb+:GenW] = dump_i.gen;
    dump_header[RawPilotBit] = dump_i.trk.pilot;
    dump_header[RawEpochLsb+:EpochW] = dump_i.epoch;
    dump_header[RawSkippedLsb+:RawSkippedW] = dump_i.skipped;
  end
  assign event_in = evt_valid_i && evt_i.kind != EvtNone;

  // One record leaves per client and cycle. Events and dumps leave in arrival
  // order, a dump's second record right after its first, and tracking and
  // search records follow them.
  logic [NumClients-1:0] dump_mine;
  logic [NumClients-1:0] dump_head_two;
  logic [NumClients-1:0] dump_head_last;
  logic [NumClients-1:0][RecordW-1:0] dump_head_record;
  corr_t [NumClients-1:0] dump_head_arm;
  logic [NumClients-1:0] dump_head_gap;
  logic [NumClients-1:0] leave_event;
  logic [NumClients-1:0] leave_dump;
  logic [NumClients-1:0] leave_trk;
  logic [NumClients-1:0] leave_srch;
  logic [NumClients-1:0] leave_tick;
  logic [NumClients-1:0] leave;
  logic [NumClients-1:0] hold_ready;
  logic [NumClients-1:0][TakenW-1:0] fifo_taken;
  logic [NumClients-1:0] gap_for_tick;
  logic [NumClients-1:0] fifo_ready;
  logic [NumClients-1:0] fifo_space;
  logic [NumClients-1:0] fifo_write;
  logic [NumClients-1:0][RecordW-1:0] fifo_data;
  logic [NumClients-1:0] push_drop;
  logic [NumClients-1:0] slot_gap;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      dump_mine[c] = dump_count_q[c] != '0;
      dump_head_two[c] = dump_two_q[c][dump_head_q[c]];
      dump_head_last[c] = !dump_head_two[c] || dump_part_q[c];
      dump_head_record[c] = dump_record_q[c][dump_head_q[c]];
      dump_head_arm[c] = dump_arm_q[c][dump_head_q[c]];
      dump_head_gap[c] = dump_gap_q[c][dump_head_q[c]] && !dump_part_q[c];
      leave_dump[c] = fifo_ready[c] && dump_mine[c] && (!event_waiting[c] || event_ahead[c] != '0);
      leave_event[c] = fifo_ready[c] && event_waiting[c] && !leave_dump[c];
      leave_trk[c] = fifo_ready[c] && !event_waiting[c] && !dump_mine[c] && trk_pending_q && trk_q.client == c[0];
      leave_srch[c] = fifo_ready[c] && !event_waiting[c] && !dump_mine[c] && !leave_trk[c] && srch_pending_q &&
          srch_q.client == c[0];
      // A tick record moves only when nothing else of the client waits and
      // the FIFO keeps TickReserve slots free, so at most one tick record is
      // ever ahead of the client's engine records in the FIFO.
      leave_tick[c] = tick_valid_i[c] && !event_waiting[c] &&
          !dump_mine[c] && !(trk_pending_q && trk_q.client == c[0]) &&
          !(srch_pending_q && srch_q.client == c[0]) &&
          (!accept_i[c] || (hold_ready[c] && fifo_taken[c] < TickRoom));
      leave[c] = leave_event[c] || leave_dump[c] || leave_trk[c] || leave_srch[c] || leave_tick[c];
      fifo_write[c] = leave[c] && accept_i[c] && fifo_space[c];
      push_drop[c] = leave[c] && !fifo_write[c];
      push_gap_d[c] = push_drop[c] || (push_gap_q[c] && !fifo_write[c]);

      if (leave_event[c]) begin
        fifo_data[c] = event_record(event_head[c]);
        slot_gap[c]  = event_head_gap[c];
      end else if (leave_dump[c]) begin
        fifo_data[c] = dump_part_q[c] ? dump_second_record(dump_head_record[c][RawHeaderW-1:0],
                                                           dump_head_arm[c]) : dump_head_record[c];
        slot_gap[c] = dump_head_gap[c];
      end else if (leave_trk[c]) begin
        fifo_data[c] = trk_q.data;
        slot_gap[c]  = trk_gap_q;
      end else if (leave_tick[c]) begin
        fifo_data[c] = tick_i[c].data;
        slot_gap[c]  = gap_for_tick[c];
      end else begin
        fifo_data[c] = srch_q.data;
        slot_gap[c]  = srch_gap_q;
      end
      fifo_data[c][RecGapBit] = slot_gap[c] || push_gap_q[c];
    end
  end

  // Inputs open one cycle after reset, so nothing is taken while in reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign trk_ready_o  = open_q && !trk_pending_q;
  assign srch_ready_o = open_q && !srch_pending_q;
  assign tick_ready_o = leave_tick;

  // Arrivals. A client's dumps come at least 10 cycles apart and any three of
  // them span at least 44, so two queue entries hold them while the FIFO takes
  // one record every eight cycles. A dump that finds the queue full is dropped.
  logic [NumClients-1:0] dump_done;
  logic [NumClients-1:0] dump_free;
  logic dump_pair;
  logic [NumClients-1:0] dump_load;
  logic trk_take;
  logic srch_take;
  logic [NumClients-1:0] event_take;
  logic [NumClients-1:0] event_drop;
  logic [NumClients-1:0] overrun_take;
  logic [NumClients-1:0] overrun_drop;
  logic [NumClients-1:0] dump_drop;
  logic [NumClients-1:0] gap_for_event;
  logic [NumClients-1:0] gap_for_overrun;
  logic gap_for_dump;
  logic gap_for_trk;
  logic gap_for_srch;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      dump_done[c] = leave_dump[c] && dump_head_last[c];
      dump_free[c] = dump_count_q[c] != DumpFull || dump_done[c];
      dump_load[c] = dump_in && dump_i.client == c[0] && dump_free[c];
    end
  end

  assign dump_pair = dump_i.trk.pilot && dump_i.taps_n == TapsW'(MaxTaps);
  assign trk_take  = trk_valid_i && trk_ready_o;
  assign srch_take = srch_valid_i && srch_ready_o;

  // A drop hands its gap to the next record of the client that arrives. Of
  // the records that arrive together, the ingest event comes first, then the
  // overrun report, then the dump.
  always_comb begin
    load_gap_d = load_gap_q;
    event_drop = '0;
    overrun_drop = '0;
    dump_drop = '0;
    gap_for_event = '0;
    gap_for_overrun = '0;
    gap_for_dump = 1'b0;
    gap_for_trk = 1'b0;
    gap_for_srch = 1'b0;
    gap_for_tick = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (leave_tick[c]) begin
        gap_for_tick[c] = load_gap_d[c];
        load_gap_d[c]   = 1'b0;
      end
      if (event_in) begin
        if (event_take[c]) begin
          gap_for_event[c] = load_gap_d[c];
          load_gap_d[c] = 1'b0;
        end else begin
          event_drop[c] = 1'b1;
          load_gap_d[c] = 1'b1;
        end
      end
      if (ovr_valid_i) begin
        if (overrun_take[c]) begin
          gap_for_overrun[c] = load_gap_d[c];
          load_gap_d[c] = 1'b0;
        end else begin
          overrun_drop[c] = 1'b1;
          load_gap_d[c]   = 1'b1;
        end
      end
      if (dump_in && dump_i.client == c[0]) begin
        if (dump_free[c]) begin
          gap_for_dump  = load_gap_d[c];
          load_gap_d[c] = 1'b0;
        end else begin
          dump_drop[c]  = 1'b1;
          load_gap_d[c] = 1'b1;
        end
      end
      if (trk_take && trk_i.client == c[0]) begin
        gap_for_trk   = load_gap_d[c];
        load_gap_d[c] = 1'b0;
      end
      if (srch_take && srch_i.client == c[0]) begin
        gap_for_srch  = load_gap_d[c];
        load_gap_d[c] = 1'b0;
      end
    end
  end

  // Event queues. A dump that arrives with an event counts as younger, so
  // the event leaves first.
  for (genvar c = 0; c < NumClients; c++) begin : g_event
    assign dumps_queued[c] = dump_count_q[c] - DumpCountW'(dump_done[c]);

    sx_port_event #(
        .Entries(EventEntries),
        .AheadW (DumpCountW)
    ) u_event (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ingest_valid_i (event_in),
        .ingest_i       (evt_i),
        .ingest_gap_i   (gap_for_event[c]),
        .ingest_take_o  (event_take[c]),
        .overrun_valid_i(ovr_valid_i),
        .overrun_block_i(ovr_block_i),
        .overrun_gap_i  (gap_for_overrun[c]),
        .overrun_take_o (overrun_take[c]),
        .dumps_queued_i (dumps_queued[c]),
        .dump_done_i    (dump_done[c]),
        .head_valid_o   (event_waiting[c]),
        .head_ahead_o   (event_ahead[c]),
        .head_o         (event_head[c]),
        .head_gap_o     (event_head_gap[c]),
        .leave_i        (leave_event[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_count_q <= '0;
      dump_head_q <= '0;
      dump_tail_q <= '0;
      dump_part_q <= '0;
      dump_gap_q <= '0;
      dump_two_q <= '0;
      trk_pending_q <= 1'b0;
      trk_gap_q <= 1'b0;
      srch_pending_q <= 1'b0;
      srch_gap_q <= 1'b0;
      load_gap_q <= '0;
      push_gap_q <= '0;
    end else begin
      load_gap_q <= load_gap_d;
      push_gap_q <= push_gap_d;

      for (int c = 0; c < NumClients; c++) begin
        dump_count_q[c] <= dump_count_q[c] + DumpCountW'(dump_load[c]) - DumpCountW'(dump_done[c]);
        if (dump_load[c]) begin
          dump_tail_q[c] <= !dump_tail_q[c];
          dump_gap_q[c][dump_tail_q[c]] <= gap_for_dump;
          dump_two_q[c][dump_tail_q[c]] <= dump_pair;
        end
        if (dump_done[c]) begin
          dump_head_q[c] <= !dump_head_q[c];
          dump_part_q[c] <= 1'b0;
        end else if (leave_dump[c]) begin
          dump_part_q[c] <= 1'b1;
        end
      end

      if (trk_take) begin
        trk_pending_q <= 1'b1;
        trk_gap_q <= gap_for_trk;
      end else if (|leave_trk) begin
        trk_pending_q <= 1'b0;
      end

      if (srch_take) begin
        srch_pending_q <= 1'b1;
        srch_gap_q <= gap_for_srch;
      end else if (|leave_srch) begin
        srch_pending_q <= 1'b0;
      end
    end
  end

  // Slot payloads need no reset, their pending flags guard them
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClients; c++) begin
      if (dump_load[c]) begin
        dump_record_q[c][dump_tail_q[c]] <= dump_record(
            dump_header, dump_i.corr, dump_i.taps_n, dump_i.trk.pilot
        );
        dump_arm_q[c][dump_tail_q[c]] <= dump_i.corr[DataArm];
      end
    end
    if (trk_take) begin
      trk_q <= trk_i;
    end
    if (srch_take) begin
      srch_q <= srch_i;
    end
  end


  // Record FIFOs. A record waits for the holding register of its client's
  // FIFO, and is dropped only when the FIFO has no free slot.
  for (genvar c = 0; c < NumClients; c++) begin : g_fifo
    sx_port_fifo #(
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (fifo_write[c]),
        .in_tick_i   (leave_tick[c]),
        .in_ready_o  (hold_ready[c]),
        .space_o     (fifo_space[c]),
        .taken_o     (fifo_taken[c]),
        .in_data_i   (fifo_data[c]),
        .head_valid_o(head_valid_o[c]),
        .head_tick_o (head_tick_o[c]),
        .take_i      (head_take_i[c]),
        .rd_en_i     (rd_en_i[c]),
        .rd_beat_i   (rd_beat_i),
        .rd_data_o   (rd_data_o[c]),
        .pop_i       (head_pop_i[c])
    );

    assign fifo_ready[c] = hold_ready[c] || !fifo_space[c] || !accept_i[c];
  end

  // Drop counters
  logic [NumClients-1:0][DropIncW-1:0] drop_inc_q, drop_inc_d;
  logic [NumClients-1:0][RingPtrW-1:0] drops_q;
  logic [NumClients-1:0][  RingPtrW:0] drops_sum;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      drop_inc_d[c] = DropIncW'(event_drop[c]) + DropIncW'(overrun_drop[c]) + DropIncW'(dump_drop[c]) +
          DropIncW'(dump_drop[c] && dump_pair) +
          DropIncW'(push_drop[c]) + DropIncW'(late_drop_i[c]) + DropIncW'(lost_i[c]);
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
  `SX_ASSERT(TakeOnlyWhenValid, (head_take_i & ~head_valid_o) == '0)
  `SX_ASSERT(OneSlotLeavesPerClient,
             (leave_event & leave_dump) == '0 && (leave_trk & leave_srch) == '0)
  for (genvar c = 0; c < NumClients; c++) begin : g_dump_check
    `SX_ASSERT(DumpQueueBounded, dump_count_q[c] <= DumpFull)
    `SX_ASSERT(EventAfterQueuedDumps, event_ahead[c] <= dump_count_q[c])
    `SX_ASSERT(PartOnlyOfPair, dump_part_q[c] |-> dump_mine[c] && dump_head_two[c])
    `SX_ASSERT(PairStaysTogether, dump_part_q[c] && fifo_ready[c] |-> leave_dump[c])
    `SX_ASSERT(
        DumpQueueOrder,
        dump_mine[c] |-> dump_head_q[c] == (dump_tail_q[c] ^ (dump_count_q[c] == DumpCountW'(1))))
  end
  `SX_ASSERT(TrackingHeld, trk_valid_i && !trk_ready_o |=> trk_valid_i && $stable(trk_i))
  `SX_ASSERT(SearchHeld, srch_valid_i && !srch_ready_o |=> srch_valid_i && $stable(srch_i))
  `SX_ASSERT(TrackingGapClear, trk_valid_i |-> !trk_i.data[RecGapBit])
  `SX_ASSERT(SearchGapClear, srch_valid_i |-> !srch_i.data[RecGapBit])
  for (genvar c = 0; c < NumClients; c++) begin : g_tick_check
    `SX_ASSERT(TickHeld,
               tick_valid_i[c] && !tick_ready_o[c] |=> tick_valid_i[c] && $stable(tick_i[c]))
  end
  `SX_ASSERT(TickNeverDroppedForSpace, |(leave_tick & accept_i & ~fifo_write) == 1'b0)
  `SX_ASSERT_KNOWN(EventKindKnown, evt_valid_i ? evt_i.kind : EvtNone)
  `SX_ASSERT_KNOWN(DumpKnown, dump_valid_i ? dump_i : '0)
  `SX_ASSERT(DumpTapsInRange,
             dump_valid_i |-> dump_i.taps_n >= TapsW'(MinTaps) && dump_i.taps_n <= TapsW'(MaxTaps))

endmodule
