// Fine-frequency FFT. The 64 sub-block correlations are written in bit-reversed
// order into a 128-word RAM, scaled together to 16 bits, and transformed
// in place by a radix-2 decimation-in-time FFT of seven stages, one butterfly
// every two cycles, halving at each stage. The odd words are the zero padding,
// which the first stage reads as zero. A scan then finds the largest bin and
// reads the powers of its two neighbours. This module holds the RAM and the
// sequencer, and the butterfly and the scan sit in modules of their own.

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

  localparam int unsigned Stages = 7;
  localparam int unsigned HalfW = FftWordW / 2;
  localparam int unsigned NormTop = 14;
  localparam int unsigned Depth = 9;

  typedef enum logic [2:0] {
    FftIdle,
    FftStage,
    FftDrain,
    FftScan,
    FftSides,
    FftFinish
  } fft_state_e;

  typedef struct packed {
    logic                valid;
    logic                first;
    logic [5:0]          tw;
    logic [FftAddrW-1:0] addr_a;
    logic [FftAddrW-1:0] addr_b;
  } tag_t;

  function automatic logic [FftAddrW-1:0] bit_reverse(logic [FftAddrW-1:0] a);
    logic [FftAddrW-1:0] r;
    for (int k = 0; k < FftAddrW; k++) begin
      r[k] = a[FftAddrW-1-k];
    end
    return r;
  endfunction

  fft_state_e state_q;
  logic [2:0] stage_q;
  logic [5:0] bfly_q;
  logic half_q;
  logic [6:0] count_q;
  logic [SubW-1:0] magnitude_q;
  logic [3:0] shift_q;
  logic [3:0] raise_q;
  logic [FftAddrW:0] scan_q;
  logic [1:0] side_q;
  logic sides_q;
  tag_t [Depth-1:0] tag_q;
  tag_t launch;
  fft_point_t scan_point_q;

  // RAM ports
  logic rd_en;
  logic [FftAddrW-1:0] rd_addr;
  logic [FftWordW-1:0] rd_data;
  logic wr_en;
  logic [FftAddrW-1:0] wr_addr;
  logic [FftWordW-1:0] wr_data;

  logic [FftAddrW-1:0] addr_a;
  logic [FftAddrW-1:0] addr_b;
  logic [5:0] tw_index;
  logic pipe_busy;
  logic [4:0] top_bit;
  logic [FftWordW-1:0] x_word;
  logic [FftWordW-1:0] y_word;
  logic scan_busy;
  logic [FftAddrW-1:0] best_bin;

  sx_ram_1r1w #(
      .Depth(FftPoints),
      .Width(FftWordW)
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
    logic [FftAddrW-1:0] j;
    logic [FftAddrW-1:0] low_mask;
    j = FftAddrW'(bfly_q);
    low_mask = (FftAddrW'(1) << stage_q) - 1'b1;
    addr_a = ((j & ~low_mask) << 1) | (j & low_mask);
    addr_b = addr_a | (FftAddrW'(1) << stage_q);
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
        rd_en   = !scan_q[FftAddrW];
        rd_addr = scan_q[FftAddrW-1:0];
      end
      FftSides: begin
        rd_en   = side_q != 2'd2;
        rd_addr = side_q == 2'd0 ? best_bin - 1'b1 : best_bin + 1'b1;
      end
      default: ;
    endcase
  end

  // RAM word registers
  // The butterfly and the scan each take the word into registers of their
  // own, so neither multiplier sees the other's load.
  always_ff @(posedge clk_i) begin
    scan_point_q.re <= rd_data[FftDataW-1:0];
    scan_point_q.im <= rd_data[HalfW+FftDataW-1:HalfW];
  end

  // Butterflies
  // Word a is in the butterfly's word registers with tag 1 and word b with
  // tag 2, and the butterfly registers the first tag of word a once more.
  sx_search_fft_bfly u_bfly (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .word_i   (rd_data),
      .pad_i    (tag_q[1].valid && tag_q[1].first),
      .twiddle_i(tag_q[1].tw),
      .first_i  (tag_q[0].first),
      .raise_i  (raise_q),
      .shift_i  (shift_q),
      .x_word_o (x_word),
      .y_word_o (y_word)
  );

  // Write port: collection while idle, else butterfly results
  always_comb begin
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    if (state_q == FftIdle && sub_valid_i) begin
      wr_en   = 1'b1;
      wr_addr = bit_reverse({1'b0, sub_index_i});
      wr_data = {HalfW'(sub_q_i), HalfW'(sub_i_i)};
    end else if (tag_q[7].valid) begin
      wr_en   = 1'b1;
      wr_addr = tag_q[7].addr_a;
      wr_data = x_word;
    end else if (tag_q[8].valid) begin
      wr_en   = 1'b1;
      wr_addr = tag_q[8].addr_b;
      wr_data = y_word;
    end
  end

  // Scan for the largest bin, then the powers of its neighbours
  sx_search_fft_scan u_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (start_i && state_q == FftIdle),
      .sides_i    (sides_q),
      .read_i     (rd_en && (state_q == FftScan || state_q == FftSides)),
      .read_addr_i(rd_addr),
      .read_plus_i(state_q == FftSides && side_q == 2'd1),
      .point_i    (scan_point_q),
      .busy_o     (scan_busy),
      .best_bin_o (best_bin),
      .minus_o    (power_minus_o),
      .plus_o     (power_plus_o)
  );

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
            if (!scan_q[FftAddrW]) begin
              scan_q <= scan_q + 1'b1;
            end
            if (scan_q[FftAddrW] && !scan_busy) begin
              state_q <= FftSides;
              side_q  <= '0;
              sides_q <= 1'b1;
            end
          end

          FftSides: begin
            if (side_q != 2'd2) begin
              side_q <= side_q + 1'b1;
            end else if (!scan_busy) begin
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

  assign collected_o = count_q == 7'(SubBlocks);
  assign busy_o      = state_q != FftIdle;
  assign peak_bin_o  = best_bin;

  // Invariants
  `SX_ASSERT(NoCollectWhileBusy, sub_valid_i |-> state_q == FftIdle)
  `SX_ASSERT(NoSubOverrun, sub_valid_i |-> count_q < 7'(SubBlocks))
  `SX_ASSERT(StartCollected, start_i |-> collected_o)
  `SX_ASSERT(NoWriteReadClash, wr_en && rd_en |-> wr_addr != rd_addr)
  `SX_ASSERT_KNOWN(DoneKnown, done_o)
  `SX_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
