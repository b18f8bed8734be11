// RAM wrapper with one read and one write port on one clock. Read data comes
// in the next cycle and holds until the next read, and arrays over 4,096 bits
// become tiles of ASAP7 fakeregfile macros in the macro build. Callers must not
// read and write one address in the same cycle, because the macro does not say
// what it returns then (the flop model returns the old data).

`include "sx_assert.svh"

module sx_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  localparam int unsigned MaxFlopBits = 4096;

`ifdef SX_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  localparam bit UseMacro = MacroBuild && (Depth * Width > MaxFlopBits);

  `SX_ASSERT_STATIC(DepthAtLeastTwo, Depth >= 2)

  // Macro catalogue, used by the macro build only
  function automatic int unsigned kind_depth(int unsigned kind);
    return kind == 0 ? 128 : 64;
  endfunction

  // Liberty areas in square microns, rounded
  function automatic int unsigned kind_area(int unsigned kind);
    return kind == 0 ? 275 : 229;
  endfunction

  function automatic int unsigned kind_tiles(int unsigned kind);
    return ((Depth + kind_depth(kind) - 1) / kind_depth(kind)) * ((Width + 63) / 64);
  endfunction

  // Smallest total area wins, and the earlier kind wins a tie
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < 2; kind++) begin
      if (kind_tiles(kind) * kind_area(kind) < kind_tiles(best) * kind_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : gen_macro
`ifdef SX_ASAP7_MACROS
    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = RowWidth + MacroAddrWidth;
    localparam int unsigned WideWidth = Columns * MacroWidth;
    localparam int unsigned SliceWidth = 16;
    localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;

    logic [WideAddrWidth-1:0] rd_addr_wide;
    logic [WideAddrWidth-1:0] wr_addr_wide;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [RowWidth-1:0] rd_row;
    logic [RowWidth-1:0] wr_row;
    logic [Rows-1:0] rd_row_enable;
    logic [Rows-1:0] wr_row_enable;
    logic [WideWidth-1:0] wr_data_wide;
    logic [Rows-1:0][WideWidth-1:0] rd_data_rows;
    logic [Slices-1:0] read_q;
    logic [Slices-1:0][RowWidth-1:0] read_row_q;
    logic [Width-1:0] hold_q;

    // Address split
    assign rd_addr_wide = WideAddrWidth'(rd_addr_i);
    assign wr_addr_wide = WideAddrWidth'(wr_addr_i);
    assign rd_macro_addr = rd_addr_wide[MacroAddrWidth-1:0];
    assign wr_macro_addr = wr_addr_wide[MacroAddrWidth-1:0];
    assign rd_row = rd_addr_wide[MacroAddrWidth+:RowWidth];
    assign wr_row = wr_addr_wide[MacroAddrWidth+:RowWidth];
    assign wr_data_wide = WideWidth'(wr_data_i);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      assign rd_row_enable[r] = rd_en_i && (rd_row == RowWidth'(r));
      assign wr_row_enable[r] = wr_en_i && (wr_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (Kind == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_row_enable[r]),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_rows[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_row_enable[r]),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_row_enable[r]),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_rows[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wr_row_enable[r]),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // Read select, one copy per output slice
    // Each slice of the output mux has its own copy of the select flops, which
    // keeps their fanout small before placement. The keep attribute stops
    // synthesis from merging the copies back into one.
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      localparam int unsigned Low = s * SliceWidth;
      localparam int unsigned Bits = Width - Low < SliceWidth ? Width - Low : SliceWidth;

      (* keep *)
      always_ff @(posedge clk_i) begin
        read_q[s] <= rd_en_i;
        if (rd_en_i) begin
          read_row_q[s] <= rd_row;
        end
      end

      assign rd_data_o[Low+:Bits] = read_q[s] ? rd_data_rows[read_row_q[s]][Low+:Bits] : hold_q[Low+:Bits];
    end

    // Read hold
    // The macro output is only promised in the cycle after a read, so the
    // output is copied every cycle and shown again until the next read. The
    // select flops have no reset because the output is undefined before the
    // first read anyway.
    always_ff @(posedge clk_i) begin
      hold_q <= rd_data_o;
    end
`endif
  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `SX_ASSERT_CLK(ReadAddrInRange, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, 1'b1)
  `SX_ASSERT_CLK(WriteAddrInRange, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, 1'b1)

endmodule
