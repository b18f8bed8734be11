// Eight lanes of carrier and code replica for the correlator engine. Each lane
// keeps its own running carrier phase and code fraction, so sample n = 8c + k
// sits in lane k at compute cycle c. From those we derive the table index, the
// nine tap signs, the data-arm sign and the epoch side, wipe the ring sample,
// and hand both the wiped values and their negatives to the adder trees.

`include "sx_assert.svh"

module sx_corr_lanes
  import sx_pkg::*;
#(
    localparam int unsigned ChipOffsetW = 6,
    localparam int unsigned RunFracW = CodeFracW + ChipOffsetW,
    localparam int unsigned TrigW = 4,
    localparam int unsigned WipeW = DecSampleW + TrigW
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane setup and advance
    input logic                  setup_i,
    input logic                  load_i,
    input logic                  advance_i,
    input logic [CarrPhaseW-1:0] carr_step_i,
    input logic [ CodeFracW-1:0] code_step_i,
    input logic [CarrPhaseW-1:0] carr_phase_i,
    input logic [ CodeFracW-1:0] code_frac_i,

    // Replica context of the issuing visit
    input logic                   boc_i,
    input logic                   chip_zero_i,
    input logic [        ChipW:0] chips_to_wrap_i,
    input logic [        ChipW:0] chips_to_boundary_i,
    input logic [WindowChips-1:0] pilot_window_i,
    input logic [WindowChips-1:0] data_window_i,
    input logic [            2:0] sec_window_i,

    // Token at issue
    input logic iss_valid_i,
    input logic iss_slot_i,
    input logic iss_first_i,
    input logic iss_last_i,
    input logic iss_compute_i,
    input logic iss_decim_i,

    // Ring words, the cycle after issue
    input logic [RawWordW-1:0] raw_data_i,
    input logic [DecWordW-1:0] dec_data_i,

    // Running lane state for tick and end capture
    output logic [LanesPerWord-1:0][CarrPhaseW-1:0] lane_phase_o,
    output logic [LanesPerWord-1:0][  RunFracW-1:0] lane_frac_o,

    // Wiped samples to the adder trees
    output logic                                 wipe_valid_o,
    output logic                                 wipe_slot_o,
    output logic                                 wipe_first_o,
    output logic                                 wipe_last_o,
    output logic                                 wipe_compute_o,
    output logic [LanesPerWord-1:0][  WipeW-1:0] wipe_i_o,
    output logic [LanesPerWord-1:0][  WipeW-1:0] wipe_q_o,
    output logic [LanesPerWord-1:0][  WipeW-1:0] wipe_neg_i_o,
    output logic [LanesPerWord-1:0][  WipeW-1:0] wipe_neg_q_o,
    output logic [LanesPerWord-1:0][NumCorr-1:0] wipe_negate_o,
    output logic [LanesPerWord-1:0]              wipe_new_epoch_o
);

  localparam int unsigned TableIndexW = 5;
  localparam int unsigned LaneIndexW = $clog2(LanesPerWord);
  localparam logic [ChipOffsetW:0] SmallLimit = {1'b0, {ChipOffsetW{1'b1}}};

  typedef logic [RunFracW-1:0] run_frac_t;
  typedef logic signed [TrigW-1:0] trig_t;
  typedef logic signed [DecSampleW-1:0] lane_sample_t;
  typedef logic signed [WipeW-1:0] wipe_t;

  typedef struct packed {
    trig_t cos_value;
    trig_t sin_value;
    trig_t neg_cos;
    trig_t neg_sin;
  } trig_set_t;

  typedef struct packed {
    lane_sample_t q;
    lane_sample_t i;
  } lane_iq_t;

  typedef struct packed {
    logic valid;
    logic slot;
    logic first;
    logic last;
    logic compute;
  } token_t;

  // Carrier table, cos and sin of 2 pi (k + 0.5) / 32 scaled by 7
  localparam trig_t CosTable[32] = '{
      4'sd7,
      4'sd7,
      4'sd6,
      4'sd5,
      4'sd4,
      4'sd3,
      4'sd2,
      4'sd1,
      -4'sd1,
      -4'sd2,
      -4'sd3,
      -4'sd4,
      -4'sd5,
      -4'sd6,
      -4'sd7,
      -4'sd7,
      -4'sd7,
      -4'sd7,
      -4'sd6,
      -4'sd5,
      -4'sd4,
      -4'sd3,
      -4'sd2,
      -4'sd1,
      4'sd1,
      4'sd2,
      4'sd3,
      4'sd4,
      4'sd5,
      4'sd6,
      4'sd7,
      4'sd7
  };

  localparam trig_t SinTable[32] = '{
      4'sd1,
      4'sd2,
      4'sd3,
      4'sd4,
      4'sd5,
      4'sd6,
      4'sd7,
      4'sd7,
      4'sd7,
      4'sd7,
      4'sd6,
      4'sd5,
      4'sd4,
      4'sd3,
      4'sd2,
      4'sd1,
      -4'sd1,
      -4'sd2,
      -4'sd3,
      -4'sd4,
      -4'sd5,
      -4'sd6,
      -4'sd7,
      -4'sd7,
      -4'sd7,
      -4'sd7,
      -4'sd6,
      -4'sd5,
      -4'sd4,
      -4'sd3,
      -4'sd2,
      -4'sd1
  };

  // Lane k times a step, with at most one add
  function automatic logic [31:0] lane_multiple(logic [31:0] step, int unsigned lane);
    case (lane)
      0: return '0;
      1: return step;
      2: return step << 1;
      3: return step + (step << 1);
      4: return step << 2;
      5: return (step << 2) + step;
      6: return (step << 2) + (step << 1);
      default: return (step << 3) - step;
    endcase
  endfunction

  logic [LanesPerWord-1:0][CarrPhaseW-1:0] phase_offset_q;
  logic [LanesPerWord-1:0][CodeFracW-1:0] frac_offset_q;
  logic [CarrPhaseW-1:0] phase_advance_q;
  logic [RunFracW-1:0] frac_advance_q;
  logic [LanesPerWord-1:0][CarrPhaseW-1:0] phase_q;
  logic [LanesPerWord-1:0][RunFracW-1:0] frac_q;

  // Lane offsets and running state
  // The steps are copied for the advance, so the visit's step fields drive
  // only the lane multiples.
  always_ff @(posedge clk_i) begin
    if (setup_i) begin
      for (int lane = 0; lane < LanesPerWord; lane++) begin
        phase_offset_q[lane] <= lane_multiple(carr_step_i, lane);
        frac_offset_q[lane]  <= lane_multiple(code_step_i, lane);
      end
      phase_advance_q <= carr_step_i << LaneIndexW;
      frac_advance_q  <= run_frac_t'(code_step_i) << LaneIndexW;
    end
  end

  logic [LanesPerWord-1:0][CarrPhaseW-1:0] phase_start;
  logic [LanesPerWord-1:0][CarrPhaseW-1:0] phase_next;
  logic [LanesPerWord-1:0][  RunFracW-1:0] frac_start;
  logic [LanesPerWord-1:0][  RunFracW-1:0] frac_next;

  for (genvar lane = 0; lane < LanesPerWord; lane++) begin : gen_lane_add
    sx_corr_add #(
        .Width(CarrPhaseW)
    ) u_phase_start (
        .a_i  (carr_phase_i),
        .b_i  (phase_offset_q[lane]),
        .sum_o(phase_start[lane])
    );

    sx_corr_add #(
        .Width(CarrPhaseW)
    ) u_phase_next (
        .a_i  (phase_q[lane]),
        .b_i  (phase_advance_q),
        .sum_o(phase_next[lane])
    );

    sx_corr_add #(
        .Width(RunFracW)
    ) u_frac_start (
        .a_i  (run_frac_t'(code_frac_i)),
        .b_i  (run_frac_t'(frac_offset_q[lane])),
        .sum_o(frac_start[lane])
    );

    sx_corr_add #(
        .Width(RunFracW)
    ) u_frac_next (
        .a_i  (frac_q[lane]),
        .b_i  (frac_advance_q),
        .sum_o(frac_next[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      phase_q <= phase_start;
      frac_q  <= frac_start;
    end else if (advance_i) begin
      phase_q <= phase_next;
      frac_q  <= frac_next;
    end
  end

  assign lane_phase_o = phase_q;
  assign lane_frac_o  = frac_q;

  // Replica signs at issue
  logic [ChipOffsetW-1:0] wrap_limit;
  logic [ChipOffsetW-1:0] boundary_limit;
  logic [LanesPerWord-1:0][NumCorr-1:0] negate;
  logic [LanesPerWord-1:0] new_epoch;
  logic [LanesPerWord-1:0][TableIndexW-1:0] table_index;

  assign wrap_limit = |chips_to_wrap_i[ChipW:ChipOffsetW] ?
      SmallLimit[ChipOffsetW-1:0] : chips_to_wrap_i[ChipOffsetW-1:0];
  assign boundary_limit = |chips_to_boundary_i[ChipW:ChipOffsetW] ?
      SmallLimit[ChipOffsetW-1:0] : chips_to_boundary_i[ChipOffsetW-1:0];

  always_comb begin
    for (int lane = 0; lane < LanesPerWord; lane++) begin
      logic [ChipOffsetW-1:0] chip_offset;
      logic [1:0] quarter;
      logic [2:0] pilot_chips;
      logic data_chip;

      chip_offset = frac_q[lane][RunFracW-1:CodeFracW];
      quarter = frac_q[lane][CodeFracW-1-:2];
      pilot_chips = 3'(pilot_window_i >> chip_offset);
      data_chip = 1'(data_window_i >> (chip_offset + 1'b1));

      for (int tap = 0; tap < NumTaps; tap++) begin
        logic [1:0] chip_step;
        logic late_half;
        logic before_start;
        logic after_wrap;
        logic sec_chip;

        chip_step = 2'((4'(quarter) + 4'(tap)) >> 2);
        late_half = 1'((4'(quarter) + 4'(tap)) >> 1);

        // The tap's chip is c0 + chip_offset + chip_step - 1
        before_start = chip_zero_i && chip_offset == '0 && chip_step == '0;
        after_wrap = (ChipOffsetW + 1)'(chip_offset) + (ChipOffsetW + 1)'(chip_step) >
            (ChipOffsetW + 1)'(wrap_limit);
        sec_chip = before_start ? sec_window_i[0] : after_wrap ? sec_window_i[2] : sec_window_i[1];

        negate[lane][tap] = pilot_chips[chip_step] ^ sec_chip ^ (boc_i && late_half);
      end

      negate[lane][DataArm] = data_chip ^ (boc_i && quarter[1]);
      new_epoch[lane] = chip_offset >= boundary_limit;
      table_index[lane] = phase_q[lane][CarrPhaseW-1-:TableIndexW];
    end
  end

  // Stage 1: signs registered, ring word arriving
  token_t sign_token_q;
  logic sign_decim_q;
  logic [LanesPerWord-1:0][NumCorr-1:0] sign_negate_q;
  logic [LanesPerWord-1:0] sign_new_epoch_q;
  logic [LanesPerWord-1:0][TableIndexW-1:0] sign_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_token_q <= '0;
    end else begin
      sign_token_q <= '{
          valid: iss_valid_i,
          slot: iss_slot_i,
          first: iss_first_i,
          last: iss_last_i,
          compute: iss_compute_i
      };
    end
  end

  always_ff @(posedge clk_i) begin
    sign_decim_q     <= iss_decim_i;
    sign_negate_q    <= negate;
    sign_new_epoch_q <= new_epoch;
    sign_index_q     <= table_index;
  end

  // Unpack ring word and look up carrier
  lane_iq_t  [LanesPerWord-1:0] lane_sample;
  trig_set_t [LanesPerWord-1:0] lane_trig;

  always_comb begin
    for (int lane = 0; lane < LanesPerWord; lane++) begin
      raw_sample_t raw;
      dec_sample_t dec;
      trig_t cos_value;
      trig_t sin_value;

      raw = raw_data_i[lane*2*RawSampleW+:2*RawSampleW];
      dec = dec_data_i[lane*2*DecSampleW+:2*DecSampleW];
      if (sign_decim_q) begin
        lane_sample[lane] = '{q: dec.q, i: dec.i};
      end else begin
        lane_sample[lane] = '{q: lane_sample_t'(raw.q), i: lane_sample_t'(raw.i)};
      end

      cos_value = CosTable[sign_index_q[lane]];
      sin_value = SinTable[sign_index_q[lane]];
      lane_trig[lane] = '{
          cos_value: cos_value,
          sin_value: sin_value,
          neg_cos: -cos_value,
          neg_sin: -sin_value
      };
    end
  end

  // Stage 2: samples and carrier registered
  token_t sample_token_q;
  lane_iq_t [LanesPerWord-1:0] sample_q;
  trig_set_t [LanesPerWord-1:0] trig_q;
  logic [LanesPerWord-1:0][NumCorr-1:0] sample_negate_q;
  logic [LanesPerWord-1:0] sample_new_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_token_q <= '0;
    end else begin
      sample_token_q <= sign_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q           <= lane_sample;
    trig_q             <= lane_trig;
    sample_negate_q    <= sign_negate_q;
    sample_new_epoch_q <= sign_new_epoch_q;
  end

  // Carrier wipe and its negative
  wipe_t [LanesPerWord-1:0] wiped_i;
  wipe_t [LanesPerWord-1:0] wiped_q;
  wipe_t [LanesPerWord-1:0] wiped_neg_i;
  wipe_t [LanesPerWord-1:0] wiped_neg_q;

  always_comb begin
    for (int lane = 0; lane < LanesPerWord; lane++) begin
      wipe_t sample_i;
      wipe_t sample_q_value;
      wipe_t cos_value;
      wipe_t sin_value;
      wipe_t neg_cos;
      wipe_t neg_sin;

      sample_i = wipe_t'(sample_q[lane].i);
      sample_q_value = wipe_t'(sample_q[lane].q);
      cos_value = wipe_t'(trig_q[lane].cos_value);
      sin_value = wipe_t'(trig_q[lane].sin_value);
      neg_cos = wipe_t'(trig_q[lane].neg_cos);
      neg_sin = wipe_t'(trig_q[lane].neg_sin);

      wiped_i[lane] = sample_i * cos_value + sample_q_value * sin_value;
      wiped_q[lane] = sample_q_value * cos_value + sample_i * neg_sin;
      wiped_neg_i[lane] = sample_i * neg_cos + sample_q_value * neg_sin;
      wiped_neg_q[lane] = sample_q_value * neg_cos + sample_i * sin_value;
    end
  end

  // Stage 3: wiped samples registered
  token_t wipe_token_q;
  wipe_t [LanesPerWord-1:0] wipe_i_q;
  wipe_t [LanesPerWord-1:0] wipe_q_q;
  wipe_t [LanesPerWord-1:0] wipe_neg_i_q;
  wipe_t [LanesPerWord-1:0] wipe_neg_q_q;
  logic [LanesPerWord-1:0][NumCorr-1:0] wipe_negate_q;
  logic [LanesPerWord-1:0] wipe_new_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_token_q <= '0;
    end else begin
      wipe_token_q <= sample_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wipe_i_q         <= wiped_i;
    wipe_q_q         <= wiped_q;
    wipe_neg_i_q     <= wiped_neg_i;
    wipe_neg_q_q     <= wiped_neg_q;
    wipe_negate_q    <= sample_negate_q;
    wipe_new_epoch_q <= sample_new_epoch_q;
  end

  assign wipe_valid_o   = wipe_token_q.valid;
  assign wipe_slot_o    = wipe_token_q.slot;
  assign wipe_first_o   = wipe_token_q.first;
  assign wipe_last_o    = wipe_token_q.last;
  assign wipe_compute_o = wipe_token_q.compute;
  assign wipe_i_o = wipe_i_q;
  assign wipe_q_o = wipe_q_q;
  assign wipe_neg_i_o = wipe_neg_i_q;
  assign wipe_neg_q_o = wipe_neg_q_q;
  assign wipe_negate_o = wipe_negate_q;
  assign wipe_new_epoch_o = wipe_new_epoch_q;

  // Invariants
`ifdef SX_ASSERTIONS_ON
  logic [LanesPerWord-1:0] offset_in_window;

  always_comb begin
    for (int lane = 0; lane < LanesPerWord; lane++) begin
      offset_in_window[lane] = frac_q[lane][RunFracW-1:CodeFracW] <= ChipOffsetW'(WindowChips - 3);
    end
  end

  `SX_ASSERT(CodeStepInRange, advance_i |-> code_step_i < (CodeFracW'(1) << 29))
  `SX_ASSERT(ChipOffsetInWindow, iss_valid_i && iss_compute_i |-> &offset_in_window)
  `SX_ASSERT(NoLoadWhileRunning, load_i |-> !advance_i && !iss_valid_i)
  `SX_ASSERT(NoSetupWhileRunning, setup_i |-> !advance_i)
  `SX_ASSERT(EpochSideMonotonic,
             iss_valid_i && iss_compute_i |-> (LanesPerWord'(new_epoch << 1) & ~new_epoch) == '0)
  `SX_ASSERT_KNOWN(TokenKnown, wipe_valid_o)
  `SX_ASSERT_KNOWN(LaneStateKnown, iss_valid_i && iss_compute_i ? frac_q : '0)
`endif

endmodule
