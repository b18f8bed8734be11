// Arithmetic of one loop update. We derive the filter coefficients from the
// bandwidths and the coherent time and run the carrier and code filters, and
// every few intervals we form the C/N0 estimate. All products go through one
// pipelined multiplier, issued in waves of independent steps, and the wide
// signed sums through the two-cycle saturating adder of sx_loop_sum.

`include "sx_assert.svh"

module sx_loop_calc
  import sx_pkg::*;
  import sx_loop_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  disc_out_t                  in_i,
    input  loop_state_t                state_i,
    output logic                       busy_o,
    output logic                       done_o,
    output loop_state_t                state_o,
    output loop_cmd_t                  cmd_o,
    // shared divider
    output logic                       div_req_valid_o,
    input  logic                       div_req_ready_i,
    output div_req_t                   div_req_o,
    input  logic                       div_rsp_valid_i,
    input  logic        [DivQuotW-1:0] div_rsp_quot_i
);

  localparam int unsigned LastCoefStep = 23;

  typedef enum logic [1:0] {
    Sat32,
    Sat48,
    Sat63
  } sat_e;

  typedef struct packed {
    logic             valid;
    logic             barrier;
    logic [MulAW-1:0] a;
    logic [MulBW-1:0] b;
    value_e           dest;
    logic [5:0]       shift;
    sat_e             sat;
    logic             neg;
  } op_t;

  typedef struct packed {
    value_e     dest;
    logic [5:0] shift;
    sat_e       sat;
    logic       neg;
  } tag_t;

  calc_state_e state_q;
  calc_state_e state_d;
  logic [4:0] step_q;
  logic [4:0] step_d;
  logic signed [IntegW-1:0] value_q[NumValues];
  logic [2:0] in_flight_q;
  logic pipe_empty;

  op_t op;
  logic issue;
  logic [MulAW-1:0] mul_a;
  logic [MulBW-1:0] mul_b;
  tag_t tag_in;
  tag_t tag_out;
  logic mul_valid;
  logic [MulPW-1:0] mul_product;
  logic [MulPW-1:0] shifted;
  logic [63:0] magnitude;
  logic scaled_valid_q;
  logic [63:0] scaled_q;
  value_e scaled_dest_q;
  logic scaled_neg_q;
  logic value_neg_q[NumValues];

  logic third;
  logic [14:0] dump_chips;
  logic [9:0] pll_bw;
  logic [9:0] fll_bw;
  logic [9:0] dll_bw;
  logic [15:0] phase_mag;
  logic [15:0] freq_mag;
  logic [15:0] code_mag;
  logic phase_neg;
  logic freq_neg;
  logic code_neg;
  logic [CohW-1:0] prompt_i_mag;
  logic [CohW-1:0] prompt_q_mag;
  logic [15:0] phase_mag_q;
  logic [15:0] freq_mag_q;
  logic [15:0] code_mag_q;
  logic phase_neg_q;
  logic freq_neg_q;
  logic code_neg_q;
  logic [CohW-1:0] prompt_i_mag_q;
  logic [CohW-1:0] prompt_q_mag_q;
  logic cn0_due;
  logic [6:0] cn0_len;

  logic signed [IntegW-1:0] sum;
  logic signed [IntegW-1:0] acc;
  logic signed [IntegW-1:0] vel;
  logic signed [CarrFreqW-1:0] freq;
  logic [CodeRateW-1:0] code_rate;
  logic [SumAbsW-1:0] s1;
  logic [SumSqW-1:0] s2;
  logic signed [15:0] log_diff;
  logic [Cn0W-1:0] cn0;
  logic cn0_valid;

  function automatic op_t make_op(logic barrier, logic [MulAW-1:0] a, logic [MulBW-1:0] b,
                                  value_e dest, logic [5:0] shift, sat_e sat, logic neg);
    op_t o;
    o.valid = 1'b1;
    o.barrier = barrier;
    o.a = a;
    o.b = b;
    o.dest = dest;
    o.shift = shift;
    o.sat = sat;
    o.neg = neg;
    return o;
  endfunction

  // Interval inputs
  assign third = in_i.trk.loop.third;
  assign dump_chips = 15'(in_i.trk.dump_len_m1) + 15'd1;
  assign pll_bw = in_i.trk.loop_bw.pll_bw;
  assign fll_bw = in_i.trk.loop_bw.fll_bw;
  assign dll_bw = in_i.trk.loop_bw.dll_bw;
  assign cn0_len = 7'(in_i.trk.loop.cn0_len_m1) + 7'd1;
  assign cn0_due = state_i.cn0_count == in_i.trk.loop.cn0_len_m1;

  // The FLL input is zero without a valid cross-dot output or with FLL assist off
  always_comb begin
    phase_neg = in_i.phase_err[15];
    phase_mag = phase_neg ? 16'(-in_i.phase_err) : 16'(in_i.phase_err);
    freq_neg  = 1'b0;
    freq_mag  = '0;
    if (in_i.trk.loop.fll && in_i.freq_valid) begin
      freq_neg = in_i.freq_err[15];
      freq_mag = freq_neg ? 16'(-in_i.freq_err) : 16'(in_i.freq_err);
    end
    code_neg = in_i.code_err[15];
    code_mag = code_neg ? 16'(-in_i.code_err) : 16'(in_i.code_err);
    prompt_i_mag = in_i.prompt_i[CohW-1] ? CohW'(-in_i.prompt_i) : CohW'(in_i.prompt_i);
    prompt_q_mag = in_i.prompt_q[CohW-1] ? CohW'(-in_i.prompt_q) : CohW'(in_i.prompt_q);
  end

  // Interval operands, held for the update
  always_ff @(posedge clk_i) begin
    if (state_q == CalcIdle && start_i) begin
      phase_mag_q <= phase_mag;
      freq_mag_q <= freq_mag;
      code_mag_q <= code_mag;
      phase_neg_q <= phase_neg;
      freq_neg_q <= freq_neg;
      code_neg_q <= code_neg;
      prompt_i_mag_q <= prompt_i_mag;
      prompt_q_mag_q <= prompt_q_mag;
    end
  end

  // Coefficient and filter program
  always_comb begin
    op = '0;
    unique case (step_q)
      5'd0: op = make_op(1'b0, MulAW'(dump_chips), MulBW'(in_i.trk.coh_k), VKd, 6'd0, Sat63, 1'b0);
      5'd1:
      op = make_op(1'b0, third ? OmegaThird : OmegaSecond, MulBW'(pll_bw), VW, 6'd0, Sat63, 1'b0);
      5'd2:
      op = make_op(1'b0, third ? OmegaSecond : OmegaFllFirst, MulBW'(fll_bw), VWf, 6'd0, Sat63,
                   1'b0);
      5'd3:
      op = make_op(1'b0, third ? GainThird : GainSecond, MulBW'(pll_bw), VWg, 6'd0, Sat63, 1'b0);
      5'd4:
      op =
          make_op(1'b0, third ? GainSecond : GainFllFirst, MulBW'(fll_bw), VWgf, 6'd0, Sat63, 1'b0);
      5'd5: op = make_op(1'b0, DllGain, MulBW'(dll_bw), VDll, 6'd0, Sat63, 1'b0);
      5'd6:
      op = make_op(1'b0, MulAW'(prompt_i_mag_q), MulBW'(prompt_i_mag_q), VSqI, 6'd0, Sat63, 1'b0);
      5'd7:
      op = make_op(1'b0, MulAW'(prompt_q_mag_q), MulBW'(prompt_q_mag_q), VSqQ, 6'd0, Sat63, 1'b0);

      5'd8: op = make_op(1'b1, SecondsPerChip, value_q[VKd][MulBW-1:0], VT, 6'd8, Sat32, 1'b0);
      5'd9:
      op = make_op(1'b0, value_q[VWg][MulAW-1:0], third ? FactorB3 : FactorA2, VOut, 6'd28, Sat48,
                   1'b0);
      5'd10:
      op = make_op(1'b0, value_q[VWgf][MulAW-1:0], third ? FactorA2 : FactorOne, VVelF, 6'd28,
                   Sat48, 1'b0);

      5'd11:
      op = make_op(1'b1, value_q[VW][MulAW-1:0], value_q[VT][MulBW-1:0], VX, 6'd24, Sat32, 1'b0);
      5'd12:
      op = make_op(1'b0, value_q[VWf][MulAW-1:0], value_q[VT][MulBW-1:0], VXf, 6'd24, Sat32, 1'b0);

      5'd13:
      op = make_op(1'b1, value_q[VX][MulAW-1:0], third ? FactorA3 : FactorOne, VAx, 6'd28, Sat32,
                   1'b0);
      5'd14:
      op = make_op(1'b0, value_q[VX][MulAW-1:0], value_q[VX][MulBW-1:0], VX2, 6'd28, Sat32, 1'b0);
      5'd15:
      op = make_op(1'b0, value_q[VWgf][MulAW-1:0], value_q[VXf][MulBW-1:0], VAccF, 6'd28, Sat48,
                   1'b0);

      5'd16:
      op =
          make_op(1'b1, value_q[VWg][MulAW-1:0], value_q[VAx][MulBW-1:0], VVel, 6'd28, Sat48, 1'b0);
      5'd17:
      op =
          make_op(1'b0, value_q[VWg][MulAW-1:0], value_q[VX2][MulBW-1:0], VAcc, 6'd28, Sat48, 1'b0);

      5'd18:
      op = make_op(1'b1, value_q[VAcc][MulAW-1:0], MulBW'(phase_mag_q), VPAcc, 6'd16, Sat63,
                   phase_neg_q);
      5'd19:
      op = make_op(1'b0, value_q[VAccF][MulAW-1:0], MulBW'(freq_mag_q), VPAccF, 6'd16, Sat63,
                   freq_neg_q);
      5'd20:
      op = make_op(1'b0, value_q[VVel][MulAW-1:0], MulBW'(phase_mag_q), VPVel, 6'd16, Sat63,
                   phase_neg_q);
      5'd21:
      op = make_op(1'b0, value_q[VVelF][MulAW-1:0], MulBW'(freq_mag_q), VPVelF, 6'd16, Sat63,
                   freq_neg_q);
      5'd22:
      op = make_op(1'b0, value_q[VOut][MulAW-1:0], MulBW'(phase_mag_q), VPOut, 6'd16, Sat63,
                   phase_neg_q);
      5'd23:
      op = make_op(1'b0, value_q[VDll][MulAW-1:0], MulBW'(code_mag_q), VPDll, 6'd28, Sat63,
                   code_neg_q);
      default: op = '0;
    endcase
  end

  // Multiplier issue
  always_comb begin
    issue = 1'b0;
    tag_in = '0;
    tag_in.dest = op.dest;
    tag_in.shift = op.shift;
    tag_in.sat = op.sat;
    tag_in.neg = op.neg;
    mul_a = op.a;
    mul_b = op.b;

    unique case (state_q)
      CalcCoef: issue = op.valid && (!op.barrier || pipe_empty);
      CalcAid: begin
        issue  = step_q == '0;
        mul_a  = freq[CarrFreqW-1] ? MulAW'(-freq) : MulAW'(freq);
        mul_b  = AidFactor;
        tag_in = '{dest: VPAid, shift: 6'd48, sat: Sat32, neg: freq[CarrFreqW-1]};
      end
      CalcCn0Mul: begin
        issue = step_q < 5'd2;
        if (step_q == '0) begin
          mul_a  = MulAW'(s1);
          mul_b  = MulBW'(s1);
          tag_in = '{dest: VPNum, shift: 6'd0, sat: Sat63, neg: 1'b0};
        end else begin
          mul_a  = MulAW'(s2);
          mul_b  = MulBW'(cn0_len);
          tag_in = '{dest: VPDen, shift: 6'd0, sat: Sat63, neg: 1'b0};
        end
      end
      CalcDb: begin
        issue  = step_q == '0;
        mul_a  = log_diff[15] ? MulAW'(-log_diff) : MulAW'(log_diff);
        mul_b  = DbPerOctave;
        tag_in = '{dest: VPDb, shift: 6'd18, sat: Sat32, neg: log_diff[15]};
      end
      default:  issue = 1'b0;
    endcase
  end

  sx_loop_mul #(
      .TagW($bits(tag_t))
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (issue),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .tag_i    (tag_in),
      .valid_o  (mul_valid),
      .product_o(mul_product),
      .tag_o    (tag_out)
  );

  // Product scaling and saturation, then the sign in a stage of its own
  always_comb begin
    shifted = mul_product >> tag_out.shift;
    unique case (tag_out.sat)
      Sat32:   magnitude = |shifted[MulPW-1:32] ? 64'(32'hFFFF_FFFF) : 64'(shifted[31:0]);
      Sat48:   magnitude = |shifted[MulPW-1:48] ? 64'({48{1'b1}}) : 64'(shifted[47:0]);
      default: magnitude = |shifted[MulPW-1:63] ? {1'b0, {63{1'b1}}} : 64'(shifted[62:0]);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      scaled_valid_q <= mul_valid;
      in_flight_q <= in_flight_q + 3'(issue) - 3'(scaled_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      scaled_q <= magnitude;
      scaled_dest_q <= tag_out.dest;
      scaled_neg_q <= tag_out.neg;
    end
  end

  assign pipe_empty = in_flight_q == '0;

  // Products keep their sign beside the magnitude, and the saturating adder
  // applies it. A 64-bit negate here would not fit the cycle.
  always_ff @(posedge clk_i) begin
    if (scaled_valid_q) begin
      value_q[scaled_dest_q] <= scaled_q;
      value_neg_q[scaled_dest_q] <= scaled_neg_q;
    end
  end

  // Wide sums
  sx_loop_sum u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .calc_state_i(state_q),
      .step_i      (step_q),
      .third_i     (third),
      .acc_i       (state_i.acc),
      .vel_i       (state_i.vel),
      .value_i     (value_q),
      .value_neg_i (value_neg_q),
      .sum_o       (sum),
      .acc_o       (acc),
      .vel_o       (vel),
      .freq_o      (freq),
      .code_rate_o (code_rate)
  );

  // C/N0 estimate
  sx_loop_cn0 u_cn0 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .calc_state_i   (state_q),
      .step_i         (step_q),
      .s1_i           (state_i.cn0_s1),
      .s2_i           (state_i.cn0_s2),
      .cn0_i          (state_i.cn0),
      .cn0_valid_i    (state_i.cn0_valid),
      .prompt_mag_i   (prompt_i_mag_q),
      .value_i        (value_q),
      .sum_i          (sum),
      .s1_o           (s1),
      .s2_o           (s2),
      .log_diff_o     (log_diff),
      .cn0_o          (cn0),
      .cn0_valid_o    (cn0_valid),
      .div_req_valid_o(div_req_valid_o),
      .div_req_ready_i(div_req_ready_i),
      .div_req_o      (div_req_o),
      .div_rsp_valid_i(div_rsp_valid_i),
      .div_rsp_quot_i (div_rsp_quot_i)
  );

  // Sequence
  always_comb begin
    state_d = state_q;
    step_d  = step_q;

    unique case (state_q)
      CalcIdle: begin
        if (start_i) begin
          state_d = CalcCoef;
          step_d  = '0;
        end
      end
      CalcCoef: begin
        if (step_q > 5'(LastCoefStep)) begin
          if (pipe_empty) begin
            state_d = CalcSum;
            step_d  = '0;
          end
        end else if (issue) begin
          step_d = step_q + 5'd1;
        end
      end
      CalcSum: begin
        step_d = step_q + 5'd1;
        if (step_q == 5'd11) begin
          state_d = CalcAid;
          step_d  = '0;
        end
      end
      CalcAid: begin
        if (step_q != 5'd1 || pipe_empty) begin
          step_d = step_q + 5'd1;
        end
        if (step_q == 5'd4) begin
          state_d = cn0_due ? CalcNorm : CalcDone;
          step_d  = '0;
        end
      end
      CalcNorm:     state_d = CalcNormShift;
      CalcNormShift: begin
        state_d = CalcCn0Mul;
        step_d  = '0;
      end
      CalcCn0Mul: begin
        step_d = step_q < 5'd2 ? step_q + 5'd1 : step_q;
        if (step_q == 5'd2 && pipe_empty) begin
          state_d = CalcDiff;
        end
      end
      CalcDiff:     state_d = CalcDiffHigh;
      CalcDiffHigh: state_d = CalcScale;
      CalcScale:    state_d = CalcDivReq;
      CalcDivReq: begin
        if (div_req_ready_i) begin
          state_d = CalcDivWait;
        end
      end
      CalcDivWait: begin
        if (div_rsp_valid_i) begin
          state_d = CalcLog;
        end
      end
      CalcLog:      state_d = CalcLogDiff;
      CalcLogDiff: begin
        state_d = CalcDb;
        step_d  = '0;
      end
      CalcDb: begin
        if (step_q != 5'd1 || pipe_empty) begin
          step_d = step_q + 5'd1;
        end
        if (step_q == 5'd2) begin
          state_d = CalcDone;
        end
      end
      CalcDone:     state_d = CalcIdle;
      default:      state_d = CalcIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CalcIdle;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      step_q  <= step_d;
    end
  end

  // Outputs
  always_comb begin
    state_o = state_i;
    state_o.acc = acc;
    state_o.vel = vel;
    if (cn0_due) begin
      state_o.cn0_s1 = '0;
      state_o.cn0_s2 = '0;
      state_o.cn0_count = '0;
    end else begin
      state_o.cn0_s1 = s1;
      state_o.cn0_s2 = s2;
      state_o.cn0_count = state_i.cn0_count + 6'd1;
    end
    state_o.cn0 = cn0;
    state_o.cn0_valid = cn0_valid;
  end

  assign cmd_o.carr_freq = freq;
  assign cmd_o.code_rate = code_rate;
  assign busy_o = state_q != CalcIdle;
  assign done_o = state_q == CalcDone;

  `SX_ASSERT(StartWhenIdle, start_i |-> state_q == CalcIdle)
  `SX_ASSERT(PipeNeverOverfills, in_flight_q <= 3'd5)
  `SX_ASSERT(InputsStable, busy_o && !done_o |=> $stable(in_i) && $stable(state_i))

endmodule
