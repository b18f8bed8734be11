// Loop engine state, number formats and constants
package sx_loop_pkg;

  import sx_pkg::*;

  // Filter integrators count 2^-16 of a carrier frequency word LSB
  localparam int unsigned IntegW = 64;
  localparam int unsigned IntegFrac = 16;
  localparam int unsigned LockW = 33;
  localparam int unsigned LockFrac = 4;
  localparam int unsigned SumAbsW = CohW + 6;
  localparam int unsigned SumSqW = 64;
  localparam int unsigned Cn0W = 16;
  localparam int unsigned LolW = 32;
  localparam int unsigned HalfW = IntegW / 2;

  // Multiplier operands
  localparam int unsigned MulAW = 48;
  localparam int unsigned MulBW = 32;
  localparam int unsigned MulPW = MulAW + MulBW;

  // Per-channel state, one RAM word
  typedef struct packed {
    gen_t                     gen;
    logic signed [IntegW-1:0] vel;
    logic signed [IntegW-1:0] acc;
    logic [LockW-1:0]         lock_i;
    logic [LockW-1:0]         lock_q;
    logic                     locked;
    logic [LolW-1:0]          out_of_lock;
    logic [SumAbsW-1:0]       cn0_s1;
    logic [SumSqW-1:0]        cn0_s2;
    logic [5:0]               cn0_count;
    logic [Cn0W-1:0]          cn0;
    logic                     cn0_valid;
    logic [3:0]               rec_count;
    logic                     lost;
  } loop_state_t;

  // Results of one interval from the arithmetic unit
  typedef struct packed {
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeRateW-1:0]        code_rate;
  } loop_cmd_t;

  // Frequency word per Hz is G = 2^48 / 40.92e6. Natural frequencies are in
  // 2^-20 rad/s per bandwidth code, the G-scaled ones in 2^-16 word LSB per
  // cycle per bandwidth code.
  localparam logic [MulAW-1:0] OmegaSecond = 48'd247306;
  localparam logic [MulAW-1:0] OmegaThird = 48'd167077;
  localparam logic [MulAW-1:0] OmegaFllFirst = 48'd524288;
  localparam logic [MulAW-1:0] GainSecond = 48'd106320801251;
  localparam logic [MulAW-1:0] GainThird = 48'd71829222005;
  localparam logic [MulAW-1:0] GainFllFirst = 48'd225400098652;

  // Loop constants in 2^-28
  localparam logic [MulBW-1:0] FactorOne = 32'd268435456;
  localparam logic [MulBW-1:0] FactorA2 = 32'd379567735;
  localparam logic [MulBW-1:0] FactorA3 = 32'd295279002;
  localparam logic [MulBW-1:0] FactorB3 = 32'd644245094;

  // Coherent time in 2^-40 s per chip, at 1.023 Mchip/s
  localparam logic [MulAW-1:0] SecondsPerChip = 48'd1074791;

  // DLL gain 4 B in 2^-16 code rate LSB per chip, per 1/64 Hz
  localparam logic [MulAW-1:0] DllGain = 48'd429917;

  // Carrier aiding, 2^32 / 1540, and the nominal 1.023 MHz code rate
  localparam logic [MulBW-1:0] AidFactor = 32'd2788940;
  localparam logic [CodeRateW-1:0] NominalCodeRate = 32'd107374182;
  localparam logic [CodeRateW-1:0] MaxCodeRate = 32'h07FF_FFFF;

  // C/N0: 10 log10(2) in 2^-16, and 10 log10(1.023e6 / 2^16) in 2^-8 dB
  localparam logic [MulBW-1:0] DbPerOctave = 32'd197283;
  localparam int signed Cn0Offset = 3055;

  // Results of the product steps of one update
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

  // Sequence of one update
  typedef enum logic [3:0] {
    CalcIdle,
    CalcCoef,
    CalcSum,
    CalcAid,
    CalcNorm,
    CalcNormShift,
    CalcCn0Mul,
    CalcDiff,
    CalcDiffHigh,
    CalcScale,
    CalcDivReq,
    CalcDivWait,
    CalcLog,
    CalcLogDiff,
    CalcDb,
    CalcDone
  } calc_state_e;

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

endpackage
