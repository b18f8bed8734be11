// Ring overrun reports of the engine: the kind 4 event record at both clients
// with cause 3, next to ingest events and dumps

localparam int unsigned OverrunBurst = 12;
localparam int unsigned OverrunIngestSpacing = 60;
localparam int unsigned OverrunPairGap = 40;
localparam int unsigned EventQueueBound = 7;

// A report names a block, and its record the block's first sample
function automatic ingest_event_t overrun_event(block_t block);
  ingest_event_t e;
  e = '0;
  e.kind = EvtOverrun;
  e.index = {block, 8'h00};
  return e;
endfunction

function automatic ingest_event_t ingest_event();
  ingest_event_t e;
  e.kind  = event_kind_e'($urandom_range(1, 3));
  e.index = {8'($urandom), 32'($urandom)};
  e.count = $urandom;
  return e;
endfunction

function automatic void expect_event(ingest_event_t e);
  for (int c = 0; c < 2; c++) begin
    expected_record[c].push_back(event_record(e));
  end
  event_gap_seen |= e.kind != EvtFeRestart;
  event_restart_seen |= e.kind == EvtFeRestart;
endfunction

// One report at step 0 and one ingest event at step "lead" (-3 to 3, or
// none). Records go out in arrival order, the ingest event first when both
// come in one cycle.
task automatic overrun_pair(int lead);
  block_t block;
  ingest_event_t ingest;
  block  = $urandom;
  ingest = ingest_event();
  for (int step = -3; step <= 3; step++) begin
    overrun_valid = step == 0;
    overrun_block = step == 0 ? block : block_t'($urandom);
    evt_valid = step == lead;
    if (step == lead) begin
      evt = ingest;
    end else begin
      evt = ingest_event();
    end
    if (step == lead && lead <= 0) begin
      expect_event(ingest);
    end
    if (step == 0) begin
      expect_event(overrun_event(block));
    end
    if (step == lead && lead > 0) begin
      expect_event(ingest);
    end
    @(negedge clk);
  end
  overrun_valid = 1'b0;
  evt_valid = 1'b0;
  repeat (OverrunPairGap) @(negedge clk);
endtask

// Reports at the engine's closest spacing, starting behind two pilot dumps
// of client 0 and an ingest event, with a further ingest event later on. Both
// clients' records share one burst every eight cycles, so a longer burst of
// reports would overflow the record FIFOs, which is not what this checks.
task automatic overrun_burst();
  int unsigned next_ingest = 3;
  pace_step(0, 1'b0, ShortVisitCycles);
  pace_step(0, 1'b1, 1);
  for (int n = 0; n < OverrunBurst; n++) begin
    block_t block;
    block = $urandom;
    for (int step = 0; step < OverrunSpacing; step++) begin
      overrun_valid = step == 0;
      overrun_block = block;
      evt_valid = 1'b0;
      if (step == 0) begin
        expect_event(overrun_event(block));
      end
      if (step == 5 && n == next_ingest) begin
        evt = ingest_event();
        evt_valid = 1'b1;
        expect_event(evt);
        next_ingest += OverrunIngestSpacing / OverrunSpacing;
      end
      @(negedge clk);
    end
  end
  overrun_valid = 1'b0;
  evt_valid = 1'b0;
endtask

// The queue's worst case: reports at the closest spacing behind the same two
// pilot dumps and ingest event, and a new ingest event in the cycle after the
// last one has left both event queues
int unsigned event_queue_peak[2];
int unsigned burst_ingest_events;

function automatic void sample_event_queues();
  int unsigned count[2];
  count[0] = int'(dut.u_rec.g_event[0].u_event.count_q);
  count[1] = int'(dut.u_rec.g_event[1].u_event.count_q);
  for (int c = 0; c < 2; c++) begin
    if (count[c] > event_queue_peak[c]) event_queue_peak[c] = count[c];
  end
endfunction

function automatic bit ingest_free();
  return !dut.u_rec.g_event[0].u_event.ingest_waiting_q &&
      !dut.u_rec.g_event[1].u_event.ingest_waiting_q;
endfunction

task automatic overrun_burst_ingest();
  event_queue_peak = '{0, 0};
  burst_ingest_events = 0;
  pace_step(0, 1'b0, ShortVisitCycles);
  pace_step(0, 1'b1, 1);
  for (int n = 0; n < OverrunBurst; n++) begin
    block_t block;
    block = $urandom;
    for (int step = 0; step < OverrunSpacing; step++) begin
      overrun_valid = step == 0;
      overrun_block = block;
      evt_valid = ingest_free();
      if (evt_valid) begin
        evt = ingest_event();
        expect_event(evt);
        burst_ingest_events++;
      end
      if (step == 0) begin
        expect_event(overrun_event(block));
      end
      @(negedge clk);
      sample_event_queues();
    end
  end
  overrun_valid = 1'b0;
  evt_valid = 1'b0;
  repeat (100) begin
    @(negedge clk);
    sample_event_queues();
  end
endtask

task automatic overrun_phase();
  logic [31:0] status;
  logic [31:0] drops_before[2];
  logic [31:0] drops_after[2];
  int leads[] = '{0, -1, 1, -2, 2, -3, 3, 99};

  for (int c = 0; c < 2; c++) begin
    setup_ring(c, 6);
    write_reg(c, OffRingCtrl, 32'h1, Okay, "ring enable");
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    clear_engine_causes(c);
    read_reg(c, OffRingDrops, drops_base[c]);
    drops_before[c] = drops_base[c];
    halts_seen[c]   = 0;
  end
  event_gap_seen = 1'b0;
  event_restart_seen = 1'b0;
  b_latency = '{0, 0};
  b_delay = 0;
  aw_percent = 100;
  w_percent = 100;
  consumer_pause = '{10, 10};
  error_burst = '{-1, -1};

  // A lone report sets cause 3 alone in both clients and raises irq_o
  // where cause 3 is enabled
  overrun_pair(99);
  repeat (4) @(negedge clk);
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffIrqStatus, status);
    expect_equal("overrun gap cause", 64'(status[CauseGap]), 64'(1));
    expect_equal("overrun restart cause", 64'(status[CauseRestart]), 64'(0));
    expect_equal("overrun lost cause", 64'(status[CauseLost]), 64'(0));
    expect_equal("overrun irq_o while disabled", 64'(irq[c]), 64'(0));
  end
  write_reg(1, OffIrqEnable, 32'(1) << CauseGap, Okay, "IRQ_ENABLE gap");
  repeat (2) @(negedge clk);
  expect_equal("overrun irq_o of client 0 stays low", 64'(irq[0]), 64'(0));
  expect_equal("overrun irq_o of client 1", 64'(irq[1]), 64'(1));
  write_reg(0, OffIrqEnable, 32'(1) << CauseGap, Okay, "IRQ_ENABLE gap");
  repeat (2) @(negedge clk);
  expect_equal("overrun irq_o of client 0", 64'(irq[0]), 64'(1));
  for (int c = 0; c < 2; c++) begin
    write_reg(c, OffIrqStatus, 32'(1) << CauseGap, Okay, "IRQ_STATUS clear gap");
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
  end
  event_gap_seen = 1'b0;
  fork
    consume(0);
    consume(1);
    drain_and_check(500);
  join
  for (int c = 0; c < 2; c++) begin
    expect_equal("overrun event record read", 64'(expected_record[c].size()), 64'(0));
  end
  pass("overrun event");

  // Reports next to ingest events of kinds 1 to 3 in the same cycle and up
  // to three cycles before or after
  for (int n = 0; n < 3 * leads.size(); n++) begin
    overrun_pair(leads[n%leads.size()]);
  end
  fork
    consume(0);
    consume(1);
    drain_and_check(1000);
  join
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffRingDrops, drops_after[c]);
    expect_equal("overrun next to events: no drop", 64'(drops_after[c]), 64'(drops_before[c]));
    expect_equal("overrun next to events: every record read", 64'(expected_record[c].size()),
                 64'(0));
  end
  pass("overrun with ingest event");

  // Back-to-back reports while the rings are read
  fork
    consume(0);
    consume(1);
    begin
      overrun_burst();
      drain_and_check(2000);
    end
  join
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffRingDrops, drops_after[c]);
    expect_equal("overrun burst: no drop", 64'(drops_after[c]), 64'(drops_before[c]));
    expect_equal("overrun burst: every record read", 64'(expected_record[c].size()), 64'(0));
  end
  pass("overrun burst");

  // The same burst with ingest events as fast as the queue takes them
  fork
    consume(0);
    consume(1);
    begin
      overrun_burst_ingest();
      drain_and_check(2000);
    end
  join
  for (int c = 0; c < 2; c++) begin
    read_reg(c, OffRingDrops, drops_after[c]);
    expect_equal("overrun burst with ingest: no drop", 64'(drops_after[c]), 64'(drops_before[c]));
    expect_equal("overrun burst with ingest: every record read", 64'(expected_record[c].size()),
                 64'(0));
    if (event_queue_peak[c] > EventQueueBound) begin
      fail($sformatf(
           "client %0d event queue held %0d entries, bound %0d",
           c,
           event_queue_peak[c],
           EventQueueBound
           ));
    end
  end
  $display("overrun burst with ingest: %0d ingest events, event queue peak %0d and %0d",
           burst_ingest_events, event_queue_peak[0], event_queue_peak[1]);
  if (burst_ingest_events < 3) begin
    fail($sformatf("only %0d ingest events during the burst", burst_ingest_events));
  end
  pass("overrun burst with ingest");
  b_delay = 6;
  aw_percent = 70;
  w_percent = 70;
endtask
