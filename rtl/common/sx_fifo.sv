// Synchronous first-word-fall-through FIFO in flops. Ready and valid come from
// flops, so both are low in reset and rise one cycle after it. A flush empties
// the FIFO at the end of the cycle, drops a write in the same cycle and lets a
// read in that cycle complete.

`include "sx_assert.svh"

module sx_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = Depth > 1 ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  `SX_ASSERT_STATIC(DepthAtLeastTwo, Depth >= 2)

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic ready_q;
  logic valid_q;
  logic push;
  logic pop;

  assign push = in_valid_i && ready_q;
  assign pop  = valid_q && out_ready_i;

  // Next state
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = wr_ptr_q == LastEntry ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = rd_ptr_q == LastEntry ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
      valid_q  <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
      ready_q  <= count_d != FullCount;
      valid_q  <= count_d != '0;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = valid_q;
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  // Invariants
  function automatic bit pointers_match(logic [PtrWidth-1:0] wr_ptr, logic [PtrWidth-1:0] rd_ptr,
                                        logic [CountWidth-1:0] count);
    logic [CountWidth-1:0] distance;
    distance = wr_ptr >= rd_ptr ? CountWidth'(wr_ptr - rd_ptr) :
        CountWidth'(wr_ptr) + FullCount - CountWidth'(rd_ptr);
    return distance == (count == FullCount ? '0 : count);
  endfunction

  // Range checks only where the widths leave spare codes
  if (((Depth + 1) & Depth) != 0) begin : gen_count_range
    `SX_ASSERT(CountInRange, count_q <= FullCount)
  end

  if ((Depth & (Depth - 1)) != 0) begin : gen_pointer_range
    `SX_ASSERT(PointersInRange, wr_ptr_q <= LastEntry && rd_ptr_q <= LastEntry)
  end

  `SX_ASSERT(CountMatchesPointers, pointers_match(wr_ptr_q, rd_ptr_q, count_q))
  `SX_ASSERT(NoPushWhenFull, push |-> count_q != FullCount)
  `SX_ASSERT(NoPopWhenEmpty, pop |-> count_q != '0)
  `SX_ASSERT(ValidMatchesCount, out_valid_o == (count_q != '0))
  `SX_ASSERT(ValidHeld, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o)
  `SX_ASSERT(DataHeld, out_valid_o && !out_ready_i && !flush_i |=> $stable(out_data_o))
  `SX_ASSERT_KNOWN(ReadyKnown, in_ready_o)
  `SX_ASSERT_KNOWN(ValidKnown, out_valid_o)

endmodule
