// Twiddle table of the fine-frequency FFT, W_128^t in 2^-14

`include "sx_assert.svh"

module sx_search_fft_twiddle
  import sx_search_pkg::*;
(
    input  logic        [            5:0] index_i,
    output logic signed [FftTwiddleW-1:0] re_o,
    output logic signed [FftTwiddleW-1:0] im_o
);

  typedef struct packed {
    logic signed [FftTwiddleW-1:0] re;
    logic signed [FftTwiddleW-1:0] im;
  } twiddle_t;

  `SX_ASSERT_STATIC(TableWidth, FftTwiddleW == 16)

  twiddle_t w;

  // cos(2 pi t / 128) - j sin(2 pi t / 128), rounded

  always_comb begin
    case (index_i)
      6'd0: begin
        w.re = 16'sd16384;
        w.im = 16'sd0;
      end
      6'd1: begin
        w.re = 16'sd16364;
        w.im = -16'sd804;
      end
      6'd2: begin
        w.re = 16'sd16305;
        w.im = -16'sd1606;
      end
      6'd3: begin
        w.re = 16'sd16207;
        w.im = -16'sd2404;
      end
      6'd4: begin
        w.re = 16'sd16069;
        w.im = -16'sd3196;
      end
      6'd5: begin
        w.re = 16'sd15893;
        w.im = -16'sd3981;
      end
      6'd6: begin
        w.re = 16'sd15679;
        w.im = -16'sd4756;
      end
      6'd7: begin
        w.re = 16'sd15426;
        w.im = -16'sd5520;
      end
      6'd8: begin
        w.re = 16'sd15137;
        w.im = -16'sd6270;
      end
      6'd9: begin
        w.re = 16'sd14811;
        w.im = -16'sd7005;
      end
      6'd10: begin
        w.re = 16'sd14449;
        w.im = -16'sd7723;
      end
      6'd11: begin
        w.re = 16'sd14053;
        w.im = -16'sd8423;
      end
      6'd12: begin
        w.re = 16'sd13623;
        w.im = -16'sd9102;
      end
      6'd13: begin
        w.re = 16'sd13160;
        w.im = -16'sd9760;
      end
      6'd14: begin
        w.re = 16'sd12665;
        w.im = -16'sd10394;
      end
      6'd15: begin
        w.re = 16'sd12140;
        w.im = -16'sd11003;
      end
      6'd16: begin
        w.re = 16'sd11585;
        w.im = -16'sd11585;
      end
      6'd17: begin
        w.re = 16'sd11003;
        w.im = -16'sd12140;
      end
      6'd18: begin
        w.re = 16'sd10394;
        w.im = -16'sd12665;
      end
      6'd19: begin
        w.re = 16'sd9760;
        w.im = -16'sd13160;
      end
      6'd20: begin
        w.re = 16'sd9102;
        w.im = -16'sd13623;
      end
      6'd21: begin
        w.re = 16'sd8423;
        w.im = -16'sd14053;
      end
      6'd22: begin
        w.re = 16'sd7723;
        w.im = -16'sd14449;
      end
      6'd23: begin
        w.re = 16'sd7005;
        w.im = -16'sd14811;
      end
      6'd24: begin
        w.re = 16'sd6270;
        w.im = -16'sd15137;
      end
      6'd25: begin
        w.re = 16'sd5520;
        w.im = -16'sd15426;
      end
      6'd26: begin
        w.re = 16'sd4756;
        w.im = -16'sd15679;
      end
      6'd27: begin
        w.re = 16'sd3981;
        w.im = -16'sd15893;
      end
      6'd28: begin
        w.re = 16'sd3196;
        w.im = -16'sd16069;
      end
      6'd29: begin
        w.re = 16'sd2404;
        w.im = -16'sd16207;
      end
      6'd30: begin
        w.re = 16'sd1606;
        w.im = -16'sd16305;
      end
      6'd31: begin
        w.re = 16'sd804;
        w.im = -16'sd16364;
      end
      6'd32: begin
        w.re = 16'sd0;
        w.im = -16'sd16384;
      end
      6'd33: begin
        w.re = -16'sd804;
        w.im = -16'sd16364;
      end
      6'd34: begin
        w.re = -16'sd1606;
        w.im = -16'sd16305;
      end
      6'd35: begin
        w.re = -16'sd2404;
        w.im = -16'sd16207;
      end
      6'd36: begin
        w.re = -16'sd3196;
        w.im = -16'sd16069;
      end
      6'd37: begin
        w.re = -16'sd3981;
        w.im = -16'sd15893;
      end
      6'd38: begin
        w.re = -16'sd4756;
        w.im = -16'sd15679;
      end
      6'd39: begin
        w.re = -16'sd5520;
        w.im = -16'sd15426;
      end
      6'd40: begin
        w.re = -16'sd6270;
        w.im = -16'sd15137;
      end
      6'd41: begin
        w.re = -16'sd7005;
        w.im = -16'sd14811;
      end
      6'd42: begin
        w.re = -16'sd7723;
        w.im = -16'sd14449;
      end
      6'd43: begin
        w.re = -16'sd8423;
        w.im = -16'sd14053;
      end
      6'd44: begin
        w.re = -16'sd9102;
        w.im = -16'sd13623;
      end
      6'd45: begin
        w.re = -16'sd9760;
        w.im = -16'sd13160;
      end
      6'd46: begin
        w.re = -16'sd10394;
        w.im = -16'sd12665;
      end
      6'd47: begin
        w.re = -16'sd11003;
        w.im = -16'sd12140;
      end
      6'd48: begin
        w.re = -16'sd11585;
        w.im = -16'sd11585;
      end
      6'd49: begin
        w.re = -16'sd12140;
        w.im = -16'sd11003;
      end
      6'd50: begin
        w.re = -16'sd12665;
        w.im = -16'sd10394;
      end
      6'd51: begin
        w.re = -16'sd13160;
        w.im = -16'sd9760;
      end
      6'd52: begin
        w.re = -16'sd13623;
        w.im = -16'sd9102;
      end
      6'd53: begin
        w.re = -16'sd14053;
        w.im = -16'sd8423;
      end
      6'd54: begin
        w.re = -16'sd14449;
        w.im = -16'sd7723;
      end
      6'd55: begin
        w.re = -16'sd14811;
        w.im = -16'sd7005;
      end
      6'd56: begin
        w.re = -16'sd15137;
        w.im = -16'sd6270;
      end
      6'd57: begin
        w.re = -16'sd15426;
        w.im = -16'sd5520;
      end
      6'd58: begin
        w.re = -16'sd15679;
        w.im = -16'sd4756;
      end
      6'd59: begin
        w.re = -16'sd15893;
        w.im = -16'sd3981;
      end
      6'd60: begin
        w.re = -16'sd16069;
        w.im = -16'sd3196;
      end
      6'd61: begin
        w.re = -16'sd16207;
        w.im = -16'sd2404;
      end
      6'd62: begin
        w.re = -16'sd16305;
        w.im = -16'sd1606;
      end
      6'd63: begin
        w.re = -16'sd16364;
        w.im = -16'sd804;
      end
      default: begin
        w.re = '0;
        w.im = '0;
      end
    endcase
  end

  assign re_o = w.re;
  assign im_o = w.im;

endmodule
