// Random traffic, flushes and resets on sx_fifo at several depths

module tb_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned NumConfigs = 5;
  localparam int unsigned Depths[NumConfigs] = '{2, 3, 4, 5, 16};
  localparam int unsigned HalfPeriod = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned resets = 0;
  int unsigned max_cycles = 2_000_000;
  int unsigned target = 20_000;
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  logic [NumConfigs-1:0] config_done;
  bit done = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  task automatic fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Traffic phases
  always @(posedge clk) begin
    int unsigned phase_choice;
    phase_choice = $urandom_range(3);
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      case (phase_choice)
        0: begin
          push_percent <= 90;
          pop_percent  <= 20;
        end
        1: begin
          push_percent <= 20;
          pop_percent  <= 90;
        end
        2: begin
          push_percent <= 50;
          pop_percent  <= 50;
        end
        default: begin
          push_percent <= 100;
          pop_percent  <= 100;
        end
      endcase
    end
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Resets in mid-traffic, asserted and released between clock edges
  initial begin
    #1;
    rst_n = 1'b0;
    #(3 * HalfPeriod + 1234);
    rst_n = 1'b1;
    while (!done) begin
      repeat ($urandom_range(3000, 1000)) @(posedge clk);
      #($urandom_range(2 * HalfPeriod - 2, 1));
      rst_n = 1'b0;
      resets++;
      repeat ($urandom_range(5, 1)) @(posedge clk);
      #($urandom_range(2 * HalfPeriod - 2, 1));
      rst_n = 1'b1;
    end
  end

  for (genvar index = 0; index < NumConfigs; index++) begin : gen_config
    localparam int unsigned Depth = Depths[index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic flush = 1'b0;
    logic in_valid = 1'b0;
    logic in_ready;
    logic [Width-1:0] in_data = '0;
    logic out_valid;
    logic out_ready = 1'b0;
    logic [Width-1:0] out_data;
    logic [CountWidth-1:0] count;

    sx_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    // Ordering checker of the proof, here on every 2^CheckW-th push
    localparam int unsigned CheckW = CountWidth + 1;
    logic [CheckW-1:0] watch = CheckW'($urandom);

    sx_fifo_order_check #(
        .Width (Width),
        .Depth (Depth),
        .CountW(CheckW)
    ) u_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .watch_i    (watch),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_i (in_ready),
        .in_data_i  (in_data),
        .out_valid_i(out_valid),
        .out_ready_i(out_ready),
        .out_data_i (out_data),
        .count_i    (count)
    );

    logic [Width-1:0] model[$];
    int unsigned edges_out_of_reset = 0;
    int unsigned pushes = 0;
    int unsigned pops = 0;
    int unsigned flushes = 0;
    int unsigned full_cycles = 0;
    int unsigned first_cycle_probes = 0;
    logic [Width-1:0] next_data = '0;

    always @(posedge clk) begin
      logic expect_ready;

      if (!rst_n) begin
        // Reset state and no transfers
        model.delete();
        edges_out_of_reset = 0;
        if (in_ready || out_valid || count != 0) begin
          fail($sformatf(
               "depth %0d: in reset with ready %0b, valid %0b, count %0d",
               Depth,
               in_ready,
               out_valid,
               count
               ));
        end
        in_valid <= 1'b1;
        in_data <= next_data;
        out_ready <= 1'b1;
        flush <= 1'b0;
      end else begin
        // Outputs against the model
        expect_ready = edges_out_of_reset > 0 && model.size() < Depth;
        if (edges_out_of_reset == 0 && in_valid) begin
          first_cycle_probes++;
        end
        if (in_ready !== expect_ready) begin
          fail($sformatf("depth %0d: in_ready %0b, expected %0b", Depth, in_ready, expect_ready));
        end
        if (out_valid !== (model.size() != 0)) begin
          fail($sformatf("depth %0d: valid %0b, %0d entries", Depth, out_valid, model.size()));
        end
        if (count != CountWidth'(model.size())) begin
          fail($sformatf("depth %0d: count %0d, expected %0d", Depth, count, model.size()));
        end
        if (model.size() == Depth) begin
          full_cycles++;
        end

        // Transfers at this edge
        if (out_valid && out_ready && model.size() != 0) begin
          if (out_data !== model[0]) begin
            fail($sformatf("depth %0d: read %h, expected %h", Depth, out_data, model[0]));
          end
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready && !flush) begin
          model.push_back(in_data);
          pushes++;
          next_data = next_data + 1'b1;
        end
        if (flush) begin
          model.delete();
          flushes++;
        end
        edges_out_of_reset++;

        // Next stimulus, holding the offered word until it is taken
        if (!in_valid || in_ready || flush) begin
          in_valid <= $urandom_range(99) < push_percent;
          in_data  <= next_data;
        end
        out_ready <= $urandom_range(99) < pop_percent;
        flush <= $urandom_range(299) == 0;
      end

      config_done[index] <= pops >= target && full_cycles > 0 && flushes >= 5 &&
          first_cycle_probes >= 3;
    end

    final begin
      $display("depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d flushes, %0d probes", Depth,
               pushes, pops, full_cycles, flushes, first_cycle_probes);
    end
  end

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("target=%d", target));
    config_done = '0;
    wait (&config_done && resets >= 3);
    done = 1'b1;
    $display("%0d cycles, %0d resets, %0d errors", cycle, resets, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
