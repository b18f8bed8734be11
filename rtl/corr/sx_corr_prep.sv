// Preparation of one visit for the compute lanes: init, no-op check, span
// advance, carrier and slew commands, the void check and the code windows.
// A visit does the arithmetic in its own register, then moves to the output
// register, where its code windows are read in while the next visit does its
// arithmetic, so the stages overlap although one visit takes up to about 40
// cycles. Void visits are advanced across their own blocks here and reach the
// compute side only for writeback.

`include "sx_assert.svh"

module sx_corr_prep
  import sx_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  part_t                                  part_i,
    // Visits from the scheduler
    input  logic                                   visit_valid_i,
    output logic                                   visit_ready_o,
    input  visit_t                                 visit_i,
    // Ring slot state from the ingest
    input  logic   [RingBlocks-1:0][BlockTagW-1:0] blk_tag_i,
    input  logic   [RingBlocks-1:0]                blk_void_i,
    input  block_t                                 fill_block_i,
    // Block post lost in the scheduler
    input  logic                                   lost_valid_i,
    input  block_t                                 lost_block_i,
    // Overwritten block, once per block
    output logic                                   overrun_valid_o,
    output block_t                                 overrun_block_o,
    // Prepared visit to the compute side
    output logic                                   prep_valid_o,
    input  logic                                   prep_ready_i,
    output prep_t                                  prep_o,
    // Host code memory port
    input  logic                                   code_req_valid_i,
    output logic                                   code_req_ready_o,
    input  logic                                   code_req_we_i,
    input  logic   [ CodeAddrW-1:0]                code_req_addr_i,
    input  logic   [ CodeWordW-1:0]                code_req_wdata_i,
    output logic                                   code_rsp_valid_o,
    output logic   [ CodeWordW-1:0]                code_rsp_rdata_o,
    // Search replica reads
    input  logic                                   search_req_valid_i,
    output logic                                   search_req_ready_o,
    input  logic   [ CodeAddrW-1:0]                search_req_addr_i,
    output logic                                   search_rsp_valid_o,
    output logic   [ CodeWordW-1:0]                search_rsp_rdata_o
);

  localparam int unsigned LenW = ChipW + 1;
  localparam int unsigned SpanBlocksW = 24;
  localparam int unsigned CodeRateUsedW = 27;
  localparam int unsigned AdvanceW = CodeFracW + 6;
  localparam int unsigned RelAddrW = CodeAddrW + 1;
  localparam int unsigned SecLenW = SecW + 1;
  localparam int unsigned SlewDumpsW = 13;
  localparam int unsigned SkippedSumW = SkippedW + 1;

  // A block counts as overwritten one block before the ingest reaches its
  // slot again. The compute lanes read the block a few visit periods after
  // this check, and the ingest rewrites a slot from the moment it enters it.
  localparam int unsigned ReadableBehind = RingBlocks - 2;

  typedef enum logic [3:0] {
    PrepIdle,
    PrepBlock,
    PrepInit,
    PrepSpan,
    PrepCommand,
    PrepPhase,
    PrepVoidAdvance,
    PrepVoidStep,
    PrepVoidWrap,
    PrepOut
  } prep_state_e;

  prep_state_e state_q;
  prep_state_e state_d;

  logic active_q;
  visit_t visit_q;
  nco_t nco;
  nco_t nco_d;
  block_t fill_block_q;
  block_t first_block_q;
  block_t next_block_q;
  block_t ahead;
  logic noop_q;
  logic span_q;
  logic [SpanBlocksW-1:0] blocks_q;
  logic span_start_q;
  logic readable_q;
  logic [ChipW-1:0] chip_mod_q;
  logic [ChipW-1:0] chip_mod_d;
  logic carry_q;
  logic [LenW-1:0] chip_sum_q;
  logic [LenW-1:0] mod_sum_q;
  logic [1:0] dump_wrap_q;
  logic [SecW-1:0] slew_sec_q;
  logic [EpochW-1:0] slew_epoch_q;
  logic [SkippedSumW-1:0] slew_skipped_q;
  logic [AdvanceW-1:0] advance_q;
  logic [LenW-1:0] chip_total_q;
  logic [AdvanceW-1:0] void_code_q;
  logic [CarrPhaseW-1:0] void_phase_q;
  logic signed [CarrFreqW-1:0] void_rate_q;

  logic [LenW-1:0] len;
  logic [LenW-1:0] dump_len;
  logic [CodeRateUsedW-1:0] code_rate;
  logic accept;

  // Span unit
  logic span_done;
  logic [ChipW-1:0] span_chip;
  logic [CodeFracW-1:0] span_frac;
  logic [SecW-1:0] span_sec;
  logic span_crossed;
  logic [EpochW-1:0] span_epoch;
  logic [SkippedW-1:0] span_skipped;
  logic [ChipW-1:0] span_chip_mod;
  logic [ChipW-1:0] span_start_mod;
  logic [CarrPhaseW-1:0] span_phase;
  logic signed [CarrFreqW-1:0] span_freq;
  logic [ChipW-1:0] slew_mod_len;
  logic [SecW-1:0] slew_sec;
  logic [ChipW-1:0] slew_mod_dump;
  logic signed [SlewDumpsW-1:0] slew_dumps;

  // Windows and code memory
  logic window_start;
  logic window_done;
  logic [WindowChips-1:0] pilot_window;
  logic [WindowChips-1:0] data_window;
  logic [2:0] sec_window;
  logic read_valid;
  logic read_ready;
  logic read_client;
  logic [RelAddrW-1:0] read_addr;
  logic read_rsp_valid;
  logic [CodeWordW-1:0] read_rsp_data;

  logic readable;
  logic overrun;
  logic short_start;
  logic [2:0] visit_blocks_q;
  logic [25:0] void_step;
  logic carr_apply;
  logic slew_apply;
  logic [CodeFracW:0] slewed;
  logic signed [CarrFreqW-1:0] rate_wide;
  logic [SkippedW-1:0] skipped_sum;
  logic [SecLenW-1:0] sec_len;
  logic [LenW-1:0] mod_sum;
  logic dump_wrap;
  logic [SecW-1:0] slew_sec_next;
  logic [SkippedSumW-1:0] slew_skipped_next;
  logic slew_crossed;
  logic slew_ahead;
  logic prep_valid_q;
  logic filling_q;
  logic prep_load;
  prep_t prep_q;
  prep_t prep_d;

  assign nco = visit_q.nco;
  assign len = LenW'(visit_q.cfg.prim_len_m1) + 1'b1;
  assign dump_len = LenW'(visit_q.cfg.dump_len_m1) + 1'b1;
  assign sec_len = SecLenW'(visit_q.cfg.sec_len_m1) + 1'b1;
  assign code_rate = visit_q.ctl.code_rate[CodeRateUsedW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign visit_ready_o = active_q && state_q == PrepIdle;
  assign accept = visit_valid_i && visit_ready_o;

  // Ring check of blocks b0 .. b1
  // The fill block is taken one cycle late to keep the ingest's output off
  // this subtraction. The visit was posted several cycles before this check,
  // and the one-block margin below covers the extra cycle.
  always_ff @(posedge clk_i) begin
    fill_block_q <= fill_block_i;
  end

  always_comb begin
    block_t behind;
    logic [11:0] low;
    logic [3:0] slot;

    behind = fill_block_q - visit_q.block;
    readable = behind != '0 && behind <= block_t'(ReadableBehind) + 1'b1 - block_t'(visit_blocks_q);
    for (int unsigned j = 0; j < 4; j++) begin
      low  = visit_q.block[11:0] - 12'(j);
      slot = low[3:0];
      if (j == 0 || 3'(j) < visit_blocks_q) begin
        if (blk_tag_i[slot] != low[11:4] || blk_void_i[slot]) begin
          readable = 1'b0;
        end
      end
    end
  end

  // Next NCO state
  // The init visit takes its frequency and code phase from the context, so it
  // consumes both pending bits without a command.
  assign void_step = visit_q.cfg.decim ? nco.carr_freq[39:14] : {nco.carr_freq[39:16], 2'b0};
  assign carr_apply = visit_q.ctl.carr_pending && !visit_q.init;
  assign slew_apply = visit_q.ctl.slew_pending && !visit_q.init;
  assign slewed = {1'b0, nco.code_frac} + {1'b0, visit_q.ctl.slew[15:0], 16'b0};
  assign rate_wide = {
    {(CarrFreqW - CarrRateW) {visit_q.ctl.carr_rate[CarrRateW-1]}}, visit_q.ctl.carr_rate
  };

  always_comb begin
    logic [LenW-1:0] total;
    logic [LenW-1:0] mod_total;
    logic [5:0] advance_chips;

    nco_d = nco;
    chip_mod_d = chip_mod_q;
    total = '0;
    mod_total = '0;
    advance_chips = advance_q[AdvanceW-1:CodeFracW];

    unique case (state_q)
      PrepInit: begin
        if (visit_q.init) begin
          nco_d = '0;
          nco_d.carr_phase = visit_q.cfg.init_carr;
          nco_d.carr_freq = visit_q.ctl.carr_freq;
          nco_d.code_chip = visit_q.cfg.init_chip;
          nco_d.code_frac = visit_q.cfg.init_frac;
          nco_d.sec_index = visit_q.cfg.init_sec;
          nco_d.next_block = visit_q.cfg.start_block;
          nco_d.taps_n = visit_q.cfg.taps_n;
        end
      end

      PrepSpan: begin
        if (span_done) begin
          if (visit_q.init) begin
            nco_d.epoch_invalid = !(span_start_mod == '0 && nco.code_frac == '0);
          end
          chip_mod_d = span_start_mod;
          if (span_q) begin
            nco_d.code_chip = span_chip;
            nco_d.code_frac = span_frac;
            nco_d.sec_index = span_sec;
            nco_d.carr_phase = span_phase;
            nco_d.carr_freq = span_freq;
            chip_mod_d = span_chip_mod;
            nco_d.epoch_invalid = 1'b1;
            nco_d.epoch_span = 1'b1;
            if (span_crossed) begin
              nco_d.epoch = span_epoch;
              nco_d.acc = '0;
              nco_d.epoch_sat = 1'b0;
              nco_d.taps_n = visit_q.cfg.taps_n;
              nco_d.skipped = span_skipped;
            end
          end
        end
      end

      // Commands
      PrepCommand: begin
        if (carr_apply) begin
          nco_d.carr_freq = visit_q.ctl.carr_freq;
        end
        if (slew_apply) begin
          nco_d.code_frac = slewed[CodeFracW-1:0];
          nco_d.epoch_invalid = 1'b1;
        end
      end

      // Slewed code phase, with the periods and epochs the slew crossed
      PrepPhase: begin
        total = chip_sum_q + LenW'(carry_q);
        mod_total = mod_sum_q + LenW'(carry_q);
        nco_d.code_chip = ChipW'(total >= len ? total - len : total);
        chip_mod_d = ChipW'(dump_wrap ? mod_total - dump_len : mod_total);
        if (slew_apply) begin
          nco_d.sec_index = total >= len ? slew_sec_next : slew_sec_q;
          if (slew_crossed) begin
            nco_d.epoch = dump_wrap ? slew_epoch_q + 1'b1 : slew_epoch_q;
            nco_d.acc = '0;
            nco_d.epoch_sat = 1'b0;
            nco_d.taps_n = visit_q.cfg.taps_n;
          end
          if (slew_ahead) begin
            nco_d.skipped = slew_skipped_next[SkippedW] ? '1 : SkippedW'(slew_skipped_next);
          end
        end
      end

      // Void visit: a span of m blocks, at most one boundary
      PrepVoidStep: begin
        mod_total = LenW'(chip_mod_q) + LenW'(advance_chips);
        nco_d.code_frac = advance_q[CodeFracW-1:0];
        nco_d.carr_phase = nco.carr_phase + void_phase_q;
        nco_d.carr_freq = nco.carr_freq + void_rate_q;
        nco_d.next_block = visit_q.block + 1'b1;
        nco_d.epoch_invalid = 1'b1;
        nco_d.epoch_span = 1'b1;
        chip_mod_d = ChipW'(mod_total);
        if (mod_total >= dump_len) begin
          chip_mod_d = ChipW'(mod_total - dump_len);
          nco_d.epoch = nco.epoch + 1'b1;
          nco_d.acc = '0;
          nco_d.epoch_sat = 1'b0;
          nco_d.taps_n = visit_q.cfg.taps_n;
          nco_d.skipped = skipped_sum;
        end
      end

      PrepVoidWrap: begin
        if (chip_total_q >= len) begin
          nco_d.code_chip = ChipW'(chip_total_q - len);
          nco_d.sec_index = nco.sec_index == visit_q.cfg.sec_len_m1 ? '0 : nco.sec_index + 1'b1;
        end else begin
          nco_d.code_chip = ChipW'(chip_total_q);
        end
      end

      default: ;
    endcase
  end

  // Epoch dropped by a void visit, saturating
  assign skipped_sum = &nco.skipped ? nco.skipped : nco.skipped + 1'b1;

  // Slew across periods and epochs
  // The slew moves the secondary index by its whole periods and the epoch
  // count by the boundaries X it crosses, floor(w / D) plus one more when the
  // chip wraps modulo D. Only a forward X adds to the skipped count. The wrap
  // modulo D is found a cycle ahead for either fraction carry, to keep the
  // carry add off the accumulator clear.
  assign mod_sum = slew_apply ? LenW'(chip_mod_q) + LenW'(slew_mod_dump) : LenW'(chip_mod_q);
  assign dump_wrap = dump_wrap_q[carry_q];
  assign slew_sec_next = slew_sec_q == visit_q.cfg.sec_len_m1 ? '0 : slew_sec_q + 1'b1;
  assign slew_skipped_next = slew_skipped_q + SkippedSumW'(dump_wrap);
  assign slew_crossed = dump_wrap ? slew_dumps != '1 : slew_dumps != '0;
  assign slew_ahead = !slew_dumps[SlewDumpsW-1] && (dump_wrap || slew_dumps != '0);

  // Tracking settings carried by every dump
  trk_cfg_t visit_trk;

  always_comb begin
    visit_trk.boc = visit_q.cfg.boc;
    visit_trk.pilot = visit_q.cfg.pilot;
    visit_trk.dump_len_m1 = visit_q.cfg.dump_len_m1;
    visit_trk.coh_k = visit_q.cfg.coh_k;
    visit_trk.coh_offset = visit_q.cfg.coh_offset;
    visit_trk.loop = visit_q.cfg.loop;
    visit_trk.loop_bw = visit_q.cfg.loop_bw;
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PrepIdle: begin
        if (accept) begin
          state_d = PrepBlock;
        end
      end
      PrepBlock: state_d = PrepInit;
      PrepInit: state_d = PrepSpan;
      PrepSpan: begin
        if (span_done) begin
          state_d = PrepCommand;
        end
      end
      PrepCommand: state_d = PrepPhase;
      PrepPhase: state_d = noop_q || readable_q ? PrepOut : PrepVoidAdvance;
      PrepVoidAdvance: state_d = PrepVoidStep;
      PrepVoidStep: state_d = PrepVoidWrap;
      PrepVoidWrap: state_d = PrepOut;
      PrepOut: begin
        if (prep_load) begin
          state_d = PrepIdle;
        end
      end
      default: state_d = PrepIdle;
    endcase
  end

  // Blocks from b0 to the channel's next block, negative for a no-op. A short
  // visit starts at the next block when that lies one to three blocks into
  // the group.
  assign ahead = first_block_q - next_block_q;
  assign short_start = visit_q.short_group && visit_q.cfg.decim &&
      ahead[BlockW-1:2] == '1 && ahead[1:0] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PrepIdle;
      noop_q <= 1'b0;
      span_q <= 1'b0;
      visit_blocks_q <= 3'd1;
      readable_q <= 1'b0;
      span_start_q <= 1'b0;
      prep_valid_q <= 1'b0;
      filling_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == PrepInit) begin
        noop_q <= ahead[BlockW-1] && !short_start;
        span_q <= !ahead[BlockW-1] && ahead != '0;
        visit_blocks_q <= !visit_q.cfg.decim ? 3'd1 : short_start ? {1'b0, ahead[1:0]} : 3'd4;
      end
      if (state_q == PrepCommand) begin
        readable_q <= readable;
      end
      span_start_q <= state_q == PrepInit;
      if (prep_load) begin
        prep_valid_q <= prep_d.mode != VisitCompute;
        filling_q <= prep_d.mode == VisitCompute;
      end else if (window_done) begin
        prep_valid_q <= 1'b1;
        filling_q <= 1'b0;
      end else if (prep_ready_i) begin
        prep_valid_q <= 1'b0;
      end
    end
  end

  // Visit and working registers
  always_ff @(posedge clk_i) begin
    if (accept) begin
      visit_q <= visit_i;
    end else begin
      visit_q.nco <= nco_d;
    end
    chip_mod_q <= chip_mod_d;

    // b0 is three blocks before the visit's block for a decimated group. We
    // take it and the channel's next block from the registered visit a cycle
    // after the accept, to keep the visit port and the state muxes off the
    // subtraction in PrepInit.
    if (state_q == PrepBlock) begin
      first_block_q <= visit_q.cfg.decim ? visit_q.block - block_t'(3) : visit_q.block;
      next_block_q  <= visit_q.init ? visit_q.cfg.start_block : visit_q.nco.next_block;
    end

    if (state_q == PrepInit) begin
      blocks_q <= ahead[SpanBlocksW-1:0];
    end

    if (state_q == PrepCommand) begin
      logic [SecLenW-1:0] sec_total;

      if (slew_apply) begin
        carry_q <= slewed[CodeFracW];
        chip_sum_q <= LenW'(nco.code_chip) + LenW'(slew_mod_len);
      end else begin
        carry_q <= 1'b0;
        chip_sum_q <= LenW'(nco.code_chip);
      end
      mod_sum_q <= mod_sum;
      dump_wrap_q[0] <= mod_sum >= dump_len;
      dump_wrap_q[1] <= mod_sum >= LenW'(visit_q.cfg.dump_len_m1);

      // Slew bases before the wrap, used only when a slew is applied
      sec_total = SecLenW'(nco.sec_index) + SecLenW'(slew_sec);
      slew_sec_q <= SecW'(sec_total >= sec_len ? sec_total - sec_len : sec_total);
      slew_epoch_q <= nco.epoch + EpochW'(slew_dumps);
      slew_skipped_q <= SkippedSumW'(nco.skipped) + SkippedSumW'(slew_dumps[SlewDumpsW-2:0]);
    end

    // A void visit of K blocks moves the code by 256 K C and the phase by
    // 64 K S (decimated) or 256 S (full rate), all products with K of 1 to 4
    if (state_q == PrepPhase) begin
      void_code_q <= AdvanceW'(code_rate) * AdvanceW'(visit_blocks_q) << 8;
    end
    if (state_q == PrepVoidAdvance) begin
      advance_q <= AdvanceW'(nco.code_frac) + void_code_q;
      void_phase_q <= {void_step, 6'b0} * CarrPhaseW'(visit_blocks_q);
      void_rate_q <= rate_wide * $signed({1'b0, visit_blocks_q});
    end
    if (state_q == PrepVoidStep) begin
      chip_total_q <= LenW'(nco.code_chip) + LenW'(advance_q[AdvanceW-1:CodeFracW]);
    end

    // Windows land in the output register when their reads are done
    if (prep_load) begin
      prep_q <= prep_d;
    end else if (window_done) begin
      prep_q.pilot_window <= pilot_window;
      prep_q.data_window  <= data_window;
      prep_q.sec_window   <= sec_window;
    end
  end

  // Output record
  always_comb begin
    prep_d = '0;
    prep_d.chan = visit_q.chan;
    prep_d.client = visit_q.client;
    prep_d.gen = visit_q.gen;
    prep_d.block = visit_q.block;
    prep_d.decim = visit_q.cfg.decim;
    prep_d.boc = visit_q.cfg.boc;
    if (noop_q) begin
      prep_d.mode = VisitNoop;
    end else if (readable_q) begin
      prep_d.mode = VisitCompute;
    end else begin
      prep_d.mode = VisitVoid;
    end
    prep_d.spanned = span_q;
    prep_d.blocks = visit_blocks_q;
    prep_d.tick = visit_q.tick;
    prep_d.tick_offset = visit_q.tick_offset;
    prep_d.prim_len_m1 = visit_q.cfg.prim_len_m1;
    prep_d.sec_len_m1 = visit_q.cfg.sec_len_m1;
    prep_d.dump_len_m1 = visit_q.cfg.dump_len_m1;
    prep_d.taps_n = visit_q.cfg.taps_n;
    prep_d.rec_raw = visit_q.cfg.rec_raw;
    prep_d.trk = visit_trk;
    prep_d.carr_rate = visit_q.ctl.carr_rate;
    prep_d.code_rate = visit_q.ctl.code_rate;
    prep_d.carr_step = visit_q.cfg.decim ? nco.carr_freq[45:14] : nco.carr_freq[47:16];
    prep_d.code_step = CodeFracW'(code_rate) << (visit_q.cfg.decim ? 2 : 0);
    prep_d.chips_to_boundary = dump_len - LenW'(chip_mod_q);
    prep_d.chips_to_wrap = len - LenW'(nco.code_chip);
    prep_d.nco = nco;
  end

  sx_corr_span u_span (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (span_start_q),
      .span_i          (span_q),
      .decim_i         (visit_q.cfg.decim),
      .blocks_i        (blocks_q),
      .code_rate_i     (code_rate),
      .chip_i          (nco.code_chip),
      .frac_i          (nco.code_frac),
      .sec_i           (nco.sec_index),
      .prim_len_m1_i   (visit_q.cfg.prim_len_m1),
      .sec_len_m1_i    (visit_q.cfg.sec_len_m1),
      .dump_len_m1_i   (visit_q.cfg.dump_len_m1),
      .carr_phase_i    (nco.carr_phase),
      .carr_freq_i     (nco.carr_freq),
      .carr_rate_i     (visit_q.ctl.carr_rate),
      .slew_chips_i    (visit_q.ctl.slew[SlewW-1-:16]),
      .epoch_i         (nco.epoch),
      .skipped_i       (nco.skipped),
      .done_o          (span_done),
      .chip_o          (span_chip),
      .frac_o          (span_frac),
      .sec_o           (span_sec),
      .crossed_o       (span_crossed),
      .epoch_o         (span_epoch),
      .skipped_o       (span_skipped),
      .chip_mod_dump_o (span_chip_mod),
      .start_mod_dump_o(span_start_mod),
      .carr_phase_o    (span_phase),
      .carr_freq_o     (span_freq),
      .slew_mod_len_o  (slew_mod_len),
      .slew_sec_o      (slew_sec),
      .slew_mod_dump_o (slew_mod_dump),
      .slew_dumps_o    (slew_dumps)
  );

  // The output register takes a visit once the previous one has left
  assign prep_load = state_q == PrepOut && !filling_q && (!prep_valid_q || prep_ready_i);
  assign window_start = prep_load && prep_d.mode == VisitCompute;

  sx_corr_window u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (window_start),
      .client_i        (visit_q.client),
      .chip_i          (nco.code_chip),
      .prim_len_m1_i   (visit_q.cfg.prim_len_m1),
      .prim_base_i     (visit_q.cfg.prim_base),
      .data_base_i     (visit_q.cfg.data_base),
      .sec_i           (nco.sec_index),
      .sec_len_m1_i    (visit_q.cfg.sec_len_m1),
      .sec_base_i      (visit_q.cfg.sec_base),
      .done_o          (window_done),
      .pilot_window_o  (pilot_window),
      .data_window_o   (data_window),
      .sec_window_o    (sec_window),
      .read_valid_o    (read_valid),
      .read_ready_i    (read_ready),
      .read_client_o   (read_client),
      .read_addr_o     (read_addr),
      .read_rsp_valid_i(read_rsp_valid),
      .read_rsp_data_i (read_rsp_data)
  );

  sx_corr_code_mem u_code_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .code_split_i      (part_i.code_split),
      .eng_req_valid_i   (read_valid),
      .eng_req_ready_o   (read_ready),
      .eng_req_client_i  (read_client),
      .eng_req_addr_i    (read_addr),
      .eng_rsp_valid_o   (read_rsp_valid),
      .eng_rsp_rdata_o   (read_rsp_data),
      .host_req_valid_i  (code_req_valid_i),
      .host_req_ready_o  (code_req_ready_o),
      .host_req_we_i     (code_req_we_i),
      .host_req_addr_i   (code_req_addr_i),
      .host_req_wdata_i  (code_req_wdata_i),
      .host_rsp_valid_o  (code_rsp_valid_o),
      .host_rsp_rdata_o  (code_rsp_rdata_o),
      .search_req_valid_i(search_req_valid_i),
      .search_req_ready_o(search_req_ready_o),
      .search_req_addr_i (search_req_addr_i),
      .search_rsp_valid_o(search_rsp_valid_o),
      .search_rsp_rdata_o(search_rsp_rdata_o)
  );

  // Only the code split is used here
  logic unused_part;
  assign unused_part = ^{part_i.locked, part_i.chan_split, part_i.quota0, part_i.quota1};

  assign prep_valid_o = prep_valid_q;
  assign prep_o = prep_q;

  // Overrun report
  // Every visit of a late round finds its blocks overwritten, so we report
  // b0 only when it is later than the last block reported. The blocks up to
  // one ring behind that one count as reported, which covers the b0 of a
  // decimated group three blocks before it. A slot that still holds b0 as
  // void means that a gap or restart took the block and the ingest has posted
  // its own event. A block whose post the scheduler lost goes out in the
  // slot of the next visit that has no report of its own.
  // We forget the last report once the fill is 2^31 blocks past it. No visit
  // can then find those blocks overwritten, and a block number that returns
  // after the 32-bit wrap is reported again.
  localparam int unsigned SlotW = $clog2(RingBlocks);

  block_t oldest_q;
  logic   overrun_q;
  logic   overrun_valid_q;
  logic   reported_q;
  block_t reported_block_q;
  logic   lost_pending_q;
  block_t lost_block_q;
  logic   own_report;
  logic   lost_report;
  block_t report_block_q;
  block_t reported_behind;

  always_comb begin
    block_t oldest_behind;
    block_t since_reported;
    logic [SlotW-1:0] slot;
    logic lost_to_gap;

    oldest_behind = fill_block_q - oldest_q;
    since_reported = reported_block_q - oldest_q;
    slot = oldest_q[SlotW-1:0];
    lost_to_gap = blk_void_i[slot] && blk_tag_i[slot] == oldest_q[SlotW+:BlockTagW];
    overrun = !oldest_behind[BlockW-1] && oldest_behind > block_t'(ReadableBehind) &&
        !lost_to_gap && (!reported_q || since_reported >= block_t'(RingBlocks));
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PrepInit) begin
      oldest_q <= short_start ? next_block_q : first_block_q;
    end
  end

  assign own_report  = state_q == PrepPhase && !noop_q && overrun_q;
  assign lost_report = state_q == PrepPhase && !own_report && lost_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
      overrun_valid_q <= 1'b0;
      reported_q <= 1'b0;
      reported_block_q <= '0;
      lost_pending_q <= 1'b0;
      lost_block_q <= '0;
      report_block_q <= '0;
    end else begin
      if (state_q == PrepCommand) begin
        overrun_q <= overrun;
      end
      overrun_valid_q <= state_q == PrepPhase && !noop_q && overrun_q;
      if (lost_report) begin
        overrun_valid_q <= 1'b1;
      end
      if (own_report) begin
        reported_q <= 1'b1;
        reported_block_q <= oldest_q;
        report_block_q <= oldest_q;
      end else if (reported_behind[BlockW-1]) begin
        reported_q <= 1'b0;
      end
      if (lost_report) begin
        report_block_q <= lost_block_q;
      end

      // Lost blocks come at least a block apart, so one register holds them
      if (lost_valid_i) begin
        lost_pending_q <= 1'b1;
        lost_block_q   <= lost_block_i;
      end else if (lost_report) begin
        lost_pending_q <= 1'b0;
      end
    end
  end

  assign reported_behind = fill_block_q - reported_block_q;

  assign overrun_valid_o = overrun_valid_q;
  assign overrun_block_o = report_block_q;

  `SX_ASSERT(OverrunOnlyVoid, state_q == PrepPhase && !noop_q && overrun_q |-> !readable_q)
  `SX_ASSERT(OverrunSpaced, overrun_valid_o |=> (!overrun_valid_o) [* OverrunSpacing - 1])
  `SX_ASSERT_KNOWN(OverrunValidKnown, overrun_valid_o)
  `SX_ASSERT(LostNotPending, lost_valid_i |-> !lost_pending_q)

  `SX_ASSERT(VisitHeld, visit_valid_i && !visit_ready_o |=> visit_valid_i && $stable(visit_i))
  `SX_ASSERT(PrepHeld, prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(prep_o))
  `SX_ASSERT(PrepModeKnown, prep_valid_o |-> !$isunknown(prep_o.mode)
                            && prep_o.mode inside {VisitCompute, VisitNoop, VisitVoid})
  `SX_ASSERT(PrepInBound, state_q == PrepInit |-> ##[1:24] state_q == PrepOut)
  `SX_ASSERT(NextBlockCurrent, state_q == PrepInit |-> next_block_q == nco_d.next_block)
  `SX_ASSERT(WindowsInBound, window_start |-> ##[1:18] window_done)
  `SX_ASSERT(FillingNotValid, filling_q |-> !prep_valid_q)
  `SX_ASSERT_KNOWN(VisitValidKnown, visit_valid_i)
  `SX_ASSERT_KNOWN(PrepReadyKnown, prep_ready_i)
  `SX_ASSERT_KNOWN(ReadyKnown, visit_ready_o)
  `SX_ASSERT_KNOWN(PrepValidKnown, prep_valid_o)

endmodule
