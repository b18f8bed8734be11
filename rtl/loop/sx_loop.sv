// Loop engine, time-shared over all channels. Finished coherent intervals from
// the discriminator queue here and are served one at a time: we read the
// channel's loop state, run the filters and the C/N0 estimate in sx_loop_calc,
// update the lock detector and the loss-of-lock count, write the state back,
// and then send the closed-loop control writes and the records.

`include "sx_assert.svh"

module sx_loop
  import sx_pkg::*;
  import sx_loop_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  part_t                        part_i,
    input  sample_index_t                count_i,
    // finished intervals
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  disc_out_t                    in_i,
    // shared divider
    output logic                         div_req_valid_o,
    input  logic                         div_req_ready_i,
    output div_req_t                     div_req_o,
    input  logic                         div_rsp_valid_i,
    input  logic          [DivQuotW-1:0] div_rsp_quot_i,
    // command lane
    output logic                         cmd_valid_o,
    input  logic                         cmd_ready_i,
    output cmd_t                         cmd_o,
    input  logic                         rsp_valid_i,
    input  rsp_t                         rsp_i,
    // records
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output record_t                      rec_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned StateW = $bits(loop_state_t);
  localparam logic [3:0] KindLossOfLock = 4'd5;

  typedef enum logic [3:0] {
    StIdle,
    StRead,
    StStart,
    StLock,
    StCalc,
    StUpdate,
    StWrite,
    StFreqLo,
    StFreqHi,
    StCodeRate,
    StEvent,
    StRecord
  } stage_e;

  stage_e stage_q;
  stage_e stage_d;

  logic queue_valid;
  logic queue_pop;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  disc_out_t queue_out;
  disc_out_t cur_q;

  logic [StateW-1:0] ram_rdata;
  loop_state_t ram_state;
  loop_state_t chan_state_q;
  loop_state_t next_state;
  logic [NumChannels-1:0] known_q;
  logic seed;
  logic seeded_q;
  logic [LockW-1:0] sample_i_q;
  logic [LockW-1:0] sample_q_q;
  logic signed [LockW+1:0] step_i_q;
  logic signed [LockW+1:0] step_q_q;
  logic [LockW-1:0] lock_i_q;
  logic [LockW-1:0] lock_q_q;
  logic locked_q;
  logic [1:0] lock_stage_q;

  logic calc_start;
  logic calc_busy;
  logic calc_done;
  loop_state_t calc_state;
  loop_cmd_t calc_cmd;
  loop_cmd_t cmd_q;

  logic loss_event;
  logic record_due;
  logic event_q;
  logic record_q;
  logic lost_seen;
  logic lost_seen_q;
  sample_index_t index_q;
  logic [3:0] outstanding_q;
  chan_t rel_chan;
  logic send_commands;

  // Intake queue
  sx_fifo #(
      .Width($bits(disc_out_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign queue_pop = stage_q == StIdle && queue_valid;

  // Loop state store
  sx_ram_1r1w #(
      .Depth(NumChannels),
      .Width(StateW)
  ) u_state (
      .clk_i    (clk_i),
      .rd_en_i  (queue_pop),
      .rd_addr_i(queue_out.chan),
      .rd_data_o(ram_rdata),
      .wr_en_i  (stage_q == StWrite),
      .wr_addr_i(cur_q.chan),
      .wr_data_i(chan_state_q)
  );

  assign ram_state = loop_state_t'(ram_rdata);

  // A new generation or a channel never seen starts from zero, and the
  // integrators follow the engine's own frequency until the loop is closed
  assign seed = cur_q.first || !known_q[cur_q.chan] || ram_state.gen != cur_q.gen;

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      cur_q <= queue_out;
    end

    if (stage_q == StRead) begin
      chan_state_q <= ram_state;
      seeded_q <= seed;
      if (seed) begin
        chan_state_q <= '0;
        chan_state_q.gen <= cur_q.gen;
      end
      if (seed || !cur_q.trk.loop.closed) begin
        chan_state_q.vel <= {cur_q.carr_freq, {IntegFrac{1'b0}}};
        chan_state_q.acc <= '0;
      end
    end else if (stage_q == StUpdate) begin
      chan_state_q <= next_state;
    end

    if (stage_q == StUpdate) begin
      cmd_q <= calc_cmd;
      if (cur_q.invalid) begin
        cmd_q.carr_freq <= cur_q.carr_freq;
        cmd_q.code_rate <= cur_q.code_rate;
      end
      event_q     <= loss_event;
      record_q    <= record_due;
      lost_seen_q <= lost_seen;
      index_q     <= count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (stage_q == StWrite) begin
      known_q[cur_q.chan] <= 1'b1;
    end
  end

  // Filters and C/N0
  assign calc_start = stage_q == StStart && !cur_q.invalid;

  sx_loop_calc u_calc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (calc_start),
      .in_i           (cur_q),
      .state_i        (chan_state_q),
      .busy_o         (calc_busy),
      .done_o         (calc_done),
      .state_o        (calc_state),
      .cmd_o          (calc_cmd),
      .div_req_valid_o(div_req_valid_o),
      .div_req_ready_i(div_req_ready_i),
      .div_req_o      (div_req_o),
      .div_rsp_valid_i(div_rsp_valid_i),
      .div_rsp_quot_i (div_rsp_quot_i)
  );

  // Lock detector
  // The filtered |I| and |Q| carry four fraction bits and a time constant of
  // 16 intervals. Lock is declared while |I| exceeds 1.5 |Q|. The filter and
  // the lock test take four cycles from StStart on, which ends long before
  // StUpdate because a valid interval spends far longer in StCalc.
  function automatic logic [LockW-1:0] magnitude(logic signed [CohW-1:0] value);
    logic [CohW-1:0] absolute;
    absolute = value[CohW-1] ? CohW'(-value) : CohW'(value);
    return LockW'(absolute) << LockFrac;
  endfunction

  function automatic logic signed [LockW+1:0] lowpass_step(logic [LockW-1:0] filtered,
                                                           logic [LockW-1:0] sample);
    return ($signed({2'b0, sample}) - $signed({2'b0, filtered})) >>> 4;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_stage_q <= '0;
    end else begin
      lock_stage_q <= {lock_stage_q[0], stage_q == StLock};
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q == StStart) begin
      sample_i_q <= magnitude(cur_q.prompt_i);
      sample_q_q <= magnitude(cur_q.prompt_q);
    end
    if (stage_q == StLock) begin
      step_i_q <= lowpass_step(chan_state_q.lock_i, sample_i_q);
      step_q_q <= lowpass_step(chan_state_q.lock_q, sample_q_q);
    end
    if (lock_stage_q[0]) begin
      if (seeded_q) begin
        lock_i_q <= sample_i_q;
        lock_q_q <= sample_q_q;
      end else begin
        lock_i_q <= LockW'($signed({2'b0, chan_state_q.lock_i}) + step_i_q);
        lock_q_q <= LockW'($signed({2'b0, chan_state_q.lock_q}) + step_q_q);
      end
    end
    if (lock_stage_q[1]) begin
      locked_q <= {1'b0, lock_i_q, 1'b0} > ({2'b0, lock_q_q} + {1'b0, lock_q_q, 1'b0});
    end
  end

  // Loss of lock and record pacing
  always_comb begin
    logic [LolW-1:0] count;

    next_state = cur_q.invalid ? chan_state_q : calc_state;
    loss_event = 1'b0;
    record_due = 1'b0;
    count = chan_state_q.out_of_lock;

    if (!cur_q.invalid) begin
      next_state.lock_i = lock_i_q;
      next_state.lock_q = lock_q_q;
      next_state.locked = locked_q;
      if (locked_q) begin
        count = '0;
      end else if (count != '1) begin
        count = count + 1'b1;
      end
      next_state.out_of_lock = count;
      loss_event = !locked_q && cur_q.trk.loop.lol_limit != '0 &&
          count == LolW'(cur_q.trk.loop.lol_limit);
    end

    if (chan_state_q.rec_count >= cur_q.trk.loop.rec_every_m1) begin
      next_state.rec_count = '0;
      record_due = cur_q.trk.loop.trk_rec;
    end else begin
      next_state.rec_count = chan_state_q.rec_count + 4'd1;
    end

    // A lost interval waits for the next record, invalid intervals included
    lost_seen = chan_state_q.lost || cur_q.lost;
    next_state.lost = lost_seen && !record_due;
  end

  // Sequence
  assign send_commands = cur_q.trk.loop.closed && !cur_q.invalid;

  always_comb begin
    stage_d = stage_q;
    unique case (stage_q)
      StIdle:   if (queue_valid) stage_d = StRead;
      StRead:   stage_d = StStart;
      StStart:  stage_d = StLock;
      StLock:   stage_d = cur_q.invalid ? StUpdate : StCalc;
      StCalc:   if (calc_done) stage_d = StUpdate;
      StUpdate: stage_d = StWrite;
      StWrite: begin
        if (send_commands) begin
          stage_d = StFreqLo;
        end else if (event_q) begin
          stage_d = StEvent;
        end else if (record_q) begin
          stage_d = StRecord;
        end else begin
          stage_d = StIdle;
        end
      end
      StFreqLo: if (cmd_ready_i) stage_d = StFreqHi;
      StFreqHi: if (cmd_ready_i) stage_d = StCodeRate;
      StCodeRate: begin
        if (cmd_ready_i) begin
          stage_d = event_q ? StEvent : record_q ? StRecord : StIdle;
        end
      end
      StEvent:  if (rec_ready_i) stage_d = record_q ? StRecord : StIdle;
      StRecord: if (rec_ready_i) stage_d = StIdle;
      default:  stage_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= StIdle;
    end else begin
      stage_q <= stage_d;
    end
  end

  // Control writes with the interval's generation
  always_comb begin
    cmd_valid_o = 1'b0;
    cmd_o = '0;
    cmd_o.src = SrcLoop;
    cmd_o.op = OpCtlWrite;
    cmd_o.client = cur_q.client;
    cmd_o.chan = cur_q.chan;
    cmd_o.gen = cur_q.gen;
    unique case (stage_q)
      StFreqLo: begin
        cmd_valid_o = 1'b1;
        cmd_o.word  = RegFreqLo;
        cmd_o.data  = cmd_q.carr_freq[31:0];
      end
      StFreqHi: begin
        cmd_valid_o = 1'b1;
        cmd_o.word  = RegFreqHi;
        cmd_o.data  = 32'(cmd_q.carr_freq[CarrFreqW-1:32]);
      end
      StCodeRate: begin
        cmd_valid_o = 1'b1;
        cmd_o.word  = RegCodeRate;
        cmd_o.data  = cmd_q.code_rate;
      end
      default: cmd_valid_o = 1'b0;
    endcase
  end

  // Responses are not waited for, because a dropped write (stale generation
  // or an open-loop channel) needs no action. We count them for the checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(cmd_valid_o && cmd_ready_i) - 4'(rsp_valid_i);
    end
  end

  // Records
  assign rel_chan = cur_q.client ? cur_q.chan - part_i.chan_split[ChanW-1:0] : cur_q.chan;

  always_comb begin
    rec_valid_o = stage_q == StEvent || stage_q == StRecord;
    rec_o = '0;
    rec_o.client = cur_q.client;
    if (stage_q == StEvent) begin
      rec_o.data[3:0] = RecEvent;
      rec_o.data[11:8] = KindLossOfLock;
      rec_o.data[18:12] = rel_chan;
      rec_o.data[22:19] = cur_q.gen;
      rec_o.data[63:32] = chan_state_q.out_of_lock;
      rec_o.data[103:64] = index_q;
    end else begin
      rec_o.data[3:0] = RecTracking;
      rec_o.data[5] = cur_q.invalid;
      rec_o.data[6] = cur_q.saturated;
      rec_o.data[7] = chan_state_q.locked;
      rec_o.data[8] = cur_q.trk.loop.closed;
      rec_o.data[11:9] = cur_q.taps_n;
      rec_o.data[18:12] = rel_chan;
      rec_o.data[22:19] = cur_q.gen;
      rec_o.data[26:23] = cur_q.code_case;
      rec_o.data[27] = cur_q.freq_valid;
      rec_o.data[28] = cur_q.first;
      rec_o.data[29] = chan_state_q.cn0_valid;
      rec_o.data[TrkLostBit] = lost_seen_q;
      rec_o.data[63:32] = cur_q.epoch;
      rec_o.data[95:64] = 32'(cur_q.prompt_i);
      rec_o.data[127:96] = 32'(cur_q.prompt_q);
      rec_o.data[159:128] = 32'(cur_q.data_i);
      rec_o.data[191:160] = 32'(cur_q.data_q);
      rec_o.data[207:192] = cur_q.code_err;
      rec_o.data[223:208] = cur_q.phase_err;
      rec_o.data[239:224] = cur_q.freq_err;
      rec_o.data[255:240] = chan_state_q.cn0;
      rec_o.data[287:256] = 32'(cur_q.peak_env);
      rec_o.data[319:288] = chan_state_q.out_of_lock;
      rec_o.data[367:320] = cmd_q.carr_freq;
      rec_o.data[415:384] = cmd_q.code_rate;
      rec_o.data[455:416] = index_q;
    end
  end

  `SX_ASSERT(QueueCountInRange, 32'(queue_count) <= QueueDepth)
  `SX_ASSERT(InputHeld, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `SX_ASSERT(CommandHeld, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `SX_ASSERT(RecordHeld, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `SX_ASSERT(ResponseIsOurs, rsp_valid_i |-> rsp_i.src == SrcLoop && !$isunknown(rsp_i.status))
  `SX_ASSERT(ResponseExpected, rsp_valid_i |-> outstanding_q != '0 || (cmd_valid_o && cmd_ready_i))
  `SX_ASSERT(CalcIdleOutsideCalc, calc_busy |-> stage_q inside {StLock, StCalc})
  `SX_ASSERT(CommandsOnlyClosed, cmd_valid_o |-> send_commands)
  `SX_ASSERT(LockReadyAtUpdate, stage_q == StUpdate && !cur_q.invalid |-> lock_stage_q == '0)
  `SX_ASSERT_KNOWN(CmdValidKnown, cmd_valid_o)
  `SX_ASSERT_KNOWN(RecValidKnown, rec_valid_o)
  `SX_ASSERT(CommandKnown, cmd_valid_o |-> !$isunknown(cmd_o))
  `SX_ASSERT(RecordKnown, rec_valid_o |-> !$isunknown(rec_o))
  `SX_COVER(LossOfLockRaised, stage_q == StEvent && rec_ready_i)

endmodule
