// Update stage of the discriminator, one finished interval at a time. We read
// the interval's sums and the channel's previous prompt, push the taps and the
// cross and dot products through the CORDIC, keep the largest envelope as it
// comes out, run the code discriminator and hand the result to the loop
// engine. The previous-prompt store is written when the result is taken. An
// interval that the intake marks stale is taken from the queue and dropped.

`include "sx_assert.svh"

module sx_disc_update
  import sx_pkg::*;
  import sx_disc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumChannels-1:0] enabled_i,

    input  logic      done_valid_i,
    output logic      done_ready_o,
    input  finished_t done_i,
    input  logic      done_stale_i,

    output logic                      rd_valid_o,
    input  logic                      rd_ready_i,
    output logic       [CohAddrW-1:0] rd_addr_o,
    input  coh_entry_t                rd_data_i,

    output logic                    div_req_valid_o,
    input  logic                    div_req_ready_i,
    output div_req_t                div_req_o,
    input  logic                    div_rsp_valid_i,
    input  logic     [DivQuotW-1:0] div_rsp_quot_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output disc_out_t out_o
);

  localparam int unsigned TagW = 5;
  localparam int unsigned FeedSlots = NumTaps + 1;
  localparam int unsigned FreqSlot = NumTaps;
  localparam int unsigned RunW = 6;
  localparam logic [15:0] InverseGain = 16'd39797;
  localparam int unsigned GainShift = 16;
  localparam int unsigned HalfW = (UW + 1) / 2;
  localparam int unsigned GainByteW = 8;
  localparam int unsigned GainProductW = 2 * HalfW + 2 * GainByteW;
  localparam int unsigned HalfMantW = MantW / 2;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StCapture,
    StRun,
    StCode,
    StOut
  } state_e;

  state_e state_q;
  coh_entry_t entry_q;
  prev_t prev_q;
  chan_t chan_q;
  logic lost_q;
  logic [RunW-1:0] run_q;
  logic last_out_q;

  // Previous prompt store
  logic [NumChannels-1:0] prev_ok_q;
  logic prev_rd_en;
  logic [$bits(prev_t)-1:0] prev_rd_data;
  prev_t prev_next;
  logic prev_wr_en;
  prev_t prev_wr_data;

  assign prev_rd_en = state_q == StRead && rd_ready_i;

  sx_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(prev_t))
  ) u_prev (
      .clk_i    (clk_i),
      .rd_en_i  (prev_rd_en),
      .rd_addr_i(done_i.chan),
      .rd_data_o(prev_rd_data),
      .wr_en_i  (prev_wr_en),
      .wr_addr_i(chan_q),
      .wr_data_i(prev_wr_data)
  );

  assign rd_valid_o   = state_q == StRead;
  assign rd_addr_o    = {done_i.turn[0], done_i.chan};
  assign done_ready_o = state_q == StCapture;

  // Capture
  logic [5:0] interval;
  logic prev_seen_q;
  logic first;
  logic freq_usable;
  logic [EpochLoW-1:0] epoch_step;

  assign interval = interval_len(entry_q.trk.coh_k);
  assign first = !prev_seen_q || prev_q.gen != entry_q.gen;
  assign epoch_step = entry_q.start_epoch[EpochLoW-1:0] - prev_q.epoch_lo;
  assign freq_usable = !first && prev_q.valid && !entry_q.invalid && entry_q.follows &&
      epoch_step == EpochLoW'(interval);

  assign prev_next = prev_ok_q[chan_q] ? prev_t'(prev_rd_data) : '0;

  always_ff @(posedge clk_i) begin
    if (state_q == StCapture) begin
      entry_q     <= rd_data_i;
      prev_q      <= prev_next;
      prev_seen_q <= prev_ok_q[chan_q];
    end
    if (state_q == StRead && rd_ready_i) begin
      chan_q <= done_i.chan;
      lost_q <= done_i.lost;
    end
  end

  // Prompt mantissa: shift so the larger of |I| and |Q| fits 15 bits
  logic signed [CohW-1:0] prompt_i;
  logic signed [CohW-1:0] prompt_q;
  logic [CohW-1:0] abs_i_q;
  logic [CohW-1:0] abs_q_q;
  logic [CohW-1:0] larger_q;
  logic [3:0] shift_q;
  logic signed [MantW-1:0] mant_i_q;
  logic signed [MantW-1:0] mant_q_q;
  logic signed [MantW-1:0] high_high_q[4];
  logic signed [MantW:0] high_low_q[4];
  logic signed [MantW:0] low_high_q[4];
  logic [MantW-1:0] low_low_q[4];
  logic signed [MantW+1:0] middle_q[4];
  logic signed [2*MantW-1:0] outer_q[4];
  logic signed [2*MantW-1:0] product_q[4];
  logic signed [CordInW-1:0] cross_q;
  logic signed [CordInW-1:0] dot_q;

  assign prompt_i = entry_q.coh[Prompt].i;
  assign prompt_q = entry_q.coh[Prompt].q;

  function automatic logic [3:0] norm_shift(logic [CohW-1:0] larger);
    logic [3:0] shift;
    shift = '0;
    for (int bit_index = MantW - 1; bit_index < CohW; bit_index++) begin
      if (larger[bit_index]) begin
        shift = 4'(bit_index - (MantW - 2));
      end
    end
    return shift;
  endfunction

  always_ff @(posedge clk_i) begin
    abs_i_q  <= prompt_i < 0 ? CohW'(-prompt_i) : CohW'(prompt_i);
    abs_q_q  <= prompt_q < 0 ? CohW'(-prompt_q) : CohW'(prompt_q);
    larger_q <= abs_i_q > abs_q_q ? abs_i_q : abs_q_q;
    shift_q  <= norm_shift(larger_q);
    mant_i_q <= MantW'(prompt_i >>> shift_q);
    mant_q_q <= MantW'(prompt_q >>> shift_q);
  end

  // Cross and dot products, each from four byte products
  // Factor replicas
  // Every factor bit feeds the partial products of two multiplies, so the dot
  // products read their own copies of the factors, loaded beside prev_q and
  // the mantissas, and the cross products the originals. The copies are kept
  // apart because synthesis would otherwise merge them.
  logic [MantW-1:0] prev_i_rep_q;
  logic [MantW-1:0] prev_q_rep_q;
  logic [MantW-1:0] mant_i_rep_q;
  logic [MantW-1:0] mant_q_rep_q;
  logic signed [MantW-1:0] factor_prev[4];
  logic signed [MantW-1:0] factor_mant[4];

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (state_q == StCapture) begin
      prev_i_rep_q <= prev_next.i;
      prev_q_rep_q <= prev_next.q;
    end
    mant_i_rep_q <= MantW'(prompt_i >>> shift_q);
    mant_q_rep_q <= MantW'(prompt_q >>> shift_q);
  end

  assign factor_prev = '{prev_q.i, prev_q.q, $signed(prev_i_rep_q), $signed(prev_q_rep_q)};
  assign factor_mant = '{mant_q_q, mant_i_q, $signed(mant_i_rep_q), $signed(mant_q_rep_q)};

  // Signed high bytes, low bytes with a zero sign bit
  logic signed [HalfMantW-1:0] prev_high[4];
  logic signed [  HalfMantW:0] prev_low [4];
  logic signed [HalfMantW-1:0] mant_high[4];
  logic signed [  HalfMantW:0] mant_low [4];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      prev_high[k] = factor_prev[k][MantW-1:HalfMantW];
      prev_low[k]  = {1'b0, factor_prev[k][HalfMantW-1:0]};
      mant_high[k] = factor_mant[k][MantW-1:HalfMantW];
      mant_low[k]  = {1'b0, factor_mant[k][HalfMantW-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 4; k++) begin
      high_high_q[k] <= prev_high[k] * mant_high[k];
      high_low_q[k] <= prev_high[k] * mant_low[k];
      low_high_q[k] <= prev_low[k] * mant_high[k];
      low_low_q[k] <= prev_low[k][HalfMantW-1:0] * mant_low[k][HalfMantW-1:0];

      // The outer byte products do not overlap, so they are joined, not added
      middle_q[k] <= (MantW + 2)'(high_low_q[k]) + (MantW + 2)'(low_high_q[k]);
      outer_q[k] <= {high_high_q[k], low_low_q[k]};

      product_q[k] <= outer_q[k] + ((2 * MantW)'(middle_q[k]) <<< HalfMantW);
    end
    cross_q <= CordInW'(product_q[0]) - CordInW'(product_q[1]);
    dot_q   <= CordInW'(product_q[2]) + CordInW'(product_q[3]);
  end

  // CORDIC feed: taps in slots 0 .. 8, the cross and dot products in slot 9
  logic [2:0] taps_n;
  logic [3:0] left_tap;
  logic [3:0] right_tap;
  logic feed_valid;
  logic signed [CordInW-1:0] feed_x;
  logic signed [CordInW-1:0] feed_y;
  logic feed_quad4;
  logic [TagW-1:0] feed_tag;

  assign taps_n    = entry_q.taps_n < 3'd2 ? 3'd2 : entry_q.taps_n > 3'd4 ? 3'd4 : entry_q.taps_n;
  assign left_tap  = 4'd4 - 4'(taps_n);
  assign right_tap = 4'd4 + 4'(taps_n);

  always_comb begin
    feed_valid = 1'b0;
    feed_x     = '0;
    feed_y     = '0;
    feed_quad4 = entry_q.trk.pilot;
    feed_tag   = TagW'(run_q);
    if (state_q == StRun && run_q < RunW'(FeedSlots)) begin
      if (run_q == RunW'(FreqSlot)) begin
        feed_valid = 1'b1;
        feed_x     = dot_q;
        feed_y     = cross_q;
      end else if (4'(run_q) >= left_tap && 4'(run_q) <= right_tap) begin
        feed_valid = 1'b1;
        feed_x     = CordInW'(entry_q.coh[run_q[3:0]].i);
        feed_y     = CordInW'(entry_q.coh[run_q[3:0]].q);
      end
    end
  end

  logic cordic_valid;
  logic [CordMagW-1:0] cordic_mag;
  logic signed [15:0] cordic_angle;
  logic [TagW-1:0] cordic_tag;

  sx_cordic #(
      .InW (CordInW),
      .TagW(TagW)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed_valid),
      .in_x_i     (feed_x),
      .in_y_i     (feed_y),
      .in_quad4_i (feed_quad4),
      .in_tag_i   (feed_tag),
      .out_valid_o(cordic_valid),
      .out_mag_o  (cordic_mag),
      .out_angle_o(cordic_angle),
      .out_tag_o  (cordic_tag)
  );

  // Envelopes, the running maximum, the prompt phase and the frequency
  logic [NumTaps-1:0][UW-1:0] env_q;
  logic [UW-1:0] peak_q;
  logic [3:0] peak_tap_q;
  logic signed [15:0] phase_q;
  logic signed [15:0] freq_q;
  logic tap_out;

  assign tap_out = cordic_valid && cordic_tag != TagW'(FreqSlot);

  always_ff @(posedge clk_i) begin
    if (state_q == StCapture) begin
      env_q <= '0;
    end else if (tap_out) begin
      env_q[cordic_tag[3:0]] <= UW'(cordic_mag);
      if (cordic_tag[3:0] == left_tap || UW'(cordic_mag) > peak_q) begin
        peak_q     <= UW'(cordic_mag);
        peak_tap_q <= cordic_tag[3:0];
      end
      if (cordic_tag[3:0] == 4'(Prompt)) begin
        phase_q <= cordic_angle;
      end
    end
    if (cordic_valid && cordic_tag == TagW'(FreqSlot)) begin
      freq_q <= cordic_angle;
    end
  end

  // Peak envelope without the CORDIC gain
  // Each half of the peak meets each byte of the gain in its own product, the
  // byte pairs are added in the next stage and the halves in the one after.
  // The result is read many cycles after the peak settles.
  logic [1:0][HalfW+GainByteW-1:0] gain_high_q;
  logic [1:0][HalfW+GainByteW-1:0] gain_low_q;
  logic [HalfW+2*GainByteW-1:0] gain_high_sum_q;
  logic [HalfW+2*GainByteW-1:0] gain_low_sum_q;
  logic [EnvW-1:0] peak_env_q;

  always_ff @(posedge clk_i) begin
    for (int byte_index = 0; byte_index < 2; byte_index++) begin
      gain_high_q[byte_index] <= peak_q[UW-1:HalfW] * InverseGain[byte_index*GainByteW+:GainByteW];
      gain_low_q[byte_index]  <= peak_q[HalfW-1:0] * InverseGain[byte_index*GainByteW+:GainByteW];
    end
    gain_high_sum_q <= {gain_high_q[1], GainByteW'(0)} + (HalfW + 2 * GainByteW)'(gain_high_q[0]);
    gain_low_sum_q <= {gain_low_q[1], GainByteW'(0)} + (HalfW + 2 * GainByteW)'(gain_low_q[0]);
    peak_env_q <= EnvW'(({gain_high_sum_q, HalfW'(0)} + GainProductW'(gain_low_sum_q)) >> GainShift);
  end

  // Code discriminator
  logic code_start;
  logic code_done;
  logic [3:0] code_case;
  logic signed [15:0] code_err;

  assign code_start = state_q == StRun && last_out_q;

  sx_disc_code u_code (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (code_start),
      .env_i          (env_q),
      .peak_i         (peak_q),
      .peak_tap_i     (peak_tap_q),
      .taps_n_i       (entry_q.taps_n),
      .eps_i          (entry_q.trk.loop.eps),
      .div_req_valid_o(div_req_valid_o),
      .div_req_ready_i(div_req_ready_i),
      .div_req_o      (div_req_o),
      .div_rsp_valid_i(div_rsp_valid_i),
      .div_rsp_quot_i (div_rsp_quot_i),
      .done_o         (code_done),
      .code_case_o    (code_case),
      .code_err_o     (code_err)
  );

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      run_q      <= '0;
      last_out_q <= 1'b0;
    end else begin
      last_out_q <= cordic_valid && cordic_tag == TagW'(FreqSlot);
      unique case (state_q)
        StIdle:  if (done_valid_i) state_q <= StRead;
        StRead:  if (rd_ready_i) state_q <= StCapture;
        StCapture: begin
          run_q   <= '0;
          state_q <= done_stale_i ? StIdle : StRun;
        end
        StRun: begin
          if (run_q != '1) begin
            run_q <= run_q + 1'b1;
          end
          if (last_out_q) begin
            state_q <= StCode;
          end
        end
        StCode:  if (code_done) state_q <= StOut;
        StOut:   if (out_ready_i) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  // Result
  disc_out_t out_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StCode && code_done) begin
      out_q.chan       <= chan_q;
      out_q.client     <= entry_q.client;
      out_q.gen        <= entry_q.gen;
      out_q.epoch      <= entry_q.start_epoch;
      out_q.invalid    <= entry_q.invalid;
      out_q.saturated  <= entry_q.saturated;
      out_q.first      <= first;
      out_q.lost       <= lost_q;
      out_q.trk        <= entry_q.trk;
      out_q.carr_freq  <= entry_q.carr_freq;
      out_q.code_rate  <= entry_q.code_rate;
      out_q.taps_n     <= entry_q.taps_n;
      out_q.prompt_i   <= entry_q.coh[Prompt].i;
      out_q.prompt_q   <= entry_q.coh[Prompt].q;
      out_q.data_i     <= entry_q.coh[DataArm].i;
      out_q.data_q     <= entry_q.coh[DataArm].q;
      out_q.peak_env   <= peak_env_q;
      out_q.code_case  <= code_case;
      out_q.code_err   <= code_err;
      out_q.phase_err  <= phase_q;
      out_q.freq_valid <= freq_usable;
      out_q.freq_err   <= freq_usable ? freq_q : '0;
    end
  end

  assign out_valid_o = state_q == StOut;
  assign out_o       = out_q;

  // The prompt of this interval becomes the channel's previous prompt
  assign prev_wr_en  = state_q == StOut && out_ready_i;

  always_comb begin
    prev_wr_data.valid    = !entry_q.invalid;
    prev_wr_data.gen      = entry_q.gen;
    prev_wr_data.epoch_lo = entry_q.start_epoch[EpochLoW-1:0];
    prev_wr_data.i        = mant_i_q;
    prev_wr_data.q        = mant_q_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_ok_q <= '0;
    end else begin
      logic [NumChannels-1:0] prev_ok_d;
      prev_ok_d = prev_ok_q;
      if (prev_wr_en) begin
        prev_ok_d[chan_q] = 1'b1;
      end
      prev_ok_q <= prev_ok_d & enabled_i;
    end
  end

  `SX_ASSERT_KNOWN(StateKnown, state_q)
  `SX_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `SX_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `SX_ASSERT(TapEnvelopeFits, tap_out |-> cordic_mag < (CordMagW'(1) << UW))
  `SX_ASSERT(CordicOnlyWhileRunning, cordic_valid |-> state_q == StRun)
  `SX_ASSERT(
      FactorReplicas,
      state_q == StRun |-> prev_i_rep_q == prev_q.i && prev_q_rep_q == prev_q.q && mant_i_rep_q == mant_i_q && mant_q_rep_q == mant_q_q)
  `SX_ASSERT(PeakEnvSettled, state_q == StCode && code_done |-> $past(state_q, 3) == StCode)
  `SX_ASSERT(CrossDotSettled, state_q == StRun && run_q == RunW'(FreqSlot) |-> $stable(cross_q)
                              && $stable(dot_q))
  `SX_ASSERT(FeedBeforeOutput, state_q == StRun && run_q < RunW'(FeedSlots) |-> !last_out_q)

endmodule
