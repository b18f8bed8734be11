// Writeback of the correlator engine. Once the last cycle of a visit has been
// accumulated, we build the channel's next NCO state and the dump of an epoch
// that closed in one stage from the visit's context, and the tick latch in two.
// The second tick stage takes a decimated channel's 3/8-step correction back
// across a chip start, and across a period or epoch start it steps the
// secondary index or epoch count back with it. A span advance never dumps, so
// a visit leaves at most one dump here.

`include "sx_assert.svh"

module sx_corr_wb
  import sx_pkg::*;
#(
    localparam int unsigned ChipOffsetW = 6,
    localparam int unsigned RunFracW = CodeFracW + ChipOffsetW
) (
    input logic clk_i,
    input logic rst_ni,

    // Visit whose last cycle was accumulated
    input logic                   done_valid_i,
    // The windows and steps of the visit are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input prep_t                  visit_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [CarrPhaseW-1:0] end_phase_i,
    input logic  [ CarrFreqW-1:0] end_freq_i,
    input logic  [  RunFracW-1:0] end_frac_i,
    input logic  [CarrPhaseW-1:0] tick_phase_i,
    input logic  [  RunFracW-1:0] tick_frac_i,
    input logic  [ CodeFracW-1:0] tick_code_delta_i,
    input logic  [CarrPhaseW-1:0] tick_phase_delta_i,
    input corr_t [   NumCorr-1:0] old_acc_i,
    input logic                   old_sat_i,
    input corr_t [   NumCorr-1:0] new_acc_i,
    input logic                   new_sat_i,

    output logic  nco_wr_valid_o,
    output chan_t nco_wr_chan_o,
    output nco_t  nco_wr_data_o,

    output logic  dump_valid_o,
    output dump_t dump_o,

    output logic        tick_valid_o,
    output tick_latch_t tick_o
);

  localparam int unsigned Prompt = NumTaps / 2;

  typedef logic [ChipW:0] wide_chip_t;

  // Dumped taps outside 4 - N .. 4 + N read as zero
  function automatic corr_t [NumCorr-1:0] reported_taps(corr_t [NumCorr-1:0] acc,
                                                        logic [TapsW-1:0] taps_n);
    corr_t [NumCorr-1:0] result;
    result = acc;
    for (int tap = 0; tap < NumTaps; tap++) begin
      if (tap + int'(taps_n) < Prompt || tap > Prompt + int'(taps_n)) begin
        result[tap] = '0;
      end
    end
    return result;
  endfunction

  nco_t state;
  logic compute;

  assign state   = visit_i.nco;
  assign compute = visit_i.mode == VisitCompute;

  // Code phase at the end of the visit
  logic [ChipOffsetW-1:0] end_offset;
  logic end_wrap;
  logic close;
  logic [ChipW-1:0] end_chip;
  logic [SecW-1:0] sec_next;
  logic [EpochW-1:0] epoch_next;

  assign end_offset = end_frac_i[CodeFracW+:ChipOffsetW];
  assign end_wrap = wide_chip_t'(end_offset) >= visit_i.chips_to_wrap;
  assign close = wide_chip_t'(end_offset) >= visit_i.chips_to_boundary;
  assign end_chip = end_wrap ? ChipW'(wide_chip_t'(end_offset) - visit_i.chips_to_wrap) :
      state.code_chip + ChipW'(end_offset);
  assign sec_next = state.sec_index == visit_i.sec_len_m1 ? '0 : state.sec_index + 1'b1;
  assign epoch_next = state.epoch + 1'b1;

  // Next NCO state
  nco_t next_state;

  always_comb begin
    next_state = state;
    if (compute) begin
      next_state.carr_phase = end_phase_i;
      next_state.carr_freq  = end_freq_i;
      next_state.code_chip  = end_chip;
      next_state.code_frac  = end_frac_i[CodeFracW-1:0];
      next_state.sec_index  = end_wrap ? sec_next : state.sec_index;
      next_state.next_block = visit_i.block + 1'b1;
      next_state.epoch_sat  = old_sat_i;
      next_state.acc        = old_acc_i;
      if (close) begin
        next_state.epoch         = epoch_next;
        next_state.taps_n        = visit_i.taps_n;
        next_state.epoch_invalid = 1'b0;
        next_state.epoch_sat     = new_sat_i;
        next_state.epoch_span    = 1'b0;
        next_state.skipped       = '0;
        next_state.acc           = new_acc_i;
      end
    end
  end

  logic  nco_wr_valid_q;
  chan_t nco_wr_chan_q;
  nco_t  nco_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_wr_valid_q <= 1'b0;
    end else begin
      nco_wr_valid_q <= done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      nco_wr_chan_q <= visit_i.chan;
      nco_wr_data_q <= next_state;
    end
  end

  assign nco_wr_valid_o = nco_wr_valid_q;
  assign nco_wr_chan_o  = nco_wr_chan_q;
  assign nco_wr_data_o  = nco_wr_data_q;

  // Dump of the closed epoch
  logic  compute_dump_valid;
  dump_t compute_dump;

  assign compute_dump_valid = done_valid_i && compute && close;

  always_comb begin
    compute_dump = '{
        chan: visit_i.chan,
        client: visit_i.client,
        gen: visit_i.gen,
        epoch: state.epoch,
        taps_n: state.taps_n,
        invalid: state.epoch_invalid,
        saturated: old_sat_i,
        span: state.epoch_span,
        skipped: state.skipped,
        rec_raw: visit_i.rec_raw,
        trk: visit_i.trk,
        carr_freq: state.carr_freq,
        code_rate: visit_i.code_rate,
        corr: reported_taps(old_acc_i, state.taps_n)
    };
  end

  logic  dump_valid_q;
  dump_t dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_valid_q <= 1'b0;
    end else begin
      dump_valid_q <= compute_dump_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compute_dump_valid) begin
      dump_q <= compute_dump;
    end
  end

  assign dump_valid_o = dump_valid_q;
  assign dump_o       = dump_q;

  // Tick sample state
  logic [ChipOffsetW-1:0] tick_offset;
  logic tick_wrap;
  logic tick_new_epoch;
  logic tick_period_start;
  logic tick_epoch_start;
  logic [ChipW-1:0] tick_chip;
  logic [CodeFracW:0] tick_frac;

  assign tick_offset = tick_frac_i[CodeFracW+:ChipOffsetW];
  assign tick_wrap = wide_chip_t'(tick_offset) >= visit_i.chips_to_wrap;
  assign tick_new_epoch = wide_chip_t'(tick_offset) >= visit_i.chips_to_boundary;

  // Tick chip on a period or an epoch start, where a borrow steps back
  assign tick_period_start = wide_chip_t'(tick_offset) == visit_i.chips_to_wrap ||
      (tick_offset == '0 && state.code_chip == '0);
  assign tick_epoch_start = wide_chip_t'(tick_offset) == visit_i.chips_to_boundary ||
      (tick_offset == '0 && ChipW'(visit_i.chips_to_boundary - 1'b1) == visit_i.dump_len_m1);
  assign tick_chip = tick_wrap ? ChipW'(wide_chip_t'(tick_offset) - visit_i.chips_to_wrap) :
      state.code_chip + ChipW'(tick_offset);
  assign tick_frac = {1'b0, tick_frac_i[CodeFracW-1:0]} - {1'b0, tick_code_delta_i};

  typedef struct packed {
    tick_latch_t      latch;
    logic             borrow;
    logic             period_start;
    logic             epoch_start;
    logic [ChipW-1:0] prim_len_m1;
    logic [SecW-1:0]  sec_len_m1;
  } tick_stage_t;

  tick_stage_t tick_stage;

  always_comb begin
    tick_stage = '{
        latch: '{
            chan: visit_i.chan,
            client: visit_i.client,
            invalid: 1'b1,
            code_chip: state.code_chip,
            code_frac: state.code_frac,
            sec_index: state.sec_index,
            epoch: state.epoch,
            carr_phase: state.carr_phase,
            carr_freq: state.carr_freq
        },
        borrow: 1'b0,
        period_start: 1'b0,
        epoch_start: 1'b0,
        prim_len_m1: visit_i.prim_len_m1,
        sec_len_m1: visit_i.sec_len_m1
    };
    if (compute) begin
      tick_stage.latch.invalid    = visit_i.spanned;
      tick_stage.latch.code_chip  = tick_chip;
      tick_stage.latch.code_frac  = tick_frac[CodeFracW-1:0];
      tick_stage.latch.sec_index  = tick_wrap ? sec_next : state.sec_index;
      tick_stage.latch.epoch      = tick_new_epoch ? epoch_next : state.epoch;
      tick_stage.latch.carr_phase = tick_phase_i - tick_phase_delta_i;
      tick_stage.borrow           = tick_frac[CodeFracW];
      tick_stage.period_start     = tick_period_start;
      tick_stage.epoch_start      = tick_epoch_start;
    end
  end

  logic tick_stage_valid_q;
  tick_stage_t tick_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_stage_valid_q <= 1'b0;
    end else begin
      tick_stage_valid_q <= done_valid_i && visit_i.tick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i && visit_i.tick) begin
      tick_stage_q <= tick_stage;
    end
  end

  // Chip borrow of the decimated correction
  tick_latch_t tick_latch;

  always_comb begin
    tick_latch = tick_stage_q.latch;
    if (tick_stage_q.borrow) begin
      tick_latch.code_chip = tick_stage_q.latch.code_chip == '0 ? tick_stage_q.prim_len_m1 :
          tick_stage_q.latch.code_chip - 1'b1;
      if (tick_stage_q.period_start) begin
        tick_latch.sec_index = tick_stage_q.latch.sec_index == '0 ? tick_stage_q.sec_len_m1 :
            tick_stage_q.latch.sec_index - 1'b1;
      end
      if (tick_stage_q.epoch_start) begin
        tick_latch.epoch = tick_stage_q.latch.epoch - 1'b1;
      end
    end
  end

  logic tick_valid_q;
  tick_latch_t tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_valid_q <= 1'b0;
    end else begin
      tick_valid_q <= tick_stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_stage_valid_q) begin
      tick_q <= tick_latch;
    end
  end

  assign tick_valid_o = tick_valid_q;
  assign tick_o       = tick_q;

  // Invariants
  `SX_ASSERT(OneDumpPerVisit, dump_valid_o |-> nco_wr_valid_o && dump_o.chan == nco_wr_chan_o)
  `SX_ASSERT(ComputeDumpsApart, compute_dump_valid |=> !compute_dump_valid)
  `SX_ASSERT(EndChipInCode, done_valid_i && compute |-> end_chip <= visit_i.prim_len_m1)
  `SX_ASSERT(TickChipInCode,
             done_valid_i && compute && visit_i.tick |-> tick_chip <= visit_i.prim_len_m1)
  `SX_ASSERT(TickPeriodStartsEpoch,
             done_valid_i && compute && visit_i.tick && tick_period_start |-> tick_epoch_start)
  `SX_ASSERT(ModeKnown, done_valid_i |-> visit_i.mode inside {VisitCompute, VisitNoop, VisitVoid})
  `SX_ASSERT_KNOWN(NcoValidKnown, nco_wr_valid_o)
  `SX_ASSERT_KNOWN(DumpValidKnown, dump_valid_o)
  `SX_ASSERT_KNOWN(TickValidKnown, tick_valid_o)
  `SX_ASSERT_KNOWN(NcoDataKnown, nco_wr_valid_o ? nco_wr_data_o : '0)
  `SX_ASSERT_KNOWN(DumpDataKnown, dump_valid_o ? dump_o : '0)
  `SX_ASSERT_KNOWN(TickDataKnown, tick_valid_o ? tick_o : '0)

endmodule
