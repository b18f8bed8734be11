// Record FIFO of one client in a one-read one-write register file, stored as
// eight 64-bit beats per record. A record taken in is written one beat per
// cycle from a holding register. The manager takes complete records from the
// head one by one, reads each taken record beat by beat as it sends the
// burst, and frees its slot after the last beat. A slot counts as used from
// the cycle the record is accepted until it is freed.

`include "sx_assert.svh"

module sx_port_fifo
  import sx_pkg::*;
#(
    parameter  int unsigned Depth = 16,
    localparam int unsigned BeatW = $clog2(RecordBeats),
    localparam int unsigned SlotW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               in_valid_i,
    input  logic               in_tick_i,
    output logic               in_ready_o,
    output logic               space_o,
    output logic [    SlotW:0] taken_o,
    input  logic [RecordW-1:0] in_data_i,

    output logic                head_valid_o,
    output logic                head_tick_o,
    input  logic                take_i,
    input  logic                rd_en_i,
    input  logic [   BeatW-1:0] rd_beat_i,
    output logic [AxiDataW-1:0] rd_data_o,
    input  logic                pop_i
);

  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);
  localparam logic [SlotW:0] FullCount = (SlotW + 1)'(Depth);

  `SX_ASSERT_STATIC(DepthPowerOfTwo, Depth >= 2 && (1 << SlotW) == Depth)

  // Holding register on the write side
  logic hold_valid_q;
  logic hold_tick_q;
  logic [RecordW-1:0] hold_q;
  logic [BeatW-1:0] hold_beat_q;
  logic [SlotW-1:0] wr_slot_q;
  logic [SlotW-1:0] take_slot_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [SlotW:0] taken_q;
  logic [SlotW:0] complete_q;
  logic [SlotW:0] engine_q;
  logic [SlotW:0] claimed_q;
  logic [Depth-1:0] tick_q;
  logic push;
  logic finish;
  logic take_engine;

  assign space_o = taken_q != FullCount;
  assign in_ready_o = (!hold_valid_q || hold_beat_q == LastBeat) && space_o;
  assign push = in_valid_i && in_ready_o;
  assign finish = hold_valid_q && hold_beat_q == LastBeat;
  assign take_engine = take_i && !tick_q[take_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_tick_q <= 1'b0;
      hold_beat_q <= '0;
      wr_slot_q <= '0;
      take_slot_q <= '0;
      rd_slot_q <= '0;
      taken_q <= '0;
      complete_q <= '0;
      engine_q <= '0;
      claimed_q <= '0;
      tick_q <= '0;
    end else begin
      if (push) begin
        hold_valid_q <= 1'b1;
        hold_tick_q  <= in_tick_i;
      end else if (finish) begin
        hold_valid_q <= 1'b0;
      end
      if (hold_valid_q) begin
        hold_beat_q <= hold_beat_q + 1'b1;
      end
      if (finish) begin
        wr_slot_q <= wr_slot_q + 1'b1;
        tick_q[wr_slot_q] <= hold_tick_q;
      end
      if (take_i) begin
        take_slot_q <= take_slot_q + 1'b1;
      end
      if (pop_i) begin
        rd_slot_q <= rd_slot_q + 1'b1;
      end
      taken_q <= taken_q + (SlotW + 1)'(push) - (SlotW + 1)'(pop_i);
      complete_q <= complete_q + (SlotW + 1)'(finish) - (SlotW + 1)'(take_i);
      engine_q <= engine_q + (SlotW + 1)'(finish && !hold_tick_q) - (SlotW + 1)'(take_engine);
      claimed_q <= claimed_q + (SlotW + 1)'(take_i) - (SlotW + 1)'(pop_i);
    end
  end

  // Record payload needs no reset, the valid flag guards it
  always_ff @(posedge clk_i) begin
    if (push) begin
      hold_q <= in_data_i;
    end
  end

  sx_ram_1r1w #(
      .Depth(Depth * RecordBeats),
      .Width(AxiDataW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i({rd_slot_q, rd_beat_i}),
      .rd_data_o(rd_data_o),
      .wr_en_i  (hold_valid_q),
      .wr_addr_i({wr_slot_q, hold_beat_q}),
      .wr_data_i(hold_q[hold_beat_q*AxiDataW+:AxiDataW])
  );

  // A tick record at the head counts as an engine record while one waits
  // behind it, so it never holds the client's engine records back.
  assign head_valid_o = complete_q != '0;
  assign head_tick_o = tick_q[take_slot_q] && engine_q == '0;
  assign taken_o = taken_q;

  `SX_ASSERT(TakeOnlyHead, take_i |-> head_valid_o)
  `SX_ASSERT(PopOnlyClaimed, pop_i |-> claimed_q != '0 || take_i)
  `SX_ASSERT(ReadOnlyClaimed, rd_en_i |-> claimed_q != '0)
  `SX_ASSERT(CountsWithinTaken, complete_q + claimed_q <= taken_q && taken_q <= FullCount)
  `SX_ASSERT(EngineWithinComplete, engine_q <= complete_q)
  `SX_ASSERT(NoReadOfWrittenSlot, rd_en_i && hold_valid_q |-> rd_slot_q != wr_slot_q)
  `SX_ASSERT_KNOWN(HeadKnown, {head_valid_o, head_tick_o})

endmodule
