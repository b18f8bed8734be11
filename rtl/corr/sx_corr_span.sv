// Span advance of one channel and the modulo reductions every visit needs.
// Four pipelined multiply and add stages give the code position, carrier
// phase and frequency after K blocks, then radix-8 dividers reduce the code
// position modulo L and D, with the secondary index reduced digit by digit as
// the quotient of T / L comes out. Without a span only the small reductions
// run (chip mod D, the slew divided by L and D and its periods modulo Ls), and
// done_o follows start_i by seven cycles instead of fifteen. A span also adds
// the boundaries it crossed to the epoch count and, saturating, to the
// skipped count.

`include "sx_assert.svh"

module sx_corr_span
  import sx_pkg::*;
#(
    localparam int unsigned SpanBlocksW = 24,
    localparam int unsigned CodeRateUsedW = 27,
    localparam int unsigned CrossedW = 24,
    localparam int unsigned SlewDumpsW = 13
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic                            span_i,
    input  logic                            decim_i,
    input  logic        [  SpanBlocksW-1:0] blocks_i,
    input  logic        [CodeRateUsedW-1:0] code_rate_i,
    input  logic        [        ChipW-1:0] chip_i,
    input  logic        [    CodeFracW-1:0] frac_i,
    input  logic        [         SecW-1:0] sec_i,
    input  logic        [        ChipW-1:0] prim_len_m1_i,
    input  logic        [         SecW-1:0] sec_len_m1_i,
    input  logic        [        ChipW-1:0] dump_len_m1_i,
    input  logic        [   CarrPhaseW-1:0] carr_phase_i,
    input  logic signed [    CarrFreqW-1:0] carr_freq_i,
    input  logic signed [    CarrRateW-1:0] carr_rate_i,
    input  logic signed [             15:0] slew_chips_i,
    input  logic        [       EpochW-1:0] epoch_i,
    input  logic        [     SkippedW-1:0] skipped_i,
    output logic                            done_o,
    output logic        [        ChipW-1:0] chip_o,
    output logic        [    CodeFracW-1:0] frac_o,
    output logic        [         SecW-1:0] sec_o,
    output logic                            crossed_o,
    output logic        [       EpochW-1:0] epoch_o,
    output logic        [     SkippedW-1:0] skipped_o,
    output logic        [        ChipW-1:0] chip_mod_dump_o,
    output logic        [        ChipW-1:0] start_mod_dump_o,
    output logic        [   CarrPhaseW-1:0] carr_phase_o,
    output logic signed [    CarrFreqW-1:0] carr_freq_o,
    output logic        [        ChipW-1:0] slew_mod_len_o,
    output logic        [         SecW-1:0] slew_sec_o,
    output logic        [        ChipW-1:0] slew_mod_dump_o,
    output logic signed [   SlewDumpsW-1:0] slew_dumps_o
);

  localparam int unsigned LenW = ChipW + 1;
  localparam int unsigned SecLenW = SecW + 1;
  localparam int unsigned SlewChipW = 16;
  localparam int unsigned PositionW = 60;
  localparam int unsigned TotalW = PositionW - CodeFracW;
  localparam int unsigned PhaseProductW = 26;

  typedef enum logic [2:0] {
    SpanIdle,
    SpanPartial,
    SpanMultiply,
    SpanSum,
    SpanAdd,
    SpanDivide,
    SpanFinal
  } span_state_e;

  span_state_e state_q;
  span_state_e state_d;

  logic [LenW-1:0] len;
  logic [LenW-1:0] dump_len;
  logic [SecLenW-1:0] sec_len;
  logic [PhaseProductW-1:0] carr_step;
  logic slew_negative;
  logic [SlewChipW-1:0] slew_folded;

  // Operand replicas
  // K fans out to eleven multipliers, C to four and S to three, so each
  // multiplier reads its own copy of the part it needs, loaded at the start.
  // The copies are kept apart because synthesis would otherwise merge them.
  localparam int unsigned BlocksLowW = 16;
  localparam int unsigned BlocksHighW = SpanBlocksW - BlocksLowW;

  typedef enum logic [2:0] {
    LowKcLl,
    LowKcLh,
    LowKsLl,
    LowKsLh,
    LowKrLl,
    LowKrLh,
    NumLowProducts
  } low_product_e;

  typedef enum logic [2:0] {
    HighKcHl,
    HighKcHh,
    HighKsHl,
    HighKrHl,
    HighKrHh,
    NumHighProducts
  } high_product_e;

  localparam int unsigned RateLowW = 16;
  localparam int unsigned RateHighW = CodeRateUsedW - RateLowW;
  localparam int unsigned NumCodeProducts = 2;

  logic [NumLowProducts-1:0][BlocksLowW-1:0] blocks_low_rep_q;
  logic [NumHighProducts-1:0][BlocksHighW-1:0] blocks_high_rep_q;
  logic [NumCodeProducts-1:0][RateLowW-1:0] rate_low_rep_q;
  logic [NumCodeProducts-1:0][RateHighW-1:0] rate_high_rep_q;
  logic [NumCodeProducts-1:0][15:0] carr_rate_low_rep_q;
  logic [NumCodeProducts-1:0][15:0] carr_rate_high_rep_q;
  logic [15:0] step_ll_rep_q;
  logic [9:0] step_lh_rep_q;
  logic [9:0] step_hl_rep_q;

  // Partial products
  // A 16 x 16 multiply fills a whole cycle, so every product with sixteen
  // bits of K is formed from the two bytes of K and added up a cycle later.
  localparam int unsigned ByteW = 8;

  logic [23:0] kc_ll_low_q;
  logic [23:0] kc_ll_high_q;
  logic [18:0] kc_lh_low_q;
  logic [18:0] kc_lh_high_q;
  logic [23:0] ks_ll_low_q;
  logic [17:0] ks_ll_high_q;
  logic [23:0] kr_ll_low_q;
  logic [23:0] kr_ll_high_q;
  logic signed [24:0] kr_lh_low_q;
  logic signed [24:0] kr_lh_high_q;

  // Products
  logic [31:0] kc_ll_q;
  logic [26:0] kc_lh_q;
  logic [23:0] kc_hl_q;
  logic [18:0] kc_hh_q;
  logic [PhaseProductW-1:0] ks_ll_q;
  logic [9:0] ks_lh_q;
  logic [9:0] ks_hl_q;
  logic [31:0] kr_ll_q;
  logic signed [32:0] kr_lh_q;
  logic [23:0] kr_hl_q;
  logic signed [24:0] kr_hh_q;

  // Sums
  logic [PositionW-1:0] code_a_q;
  logic [27:0] code_b_q;
  logic [PhaseProductW-1:0] ks_q;
  logic [CarrFreqW-1:0] freq_a_q;
  logic signed [33:0] freq_b_q;

  // Span results before reduction
  logic [PositionW-1:0] position;
  logic [CodeFracW-1:0] position_frac_q;
  logic [CarrPhaseW-1:0] phase_q;
  logic [CarrFreqW-1:0] freq_q;

  logic small_load;
  logic big_load;
  logic chip_div_done;
  logic slew_len_done;
  logic slew_dump_done;
  logic len_div_done;
  logic dump_div_done;
  logic small_done;
  logic len_digit_valid;
  logic [2:0] len_digit;
  logic slew_digit_valid;
  logic [2:0] slew_digit;
  logic [4:0] unused_digit_valid;
  logic [4:0][2:0] unused_digit;
  logic unused_sec_done;
  logic unused_slew_sec_done;

  logic [8:0] chip_quotient;
  logic [LenW-1:0] chip_remainder;
  logic [11:0] slew_len_quotient;
  logic [LenW-1:0] slew_len_remainder;
  logic [11:0] slew_dump_quotient;
  logic [LenW-1:0] slew_dump_remainder;
  logic [CrossedW-1:0] len_quotient;
  logic [LenW-1:0] len_remainder;
  logic [CrossedW-1:0] dump_quotient;
  logic [LenW-1:0] dump_remainder;
  logic [CrossedW-1:0] sec_quotient;
  logic [SecLenW-1:0] sec_remainder;
  logic [CrossedW-1:0] slew_sec_quotient;
  logic [SecLenW-1:0] slew_sec_remainder;

  logic [SecLenW-1:0] sec_sum;
  logic [ChipW-1:0] slew_mod_len;
  logic [SecW-1:0] slew_sec;
  logic [ChipW-1:0] slew_mod_dump;

  logic done_q;
  logic [ChipW-1:0] chip_q;
  logic [CodeFracW-1:0] frac_q;
  logic [SecW-1:0] sec_q;
  logic [EpochW-1:0] epoch_base_q;
  logic [CrossedW:0] skipped_base_q;
  logic crossed_any_q;
  logic [EpochW-1:0] epoch_q;
  logic [SkippedW-1:0] skipped_q;
  logic [ChipW-1:0] chip_mod_dump_q;
  logic [ChipW-1:0] start_mod_dump_q;
  logic [CarrPhaseW-1:0] carr_phase_q;
  logic [CarrFreqW-1:0] carr_freq_q;
  logic [ChipW-1:0] slew_mod_len_q;
  logic [SecW-1:0] slew_sec_q;
  logic [ChipW-1:0] slew_mod_dump_q;
  logic signed [SlewDumpsW-1:0] slew_dumps_q;

  // Lengths and operands
  assign len = LenW'(prim_len_m1_i) + 1'b1;
  assign dump_len = LenW'(dump_len_m1_i) + 1'b1;
  assign sec_len = SecLenW'(sec_len_m1_i) + 1'b1;

  // M is 256 K or 64 K, so only the low 26 bits of S reach the phase
  assign carr_step = decim_i ? carr_freq_i[39:14] : carr_freq_i[41:16];

  // A negative slew w is divided as -w - 1 (its ones' complement), which
  // gives floor(w / L) as the ones' complement of the quotient and w mod L as
  // L - 1 minus the remainder, with no add in front of the dividers.
  assign slew_negative = slew_chips_i[SlewChipW-1];
  assign slew_folded = slew_chips_i ^ {SlewChipW{slew_negative}};

  // Control
  assign small_load = state_q == SpanIdle && start_i;
  assign big_load = state_q == SpanAdd;
  assign small_done = chip_div_done && slew_len_done && slew_dump_done;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SpanIdle: begin
        if (start_i) begin
          state_d = span_i ? SpanPartial : SpanDivide;
        end
      end
      SpanPartial: state_d = SpanMultiply;
      SpanMultiply: state_d = SpanSum;
      SpanSum: state_d = SpanAdd;
      SpanAdd: state_d = SpanDivide;
      SpanDivide: begin
        if (small_done && (!span_i || (len_div_done && dump_div_done))) begin
          state_d = SpanFinal;
        end
      end
      SpanFinal: state_d = SpanIdle;
      default: state_d = SpanIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SpanIdle;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= state_q == SpanFinal;
    end
  end

  for (genvar product = 0; product < NumLowProducts; product++) begin : gen_blocks_low_rep
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (small_load) begin
        blocks_low_rep_q[product] <= blocks_i[BlocksLowW-1:0];
      end
    end
  end

  for (genvar product = 0; product < NumHighProducts; product++) begin : gen_blocks_high_rep
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (small_load) begin
        blocks_high_rep_q[product] <= blocks_i[SpanBlocksW-1:BlocksLowW];
      end
    end
  end

  // One copy of each half of C for the low half of K, one for the high half
  for (genvar product = 0; product < NumCodeProducts; product++) begin : gen_rate_rep
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (small_load) begin
        rate_low_rep_q[product]  <= code_rate_i[RateLowW-1:0];
        rate_high_rep_q[product] <= code_rate_i[CodeRateUsedW-1:RateLowW];
      end
    end
  end

  // The same for R
  for (genvar product = 0; product < NumCodeProducts; product++) begin : gen_carr_rate_rep
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (small_load) begin
        carr_rate_low_rep_q[product]  <= carr_rate_i[15:0];
        carr_rate_high_rep_q[product] <= carr_rate_i[31:16];
      end
    end
  end

  // One copy of S for each phase multiply
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (small_load) begin
      step_ll_rep_q <= carr_step[15:0];
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (small_load) begin
      step_lh_rep_q <= carr_step[25:16];
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (small_load) begin
      step_hl_rep_q <= carr_step[9:0];
    end
  end

  // Signed operands of the R products
  logic signed [ByteW:0] kr_lh_blocks_low;
  logic signed [ByteW:0] kr_lh_blocks_high;
  logic signed [BlocksHighW:0] kr_hh_blocks;
  logic signed [15:0] kr_lh_rate;
  logic signed [15:0] kr_hh_rate;

  assign kr_lh_blocks_low = {1'b0, blocks_low_rep_q[LowKrLh][ByteW-1:0]};
  assign kr_lh_blocks_high = {1'b0, blocks_low_rep_q[LowKrLh][BlocksLowW-1:ByteW]};
  assign kr_hh_blocks = {1'b0, blocks_high_rep_q[HighKrHh]};
  assign kr_lh_rate = carr_rate_high_rep_q[0];
  assign kr_hh_rate = carr_rate_high_rep_q[1];

  // Partial product stage
  always_ff @(posedge clk_i) begin
    if (state_q == SpanPartial) begin
      kc_ll_low_q <= blocks_low_rep_q[LowKcLl][ByteW-1:0] * rate_low_rep_q[0];
      kc_ll_high_q <= blocks_low_rep_q[LowKcLl][BlocksLowW-1:ByteW] * rate_low_rep_q[0];
      kc_lh_low_q <= blocks_low_rep_q[LowKcLh][ByteW-1:0] * rate_high_rep_q[0];
      kc_lh_high_q <= blocks_low_rep_q[LowKcLh][BlocksLowW-1:ByteW] * rate_high_rep_q[0];
      kc_hl_q <= blocks_high_rep_q[HighKcHl] * rate_low_rep_q[1];
      kc_hh_q <= blocks_high_rep_q[HighKcHh] * rate_high_rep_q[1];
      ks_ll_low_q <= blocks_low_rep_q[LowKsLl][ByteW-1:0] * step_ll_rep_q;
      // Only the low 26 bits of K S are kept, so 18 bits of the upper byte do
      ks_ll_high_q <= 18'(blocks_low_rep_q[LowKsLl][BlocksLowW-1:ByteW] * step_ll_rep_q);
      // The cross terms of K S only reach bits 25:16, so ten bits of each do
      ks_lh_q <= 10'(blocks_low_rep_q[LowKsLh][9:0] * step_lh_rep_q);
      ks_hl_q <= 10'(blocks_high_rep_q[HighKsHl] * step_hl_rep_q);
      kr_ll_low_q <= blocks_low_rep_q[LowKrLl][ByteW-1:0] * carr_rate_low_rep_q[0];
      kr_ll_high_q <= blocks_low_rep_q[LowKrLl][BlocksLowW-1:ByteW] * carr_rate_low_rep_q[0];
      kr_lh_low_q <= kr_lh_blocks_low * kr_lh_rate;
      kr_lh_high_q <= kr_lh_blocks_high * kr_lh_rate;
      kr_hl_q <= blocks_high_rep_q[HighKrHl] * carr_rate_low_rep_q[1];
      kr_hh_q <= kr_hh_blocks * kr_hh_rate;
    end
  end

  // Multiply stage: the bytes of K put together
  always_ff @(posedge clk_i) begin
    if (state_q == SpanMultiply) begin
      kc_ll_q <= 32'(kc_ll_low_q) + (32'(kc_ll_high_q) << ByteW);
      kc_lh_q <= 27'(kc_lh_low_q) + (27'(kc_lh_high_q) << ByteW);
      ks_ll_q <= PhaseProductW'(ks_ll_low_q) + (PhaseProductW'(ks_ll_high_q) << ByteW);
      kr_ll_q <= 32'(kr_ll_low_q) + (32'(kr_ll_high_q) << ByteW);
      kr_lh_q <= 33'(kr_lh_low_q) + (33'(kr_lh_high_q) <<< ByteW);
    end
  end

  // Sum stage
  always_ff @(posedge clk_i) begin
    if (state_q == SpanSum) begin
      code_a_q <= PositionW'({chip_i, frac_i}) + (PositionW'({kc_hh_q, kc_ll_q}) << 8);
      code_b_q <= 28'(kc_lh_q) + 28'(kc_hl_q);
      ks_q <= ks_ll_q + {ks_lh_q + ks_hl_q, 16'b0};
      freq_a_q <= carr_freq_i + CarrFreqW'({kr_hh_q, kr_ll_q});
      freq_b_q <= 34'(kr_lh_q) + 34'($signed({1'b0, kr_hl_q}));
    end
  end

  // Add stage: code position T * 2^32 + f, phase and frequency after the span
  // The dividers load T straight from the add, which saves a cycle over
  // registering it first.
  assign position = code_a_q + (PositionW'(code_b_q) << 24);

  always_ff @(posedge clk_i) begin
    if (state_q == SpanAdd) begin
      position_frac_q <= position[CodeFracW-1:0];
      phase_q <= carr_phase_i + (decim_i ? {ks_q, 6'b0} : {ks_q[23:0], 8'b0});
      freq_q <= freq_a_q + (CarrFreqW'(freq_b_q) <<< 16);
    end
  end

  // Small reductions, started with the visit
  sx_corr_div #(
      .DividendW(ChipW),
      .DivisorW (LenW),
      .PreW     (5)
  ) u_chip_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (small_load),
      .dividend_i   (chip_i),
      .divisor_i    (dump_len),
      .step_i       (1'b0),
      .digit_i      (3'b0),
      .done_o       (chip_div_done),
      .digit_valid_o(unused_digit_valid[0]),
      .digit_o      (unused_digit[0]),
      .quotient_o   (chip_quotient),
      .remainder_o  (chip_remainder)
  );

  sx_corr_div #(
      .DividendW(SlewChipW),
      .DivisorW (LenW),
      .PreW     (6)
  ) u_slew_len_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (small_load),
      .dividend_i   (slew_folded),
      .divisor_i    (len),
      .step_i       (1'b0),
      .digit_i      (3'b0),
      .done_o       (slew_len_done),
      .digit_valid_o(slew_digit_valid),
      .digit_o      (slew_digit),
      .quotient_o   (slew_len_quotient),
      .remainder_o  (slew_len_remainder)
  );

  sx_corr_div #(
      .DividendW(SlewChipW),
      .DivisorW (LenW),
      .PreW     (5)
  ) u_slew_dump_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (small_load),
      .dividend_i   (slew_folded),
      .divisor_i    (dump_len),
      .step_i       (1'b0),
      .digit_i      (3'b0),
      .done_o       (slew_dump_done),
      .digit_valid_o(unused_digit_valid[1]),
      .digit_o      (unused_digit[1]),
      .quotient_o   (slew_dump_quotient),
      .remainder_o  (slew_dump_remainder)
  );

  // Span reductions of T
  sx_corr_div #(
      .DividendW(TotalW),
      .DivisorW (LenW),
      .PreW     (6)
  ) u_len_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (big_load),
      .dividend_i   (position[PositionW-1:CodeFracW]),
      .divisor_i    (len),
      .step_i       (1'b0),
      .digit_i      (3'b0),
      .done_o       (len_div_done),
      .digit_valid_o(len_digit_valid),
      .digit_o      (len_digit),
      .quotient_o   (len_quotient),
      .remainder_o  (len_remainder)
  );

  sx_corr_div #(
      .DividendW(TotalW),
      .DivisorW (LenW),
      .PreW     (5)
  ) u_dump_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (big_load),
      .dividend_i   (position[PositionW-1:CodeFracW]),
      .divisor_i    (dump_len),
      .step_i       (1'b0),
      .digit_i      (3'b0),
      .done_o       (dump_div_done),
      .digit_valid_o(unused_digit_valid[2]),
      .digit_o      (unused_digit[2]),
      .quotient_o   (dump_quotient),
      .remainder_o  (dump_remainder)
  );

  // floor(T / L) mod Ls, one quotient digit of T / L per step
  sx_corr_div #(
      .DividendW(CrossedW),
      .DivisorW (SecLenW),
      .PreW     (1),
      .Stream   (1'b1)
  ) u_sec_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (big_load),
      .dividend_i   ('0),
      .divisor_i    (sec_len),
      .step_i       (len_digit_valid),
      .digit_i      (len_digit),
      .done_o       (unused_sec_done),
      .digit_valid_o(unused_digit_valid[3]),
      .digit_o      (unused_digit[3]),
      .quotient_o   (sec_quotient),
      .remainder_o  (sec_remainder)
  );

  // Periods of the slew modulo Ls, one quotient digit of the slew over L per
  // step. The last digit lands in the cycle before SpanFinal even without a
  // span.
  sx_corr_div #(
      .DividendW(CrossedW),
      .DivisorW (SecLenW),
      .PreW     (1),
      .Stream   (1'b1)
  ) u_slew_sec_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (small_load),
      .dividend_i   ('0),
      .divisor_i    (sec_len),
      .step_i       (slew_digit_valid),
      .digit_i      (slew_digit),
      .done_o       (unused_slew_sec_done),
      .digit_valid_o(unused_digit_valid[4]),
      .digit_o      (unused_digit[4]),
      .quotient_o   (slew_sec_quotient),
      .remainder_o  (slew_sec_remainder)
  );

  // Final reductions
  assign sec_sum = SecLenW'(sec_i) + sec_remainder;

  // Slew w as floor(w / L) mod Ls, w mod L, w mod D and floor(w / D)
  assign slew_mod_len = slew_negative ? ChipW'(prim_len_m1_i - ChipW'(slew_len_remainder)) :
      ChipW'(slew_len_remainder);
  assign slew_sec = slew_negative ? SecW'(sec_len_m1_i - SecW'(slew_sec_remainder)) :
      SecW'(slew_sec_remainder);
  assign slew_mod_dump = slew_negative ? ChipW'(dump_len_m1_i - ChipW'(slew_dump_remainder)) :
      ChipW'(slew_dump_remainder);

  always_ff @(posedge clk_i) begin
    if (state_q == SpanFinal) begin
      start_mod_dump_q <= ChipW'(chip_remainder);
      slew_mod_len_q   <= slew_mod_len;
      slew_sec_q       <= slew_sec;
      slew_mod_dump_q  <= slew_mod_dump;
      slew_dumps_q     <= {slew_negative, slew_dump_quotient ^ {(SlewDumpsW - 1) {slew_negative}}};
      if (span_i) begin
        chip_q <= ChipW'(len_remainder);
        frac_q <= position_frac_q;
        sec_q <= SecW'(sec_sum >= sec_len ? sec_sum - sec_len : sec_sum);
        chip_mod_dump_q <= ChipW'(dump_remainder);
        carr_phase_q <= phase_q;
        carr_freq_q <= freq_q;
      end else begin
        chip_q <= chip_i;
        frac_q <= frac_i;
        sec_q <= sec_i;
        chip_mod_dump_q <= ChipW'(chip_remainder);
        carr_phase_q <= carr_phase_i;
        carr_freq_q <= carr_freq_i;
      end
    end
  end

  // Boundaries crossed
  // floor(c0 / D) is known well before floor(T / D), so it is taken off the
  // counts first and the final cycle holds one add.
  always_ff @(posedge clk_i) begin
    if (state_q == SpanDivide && chip_div_done) begin
      epoch_base_q   <= epoch_i - EpochW'(chip_quotient);
      skipped_base_q <= (CrossedW + 1)'(skipped_i) - (CrossedW + 1)'(chip_quotient);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SpanFinal) begin
      if (span_i) begin
        logic [CrossedW:0] skipped_total;

        skipped_total = skipped_base_q + (CrossedW + 1)'(dump_quotient);
        crossed_any_q <= dump_quotient != CrossedW'(chip_quotient);
        epoch_q <= epoch_base_q + EpochW'(dump_quotient);
        skipped_q <= skipped_total[CrossedW:SkippedW] != '0 ? '1 : SkippedW'(skipped_total);
      end else begin
        crossed_any_q <= 1'b0;
        epoch_q <= epoch_i;
        skipped_q <= skipped_i;
      end
    end
  end

  assign done_o = done_q;
  assign chip_o = chip_q;
  assign frac_o = frac_q;
  assign sec_o = sec_q;
  assign crossed_o = crossed_any_q;
  assign epoch_o = epoch_q;
  assign skipped_o = skipped_q;
  assign chip_mod_dump_o = chip_mod_dump_q;
  assign start_mod_dump_o = start_mod_dump_q;
  assign carr_phase_o = carr_phase_q;
  assign carr_freq_o = $signed(carr_freq_q);
  assign slew_mod_len_o = slew_mod_len_q;
  assign slew_sec_o = slew_sec_q;
  assign slew_mod_dump_o = slew_mod_dump_q;
  assign slew_dumps_o = slew_dumps_q;

  // Outputs of the dividers that the span does not need
  logic unused_outputs;
  assign unused_outputs = ^{slew_len_quotient, slew_sec_quotient, sec_quotient, len_quotient,
                            unused_digit_valid, unused_digit, unused_sec_done,
                            unused_slew_sec_done, slew_sec_remainder[SecW],
                            slew_len_remainder[ChipW], slew_dump_remainder[ChipW],
                            chip_remainder[ChipW], len_remainder[ChipW], dump_remainder[ChipW]};

  `SX_ASSERT(NoStartWhileBusy, start_i |-> state_q == SpanIdle)
  `SX_ASSERT(OperandsHeld, state_q != SpanIdle |-> $stable
                           ({span_i, decim_i, blocks_i, code_rate_i, chip_i, frac_i, sec_i,
                             prim_len_m1_i, sec_len_m1_i, dump_len_m1_i, carr_phase_i, carr_freq_i,
                             carr_rate_i, slew_chips_i, epoch_i, skipped_i}))
  `SX_ASSERT(SpanResultsHeld, state_q != SpanAdd |=> $stable({position_frac_q, phase_q, freq_q}))
  `SX_ASSERT(SpanDoneBound, state_q == SpanPartial |-> ##14 done_o)
  `SX_ASSERT(SlewSecReady, state_q == SpanFinal |-> !slew_digit_valid)
  `SX_ASSERT(ShortDoneBound, state_q == SpanIdle && start_i && !span_i |-> ##7 done_o)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
