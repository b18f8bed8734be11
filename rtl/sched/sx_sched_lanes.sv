// Command lanes of the scheduler. Host, loop and search commands wait in one
// register per source and are granted round robin to the executor, except
// that a command never passes an older one to the same channel.

`include "sx_assert.svh"

module sx_sched_lanes
  import sx_pkg::*;
  import sx_sched_pkg::*;
#(
    localparam int unsigned LaneW = $clog2(NumSources)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumSources-1:0] cmd_valid_i,
    output logic [NumSources-1:0] cmd_ready_o,
    input  cmd_t [NumSources-1:0] cmd_i,
    // the executor takes the granted command while take_i is high
    output logic                  any_o,
    input  logic                  take_i,
    output logic [     LaneW-1:0] grant_lane_o,
    output cmd_t                  grant_cmd_o
);

  localparam logic [LaneW-1:0] LastLane = LaneW'(NumSources - 1);

  logic [NumSources-1:0] lane_valid_q;
  logic [NumSources-1:0] lane_valid_d;
  logic [NumSources-1:0] lane_ready_q;
  cmd_t [NumSources-1:0] lane_cmd_q;
  logic [NumSources-1:0][NumSources-1:0] older_q;
  logic [NumSources-1:0][NumSources-1:0] older_d;
  logic [NumSources-1:0] accept;
  logic [NumSources-1:0] held;
  logic [NumSources-1:0] blocked;
  logic [NumSources-1:0] eligible;
  logic [NumSources-1:0] grant;
  logic [LaneW-1:0] grant_lane;
  logic [LaneW-1:0] rr_q;

  // Intake and age
  // A lane that takes a command becomes younger than every lane still holding
  // one. Lanes filled in the same cycle are ordered host, loop, search.
  assign accept = cmd_valid_i & lane_ready_q;
  assign held   = lane_valid_q & ~grant;

  always_comb begin
    lane_valid_d = held | accept;
    older_d      = older_q;
    for (int i = 0; i < NumSources; i++) begin
      for (int j = 0; j < NumSources; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (accept[i] && accept[j]) begin
          older_d[i][j] = i < j;
        end else if (accept[i]) begin
          older_d[i][j] = 1'b0;
        end else if (accept[j]) begin
          older_d[i][j] = held[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_ready_q <= '0;
      lane_cmd_q   <= '0;
      older_q      <= '0;
    end else begin
      lane_valid_q <= lane_valid_d;
      lane_ready_q <= ~lane_valid_d;
      older_q      <= older_d;
      for (int i = 0; i < NumSources; i++) begin
        if (accept[i]) begin
          lane_cmd_q[i] <= cmd_i[i];
        end
      end
    end
  end

  // Arbitration
  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < NumSources; j++) begin
        if (j != i && lane_valid_q[j] && older_q[j][i] &&
            lane_cmd_q[j].chan == lane_cmd_q[i].chan) begin
          blocked[i] = 1'b1;
        end
      end
    end
  end

  assign eligible = lane_valid_q & ~blocked;

  always_comb begin
    logic [LaneW-1:0] lane;
    logic found;
    grant      = '0;
    grant_lane = '0;
    found      = 1'b0;
    lane       = rr_q;
    for (int k = 0; k < NumSources; k++) begin
      lane = lane == LastLane ? '0 : lane + 1'b1;
      if (!found && eligible[lane]) begin
        found      = 1'b1;
        grant_lane = lane;
      end
    end
    if (take_i) begin
      grant[grant_lane] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= LastLane;
    end else if (take_i) begin
      rr_q <= grant_lane;
    end
  end

  assign cmd_ready_o  = lane_ready_q;
  assign any_o        = eligible != '0;
  assign grant_lane_o = grant_lane;
  assign grant_cmd_o  = lane_cmd_q[grant_lane];

  for (genvar s = 0; s < NumSources; s++) begin : gen_lane_checks
    `SX_ASSERT(CmdHeld, cmd_valid_i[s] && !cmd_ready_o[s] |=> cmd_valid_i[s] && $stable(cmd_i[s]))
    `SX_ASSERT(CmdSource, cmd_valid_i[s] |-> cmd_i[s].src == cmd_src_e'(s))
  end

`ifdef SX_ASSERTIONS_ON
  // Service bound and arrival order
  // Two older commands can be ahead of a held one and round robin lets every
  // other lane pass it once, so four takes bound the wait.
  localparam int unsigned MaxTakes = 4;

  logic [NumSources-1:0][2:0] take_wait_q;
  logic [31:0] arrival_q;
  logic [NumSources-1:0][31:0] arrival;
  logic [NumSources-1:0][31:0] stamp_q;

  always_comb begin
    logic [31:0] next;
    next = arrival_q;
    for (int s = 0; s < NumSources; s++) begin
      arrival[s] = next;
      next = next + 32'(accept[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_wait_q <= '0;
      arrival_q   <= '0;
      stamp_q     <= '0;
    end else begin
      arrival_q <= arrival[NumSources-1] + 32'(accept[NumSources-1]);
      for (int s = 0; s < NumSources; s++) begin
        if (!lane_valid_q[s] || grant[s]) begin
          take_wait_q[s] <= '0;
        end else if (take_i) begin
          take_wait_q[s] <= take_wait_q[s] + 1'b1;
        end
        if (accept[s]) begin
          stamp_q[s] <= arrival[s];
        end
      end
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : gen_service_checks
    `SX_ASSERT(LaneServedInTime, take_wait_q[s] < 3'(MaxTakes))
    for (genvar t = 0; t < NumSources; t++) begin : gen_order
      if (t != s) begin : gen_pair
        `SX_ASSERT(NoPassingSameChannel,
                   grant[s] && lane_valid_q[t] && lane_cmd_q[t].chan == lane_cmd_q[s].chan |->
                   stamp_q[s] < stamp_q[t])
      end
    end
  end
`endif

  `SX_ASSERT(HeldCommandEligible, lane_valid_q != '0 |-> any_o)
  `SX_ASSERT(OneGrant, $onehot0(grant))
  `SX_ASSERT(TakeOnlyEligible, take_i |-> any_o && eligible[grant_lane])
  `SX_ASSERT_KNOWN(ReadyKnown, cmd_ready_o)

endmodule
