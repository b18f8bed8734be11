// Code replica of one search pass. At the start we place the replica for the
// pass's first sample with one multiply and a modulo of the chip count, then
// fetch the code word by word at the lowest priority into a small buffer and
// step the chip NCO once per advance. A restart or abort drops whatever is
// still in flight.

`include "sx_assert.svh"

module sx_search_replica
  import sx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        abort_i,
    input  logic                        start_i,
    input  logic        [CodeAddrW-1:0] code_base_i,
    input  logic        [    ChipW-1:0] code_len_m1_i,
    input  logic                        boc_i,
    input  logic        [         28:0] rate_i,
    input  logic signed [         31:0] offset_i,
    output logic                        valid_o,
    output logic                        bit_o,
    input  logic                        advance_i,
    output logic                        code_req_valid_o,
    input  logic                        code_req_ready_i,
    output logic        [CodeAddrW-1:0] code_req_addr_o,
    input  logic                        code_rsp_valid_i,
    input  logic        [CodeWordW-1:0] code_rsp_rdata_i
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned RateW = 29;
  localparam int unsigned ProductW = RateW + 32;
  localparam int unsigned WholeW = 22;
  localparam int unsigned WordIndexW = ChipW - 5;
  localparam int unsigned LenW = ChipW + 1;

  typedef enum logic [2:0] {
    RepIdle,
    RepMultiply,
    RepRound,
    RepCarry,
    RepSplit,
    RepModulo,
    RepPlace,
    RepRun
  } rep_state_e;

  rep_state_e state_q;
  logic [CodeAddrW-1:0] code_base_q;
  logic [ChipW-1:0] len_m1_q;
  logic boc_q;
  logic [RateW-1:0] rate_q;
  logic behind_q;
  logic [52:0] rounded_q;
  logic [WholeW-1:0] whole_q;
  logic [31:0] frac_q;
  logic [4:0] mod_count_q;
  logic [LenW-1:0] remainder_q;
  logic [ChipW-1:0] chip_q;
  logic word_end_q;
  logic [CodeWordW-1:0] word_q;
  logic word_valid_q;
  logic [WordIndexW-1:0] fetch_word_q;

  logic req_valid_q;
  logic [CodeAddrW-1:0] req_addr_q;
  logic [3:0] in_flight_q;
  logic [3:0] discard_q;

  logic restart;
  logic mul_start;
  logic mul_done;
  logic [ProductW-1:0] product;
  logic [31:0] offset_magnitude;
  logic [32:0] rounded_low;
  logic round_carry_q;
  logic [LenW-1:0] code_len;
  logic [LenW:0] mod_trial;
  logic [32:0] frac_sum;
  logic chip_carry;
  logic need_word;
  logic fifo_out_valid;
  logic fifo_pop;
  logic [CodeWordW-1:0] fifo_out;
  logic [2:0] fifo_count;
  logic rsp_drop;
  logic req_fire;
  logic [4:0] committed;
  logic issue;
  logic mul_busy;
  logic fifo_in_ready;
  logic unused_status;

  assign restart = start_i || abort_i;
  assign code_len = {1'b0, len_m1_q} + 1'b1;
  assign offset_magnitude = offset_i[31] ? 32'(-offset_i) : 32'(offset_i);
  assign mul_start = start_i;

  sx_search_grid_mul #(
      .AW(RateW),
      .BW(32)
  ) u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (mul_start),
      .multiplicand_i(rate_i),
      .multiplier_i  (offset_magnitude),
      .busy_o        (mul_busy),
      .done_o        (mul_done),
      .product_o     (product)
  );

  // Placement
  // The replica position of sample n is ceil((256 n + 96 - p8) R / 256), so
  // with the offset y = p8 - 96 - 256 n0 the first position is
  // -floor(y R / 256) for y >= 0 and ceil(|y| R / 256) otherwise.
  // The rounding increment is a carry-select add, because a 33-bit ripple
  // does not leave the margin.
  sx_search_add_select #(
      .Width(33)
  ) u_round (
      .a_i    ({1'b0, product[39:8]}),
      .b_i    ('0),
      .carry_i(behind_q && product[7:0] != '0),
      .sum_o  (rounded_low)
  );

  assign mod_trial = {remainder_q, whole_q[WholeW-1]} - {1'b0, code_len};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RepIdle;
      code_base_q <= '0;
      len_m1_q <= '0;
      boc_q <= 1'b0;
      rate_q <= '0;
      behind_q <= 1'b0;
      rounded_q <= '0;
      round_carry_q <= 1'b0;
      whole_q <= '0;
      frac_q <= '0;
      mod_count_q <= '0;
      remainder_q <= '0;
      chip_q <= '0;
      fetch_word_q <= '0;
    end else begin
      if (abort_i) begin
        state_q <= RepIdle;
      end else if (start_i) begin
        state_q <= RepMultiply;
        code_base_q <= code_base_i;
        len_m1_q <= code_len_m1_i;
        boc_q <= boc_i;
        rate_q <= rate_i;
        behind_q <= offset_i[31];
      end else begin
        unique case (state_q)
          RepMultiply: begin
            if (mul_done) begin
              state_q <= RepRound;
            end
          end
          RepRound: begin
            rounded_q[31:0] <= rounded_low[31:0];
            round_carry_q <= rounded_low[32];
            state_q <= RepCarry;
          end
          RepCarry: begin
            rounded_q[52:32] <= product[ProductW-1:40] + 21'(round_carry_q);
            state_q <= RepSplit;
          end
          RepSplit: begin
            if (behind_q) begin
              whole_q <= WholeW'(rounded_q[52:32]);
              frac_q  <= rounded_q[31:0];
            end else begin
              whole_q <= WholeW'(rounded_q[52:32]) + WholeW'(rounded_q[31:0] != '0);
              frac_q  <= -rounded_q[31:0];
            end
            mod_count_q <= 5'(WholeW);
            remainder_q <= '0;
            state_q <= RepModulo;
          end
          RepModulo: begin
            if (!mod_trial[LenW]) begin
              remainder_q <= mod_trial[LenW-1:0];
            end else begin
              remainder_q <= {remainder_q[LenW-2:0], whole_q[WholeW-1]};
            end
            whole_q <= {whole_q[WholeW-2:0], 1'b0};
            mod_count_q <= mod_count_q - 1'b1;
            if (mod_count_q == 5'd1) begin
              state_q <= RepPlace;
            end
          end
          RepPlace: begin
            if (behind_q || remainder_q == '0) begin
              chip_q <= ChipW'(remainder_q);
              fetch_word_q <= WordIndexW'(remainder_q >> 5);
            end else begin
              chip_q <= ChipW'(code_len - remainder_q);
              fetch_word_q <= WordIndexW'((code_len - remainder_q) >> 5);
            end
            state_q <= RepRun;
          end
          RepRun: begin
            if (advance_i) begin
              frac_q <= frac_sum[31:0];
              if (chip_carry) begin
                chip_q <= chip_q == len_m1_q ? '0 : chip_q + 1'b1;
              end
            end
            if (issue) begin
              fetch_word_q <= fetch_word_q == WordIndexW'(len_m1_q >> 5) ? '0 : fetch_word_q + 1'b1;
            end
          end
          default: begin
            state_q <= RepIdle;
          end
        endcase
      end
    end
  end

  // Chip NCO
  // The last-chip test is registered from the chip count of the cycle before.
  // The chip moves at most once every eight samples and never in the cycle
  // after a restart, so the test is current whenever a carry reads it.
  always_ff @(posedge clk_i) begin
    word_end_q <= chip_q[4:0] == 5'd31 || chip_q == len_m1_q;
  end

  assign frac_sum   = {1'b0, frac_q} + {4'b0, rate_q};
  assign chip_carry = frac_sum[32];
  assign need_word  = advance_i && chip_carry && word_end_q;
  assign fifo_pop   = state_q == RepRun && fifo_out_valid && (!word_valid_q || need_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      word_valid_q <= 1'b0;
    end else if (restart) begin
      word_valid_q <= 1'b0;
    end else if (fifo_pop) begin
      word_q <= fifo_out;
      word_valid_q <= 1'b1;
    end else if (need_word) begin
      word_valid_q <= 1'b0;
    end
  end

  assign valid_o = state_q == RepRun && word_valid_q;
  assign bit_o = word_q[chip_q[4:0]] ^ (boc_q && frac_q[31]);

  // Prefetch
  assign req_fire = req_valid_q && code_req_ready_i;
  assign rsp_drop = code_rsp_valid_i && discard_q != '0;
  assign committed = 5'(fifo_count) + 5'(in_flight_q) + 5'(req_valid_q) - 5'(discard_q);
  assign issue = state_q == RepRun && !restart && (!req_valid_q || req_fire) &&
      committed < 5'(FifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= '0;
      in_flight_q <= '0;
      discard_q   <= '0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= code_base_q + CodeAddrW'(fetch_word_q);
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
      in_flight_q <= in_flight_q + 4'(req_fire) - 4'(code_rsp_valid_i);
      if (restart) begin
        discard_q <= in_flight_q + 4'(req_fire) - 4'(code_rsp_valid_i) +
            4'(req_valid_q && !req_fire);
      end else begin
        discard_q <= discard_q - 4'(rsp_drop);
      end
    end
  end

  sx_fifo #(
      .Width(CodeWordW),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (restart),
      .in_valid_i (code_rsp_valid_i && !rsp_drop),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (code_rsp_rdata_i),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign unused_status = mul_busy ^ fifo_in_ready;
  assign code_req_valid_o = req_valid_q;
  assign code_req_addr_o = req_addr_q;

  `SX_ASSERT(AdvanceWhenValid, advance_i |-> valid_o)
  `SX_ASSERT(RequestHeld, req_valid_q && !code_req_ready_i |=> req_valid_q && $stable(req_addr_q))
  `SX_ASSERT(NoResponseUnasked, code_rsp_valid_i |-> in_flight_q != '0)
  `SX_ASSERT(DiscardBounded, discard_q <= in_flight_q + 4'(req_valid_q))
  `SX_ASSERT(NoCounterWrap, in_flight_q != 4'hf)
  `SX_ASSERT(FifoNeverOverflows, code_rsp_valid_i && !rsp_drop |-> fifo_count < 3'(FifoDepth))
  `SX_ASSERT(ChipInCode, state_q == RepRun |-> chip_q <= len_m1_q)
  `SX_ASSERT(WordEndCurrent,
             advance_i && chip_carry |-> word_end_q == (chip_q[4:0] == 5'd31 || chip_q == len_m1_q))

endmodule
