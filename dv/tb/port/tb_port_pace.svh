// Raw dumps at the engine's visit pace: two-record pilot dumps at N = 4 from
// both clients, with the spacing and the write-response latency of the
// interface page's record budget

localparam int unsigned VisitCycles = 34;
localparam int unsigned ShortVisitCycles = 10;
localparam int unsigned RunDumps = 95;
localparam int unsigned PaceLatency = 500;
localparam int unsigned BurstCycles = 8;
localparam int unsigned BacklogDumps = 8;
localparam int unsigned HaltLatency = 2000;
localparam int unsigned HaltDumps = 24;
localparam int unsigned HaltSpacing = 22;
localparam int unsigned ClassDumps = 4;
localparam int unsigned ClassTicks = 3;

function automatic dump_t pair_dump(int c);
  dump_t d = random_dump(c);
  d.rec_raw = 1'b1;
  d.trk.pilot = 1'b1;
  d.taps_n = 3'd4;
  for (int j = 0; j < 10; j++) begin
    d.corr[j].i = 24'($urandom);
    d.corr[j].q = 24'($urandom);
  end
  return d;
endfunction

// One cycle of engine and ingest output, then quiet until the next one. An
// event is made before a dump of the same cycle. A client below zero sends no
// dump.
task automatic pace_step(int c, bit with_event, int unsigned next);
  evt_valid  = 1'b0;
  dump_valid = 1'b0;
  if (with_event) begin
    evt = random_event();
    evt_valid = 1'b1;
    event_gap_seen |= evt.kind != EvtFeRestart;
    event_restart_seen |= evt.kind == EvtFeRestart;
    for (int k = 0; k < 2; k++) begin
      expected_record[k].push_back(event_record(evt));
    end
  end
  if (c >= 0) begin
    dump = pair_dump(c);
    dump_valid = 1'b1;
    push_raw(dump);
  end
  @(negedge clk);
  evt_valid  = 1'b0;
  dump_valid = 1'b0;
  repeat (next - 1) @(negedge clk);
endtask

// A round in which each client's part holds RunDumps dumps in a row. Client
// 0's last visit is followed by its own one-block short visit and then by
// client 1's, so three dumps fall within 20 cycles.
task automatic pace_round();
  for (int n = 0; n < RunDumps - 2; n++) begin
    pace_step(0, 1'b0, VisitCycles);
  end
  pace_step(0, 1'b0, ShortVisitCycles);
  pace_step(0, 1'b0, ShortVisitCycles);
  pace_step(1, 1'b0, VisitCycles);
  for (int n = 0; n < RunDumps - 1; n++) begin
    pace_step(1, 1'b0, VisitCycles);
  end
endtask

// Both clients dump at visit pace at once, half a visit apart, which asks
// for one burst every 8.5 cycles.
task automatic pace_both();
  for (int n = 0; n < RunDumps && !abort; n++) begin
    pace_step(0, 1'b0, VisitCycles / 2);
    pace_step(1, 1'b0, VisitCycles / 2);
  end
endtask

// Both FIFOs filled behind a stalled address channel, then released. Once
// the first bursts are under way every address follows the one before by
// exactly one burst of eight beats.
task automatic pace_backlog();
  int unsigned bursts;
  aw_percent = 0;
  for (int n = 0; n < BacklogDumps && !abort; n++) begin
    pace_step(0, 1'b0, VisitCycles / 2);
    pace_step(1, 1'b0, VisitCycles / 2);
  end
  repeat (200) @(negedge clk);
  aw_log.delete();
  aw_logging = 1'b1;
  aw_percent = 100;
  repeat (4 * BacklogDumps * BurstCycles + 100) @(negedge clk);
  aw_logging = 1'b0;
  bursts = 4 * BacklogDumps;
  expect_equal("backlog: bursts after the release", 64'(aw_log.size()), 64'(bursts));
  for (int k = 1; k < aw_log.size(); k++) begin
    automatic int unsigned spacing = aw_log[k] - aw_log[k-1];
    if (spacing > BurstCycles || (k >= 3 && spacing != BurstCycles)) begin
      fail($sformatf("backlog: address %0d came %0d cycles after the one before", k, spacing));
    end else begin
      pass("backlog: addresses every eight cycles");
    end
  end
  $display("backlog: %0d bursts in %0d cycles", aw_log.size(),
           aw_log.size() == 0 ? 0 : aw_log[$] - aw_log[0]);
endtask

// The same short-visit pairs with events in between. In the first pattern an
// event comes with client 0's dump and another one between that dump and the
// short visit 10 cycles later. In the second an event comes with client 1's
// short visit, after both of client 0's dumps.
task automatic pace_events();
  for (int n = 0; n < 4; n++) begin
    pace_step(0, 1'b1, 5);
    pace_step(-1, 1'b1, 5);
    pace_step(0, 1'b0, ShortVisitCycles);
    pace_step(1, 1'b0, VisitCycles);
    pace_step(1, 1'b0, VisitCycles);
    pace_step(0, 1'b0, VisitCycles);
    repeat (1500) @(negedge clk);
    pace_step(0, 1'b0, ShortVisitCycles);
    pace_step(0, 1'b0, ShortVisitCycles);
    pace_step(1, 1'b1, VisitCycles);
    pace_step(1, 1'b0, VisitCycles);
    repeat (1500) @(negedge clk);
  end
endtask

// Three dumps of one client in three cycles are faster than any engine, so
// the third finds the queue holding two and is dropped, counted twice.
task automatic pace_overflow();
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  read_reg(0, OffRingDrops, drops_before);
  pace_step(0, 1'b0, 1);
  pace_step(0, 1'b0, 1);
  pace_step(0, 1'b0, 200);
  read_reg(0, OffRingDrops, drops_after);
  expect_equal("dump queue overflow counted", 64'(drops_after - drops_before), 64'(2));
  pace_step(0, 1'b0, 200);
endtask

task automatic visit_pace_phase();
  logic [31:0] drops_before[2];
  logic [31:0] drops_after [2];
  for (int c = 0; c < 2; c++) begin
    setup_ring(c, 7);
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    write_reg(c, OffIrqStatus, 32'h3FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    read_reg(c, OffRingDrops, drops_base[c]);
    halts_seen[c] = 0;
  end
  event_gap_seen = 1'b0;
  event_restart_seen = 1'b0;
  b_latency = '{PaceLatency, PaceLatency};
  b_delay = 0;
  aw_percent = 100;
  w_percent = 100;
  consumer_pause = '{10, 10};
  error_burst = '{-1, -1};
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffRingDrops, drops_before[c]);
  end
  fork
    consume(0);
    consume(1);
    begin
      pace_round();
      repeat (3000) @(negedge clk);
      pace_both();
      repeat (3000) @(negedge clk);
      pace_events();
      drain_and_check(3000);
    end
  join

  // Software stays away while the backlog drains, because every ring
  // register write holds the next take of its client for two cycles
  pace_backlog();
  fork
    consume(0);
    consume(1);
    drain_and_check(3000);
  join
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffRingDrops, drops_after[c]);
    expect_equal("visit pace: no drop", 64'(drops_after[c]), 64'(drops_before[c]));
    expect_equal("visit pace: every record read", 64'(expected_record[c].size()), 64'(0));
  end

  // The overflow case reads RING_DROPS itself, so the ring readers start after it
  pace_overflow();
  fork
    consume(0);
    consume(1);
    drain_and_check(3000);
  join
  b_latency = '{0, 0};
  b_delay = 6;
  aw_percent = 70;
  w_percent = 70;
endtask

// An error response while every credit is out. The later responses commit
// nothing, the records still in the FIFO are dropped, and after the restart
// the first burst goes to the slot of the failed one with the gap flag set.
task automatic credit_halt_phase();
  logic [31:0] wrptr_before;
  logic [31:0] wrptr_after;
  logic [31:0] drops_before;
  logic [31:0] ctrl;
  int unsigned gaps_before;
  int unsigned read_before;
  for (int c = 0; c < 2; c++) begin
    setup_ring(c, 7);
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    read_reg(c, OffRingDrops, drops_base[c]);
    halts_seen[c] = 0;
  end
  event_gap_seen = 1'b0;
  event_restart_seen = 1'b0;
  b_latency = '{HaltLatency, 0};
  b_delay = 0;
  aw_percent = 100;
  w_percent = 100;
  read_reg(0, OffRingWrptr, wrptr_before);
  drops_before = drops_base[0];
  error_burst = '{int'(all_bursts[0]), -1};
  outstanding_at_error[0] = 0;

  for (int n = 0; n < HaltDumps && !abort; n++) begin
    pace_step(0, 1'b0, HaltSpacing);
  end
  repeat (300) @(negedge clk);
  expect_equal("full credits: bursts outstanding", 64'(outstanding[0]), 64'(RingCredits));
  check_reg(0, OffRingCtrl, CtrlEnable, "full credits: ring not idle");
  while (!abort && (outstanding[0] != 0 || bursts.size() != 0)) begin
    @(negedge clk);
  end
  repeat (20) @(negedge clk);
  expect_equal("full credits: error with every credit out", 64'(outstanding_at_error[0]),
               64'(RingCredits));
  read_reg(0, OffRingWrptr, wrptr_after);
  expect_equal("full credits: nothing committed after the error", 64'(wrptr_after),
               64'(wrptr_before));
  check_reg(0, OffRingCtrl, CtrlEnable | CtrlHalted | CtrlIdle, "full credits: halted and idle");
  check_reg(0, OffRingDrops, drops_before + 2 * HaltDumps, "full credits: every record dropped");
  read_reg(0, OffIrqStatus, ctrl);
  expect_equal("halt cause", 64'(ctrl[CauseHalt]), 64'(1));
  halts_seen[0]++;
  halts_seen_total[0]++;

  // Restart, then write the lost slots again
  write_reg(0, OffRingCtrl, CtrlEnable | CtrlHalted, Okay, "ring restart");
  check_reg(0, OffRingCtrl, CtrlEnable | CtrlIdle, "full credits: restarted");
  gaps_before = gaps_seen[0];
  read_before = records_read[0];
  b_latency = '{PaceLatency, 0};
  fork
    consume(0);
    begin
      for (int n = 0; n < 8 && !abort; n++) begin
        pace_step(0, 1'b0, VisitCycles);
      end
      drain_and_check(3000);
    end
  join
  expect_equal("full credits: restart at the committed slot", 64'(restart_addr[0]),
               64'(ring_base[0] + 32'(64 * (wrptr_before % (1 << ring_size[0])))));
  expect_equal("full credits: records after the restart", 64'(records_read[0] - read_before),
               64'(16));
  expect_equal("full credits: gap flag after the restart", 64'(gaps_seen[0] - gaps_before), 64'(1));
  error_burst = '{-1, -1};
  b_latency = '{0, 0};
  b_delay = 6;
  aw_percent = 70;
  w_percent = 70;
endtask

// Engine-side records go ahead of tick records of either client. Client 1's
// dumps wait behind a stalled address channel while a tick record of client
// 0 reaches the head of its empty FIFO. Once the channel is released, every
// waiting dump of client 1 is written before the tick record, whatever the
// weights.
task automatic class_phase();
  logic [127:0] mask = '0;
  int unsigned picked = 0;
  int first_tick = -1;
  int unsigned engine_bursts = 0;
  int unsigned late_engine = 0;
  for (int k = 0; k < 128 && picked < ClassTicks; k++) begin
    if (owned_mask(0)[k]) begin
      mask[k] = 1'b1;
      picked++;
    end
  end
  for (int c = 0; c < 2; c++) begin
    setup_ring(c, 7);
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    read_reg(c, OffRingDrops, drops_base[c]);
    halts_seen[c] = 0;
  end
  event_gap_seen = 1'b0;
  event_restart_seen = 1'b0;
  b_latency = '{0, 0};
  b_delay = 0;
  aw_percent = 0;
  w_percent = 100;
  burst_log.delete();
  burst_logging = 1'b1;
  for (int n = 0; n < ClassDumps && !abort; n++) begin
    pace_step(1, 1'b0, VisitCycles / 2);
  end
  repeat (100) @(negedge clk);
  tick_queue(0, mask);
  repeat (100) @(negedge clk);
  aw_percent = 100;
  repeat (20 * BurstCycles * (2 * ClassDumps + ClassTicks)) @(negedge clk);
  burst_logging = 1'b0;

  foreach (burst_log[k]) begin
    if (burst_log[k][4] == 1'b0 && burst_log[k][3:0] == 4'd1 && first_tick < 0) begin
      first_tick = k;
    end
    if (burst_log[k][4] == 1'b1) begin
      engine_bursts++;
      if (first_tick >= 0) begin
        late_engine++;
      end
    end
  end
  expect_equal("classes: bursts written", 64'(burst_log.size()),
               64'(2 * ClassDumps + picked));
  expect_equal("classes: client 1 bursts", 64'(engine_bursts), 64'(2 * ClassDumps));
  if (first_tick < 0 || late_engine != 0) begin
    fail($sformatf("classes: %0d dumps of client 1 written after the tick record (at %0d)",
                   late_engine, first_tick));
  end else begin
    pass("classes: dumps ahead of the tick");
  end
  fork
    consume(0);
    consume(1);
    drain_and_check(3000);
  join
  aw_percent = 70;
  w_percent = 70;
  b_delay = 6;
endtask
