// One-port RAM wrapper. A read returns data in the next cycle, and rdata_o
// holds it until the next read. Arrays over 4,096 bits become tiles of ASAP7
// fakeram7 macros in the macro build, and everything else is flops.

`include "sx_assert.svh"

module sx_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned MaxTiles = 16;

`ifdef SX_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  localparam bit UseMacro = MacroBuild && (Depth * Width > MaxFlopBits);

  `SX_ASSERT_STATIC(DepthAtLeastTwo, Depth >= 2)

  // Macro catalogue, used by the macro build only
  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 2048;
      2: return 256;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 39;
      2: return 32;
      default: return 64;
    endcase
  endfunction

  // Liberty areas in square microns, rounded
  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 2752;
      1: return 3354;
      default: return 344;
    endcase
  endfunction

  function automatic int unsigned kind_tiles(int unsigned kind);
    return ((Depth + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((Width + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic bit kind_fits(int unsigned kind);
    return kind_tiles(kind) <= MaxTiles;
  endfunction

  // Kind choice
  // The smallest total area wins and the earlier kind wins a tie, but a kind
  // of at most MaxTiles tiles beats any with more. The enable, address and
  // write data load every tile, and 128 small tiles on one net missed the
  // core clock.
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < 4; kind++) begin
      if (kind_fits(kind) != kind_fits(best)) begin
        if (kind_fits(kind)) begin
          best = kind;
        end
      end else if (kind_tiles(kind) * kind_area(kind) < kind_tiles(best) * kind_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : gen_macro
`ifdef SX_ASAP7_MACROS
    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = kind_width(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = RowWidth + MacroAddrWidth;
    localparam int unsigned WideWidth = Columns * MacroWidth;
    localparam int unsigned SliceWidth = 16;
    localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;

    logic [WideAddrWidth-1:0] addr_wide;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [Rows-1:0] row_enable;
    logic [WideWidth-1:0] wdata_wide;
    logic [Rows-1:0][WideWidth-1:0] rdata_rows;
    logic [Slices-1:0] read_q;
    logic [Slices-1:0][RowWidth-1:0] read_row_q;
    logic [Width-1:0] hold_q;

    // Address split
    assign addr_wide = WideAddrWidth'(addr_i);
    assign macro_addr = addr_wide[MacroAddrWidth-1:0];
    assign row = addr_wide[MacroAddrWidth+:RowWidth];
    assign wdata_wide = WideWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      assign row_enable[r] = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (Kind == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 1) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 2) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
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
        read_q[s] <= req_i && !we_i;
        if (req_i && !we_i) begin
          read_row_q[s] <= row;
        end
      end

      assign rdata_o[Low+:Bits] = read_q[s] ? rdata_rows[read_row_q[s]][Low+:Bits] : hold_q[Low+:Bits];
    end

    // Read hold
    // The macro output is only promised in the cycle after a read, so the
    // output is copied every cycle and shown again until the next read. The
    // select flops have no reset because the output is undefined before the
    // first read anyway.
    always_ff @(posedge clk_i) begin
      hold_q <= rdata_o;
    end
`endif
  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `SX_ASSERT_CLK(AddrInRange, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
