// Detection test and peak refinement. The threshold test compares
// 16 * peak * cells with threshold * grid sum through two iterative
// multiplies, so no divide is needed. Refinement fits a parabola through the
// peak and its two neighbours, first along code phase and then along Doppler,
// moves the grid point by the vertex offset and clamps the result to the
// searched window.

`include "sx_assert.svh"

module sx_search_refine
  import sx_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               abort_i,
    // job geometry
    input  srch_job_t          job_i,
    // grid results
    input  logic        [31:0] peak_i,
    input  logic        [47:0] grid_sum_i,
    input  logic        [10:0] peak_phase_i,
    input  logic        [ 5:0] peak_bin_i,
    input  logic        [31:0] code_early_i,
    input  logic        [31:0] centre_i,
    input  logic        [31:0] code_late_i,
    input  logic        [31:0] bin_lower_i,
    input  logic        [31:0] bin_upper_i,
    // threshold test
    input  logic               threshold_start_i,
    output logic               threshold_done_o,
    output logic               detected_o,
    // refinement, or the grid point alone when refine_i is low
    input  logic               refine_start_i,
    input  logic               refine_i,
    output logic               refine_done_o,
    output logic signed [31:0] code_phase_o,
    output logic signed [31:0] doppler_o
);

  localparam logic [31:0] NormLimit = 32'h0100_0000;

  typedef enum logic [4:0] {
    RefIdle,
    RefCells,
    RefPeakProduct,
    RefSumProduct,
    RefCompare,
    RefDecide,
    RefWindow,
    RefBounds,
    RefSides,
    RefCurvature,
    RefLoad,
    RefNormalize,
    RefScale,
    RefRequest,
    RefDivide,
    RefApply,
    RefClamp
  } ref_state_e;

  ref_state_e state_q;
  logic doppler_axis_q;
  logic refine_q;

  logic [17:0] cells_q;
  logic [63:0] lhs_q;
  logic high_greater_q;
  logic high_equal_q;
  logic low_ge_q;
  logic detected_q;
  logic threshold_done_q;
  logic refine_done_q;

  logic [18:0] code_offset_q;
  logic [18:0] code_span_q;
  logic signed [23:0] bin_offset_q;
  logic signed [23:0] bin_low_offset_q;
  logic signed [23:0] bin_high_offset_q;
  logic signed [31:0] code_centre_q;
  logic signed [31:0] code_low_q;
  logic signed [31:0] code_high_q;
  logic signed [31:0] doppler_centre_q;
  logic signed [31:0] doppler_low_q;
  logic signed [31:0] doppler_high_q;

  logic signed [32:0] difference_q;
  logic [32:0] side_sum_q;
  logic signed [33:0] curvature_q;
  logic [32:0] magnitude_q;
  logic [33:0] denominator_q;
  logic [23:0] full_step_q;
  logic [23:0] offset_q;
  logic signed [32:0] moved_q;
  logic signed [31:0] code_phase_q;
  logic signed [31:0] doppler_q;

  logic mul_start;
  logic [31:0] mul_a;
  logic [47:0] mul_b;
  logic mul_done;
  logic [79:0] product;
  logic div_request;
  logic div_ready;
  logic div_done;
  logic [DivQuotW-1:0] quotient;
  logic [5:0] half_bins;
  logic signed [6:0] bin_from_middle_q;
  logic [15:0] spacing_q;
  logic [7:0] step_q;
  logic [31:0] side_early;
  logic [31:0] side_late;
  logic [15:0] axis_step;
  logic mul_busy;
  logic unused_bits;
  logic [23:0] code_point;
  logic [23:0] code_edge;

  assign half_bins = job_i.bins_m1 >> 1;
  // The peak bin and the job hold still long before RefWindow, so the
  // difference, the bin spacing and the phase step are registered ahead of
  // their multiply. The local step also keeps the job register's fan-out off
  // the products.
  always_ff @(posedge clk_i) begin
    bin_from_middle_q <= signed'({1'b0, peak_bin_i}) - signed'({1'b0, half_bins});
    spacing_q <= job_i.spacing_hz;
    step_q <= job_i.step;
  end

  // The cell count and the window's bin offsets come from the job alone, so
  // they are formed in registers of their own while the grid runs.
  logic [17:0] phase_count_q;
  logic [17:0] bin_count_q;
  logic [17:0] cell_count_q;
  logic [23:0] low_span_q;
  logic [23:0] high_span_q;

  always_ff @(posedge clk_i) begin
    phase_count_q <= 18'(job_i.phases_m1) + 18'd1;
    bin_count_q   <= 18'(job_i.bins_m1) + 18'd1;
    cell_count_q  <= phase_count_q * bin_count_q;
    low_span_q    <= 24'(half_bins) * 24'(job_i.spacing_hz);
    high_span_q   <= 24'(job_i.bins_m1 - half_bins) * 24'(job_i.spacing_hz);
  end
  assign side_early = doppler_axis_q ? bin_lower_i : code_early_i;
  assign side_late  = doppler_axis_q ? bin_upper_i : code_late_i;
  assign axis_step  = doppler_axis_q ? job_i.spacing_hz : 16'(job_i.step);
  assign code_point = 24'(job_i.start_phase) + 24'(code_offset_q);
  assign code_edge  = 24'(job_i.start_phase) + 24'(code_span_q);

  // Operand selection
  always_comb begin
    mul_start = 1'b0;
    mul_a = '0;
    mul_b = '0;
    unique case (state_q)
      RefCells: begin
        mul_start = 1'b1;
        mul_a = 32'(cells_q);
        mul_b = 48'(peak_i);
      end
      RefPeakProduct: begin
        mul_start = mul_done;
        mul_a = 32'(job_i.threshold);
        mul_b = grid_sum_i;
      end
      RefNormalize: begin
        mul_start = denominator_q < 34'(NormLimit) && 35'(magnitude_q) < {denominator_q, 1'b0};
        mul_a = 32'(axis_step);
        mul_b = 48'(magnitude_q);
      end
      default: begin
      end
    endcase
  end

  sx_search_grid_mul #(
      .AW(32),
      .BW(48)
  ) u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (mul_start),
      .multiplicand_i(mul_a),
      .multiplier_i  (mul_b),
      .busy_o        (mul_busy),
      .done_o        (mul_done),
      .product_o     (product)
  );

  // A divide still running after an abort answers into the idle state and is
  // ignored, since the next job needs far longer to get back here.
  sx_div #(
      .NumW (DivNumW),
      .DenW (DivDenW),
      .QuotW(DivQuotW)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(div_request),
      .req_ready_o(div_ready),
      .req_num_i  (DivNumW'({product[40:0], 7'b0})),
      .req_den_i  (DivDenW'(denominator_q)),
      .rsp_valid_o(div_done),
      .rsp_quot_o (quotient)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RefIdle;
      doppler_axis_q <= 1'b0;
      refine_q <= 1'b0;
      cells_q <= '0;
      lhs_q <= '0;
      high_greater_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_ge_q <= 1'b0;
      detected_q <= 1'b0;
      threshold_done_q <= 1'b0;
      refine_done_q <= 1'b0;
      code_offset_q <= '0;
      code_span_q <= '0;
      bin_offset_q <= '0;
      bin_low_offset_q <= '0;
      bin_high_offset_q <= '0;
      code_centre_q <= '0;
      code_low_q <= '0;
      code_high_q <= '0;
      doppler_centre_q <= '0;
      doppler_low_q <= '0;
      doppler_high_q <= '0;
      difference_q <= '0;
      side_sum_q <= '0;
      curvature_q <= '0;
      magnitude_q <= '0;
      denominator_q <= '0;
      full_step_q <= '0;
      offset_q <= '0;
      moved_q <= '0;
      code_phase_q <= '0;
      doppler_q <= '0;
    end else begin
      threshold_done_q <= 1'b0;
      refine_done_q <= 1'b0;
      if (abort_i) begin
        state_q <= RefIdle;
      end else begin
        unique case (state_q)
          RefIdle: begin
            if (threshold_start_i) begin
              cells_q <= cell_count_q;
              state_q <= RefCells;
            end else if (refine_start_i) begin
              refine_q <= refine_i;
              state_q  <= RefWindow;
            end
          end

          // Threshold test
          RefCells: begin
            state_q <= RefPeakProduct;
          end
          RefPeakProduct: begin
            if (mul_done) begin
              lhs_q   <= {product[59:0], 4'b0};
              state_q <= RefSumProduct;
            end
          end
          RefSumProduct: begin
            if (mul_done) begin
              high_greater_q <= lhs_q[63:32] > product[63:32];
              high_equal_q <= lhs_q[63:32] == product[63:32];
              low_ge_q <= lhs_q[31:0] >= product[31:0];
              state_q <= RefCompare;
            end
          end
          RefCompare: begin
            detected_q <= (high_greater_q || high_equal_q && low_ge_q) && peak_i != '0;
            threshold_done_q <= 1'b1;
            state_q <= RefIdle;
          end

          // Window and grid point
          RefWindow: begin
            code_offset_q <= 19'(peak_phase_i) * 19'(step_q);
            code_span_q <= 19'(job_i.phases_m1) * 19'(step_q);
            bin_offset_q <= 24'(bin_from_middle_q * signed'({1'b0, spacing_q}));
            bin_low_offset_q <= -low_span_q;
            bin_high_offset_q <= high_span_q;
            state_q <= RefBounds;
          end
          RefBounds: begin
            code_centre_q <= signed'({code_point, 8'b0});
            code_low_q <= signed'({8'b0, job_i.start_phase, 8'b0});
            code_high_q <= signed'({code_edge, 8'b0});
            doppler_centre_q <= (job_i.center_hz + 32'(bin_offset_q)) <<< 8;
            doppler_low_q <= (job_i.center_hz + 32'(bin_low_offset_q)) <<< 8;
            doppler_high_q <= (job_i.center_hz + 32'(bin_high_offset_q)) <<< 8;
            doppler_axis_q <= 1'b0;
            state_q <= RefSides;
          end

          // Quadratic along one axis
          RefSides: begin
            if (!refine_q) begin
              code_phase_q <= code_centre_q;
              doppler_q <= doppler_centre_q;
              refine_done_q <= 1'b1;
              state_q <= RefIdle;
            end else begin
              side_sum_q <= {1'b0, side_early} + {1'b0, side_late};
              difference_q <= signed'({1'b0, side_late}) - signed'({1'b0, side_early});
              full_step_q <= {axis_step, 8'b0};
              denominator_q <= '0;
              state_q <= RefCurvature;
            end
          end
          RefCurvature: begin
            curvature_q <= signed'({1'b0, centre_i, 1'b0}) - signed'({1'b0, side_sum_q});
            magnitude_q <= difference_q[32] ? 33'(-difference_q) : 33'(difference_q);
            state_q <= RefLoad;
          end
          RefLoad: begin
            denominator_q <= 34'(curvature_q);
            if (magnitude_q == '0) begin
              offset_q <= '0;
              state_q  <= RefApply;
            end else if (curvature_q <= 0) begin
              offset_q <= full_step_q;
              state_q  <= RefApply;
            end else begin
              state_q <= RefNormalize;
            end
          end
          RefNormalize: begin
            if (denominator_q >= 34'(NormLimit)) begin
              denominator_q <= denominator_q >> 1;
              magnitude_q   <= magnitude_q >> 1;
            end else if (mul_start) begin
              state_q <= RefScale;
            end else begin
              offset_q <= full_step_q;
              state_q  <= RefApply;
            end
          end
          RefScale: begin
            if (mul_done) begin
              state_q <= RefRequest;
            end
          end
          RefRequest: begin
            if (div_ready) begin
              state_q <= RefDivide;
            end
          end
          RefDivide: begin
            if (div_done) begin
              offset_q <= quotient[23:0];
              state_q  <= RefApply;
            end
          end
          RefApply: begin
            if (difference_q[32]) begin
              moved_q <= 33'(doppler_axis_q ? doppler_centre_q : code_centre_q) - 33'(offset_q);
            end else begin
              moved_q <= 33'(doppler_axis_q ? doppler_centre_q : code_centre_q) + 33'(offset_q);
            end
            state_q <= RefClamp;
          end
          RefClamp: begin
            if (!doppler_axis_q) begin
              code_phase_q <= moved_q < 33'(code_low_q) ? code_low_q :
                  moved_q > 33'(code_high_q) ? code_high_q : 32'(moved_q);
              doppler_axis_q <= 1'b1;
              state_q <= RefSides;
            end else begin
              doppler_q <= moved_q < 33'(doppler_low_q) ? doppler_low_q :
                  moved_q > 33'(doppler_high_q) ? doppler_high_q : 32'(moved_q);
              refine_done_q <= 1'b1;
              state_q <= RefIdle;
            end
          end
          default: begin
            state_q <= RefIdle;
          end
        endcase
      end
    end
  end

  assign unused_bits = ^{mul_busy, product[79:64], quotient[31:24], job_i.code_base,
                        job_i.code_len_m1, job_i.boc, job_i.code_rate, job_i.noncoh_m1, job_i.fine,
                        job_i.reuse, job_i.handover, job_i.handover_chan};
  assign div_request = state_q == RefRequest;
  assign threshold_done_o = threshold_done_q;
  assign detected_o = detected_q;
  assign refine_done_o = refine_done_q;
  assign code_phase_o = code_phase_q;
  assign doppler_o = doppler_q;

  `SX_ASSERT(OneRequestAtATime, threshold_start_i |-> state_q == RefIdle && !refine_start_i)
  `SX_ASSERT(RefineWhenIdle, refine_start_i |-> state_q == RefIdle)
  `SX_ASSERT(PeakBinSettled, state_q == RefWindow |-> $stable(peak_bin_i) && $stable(half_bins))
  `SX_ASSERT(JobSettledForCells, threshold_start_i |-> $stable(job_i) && $past($stable(job_i)))
  `SX_ASSERT(JobSettledForWindow, state_q == RefWindow |-> $stable(job_i))
  `SX_ASSERT(OffsetWithinStep, state_q == RefApply |-> offset_q <= full_step_q)
  `SX_ASSERT(CodeInWindow,
             refine_done_q |-> code_phase_q >= code_low_q && code_phase_q <= code_high_q)

endmodule
