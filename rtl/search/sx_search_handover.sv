// Hand-over of a detection to a tracking channel. We project the refined code
// phase and carrier to a start block a fixed margin ahead of the sample
// counter, with one iterative multiplier, one iterative divider for the modulo
// and one adder that takes three cycles per sum, low part first. Then lane 2
// of the command port reads the channel's generation, which its control writes
// must carry, saves the eight channel words, writes the projected ones with a
// zero rate and enables the channel. A refused write or enable puts the saved
// words back, so a refusal leaves the channel as it was.

`include "sx_assert.svh"

module sx_search_handover
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  sample_index_t             count_i,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  srch_job_t                 job_i,
    input  logic                      client_i,
    input  core_result_t              result_i,
    input  logic                      fine_valid_i,
    input  logic signed   [     31:0] fine_hz_i,
    output logic                      done_o,
    output logic                      attempted_o,
    output admit_e                    outcome_o,
    output logic          [StepW-1:0] refused_step_o,
    output handover_t                 projected_o,
    output logic                      cmd_valid_o,
    input  logic                      cmd_ready_i,
    output cmd_t                      cmd_o,
    input  logic                      rsp_valid_i,
    input  rsp_t                      rsp_i
);

  // The channel starts 16 blocks (about 100 us) after the projection begins,
  // which covers the commands with room to spare. A later start only costs a
  // span advance in the engine, never a wrong phase.
  localparam int unsigned MarginBlocks = 16;

  // 2^56 / 40.92e6: 2^-8 Hz to carrier word units (2^-48 cycle per sample) after >> 16
  localparam logic [30:0] FreqScale = 31'd1760938271;
  // 2^56 / (256 * 1575.42e6): 2^-8 Hz to a 2^-32 code Doppler ratio after >> 24
  localparam logic [17:0] CodeDopplerScale = 18'd178667;
  localparam int unsigned MulA = 48;
  localparam int unsigned MulB = 32;
  localparam int unsigned ModNumW = 68;
  localparam int unsigned ModDenW = 47;
  localparam int unsigned AddW = 50;
  localparam int unsigned AddPartW = 17;
  localparam int unsigned AddTopW = AddW - 2 * AddPartW;
  localparam logic [CodeRateW-1:0] MaxCodeRate = CodeRateW'((1 << 27) - 1);

  typedef enum logic [4:0] {
    HoIdle,
    HoTotal,
    HoOffset,
    HoSince,
    HoElapsed,
    HoRatioAbs,
    HoRatio,
    HoRate,
    HoRateSum,
    HoFreqAbs,
    HoFreq,
    HoFreqSign,
    HoPhaseAbs,
    HoPhase,
    HoModulo,
    HoWrap,
    HoSend,
    HoWait,
    HoDone
  } ho_state_e;

  ho_state_e state_q;
  block_t block_q;
  logic signed [33:0] freq_q8_q;
  logic signed [33:0] offset_q8_q;
  logic signed [49:0] elapsed_q;
  logic [49:0] elapsed_sub;
  logic [CodeRateW-1:0] code_rate_q;
  logic signed [CarrFreqW-1:0] carr_freq_q;
  logic [MulA-1:0] magnitude_q;
  logic [ChipW-1:0] chip_q;
  logic [CodeFracW-1:0] frac_q;
  logic [StepW-1:0] step_q;
  logic [2:0] restore_q;
  logic restoring_q;
  logic stop_q;
  logic attempted_q;
  admit_e outcome_q;
  logic [StepW-1:0] refused_q;
  gen_t gen_q;
  logic [HandoverWords-1:0][31:0] saved_q;
  logic done_q;

  logic mul_start;
  logic [MulA-1:0] mul_a;
  logic [MulB-1:0] mul_b;
  logic mul_done;
  logic [MulA+MulB-1:0] product;
  logic mod_start;
  logic mod_done;
  logic unused_mod_busy;
  logic [ModNumW-1:0] unused_quot;
  logic [ModDenW-1:0] remainder;
  logic [ModDenW-1:0] modulus;
  logic [ModNumW-1:0] phase_num_q;
  logic mul_started_q;
  logic [SampleCountW-1:0] since_q;
  logic [34:0] delta;
  logic [34:0] rate;
  logic [ModDenW-1:0] phase;
  logic offset_negative;
  logic freq_negative;
  logic elapsed_negative;
  logic wrap;
  logic [33:0] offset_ones;
  logic [33:0] freq_ones;
  logic [CarrFreqW-1:0] carrier_ones;
  logic [MulA-1:0] elapsed_ones;

  // Three-cycle adder
  logic adding;
  logic [1:0] add_step_q;
  logic add_last;
  logic [AddPartW:0] add_low_q;
  logic [AddPartW:0] add_mid_q;
  logic [AddW-1:0] add_a;
  logic [AddW-1:0] add_b;
  logic add_carry;
  logic [AddPartW:0] add_low;
  logic [AddPartW:0] add_mid;
  logic [AddTopW-1:0] add_top;
  logic [AddW-1:0] sum;
  logic accepted;
  logic halt;
  logic [3:0] written;
  logic saving;
  logic unused_fields;

  assign elapsed_sub = 50'($signed(result_i.code_phase) * 4);

  chan_reg_e word;
  logic [2:0] word_index;
  logic [HandoverWords-1:0][31:0] new_words;

  sx_search_handover_mul #(
      .AW(MulA),
      .BW(MulB)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .abort_i  (abort_i),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .done_o   (mul_done),
      .product_o(product)
  );

  assign modulus = ModDenW'({job_i.code_len_m1} + 1'b1) << 32;

  sx_search_fine_div #(
      .NumW(ModNumW),
      .DenW(ModDenW)
  ) u_mod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(mod_start),
      .abort_i(abort_i),
      .num_i  (phase_num_q),
      .den_i  (modulus),
      .busy_o (unused_mod_busy),
      .done_o (mod_done),
      .quot_o (unused_quot),
      .rem_o  (remainder)
  );

  // Multiplier operands per step
  // Every operand of a is a magnitude formed by the adder beforehand, and the
  // ratio stays below 2^27, so its sign is the sign of the offset.
  assign mul_a = magnitude_q;

  always_comb begin
    case (state_q)
      HoRatio: mul_b = MulB'(CodeDopplerScale);
      HoRate:  mul_b = job_i.code_rate;
      HoFreq:  mul_b = MulB'(FreqScale);
      default: mul_b = code_rate_q;
    endcase
  end

  assign mul_start = !mul_started_q &&
      (state_q == HoRatio || state_q == HoRate || state_q == HoFreq || state_q == HoPhase);
  assign mod_start = state_q == HoModulo && !mul_started_q;

  // Command words
  always_comb begin
    new_words[0] = {4'b0, 12'b0, 2'b0, chip_q};
    new_words[1] = frac_q;
    new_words[2] = '0;
    new_words[3] = block_q;
    new_words[4] = carr_freq_q[31:0];
    new_words[5] = {16'b0, carr_freq_q[CarrFreqW-1:32]};
    new_words[6] = '0;
    new_words[7] = code_rate_q;
  end

  always_comb begin
    if (restoring_q) begin
      word_index = restore_q;
    end else if (step_q == StepEnable || step_q < StepRead) begin
      word_index = '0;
    end else if (step_q >= StepWrite) begin
      word_index = 3'(step_q - StepWrite);
    end else begin
      word_index = 3'(step_q - StepRead);
    end
    case (word_index)
      3'd0: word = RegInitCode;
      3'd1: word = RegInitFrac;
      3'd2: word = RegInitCarr;
      3'd3: word = RegStart;
      3'd4: word = RegFreqLo;
      3'd5: word = RegFreqHi;
      3'd6: word = RegRate;
      default: word = RegCodeRate;
    endcase
  end

  always_comb begin
    cmd_o.src = SrcSearch;
    cmd_o.client = client_i;
    cmd_o.chan = job_i.handover_chan;
    cmd_o.word = word;
    cmd_o.gen = gen_q;
    cmd_o.data = '0;
    if (restoring_q) begin
      cmd_o.op   = word_index < 3'd4 ? OpCfgWrite : OpCtlWrite;
      cmd_o.data = saved_q[word_index];
    end else if (step_q < StepRead) begin
      cmd_o.op   = OpStateRead;
      cmd_o.word = RegState;
    end else if (step_q == StepEnable) begin
      cmd_o.op = OpEnable;
    end else if (step_q >= StepWrite) begin
      cmd_o.op   = word_index < 3'd4 ? OpCfgWrite : OpCtlWrite;
      cmd_o.data = new_words[word_index];
    end else begin
      cmd_o.op = word_index < 3'd4 ? OpCfgRead : OpCtlRead;
    end
  end

  assign cmd_valid_o = state_q == HoSend;

  // Adder operands per step
  // A difference adds the inverted subtrahend with a carry in, and a
  // magnitude or a negation inverts the value and adds one.
  assign offset_negative = offset_q8_q < 0;
  assign freq_negative = freq_q8_q < 0;
  assign elapsed_negative = elapsed_q < 0;
  assign delta = product[66:32];
  assign wrap = elapsed_negative && remainder != '0;
  assign offset_ones = offset_q8_q ^ {34{offset_negative}};
  assign freq_ones = freq_q8_q ^ {34{freq_negative}};
  assign carrier_ones = product[63:16] ^ {CarrFreqW{freq_negative}};
  assign elapsed_ones = elapsed_q[MulA-1:0] ^ {MulA{elapsed_negative}};

  always_comb begin
    add_a = '0;
    add_b = '0;
    add_carry = 1'b0;
    unique case (state_q)
      HoTotal: begin
        add_a = AddW'(result_i.doppler);
        add_b = fine_valid_i ? AddW'(fine_hz_i) : '0;
      end
      HoOffset: begin
        add_a = AddW'(freq_q8_q);
        add_b = ~AddW'(34'(job_i.center_hz) <<< 8);
        add_carry = 1'b1;
      end
      HoSince: begin
        add_a = AddW'({block_q, 8'b0});
        add_b = ~AddW'(result_i.snap_start);
        add_carry = 1'b1;
      end
      HoElapsed: begin
        add_a = {2'b00, since_q, 8'b0};
        add_b = ~elapsed_sub;
        add_carry = 1'b1;
      end
      HoRatioAbs: begin
        add_a = AddW'(offset_ones);
        add_carry = offset_negative;
      end
      HoRateSum: begin
        add_a = AddW'(job_i.code_rate);
        add_b = offset_negative ? ~AddW'(delta) : AddW'(delta);
        add_carry = offset_negative;
      end
      HoFreqAbs: begin
        add_a = AddW'(freq_ones);
        add_carry = freq_negative;
      end
      HoFreqSign: begin
        add_a = AddW'(carrier_ones);
        add_carry = freq_negative;
      end
      HoPhaseAbs: begin
        add_a = AddW'(elapsed_ones);
        add_carry = elapsed_negative;
      end
      HoWrap: begin
        add_a = AddW'(wrap ? modulus : remainder);
        add_b = wrap ? ~AddW'(remainder) : '0;
        add_carry = wrap;
      end
      default: ;
    endcase
  end

  assign adding = state_q inside {HoTotal, HoOffset, HoSince, HoElapsed, HoRatioAbs, HoRateSum,
                                  HoFreqAbs, HoFreqSign, HoPhaseAbs, HoWrap};
  assign add_low = (AddPartW + 1)'(add_a[AddPartW-1:0]) + (AddPartW + 1)'(add_b[AddPartW-1:0]) +
      (AddPartW + 1)'(add_carry);
  assign add_mid = (AddPartW + 1)'(add_a[AddPartW+:AddPartW]) +
      (AddPartW + 1)'(add_b[AddPartW+:AddPartW]) + (AddPartW + 1)'(add_low_q[AddPartW]);
  assign add_top = add_a[AddW-1-:AddTopW] + add_b[AddW-1-:AddTopW] + AddTopW'(add_mid_q[AddPartW]);
  assign sum = {add_top, add_mid_q[AddPartW-1:0], add_low_q[AddPartW-1:0]};
  assign add_last = add_step_q == 2'd2;

  // Results of the last step
  always_comb begin
    rate = sum[34:0];
    phase = sum[ModDenW-1:0];
    accepted = rsp_i.status == AdmitAccepted;
    halt = !accepted || ((stop_q || abort_i) && step_q != StepEnable);
    written = step_q < StepWrite ? '0 : 4'(step_q - StepWrite) + 4'(accepted);
    saving = accepted && step_q >= StepRead && step_q < StepWrite;
  end

  // The low and middle parts with their carries are taken in every cycle. A
  // step holds its operands for its three cycles, so each part reads the
  // carry of the same sum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_step_q <= '0;
      add_low_q  <= '0;
      add_mid_q  <= '0;
    end else begin
      add_step_q <= adding && !add_last && !abort_i ? add_step_q + 1'b1 : '0;
      add_low_q  <= add_low;
      add_mid_q  <= add_mid;
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= HoIdle;
      block_q       <= '0;
      freq_q8_q     <= '0;
      offset_q8_q   <= '0;
      elapsed_q     <= '0;
      since_q       <= '0;
      code_rate_q   <= '0;
      carr_freq_q   <= '0;
      magnitude_q   <= '0;
      chip_q        <= '0;
      frac_q        <= '0;
      step_q        <= '0;
      restore_q     <= '0;
      restoring_q   <= 1'b0;
      stop_q        <= 1'b0;
      attempted_q   <= 1'b0;
      outcome_q     <= AdmitAccepted;
      refused_q     <= StepNone;
      saved_q       <= '0;
      gen_q         <= '0;
      done_q        <= 1'b0;
      phase_num_q   <= '0;
      mul_started_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      mul_started_q <= mul_start || mod_start ? 1'b1 : mul_started_q;

      // A cancel before any command simply stops. Once commands have gone
      // out, it stops after the one in flight and undoes the writes.
      if (abort_i && (state_q == HoSend || state_q == HoWait)) begin
        stop_q <= 1'b1;
      end

      if (abort_i && state_q != HoIdle && state_q != HoDone && state_q != HoSend &&
          state_q != HoWait) begin
        state_q <= HoDone;
        mul_started_q <= 1'b0;
      end else begin
        case (state_q)
          HoIdle: begin
            if (start_i) begin
              block_q       <= count_i[SampleCountW-1:8] + BlockW'(MarginBlocks);
              attempted_q   <= 1'b0;
              outcome_q     <= AdmitAccepted;
              refused_q     <= StepNone;
              stop_q        <= 1'b0;
              restoring_q   <= 1'b0;
              mul_started_q <= 1'b0;
              state_q       <= HoTotal;
            end
          end

          // Carrier of the detection and its offset from the centre
          HoTotal: begin
            if (add_last) begin
              freq_q8_q <= sum[33:0];
              state_q   <= HoOffset;
            end
          end

          HoOffset: begin
            if (add_last) begin
              offset_q8_q <= sum[33:0];
              state_q     <= HoSince;
            end
          end

          // Time from the code phase to the start block in 2^-8 raw samples
          HoSince: begin
            if (add_last) begin
              since_q <= sum[SampleCountW-1:0];
              state_q <= HoElapsed;
            end
          end

          HoElapsed: begin
            if (add_last) begin
              elapsed_q <= sum;
              state_q   <= HoRatioAbs;
            end
          end

          // Code rate with the code Doppler of the offset from the centre
          HoRatioAbs: begin
            if (add_last) begin
              magnitude_q <= MulA'(sum[33:0]);
              state_q     <= HoRatio;
            end
          end

          HoRatio: begin
            if (mul_done) begin
              magnitude_q   <= MulA'(product[55:24]);
              mul_started_q <= 1'b0;
              state_q       <= HoRate;
            end
          end

          HoRate: begin
            if (mul_done) begin
              mul_started_q <= 1'b0;
              state_q       <= HoRateSum;
            end
          end

          HoRateSum: begin
            if (add_last) begin
              if (rate[34]) begin
                code_rate_q <= '0;
              end else if (rate[33:CodeRateW-5] != '0) begin
                code_rate_q <= MaxCodeRate;
              end else begin
                code_rate_q <= rate[CodeRateW-1:0];
              end
              state_q <= HoFreqAbs;
            end
          end

          // Carrier word
          HoFreqAbs: begin
            if (add_last) begin
              magnitude_q <= MulA'(sum[33:0]);
              state_q     <= HoFreq;
            end
          end

          HoFreq: begin
            if (mul_done) begin
              mul_started_q <= 1'b0;
              state_q       <= HoFreqSign;
            end
          end

          HoFreqSign: begin
            if (add_last) begin
              carr_freq_q <= sum[CarrFreqW-1:0];
              state_q     <= HoPhaseAbs;
            end
          end

          // Code phase at the start block, modulo the code length
          HoPhaseAbs: begin
            if (add_last) begin
              magnitude_q <= sum[MulA-1:0];
              state_q     <= HoPhase;
            end
          end

          HoPhase: begin
            if (mul_done) begin
              phase_num_q   <= ModNumW'(product >> 8);
              mul_started_q <= 1'b0;
              state_q       <= HoModulo;
            end
          end

          HoModulo: begin
            if (mod_done) begin
              mul_started_q <= 1'b0;
              state_q       <= HoWrap;
            end
          end

          // A negative elapsed time counts back from the modulus
          HoWrap: begin
            if (add_last) begin
              chip_q      <= ChipW'(phase >> 32);
              frac_q      <= phase[CodeFracW-1:0];
              step_q      <= '0;
              attempted_q <= 1'b1;
              state_q     <= HoSend;
            end
          end

          HoSend: begin
            if (cmd_ready_i) begin
              state_q <= HoWait;
            end
          end

          HoWait: begin
            if (rsp_valid_i) begin
              if (restoring_q) begin
                if (restore_q == 3'd0) begin
                  restoring_q <= 1'b0;
                  state_q <= HoDone;
                end else begin
                  restore_q <= restore_q - 1'b1;
                  state_q   <= HoSend;
                end
              end else begin
                if (saving) begin
                  saved_q[3'(step_q-StepRead)] <= rsp_i.data;
                end
                if (accepted && step_q < StepRead) begin
                  gen_q <= rsp_i.data[5:2];
                end
                if (!accepted) begin
                  outcome_q <= rsp_i.status;
                  refused_q <= step_q;
                end else if (halt) begin
                  refused_q <= step_q + 1'b1;
                end

                // Undo every write made so far, newest first
                if (halt && written != '0) begin
                  restoring_q <= 1'b1;
                  restore_q <= 3'(written - 1'b1);
                  state_q <= HoSend;
                end else if (halt || step_q == StepEnable) begin
                  state_q <= HoDone;
                end else begin
                  step_q  <= step_q + 1'b1;
                  state_q <= HoSend;
                end
              end
            end
          end

          HoDone: begin
            done_q  <= 1'b1;
            state_q <= HoIdle;
          end

          default: state_q <= HoIdle;
        endcase
      end
    end
  end

  assign unused_fields  = ^{count_i[7:0], job_i, result_i, rsp_i.src};
  assign done_o         = done_q;
  assign attempted_o    = attempted_q;
  assign outcome_o      = outcome_q;
  assign refused_step_o = refused_q;

  always_comb begin
    projected_o.start_block = block_q;
    projected_o.init_chip   = chip_q;
    projected_o.init_frac   = frac_q;
    projected_o.carr_freq   = carr_freq_q;
    projected_o.code_rate   = code_rate_q;
  end

  // Handshakes and invariants
  `SX_ASSERT(CommandHeld, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `SX_ASSERT(NoResponseWhenIdle, rsp_valid_i |-> state_q == HoWait)
  `SX_ASSERT(StartWhenIdle, start_i |-> state_q == HoIdle)
  `SX_ASSERT(ChipInCode, state_q == HoSend |-> chip_q <= job_i.code_len_m1)
  `SX_ASSERT(OperandsHeld, adding && !add_last && !abort_i |=> adding && $stable(add_a) && $stable
                           (add_b) && $stable(add_carry))
  `SX_ASSERT(RatioBelowSign, state_q == HoRatio && mul_done |-> product[MulA+MulB-1:55] == '0)
  `SX_ASSERT_KNOWN(CommandValidKnown, cmd_valid_o)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
