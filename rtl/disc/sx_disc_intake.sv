// Coherent intake of the discriminator. Dumps wait in two slots and
// are taken one at a time: we reduce the epoch count modulo K four bits per
// cycle, read the channel's accumulating entry into a register, decide whether
// the dump continues, starts or misses an interval, and write the sums back. Each
// channel has two entries, so a finished interval can wait for the update
// stage while the next one accumulates. An interval that finishes while the
// other entry still waits is lost: we report it with its owner and flag the
// channel's next queued interval.

`include "sx_assert.svh"

module sx_disc_intake
  import sx_pkg::*;
  import sx_disc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    dump_valid_i,
    input dump_t                   dump_i,
    input logic  [NumChannels-1:0] enabled_i,

    // Finished intervals, oldest first
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output finished_t done_o,
    output logic      done_stale_o,

    // Update stage read of a finished entry, data in the next cycle
    input  logic                      upd_rd_valid_i,
    output logic                      upd_rd_ready_o,
    input  logic       [CohAddrW-1:0] upd_rd_addr_i,
    output coh_entry_t                rd_data_o,

    output logic lost_valid_o,
    output logic lost_client_o
);

  localparam int unsigned ModBitsPerCycle = 4;
  localparam int unsigned ModCycles = EpochW / ModBitsPerCycle;
  localparam int unsigned ModCountW = $clog2(ModCycles);
  localparam int unsigned EntryW = $bits(coh_entry_t);

  `SX_ASSERT_STATIC(WholeNibbles, EpochW % ModBitsPerCycle == 0)

  typedef enum logic [2:0] {
    StIdle,
    StMod,
    StRead,
    StCheck,
    StCompare,
    StDecide,
    StWrite
  } state_e;

  // Two dump slots. Their ready comes from the count alone, so a dump in the
  // first cycle after reset is taken, and one during reset changes nothing.
  logic fifo_in_valid;
  logic fifo_pop;
  logic fifo_out_valid;
  logic dump_taken;
  logic dump_lost;
  logic [1:0] slot_count_q;
  logic write_slot_q;
  logic read_slot_q;
  dump_t slot_q[2];
  logic slot_lost_q[2];
  logic [NumChannels-1:0] lost_q;
  // The span flag, the skipped count and the raw-record flag are the port's
  // verilator lint_off UNUSEDSIGNAL
  dump_t work_q;
  // verilator lint_on UNUSEDSIGNAL

  assign fifo_in_valid  = dump_valid_i && enabled_i[dump_i.chan];
  assign dump_taken     = fifo_in_valid && slot_count_q != 2'd2;
  assign dump_lost      = fifo_in_valid && slot_count_q == 2'd2;
  assign fifo_out_valid = slot_count_q != 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      write_slot_q <= 1'b0;
      read_slot_q  <= 1'b0;
    end else begin
      slot_count_q <= slot_count_q + 2'(dump_taken) - 2'(fifo_pop);
      if (dump_taken) begin
        write_slot_q <= !write_slot_q;
      end
      if (fifo_pop) begin
        read_slot_q <= !read_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_taken) begin
      slot_q[write_slot_q]      <= dump_i;
      slot_lost_q[write_slot_q] <= lost_q[dump_i.chan];
    end
  end

  // Sequencer
  state_e state_q;
  state_e state_d;
  logic [ModCountW-1:0] mod_count_q;
  logic [4:0] rem_q;
  logic [4:0] rem_d;
  logic [5:0] interval;

  // Head slot copy
  // We copy the head slot while idle, so the slot select drives one register
  // instead of every adder below.
  logic work_lost_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      work_q      <= slot_q[read_slot_q];
      work_lost_q <= slot_lost_q[read_slot_q];
    end
  end

  assign interval = interval_len(work_q.trk.coh_k);

  function automatic logic [4:0] mod_step(logic [4:0] rem, logic bit_in, logic [5:0] len);
    logic [5:0] trial;
    trial = {rem, bit_in};
    return trial >= len ? 5'(trial - len) : trial[4:0];
  endfunction

  // Epoch nibbles
  // A shift register hands out the nibbles, so the four steps start from a
  // flop rather than from a select by the step count.
  logic [EpochW-1:0] epoch_rest_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      epoch_rest_q <= slot_q[read_slot_q].epoch;
    end else if (state_q == StMod) begin
      epoch_rest_q <= epoch_rest_q << ModBitsPerCycle;
    end
  end

  // Four restoring steps, most significant bits first
  // A backward slew can take the epoch count below zero, so we reduce it as
  // a signed number. Its top bit weighs -2^31 and leaves K - 1 when set.
  always_comb begin
    logic [ModBitsPerCycle-1:0] bits;
    bits  = epoch_rest_q[EpochW-1-:ModBitsPerCycle];
    rem_d = rem_q;
    for (int step = ModBitsPerCycle - 1; step >= 0; step--) begin
      if (mod_count_q == '0 && step == ModBitsPerCycle - 1) begin
        rem_d = bits[step] ? 5'(interval - 6'd1) : '0;
      end else begin
        rem_d = mod_step(rem_d, bits[step], interval);
      end
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: if (fifo_out_valid) state_d = StMod;
      StMod: if (mod_count_q == ModCountW'(ModCycles - 1)) state_d = StRead;
      StRead: state_d = StCheck;
      StCheck: state_d = StCompare;
      StCompare: state_d = StDecide;
      StDecide: state_d = StWrite;
      StWrite: state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      mod_count_q <= '0;
      rem_q       <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StIdle) begin
        mod_count_q <= '0;
        rem_q       <= '0;
      end else if (state_q == StMod) begin
        mod_count_q <= mod_count_q + 1'b1;
        rem_q       <= rem_d;
      end
    end
  end

  // Per-channel state
  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0][TurnW-1:0] turn_q;
  logic [NumChannels-1:0] pending_q;
  logic [NumChannels-1:0] dropped_q;
  logic [NumChannels-1:0] finished_q;
  logic [NumChannels-1:0] enabled_q;
  logic [NumChannels-1:0] enable_rise;
  chan_t chan;
  logic [CohAddrW-1:0] work_addr;
  logic [CohAddrW-1:0] work_addr_q;

  assign chan        = work_q.chan;
  assign work_addr   = {turn_q[chan][0], chan};
  assign enable_rise = enabled_i & ~enabled_q;

  // The entry's address is taken during StMod, as the bank lookup is too slow
  // for the macro's address pins. Only this dump's own write flips the bank.
  always_ff @(posedge clk_i) begin
    if (state_q == StMod) begin
      work_addr_q <= work_addr;
    end
  end

  // Sum RAM, the intake reading first
  logic ram_rd_en;
  logic [CohAddrW-1:0] ram_rd_addr;
  logic [EntryW-1:0] ram_rd_data;
  logic ram_wr_en;
  coh_entry_t ram_wr_data;
  logic write_q;
  logic [CohAddrW-1:0] write_addr_q;
  coh_entry_t write_data_q;
  logic upd_rd_allowed;

  assign upd_rd_allowed = state_q == StIdle || state_q == StMod;
  assign upd_rd_ready_o = upd_rd_allowed;
  assign ram_rd_en      = state_q == StRead || (upd_rd_valid_i && upd_rd_allowed);
  assign ram_rd_addr    = state_q == StRead ? work_addr_q : upd_rd_addr_i;
  assign rd_data_o      = coh_entry_t'(ram_rd_data);

  sx_ram_1r1w #(
      .Depth(CohEntries),
      .Width(EntryW)
  ) u_sums (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (write_q),
      .wr_addr_i(write_addr_q),
      .wr_data_i(write_data_q)
  );

  // Interval decision on the entry read in StRead, registered in StCheck
  coh_entry_t stored_q;
  logic [EpochW-1:0] since_start_q;
  logic same_gen_q;
  logic continues_q;
  logic starts_q;
  logic finishes_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StCheck) begin
      stored_q <= coh_entry_t'(ram_rd_data);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCompare) begin
      since_start_q <= work_q.epoch - stored_q.start_epoch;
      same_gen_q    <= open_q[chan] && stored_q.gen == work_q.gen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      continues_q <= 1'b0;
      starts_q    <= 1'b0;
      finishes_q  <= 1'b0;
    end else if (state_q == StDecide) begin
      logic continues;
      logic starts;
      continues = same_gen_q && since_start_q < EpochW'(interval);
      starts = !continues && rem_q == work_q.trk.coh_offset;
      continues_q <= continues;
      starts_q <= starts;
      finishes_q <= continues ? since_start_q == EpochW'(interval - 1'b1) :
          starts && interval == 6'd1;
    end
  end

  // New sums, built in StWrite from the registered entry
  always_comb begin
    ram_wr_data = stored_q;
    for (int tap = 0; tap < NumCorr; tap++) begin
      if (starts_q) begin
        ram_wr_data.coh[tap].i = CohW'(work_q.corr[tap].i);
        ram_wr_data.coh[tap].q = CohW'(work_q.corr[tap].q);
      end else begin
        ram_wr_data.coh[tap].i = stored_q.coh[tap].i + CohW'(work_q.corr[tap].i);
        ram_wr_data.coh[tap].q = stored_q.coh[tap].q + CohW'(work_q.corr[tap].q);
      end
    end
    if (starts_q) begin
      ram_wr_data.gen         = work_q.gen;
      ram_wr_data.start_epoch = work_q.epoch;
      ram_wr_data.taps_n      = work_q.taps_n;
      ram_wr_data.invalid     = work_q.invalid;
      ram_wr_data.follows     = finished_q[chan] && !work_lost_q;
      ram_wr_data.saturated   = work_q.saturated;
    end else begin
      ram_wr_data.invalid = stored_q.invalid || work_q.invalid || work_lost_q ||
          work_q.taps_n != stored_q.taps_n;
      ram_wr_data.saturated = stored_q.saturated || work_q.saturated;
    end
    ram_wr_data.client    = work_q.client;
    ram_wr_data.trk       = work_q.trk;
    ram_wr_data.carr_freq = work_q.carr_freq;
    ram_wr_data.code_rate = work_q.code_rate;
  end

  logic writing;
  logic lost_valid_q;
  logic lost_client_q;
  logic finishing;
  logic queue_in_ready;
  logic push;
  logic refused;

  assign writing   = state_q == StWrite;
  assign ram_wr_en = writing && (continues_q || starts_q);
  assign finishing = writing && finishes_q;
  assign push      = finishing && !pending_q[chan] && queue_in_ready;
  assign refused   = finishing && !push;
  assign fifo_pop  = writing;

  // Finished-interval queue
  // A channel has at most one current interval in the queue, the one of its
  // last turn while pending. Older ones were queued before an enable and are
  // stale, and so is the current one once an enable has cleared pending.
  finished_t queue_in;
  finished_t queue_head;
  logic queue_head_valid;
  logic queue_pop;
  logic [7:0] queue_count;

  assign queue_in  = '{chan: chan, turn: turn_q[chan], lost: dropped_q[chan]};
  assign queue_pop = done_valid_o && done_ready_i;

  sx_fifo #(
      .Width($bits(finished_t)),
      .Depth(DoneQueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_head_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // Registered head
  // The queue's read mux followed by the lookup of the head's channel left
  // too little slack, so the stale test and the update stage see a copy of
  // the head in flops. The copy is valid from the cycle after the queue shows
  // the head until it is taken. Its channel is also kept one-hot, which turns
  // the turn and pending lookups into AND-OR trees.
  finished_t head_q;
  logic head_valid_q;
  logic [NumChannels-1:0] head_select_q;
  logic [TurnW-1:0] head_next_turn_q;
  logic [TurnW-1:0] head_chan_turn;
  logic head_pending;
  logic head_current;
  logic taken_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= queue_head_valid && !queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q           <= queue_head;
    head_select_q    <= NumChannels'(1) << queue_head.chan;
    head_next_turn_q <= queue_head.turn + 1'b1;
  end

  always_comb begin
    head_chan_turn = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      head_chan_turn |= turn_q[channel] & {TurnW{head_select_q[channel]}};
    end
  end

  assign head_pending  = |(pending_q & head_select_q);
  assign head_current  = head_next_turn_q == head_chan_turn;
  assign taken_current = queue_pop && head_current && head_pending;

  assign done_valid_o  = head_valid_q;
  assign done_o        = head_q;
  assign done_stale_o  = !head_current || !head_pending;

  // Per-channel flags, cleared while disabled
  // A dump lost to full slots marks the channel's next dump that gets a slot,
  // so an earlier dump of the channel still in a slot cannot clear the mark.
  // A backward slew repeats epoch counts, so an interval directly follows
  // another only when the dump before its first finished one and queued it.
  logic [NumChannels-1:0] open_d;
  logic [NumChannels-1:0] lost_d;
  logic [NumChannels-1:0] pending_d;
  logic [NumChannels-1:0] dropped_d;
  logic [NumChannels-1:0] finished_d;

  always_comb begin
    open_d     = open_q;
    lost_d     = lost_q;
    pending_d  = pending_q;
    dropped_d  = dropped_q;
    finished_d = finished_q;
    if (writing) begin
      open_d[chan]     = (continues_q || starts_q) && !finishes_q;
      finished_d[chan] = push;
    end
    if (dump_taken) begin
      lost_d[dump_i.chan] = 1'b0;
    end
    if (dump_lost) begin
      lost_d[dump_i.chan] = 1'b1;
    end
    if (push) begin
      pending_d[chan] = 1'b1;
      dropped_d[chan] = 1'b0;
    end
    if (refused) begin
      dropped_d[chan] = 1'b1;
    end
    if (taken_current) begin
      pending_d &= ~head_select_q;
    end
    open_d &= enabled_i;
    lost_d &= enabled_i;
    dropped_d &= enabled_i;
    finished_d &= enabled_i;
    pending_d &= ~enable_rise;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      pending_q  <= '0;
      lost_q     <= '0;
      dropped_q  <= '0;
      finished_q <= '0;
      enabled_q  <= '0;
    end else begin
      open_q     <= open_d;
      lost_q     <= lost_d;
      pending_q  <= pending_d;
      dropped_q  <= dropped_d;
      finished_q <= finished_d;
      enabled_q  <= enabled_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (push) begin
      turn_q[chan] <= turn_q[chan] + 1'b1;
    end
  end

  // Write one cycle after StWrite, so the additions end in a flop rather than
  // at the macro's data pins. The next read of the entry comes much later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      lost_valid_q  <= 1'b0;
      lost_client_q <= 1'b0;
    end else begin
      write_q      <= ram_wr_en;
      lost_valid_q <= refused;
      if (refused) begin
        lost_client_q <= work_q.client;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_wr_en) begin
      write_addr_q <= work_addr_q;
      write_data_q <= ram_wr_data;
    end
  end

  assign lost_valid_o  = lost_valid_q;
  assign lost_client_o = lost_client_q;

  `SX_ASSERT_KNOWN(StateKnown, state_q)
  `SX_ASSERT_KNOWN(LostKnown, lost_valid_o)
  `SX_ASSERT(RemainderBelowLength, state_q == StMod |-> 6'(rem_q) < interval)
  `SX_ASSERT(PopOnlyHead, fifo_pop |-> fifo_out_valid)
  `SX_ASSERT(SlotCountInRange, slot_count_q <= 2'd2)
  `SX_ASSERT(QueueNeverFull, push |-> queue_count < 8'(NumChannels))
  `SX_ASSERT(LostOnlyWithEntriesFull, refused |-> pending_q[chan])
  `SX_ASSERT(EnableForgetsPending, |enable_rise |=> (pending_q & $past(enable_rise)) == '0)
  `SX_ASSERT(AddressStillCurrent, state_q == StWrite |-> work_addr_q == work_addr)
  `SX_ASSERT(NoReadOfPendingWrite, write_q && ram_rd_en |-> ram_rd_addr != write_addr_q)
  `SX_ASSERT(EntryFromOwnRead, state_q == StCheck |-> $past(ram_rd_en) && $past(ram_rd_addr)
                               == $past(work_addr_q))
  `SX_ASSERT(QueueHandshake, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o))
  `SX_ASSERT(HeadIsQueueHead, done_valid_o |-> queue_head_valid && done_o == queue_head)
  `SX_ASSERT(HeadSelectOneHot, done_valid_o |-> head_select_q == NumChannels'(1) << done_o.chan)
  `SX_ASSERT(HeadNextTurn, done_valid_o |-> head_next_turn_q == TurnW'(done_o.turn + 1'b1))
  `SX_ASSERT(PushNotTaken, push && taken_current |-> chan != done_o.chan)
  `SX_ASSERT(FinishedIsClosed, (finished_q & open_q) == '0)
  `SX_ASSERT(EpochNibbles,
             state_q == StMod |-> epoch_rest_q == work_q.epoch << (ModBitsPerCycle * mod_count_q))

  // Waiting intervals per channel
  // The turn tells a channel's current interval from stale ones only while
  // fewer than 2^TurnW of them wait in the queue. The current one is always
  // the channel's last, so no interval of its channel may wait behind it.
`ifdef SX_ASSERTIONS_ON
  localparam int unsigned WaitingW = $clog2(DoneQueueDepth + 1);
  localparam logic [WaitingW-1:0] WaitingLimit = WaitingW'(1 << TurnW);

  logic [NumChannels-1:0][WaitingW-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      logic [NumChannels-1:0][WaitingW-1:0] waiting_d;
      waiting_d = waiting_q;
      if (push) begin
        waiting_d[chan] = waiting_d[chan] + 1'b1;
      end
      if (queue_pop) begin
        waiting_d[done_o.chan] = waiting_d[done_o.chan] - 1'b1;
      end
      waiting_q <= waiting_d;
    end
  end

  `SX_ASSERT(WaitingBelowTurnLimit, push |-> waiting_q[chan] < WaitingLimit - 1'b1)
  `SX_ASSERT(CurrentIsLastWaiting,
             queue_pop && !done_stale_o |-> waiting_q[done_o.chan] == WaitingW'(1))
`endif

endmodule
