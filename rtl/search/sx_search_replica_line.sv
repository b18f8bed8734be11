// Tapped replica delay line for the 64 correlators. Tap k carries the replica
// bit of k * step samples earlier, which is the replica of phase p + k * step.
// We keep the whole tap vector of each of the last step samples in a register
// file at address n mod step, so every advance reads the vector of sample
// n - step, shifts it by one tap and inserts the new bit.

`include "sx_assert.svh"

module sx_search_replica_line #(
    parameter int unsigned Taps = 64
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic [     7:0] step_i,
    input  logic            advance_i,
    input  logic            bit_i,
    output logic [Taps-1:0] taps_o
);

  localparam int unsigned Depth = 256;

  logic [7:0] step_q;
  logic [7:0] read_addr_q;
  logic [7:0] held_addr_q;
  logic [7:0] write_addr_q;
  logic [1:0] fill_q;
  logic bit_q;
  logic [Taps-1:0] taps_q;
  logic [Taps-2:0] taps_prev_q;
  logic [Taps-2:0] ram_rdata;
  logic [Taps-2:0] source;
  logic [7:0] read_next;
  logic ram_write;

  // Address sequence
  // Read n + 1 while writing n - 1, which keeps the two apart for a step of
  // three or more. Steps of one and two take the vector from flops instead.
  assign read_next = read_addr_q + 8'd1 == step_q ? 8'd0 : read_addr_q + 8'd1;
  assign ram_write = advance_i && fill_q == 2'd2 && step_q > 8'd2;

  always_comb begin
    unique case (step_q)
      8'd1: source = taps_q[Taps-2:0];
      8'd2: source = taps_prev_q;
      default: source = ram_rdata;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 8'd1;
      read_addr_q <= '0;
      held_addr_q <= '0;
      write_addr_q <= '0;
      fill_q <= '0;
      bit_q <= 1'b0;
      taps_q <= '0;
      taps_prev_q <= '0;
    end else if (start_i) begin
      step_q <= step_i;
      read_addr_q <= '0;
      fill_q <= '0;
    end else if (advance_i) begin
      read_addr_q  <= read_next;
      held_addr_q  <= read_addr_q;
      write_addr_q <= held_addr_q;
      if (fill_q != 2'd2) begin
        fill_q <= fill_q + 2'd1;
      end
      bit_q <= bit_i;
      taps_prev_q <= taps_q[Taps-2:0];
      taps_q <= {source, bit_q};
    end
  end

  sx_ram_1r1w #(
      .Depth(Depth),
      .Width(Taps - 1)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (advance_i && step_q > 8'd2),
      .rd_addr_i(read_addr_q),
      .rd_data_o(ram_rdata),
      .wr_en_i  (ram_write),
      .wr_addr_i(write_addr_q),
      .wr_data_i(taps_q[Taps-2:0])
  );

  assign taps_o = taps_q;

  `SX_ASSERT(StepNotZero, advance_i |-> step_q != 8'd0)
  `SX_ASSERT(ReadWriteApart, ram_write |-> write_addr_q != read_addr_q)

endmodule
