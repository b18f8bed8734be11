// Random traffic and single-domain resets on sx_afifo between unrelated clocks

module tb_afifo;

  localparam int unsigned Width = 25;
  localparam int unsigned Depth = 16;

  int unsigned wr_half = 12218;
  int unsigned rd_half = 872;
  int unsigned target = 20_000;
  int unsigned max_cycles = 20_000_000;
  int unsigned errors = 0;
  bit draining = 1'b0;

  task automatic fail(string message);
    $display("ERROR: %0t: %s", $time, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Clocks
  // Clock edges fall on even picoseconds and reset edges on odd ones, so a
  // reset never lands on a clock edge and the model needs no tie rule.
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  initial begin
    void'($value$plusargs("wr_half=%d", wr_half));
    void'($value$plusargs("rd_half=%d", rd_half));
    void'($value$plusargs("target=%d", target));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wr_half = wr_half & ~1;
    rd_half = rd_half & ~1;
    $display("write half period %0d ps, read half period %0d ps", wr_half, rd_half);
  end

  initial begin
    #(2 * $urandom_range(1000));
    forever #(wr_half) wr_clk = ~wr_clk;
  end

  initial begin
    #(2 * $urandom_range(1000));
    forever #(rd_half) rd_clk = ~rd_clk;
  end

  // Resets
  // As in the ingest, each FIFO side is held while either domain is in reset.
  logic wr_rst_raw_n = 1'b1;
  logic rd_rst_raw_n = 1'b1;
  logic any_rst_raw_n;
  logic wr_rst_n;
  logic rd_rst_n;

  assign any_rst_raw_n = wr_rst_raw_n && rd_rst_raw_n;

  sx_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk),
      .rst_ni(any_rst_raw_n),
      .rst_no(wr_rst_n)
  );

  sx_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk),
      .rst_ni(any_rst_raw_n),
      .rst_no(rd_rst_n)
  );

  // Device under test
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [Width-1:0] wr_data = '0;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [Width-1:0] rd_data;

  sx_afifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  // Scoreboard
  logic [Width-1:0] expected[$];
  logic [Width-1:0] next_data = '0;
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_stalls = 0;
  int unsigned empty_cycles = 0;
  int unsigned wr_probes = 0;
  int unsigned rd_probes = 0;
  int unsigned wr_resets = 0;
  int unsigned rd_resets = 0;
  int unsigned flushed_words = 0;
  int unsigned wr_edges = 0;
  int unsigned rd_edges = 0;
  int unsigned wr_reset_edges = 0;
  int unsigned rd_reset_edges = 0;
  int unsigned cycles = 0;

  // A reset of either domain empties both sides at once
  always @(negedge any_rst_raw_n) begin
    flushed_words += expected.size();
    expected.delete();
  end

  // Write side
  always @(posedge wr_clk) begin
    cycles++;
    if (!wr_rst_n) begin
      // From the second edge, because a reset that starts low gives no edge
      if (wr_reset_edges > 0 && wr_ready) begin
        fail("wr_ready asserted in reset");
      end
      wr_reset_edges++;
      wr_edges = 0;
      wr_valid <= !draining;
      wr_data  <= next_data;
    end else begin
      wr_reset_edges = 0;
      if (wr_edges == 0 && wr_valid) begin
        wr_probes++;
      end
      wr_edges++;
      if (wr_valid && wr_ready) begin
        expected.push_back(wr_data);
        next_data = next_data + 1'b1;
        pushes++;
      end else if (wr_valid && wr_edges > 1) begin
        full_stalls++;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= !draining && $urandom_range(99) < push_percent;
        wr_data  <= next_data;
      end
    end
  end

  // Read side
  always @(posedge rd_clk) begin
    cycles++;
    if (cycles >= max_cycles) begin
      $fatal(1, "watchdog: no finish after %0d clock edges", cycles);
    end
    if (!rd_rst_n) begin
      if (rd_reset_edges > 0 && rd_valid) begin
        fail("rd_valid asserted in reset");
      end
      rd_reset_edges++;
      rd_edges = 0;
      rd_ready <= 1'b1;
    end else begin
      rd_reset_edges = 0;
      if (rd_edges == 0 && rd_ready) begin
        rd_probes++;
      end
      rd_edges++;
      if (!rd_valid) begin
        empty_cycles++;
      end
      if (rd_valid && rd_ready) begin
        if (expected.size() == 0) begin
          fail($sformatf("read %h with nothing outstanding", rd_data));
        end else begin
          if (rd_data !== expected[0]) begin
            fail($sformatf("read %h, expected %h", rd_data, expected[0]));
          end
          void'(expected.pop_front());
        end
        pops++;
      end
      rd_ready <= draining || $urandom_range(99) < pop_percent;
    end
  end

  // Traffic phases
  always @(posedge rd_clk) begin
    int unsigned phase_choice;
    phase_choice = $urandom_range(4);
    if ($urandom_range(1999) == 0) begin
      case (phase_choice)
        0: begin
          push_percent <= 95;
          pop_percent  <= 10;
        end
        1: begin
          push_percent <= 100;
          pop_percent  <= 0;
        end
        2: begin
          push_percent <= 10;
          pop_percent  <= 95;
        end
        3: begin
          push_percent <= 50;
          pop_percent  <= 50;
        end
        default: begin
          push_percent <= 100;
          pop_percent  <= 100;
        end
      endcase
    end
  end

  // Power-on reset, then resets of one domain alone with words in flight
  initial begin
    int unsigned start_pops;
    int unsigned wait_words;

    #1;
    wr_rst_raw_n = 1'b0;
    rd_rst_raw_n = 1'b0;
    repeat (4) @(posedge wr_clk);
    #1;
    wr_rst_raw_n = 1'b1;
    rd_rst_raw_n = 1'b1;

    while (pops < target || wr_resets < 3 || rd_resets < 3) begin
      start_pops = pops;
      wait_words = $urandom_range(1500, 300);
      while (pops - start_pops < wait_words || expected.size() == 0) begin
        @(posedge rd_clk);
      end
      if ($urandom_range(1) == 1) begin
        @(posedge wr_clk);
        #1;
        wr_rst_raw_n = 1'b0;
        wr_resets++;
        repeat ($urandom_range(30, 1)) @(posedge wr_clk);
        #($urandom_range(wr_half - 1) | 1);
        wr_rst_raw_n = 1'b1;
      end else begin
        @(posedge rd_clk);
        #1;
        rd_rst_raw_n = 1'b0;
        rd_resets++;
        repeat ($urandom_range(30, 1)) @(posedge rd_clk);
        #($urandom_range(rd_half - 1) | 1);
        rd_rst_raw_n = 1'b1;
      end
    end

    // Drain and check that nothing accepted was lost
    draining = 1'b1;
    repeat (200) @(posedge wr_clk);
    repeat (200) @(posedge rd_clk);
    if (expected.size() != 0 || rd_valid) begin
      fail($sformatf("%0d words never came out", expected.size()));
    end

    $display("%0d pushes, %0d pops, %0d flushed by reset", pushes, pops, flushed_words);
    $display("%0d write resets, %0d read resets, %0d full stalls, %0d empty cycles", wr_resets,
             rd_resets, full_stalls, empty_cycles);
    $display("first-cycle accesses: %0d writes, %0d reads", wr_probes, rd_probes);
    if (full_stalls == 0 || empty_cycles == 0 || flushed_words == 0 || wr_probes < 3 ||
        rd_probes < 3) begin
      fail("traffic did not reach full, empty, a flush and the first cycle after reset");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
