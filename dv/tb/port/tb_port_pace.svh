// Raw dumps at the engine's visit pace: two-record pilot dumps at N = 4 from
// both clients, with the spacing and the write-response latency of the
// interface page's record budget

localparam int unsigned VisitCycles = 34;
localparam int unsigned ShortVisitCycles = 10;
localparam int unsigned RunDumps = 16;
localparam int unsigned PaceLatency = 500;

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
      pace_events();
      drain_and_check(3000);
    end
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
