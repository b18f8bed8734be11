// Radix-8 restoring divider for the span arithmetic. The top PreW bits of the
// dividend go straight into the remainder, so the caller must keep them below
// the divisor, and every cycle after that retires three quotient bits. In
// stream mode the dividend digits come from digit_i instead, one per step_i,
// and only the remainder is of use.

`include "sx_assert.svh"

module sx_corr_div #(
    parameter int unsigned DividendW = 28,
    parameter int unsigned DivisorW = 15,
    parameter int unsigned PreW = 6,
    parameter bit Stream = 1'b0,
    localparam int unsigned DigitW = 3,
    localparam int unsigned Radix = 1 << DigitW,
    localparam int unsigned Steps = (DividendW - PreW + DigitW - 1) / DigitW,
    localparam int unsigned QuotientW = Steps * DigitW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    input  logic                 step_i,
    input  logic [   DigitW-1:0] digit_i,
    output logic                 done_o,
    output logic                 digit_valid_o,
    output logic [   DigitW-1:0] digit_o,
    output logic [QuotientW-1:0] quotient_o,
    output logic [ DivisorW-1:0] remainder_o
);

  localparam int unsigned ExtW = PreW + QuotientW;
  localparam int unsigned WideW = DivisorW + DigitW;
  localparam int unsigned CountW = $clog2(Steps + 1);

  `SX_ASSERT_STATIC(PreWInRange, PreW >= 1 && PreW < DivisorW)
  `SX_ASSERT_STATIC(ExtCoversDividend, ExtW >= DividendW)

  logic [ExtW-1:0] extended;
  logic [DivisorW-1:0] remainder_q;
  logic [DivisorW-1:0] remainder_d;
  logic [QuotientW-1:0] rest_q;
  logic [QuotientW-1:0] quotient_q;
  logic [Radix-1:1][WideW-1:0] multiple_q;
  logic [Radix-1:1][WideW-1:0] multiple_d;
  logic [CountW-1:0] count_q;
  logic done_q;
  logic digit_valid_q;
  logic [DigitW-1:0] digit_q;
  logic stepping;
  logic [DigitW-1:0] next_digit;
  logic [WideW-1:0] wide;
  logic [Radix-1:1][WideW:0] difference;
  logic [DigitW-1:0] digit;

  assign extended = ExtW'(dividend_i);

  // Divisor multiples
  always_comb begin
    multiple_d[1] = WideW'(divisor_i);
    multiple_d[2] = WideW'(divisor_i) << 1;
    multiple_d[4] = WideW'(divisor_i) << 2;
    multiple_d[3] = multiple_d[2] + multiple_d[1];
    multiple_d[5] = multiple_d[4] + multiple_d[1];
    multiple_d[6] = multiple_d[4] + multiple_d[2];
    multiple_d[7] = (WideW'(divisor_i) << 3) - multiple_d[1];
  end

  // One digit
  if (Stream) begin : gen_stream
    assign stepping   = step_i;
    assign next_digit = digit_i;
  end else begin : gen_shift
    logic unused_stream;
    assign stepping = count_q != '0;
    assign next_digit = rest_q[QuotientW-1-:DigitW];
    assign unused_stream = ^{step_i, digit_i};
  end

  assign wide = {remainder_q, next_digit};

  // The multiples grow with k, so the digit is the last one that fits
  always_comb begin
    digit = '0;
    for (int unsigned k = 1; k < Radix; k++) begin
      difference[k] = {1'b0, wide} - {1'b0, multiple_q[k]};
    end
    remainder_d = DivisorW'(wide);
    for (int unsigned k = 1; k < Radix; k++) begin
      if (!difference[k][WideW]) begin
        digit = DigitW'(k);
        remainder_d = DivisorW'(difference[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_q <= 1'b0;
      digit_valid_q <= 1'b0;
    end else begin
      digit_valid_q <= stepping && !load_i;
      if (load_i) begin
        count_q <= Stream ? '0 : CountW'(Steps);
        done_q  <= 1'b0;
      end else if (!Stream && stepping) begin
        count_q <= count_q - 1'b1;
        done_q  <= count_q == CountW'(1);
      end
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      multiple_q <= multiple_d;
      remainder_q <= Stream ? '0 : DivisorW'(extended[ExtW-1-:PreW]);
      rest_q <= extended[QuotientW-1:0];
      quotient_q <= '0;
    end else if (stepping) begin
      remainder_q <= remainder_d;
      rest_q <= rest_q << DigitW;
      quotient_q <= {quotient_q[QuotientW-DigitW-1:0], digit};
    end
    if (stepping) begin
      digit_q <= digit;
    end
  end

  assign done_o = done_q;
  assign digit_valid_o = digit_valid_q;
  assign digit_o = digit_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

  `SX_ASSERT(NoLoadWhileStepping, load_i |-> Stream || count_q == '0)
  `SX_ASSERT(RemainderBelowDivisor, done_q |-> WideW'(remainder_q) < multiple_q[1])

endmodule
