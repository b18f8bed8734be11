// Tick record builder. Each client has its own builder context, which takes
// the client's completed tick batch, walks its channel mask in ascending order
// 32 channels at a time, reads each channel's entry from the scheduler's tick
// latch store and offers one type-1 record at a time to the record intake. The
// two contexts share the store's read port by round robin, so a client whose
// records leave slowly never holds up the other client's tick.

`include "sx_assert.svh"

module sx_port_tick
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] chan_split_i,

    input  logic        [NumClients-1:0]                  tick_batch_valid_i,
    input  tick_batch_t [NumClients-1:0]                  tick_batch_i,
    input  logic        [NumClients-1:0][NumChannels-1:0] tick_batch_mask_i,
    output logic        [NumClients-1:0]                  tick_batch_done_o,

    output logic        tick_rd_en_o,
    output chan_t       tick_rd_chan_o,
    input  tick_entry_t tick_rd_data_i,

    output logic    [NumClients-1:0] rec_valid_o,
    input  logic    [NumClients-1:0] rec_ready_i,
    output record_t [NumClients-1:0] rec_o
);

  localparam int unsigned ChunkW = 32;
  localparam int unsigned Chunks = NumChannels / ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned BitIdxW = $clog2(ChunkW);
  localparam logic [ChunkIdxW-1:0] LastChunk = ChunkIdxW'(Chunks - 1);

  `SX_ASSERT_STATIC(WholeChunks, Chunks * ChunkW == NumChannels && (1 << ChunkIdxW) == Chunks)
  `SX_ASSERT_STATIC(TwoClients, NumClients == 2)

  function automatic logic [RecordW-1:0] tick_record(tick_entry_t entry, tick_batch_t batch,
                                                     logic [ChanW-1:0] chan);
    logic [RecordW-1:0] record;
    record = '0;
    record[RecTypeLsb+:4] = RecTick;
    record[TickInvalidBit] = entry.invalid;
    record[TickChanLsb+:ChanW] = chan;
    record[TickGenLsb+:GenW] = entry.gen;
    record[TickNumberLsb+:32] = batch.number;
    record[TickIndexLsb+:SampleCountW] = batch.index;
    record[TickChipLsb+:ChipW] = entry.code_chip;
    record[TickFracLsb+:CodeFracW] = entry.code_frac;
    record[TickSecLsb+:SecW] = entry.sec_index;
    record[TickEpochLsb+:EpochW] = entry.epoch;
    record[TickCarrPhaseLsb+:CarrPhaseW] = entry.carr_phase;
    record[TickCarrFreqLsb+:CarrFreqW] = entry.carr_freq;
    return record;
  endfunction

  // Store read port, shared by round robin
  logic [NumClients-1:0] want_read;
  logic [NumClients-1:0] read;
  logic read_turn_q;
  logic read_client;
  chan_t [NumClients-1:0] next_chan;

  assign read_client = want_read[read_turn_q] ? read_turn_q : !read_turn_q;

  always_comb begin
    read = '0;
    read[read_client] = want_read[read_client];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
    end else if (read != '0) begin
      read_turn_q <= !read_client;
    end
  end

  assign tick_rd_en_o   = read != '0;
  assign tick_rd_chan_o = next_chan[read_client];

  // One context per client
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    logic active_q;
    tick_batch_t batch_q;
    logic [NumChannels-1:0] remaining_q;
    logic [ChunkIdxW-1:0] chunk_q;
    logic scanned_q;
    logic next_valid_q;
    chan_t next_chan_q;
    logic read_q;
    chan_t read_chan_q;
    logic rec_valid_q;
    logic [RecordW-1:0] rec_q;
    logic start;
    logic scan;
    logic finish;
    logic [ChunkW-1:0] chunk_bits;
    logic chunk_found;
    logic [BitIdxW-1:0] chunk_first;
    logic [ChanW-1:0] relative_chan;

    assign start = !active_q && tick_batch_valid_i[c];
    assign scan = active_q && !next_valid_q && !scanned_q;
    assign want_read[c] = next_valid_q && !read_q && !rec_valid_q;
    assign finish = active_q && scanned_q && !next_valid_q && !read_q && !rec_valid_q;

    // Lowest channel left in the current chunk
    assign chunk_bits = remaining_q[chunk_q*ChunkW+:ChunkW];
    assign chunk_found = chunk_bits != '0;

    always_comb begin
      chunk_first = '0;
      for (int b = ChunkW - 1; b >= 0; b--) begin
        if (chunk_bits[b]) begin
          chunk_first = BitIdxW'(b);
        end
      end
    end

    if (c == 0) begin : g_first
      assign relative_chan = read_chan_q;
    end else begin : g_other
      assign relative_chan = read_chan_q - chan_split_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
        batch_q <= '0;
        remaining_q <= '0;
        chunk_q <= '0;
        scanned_q <= 1'b0;
        next_valid_q <= 1'b0;
        next_chan_q <= '0;
        read_q <= 1'b0;
        read_chan_q <= '0;
        rec_valid_q <= 1'b0;
      end else begin
        if (start) begin
          active_q <= 1'b1;
          batch_q <= tick_batch_i[c];
          remaining_q <= tick_batch_mask_i[c];
          chunk_q <= '0;
          scanned_q <= 1'b0;
        end else if (finish) begin
          active_q <= 1'b0;
        end

        if (scan) begin
          if (chunk_found) begin
            next_valid_q <= 1'b1;
            next_chan_q <= {chunk_q, chunk_first};
            remaining_q[{chunk_q, chunk_first}] <= 1'b0;
          end else if (chunk_q == LastChunk) begin
            scanned_q <= 1'b1;
          end else begin
            chunk_q <= chunk_q + 1'b1;
          end
        end

        if (read[c]) begin
          next_valid_q <= 1'b0;
          read_q <= 1'b1;
          read_chan_q <= next_chan_q;
        end else if (read_q) begin
          read_q <= 1'b0;
        end

        if (read_q) begin
          rec_valid_q <= 1'b1;
        end else if (rec_ready_i[c]) begin
          rec_valid_q <= 1'b0;
        end
      end
    end

    // Record payload needs no reset, its valid flag guards it
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rec_q <= tick_record(tick_rd_data_i, batch_q, relative_chan);
      end
    end

    assign next_chan[c] = next_chan_q;
    assign tick_batch_done_o[c] = finish;
    assign rec_valid_o[c] = rec_valid_q;
    assign rec_o[c].data = rec_q;
    assign rec_o[c].client = c[0];

    `SX_ASSERT(BatchHeld,
               tick_batch_valid_i[c] && !tick_batch_done_o[c] |=> tick_batch_valid_i[c] && $stable(
                   tick_batch_i[c]
               ) && $stable(
                   tick_batch_mask_i[c]
               ))
    `SX_ASSERT(DoneOnlyWithBatch, tick_batch_done_o[c] |-> tick_batch_valid_i[c])
    `SX_ASSERT(ServedBatchValid, active_q |-> tick_batch_valid_i[c])
    `SX_ASSERT(ReadInMask, read[c] |-> tick_batch_mask_i[c][tick_rd_chan_o])
    `SX_ASSERT(ReadAscending,
               read[c] |=> (remaining_q << (ChanW'(NumChannels - 1) - read_chan_q)) == '0)
    `SX_ASSERT(RecordHeld,
               rec_valid_o[c] && !rec_ready_i[c] |=> rec_valid_o[c] && $stable(rec_o[c]))
    `SX_ASSERT(OneRecordInFlight, !(read_q && rec_valid_q))
    `SX_ASSERT(ReadWithinTwoCycles, want_read[c] |-> ##[0:1] read[c])
    `SX_ASSERT(ReadyOnlyWithRecord, rec_ready_i[c] |-> rec_valid_o[c])
    `SX_ASSERT_KNOWN(EntryKnown, read_q ? tick_rd_data_i : '0)
  end

  `SX_ASSERT(OneReadPerCycle, $onehot0(read))
  `SX_ASSERT_KNOWN(ReadKnown, {tick_rd_en_o, tick_batch_done_o})

endmodule
