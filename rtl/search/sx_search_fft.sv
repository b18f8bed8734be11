// Fine-frequency FFT. The 64 sub-block correlations are written in bit-reversed
// order into a 128-word RAM, scaled together to 16 bits, and transformed
// in place by a radix-2 decimation-in-time FFT of seven stages, one butterfly
// every two cycles, halving at each stage. The odd words are the zero padding,
// which the first stage reads as zero. A scan then finds the largest bin and
// reads the powers of its two neighbours. RAM words are registered before use,
// and every multiply is split into two half products and their sum.

`include "sx_assert.svh"

module sx_search_fft
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   sub_valid_i,
    input  logic        [     5:0] sub_index_i,
    input  logic signed [SubW-1:0] sub_i_i,
    input  logic signed [SubW-1:0] sub_q_i,
    output logic                   collected_o,
    input  logic                   start_i,
    input  logic                   abort_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic        [     6:0] peak_bin_o,
    output logic        [    36:0] power_minus_o,
    output logic        [    36:0] power_plus_o
);

  localparam int unsigned Points = 128;
  localparam int unsigned AddrW = 7;
  localparam int unsigned Stages = 7;
  localparam int unsigned DataW = 18;
  localparam int unsigned TwW = 16;
  localparam int unsigned TwFrac = 14;
  localparam int unsigned ProdW = DataW + TwW;
  localparam int unsigned PowW = 2 * DataW + 1;
  localparam int unsigned WordW = 2 * SubW;
  localparam int unsigned HalfW = WordW / 2;
  localparam int unsigned NormTop = 14;
  localparam int unsigned Depth = 8;
  localparam int unsigned TwLowW = TwW / 2;
  localparam int unsigned PartW = DataW + TwLowW + 1;
  localparam int unsigned SqLowW = DataW / 2;
  localparam int unsigned SqPartW = 2 * DataW - SqLowW + 1;
  localparam int unsigned ScanDepth = 5;

  typedef enum logic [2:0] {
    FftIdle,
    FftStage,
    FftDrain,
    FftScan,
    FftSides,
    FftFinish
  } fft_state_e;

  typedef struct packed {
    logic signed [TwW-1:0] re;
    logic signed [TwW-1:0] im;
  } twiddle_t;

  typedef struct packed {
    logic signed [DataW-1:0] re;
    logic signed [DataW-1:0] im;
  } point_t;

  // Two half products of one multiply, high twiddle byte and low byte
  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } part_t;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic [5:0]       tw;
    logic [AddrW-1:0] addr_a;
    logic [AddrW-1:0] addr_b;
  } tag_t;

  // W_128^t = cos(2 pi t / 128) - j sin(2 pi t / 128) in 2^-14
  function automatic twiddle_t twiddle(logic [5:0] t);
    twiddle_t w;
    case (t)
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
    return w;
  endfunction

  // Half products b * w_high and b * w_low, with w = w_high * 2^8 + w_low
  function automatic part_t half_products(logic signed [DataW-1:0] b, logic signed [TwW-1:0] w);
    part_t p;
    p.high = PartW'(b * $signed(w[TwW-1:TwLowW]));
    p.low  = PartW'(b * $signed({1'b0, w[TwLowW-1:0]}));
    return p;
  endfunction

  function automatic logic signed [ProdW-1:0] join_products(part_t p);
    return (ProdW'(p.high) <<< TwLowW) + ProdW'(p.low);
  endfunction

  function automatic logic [AddrW-1:0] bit_reverse(logic [AddrW-1:0] a);
    logic [AddrW-1:0] r;
    for (int k = 0; k < AddrW; k++) begin
      r[k] = a[AddrW-1-k];
    end
    return r;
  endfunction

  // Word of the FFT RAM: imaginary part above the real part
  function automatic logic [WordW-1:0] pack(point_t p);
    return {HalfW'(p.im), HalfW'(p.re)};
  endfunction

  function automatic point_t unpack(logic [DataW-1:0] re, logic [DataW-1:0] im);
    point_t p;
    p.re = re;
    p.im = im;
    return p;
  endfunction

  fft_state_e state_q;
  logic [2:0] stage_q;
  logic [5:0] bfly_q;
  logic half_q;
  logic [6:0] count_q;
  logic [SubW-1:0] magnitude_q;
  logic [3:0] shift_q;
  logic [3:0] raise_q;
  logic [AddrW:0] scan_q;
  logic [1:0] side_q;
  tag_t [Depth-1:0] tag_q;
  tag_t launch;

  // Datapath registers
  logic [WordW-1:0] rd_q;
  point_t a1_q;
  point_t a2_q;
  point_t a3_q;
  point_t a4_q;
  twiddle_t w_q;
  part_t rr_part_q;
  part_t ii_part_q;
  part_t ri_part_q;
  part_t ir_part_q;
  logic signed [ProdW-1:0] rr_q;
  logic signed [ProdW-1:0] ii_q;
  logic signed [ProdW-1:0] ri_q;
  logic signed [ProdW-1:0] ir_q;
  logic signed [DataW:0] tr_q;
  logic signed [DataW:0] ti_q;
  point_t x_q;
  point_t y_q;
  point_t y_hold_q;

  // Scan pipeline
  logic [ScanDepth-1:0] scan_valid_q;
  logic [ScanDepth-1:0][AddrW-1:0] scan_addr_q;
  logic [ScanDepth-1:0] side_tag_q;
  logic signed [SqPartW-1:0] sq_re_high_q;
  logic signed [SqPartW-1:0] sq_re_low_q;
  logic signed [SqPartW-1:0] sq_im_high_q;
  logic signed [SqPartW-1:0] sq_im_low_q;
  logic [2*DataW-1:0] sq_re_q;
  logic [2*DataW-1:0] sq_im_q;
  logic [PowW-1:0] power_q;
  logic [PowW-1:0] best_q;
  logic [AddrW-1:0] best_bin_q;
  logic [PowW-1:0] minus_q;
  logic [PowW-1:0] plus_q;
  logic sides_q;

  // RAM ports
  logic rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WordW-1:0] rd_data;
  logic wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WordW-1:0] wr_data;

  logic [AddrW-1:0] addr_a;
  logic [AddrW-1:0] addr_b;
  logic [5:0] tw_index;
  logic pipe_busy;
  logic [4:0] top_bit;
  point_t b_in;
  point_t a_in;
  logic signed [DataW+1:0] sum_re;
  logic signed [DataW+1:0] sum_im;
  logic signed [DataW+1:0] dif_re;
  logic signed [DataW+1:0] dif_im;
  logic signed [ProdW:0] t_re_full;
  logic signed [ProdW:0] t_im_full;
  point_t scan_point;

  sx_ram_1r1w #(
      .Depth(Points),
      .Width(WordW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  // Butterfly addresses: a has a zero inserted at bit stage of the index
  always_comb begin
    logic [AddrW-1:0] j;
    logic [AddrW-1:0] low_mask;
    j = AddrW'(bfly_q);
    low_mask = (AddrW'(1) << stage_q) - 1'b1;
    addr_a = ((j & ~low_mask) << 1) | (j & low_mask);
    addr_b = addr_a | (AddrW'(1) << stage_q);
    tw_index = 6'((j & low_mask) << (3'd6 - stage_q));
  end

  always_comb begin
    pipe_busy = 1'b0;
    for (int d = 0; d < Depth; d++) begin
      pipe_busy = pipe_busy | tag_q[d].valid;
    end
  end

  // Collection scale: the top magnitude bit lands at bit 14 either way
  always_comb begin
    top_bit = '0;
    for (int k = 0; k < SubW; k++) begin
      if (magnitude_q[k]) begin
        top_bit = 5'(k);
      end
    end
  end

  // Read port
  always_comb begin
    rd_en   = 1'b0;
    rd_addr = '0;
    launch  = '0;
    case (state_q)
      FftStage: begin
        rd_en = 1'b1;
        rd_addr = half_q ? addr_b : addr_a;
        launch.valid = !half_q;
        launch.first = stage_q == '0;
        launch.addr_a = addr_a;
        launch.addr_b = addr_b;
        launch.tw = tw_index;
      end
      FftScan: begin
        rd_en   = !scan_q[AddrW];
        rd_addr = scan_q[AddrW-1:0];
      end
      FftSides: begin
        rd_en   = side_q != 2'd2;
        rd_addr = side_q == 2'd0 ? best_bin_q - 1'b1 : best_bin_q + 1'b1;
      end
      default: ;
    endcase
  end

  // RAM word register
  always_ff @(posedge clk_i) begin
    rd_q <= rd_data;
  end

  // Butterfly arithmetic
  always_comb begin
    a_in = unpack(rd_q[DataW-1:0], rd_q[HalfW+DataW-1:HalfW]);
    if (tag_q[1].first) begin
      a_in.re = DataW'(($signed(rd_q[SubW-1:0]) <<< raise_q) >>> shift_q);
      a_in.im = DataW'(($signed(rd_q[HalfW+SubW-1:HalfW]) <<< raise_q) >>> shift_q);
    end
    b_in = tag_q[2].first ? '0 : unpack(rd_q[DataW-1:0], rd_q[HalfW+DataW-1:HalfW]);
    t_re_full = (ProdW + 1)'(rr_q) - (ProdW + 1)'(ii_q) + (ProdW + 1)'(1 << (TwFrac - 1));
    t_im_full = (ProdW + 1)'(ri_q) + (ProdW + 1)'(ir_q) + (ProdW + 1)'(1 << (TwFrac - 1));
    sum_re = (DataW + 2)'(a4_q.re) + (DataW + 2)'(tr_q);
    sum_im = (DataW + 2)'(a4_q.im) + (DataW + 2)'(ti_q);
    dif_re = (DataW + 2)'(a4_q.re) - (DataW + 2)'(tr_q);
    dif_im = (DataW + 2)'(a4_q.im) - (DataW + 2)'(ti_q);
    scan_point = unpack(rd_q[DataW-1:0], rd_q[HalfW+DataW-1:HalfW]);
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[1].valid) begin
      a1_q <= a_in;
      w_q  <= twiddle(tag_q[1].tw);
    end
    if (tag_q[2].valid) begin
      a2_q <= a1_q;
      rr_part_q <= half_products(b_in.re, w_q.re);
      ii_part_q <= half_products(b_in.im, w_q.im);
      ri_part_q <= half_products(b_in.re, w_q.im);
      ir_part_q <= half_products(b_in.im, w_q.re);
    end
    if (tag_q[3].valid) begin
      a3_q <= a2_q;
      rr_q <= join_products(rr_part_q);
      ii_q <= join_products(ii_part_q);
      ri_q <= join_products(ri_part_q);
      ir_q <= join_products(ir_part_q);
    end
    if (tag_q[4].valid) begin
      a4_q <= a3_q;
      tr_q <= (DataW + 1)'(t_re_full >>> TwFrac);
      ti_q <= (DataW + 1)'(t_im_full >>> TwFrac);
    end
    if (tag_q[5].valid) begin
      x_q.re <= DataW'(sum_re >>> 1);
      x_q.im <= DataW'(sum_im >>> 1);
      y_q.re <= DataW'(dif_re >>> 1);
      y_q.im <= DataW'(dif_im >>> 1);
    end
    if (tag_q[6].valid) begin
      y_hold_q <= y_q;
    end
  end

  // Write port: collection while idle, else butterfly results
  always_comb begin
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    if (state_q == FftIdle && sub_valid_i) begin
      wr_en   = 1'b1;
      wr_addr = bit_reverse({1'b0, sub_index_i});
      wr_data = {HalfW'(sub_q_i), HalfW'(sub_i_i)};
    end else if (tag_q[6].valid) begin
      wr_en   = 1'b1;
      wr_addr = tag_q[6].addr_a;
      wr_data = pack(x_q);
    end else if (tag_q[7].valid) begin
      wr_en   = 1'b1;
      wr_addr = tag_q[7].addr_b;
      wr_data = pack(y_hold_q);
    end
  end

  // Scan for the largest bin, then the powers of its neighbours
  // Each square is v * v_high * 2^9 + v * v_low, summed a cycle later.
  always_ff @(posedge clk_i) begin
    sq_re_high_q <= SqPartW'(scan_point.re * $signed(scan_point.re[DataW-1:SqLowW]));
    sq_re_low_q <= SqPartW'(scan_point.re * $signed({1'b0, scan_point.re[SqLowW-1:0]}));
    sq_im_high_q <= SqPartW'(scan_point.im * $signed(scan_point.im[DataW-1:SqLowW]));
    sq_im_low_q <= SqPartW'(scan_point.im * $signed({1'b0, scan_point.im[SqLowW-1:0]}));
    sq_re_q <= ((2 * DataW)'(sq_re_high_q) << SqLowW) + (2 * DataW)'(sq_re_low_q);
    sq_im_q <= ((2 * DataW)'(sq_im_high_q) << SqLowW) + (2 * DataW)'(sq_im_low_q);
    power_q <= PowW'(sq_re_q) + PowW'(sq_im_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= '0;
      scan_addr_q  <= '0;
      side_tag_q   <= '0;
      best_q       <= '0;
      best_bin_q   <= '0;
      minus_q      <= '0;
      plus_q       <= '0;
    end else begin
      scan_valid_q <= {
        scan_valid_q[ScanDepth-2:0], rd_en && (state_q == FftScan || state_q == FftSides)
      };
      scan_addr_q <= {scan_addr_q[ScanDepth-2:0], rd_addr};
      side_tag_q <= {side_tag_q[ScanDepth-2:0], state_q == FftSides && side_q == 2'd1};
      if (start_i && state_q == FftIdle) begin
        best_q     <= '0;
        best_bin_q <= '0;
      end else if (scan_valid_q[ScanDepth-1] && !sides_q) begin
        // Ties keep the lower bin
        if (power_q > best_q) begin
          best_q     <= power_q;
          best_bin_q <= scan_addr_q[ScanDepth-1];
        end
      end else if (scan_valid_q[ScanDepth-1]) begin
        if (side_tag_q[ScanDepth-1]) begin
          plus_q <= power_q;
        end else begin
          minus_q <= power_q;
        end
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FftIdle;
      stage_q     <= '0;
      bfly_q      <= '0;
      half_q      <= 1'b0;
      count_q     <= '0;
      magnitude_q <= '0;
      shift_q     <= '0;
      raise_q     <= '0;
      scan_q      <= '0;
      side_q      <= '0;
      sides_q     <= 1'b0;
      tag_q       <= '0;
      done_o      <= 1'b0;
    end else begin
      done_o <= 1'b0;
      tag_q  <= {tag_q[Depth-2:0], launch};

      if (clear_i) begin
        count_q     <= '0;
        magnitude_q <= '0;
      end else if (state_q == FftIdle && sub_valid_i) begin
        count_q <= count_q + 1'b1;
        magnitude_q <= magnitude_q | SubW'(sub_i_i < 0 ? -sub_i_i : sub_i_i) |
            SubW'(sub_q_i < 0 ? -sub_q_i : sub_q_i);
      end

      if (abort_i) begin
        state_q <= FftIdle;
        tag_q   <= '0;
      end else begin
        case (state_q)
          FftIdle: begin
            if (start_i) begin
              state_q <= FftStage;
              stage_q <= '0;
              bfly_q  <= '0;
              half_q  <= 1'b0;
              sides_q <= 1'b0;
              shift_q <= top_bit > 5'(NormTop) ? 4'(top_bit - 5'(NormTop)) : '0;
              raise_q <= top_bit < 5'(NormTop) ? 4'(5'(NormTop) - top_bit) : '0;
            end
          end

          FftStage: begin
            half_q <= !half_q;
            if (half_q) begin
              bfly_q <= bfly_q + 1'b1;
              if (bfly_q == 6'd63) begin
                state_q <= FftDrain;
              end
            end
          end

          // A stage reads only what the previous stage has finished writing
          FftDrain: begin
            if (!pipe_busy && launch == '0) begin
              if (stage_q == 3'(Stages - 1)) begin
                state_q <= FftScan;
                scan_q  <= '0;
              end else begin
                state_q <= FftStage;
                stage_q <= stage_q + 1'b1;
              end
            end
          end

          FftScan: begin
            if (!scan_q[AddrW]) begin
              scan_q <= scan_q + 1'b1;
            end
            if (scan_q[AddrW] && scan_valid_q == '0) begin
              state_q <= FftSides;
              side_q  <= '0;
              sides_q <= 1'b1;
            end
          end

          FftSides: begin
            if (side_q != 2'd2) begin
              side_q <= side_q + 1'b1;
            end else if (scan_valid_q == '0) begin
              state_q <= FftFinish;
            end
          end

          FftFinish: begin
            state_q <= FftIdle;
            done_o  <= 1'b1;
          end

          default: state_q <= FftIdle;
        endcase
      end
    end
  end

  assign collected_o   = count_q == 7'(SubBlocks);
  assign busy_o        = state_q != FftIdle;
  assign peak_bin_o    = best_bin_q;
  assign power_minus_o = minus_q;
  assign power_plus_o  = plus_q;

  // Invariants
  `SX_ASSERT(NoCollectWhileBusy, sub_valid_i |-> state_q == FftIdle)
  `SX_ASSERT(NoSubOverrun, sub_valid_i |-> count_q < 7'(SubBlocks))
  `SX_ASSERT(StartCollected, start_i |-> collected_o)
  `SX_ASSERT(NoWriteReadClash, wr_en && rd_en |-> wr_addr != rd_addr)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)
  `SX_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
