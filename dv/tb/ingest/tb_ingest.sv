// Unit testbench of sx_ingest: random and directed front-end traffic against
// the time-base model, with rings, posts, events and tap checked.
//
// Inputs change at fe_clk_i falling edges and resets assert 1 ns after a
// rising edge, so the model knows at each falling edge what the next rising
// edge will take. The core clock can be held low to overflow the FIFO.

`include "ingest_model.svh"

module tb_ingest;
  import sx_pkg::*;

  localparam longint GapMax = (longint'(1) << GapCountW) - 1;

  longint fe_cycle_target = 400_000;
  longint fe_cycle_limit;
  bit long_gaps = 1'b1;
  int core_half = 873;
  int fe_half = 12219;

  // Clocks
  logic clk_i = 1'b0;
  logic fe_clk_i = 1'b0;
  bit core_hold = 1'b0;

  initial begin
    #($urandom_range(1, 2000));
    forever begin
      #(core_half);
      if (clk_i) begin
        clk_i = 1'b0;
      end else if (!core_hold) begin
        clk_i = 1'b1;
      end else begin
        wait (!core_hold);
      end
    end
  end

  initial begin
    #($urandom_range(1, 20000));
    forever #(fe_half) fe_clk_i = ~fe_clk_i;
  end

  // Device under test
  logic rst_ni = 1'b1;
  logic fe_rst_ni = 1'b1;
  logic fe_valid_i = 1'b0;
  logic [RawSampleW-1:0] fe_i_i = '0;
  logic [RawSampleW-1:0] fe_q_i = '0;
  logic fe_accept_o;
  logic raw_rd_en_i = 1'b0;
  logic [RawAddrW-1:0] raw_rd_addr_i = '0;
  logic [RawWordW-1:0] raw_rd_data_o;
  logic dec_rd_en_i = 1'b0;
  logic [DecAddrW-1:0] dec_rd_addr_i = '0;
  logic [DecWordW-1:0] dec_rd_data_o;
  logic [RingBlocks-1:0][BlockTagW-1:0] blk_tag_o;
  logic [RingBlocks-1:0] blk_void_o;
  block_t fill_block_o;
  sample_index_t count_o;
  logic post_valid_o;
  post_t post_o;
  logic evt_valid_o;
  ingest_event_t evt_o;
  logic snap_valid_o;
  snap_tap_t snap_o;
  logic snap_cut_o;

  sx_ingest u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fe_clk_i     (fe_clk_i),
      .fe_rst_ni    (fe_rst_ni),
      .fe_valid_i   (fe_valid_i),
      .fe_i_i       (fe_i_i),
      .fe_q_i       (fe_q_i),
      .fe_accept_o  (fe_accept_o),
      .raw_rd_en_i  (raw_rd_en_i),
      .raw_rd_addr_i(raw_rd_addr_i),
      .raw_rd_data_o(raw_rd_data_o),
      .dec_rd_en_i  (dec_rd_en_i),
      .dec_rd_addr_i(dec_rd_addr_i),
      .dec_rd_data_o(dec_rd_data_o),
      .blk_tag_o    (blk_tag_o),
      .blk_void_o   (blk_void_o),
      .fill_block_o (fill_block_o),
      .count_o      (count_o),
      .post_valid_o (post_valid_o),
      .post_o       (post_o),
      .evt_valid_o  (evt_valid_o),
      .evt_o        (evt_o),
      .snap_valid_o (snap_valid_o),
      .snap_o       (snap_o),
      .snap_cut_o   (snap_cut_o)
  );

  ingest_model model = new();

  // Core-side monitors
  longint ring_queue[$];

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (evt_valid_o) begin
        model.on_event(int'(evt_o.kind), longint'(evt_o.index), longint'(evt_o.count));
      end
      if (snap_cut_o) begin
        model.on_cut();
      end
      if (snap_valid_o) begin
        model.on_tap(snap_o.sample, longint'(snap_o.index));
      end
      if (post_valid_o) begin
        if (model.on_post(
                longint'(post_o.block), longint'(post_o.count), post_o.span, blk_tag_o, blk_void_o
            )) begin
          ring_queue.push_back(longint'(post_o.block));
        end
      end else begin
        model.no_post();
      end
    end
  end

  // Ring read-back, one word per cycle, data the cycle after the request
  bit ring_busy = 1'b0;
  longint ring_block;
  int ring_word;
  int ring_generation;
  bit read_pending = 1'b0;
  int read_word;
  longint read_block;

  always @(negedge clk_i) begin
    if (read_pending && model.generation == ring_generation) begin
      model.check_raw(read_block, read_word, raw_rd_data_o);
      if (read_word < LanesPerWord) begin
        model.check_dec(read_block, read_word, dec_rd_data_o);
      end
    end
    read_pending = 1'b0;
    raw_rd_en_i  = 1'b0;
    dec_rd_en_i  = 1'b0;

    if (!rst_ni) begin
      ring_queue.delete();
      ring_busy = 1'b0;
    end else begin
      if (!ring_busy && ring_queue.size() != 0) begin
        ring_block = ring_queue.pop_front();
        ring_word = 0;
        ring_busy = 1'b1;
        ring_generation = model.generation;
      end
      if (ring_busy) begin
        raw_rd_en_i   = 1'b1;
        raw_rd_addr_i = RawAddrW'((ring_block % 16) * 32 + longint'(ring_word));
        if (ring_word < LanesPerWord) begin
          dec_rd_en_i   = 1'b1;
          dec_rd_addr_i = DecAddrW'((ring_block % 16) * 8 + longint'(ring_word));
        end
        read_pending = 1'b1;
        read_word = ring_word;
        read_block = ring_block;
        ring_word++;
        if (ring_word == 32) begin
          ring_busy = 1'b0;
        end
      end
    end
  end

  // Front-end driver
  longint fe_cycles = 0;
  int maybe_left = 0;

  task automatic fe_step(bit valid);
    logic [7:0] sample;
    @(negedge fe_clk_i);
    sample = 8'($urandom);
    fe_valid_i = valid;
    fe_i_i = sample[3:0];
    fe_q_i = sample[7:4];
    model.fe_cycle(valid, sample, fe_accept_o, maybe_left != 0);
    if (maybe_left != 0 && !core_hold) begin
      maybe_left--;
    end
    fe_cycles++;
    if (fe_cycles > fe_cycle_limit) begin
      $fatal(1, "watchdog: %0d front-end cycles", fe_cycles);
    end
  endtask

  task automatic fe_run(bit valid, int cycles);
    for (int k = 0; k < cycles; k++) begin
      fe_step(valid);
    end
  endtask

  task automatic assert_after_edge();
    @(posedge fe_clk_i);
    #1000;
  endtask

  task automatic release_delay();
    #($urandom_range(1, 2 * fe_half - 1000));
  endtask

  // Scenarios
  task automatic quiet_check();
    fe_run(1'b0, 4);
    @(negedge clk_i);
    model.check_quiet(longint'(count_o), longint'(fill_block_o), blk_tag_o, blk_void_o);
  endtask

  // Valid samples until the counter sits at the given offset in its block
  task automatic align_to(longint offset, longint modulus);
    fe_step(1'b1);
    while (model.committed() % modulus != offset) begin
      fe_step(1'b1);
    end
  endtask

  task automatic overflow(int hold_cycles);
    fe_run(1'b1, 4);
    core_hold  = 1'b1;
    maybe_left = 1;
    fe_run(1'b1, hold_cycles);
    core_hold  = 1'b0;
    maybe_left = 12;
    fe_run(1'b1, 12);
  endtask

  task automatic fe_reset_pulse(int low_cycles, bit quiet);
    if (quiet) begin
      fe_run(1'b0, 4);
    end
    assert_after_edge();
    fe_rst_ni = 1'b0;
    model.fe_reset(quiet);
    fe_run(1'b1, low_cycles);
    release_delay();
    fe_rst_ni = 1'b1;
    fe_run(1'b1, 20);
  endtask

  task automatic core_reset_pulse(int low_cycles);
    assert_after_edge();
    rst_ni = 1'b0;
    model.core_reset();
    fe_run(1'b1, low_cycles);
    release_delay();
    rst_ni = 1'b1;
    fe_run(1'b1, 20);
  endtask

  task automatic both_reset_pulse(int low_cycles, bit core_first);
    assert_after_edge();
    rst_ni = 1'b0;
    fe_rst_ni = 1'b0;
    model.core_reset();
    fe_run(1'b1, low_cycles);
    release_delay();
    if (core_first) begin
      rst_ni = 1'b1;
    end else begin
      fe_rst_ni = 1'b1;
    end
    fe_run(1'b1, 3);
    release_delay();
    rst_ni = 1'b1;
    fe_rst_ni = 1'b1;
    fe_run(1'b1, 20);
  endtask

  // Missing periods, with the core clock held through long ones to save time
  task automatic gap(longint length);
    if (length > 100) begin
      fe_run(1'b0, 4);
      core_hold = 1'b1;
      #((length - 7) * 2 * fe_half + fe_half);
      @(negedge fe_clk_i);
      model.fe_idle(length - 6);
      fe_cycles += length - 6;
      core_hold = 1'b0;
      fe_run(1'b0, 2);
    end else begin
      fe_run(1'b0, int'(length));
    end
  endtask

  task automatic random_traffic(longint cycles);
    longint stop = fe_cycles + cycles;
    int pick;
    while (fe_cycles < stop) begin
      pick = $urandom_range(0, 999);
      if (pick < 550) begin
        fe_run(1'b1, int'($urandom_range(1, 1500)));
      end else if (pick < 800) begin
        fe_run(1'b0, int'($urandom_range(1, 3)));
      end else if (pick < 920) begin
        fe_run(1'b0, int'($urandom_range(4, 400)));
      end else if (pick < 940) begin
        fe_run(1'b0, int'($urandom_range(400, 6000)));
      end else if (pick < 965) begin
        overflow($urandom_range(20, 150));
      end else if (pick < 985) begin
        quiet_check();
      end else if (pick < 994) begin
        fe_reset_pulse($urandom_range(1, 8), 1'($urandom_range(0, 1)));
      end else begin
        core_reset_pulse($urandom_range(1, 30));
      end
    end
  endtask

  task automatic directed();
    // Overflow in mid-block
    align_to(100, 256);
    overflow(120);
    fe_run(1'b1, 600);
    quiet_check();

    // Gaps that start on a block start, end on one, and end just before one
    align_to(0, 256);
    gap(300);
    fe_run(1'b1, 700);
    align_to(200, 256);
    gap(56);
    fe_run(1'b1, 700);
    align_to(200, 256);
    gap(55);
    fe_run(1'b1, 700);
    quiet_check();

    // Front-end restarts, on a block boundary and in mid-traffic
    align_to(0, 256);
    fe_reset_pulse(3, 1'b1);
    fe_run(1'b1, 900);
    quiet_check();
    fe_run(1'b1, 333);
    fe_reset_pulse(2, 1'b0);
    fe_run(1'b1, 900);
    quiet_check();

    // Core reset alone and both together
    fe_run(1'b1, 517);
    core_reset_pulse(10);
    fe_run(1'b1, 900);
    quiet_check();
    both_reset_pulse(5, 1'b1);
    fe_run(1'b1, 600);
    both_reset_pulse(5, 1'b0);
    fe_run(1'b1, 900);
    quiet_check();

    // A gap longer than the ring
    gap(5000);
    fe_run(1'b1, 1200);
    quiet_check();

    // Missing counts at and just past saturation
    if (long_gaps) begin
      fe_step(1'b1);
      gap(GapMax);
      fe_run(1'b1, 1200);
      quiet_check();
      fe_step(1'b1);
      gap(GapMax + 1);
      fe_run(1'b1, 1200);
      quiet_check();
    end
  endtask

  // Run
  string required[] = '{
      "ring_raw",
      "ring_dec",
      "post_order",
      "post_block",
      "post_span",
      "post_slot",
      "event_gap",
      "event_break",
      "event_restart",
      "event_overflow",
      "restart_index",
      "tap_value",
      "tap_cut",
      "tap_next",
      "counter",
      "slot",
      "posts_done",
      "first_after_core_reset",
      "first_after_fe_reset"
  };

  initial begin
    int missing_checks;
    void'($value$plusargs("fe_cycles=%d", fe_cycle_target));
    void'($value$plusargs("long_gaps=%d", long_gaps));
    fe_cycle_limit = fe_cycle_target + 3 * GapMax + 200_000;

    // Both resets from power-up, samples shown from the first cycle. The
    // resets fall at 1 ps so that flops with a random start see an edge.
    #1;
    rst_ni = 1'b0;
    fe_rst_ni = 1'b0;
    fe_run(1'b1, 3);
    release_delay();
    rst_ni = 1'b1;
    fe_run(1'b1, 2);
    release_delay();
    fe_rst_ni = 1'b1;
    fe_run(1'b1, 600);
    quiet_check();

    random_traffic(fe_cycle_target / 2);
    directed();
    random_traffic(fe_cycle_target / 2);

    fe_run(1'b1, 600);
    quiet_check();
    repeat (100) @(negedge clk_i);
    if (ring_busy || ring_queue.size() != 0) begin
      model.fail("ring read-back did not finish");
    end
    if (model.events_seen != model.cuts_seen) begin
      model.fail($sformatf("%0d events but %0d tap cuts", model.events_seen, model.cuts_seen));
    end

    missing_checks = 0;
    foreach (model.checks[kind]) begin
      $display("  %-24s %0d", kind, model.checks[kind]);
    end
    foreach (required[k]) begin
      if (!long_gaps && required[k] == "event_break") begin
        continue;
      end
      if (model.count(required[k]) == 0) begin
        $display("ERROR: check %s never ran", required[k]);
        missing_checks++;
      end
    end
    $display("%0d front-end cycles, %0d errors", fe_cycles, model.errors);
    if (model.errors == 0 && missing_checks == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
