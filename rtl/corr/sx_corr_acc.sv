// Adder trees and 24-bit saturating accumulators of the correlator engine.
// Every cycle the eight lanes are split by their epoch side, so the lanes of
// the epoch in progress and those of the epoch that opens at the boundary go
// through separate trees and separate accumulators. The writeback then reads
// both banks once the last cycle of the visit has been added.

`include "sx_assert.svh"

module sx_corr_acc
  import sx_pkg::*;
#(
    parameter int unsigned NumSlotReps = 1,
    localparam int unsigned TrigW = 4,
    localparam int unsigned WipeW = DecSampleW + TrigW,
    localparam int unsigned NumSlots = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Wiped samples from the lanes
    input logic                                 wipe_valid_i,
    input logic                                 wipe_slot_i,
    input logic                                 wipe_first_i,
    input logic                                 wipe_last_i,
    input logic                                 wipe_compute_i,
    input logic [LanesPerWord-1:0][  WipeW-1:0] wipe_i_i,
    input logic [LanesPerWord-1:0][  WipeW-1:0] wipe_q_i,
    input logic [LanesPerWord-1:0][  WipeW-1:0] wipe_neg_i_i,
    input logic [LanesPerWord-1:0][  WipeW-1:0] wipe_neg_q_i,
    input logic [LanesPerWord-1:0][NumCorr-1:0] wipe_negate_i,
    input logic [LanesPerWord-1:0]              wipe_new_epoch_i,

    // Epoch in progress at the start of the visit, for either slot
    input corr_t [NumSlots-1:0][NumCorr-1:0] init_acc_i,
    input logic  [NumSlots-1:0]              init_sat_i,

    // Accumulators after the last cycle of a visit
    output logic                    done_valid_o,
    output logic                    done_slot_o,
    output logic  [NumSlotReps-1:0] done_slot_rep_o,
    output corr_t [    NumCorr-1:0] old_acc_o,
    output logic                    old_sat_o,
    output corr_t [    NumCorr-1:0] new_acc_o,
    output logic                    new_sat_o
);

  localparam int unsigned PairW = WipeW + 1;
  localparam int unsigned QuadW = WipeW + 2;
  localparam int unsigned SumW = WipeW + 3;
  localparam int unsigned NumPairs = LanesPerWord / 2;
  localparam int unsigned NumQuads = LanesPerWord / 4;
  localparam int unsigned NumParts = 2;
  localparam int unsigned PartI = 0;
  localparam int unsigned PartQ = 1;

  typedef logic signed [WipeW-1:0] wipe_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [QuadW-1:0] quad_t;
  typedef logic signed [SumW-1:0] sum_t;

  typedef struct packed {
    logic valid;
    logic slot;
    logic first;
    logic last;
    logic compute;
  } token_t;

  typedef struct packed {
    acc_t value;
    logic clamped;
  } sat_result_t;

  // The sum is only SumW bits wide, so the upper part of the accumulator just
  // moves by -1, 0 or +1. We add the low part alone and pick the upper part
  // by its carry, which keeps a 24-bit carry chain out of the cycle. The
  // upper candidates are formed bit by bit, because synthesis would merge a
  // +1 and a -1 into one adder behind the select.
  localparam int unsigned HighW = AccW - SumW;
  localparam logic [HighW-1:0] HighMax = {1'b0, {(HighW - 1) {1'b1}}};
  localparam logic [HighW-1:0] HighMin = {1'b1, {(HighW - 1) {1'b0}}};

  function automatic sat_result_t saturating_add(acc_t acc, sum_t addend);
    logic [SumW:0] low;
    logic [HighW-1:0] high;
    logic [HighW-1:0] high_up;
    logic [HighW-1:0] high_down;
    logic ones_below;
    logic zeros_below;
    logic up;
    logic down;

    low = {1'b0, acc[SumW-1:0]} + {1'b0, addend};
    high = acc[AccW-1:SumW];

    // Upper part plus and minus one
    ones_below = 1'b1;
    zeros_below = 1'b1;
    for (int unsigned position = 0; position < HighW; position++) begin
      high_up[position] = high[position] ^ ones_below;
      high_down[position] = high[position] ^ zeros_below;
      ones_below = ones_below && high[position];
      zeros_below = zeros_below && !high[position];
    end

    up   = low[SumW] && !addend[SumW-1];
    down = !low[SumW] && addend[SumW-1];
    if (up && high == HighMax) begin
      return '{value: {1'b0, {(AccW - 1) {1'b1}}}, clamped: 1'b1};
    end
    if (down && high == HighMin) begin
      return '{value: {1'b1, {(AccW - 1) {1'b0}}}, clamped: 1'b1};
    end
    return '{value: {up ? high_up : down ? high_down : high, low[SumW-1:0]}, clamped: 1'b0};
  endfunction

  // Lane products, split by epoch side
  wipe_t [LanesPerWord-1:0][NumCorr-1:0][NumParts-1:0] old_product;
  wipe_t [LanesPerWord-1:0][NumCorr-1:0][NumParts-1:0] new_product;

  always_comb begin
    for (int lane = 0; lane < LanesPerWord; lane++) begin
      for (int corr = 0; corr < NumCorr; corr++) begin
        wipe_t product_i;
        wipe_t product_q;

        product_i = wipe_negate_i[lane][corr] ? wipe_neg_i_i[lane] : wipe_i_i[lane];
        product_q = wipe_negate_i[lane][corr] ? wipe_neg_q_i[lane] : wipe_q_i[lane];
        old_product[lane][corr][PartI] = wipe_new_epoch_i[lane] ? '0 : product_i;
        old_product[lane][corr][PartQ] = wipe_new_epoch_i[lane] ? '0 : product_q;
        new_product[lane][corr][PartI] = wipe_new_epoch_i[lane] ? product_i : '0;
        new_product[lane][corr][PartQ] = wipe_new_epoch_i[lane] ? product_q : '0;
      end
    end
  end

  // Tree level 1
  token_t pair_token_q;
  pair_t [NumPairs-1:0][NumCorr-1:0][NumParts-1:0] old_pair_q;
  pair_t [NumPairs-1:0][NumCorr-1:0][NumParts-1:0] new_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_token_q <= '0;
    end else begin
      pair_token_q <= '{
          valid: wipe_valid_i,
          slot: wipe_slot_i,
          first: wipe_first_i,
          last: wipe_last_i,
          compute: wipe_compute_i
      };
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int corr = 0; corr < NumCorr; corr++) begin
        for (int part = 0; part < NumParts; part++) begin
          old_pair_q[pair][corr][part] <= PairW'(old_product[2*pair][corr][part]) +
              PairW'(old_product[2*pair+1][corr][part]);
          new_pair_q[pair][corr][part] <= PairW'(new_product[2*pair][corr][part]) +
              PairW'(new_product[2*pair+1][corr][part]);
        end
      end
    end
  end

  // Tree level 2
  token_t quad_token_q;
  quad_t [NumQuads-1:0][NumCorr-1:0][NumParts-1:0] old_quad_q;
  quad_t [NumQuads-1:0][NumCorr-1:0][NumParts-1:0] new_quad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_token_q <= '0;
    end else begin
      quad_token_q <= pair_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int quad = 0; quad < NumQuads; quad++) begin
      for (int corr = 0; corr < NumCorr; corr++) begin
        for (int part = 0; part < NumParts; part++) begin
          old_quad_q[quad][corr][part] <= QuadW'(old_pair_q[2*quad][corr][part]) +
              QuadW'(old_pair_q[2*quad+1][corr][part]);
          new_quad_q[quad][corr][part] <= QuadW'(new_pair_q[2*quad][corr][part]) +
              QuadW'(new_pair_q[2*quad+1][corr][part]);
        end
      end
    end
  end

  // Tree level 3
  token_t sum_token_q;
  sum_t [NumCorr-1:0][NumParts-1:0] old_sum_q;
  sum_t [NumCorr-1:0][NumParts-1:0] new_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_token_q <= '0;
    end else begin
      sum_token_q <= quad_token_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int corr = 0; corr < NumCorr; corr++) begin
      for (int part = 0; part < NumParts; part++) begin
        old_sum_q[corr][part] <= SumW'(old_quad_q[0][corr][part]) +
            SumW'(old_quad_q[1][corr][part]);
        new_sum_q[corr][part] <= SumW'(new_quad_q[0][corr][part]) +
            SumW'(new_quad_q[1][corr][part]);
      end
    end
  end

  // Token replicas, one per accumulator
  // The token steers every accumulator, so each 24-bit accumulator gets its
  // own copy of first and accumulate, and each old-epoch one its own copy of
  // the slot, loaded alongside the sum token. They are kept apart because
  // synthesis would otherwise merge them into one flop.
  localparam int unsigned NumSides = 2;
  localparam int unsigned SideOld = 0;
  localparam int unsigned SideNew = 1;
  localparam int unsigned NumSlices = NumSides * NumCorr * NumParts;

  logic [NumSides-1:0][NumCorr-1:0][NumParts-1:0] first_rep_q;
  logic [NumSides-1:0][NumCorr-1:0][NumParts-1:0] accumulate_rep_q;
  logic [NumCorr-1:0][NumParts-1:0] slot_rep_q;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_token_rep
    localparam int unsigned Side = slice / (NumCorr * NumParts);
    localparam int unsigned Corr = (slice / NumParts) % NumCorr;
    localparam int unsigned Part = slice % NumParts;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_rep_q[Side][Corr][Part]      <= 1'b0;
        accumulate_rep_q[Side][Corr][Part] <= 1'b0;
      end else begin
        first_rep_q[Side][Corr][Part]      <= quad_token_q.first;
        accumulate_rep_q[Side][Corr][Part] <= quad_token_q.valid && quad_token_q.compute;
      end
    end
  end

  for (genvar slice = 0; slice < NumCorr * NumParts; slice++) begin : gen_slot_rep
    localparam int unsigned Corr = slice / NumParts;
    localparam int unsigned Part = slice % NumParts;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_rep_q[Corr][Part] <= 1'b0;
      end else begin
        slot_rep_q[Corr][Part] <= quad_token_q.slot;
      end
    end
  end

  // Accumulate with saturation

  acc_t [NumSides-1:0][NumCorr-1:0][NumParts-1:0] acc_q;
  acc_t [NumSides-1:0][NumCorr-1:0][NumParts-1:0] acc_d;
  logic [NumSides-1:0][NumCorr-1:0][NumParts-1:0] clamped;
  logic old_sat_q;
  logic old_sat_d;
  logic new_sat_q;
  logic new_sat_d;
  logic accumulate;

  assign accumulate = sum_token_q.valid && sum_token_q.compute;

  always_comb begin
    for (int corr = 0; corr < NumCorr; corr++) begin
      for (int part = 0; part < NumParts; part++) begin
        acc_t old_base;
        acc_t new_base;
        acc_t init_part;
        sat_result_t old_sum;
        sat_result_t new_sum;

        init_part = part == PartI ? init_acc_i[slot_rep_q[corr][part]][corr].i :
            init_acc_i[slot_rep_q[corr][part]][corr].q;
        old_base = first_rep_q[SideOld][corr][part] ? init_part : acc_q[SideOld][corr][part];
        new_base = first_rep_q[SideNew][corr][part] ? '0 : acc_q[SideNew][corr][part];
        old_sum = saturating_add(old_base, old_sum_q[corr][part]);
        new_sum = saturating_add(new_base, new_sum_q[corr][part]);

        acc_d[SideOld][corr][part] = old_sum.value;
        acc_d[SideNew][corr][part] = new_sum.value;
        clamped[SideOld][corr][part] = old_sum.clamped;
        clamped[SideNew][corr][part] = new_sum.clamped;
      end
    end

    old_sat_d = (sum_token_q.first ? init_sat_i[sum_token_q.slot] : old_sat_q) |
        (|clamped[SideOld]);
    new_sat_d = (sum_token_q.first ? 1'b0 : new_sat_q) | (|clamped[SideNew]);
  end

  always_ff @(posedge clk_i) begin
    for (int side = 0; side < NumSides; side++) begin
      for (int corr = 0; corr < NumCorr; corr++) begin
        for (int part = 0; part < NumParts; part++) begin
          if (accumulate_rep_q[side][corr][part]) begin
            acc_q[side][corr][part] <= acc_d[side][corr][part];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_sat_q <= 1'b0;
      new_sat_q <= 1'b0;
    end else if (accumulate) begin
      old_sat_q <= old_sat_d;
      new_sat_q <= new_sat_d;
    end
  end

  // Visit done
  logic done_valid_q;
  logic done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= 1'b0;
    end else begin
      done_valid_q <= sum_token_q.valid && sum_token_q.last;
      done_slot_q  <= sum_token_q.slot;
    end
  end

  // Copies of the done slot for the slices of the writeback's selection
  logic [NumSlotReps-1:0] done_slot_rep_q;

  for (genvar slice = 0; slice < NumSlotReps; slice++) begin : gen_done_slot_rep
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_slot_rep_q[slice] <= 1'b0;
      end else begin
        done_slot_rep_q[slice] <= sum_token_q.slot;
      end
    end
  end

  assign done_slot_rep_o = done_slot_rep_q;
  assign done_valid_o = done_valid_q;
  assign done_slot_o  = done_slot_q;
  assign old_sat_o    = old_sat_q;
  assign new_sat_o    = new_sat_q;

  for (genvar corr = 0; corr < NumCorr; corr++) begin : gen_acc_out
    assign old_acc_o[corr] = '{q: acc_q[SideOld][corr][PartQ], i: acc_q[SideOld][corr][PartI]};
    assign new_acc_o[corr] = '{q: acc_q[SideNew][corr][PartQ], i: acc_q[SideNew][corr][PartI]};
  end

  // Visits never interleave in the trees
`ifdef SX_ASSERTIONS_ON
  logic open_q;
  logic done_compute_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      done_compute_q <= 1'b0;
    end else begin
      if (sum_token_q.valid) begin
        open_q <= !sum_token_q.last;
      end
      done_compute_q <= sum_token_q.compute;
    end
  end

  `SX_ASSERT(FirstOnlyBetweenVisits, sum_token_q.valid && sum_token_q.first |-> !open_q)
  `SX_ASSERT(MiddleOnlyInVisit, sum_token_q.valid && !sum_token_q.first |-> open_q)
  `SX_ASSERT(SameSlotInVisit,
             sum_token_q.valid && !sum_token_q.first |-> sum_token_q.slot == done_slot_q)
  `SX_ASSERT(NoComputeGap, open_q |-> sum_token_q.valid)
  `SX_ASSERT(FirstReplicas, first_rep_q == {NumSlices{sum_token_q.first}})
  `SX_ASSERT(AccumulateReplicas, accumulate_rep_q == {NumSlices{accumulate}})
  `SX_ASSERT(SlotReplicas, slot_rep_q == {(NumCorr * NumParts) {sum_token_q.slot}})
  `SX_ASSERT(DoneSlotReplicas, done_slot_rep_q == {NumSlotReps{done_slot_q}})
  `SX_ASSERT_KNOWN(DoneKnown, done_valid_o)
  `SX_ASSERT_KNOWN(AccKnown, done_valid_o && done_compute_q ? {old_acc_o, new_acc_o} : '0)
`endif

endmodule
