// The 64 code-phase correlators and what follows them. Every fresh sample is
// added into 64 coherent I/Q sums, and at the end of each interval the sums
// move to a holding bank so the next interval starts at once. We square the
// held sums one per cycle into the 64 non-coherent sums and, after the last
// millisecond, fold them into the grid maximum and sum, or into the refinement
// points. In a fine pass the first correlator's sums go out as sub-blocks.

`include "sx_assert.svh"

module sx_search_grid
  import sx_search_pkg::*;
#(
    parameter int unsigned Taps = 64
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    // correlator input
    input  logic                   fresh_i,
    input  logic        [Taps-1:0] taps_i,
    input  logic signed [     7:0] wiped_i_i,
    input  logic signed [     7:0] wiped_q_i,
    input  logic                   last_i,
    // interval context, read with the last sample
    input  logic        [     2:0] kind_i,
    input  logic                   first_ms_i,
    input  logic                   final_ms_i,
    input  logic        [     4:0] block_i,
    input  logic        [     5:0] bin_i,
    input  logic        [     5:0] last_tap_i,
    // sub-blocks
    output logic                   sub_valid_o,
    output logic        [     5:0] sub_index_o,
    output logic signed [SubW-1:0] sub_i_o,
    output logic signed [SubW-1:0] sub_q_o,
    // results
    output logic                   busy_o,
    output logic        [    31:0] peak_o,
    output logic        [    10:0] peak_phase_o,
    output logic        [     5:0] peak_bin_o,
    output logic        [    47:0] grid_sum_o,
    output logic        [    31:0] code_early_o,
    output logic        [    31:0] centre_o,
    output logic        [    31:0] code_late_o,
    output logic        [    31:0] bin_lower_o,
    output logic        [    31:0] bin_upper_o
);

  localparam int unsigned CohW = 22;
  localparam int unsigned SquareShift = 5;
  localparam int unsigned CentreTap = 32;
  localparam int unsigned SquareLowW = 8;
  localparam int unsigned HalfProductW = 16 + SquareLowW + 1;

  localparam logic [2:0] KindGrid = 3'd0;
  localparam logic [2:0] KindCentre = 3'd1;
  localparam logic [2:0] KindLower = 3'd2;
  localparam logic [2:0] KindUpper = 3'd3;
  localparam logic [2:0] KindFine = 3'd4;

  typedef struct packed {
    logic [2:0] kind;
    logic       first_ms;
    logic       final_ms;
    logic [4:0] block;
    logic [5:0] bin;
    logic [5:0] last_tap;
  } context_t;

  logic signed [CohW-1:0] acc_i_q[Taps];
  logic signed [CohW-1:0] acc_q_q[Taps];
  logic signed [CohW-1:0] next_i[Taps];
  logic signed [CohW-1:0] next_q[Taps];
  logic signed [CohW-1:0] hold_i_q[Taps];
  logic signed [CohW-1:0] hold_q_q[Taps];
  logic [31:0] noncoh_q[Taps];

  context_t dump_context;
  context_t context_q;
  logic [6:0] walk_count_q;
  logic [5:0] walk_tap_q;

  logic s0_valid_q;
  logic [5:0] s0_tap_q;
  logic signed [15:0] s0_i_q;
  logic signed [15:0] s0_q_q;
  logic h_valid_q;
  logic [5:0] h_tap_q;
  logic signed [HalfProductW-1:0] h_i_high_q;
  logic signed [HalfProductW-1:0] h_i_low_q;
  logic signed [HalfProductW-1:0] h_q_high_q;
  logic signed [HalfProductW-1:0] h_q_low_q;
  logic s1_valid_q;
  logic [5:0] s1_tap_q;
  logic [31:0] s1_i_square_q;
  logic [31:0] s1_q_square_q;
  logic s2_valid_q;
  logic [5:0] s2_tap_q;
  logic [31:0] s2_power_q;
  logic s3_valid_q;
  logic [5:0] s3_tap_q;
  logic [31:0] s3_value_q;
  logic carry_q;

  logic [31:0] peak_q;
  logic [10:0] peak_phase_q;
  logic [5:0] peak_bin_q;
  logic [15:0] sum_a_q;
  logic [15:0] sum_b_q;
  logic [15:0] sum_high_q;
  logic carry_a_q;
  logic [15:0] pending_high_q;
  logic sum_pending_q;
  logic [31:0] code_early_q;
  logic [31:0] centre_q;
  logic [31:0] code_late_q;
  logic [31:0] bin_lower_q;
  logic [31:0] bin_upper_q;

  logic sub_valid_q;
  logic [5:0] sub_index_q;
  logic signed [SubW-1:0] sub_i_q;
  logic signed [SubW-1:0] sub_q_q;

  logic dump;
  logic [32:0] noncoh_sum;
  logic [31:0] noncoh_next;
  logic [16:0] sum_a_next;
  logic [16:0] sum_b_next;
  logic cell_valid;

  assign dump = fresh_i && last_i;
  assign dump_context = '{
          kind: kind_i,
          first_ms: first_ms_i,
          final_ms: final_ms_i,
          block: block_i,
          bin: bin_i,
          last_tap: last_tap_i
      };

  // Scale a coherent sum to 16 bits before squaring
  function automatic logic signed [15:0] scale(logic signed [CohW-1:0] value);
    logic signed [CohW-SquareShift-1:0] shifted;
    shifted = (CohW - SquareShift)'(value >>> SquareShift);
    if (shifted > 17'sd32767) begin
      return 16'sd32767;
    end else if (shifted < -17'sd32767) begin
      return -16'sd32767;
    end
    return 16'(shifted);
  endfunction

  // Correlators
  for (genvar k = 0; k < Taps; k++) begin : gen_corr
    assign next_i[k] = taps_i[k] ? acc_i_q[k] - CohW'(wiped_i_i) : acc_i_q[k] + CohW'(wiped_i_i);
    assign next_q[k] = taps_i[k] ? acc_q_q[k] - CohW'(wiped_q_i) : acc_q_q[k] + CohW'(wiped_q_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_i_q[k] <= '0;
        acc_q_q[k] <= '0;
      end else if (clear_i) begin
        acc_i_q[k] <= '0;
        acc_q_q[k] <= '0;
      end else if (fresh_i) begin
        acc_i_q[k] <= last_i ? '0 : next_i[k];
        acc_q_q[k] <= last_i ? '0 : next_q[k];
      end
    end

    // Holding bank, shifted towards tap 0 while the squarer walks it
    always_ff @(posedge clk_i) begin
      if (dump) begin
        hold_i_q[k] <= next_i[k];
        hold_q_q[k] <= next_q[k];
      end else if (walk_count_q != '0) begin
        hold_i_q[k] <= k == Taps - 1 ? '0 : hold_i_q[(k+1)%Taps];
        hold_q_q[k] <= k == Taps - 1 ? '0 : hold_q_q[(k+1)%Taps];
      end
    end

    // Non-coherent sums, rotated once per squared tap
    always_ff @(posedge clk_i) begin
      if (s2_valid_q) begin
        noncoh_q[k] <= k == Taps - 1 ? noncoh_next : noncoh_q[(k+1)%Taps];
      end
    end
  end

  // Walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_q <= '0;
      walk_count_q <= '0;
      walk_tap_q <= '0;
    end else if (clear_i) begin
      walk_count_q <= '0;
    end else if (dump && kind_i != KindFine) begin
      context_q <= dump_context;
      walk_count_q <= 7'(Taps);
      walk_tap_q <= '0;
    end else if (walk_count_q != '0) begin
      walk_count_q <= walk_count_q - 1'b1;
      walk_tap_q   <= walk_tap_q + 1'b1;
    end
  end

  // Square and add
  assign noncoh_sum  = {1'b0, noncoh_q[0]} + {1'b0, s2_power_q};
  assign noncoh_next = context_q.first_ms ? s2_power_q : noncoh_sum[32] ? '1 : noncoh_sum[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_tap_q <= '0;
      s0_i_q <= '0;
      s0_q_q <= '0;
      h_valid_q <= 1'b0;
      h_tap_q <= '0;
      h_i_high_q <= '0;
      h_i_low_q <= '0;
      h_q_high_q <= '0;
      h_q_low_q <= '0;
      s1_valid_q <= 1'b0;
      s1_tap_q <= '0;
      s1_i_square_q <= '0;
      s1_q_square_q <= '0;
      s2_valid_q <= 1'b0;
      s2_tap_q <= '0;
      s2_power_q <= '0;
      s3_valid_q <= 1'b0;
      s3_tap_q <= '0;
      s3_value_q <= '0;
    end else if (clear_i) begin
      s0_valid_q <= 1'b0;
      h_valid_q  <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= walk_count_q != '0;
      s0_tap_q <= walk_tap_q;
      s0_i_q <= scale(hold_i_q[0]);
      s0_q_q <= scale(hold_q_q[0]);
      // Each square is v * v_high * 2^8 + v * v_low, summed a cycle later
      h_valid_q <= s0_valid_q;
      h_tap_q <= s0_tap_q;
      h_i_high_q <= HalfProductW'(s0_i_q * $signed(s0_i_q[15:SquareLowW]));
      h_i_low_q <= HalfProductW'(s0_i_q * $signed({1'b0, s0_i_q[SquareLowW-1:0]}));
      h_q_high_q <= HalfProductW'(s0_q_q * $signed(s0_q_q[15:SquareLowW]));
      h_q_low_q <= HalfProductW'(s0_q_q * $signed({1'b0, s0_q_q[SquareLowW-1:0]}));
      s1_valid_q <= h_valid_q;
      s1_tap_q <= h_tap_q;
      s1_i_square_q <= (32'(h_i_high_q) << SquareLowW) + 32'(h_i_low_q);
      s1_q_square_q <= (32'(h_q_high_q) << SquareLowW) + 32'(h_q_low_q);
      s2_valid_q <= s1_valid_q;
      s2_tap_q <= s1_tap_q;
      s2_power_q <= s1_i_square_q + s1_q_square_q;
      s3_valid_q <= s2_valid_q && context_q.final_ms;
      s3_tap_q <= s2_tap_q;
      s3_value_q <= noncoh_next;
    end
  end

  // Grid maximum, sum and refinement points
  // The maximum takes the first of equal cells in bin, block and tap order.
  assign cell_valid = s3_valid_q && s3_tap_q <= context_q.last_tap;

  // The grid sum adds each cell 16 bits at a time, the upper half and the
  // carry of the lower one in the cycle after the cell.
  assign sum_a_next = {1'b0, sum_a_q} + {1'b0, s3_value_q[15:0]};
  assign sum_b_next = {1'b0, sum_b_q} + {1'b0, pending_high_q} + 17'(carry_a_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
      peak_phase_q <= '0;
      peak_bin_q <= '0;
      sum_a_q <= '0;
      sum_b_q <= '0;
      sum_high_q <= '0;
      carry_a_q <= 1'b0;
      pending_high_q <= '0;
      sum_pending_q <= 1'b0;
      carry_q <= 1'b0;
      code_early_q <= '0;
      centre_q <= '0;
      code_late_q <= '0;
      bin_lower_q <= '0;
      bin_upper_q <= '0;
    end else if (clear_i) begin
      peak_q <= '0;
      peak_phase_q <= '0;
      peak_bin_q <= '0;
      sum_a_q <= '0;
      sum_b_q <= '0;
      sum_high_q <= '0;
      carry_a_q <= 1'b0;
      sum_pending_q <= 1'b0;
      carry_q <= 1'b0;
    end else begin
      carry_q <= 1'b0;
      sum_high_q <= sum_high_q + 16'(carry_q);
      sum_pending_q <= 1'b0;
      if (sum_pending_q) begin
        sum_b_q <= sum_b_next[15:0];
        carry_q <= sum_b_next[16];
      end
      if (cell_valid) begin
        unique case (context_q.kind)
          KindGrid: begin
            sum_a_q <= sum_a_next[15:0];
            carry_a_q <= sum_a_next[16];
            pending_high_q <= s3_value_q[31:16];
            sum_pending_q <= 1'b1;
            if (s3_value_q > peak_q) begin
              peak_q <= s3_value_q;
              peak_phase_q <= {context_q.block, s3_tap_q};
              peak_bin_q <= context_q.bin;
            end
          end
          KindCentre: begin
            if (s3_tap_q == 6'(CentreTap - 1)) begin
              code_early_q <= s3_value_q;
            end
            if (s3_tap_q == 6'(CentreTap)) begin
              centre_q <= s3_value_q;
            end
            if (s3_tap_q == 6'(CentreTap + 1)) begin
              code_late_q <= s3_value_q;
            end
          end
          KindLower: begin
            if (s3_tap_q == 6'(CentreTap)) begin
              bin_lower_q <= s3_value_q;
            end
          end
          KindUpper: begin
            if (s3_tap_q == 6'(CentreTap)) begin
              bin_upper_q <= s3_value_q;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Sub-blocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q <= 1'b0;
      sub_index_q <= '0;
      sub_i_q <= '0;
      sub_q_q <= '0;
    end else if (clear_i) begin
      sub_valid_q <= 1'b0;
      sub_index_q <= '0;
    end else begin
      sub_valid_q <= dump && kind_i == KindFine;
      if (sub_valid_q) begin
        sub_index_q <= sub_index_q + 1'b1;
      end
      if (dump) begin
        sub_i_q <= SubW'(next_i[0]);
        sub_q_q <= SubW'(next_q[0]);
      end
    end
  end

  assign busy_o = walk_count_q != '0 || s0_valid_q || h_valid_q || s1_valid_q || s2_valid_q ||
      s3_valid_q || sum_pending_q || carry_q;
  assign peak_o = peak_q;
  assign peak_phase_o = peak_phase_q;
  assign peak_bin_o = peak_bin_q;
  assign grid_sum_o = {sum_high_q, sum_b_q, sum_a_q};
  assign code_early_o = code_early_q;
  assign centre_o = centre_q;
  assign code_late_o = code_late_q;
  assign bin_lower_o = bin_lower_q;
  assign bin_upper_o = bin_upper_q;
  assign sub_valid_o = sub_valid_q;
  assign sub_index_o = sub_index_q;
  assign sub_i_o = sub_i_q;
  assign sub_q_o = sub_q_q;

  `SX_ASSERT(DumpAfterWalk, dump && kind_i != KindFine |-> walk_count_q == '0 && !s3_valid_q)
  `SX_ASSERT(ContextKnown, dump |-> !$isunknown({kind_i, first_ms_i, final_ms_i}))
  `SX_ASSERT(SumNoWrap, carry_q |-> sum_high_q != '1)

endmodule
