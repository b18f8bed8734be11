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
  localparam int unsigned ScanDepth = 5;

  logic [ScanDepth-1:0] scan_valid_q;
  logic [ScanDepth-1:0][FftAddrW-1:0] scan_addr_q;
  logic [ScanDepth-1:0] side_tag_q;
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
  // Each square is v * v_high * 2^9 + v * v_low, summed a cycle later.
  always_ff @(posedge clk_i) begin
    sq_re_high_q <= SqPartW'(point.re * $signed(point.re[FftDataW-1:SqLowW]));
    sq_re_low_q <= SqPartW'(point.re * $signed({1'b0, point.re[SqLowW-1:0]}));
    sq_im_high_q <= SqPartW'(point.im * $signed(point.im[FftDataW-1:SqLowW]));
    sq_im_low_q <= SqPartW'(point.im * $signed({1'b0, point.im[SqLowW-1:0]}));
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
