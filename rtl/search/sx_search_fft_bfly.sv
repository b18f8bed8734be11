// Butterfly datapath of the fine-frequency FFT. Word a and then word b of a
// butterfly arrive one cycle apart from the RAM, b is multiplied by the
// twiddle in four nibble products per multiply, which are joined in two steps,
// and the rounded product is added to and taken from a. Both results are
// halved, and y is held one cycle longer so that the write port takes x and
// then y. In the first stage word a is scaled by the collection shift, and
// word b comes in as zero.

`include "sx_assert.svh"

module sx_search_fft_bfly
  import sx_search_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [FftWordW-1:0] word_i,
    input  logic                pad_i,
    input  logic [         5:0] twiddle_i,
    input  logic                first_i,
    input  logic [         3:0] raise_i,
    input  logic [         3:0] shift_i,
    output logic [FftWordW-1:0] x_word_o,
    output logic [FftWordW-1:0] y_word_o
);

  localparam int unsigned HalfW = FftWordW / 2;
  localparam int unsigned TwFrac = 14;
  localparam int unsigned TwLowW = FftTwiddleW / 2;
  localparam int unsigned ProdW = FftDataW + FftTwiddleW;
  localparam int unsigned PartW = FftDataW + TwLowW + 1;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned QuarterW = FftDataW + NibbleW + 1;
  localparam int unsigned NumParts = 2;
  localparam int unsigned PartRe = 0;
  localparam int unsigned PartIm = 1;

  typedef logic signed [FftDataW-1:0] data_t;
  typedef logic signed [FftTwiddleW-1:0] twiddle_t;

  // Two half products of one multiply, high twiddle byte and low byte
  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } part_t;

  // Nibble products of one multiply, the top nibble of w signed
  typedef logic signed [3:0][QuarterW-1:0] quarter_t;

  function automatic quarter_t nibble_products(data_t b, twiddle_t w);
    quarter_t q;
    q[3] = QuarterW'(b * $signed(w[15:12]));
    q[2] = QuarterW'(b * $signed({1'b0, w[11:8]}));
    q[1] = QuarterW'(b * $signed({1'b0, w[7:4]}));
    q[0] = QuarterW'(b * $signed({1'b0, w[3:0]}));
    return q;
  endfunction

  // Half products b * w_high and b * w_low, with w = w_high * 2^8 + w_low
  function automatic part_t half_products(quarter_t q);
    part_t p;
    p.high = (PartW'($signed(q[3])) <<< NibbleW) + PartW'($signed(q[2]));
    p.low  = (PartW'($signed(q[1])) <<< NibbleW) + PartW'($signed(q[0]));
    return p;
  endfunction

  function automatic logic signed [ProdW-1:0] join_products(part_t p);
    return (ProdW'(p.high) <<< TwLowW) + ProdW'(p.low);
  endfunction

  function automatic logic [FftWordW-1:0] pack(fft_point_t p);
    return {HalfW'(p.im), HalfW'(p.re)};
  endfunction

  // Word registers
  // Word a has a register of its own, and each of the four multiplies reads
  // its own copy of word b, kept apart so that synthesis does not merge them.
  // A first-stage b word is zero padding, so it enters the copies as zero.
  localparam int unsigned NumProducts = 4;
  localparam int unsigned ProductRr = 0;
  localparam int unsigned ProductIi = 1;
  localparam int unsigned ProductRi = 2;
  localparam int unsigned ProductIr = 3;

  logic [FftWordW-1:0] a_word_q;
  logic [NumProducts-1:0][FftDataW-1:0] b_rep_q;

  always_ff @(posedge clk_i) begin
    a_word_q <= word_i;
  end

  for (genvar product = 0; product < NumProducts; product++) begin : gen_b_rep
    localparam int unsigned Low = product == ProductRr || product == ProductRi ? 0 : HalfW;

    (* keep *)
    always_ff @(posedge clk_i) begin
      b_rep_q[product] <= pad_i ? '0 : word_i[Low+:FftDataW];
    end
  end

  // First-stage tag
  // The real and imaginary scaling of word a each read their own copy of the
  // tag, kept apart from its twin so that synthesis does not merge them.
  logic [NumParts-1:0] first_rep_q;

  for (genvar part = 0; part < NumParts; part++) begin : gen_first_rep
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_rep_q[part] <= 1'b0;
      end else begin
        first_rep_q[part] <= first_i;
      end
    end
  end

  // Pipeline registers
  // A butterfly enters every two cycles and each register is read exactly one
  // cycle after it is written, so none needs an enable. The write port only
  // takes x and y for a butterfly in flight.
  fft_point_t a1_q;
  fft_point_t a2_q;
  fft_point_t a3_q;
  fft_point_t a4_q;
  fft_point_t a5_q;
  twiddle_t w_re_q;
  twiddle_t w_im_q;
  quarter_t rr_quarter_q;
  quarter_t ii_quarter_q;
  quarter_t ri_quarter_q;
  quarter_t ir_quarter_q;
  part_t rr_part_q;
  part_t ii_part_q;
  part_t ri_part_q;
  part_t ir_part_q;
  logic signed [ProdW-1:0] rr_q;
  logic signed [ProdW-1:0] ii_q;
  logic signed [ProdW-1:0] ri_q;
  logic signed [ProdW-1:0] ir_q;
  logic signed [FftDataW:0] tr_q;
  logic signed [FftDataW:0] ti_q;
  fft_point_t x_q;
  fft_point_t y_q;
  fft_point_t y_hold_q;

  fft_point_t word;
  fft_point_t a_in;
  twiddle_t w_re;
  twiddle_t w_im;
  logic signed [FftDataW+1:0] sum_re;
  logic signed [FftDataW+1:0] sum_im;
  logic signed [FftDataW+1:0] dif_re;
  logic signed [FftDataW+1:0] dif_im;
  logic signed [ProdW:0] t_re_full;
  logic signed [ProdW:0] t_im_full;

  sx_search_fft_twiddle u_twiddle (
      .index_i(twiddle_i),
      .re_o   (w_re),
      .im_o   (w_im)
  );

  // Butterfly arithmetic
  assign word.re = a_word_q[FftDataW-1:0];
  assign word.im = a_word_q[HalfW+FftDataW-1:HalfW];

  always_comb begin
    a_in = word;
    if (first_rep_q[PartRe]) begin
      a_in.re = FftDataW'(($signed(a_word_q[SubW-1:0]) <<< raise_i) >>> shift_i);
    end
    if (first_rep_q[PartIm]) begin
      a_in.im = FftDataW'(($signed(a_word_q[HalfW+SubW-1:HalfW]) <<< raise_i) >>> shift_i);
    end
    t_re_full = (ProdW + 1)'(rr_q) - (ProdW + 1)'(ii_q) + (ProdW + 1)'(1 << (TwFrac - 1));
    t_im_full = (ProdW + 1)'(ri_q) + (ProdW + 1)'(ir_q) + (ProdW + 1)'(1 << (TwFrac - 1));
    sum_re = (FftDataW + 2)'(a5_q.re) + (FftDataW + 2)'(tr_q);
    sum_im = (FftDataW + 2)'(a5_q.im) + (FftDataW + 2)'(ti_q);
    dif_re = (FftDataW + 2)'(a5_q.re) - (FftDataW + 2)'(tr_q);
    dif_im = (FftDataW + 2)'(a5_q.im) - (FftDataW + 2)'(ti_q);
  end

  always_ff @(posedge clk_i) begin
    a1_q         <= a_in;
    w_re_q       <= w_re;
    w_im_q       <= w_im;

    a2_q         <= a1_q;
    rr_quarter_q <= nibble_products(b_rep_q[ProductRr], w_re_q);
    ii_quarter_q <= nibble_products(b_rep_q[ProductIi], w_im_q);
    ri_quarter_q <= nibble_products(b_rep_q[ProductRi], w_im_q);
    ir_quarter_q <= nibble_products(b_rep_q[ProductIr], w_re_q);

    a3_q         <= a2_q;
    rr_part_q    <= half_products(rr_quarter_q);
    ii_part_q    <= half_products(ii_quarter_q);
    ri_part_q    <= half_products(ri_quarter_q);
    ir_part_q    <= half_products(ir_quarter_q);

    a4_q         <= a3_q;
    rr_q         <= join_products(rr_part_q);
    ii_q         <= join_products(ii_part_q);
    ri_q         <= join_products(ri_part_q);
    ir_q         <= join_products(ir_part_q);

    a5_q         <= a4_q;
    tr_q         <= (FftDataW + 1)'(t_re_full >>> TwFrac);
    ti_q         <= (FftDataW + 1)'(t_im_full >>> TwFrac);

    x_q.re       <= FftDataW'(sum_re >>> 1);
    x_q.im       <= FftDataW'(sum_im >>> 1);
    y_q.re       <= FftDataW'(dif_re >>> 1);
    y_q.im       <= FftDataW'(dif_im >>> 1);

    y_hold_q     <= y_q;
  end

  assign x_word_o = pack(x_q);
  assign y_word_o = pack(y_hold_q);

  `SX_ASSERT(FirstReplicasAgree, first_rep_q[PartRe] == first_rep_q[PartIm])
  `SX_ASSERT(BReplicasAgree,
             b_rep_q[ProductRr] == b_rep_q[ProductRi] && b_rep_q[ProductIi] == b_rep_q[ProductIr])

endmodule
