// Base-2 logarithm of a nonzero 32-bit value in 2^-10, from the leading one and
// a 64-entry table of the next six bits. Entries are taken at the middle of
// each step, so the error stays below 0.012 of an octave.

`include "sx_assert.svh"

module sx_loop_log (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] value_i,
    output logic [14:0] log_o
);

  logic [4:0] exponent;
  logic [5:0] mantissa;
  logic [9:0] fraction;

  // Leading one
  always_comb begin
    exponent = '0;
    for (int i = 0; i < 32; i++) begin
      if (value_i[i]) begin
        exponent = 5'(i);
      end
    end
  end

  assign mantissa = 6'((value_i << (5'd31 - exponent)) >> 25);

  // Table of log2(1 + (m + 0.5) / 64)
  always_comb begin
    unique case (mantissa)
      6'd0: fraction = 10'd11;
      6'd1: fraction = 10'd34;
      6'd2: fraction = 10'd57;
      6'd3: fraction = 10'd79;
      6'd4: fraction = 10'd100;
      6'd5: fraction = 10'd122;
      6'd6: fraction = 10'd143;
      6'd7: fraction = 10'd164;
      6'd8: fraction = 10'd184;
      6'd9: fraction = 10'd204;
      6'd10: fraction = 10'd224;
      6'd11: fraction = 10'd244;
      6'd12: fraction = 10'd264;
      6'd13: fraction = 10'd283;
      6'd14: fraction = 10'd302;
      6'd15: fraction = 10'd320;
      6'd16: fraction = 10'd339;
      6'd17: fraction = 10'd357;
      6'd18: fraction = 10'd375;
      6'd19: fraction = 10'd393;
      6'd20: fraction = 10'd411;
      6'd21: fraction = 10'd428;
      6'd22: fraction = 10'd445;
      6'd23: fraction = 10'd462;
      6'd24: fraction = 10'd479;
      6'd25: fraction = 10'd495;
      6'd26: fraction = 10'd512;
      6'd27: fraction = 10'd528;
      6'd28: fraction = 10'd544;
      6'd29: fraction = 10'd560;
      6'd30: fraction = 10'd576;
      6'd31: fraction = 10'd591;
      6'd32: fraction = 10'd607;
      6'd33: fraction = 10'd622;
      6'd34: fraction = 10'd637;
      6'd35: fraction = 10'd652;
      6'd36: fraction = 10'd667;
      6'd37: fraction = 10'd681;
      6'd38: fraction = 10'd696;
      6'd39: fraction = 10'd710;
      6'd40: fraction = 10'd724;
      6'd41: fraction = 10'd738;
      6'd42: fraction = 10'd752;
      6'd43: fraction = 10'd766;
      6'd44: fraction = 10'd780;
      6'd45: fraction = 10'd793;
      6'd46: fraction = 10'd807;
      6'd47: fraction = 10'd820;
      6'd48: fraction = 10'd833;
      6'd49: fraction = 10'd846;
      6'd50: fraction = 10'd859;
      6'd51: fraction = 10'd872;
      6'd52: fraction = 10'd885;
      6'd53: fraction = 10'd898;
      6'd54: fraction = 10'd910;
      6'd55: fraction = 10'd922;
      6'd56: fraction = 10'd935;
      6'd57: fraction = 10'd947;
      6'd58: fraction = 10'd959;
      6'd59: fraction = 10'd971;
      6'd60: fraction = 10'd983;
      6'd61: fraction = 10'd995;
      6'd62: fraction = 10'd1007;
      6'd63: fraction = 10'd1018;
      default: fraction = '0;
    endcase
  end

  assign log_o = {exponent, fraction};

  `SX_ASSERT(ValueKnown, !$isunknown(value_i))

endmodule
