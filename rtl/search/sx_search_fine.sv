// Fine frequency at the search peak. The FFT gives the largest of 128 bins of
// 62.5 Hz, and the three-line amplitude interpolation moves the estimate by
// (|X(k+1)| - |X(k-1)|) / (|X(k+1)| + |X(k-1)|) of a bin, with both amplitudes
// from iterative square roots and the ratio from an iterative divider.

`include "sx_assert.svh"

module sx_search_fine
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
    output logic signed [    31:0] fine_hz_o
);

  localparam int unsigned RootW = 19;
  localparam int unsigned FracW = 16;
  localparam int unsigned NumW = RootW + FracW + 1;
  localparam int unsigned DenW = RootW + 1;
  // One bin is 62.5 Hz, which is 16,000 in 2^-8 Hz
  localparam int signed BinQ8 = 16000;

  typedef enum logic [2:0] {
    FineIdle,
    FineFft,
    FineRoot,
    FineDivide,
    FineScale,
    FineSum,
    FineDone
  } fine_state_e;

  fine_state_e state_q;
  logic fft_done;
  logic [6:0] peak_bin;
  logic [36:0] power_minus;
  logic [36:0] power_plus;
  logic fft_busy;
  logic root_minus_done;
  logic [RootW-1:0] root_minus;
  logic [RootW-1:0] root_plus;
  logic root_plus_done;
  logic div_done;
  logic unused_div_busy;
  logic [NumW-1:0] quotient;
  logic [DenW-1:0] unused_rem;
  logic unused_quotient;
  logic [6:0] bin_q;
  logic negative;
  logic [NumW-1:0] numerator;
  logic [DenW-1:0] denominator;
  logic [FracW:0] delta_q;
  logic signed [31:0] fine_q;
  logic root_start;
  logic signed [31:0] whole;
  logic [31:0] part;
  logic signed [31:0] whole_q;
  logic [31:0] part_q;
  logic div_start;

  sx_search_fft u_fft (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .sub_valid_i  (sub_valid_i),
      .sub_index_i  (sub_index_i),
      .sub_i_i      (sub_i_i),
      .sub_q_i      (sub_q_i),
      .collected_o  (collected_o),
      .start_i      (start_i && state_q == FineIdle),
      .abort_i      (abort_i),
      .busy_o       (fft_busy),
      .done_o       (fft_done),
      .peak_bin_o   (peak_bin),
      .power_minus_o(power_minus),
      .power_plus_o (power_plus)
  );

  assign root_start = fft_done && state_q == FineFft;

  // Amplitudes of the two neighbours
  sx_search_fine_sqrt #(
      .RootW(RootW)
  ) u_sqrt_minus (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(root_start),
      .abort_i(abort_i),
      .rad_i  ({1'b0, power_minus}),
      .done_o (root_minus_done),
      .root_o (root_minus)
  );

  sx_search_fine_sqrt #(
      .RootW(RootW)
  ) u_sqrt_plus (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(root_start),
      .abort_i(abort_i),
      .rad_i  ({1'b0, power_plus}),
      .done_o (root_plus_done),
      .root_o (root_plus)
  );

  assign div_start = state_q == FineRoot && root_minus_done;

  sx_search_fine_div #(
      .NumW(NumW),
      .DenW(DenW)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .abort_i(abort_i),
      .num_i  (numerator),
      .den_i  (denominator),
      .busy_o (unused_div_busy),
      .done_o (div_done),
      .quot_o (quotient),
      .rem_o  (unused_rem)
  );

  // Whole bins and the interpolated part in 2^-8 Hz
  assign whole = 32'($signed(bin_q)) * BinQ8;
  assign part  = (32'(delta_q) * 32'd125 + 32'd256) >> 9;

  // Difference and sum of the amplitudes, settled when the roots finish
  always_comb begin
    logic [RootW:0] difference;
    negative = root_minus > root_plus;
    difference = negative ? {1'b0, root_minus} - {1'b0, root_plus} :
        {1'b0, root_plus} - {1'b0, root_minus};
    numerator = NumW'(difference) << FracW;
    denominator = {1'b0, root_minus} + {1'b0, root_plus};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FineIdle;
      bin_q   <= '0;
      delta_q <= '0;
      fine_q  <= '0;
      whole_q <= '0;
      part_q  <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (abort_i) begin
        state_q <= FineIdle;
      end else begin
        case (state_q)
          FineIdle: begin
            if (start_i) begin
              state_q <= FineFft;
            end
          end

          FineFft: begin
            if (fft_done) begin
              bin_q   <= peak_bin;
              state_q <= FineRoot;
            end
          end

          // Equal zero amplitudes leave the estimate on the bin
          FineRoot: begin
            if (root_minus_done) begin
              if (denominator == '0) begin
                delta_q <= '0;
                state_q <= FineScale;
              end else begin
                state_q <= FineDivide;
              end
            end
          end

          FineDivide: begin
            if (div_done) begin
              delta_q <= quotient[FracW:0];
              state_q <= FineScale;
            end
          end

          // (k + delta) * 16000 with delta in 2^-16, k signed
          FineScale: begin
            whole_q <= whole;
            part_q  <= part;
            state_q <= FineSum;
          end

          FineSum: begin
            fine_q  <= negative ? whole_q - $signed(part_q) : whole_q + $signed(part_q);
            state_q <= FineDone;
          end

          FineDone: begin
            done_o  <= 1'b1;
            state_q <= FineIdle;
          end

          default: state_q <= FineIdle;
        endcase
      end
    end
  end

  assign unused_quotient = ^quotient[NumW-1:FracW+1];
  assign busy_o    = state_q != FineIdle || fft_busy;
  assign fine_hz_o = fine_q;

  `SX_ASSERT(RootsTogether, root_minus_done == root_plus_done)
  `SX_ASSERT(DeltaAtMostOneBin, state_q == FineScale |-> delta_q <= 17'h10000)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
