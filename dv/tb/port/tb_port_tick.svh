// Measurement tick: registers, the scheduler's batch handshake and tick latch
// store, and the type-1 records, all predicted from the interface page

localparam logic [19:0] OffTickStartLo = 20'h0C0;
localparam logic [19:0] OffTickStartHi = 20'h0C4;
localparam logic [19:0] OffTickPeriod = 20'h0C8;
localparam logic [19:0] OffTickCtrl = 20'h0CC;
localparam int unsigned CauseTick = 9;
localparam logic [31:0] TickPeriodMin = 32'd40920;

// Tick registers as software expects them
bit tick_enable[2] = '{1'b0, 1'b0};
logic [39:0] tick_start[2] = '{40'd0, 40'd0};
logic [31:0] tick_period[2] = '{32'd0, 32'd0};

// Scheduler model. Batches wait in a queue and are raised one per client, and
// the valid drops in the cycle after done, as a registered valid would. The
// store reads of the two clients may interleave, each in ascending order.
typedef struct {
  tick_batch_t  batch;
  logic [127:0] mask;
} tick_job_t;

tick_entry_t tick_store[128];
tick_job_t tick_jobs[2][$];
logic [127:0] tick_unread[2] = '{128'd0, 128'd0};
int tick_last_read[2] = '{-1, -1};
int tick_last_owner = -1;
logic [511:0] expected_tick[2][$];
int unsigned tick_batches_done[2] = '{0, 0};
int unsigned tick_raised_at[2] = '{0, 0};
int unsigned tick_longest[2] = '{0, 0};
int unsigned tick_longest_records[2] = '{0, 0};
bit tick_cause_owed[2] = '{1'b0, 1'b0};

function automatic tick_entry_t random_tick_entry();
  tick_entry_t entry;
  entry.gen = 4'($urandom);
  entry.invalid = $urandom_range(0, 4) == 0;
  entry.code_chip = 14'($urandom);
  entry.code_frac = $urandom;
  entry.sec_index = 12'($urandom);
  entry.epoch = $urandom;
  entry.carr_phase = $urandom;
  entry.carr_freq = {16'($urandom), 32'($urandom)};
  return entry;
endfunction

// Type-1 record from the record table
function automatic logic [511:0] tick_record(int c, int unsigned chan, tick_entry_t entry,
                                             tick_batch_t batch);
  logic [511:0] record = '0;
  record[3:0] = 4'd1;
  record[5] = entry.invalid;
  record[18:12] = 7'(chan - channel_base(c));
  record[22:19] = entry.gen;
  record[63:32] = batch.number;
  record[103:64] = batch.index;
  record[141:128] = entry.code_chip;
  record[191:160] = entry.code_frac;
  record[203:192] = entry.sec_index;
  record[255:224] = entry.epoch;
  record[287:256] = entry.carr_phase;
  record[335:288] = entry.carr_freq;
  return record;
endfunction

function automatic logic [127:0] owned_mask(int c);
  logic [127:0] mask = '0;
  for (int k = 0; k < owned_channels(c); k++) begin
    mask[channel_base(c)+k] = 1'b1;
  end
  return mask;
endfunction

function automatic logic [127:0] random_mask(int c, int unsigned percent);
  logic [127:0] mask = '0;
  for (int k = 0; k < owned_channels(c); k++) begin
    mask[channel_base(c)+k] = $urandom_range(0, 99) < percent;
  end
  return mask;
endfunction

task automatic tick_queue(int c, logic [127:0] mask);
  tick_job_t job;
  job.batch.index = {8'($urandom), 30'($urandom), 2'b00};
  job.batch.number = $urandom;
  job.mask = mask;
  tick_jobs[c].push_back(job);
endtask

always @(posedge clk) begin
  if (!rst_n || model_reset) begin
    tick_batch_valid <= '0;
    tick_last_owner = -1;
  end else begin
    if ((tick_batch_done & ~tick_batch_valid) != 0) begin
      fail("tick batch done without a batch");
    end

    // Store reads
    if (tick_rd_en) begin
      automatic int chan = int'(tick_rd_chan);
      automatic int owner = -1;
      for (int c = 0; c < 2; c++) begin
        if (tick_batch_valid[c] && tick_unread[c][chan]) begin
          owner = c;
        end
      end
      if (owner < 0) begin
        fail($sformatf("tick store read of channel %0d, in no batch or read twice", chan));
      end else if (chan <= tick_last_read[owner]) begin
        fail($sformatf("tick store read of channel %0d after %0d", chan, tick_last_read[owner]));
      end else begin
        pass("tick store read");
        if (tick_last_owner >= 0 && tick_last_owner != owner && tick_unread[1-owner] != 0) begin
          pass("tick reads interleaved");
        end
        tick_last_owner = owner;
        tick_unread[owner][chan] = 1'b0;
        tick_last_read[owner] = chan;
      end
    end
    tick_rd_data <= tick_rd_en ? tick_store[tick_rd_chan] : random_tick_entry();

    for (int c = 0; c < 2; c++) begin
      if (tick_batch_valid[c] && tick_batch_done[c]) begin
        automatic int unsigned took = cycle - tick_raised_at[c];
        tick_batch_valid[c] <= 1'b0;
        if (tick_unread[c] != 0) begin
          fail($sformatf("client %0d: tick batch done with channels unread", c));
        end else begin
          pass("tick done");
        end
        tick_batches_done[c]++;
        tick_cause_owed[c] = 1'b1;
        if (took > tick_longest[c]) begin
          tick_longest[c] = took;
          tick_longest_records[c] = $countones(tick_batch_mask[c]);
        end
      end else if (!tick_batch_valid[c] && tick_jobs[c].size() != 0) begin
        automatic tick_job_t job = tick_jobs[c].pop_front();
        for (int k = 0; k < 128; k++) begin
          if (job.mask[k]) begin
            tick_store[k] = random_tick_entry();
            expected_tick[c].push_back(tick_record(c, k, tick_store[k], job.batch));
          end
        end
        tick_batch[c] <= job.batch;
        tick_batch_mask[c] <= job.mask;
        tick_batch_valid[c] <= 1'b1;
        tick_unread[c] = job.mask;
        tick_last_read[c] = -1;
        tick_raised_at[c] = cycle;
      end
    end
  end
end

// A tick record is checked against the next one expected of its client
task automatic check_tick_record(int c, logic [511:0] record);
  logic [511:0] bare = record;
  bare[4] = 1'b0;
  if (expected_tick[c].size() == 0) begin
    fail($sformatf("client %0d: tick record not expected: %h", c, record));
    return;
  end
  if (bare !== expected_tick[c][0]) begin
    fail($sformatf("client %0d: tick record\n  got  %h\n  want %h", c, bare, expected_tick[c][0]));
  end else begin
    pass("tick record");
  end
  void'(expected_tick[c].pop_front());
  records_read[c]++;
  expect_equal("tick record gap flag", 64'(record[4]), 64'(gap_owed[c]));
  gap_owed[c] = 1'b0;
endtask

// Registers: one access, predicted from the register rules
task automatic tick_access(int c, logic [19:0] addr, logic [31:0] data, string what);
  bit error;
  case (addr)
    OffTickStartLo: error = tick_enable[c] || data[1:0] != 2'b00;
    OffTickStartHi: error = tick_enable[c];
    OffTickPeriod: error = tick_enable[c] || data[1:0] != 2'b00 || data < TickPeriodMin;
    default: error = data[0] && tick_period[c] < TickPeriodMin;
  endcase
  write_reg(c, addr, data, error ? SlvErr : Okay, what);
  if (!error) begin
    case (addr)
      OffTickStartLo: tick_start[c][31:0] = data;
      OffTickStartHi: tick_start[c][39:32] = data[7:0];
      OffTickPeriod: tick_period[c] = data;
      default: tick_enable[c] = data[0];
    endcase
  end
endtask

task automatic check_tick_registers(int c, string what);
  check_reg(c, OffTickStartLo, tick_start[c][31:0], {what, " TICK_START_LO"});
  check_reg(c, OffTickStartHi, 32'(tick_start[c][39:32]), {what, " TICK_START_HI"});
  check_reg(c, OffTickPeriod, tick_period[c], {what, " TICK_PERIOD"});
  check_reg(c, OffTickCtrl, 32'(tick_enable[c]), {what, " TICK_CTRL"});
  expect_equal({what, " tick_cfg_o"}, 64'(tick_cfg[c].enable), 64'(tick_enable[c]));
  expect_equal({what, " tick_cfg_o start"}, 64'(tick_cfg[c].start), 64'(tick_start[c]));
  expect_equal({what, " tick_cfg_o period"}, 64'(tick_cfg[c].period), 64'(tick_period[c]));
endtask

function automatic logic [31:0] random_period();
  case ($urandom_range(
      0, 7
  ))
    0: return TickPeriodMin;
    1: return TickPeriodMin - 4;
    2: return TickPeriodMin + 2;
    3: return TickPeriodMin + 1;
    4: return 32'd0;
    5: return $urandom & 32'hFFFF_FFFC;
    default: return TickPeriodMin + 4 * $urandom_range(0, 100000);
  endcase
endfunction

task automatic tick_register_phase(int c);
  check_tick_registers(c, "tick register reset");

  // Directed cases
  tick_access(c, OffTickCtrl, 32'h1, "tick register: enable with no period");
  tick_access(c, OffTickStartLo, 32'h0000_1002, "tick register: unaligned start");
  tick_access(c, OffTickStartLo, 32'h8000_1004, "tick register: start");
  tick_access(c, OffTickStartHi, 32'hFFFF_FFA5, "tick register: start high");
  tick_access(c, OffTickPeriod, TickPeriodMin - 4, "tick register: period below 1 ms");
  tick_access(c, OffTickPeriod, TickPeriodMin + 2, "tick register: period not a multiple of 4");
  tick_access(c, OffTickPeriod, TickPeriodMin, "tick register: period of 1 ms");
  tick_access(c, OffTickCtrl, 32'hFFFF_FFFF, "tick register: enable");
  tick_access(c, OffTickStartLo, 32'h0000_2000, "tick register: start while enabled");
  tick_access(c, OffTickStartHi, 32'h0000_0001, "tick register: start high while enabled");
  tick_access(c, OffTickPeriod, TickPeriodMin + 4, "tick register: period while enabled");
  check_tick_registers(c, "tick register enabled");
  tick_access(c, OffTickCtrl, 32'h0, "tick register: disable");

  // Random sequence
  repeat (80) begin
    case ($urandom_range(
        0, 3
    ))
      0:
      tick_access(c, OffTickStartLo, $urandom & ($urandom_range(0, 2
                  ) == 0 ? 32'hFFFF_FFFF : 32'hFFFF_FFFC), "tick register: random");
      1: tick_access(c, OffTickStartHi, $urandom, "tick register: random");
      2: tick_access(c, OffTickPeriod, random_period(), "tick register: random");
      default:
      tick_access(c, OffTickCtrl, $urandom_range(0, 3) == 0 ? 32'h0 : $urandom,
                  "tick register: random");
    endcase
    if ($urandom_range(0, 9) == 0) begin
      check_tick_registers(c, "tick register random");
    end
  end
  check_tick_registers(c, "tick register random");
endtask

// One round of dumps at the visit pace, with a tracking record in some visit
// intervals, so every engine record has a known place among the dumps
task automatic produce_tick_round(int unsigned client1_every);
  for (int n = 0; n < 95 && !abort; n++) begin
    int unsigned spent = 1;
    dump = random_dump(client1_every != 0 && n % client1_every == 0 ? 1 : 0);
    dump.rec_raw = 1'b1;
    dump.trk.pilot = 1'b0;
    dump_valid = 1'b1;
    push_raw(dump);
    @(negedge clk);
    dump_valid = 1'b0;
    if (n % 4 == 1) begin
      record_t rec;
      int unsigned waited = 0;
      repeat (11) @(negedge clk);
      for (int k = 0; k < 16; k++) begin
        rec.data[32*k+:32] = $urandom;
      end
      rec.data[3:0] = 4'd2;
      rec.data[4] = 1'b0;
      rec.client = n % 8 == 1 ? 1'b1 : 1'b0;
      trk_rec = rec;
      trk_rec_valid = 1'b1;
      while (!trk_rec_ready) begin
        @(negedge clk);
        waited++;
      end
      expected_record[rec.client].push_back(rec.data);
      @(negedge clk);
      trk_rec_valid = 1'b0;
      expect_equal("tracking record beside ticks waited", 64'(waited), 64'(0));
      spent += 12 + waited;
    end
    repeat (36 - spent) @(negedge clk);
  end
endtask

// Batches of both clients at peak dump load with 500-cycle write responses:
// every tick record arrives, nothing is dropped, and the clients take turns
task automatic tick_traffic_phase();
  logic [31:0] drops_before[2];
  logic [31:0] status;
  int unsigned rounds = 0;
  for (int c = 0; c < 2; c++) begin
    // Records still expected from the last phase were dropped
    if (expected_record[c].size() != 0) begin
      skipped[c] += expected_record[c].size();
      gap_owed[c] = 1'b1;
      expected_record[c].delete();
    end
    if (trace) begin
      $display("%0d: tick ring %0d", cycle, c);
    end
    setup_ring(c, 10);
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    read_reg(c, OffRingDrops, drops_before[c]);
    drops_base[c] = drops_before[c];
    halts_seen[c] = 0;
    tick_cause_owed[c] = 1'b0;
  end
  event_gap_seen = 1'b0;
  event_restart_seen = 1'b0;
  tick_batches_done = '{0, 0};
  tick_longest = '{0, 0};
  tick_longest_records = '{0, 0};
  b_latency = '{500, 500};
  b_delay = 20;
  aw_percent = 90;
  w_percent = 90;
  consumer_pause = '{10, 10};
  error_burst = '{-1, -1};

  // Largest batches first, then random and empty ones, queued for both
  tick_queue(0, owned_mask(0));
  tick_queue(1, owned_mask(1));
  tick_queue(0, random_mask(0, 50));
  tick_queue(1, 128'd0);
  tick_queue(0, 128'd0);
  tick_queue(1, random_mask(1, 70));
  tick_queue(0, random_mask(0, 20));
  tick_queue(1, random_mask(1, 20));

  // Clearing the enable behind a raised batch cancels none of its records
  wait (tick_batch_valid[0]);
  if (trace) begin
    $display("%0d: tick batch raised", cycle);
  end
  @(negedge clk);
  tick_access(0, OffTickCtrl, 32'h0, "tick register: disable behind a batch");
  if (trace) begin
    $display("%0d: tick traffic starts", cycle);
  end

  fork
    consume(0);
    consume(1);
    begin
      while (!abort && rounds < 40 && (tick_jobs[0].size() != 0 || tick_jobs[1].size() != 0 ||
                                       tick_batch_valid != 0)) begin
        produce_tick_round(rounds % 2 == 0 ? 0 : 3);
        rounds++;
        if (trace) begin
          $display("%0d: tick round %0d, queued %0d and %0d, valid %b, waiting %0d and %0d", cycle,
                   rounds, tick_jobs[0].size(), tick_jobs[1].size(), tick_batch_valid,
                   expected_tick[0].size(), expected_tick[1].size());
        end
      end
      if (tick_jobs[0].size() != 0 || tick_jobs[1].size() != 0 || tick_batch_valid != 0) begin
        fail("tick batches still pending after 40 rounds of dumps");
      end
      drain_and_check(8000);
    end
  join
  for (int c = 0; c < 2; c++) begin
    $display("ticks: client %0d, %0d batches in %0d rounds, longest %0d cycles for %0d records", c,
             tick_batches_done[c], rounds, tick_longest[c], tick_longest_records[c]);
  end

  // Client 1 carries a third of the dumps at most, so its batches must not
  // wait for client 0's, which get only what client 0's dumps leave over
  if (tick_longest[1] > 200 * tick_longest_records[1] + 2000) begin
    fail($sformatf(
         "client 1 tick batch of %0d records took %0d cycles",
         tick_longest_records[1],
         tick_longest[1]
         ));
  end else begin
    pass("tick batch not held up by the other client");
  end

  for (int c = 0; c < 2; c++) begin
    logic [31:0] drops_after;
    read_reg(c, OffRingDrops, drops_after);
    expect_equal("tick no drop at peak load", 64'(drops_after), 64'(drops_before[c]));
    expect_equal("tick records all read", 64'(expected_tick[c].size()), 64'(0));
    read_reg(c, OffIrqStatus, status);
    expect_equal("tick cause", 64'(status[CauseTick]), 64'(tick_cause_owed[c]));

    // The cause drives the interrupt and clears by W1C
    write_reg(c, OffIrqEnable, 32'(1 << CauseTick), Okay, "IRQ_ENABLE tick");
    repeat (2) @(negedge clk);
    expect_equal("tick cause interrupt", 64'(irq[c]), 64'(1));
    write_reg(c, OffIrqStatus, 32'(1 << CauseTick), Okay, "IRQ_STATUS tick clear");
    repeat (2) @(negedge clk);
    expect_equal("tick cause interrupt cleared", 64'(irq[c]), 64'(0));
    read_reg(c, OffIrqStatus, status);
    expect_equal("tick cause cleared", 64'(status[CauseTick]), 64'(0));
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
  end
  b_latency = '{0, 0};

  // An empty batch alone completes, sets the cause and writes nothing
  tick_queue(1, 128'd0);
  wait (tick_batch_valid[1]);
  wait (!tick_batch_valid[1]);
  repeat (4) @(negedge clk);
  read_reg(1, OffIrqStatus, status);
  expect_equal("tick cause of an empty batch", 64'(status[CauseTick]), 64'(1));
  write_reg(1, OffIrqStatus, 32'(1 << CauseTick), Okay, "IRQ_STATUS tick clear");

  // Leave both clients enabled, so the core reset that follows must clear them
  for (int c = 0; c < 2; c++) begin
    tick_access(c, OffTickPeriod, TickPeriodMin + 4 * $urandom_range(0, 1000), "tick period");
    tick_access(c, OffTickCtrl, 32'h1, "tick enable");
  end
endtask

// Bench state after a core reset
task automatic clear_tick_state();
  for (int c = 0; c < 2; c++) begin
    tick_enable[c] = 1'b0;
    tick_start[c]  = '0;
    tick_period[c] = '0;
    tick_jobs[c].delete();
    expected_tick[c].delete();
    tick_unread[c] = '0;
    tick_last_read[c] = -1;
    tick_cause_owed[c] = 1'b0;
  end
endtask
