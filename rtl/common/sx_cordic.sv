// Pipelined vectoring CORDIC. Each cycle it takes one vector and, Iterations
// + 2 cycles later, returns its magnitude (with the CORDIC gain left in) and
// its angle in cycles. A negative x is turned by half a cycle first, which
// adds half a cycle to the angle in four-quadrant mode and nothing in
// two-quadrant mode, so the latter returns atan(y / x) and ignores a sign flip.

`include "sx_assert.svh"

module sx_cordic #(
    parameter int unsigned InW = 33,
    parameter int unsigned Iterations = 18,
    parameter int unsigned Guard = 4,
    parameter int unsigned AngleW = 24,
    parameter int unsigned OutAngleW = 16,
    parameter int unsigned TagW = 8,
    localparam int unsigned MagW = InW + 1,
    localparam int unsigned CordW = InW + Guard + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   in_valid_i,
    input logic signed [ InW-1:0] in_x_i,
    input logic signed [ InW-1:0] in_y_i,
    input logic                   in_quad4_i,
    input logic        [TagW-1:0] in_tag_i,

    output logic                        out_valid_o,
    output logic        [     MagW-1:0] out_mag_o,
    output logic signed [OutAngleW-1:0] out_angle_o,
    output logic        [     TagW-1:0] out_tag_o
);

  localparam int unsigned Stages = Iterations + 1;
  localparam int unsigned RoundShift = AngleW - OutAngleW;

  `SX_ASSERT_STATIC(AngleTableLength, Iterations <= 24)
  `SX_ASSERT_STATIC(AngleTableScale, AngleW == 24)
  `SX_ASSERT_STATIC(AngleNarrowing, AngleW > OutAngleW)

  typedef logic signed [CordW-1:0] cord_t;
  typedef logic [AngleW-1:0] angle_t;

  // atan(2^-i) / 2 pi in 2^-24 cycle, rounded
  localparam angle_t AtanTable[24] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5,
      24'd3,
      24'd1,
      24'd1,
      24'd0
  };

  // Direction replicas
  // Each iteration forms both X +- Y >>> i, both Y -+ X >>> i and both Z +- A_i,
  // and the sign of Y picks one of each slice by slice. Every slice reads its
  // own copy of the sign, loaded beside Y, so no one flop drives a whole
  // datapath. The copies are kept apart because synthesis would otherwise
  // merge them.
  localparam int unsigned SliceW = 8;
  localparam int unsigned CordSlices = (CordW + SliceW - 1) / SliceW;
  localparam int unsigned AngleSlices = (AngleW + SliceW - 1) / SliceW;
  localparam int unsigned XFirst = 0;
  localparam int unsigned YFirst = CordSlices;
  localparam int unsigned ZFirst = 2 * CordSlices;
  localparam int unsigned NumReps = 2 * CordSlices + AngleSlices;


  logic [Stages-1:0] valid_q;
  cord_t x_q[Stages];
  cord_t y_q[Stages];
  angle_t z_q[Stages];
  logic [Iterations-1:0][NumReps-1:0] dir_rep_q;
  logic [TagW-1:0] tag_q[Stages];

  // One direction bit per bit of a word
  function automatic cord_t cord_mask(logic [NumReps-1:0] dir, int unsigned first);
    cord_t mask;
    for (int unsigned b = 0; b < CordW; b++) begin
      mask[b] = dir[first+b/SliceW];
    end
    return mask;
  endfunction

  function automatic angle_t angle_mask(logic [NumReps-1:0] dir);
    angle_t mask;
    for (int unsigned b = 0; b < AngleW; b++) begin
      mask[b] = dir[ZFirst+b/SliceW];
    end
    return mask;
  endfunction

  // Half-cycle turn
  cord_t x_in;
  cord_t y_in;
  cord_t y_turned;

  assign x_in = cord_t'(in_x_i) <<< Guard;
  assign y_in = cord_t'(in_y_i) <<< Guard;
  assign y_turned = in_x_i[InW-1] ? -y_in : y_in;

  // The sign tests read the top bit directly, because a compare against zero
  // comes out of synthesis as a chain over every bit.
  always_ff @(posedge clk_i) begin
    if (in_x_i[InW-1]) begin
      x_q[0] <= -x_in;
      z_q[0] <= in_quad4_i ? angle_t'(1) << (AngleW - 1) : '0;
    end else begin
      x_q[0] <= x_in;
      z_q[0] <= '0;
    end
    y_q[0]   <= y_turned;
    tag_q[0] <= in_tag_i;
  end

  // Micro-rotations
  // A negative Y turns the vector the other way: X -= Y >>> i, Y += X >>> i
  // and Z -= A_i.
  cord_t y_next[Iterations];

  for (genvar i = 0; i < Iterations; i++) begin : gen_iteration
    cord_t  x_mask;
    cord_t  y_mask;
    angle_t z_mask;
    cord_t  x_plus;
    cord_t  x_minus;
    cord_t  y_plus;
    cord_t  y_minus;
    angle_t z_plus;
    angle_t z_minus;

    assign x_mask = cord_mask(dir_rep_q[i], XFirst);
    assign y_mask = cord_mask(dir_rep_q[i], YFirst);
    assign z_mask = angle_mask(dir_rep_q[i]);
    assign x_plus = x_q[i] + (y_q[i] >>> i);
    assign x_minus = x_q[i] - (y_q[i] >>> i);
    assign y_plus = y_q[i] + (x_q[i] >>> i);
    assign y_minus = y_q[i] - (x_q[i] >>> i);
    assign z_plus = z_q[i] + AtanTable[i];
    assign z_minus = z_q[i] - AtanTable[i];
    assign y_next[i] = (y_plus & y_mask) | (y_minus & ~y_mask);

    always_ff @(posedge clk_i) begin
      x_q[i+1]   <= (x_minus & x_mask) | (x_plus & ~x_mask);
      y_q[i+1]   <= y_next[i];
      z_q[i+1]   <= (z_minus & z_mask) | (z_plus & ~z_mask);
      tag_q[i+1] <= tag_q[i];
    end
  end

  // Copies of the sign of each new Y
  for (genvar i = 0; i < Iterations; i++) begin : gen_dir_stage
    logic negative;

    if (i == 0) begin : gen_turn
      assign negative = y_turned[CordW-1];
    end else begin : gen_rotate
      assign negative = y_next[i-1][CordW-1];
    end

    for (genvar rep = 0; rep < NumReps; rep++) begin : gen_dir_rep
      (* keep *)
      always_ff @(posedge clk_i) begin
        dir_rep_q[i][rep] <= negative;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // Scale back and round the angle
  logic [OutAngleW-1:0] angle_rounded;

  assign angle_rounded = z_q[Stages-1][AngleW-1-:OutAngleW] + OutAngleW'(z_q[Stages-1][RoundShift-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= valid_q[Stages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    out_mag_o   <= MagW'(x_q[Stages-1] >>> Guard);
    out_angle_o <= angle_rounded;
    out_tag_o   <= tag_q[Stages-1];
  end

  for (genvar i = 0; i < Iterations; i++) begin : gen_dir_check
    `SX_ASSERT(DirectionReplicas, valid_q[i] |-> dir_rep_q[i] == {NumReps{y_q[i][CordW-1]}})
  end

  `SX_ASSERT_KNOWN(ValidKnown, out_valid_o)
  `SX_ASSERT(MagnitudeNonNegative, valid_q[Stages-1] |-> x_q[Stages-1] >= 0)
  `SX_ASSERT(InputKnown, in_valid_i |-> !$isunknown({in_x_i, in_y_i, in_quad4_i}))

endmodule
