// Proof harness for sx_sched_lanes: service bound, eligibility and arrival order

module sx_sched_lanes_formal
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumSources-1:0] cmd_valid_i,
    input cmd_t [NumSources-1:0] cmd_i,
    input logic                  take_i
);

  localparam int unsigned LaneW = $clog2(NumSources);
  // Two older commands can be ahead of a held one, and round robin lets each
  // eligible lane pass it at most once, so four takes are the most a held
  // command waits before its own grant.
  localparam int unsigned MaxTakes = 4;
  localparam int unsigned WaitW = 3;

  logic [NumSources-1:0] cmd_ready;
  logic any;
  logic [LaneW-1:0] grant_lane;
  cmd_t grant_cmd;
  logic reset_seen_q = 1'b0;
  logic [NumSources-1:0] valid_q;
  logic [NumSources-1:0] ready_q;
  cmd_t [NumSources-1:0] cmd_q;

  // One reset in the first cycle, then none
  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
    valid_q <= cmd_valid_i;
    ready_q <= cmd_ready;
    cmd_q <= cmd_i;
  end

  // Sources hold a command until it is taken, and the executor only takes
  // when a command is eligible
  always_comb begin
    assume (rst_ni == reset_seen_q);
    assume (!take_i || any);
    for (int s = 0; s < NumSources; s++) begin
      if (cmd_valid_i[s]) begin
        assume (cmd_i[s].src == cmd_src_e'(s));
      end
      if (reset_seen_q && rst_ni && valid_q[s] && !ready_q[s]) begin
        assume (cmd_valid_i[s] && cmd_i[s] == cmd_q[s]);
      end
    end
  end

  sx_sched_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (cmd_valid_i),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd_i),
      .any_o       (any),
      .take_i      (take_i),
      .grant_lane_o(grant_lane),
      .grant_cmd_o (grant_cmd)
  );

  // Takes that pass over a held command, and over a command waiting at a
  // full lane's input
  logic [NumSources-1:0][WaitW-1:0] held_wait_q;
  logic [NumSources-1:0][WaitW-1:0] input_wait_q;
  logic [NumSources-1:0] granted;
  logic [NumSources-1:0] holding_q;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      granted[s] = take_i && grant_lane == LaneW'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_wait_q  <= '0;
      input_wait_q <= '0;
      holding_q    <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (cmd_valid_i[s] && cmd_ready[s]) begin
          holding_q[s] <= 1'b1;
        end else if (granted[s]) begin
          holding_q[s] <= 1'b0;
        end
        if (!holding_q[s] || granted[s]) begin
          held_wait_q[s] <= '0;
        end else if (take_i) begin
          held_wait_q[s] <= held_wait_q[s] + 1'b1;
        end
        if (!cmd_valid_i[s] || !holding_q[s] || granted[s]) begin
          input_wait_q[s] <= '0;
        end else if (take_i) begin
          input_wait_q[s] <= input_wait_q[s] + 1'b1;
        end
      end
    end
  end

  // Arrival order of held commands
  // A command is older than every command accepted after it, and commands
  // accepted in one cycle are ordered host, loop, search.
  logic [NumSources-1:0][NumSources-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else begin
      for (int t = 0; t < NumSources; t++) begin
        for (int s = 0; s < NumSources; s++) begin
          if (cmd_valid_i[s] && cmd_ready[s]) begin
            before_q[t][s] <= (holding_q[t] && !granted[t]) ||
                (t < s && cmd_valid_i[t] && cmd_ready[t]);
          end else if (cmd_valid_i[t] && cmd_ready[t]) begin
            before_q[t][s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && reset_seen_q) begin
      for (int s = 0; s < NumSources; s++) begin
        for (int t = 0; t < NumSources; t++) begin
          assert (!(granted[s] && t != s && holding_q[t] && before_q[t][s] &&
                    u_lanes.lane_cmd_q[t].chan == u_lanes.lane_cmd_q[s].chan));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && reset_seen_q) begin
      assert (holding_q == '0 || any);
      for (int s = 0; s < NumSources; s++) begin
        assert (!holding_q[s] || !cmd_ready[s]);
        assert (!granted[s] || holding_q[s]);
        assert (held_wait_q[s] < WaitW'(MaxTakes));
        assert (input_wait_q[s] < WaitW'(MaxTakes));
        assert (!granted[s] || grant_cmd == u_lanes.lane_cmd_q[s]);
      end
    end
  end

endmodule
