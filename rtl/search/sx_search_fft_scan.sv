// Peak scan of the fine-frequency FFT. Every word read during the scan has
// its power I^2 + Q^2 formed in a short pipeline, and the largest one (the
// lowest bin on a tie) is kept with its bin. The two side reads that follow
// give the powers of the bins below and above the peak.

`include "sx_assert.svh"

module sx_search_fft_scan
  import sx_search_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       sides_i,
    input  logic                       read_i,
    input  logic       [ FftAddrW-1:0] read_addr_i,
    input  logic                       read_plus_i,
    input  fft_point_t                 point_i,
    output logic                       busy_o,
    output logic       [ FftAddrW-1:0] best_bin_o,
    output logic       [FftPowerW-1:0] minus_o,
    output logic       [FftPowerW-1:0] plus_o
);

  localparam int unsigned SqLowW = FftDataW / 2;
  localparam int unsigned SqPartW = 2 * FftDataW - SqLowW + 1;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned QuarterW = FftDataW + NibbleW + 2;
  localparam int unsigned ScanDepth = 6;

  typedef logic signed [FftDataW-1:0] data_t;
  typedef logic signed [3:0][QuarterW-1:0] quarter_t;

  // Products of v with its fields [17:13], [12:9], [8:4] and [3:0], the top one signed
  function automatic quarter_t square_products(data_t v);
    quarter_t q;
    q[3] = QuarterW'(v * $signed(v[FftDataW-1:SqLowW+NibbleW]));
    q[2] = QuarterW'(v * $signed({1'b0, v[SqLowW+NibbleW-1:SqLowW]}));
    q[1] = QuarterW'(v * $signed({1'b0, v[SqLowW-1:NibbleW]}));
    q[0] = QuarterW'(v * $signed({1'b0, v[NibbleW-1:0]}));
    return q;
  endfunction

  // Half product from its upper and lower nibble products
  function automatic logic signed [SqPartW-1:0] join_pair(logic [QuarterW-1:0] upper,
                                                          logic [QuarterW-1:0] lower);
    return (SqPartW'($signed(upper)) <<< NibbleW) + SqPartW'($signed(lower));
  endfunction

  logic [ScanDepth-1:0] scan_valid_q;
  logic [ScanDepth-1:0][FftAddrW-1:0] scan_addr_q;
  logic [ScanDepth-1:0] side_tag_q;
  quarter_t re_quarter_q;
  quarter_t im_quarter_q;
  logic signed [SqPartW-1:0] sq_re_high_q;
  logic signed [SqPartW-1:0] sq_re_low_q;
  logic signed [SqPartW-1:0] sq_im_high_q;
  logic signed [SqPartW-1:0] sq_im_low_q;
  logic [2*FftDataW-1:0] sq_re_q;
  logic [2*FftDataW-1:0] sq_im_q;
  logic [FftPowerW-1:0] power_q;
  logic [FftPowerW-1:0] best_q;
  logic [FftAddrW-1:0] best_bin_q;
  logic [FftPowerW-1:0] minus_q;
  logic [FftPowerW-1:0] plus_q;
  fft_point_t point;

  assign point = point_i;

  // Powers
  // Each square is v * v_high * 2^9 + v * v_low, and each of the two half
  // products is joined from two nibble products a cycle before.
  always_ff @(posedge clk_i) begin
    re_quarter_q <= square_products(point.re);
    im_quarter_q <= square_products(point.im);
    sq_re_high_q <= join_pair(re_quarter_q[3], re_quarter_q[2]);
    sq_re_low_q <= join_pair(re_quarter_q[1], re_quarter_q[0]);
    sq_im_high_q <= join_pair(im_quarter_q[3], im_quarter_q[2]);
    sq_im_low_q <= join_pair(im_quarter_q[1], im_quarter_q[0]);
    sq_re_q <= ((2 * FftDataW)'(sq_re_high_q) << SqLowW) + (2 * FftDataW)'(sq_re_low_q);
    sq_im_q <= ((2 * FftDataW)'(sq_im_high_q) << SqLowW) + (2 * FftDataW)'(sq_im_low_q);
    power_q <= FftPowerW'(sq_re_q) + FftPowerW'(sq_im_q);
  end

  // Largest bin, then the two sides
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
      scan_valid_q <= {scan_valid_q[ScanDepth-2:0], read_i};
      scan_addr_q  <= {scan_addr_q[ScanDepth-2:0], read_addr_i};
      side_tag_q   <= {side_tag_q[ScanDepth-2:0], read_plus_i};
      if (clear_i) begin
        best_q     <= '0;
        best_bin_q <= '0;
      end else if (scan_valid_q[ScanDepth-1] && !sides_i) begin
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

  assign busy_o     = scan_valid_q != '0;
  assign best_bin_o = best_bin_q;
  assign minus_o    = minus_q;
  assign plus_o     = plus_q;

  `SX_ASSERT(PlusOnlyOnSides, read_plus_i |-> sides_i)
  `SX_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
