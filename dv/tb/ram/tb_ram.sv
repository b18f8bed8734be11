// Random reads and writes on RAM wrappers of every macro kind and tiling

module tb_ram;

  localparam int unsigned NumSingle = 6;
  localparam int unsigned SingleDepth[NumSingle] = '{1000, 2560, 2048, 300, 100, 32768};
  localparam int unsigned SingleWidth[NumSingle] = '{64, 256, 39, 100, 32, 32};
  localparam int unsigned NumDual = 4;
  localparam int unsigned DualDepth[NumDual] = '{512, 64, 200, 100};
  localparam int unsigned DualWidth[NumDual] = '{64, 100, 40, 32};
  localparam int unsigned RandomCycles = 30_000;
  localparam int unsigned MinReads = 3_000;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [NumSingle-1:0] single_done = '0;
  logic [NumDual-1:0] dual_done = '0;

  always #500 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 10 * RandomCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic [255:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // One-port wrappers
  for (genvar index = 0; index < NumSingle; index++) begin : gen_single
    localparam int unsigned Depth = SingleDepth[index];
    localparam int unsigned Width = SingleWidth[index];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic req = 1'b0;
    logic we = 1'b0;
    logic [AddrWidth-1:0] addr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    sx_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expected;
    bit expected_valid = 1'b0;
    int unsigned fill = 0;
    int unsigned steps = 0;
    int unsigned reads = 0;

    always @(posedge clk) begin
      // Output holds the last read
      if (expected_valid && rdata !== expected) begin
        fail($sformatf("1p %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected));
      end

      if (req && we) begin
        model[addr] = wdata;
      end else if (req) begin
        expected = model[addr];
        expected_valid = 1'b1;
        reads++;
      end

      // Fill every word first, then random traffic
      if (fill < Depth) begin
        req   <= 1'b1;
        we    <= 1'b1;
        addr  <= AddrWidth'(fill);
        wdata <= Width'(random_word());
        fill++;
      end else begin
        req   <= $urandom_range(99) < 80;
        we    <= $urandom_range(99) < 40;
        addr  <= AddrWidth'($urandom_range(Depth - 1));
        wdata <= Width'(random_word());
        steps++;
      end
      single_done[index] <= steps >= RandomCycles && reads >= MinReads;
    end
  end

  // One-read one-write wrappers
  for (genvar index = 0; index < NumDual; index++) begin : gen_dual
    localparam int unsigned Depth = DualDepth[index];
    localparam int unsigned Width = DualWidth[index];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic rd_en = 1'b0;
    logic [AddrWidth-1:0] rd_addr = '0;
    logic [Width-1:0] rd_data;
    logic wr_en = 1'b0;
    logic [AddrWidth-1:0] wr_addr = '0;
    logic [Width-1:0] wr_data = '0;

    sx_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i    (clk),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expected;
    bit expected_valid = 1'b0;
    int unsigned fill = 0;
    int unsigned steps = 0;
    int unsigned reads = 0;

    always @(posedge clk) begin
      logic [AddrWidth-1:0] next_rd_addr;
      logic [AddrWidth-1:0] next_wr_addr;
      logic next_rd_en;
      logic next_wr_en;

      if (expected_valid && rd_data !== expected) begin
        fail($sformatf("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rd_data, expected));
      end

      if (rd_en) begin
        expected = model[rd_addr];
        expected_valid = 1'b1;
        reads++;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end

      // Fill, then random traffic that never reads and writes one word together
      if (fill < Depth) begin
        next_rd_en   = 1'b0;
        next_rd_addr = '0;
        next_wr_en   = 1'b1;
        next_wr_addr = AddrWidth'(fill);
        fill++;
      end else begin
        next_rd_en   = $urandom_range(99) < 70;
        next_rd_addr = AddrWidth'($urandom_range(Depth - 1));
        next_wr_en   = $urandom_range(99) < 60;
        next_wr_addr = AddrWidth'($urandom_range(Depth - 1));
        if (next_rd_en && next_wr_addr == next_rd_addr) begin
          next_wr_en = 1'b0;
        end
        steps++;
      end
      rd_en <= next_rd_en;
      rd_addr <= next_rd_addr;
      wr_en <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= Width'(random_word());
      dual_done[index] <= steps >= RandomCycles && reads >= MinReads;
    end
  end

  initial begin
    wait (&single_done && &dual_done);
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
