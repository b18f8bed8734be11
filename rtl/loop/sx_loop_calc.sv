// Arithmetic of one loop update. We derive the filter coefficients from the
// bandwidths and the coherent time, run the carrier and code filters, and every
// few intervals form the C/N0 estimate through the shared divider. All products
// go through one pipelined multiplier, issued in waves of independent steps,
// and the wide signed sums through one two-cycle saturating adder.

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

  typedef enum logic [4:0] {
    VKd,
    VW,
    VWf,
    VWg,
    VWgf,
    VDll,
    VSqI,
    VSqQ,
    VT,
    VOut,
    VVelF,
    VX,
    VXf,
    VAx,
    VX2,
    VAccF,
    VVel,
    VAcc,
    VPAcc,
    VPAccF,
    VPVel,
    VPVelF,
    VPOut,
    VPDll,
    VPAid,
    VPNum,
    VPDen,
    VPDb
  } value_e;

  localparam int unsigned NumValues = 28;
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

  typedef enum logic [3:0] {
    StIdle,
    StCoef,
    StSum,
    StAid,
    StNorm,
    StNormShift,
    StCn0Mul,
    StDiff,
    StDiffHigh,
    StScale,
    StDivReq,
    StDivWait,
    StLog,
    StLogDiff,
    StDb,
    StDone
  } state_e;

  localparam int unsigned HalfW = IntegW / 2;
  localparam int unsigned RateBits = $clog2(MaxCodeRate);

  state_e state_q;
  state_e state_d;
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

  logic signed [IntegW-1:0] acc_q;
  logic signed [IntegW-1:0] vel_q;
  logic signed [CarrFreqW-1:0] freq_q;
  logic [CodeRateW-1:0] code_rate_q;
  logic [SumAbsW-1:0] s1_q;
  logic [SumSqW-1:0] s2_q;
  logic s2_carry_q;
  logic [3:0] norm_shift_q;
  logic [MulAW-1:0] num_q;
  logic [DivDenW-1:0] den_q;
  logic signed [IntegW-1:0] diff_q;
  logic diff_borrow_q;
  logic signed [IntegW-1:0] aided_rate_q;
  logic [DivQuotW-1:0] quot_q;
  logic [14:0] log_quot;
  logic [14:0] log_chips;
  logic [14:0] log_quot_q;
  logic [14:0] log_chips_q;
  logic signed [15:0] log_diff_q;

  logic signed [IntegW-1:0] add_x;
  logic signed [IntegW-1:0] add_y;
  logic add_cin;
  logic [HalfW:0] add_low_q;
  logic [HalfW:0] add_high_q;
  logic [HalfW:0] add_high_inc_q;
  logic [HalfW:0] add_x_high;
  logic [HalfW:0] add_y_high;
  logic signed [IntegW-1:0] add_sum;
  logic [Cn0W-1:0] cn0_q;
  logic cn0_valid_q;

  // Sum with a carry in as one adder, the carry entering below the LSB
  function automatic logic [HalfW:0] add_carry(logic [HalfW:0] x, logic [HalfW:0] y, logic carry);
    // verilator lint_off UNUSEDSIGNAL
    logic [HalfW+1:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    sum = {x, 1'b1} + {y, carry};
    return sum[HalfW+1:1];
  endfunction

  function automatic logic [HalfW-1:0] add_high(logic [HalfW-1:0] x, logic [HalfW-1:0] y,
                                                logic carry);
    return HalfW'(add_carry({1'b0, x}, {1'b0, y}, carry));
  endfunction

  // A product as an adder operand, inverted with a carry in of one when negative
  function automatic logic [IntegW:0] product_operand(value_e index);
    return value_neg_q[index] ? {1'b1, ~value_q[index]} : {1'b0, value_q[index]};
  endfunction

  // Number of significant bits
  function automatic logic [6:0] bit_length(logic [63:0] x);
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (x[i]) begin
        length = 7'(i + 1);
      end
    end
    return length;
  endfunction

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
    if (state_q == StIdle && start_i) begin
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
      StCoef:  issue = op.valid && (!op.barrier || pipe_empty);
      StAid: begin
        issue  = step_q == '0;
        mul_a  = freq_q[CarrFreqW-1] ? MulAW'(-freq_q) : MulAW'(freq_q);
        mul_b  = AidFactor;
        tag_in = '{dest: VPAid, shift: 6'd48, sat: Sat32, neg: freq_q[CarrFreqW-1]};
      end
      StCn0Mul: begin
        issue = step_q < 5'd2;
        if (step_q == '0) begin
          mul_a  = MulAW'(s1_q);
          mul_b  = MulBW'(s1_q);
          tag_in = '{dest: VPNum, shift: 6'd0, sat: Sat63, neg: 1'b0};
        end else begin
          mul_a  = MulAW'(s2_q);
          mul_b  = MulBW'(cn0_len);
          tag_in = '{dest: VPDen, shift: 6'd0, sat: Sat63, neg: 1'b0};
        end
      end
      StDb: begin
        issue  = step_q == '0;
        mul_a  = log_diff_q[15] ? MulAW'(-log_diff_q) : MulAW'(log_diff_q);
        mul_b  = DbPerOctave;
        tag_in = '{dest: VPDb, shift: 6'd18, sat: Sat32, neg: log_diff_q[15]};
      end
      default: issue = 1'b0;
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

  // Log of the quotient and of the coherent time in chips
  sx_loop_log u_log_quot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(quot_q | 32'd1),
      .log_o  (log_quot)
  );

  sx_loop_log u_log_chips (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(32'(value_q[VKd][19:0]) | 32'd1),
      .log_o  (log_chips)
  );

  // Sequence
  always_comb begin
    state_d = state_q;
    step_d  = step_q;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StCoef;
          step_d  = '0;
        end
      end
      StCoef: begin
        if (step_q > 5'(LastCoefStep)) begin
          if (pipe_empty) begin
            state_d = StSum;
            step_d  = '0;
          end
        end else if (issue) begin
          step_d = step_q + 5'd1;
        end
      end
      StSum: begin
        step_d = step_q + 5'd1;
        if (step_q == 5'd11) begin
          state_d = StAid;
          step_d  = '0;
        end
      end
      StAid: begin
        if (step_q != 5'd1 || pipe_empty) begin
          step_d = step_q + 5'd1;
        end
        if (step_q == 5'd4) begin
          state_d = cn0_due ? StNorm : StDone;
          step_d  = '0;
        end
      end
      StNorm:     state_d = StNormShift;
      StNormShift: begin
        state_d = StCn0Mul;
        step_d  = '0;
      end
      StCn0Mul: begin
        step_d = step_q < 5'd2 ? step_q + 5'd1 : step_q;
        if (step_q == 5'd2 && pipe_empty) begin
          state_d = StDiff;
        end
      end
      StDiff:     state_d = StDiffHigh;
      StDiffHigh: state_d = StScale;
      StScale:    state_d = StDivReq;
      StDivReq: begin
        if (div_req_ready_i) begin
          state_d = StDivWait;
        end
      end
      StDivWait: begin
        if (div_rsp_valid_i) begin
          state_d = StLog;
        end
      end
      StLog:      state_d = StLogDiff;
      StLogDiff: begin
        state_d = StDb;
        step_d  = '0;
      end
      StDb: begin
        if (step_q != 5'd1 || pipe_empty) begin
          step_d = step_q + 5'd1;
        end
        if (step_q == 5'd2) begin
          state_d = StDone;
        end
      end
      StDone:     state_d = StIdle;
      default:    state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      step_q  <= step_d;
    end
  end

  // Saturating adder operands
  always_comb begin
    add_x   = '0;
    add_y   = '0;
    add_cin = 1'b0;
    if (state_q == StSum) begin
      unique case (step_q)
        5'd0: begin
          add_x = state_i.acc;
          {add_cin, add_y} = product_operand(VPAcc);
        end
        5'd2: begin
          add_x = acc_q;
          {add_cin, add_y} = product_operand(VPAccF);
        end
        5'd4: begin
          add_x = state_i.vel;
          add_y = acc_q;
        end
        5'd6: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPVel);
        end
        5'd8: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPVelF);
        end
        5'd10: begin
          add_x = vel_q;
          {add_cin, add_y} = product_operand(VPOut);
        end
        default: ;
      endcase
    end else if (state_q == StAid && step_q == 5'd1) begin
      add_x = IntegW'(NominalCodeRate);
      {add_cin, add_y} = product_operand(VPAid);
    end else if (state_q == StAid && step_q == 5'd3) begin
      add_x = aided_rate_q;
      {add_cin, add_y} = product_operand(VPDll);
    end else if (state_q == StDb && step_q == 5'd1) begin
      add_x = IntegW'(Cn0Offset);
      {add_cin, add_y} = product_operand(VPDb);
    end
  end

  // We add the halves in one cycle, the upper one for both carries, and
  // select and saturate in the next, because a 64-bit add does not fit.
  assign add_x_high = {add_x[IntegW-1], add_x[IntegW-1:HalfW]};
  assign add_y_high = {add_y[IntegW-1], add_y[IntegW-1:HalfW]};

  always_ff @(posedge clk_i) begin
    add_low_q <= add_carry({1'b0, add_x[HalfW-1:0]}, {1'b0, add_y[HalfW-1:0]}, add_cin);
    add_high_q <= add_carry(add_x_high, add_y_high, 1'b0);
    add_high_inc_q <= add_carry(add_x_high, add_y_high, 1'b1);
  end

  always_comb begin
    logic [HalfW:0] high;
    high = add_low_q[HalfW] ? add_high_inc_q : add_high_q;
    add_sum = {high[HalfW-1:0], add_low_q[HalfW-1:0]};
    if (high[HalfW] != high[HalfW-1]) begin
      add_sum = high[HalfW] ? {1'b1, {(IntegW - 1) {1'b0}}} : {1'b0, {(IntegW - 1) {1'b1}}};
    end
  end

  // Filter sums, two cycles each
  always_ff @(posedge clk_i) begin
    if (state_q == StSum) begin
      unique case (step_q)
        5'd1, 5'd3: acc_q <= third ? add_sum : '0;
        5'd5, 5'd7, 5'd9: vel_q <= add_sum;
        5'd11: freq_q <= CarrFreqW'(add_sum >>> IntegFrac);
        default: ;
      endcase
    end
  end

  // Code rate from the nominal rate, carrier aiding and the DLL, clamped to
  // the CODE_RATE field
  always_ff @(posedge clk_i) begin
    if (state_q == StAid && step_q == 5'd2) begin
      aided_rate_q <= add_sum;
    end
    if (state_q == StAid && step_q == 5'd4) begin
      if (add_sum[IntegW-1]) begin
        code_rate_q <= '0;
      end else if (|add_sum[IntegW-2:RateBits]) begin
        code_rate_q <= MaxCodeRate;
      end else begin
        code_rate_q <= CodeRateW'(add_sum);
      end
    end
  end

  // C/N0 sums, the 64-bit one in halves
  always_ff @(posedge clk_i) begin
    if (state_q == StSum) begin
      unique case (step_q)
        5'd0: begin
          s1_q <= state_i.cn0_s1 + SumAbsW'(prompt_i_mag_q);
          {s2_carry_q, s2_q[HalfW-1:0]} <= {1'b0, state_i.cn0_s2[HalfW-1:0]} +
              {1'b0, value_q[VSqI][HalfW-1:0]};
        end
        5'd1: begin
          s2_q[SumSqW-1:HalfW] <=
              add_high(state_i.cn0_s2[SumSqW-1:HalfW], value_q[VSqI][IntegW-1:HalfW], s2_carry_q);
        end
        5'd2: begin
          {s2_carry_q, s2_q[HalfW-1:0]} <= {1'b0, s2_q[HalfW-1:0]} +
              {1'b0, value_q[VSqQ][HalfW-1:0]};
        end
        5'd3: begin
          s2_q[SumSqW-1:HalfW] <=
              add_high(s2_q[SumSqW-1:HalfW], value_q[VSqQ][IntegW-1:HalfW], s2_carry_q);
        end
        default: ;
      endcase
    end else if (state_q == StNorm) begin
      logic [6:0] length;
      length = bit_length(s2_q);
      norm_shift_q <= length > 7'd46 ? 4'((length - 7'd45) >> 1) : 4'd0;
    end else if (state_q == StNormShift) begin
      s1_q <= s1_q >> norm_shift_q;
      s2_q <= s2_q >> (2 * norm_shift_q);
    end
  end

  // Divider operands: the denominator keeps 16 significant bits, and the
  // quotient has 16 fraction bits
  always_ff @(posedge clk_i) begin
    if (state_q == StDiff) begin
      {diff_borrow_q, diff_q[HalfW-1:0]} <= {1'b0, value_q[VPDen][HalfW-1:0]} -
          {1'b0, value_q[VPNum][HalfW-1:0]};
    end
    if (state_q == StDiffHigh) begin
      diff_q[IntegW-1:HalfW] <=
          add_high(value_q[VPDen][IntegW-1:HalfW], ~value_q[VPNum][IntegW-1:HalfW], !diff_borrow_q);
    end
    if (state_q == StScale) begin
      logic [IntegW-1:0] den;
      logic [6:0] length;
      logic [6:0] shift;
      logic [IntegW-1:0] num;
      den = diff_q < 0 ? '0 : diff_q;
      length = bit_length(den);
      shift = length > 7'd16 ? length - 7'd16 : 7'd0;
      den_q <= DivDenW'(den >> shift);
      num = value_q[VPNum] >> shift;
      num_q <= |num[IntegW-1:MulAW-16] ? {MulAW{1'b1}} : {num[MulAW-17:0], 16'd0};
    end
    if (state_q == StDivWait && div_rsp_valid_i) begin
      quot_q <= div_rsp_quot_i;
    end
    if (state_q == StLog) begin
      log_quot_q  <= log_quot;
      log_chips_q <= log_chips;
    end
    if (state_q == StLogDiff) begin
      log_diff_q <= 16'(log_quot_q) - 16'(log_chips_q);
    end
  end

  // Estimate in 2^-8 dB-Hz
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q <= '0;
      cn0_valid_q <= 1'b0;
    end else if (state_q == StDb && step_q == 5'd2) begin
      logic signed [IntegW-1:0] level;
      level = add_sum;
      if (quot_q == '0 || level < 0) begin
        cn0_q <= '0;
      end else if (level > IntegW'({Cn0W{1'b1}})) begin
        cn0_q <= '1;
      end else begin
        cn0_q <= Cn0W'(level);
      end
      cn0_valid_q <= 1'b1;
    end else if (state_q == StIdle && start_i) begin
      cn0_q <= state_i.cn0;
      cn0_valid_q <= state_i.cn0_valid;
    end
  end

  // Outputs
  always_comb begin
    state_o = state_i;
    state_o.acc = acc_q;
    state_o.vel = vel_q;
    if (cn0_due) begin
      state_o.cn0_s1 = '0;
      state_o.cn0_s2 = '0;
      state_o.cn0_count = '0;
    end else begin
      state_o.cn0_s1 = s1_q;
      state_o.cn0_s2 = s2_q;
      state_o.cn0_count = state_i.cn0_count + 6'd1;
    end
    state_o.cn0 = cn0_q;
    state_o.cn0_valid = cn0_valid_q;
  end

  assign cmd_o.carr_freq = freq_q;
  assign cmd_o.code_rate = code_rate_q;
  assign busy_o = state_q != StIdle;
  assign done_o = state_q == StDone;

  assign div_req_valid_o = state_q == StDivReq;
  assign div_req_o.num = num_q;
  assign div_req_o.den = den_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> state_q == StIdle)
  `SX_ASSERT(DivRspOnlyWhenWaiting, div_rsp_valid_i |-> state_q == StDivWait)
  `SX_ASSERT(DivReqHeld, div_req_valid_o && !div_req_ready_i |=> div_req_valid_o && $stable
                         (div_req_o))
  `SX_ASSERT_STATIC(RateFieldMask, MaxCodeRate == CodeRateW'((64'd1 << RateBits) - 1))
  `SX_ASSERT(PipeNeverOverfills, in_flight_q <= 3'd5)
  `SX_ASSERT(InputsStable, busy_o && !done_o |=> $stable(in_i) && $stable(state_i))

endmodule
