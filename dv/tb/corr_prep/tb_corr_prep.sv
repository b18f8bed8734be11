// Random visits, host and search traffic and resets through sx_corr_prep,
// checked against the preparation reference, which is checked in turn against
// the engine model on every visit away from the 32-bit block wrap.

module tb_corr_prep;
  import sx_pkg::*;
  import sx_ref_pkg::*;
  import tb_corr_prep_pkg::*;

  localparam int unsigned HalfPeriod = 5000;
  localparam int unsigned VisitPeriod = 34;
  localparam int unsigned LatencyTarget = 40;
  localparam int unsigned HostWaitBound = 64;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyPeriodic
  } ready_mode_e;

  typedef enum int {
    HostIdle,
    HostSame,
    HostChange,
    HostFill
  } host_mode_e;

  typedef struct {
    bit write;
    logic [CodeWordW-1:0] data;
  } host_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  longint max_cycles = 20_000_000;
  int num_batches = 1500;
  int max_errors = 20;

  always #(HalfPeriod) clk = ~clk;

  // Device under test
  part_t part;
  logic visit_valid;
  logic visit_ready;
  visit_t visit;
  logic [RingBlocks-1:0][BlockTagW-1:0] blk_tag;
  logic [RingBlocks-1:0] blk_void;
  block_t fill_block;
  logic prep_valid;
  logic prep_ready;
  prep_t prep;
  logic code_req_valid;
  logic code_req_ready;
  logic code_req_we;
  logic [CodeAddrW-1:0] code_req_addr;
  logic [CodeWordW-1:0] code_req_wdata;
  logic code_rsp_valid;
  logic [CodeWordW-1:0] code_rsp_rdata;
  logic search_req_valid;
  logic overrun_valid;
  block_t overrun_block;
  logic lost_valid = 1'b0;
  block_t lost_block = '0;
  logic search_req_ready;
  logic [CodeAddrW-1:0] search_req_addr;
  logic search_rsp_valid;
  logic [CodeWordW-1:0] search_rsp_rdata;

  sx_corr_prep u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .part_i            (part),
      .visit_valid_i     (visit_valid),
      .visit_ready_o     (visit_ready),
      .visit_i           (visit),
      .blk_tag_i         (blk_tag),
      .blk_void_i        (blk_void),
      .fill_block_i      (fill_block),
      .lost_valid_i      (lost_valid),
      .lost_block_i      (lost_block),
      .overrun_valid_o   (overrun_valid),
      .overrun_block_o   (overrun_block),
      .prep_valid_o      (prep_valid),
      .prep_ready_i      (prep_ready),
      .prep_o            (prep),
      .code_req_valid_i  (code_req_valid),
      .code_req_ready_o  (code_req_ready),
      .code_req_we_i     (code_req_we),
      .code_req_addr_i   (code_req_addr),
      .code_req_wdata_i  (code_req_wdata),
      .code_rsp_valid_o  (code_rsp_valid),
      .code_rsp_rdata_o  (code_rsp_rdata),
      .search_req_valid_i(search_req_valid),
      .search_req_ready_o(search_req_ready),
      .search_req_addr_i (search_req_addr),
      .search_rsp_valid_o(search_rsp_valid),
      .search_rsp_rdata_o(search_rsp_rdata)
  );

  // Models
  sx_ref_code_mem mem;
  tb_ring ring;
  sx_ref_engine engine;
  bit cross_check_on;

  visit_t send_q[$];
  tb_expect expect_q[$];
  longint accept_cycle_q[$];
  host_expect_t host_q[$];
  logic [CodeWordW-1:0] search_q[$];

  ready_mode_e ready_mode = ReadyAlways;
  host_mode_e host_mode = HostIdle;
  bit search_on = 1'b0;
  int visit_gap_percent = 30;
  int host_rate = 30;
  int fill_next = 0;
  bit after_reset = 1'b0;
  bit measure_latency = 1'b0;
  bit in_throughput = 1'b0;

  // Results
  int visits_checked = 0;
  int skips_checked = 0;
  int host_reads_checked = 0;
  int host_writes = 0;
  int search_reads_checked = 0;
  int cross_checked = 0;
  int max_host_wait = 0;
  int host_wait = 0;
  int max_latency = 0;
  longint latency_sum = 0;
  int latency_count = 0;
  int resets = 0;
  int first_cycle_visits = 0;
  int first_cycle_host = 0;
  int consumer_waits = 0;
  int consumer_takes = 0;
  longint consumer_next = 0;

  // Cover points of the test plan
  int cover_compute = 0;
  int cover_noop = 0;
  int cover_void = 0;
  int cover_void_boundary = 0;
  int cover_short = 0;
  int cover_short_one = 0;
  int cover_short_void = 0;
  int cover_noop_command = 0;
  int cover_span_one = 0;
  int cover_span_big = 0;
  int cover_span_wrap24 = 0;
  int cover_span_no_boundary = 0;
  int cover_span_on_boundary = 0;
  int cover_skipped_saturated = 0;
  int cover_slew = 0;
  int cover_slew_forward = 0;
  int cover_slew_back = 0;
  int cover_slew_many = 0;
  int cover_slew_period = 0;
  int cover_slew_period_back = 0;
  int cover_slew_on_boundary = 0;
  int cover_slew_after_span = 0;
  int cover_slew_noop_cross = 0;
  int slew_cases_checked = 0;
  int cover_carrier = 0;
  int cover_init_valid = 0;
  int cover_init_invalid = 0;
  int cover_window_wrap = 0;
  int cover_window_two_after = 0;
  int cover_window_three_before = 0;
  int cover_chip_zero = 0;
  int cover_sec_wrap = 0;
  int cover_outside = 0;
  int cover_decim = 0;
  int cover_block_wrap = 0;
  int cover_ring_edge = 0;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= max_errors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Directed visits carry their worked state after the command step
  typedef struct {
    string name;
    nco_t  nco;
  } hand_t;
  hand_t hand_q[$];

  function automatic string nco_text(nco_t n);
    return $sformatf(
        "chip %0d frac %h sec %0d epoch %0d skipped %0d inv %0d sat %0d span %0d N %0d acc %s",
        n.code_chip,
        n.code_frac,
        n.sec_index,
        n.epoch,
        n.skipped,
        n.epoch_invalid,
        n.epoch_sat,
        n.epoch_span,
        n.taps_n,
        n.acc == '0 ? "clear" : "kept"
    );
  endfunction

  // Expected values of one accepted visit
  function automatic void cover_visit(visit_t v, tb_expect e);
    longint len;
    longint chip;
    len  = longint'(v.cfg.prim_len_m1) + 1;
    chip = longint'(e.p.nco.code_chip);
    case (e.p.mode)
      VisitCompute: cover_compute++;
      VisitNoop: cover_noop++;
      default: cover_void++;
    endcase
    if (e.p.mode == VisitVoid && e.void_crossed != 0) cover_void_boundary++;
    if (e.short_blocks != 0) cover_short++;
    if (e.short_blocks == 1) cover_short_one++;
    if (e.short_blocks != 0 && e.p.mode == VisitVoid) cover_short_void++;
    if (e.p.mode == VisitNoop && !v.init && (v.ctl.carr_pending || v.ctl.slew_pending))
      cover_noop_command++;
    if (e.crossed != 0 || e.void_crossed != 0) skips_checked++;
    if (e.span_blocks == 1) cover_span_one++;
    if (e.span_blocks >= (1 << 20)) cover_span_big++;
    if (e.span_blocks >= (1 << 24)) cover_span_wrap24++;
    if (e.span_blocks != 0 && e.crossed == 0) cover_span_no_boundary++;
    if (e.span_blocks != 0 && e.crossed != 0 &&
        longint'(e.p.nco.code_chip) % (longint'(v.cfg.dump_len_m1) + 1) == 0 &&
        e.p.nco.code_frac == 0 && !e.slewed)
      cover_span_on_boundary++;
    if (e.span_blocks != 0 && e.crossed > 65536) cover_skipped_saturated++;
    if (e.slewed) cover_slew++;
    if (e.slew_crossed > 0) cover_slew_forward++;
    if (e.slew_crossed < 0) cover_slew_back++;
    if (e.slew_crossed > 1 || e.slew_crossed < -1) cover_slew_many++;
    if (e.slew_periods > 0) cover_slew_period++;
    if (e.slew_periods < 0) cover_slew_period_back++;
    if (e.slewed && e.slew_crossed != 0 && e.p.nco.code_frac == 0 &&
        longint'(e.p.nco.code_chip) % (longint'(v.cfg.dump_len_m1) + 1) == 0)
      cover_slew_on_boundary++;
    if (e.slew_crossed != 0 && e.span_blocks != 0) cover_slew_after_span++;
    if (e.slew_crossed != 0 && e.p.mode == VisitNoop) cover_slew_noop_cross++;
    if (!v.init && v.ctl.carr_pending) cover_carrier++;
    if (v.init && !e.p.nco.epoch_invalid && e.p.mode == VisitCompute && e.span_blocks == 0)
      cover_init_valid++;
    if (v.init && e.p.nco.epoch_invalid) cover_init_invalid++;
    if (e.p.mode == VisitCompute) begin
      if (chip == 0) cover_chip_zero++;
      if (len - chip < WindowChips - 1) cover_window_wrap++;
      if (len - chip + 1 < 8) cover_window_two_after++;
      if (((chip + len - 1) % len) % 32 + (len - chip + 1 < 40 ? len - chip + 1 : 40) > 64)
        cover_window_three_before++;
      if (e.p.nco.sec_index == 0 || e.p.nco.sec_index == v.cfg.sec_len_m1) cover_sec_wrap++;
    end
    if (v.cfg.decim) cover_decim++;
    if (((ring.fill - longint'(v.block)) & Mask32) == ReadableBehind - (v.cfg.decim ? 3 : 0))
      cover_ring_edge++;
    if (longint'(v.block) < 4 || longint'(v.block) > Block32 - 8) cover_block_wrap++;
  endfunction

  function automatic int owned_words(bit client);
    return client ? int'(CodeWords) - int'(part.code_split) : int'(part.code_split);
  endfunction

  function automatic void cover_outside_reads(visit_t v, tb_expect e);
    int owned;
    owned = owned_words(v.client);
    if (e.p.mode != VisitCompute) return;
    if (int'(v.cfg.prim_base) + (int'(v.cfg.prim_len_m1) + 1) / 32 >= owned ||
        int'(v.cfg.sec_base) + (int'(v.cfg.sec_len_m1) + 1) / 32 >= owned)
      cover_outside++;
  endfunction

  // The engine model runs the whole visit on zero samples. A span or void
  // visit never dumps, and its written-back state is our state advanced
  // across the visit's blocks, with one dump if they hold a boundary.
  function automatic void cross_check(visit_t v, tb_expect e);
    sx_ref_result res;
    nco_t want;
    int m;
    longint samples;
    longint len;
    longint slen;
    longint r;
    longint t;

    res = engine.visit(v);
    cross_checked++;
    if (res.mode != e.p.mode) begin
      fail($sformatf("reference mode %s, engine model %s", e.p.mode.name(), res.mode.name()));
      return;
    end

    want = e.p.nco;
    if (e.p.mode == VisitCompute) begin
      m = v.cfg.decim ? 4 : 1;
      samples = 256 * longint'(e.p.blocks) / m;
      len = longint'(v.cfg.prim_len_m1) + 1;
      slen = longint'(v.cfg.sec_len_m1) + 1;
      want.carr_phase = CarrPhaseW'(longint'(want.carr_phase) + samples * phase_step(want, m));
      want.carr_freq = CarrFreqW'(longint'($signed(want.carr_freq)) +
                                  longint'(e.p.blocks) * longint'($signed(v.ctl.carr_rate)));
      r = longint'(want.code_frac) + samples * longint'(v.ctl.code_rate) * m;
      t = longint'(want.code_chip) + (r >> 32);
      want.code_frac = CodeFracW'(r);
      want.code_chip = ChipW'(t % len);
      if (t >= len) want.sec_index = SecW'((longint'(want.sec_index) + 1) % slen);
      want.next_block = block_t'(longint'(v.block) + 1);
      if (res.dumps.size() == 1) begin
        if (res.dumps[0].d.epoch != e.p.nco.epoch || res.dumps[0].d.skipped != e.p.nco.skipped ||
            res.dumps[0].d.invalid != e.p.nco.epoch_invalid ||
            res.dumps[0].d.span != e.p.nco.epoch_span) begin
          fail("epoch closed in the visit differs from the engine model");
        end
        want.epoch = want.epoch + 1'b1;
        want.acc = '0;
        want.epoch_invalid = 1'b0;
        want.epoch_sat = 1'b0;
        want.epoch_span = 1'b0;
        want.skipped = '0;
        want.taps_n = v.cfg.taps_n;
      end else if (res.dumps.size() != 0) begin
        fail($sformatf("engine model gives %0d dumps for one visit", res.dumps.size()));
      end
    end else if (res.dumps.size() != 0) begin
      fail($sformatf(
           "engine model dumps %0d times on a visit that computes nothing", res.dumps.size()));
    end
    if (res.nco != want) begin
      fail($sformatf("reference state differs from the engine model (mode %s)", e.p.mode.name()));
    end
  endfunction

  // Overrun reports: b0 of a visit that finds it overwritten, unless the last
  // report since reset named b0 or a block up to 15 blocks after it. A report
  // is forgotten once the block being filled is 2^31 or more blocks after it.
  bit reported = 1'b0;
  longint reported_block = 0;
  int reports_expected = 0;
  int reports_seen = 0;
  block_t report_q[$];
  int cover_report = 0;
  int cover_report_repeat = 0;
  int cover_report_void_slot = 0;
  int cover_late_round = 0;
  int cover_late_void = 0;
  int cover_wrap_reports = 0;
  int cover_returning_block = 0;

  function automatic void forget_old_report();
    if (reported && ((ring.fill - reported_block) & Mask32) >= Block32 / 2) reported = 1'b0;
  endfunction

  function automatic void show_fill();
    fill_block = block_t'(ring.fill);
    forget_old_report();
  endfunction

  function automatic void expect_report(tb_expect e);
    if (!e.overwritten) return;
    if (reported && ((reported_block - e.oldest) & Mask32) < RingBlocks) begin
      cover_report_repeat++;
      return;
    end
    reported = 1'b1;
    reported_block = e.oldest;
    reports_expected++;
    e.report = 1'b1;
    e.report_seq = reports_expected;
    report_q.push_back(block_t'(e.oldest));
    cover_report++;
    if (ring.voided[e.oldest%RingBlocks]) cover_report_void_slot++;
  endfunction

  // Blocks lost in the scheduler, one at a time as the scheduler's pace
  // allows. Each must come out once as a report of its own, in a visit's
  // slot, and a reset drops the one waiting. Their numbers lie far from the
  // ring's, so they never match an overwritten block.
  block_t lost_q[$];
  int lost_reports = 0;
  bit lost_on = 1'b1;

  always @(posedge clk) begin
    lost_valid <= 1'b0;
    if (!rst_n) begin
      lost_q.delete();
    end else if (lost_on && lost_q.size() == 0 && !lost_valid && $urandom_range(1999) == 0) begin
      block_t b;
      b = {8'hA5, 24'($urandom)};
      lost_valid <= 1'b1;
      lost_block <= b;
      lost_q.push_back(b);
    end
  end

  always @(posedge clk) begin
    if (rst_n && overrun_valid && lost_q.size() > 0 && overrun_block === lost_q[0]) begin
      void'(lost_q.pop_front());
      lost_reports++;
    end else if (rst_n && overrun_valid) begin
      if (report_q.size() == 0) begin
        fail($sformatf("overrun report %h without an overwritten block", overrun_block));
      end else begin
        block_t want;
        want = report_q.pop_front();
        reports_seen++;
        if (overrun_block !== want) begin
          fail($sformatf("overrun report block %h, expected %h", overrun_block, want));
        end
      end
    end
  end

  function automatic void on_accept(visit_t v);
    tb_expect e;
    e = prepare(v, ring, mem, part);
    if (hand_q.size() != 0) begin
      hand_t h;
      h = hand_q.pop_front();
      e.name = h.name;
      e.hand_valid = 1'b1;
      e.hand = h.nco;
      if (e.p.nco != h.nco) begin
        fail($sformatf(
             "slew case %s: bench reference disagrees with the worked values\n  worked    %s\n  reference %s",
             h.name,
             nco_text(
                 h.nco
             ),
             nco_text(
                 e.p.nco
             )
             ));
      end
    end
    expect_report(e);
    e.cross_check = cross_check_on;
    if (cross_check_on) cross_check(v, e);
    cover_visit(v, e);
    cover_outside_reads(v, e);
    expect_q.push_back(e);
    accept_cycle_q.push_back(cycle);
  endfunction

  function automatic string prep_diff(prep_t got, prep_t want);
    string s;
    s = "";
    if (got.chan != want.chan || got.client != want.client || got.gen != want.gen ||
        got.block != want.block)
      s = {s, " id"};
    if (got.mode != want.mode) s = {s, $sformatf(" mode %s/%s", got.mode.name(), want.mode.name())};
    if (got.carr_step != want.carr_step) s = {s, " carr_step"};
    if (got.code_step != want.code_step) s = {s, " code_step"};
    if (got.chips_to_boundary != want.chips_to_boundary)
      s = {s, $sformatf(" to_boundary %0d/%0d", got.chips_to_boundary, want.chips_to_boundary)};
    if (got.chips_to_wrap != want.chips_to_wrap)
      s = {s, $sformatf(" to_wrap %0d/%0d", got.chips_to_wrap, want.chips_to_wrap)};
    if (got.pilot_window != want.pilot_window)
      s = {s, $sformatf(" pilot %h/%h", got.pilot_window, want.pilot_window)};
    if (got.data_window != want.data_window)
      s = {s, $sformatf(" data %h/%h", got.data_window, want.data_window)};
    if (got.sec_window != want.sec_window)
      s = {s, $sformatf(" sec %b/%b", got.sec_window, want.sec_window)};
    if (got.nco.carr_phase != want.nco.carr_phase) s = {s, " phase"};
    if (got.nco.carr_freq != want.nco.carr_freq) s = {s, " freq"};
    if (got.nco.code_chip != want.nco.code_chip)
      s = {s, $sformatf(" chip %0d/%0d", got.nco.code_chip, want.nco.code_chip)};
    if (got.nco.code_frac != want.nco.code_frac)
      s = {s, $sformatf(" frac %h/%h", got.nco.code_frac, want.nco.code_frac)};
    if (got.nco.sec_index != want.nco.sec_index)
      s = {s, $sformatf(" sec %0d/%0d", got.nco.sec_index, want.nco.sec_index)};
    if (got.nco.epoch != want.nco.epoch) s = {s, " epoch"};
    if (got.nco.next_block != want.nco.next_block) s = {s, " next_block"};
    if ({got.nco.epoch_invalid, got.nco.epoch_sat, got.nco.epoch_span} !=
        {want.nco.epoch_invalid, want.nco.epoch_sat, want.nco.epoch_span})
      s = {s, " flags"};
    if (got.nco.acc != want.nco.acc) s = {s, " acc"};
    if (got.nco.skipped != want.nco.skipped) s = {s, " skipped"};
    if (got.nco.taps_n != want.nco.taps_n) s = {s, " taps"};
    if (got.trk != want.trk) s = {s, " trk"};
    if (got.code_rate != want.code_rate || got.carr_rate != want.carr_rate) s = {s, " rates"};
    if (got.blocks != want.blocks) s = {s, $sformatf(" blocks %0d/%0d", got.blocks, want.blocks)};
    if (s == "") s = " other fields";
    return s;
  endfunction

  // Visit driver and scheduler-side checks
  always @(posedge clk) begin
    if (!rst_n) begin
      visit_valid <= send_q.size() != 0;
      if (send_q.size() != 0) visit <= send_q[0];
    end else begin
      if (visit_valid && visit_ready) begin
        on_accept(visit);
        void'(send_q.pop_front());
        if (after_reset) first_cycle_visits++;
      end
      if (!visit_valid || visit_ready) begin
        if (send_q.size() != 0 && (in_throughput || !chance(visit_gap_percent))) begin
          visit_valid <= 1'b1;
          visit <= send_q[0];
        end else begin
          visit_valid <= 1'b0;
        end
      end
    end
  end

  // Compute side: takes preparations
  always @(posedge clk) begin
    if (!rst_n) begin
      prep_ready <= 1'b0;
      if (prep_valid || visit_ready || code_req_ready || search_req_ready ||
          code_rsp_valid || search_rsp_valid) begin
        fail("a port is open or valid in reset");
      end
    end else begin
      if (prep_valid && prep_ready) begin
        tb_expect e;
        longint   accepted;
        if (expect_q.size() == 0) begin
          fail("preparation without a visit");
        end else begin
          prep_t got;
          e = expect_q.pop_front();
          accepted = accept_cycle_q.pop_front();
          got = prep;
          if (e.p.mode != VisitCompute) begin
            got.pilot_window = e.p.pilot_window;
            got.data_window  = e.p.data_window;
            got.sec_window   = e.p.sec_window;
          end
          if (e.hand_valid) begin
            slew_cases_checked++;
            if (got.nco !== e.hand) begin
              fail($sformatf(
                   "slew case %s\n  expected %s\n  observed %s",
                   e.name,
                   nco_text(
                       e.hand
                   ),
                   nco_text(
                       got.nco
                   )
                   ));
            end
          end
          if (got !== e.p) begin
            fail($sformatf(
                 "chan %0d block %0h (decim %0d, span %0d, short %0d):%s",
                 e.p.chan,
                 e.p.block,
                 e.p.decim,
                 e.span_blocks,
                 e.short_blocks,
                 prep_diff(
                     got, e.p
                 )
                 ));
          end
          visits_checked++;
          if (e.report && reports_seen < e.report_seq) begin
            fail($sformatf("no overrun report for block %0h", e.oldest));
          end
          if (ready_mode == ReadyAlways && measure_latency) begin
            int latency;
            latency = int'(cycle - accepted);
            latency_sum += latency;
            latency_count++;
            if (latency > max_latency) max_latency = latency;
          end
        end
        consumer_takes++;
        consumer_next = cycle + VisitPeriod;
      end

      case (ready_mode)
        ReadyAlways: prep_ready <= 1'b1;
        ReadyRandom: prep_ready <= chance(40);
        default: begin
          // One take per visit period, waiting for the valid if need be
          if (prep_valid && prep_ready) begin
            prep_ready <= 1'b0;
          end else if (cycle + 1 >= consumer_next) begin
            prep_ready <= 1'b1;
            if (prep_ready && !prep_valid && consumer_takes > 1) consumer_waits++;
          end
        end
      endcase
    end
  end

  // Host port
  always @(posedge clk) begin
    if (!rst_n) begin
      host_q.delete();
      host_wait = 0;
      code_req_valid <= host_mode != HostIdle;
      code_req_we <= 1'b0;
      code_req_addr <= CodeAddrW'($urandom());
    end else begin
      if (after_reset && code_req_valid && code_req_ready) first_cycle_host++;
      if (code_rsp_valid) begin
        if (host_q.size() == 0) begin
          fail("host response without a request");
        end else begin
          host_expect_t h;
          h = host_q.pop_front();
          if (!h.write) begin
            if (code_rsp_rdata !== h.data) begin
              fail($sformatf("host read %h, expected %h", code_rsp_rdata, h.data));
            end
            host_reads_checked++;
          end
        end
      end

      if (code_req_valid && code_req_ready) begin
        host_expect_t h;
        h.write = code_req_we;
        h.data  = mem.read(int'(code_req_addr));
        host_q.push_back(h);
        if (code_req_we) begin
          mem.write(int'(code_req_addr), code_req_wdata);
          host_writes++;
        end
        host_wait = 0;
      end else if (code_req_valid) begin
        host_wait++;
        if (host_wait > max_host_wait) max_host_wait = host_wait;
      end

      if (!code_req_valid || code_req_ready) begin
        code_req_valid <= 1'b0;
        case (host_mode)
          HostFill: begin
            if (fill_next < int'(CodeWords)) begin
              code_req_valid <= 1'b1;
              code_req_we <= 1'b1;
              code_req_addr <= CodeAddrW'(fill_next);
              code_req_wdata <= $urandom();
              fill_next <= fill_next + 1;
            end
          end
          HostSame, HostChange: begin
            if (chance(host_rate)) begin
              logic [CodeAddrW-1:0] addr;
              addr = CodeAddrW'($urandom());
              code_req_valid <= 1'b1;
              code_req_we <= chance(40);
              code_req_addr <= addr;
              code_req_wdata <= host_mode == HostChange ? $urandom() : mem.read(int'(addr));
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Search port, lowest priority
  always @(posedge clk) begin
    if (!rst_n) begin
      search_q.delete();
      search_req_valid <= 1'b0;
    end else begin
      if (search_rsp_valid) begin
        if (search_q.size() == 0) begin
          fail("search response without a request");
        end else begin
          logic [CodeWordW-1:0] want;
          want = search_q.pop_front();
          if (search_rsp_rdata !== want) begin
            fail($sformatf("search read %h, expected %h", search_rsp_rdata, want));
          end
          search_reads_checked++;
        end
      end
      if (search_req_valid && search_req_ready) begin
        search_q.push_back(mem.read(int'(search_req_addr)));
      end
      if (!search_req_valid || search_req_ready) begin
        search_req_valid <= search_on && chance(50);
        search_req_addr  <= CodeAddrW'($urandom());
      end
    end
  end

  // Ring state of a batch
  task automatic set_ring(longint fill);
    ring.build(fill);
    for (int k = 0; k < 3; k++) begin
      int slot;
      int choice;
      slot   = $urandom_range(RingBlocks - 1);
      choice = roll(4);
      case (choice)
        0: ring.voided[slot] = 1'b1;
        1: ring.tag[slot] = ring.tag[slot] + 1'b1;
        default: ;
      endcase
    end
    blk_tag  = ring.tag;
    blk_void = ring.voided;
    show_fill();
  endtask

  task automatic wait_drained(bit ports = 1'b1);
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (send_q.size() == 0 && expect_q.size() == 0 && !visit_valid && visit_ready &&
          (!ports || (host_q.size() == 0 && search_q.size() == 0 && !code_req_valid &&
                      !search_req_valid)))
        quiet++;
      else quiet = 0;
    end
  endtask

  // Reset in mid-traffic, asserted and released between clock edges
  task automatic reset_now(int visits_after);
    host_mode = HostSame;
    #($urandom_range(2 * HalfPeriod - 2, 1));
    rst_n = 1'b0;
    resets++;
    expect_q.delete();
    accept_cycle_q.delete();
    send_q.delete();
    report_q.delete();
    reported = 1'b0;
    reports_seen = reports_expected;
    for (int j = 0; j < visits_after; j++) send_q.push_back(random_visit(ring, part));
    repeat ($urandom_range(4, 1)) @(posedge clk);
    #($urandom_range(2 * HalfPeriod - 2, 1));
    rst_n = 1'b1;
    after_reset = 1'b1;
    repeat (3) @(posedge clk);
    after_reset = 1'b0;
  endtask

  task automatic fill_memory();
    host_mode = HostFill;
    fill_next = 0;
    wait (fill_next == int'(CodeWords));
    host_mode = HostIdle;
    wait_drained();
  endtask

  task automatic run_batch(int index);
    bit wrap;
    int count;
    wrap = index % 20 == 7;
    cross_check_on = !wrap;
    set_ring(pick_fill(wrap));
    ready_mode = ready_mode_e'($urandom_range(2));
    host_mode = chance(50) ? HostSame : HostIdle;
    host_rate = chance(50) ? 90 : 20;
    search_on = chance(30);
    visit_gap_percent = chance(50) ? 0 : 40;
    measure_latency = ready_mode == ReadyAlways && visit_gap_percent == 40;
    count = $urandom_range(1, 8);
    for (int j = 0; j < count; j++) send_q.push_back(random_visit(ring, part));
    if (index % 25 == 12) begin
      repeat ($urandom_range(60, 1)) @(posedge clk);
      reset_now($urandom_range(1, 3));
    end
    wait_drained(1'b0);
    host_mode = HostIdle;
    search_on = 1'b0;
    wait_drained();
  endtask

  // Late rounds: the engine reaches blocks that the ring has passed, with a
  // full-rate channel and a decimated group in each round, so the group's b0
  // lies three blocks before the block already reported. The round at 15
  // blocks behind may find its slot still holding the block as void.
  task automatic run_late_rounds();
    longint fill;
    ring.build(pick_fill(1'b0));
    fill = ring.fill;
    if (chance(50)) begin
      ring.voided[(fill-15)%RingBlocks] = 1'b1;
      cover_late_void++;
    end
    blk_tag  = ring.tag;
    blk_void = ring.voided;
    show_fill();
    ready_mode = ReadyAlways;
    visit_gap_percent = 0;
    for (int r = 0; r < 6; r++) begin
      for (int k = 0; k < 4; k++) begin
        visit_t v;
        int m;
        v = random_visit(ring, part);
        v.init = 1'b0;
        v.short_group = 1'b0;
        v.cfg.decim = k % 2 == 1;
        m = v.cfg.decim ? 4 : 1;
        v.block = block_t'(fill - 18 + r);
        v.nco.next_block = block_t'(fill - 18 + r - (m - 1));
        send_q.push_back(v);
      end
    end
    wait_drained();
    cover_late_round++;
  endtask

  // Reports across the block wrap
  // A late visit 15 blocks behind the fill and a late decimated group, each
  // visit twice, for every block from 20 blocks before the wrap to 20 after
  // it. Every block is reported exactly once.
  function automatic visit_t late_visit(longint block, bit decim);
    visit_t v;
    int m;
    v = random_visit(ring, part);
    v.init = 1'b0;
    v.short_group = 1'b0;
    v.cfg.decim = decim;
    m = decim ? 4 : 1;
    v.block = block_t'(block);
    v.nco.next_block = block_t'(block - (m - 1));
    return v;
  endfunction

  task automatic move_fill(longint fill);
    ring.build(fill);
    blk_tag  = ring.tag;
    blk_void = ring.voided;
    show_fill();
    repeat (4) @(posedge clk);
  endtask

  task automatic start_clean();
    wait_drained();
    reset_now(0);
    host_mode = HostIdle;
    ready_mode = ReadyAlways;
    visit_gap_percent = 0;
    cross_check_on = 1'b0;
    wait_drained();
  endtask

  task automatic expect_reports(int base, int count, string name);
    wait_drained();
    if (reports_seen - base != count) begin
      fail($sformatf("%s: %0d overrun reports, expected %0d", name, reports_seen - base, count));
    end
  endtask

  task automatic run_wrap_reports();
    int base;
    longint fill;
    longint start;

    start_clean();
    base  = reports_seen;
    start = Block32 - 20 + 15;
    for (int step = 0; step < 40; step++) begin
      fill = (start + step) & Mask32;
      move_fill(fill);
      for (int k = 0; k < 2; k++) begin
        send_q.push_back(late_visit(fill - 15, 1'b0));
        send_q.push_back(late_visit(fill - 15, 1'b1));
      end
      wait_drained();
      cover_wrap_reports++;
    end
    expect_reports(base, 40, "blocks across the wrap");

    // Same block number 2^32 blocks later, and up to 15 blocks before it.
    // The fill passes through the far half of the range on the way, as a
    // running ingest does. Just short of 2^31 blocks the old report still
    // holds.
    for (int k = 0; k < 16; k += 5) begin
      longint first;
      first = pick_fill(1'b0);
      start_clean();
      base = reports_seen;
      move_fill(first);
      send_q.push_back(late_visit(first - 15, 1'b0));
      wait_drained();
      move_fill(first + Block32 / 2 - 16);
      send_q.push_back(late_visit(first - 15, 1'b0));
      wait_drained();
      move_fill(first + Block32 / 2);
      move_fill(first + Block32 / 4 * 3);
      move_fill(first - k);
      send_q.push_back(late_visit(first - k - 15, 1'b0));
      send_q.push_back(late_visit(first - k - 15, 1'b1));
      wait_drained();
      expect_reports(base, 2, $sformatf("block number back after the wrap (%0d before)", k));
      cover_returning_block++;
    end
  endtask

  // Worst case for latency and rate: a span, wrap in both windows, three
  // secondary words, back to back with one take per visit period. Half of
  // them are decimated groups, whose span covers whole groups.
  function automatic visit_t slow_visit();
    visit_t v;
    int m;
    v = random_visit(ring, part);
    v.init = 1'b0;
    v.cfg.decim = chance(50);
    m = v.cfg.decim ? 4 : 1;
    v.cfg.prim_len_m1 = ChipW'(1024);
    v.cfg.dump_len_m1 = ChipW'(40);
    v.cfg.sec_len_m1 = SecW'(64);
    v.cfg.prim_base = CodeAddrW'(100);
    v.cfg.data_base = CodeAddrW'(200);
    v.cfg.sec_base = CodeAddrW'(300);
    v.ctl.code_rate = '0;
    v.ctl.slew_pending = 1'b0;
    v.short_group = 1'b0;
    v.nco.code_chip = ChipW'(992);
    v.nco.sec_index = SecW'(64);
    v.block = block_t'(ring.fill - 1);
    v.nco.next_block = block_t'(ring.fill - m - m * $urandom_range(1, 1000));
    return v;
  endfunction

  task automatic run_throughput();
    int taken;
    ring.build(pick_fill(1'b0));
    blk_tag  = ring.tag;
    blk_void = ring.voided;
    show_fill();
    part.code_split = (CodeAddrW + 1)'(16384);
    engine.part = part;
    cross_check_on = 1'b1;
    measure_latency = 1'b0;
    in_throughput = 1'b1;
    consumer_takes = 0;
    consumer_waits = 0;
    consumer_next = cycle;
    ready_mode = ReadyPeriodic;
    host_mode = HostSame;
    host_rate = 90;
    for (int j = 0; j < 200; j++) send_q.push_back(slow_visit());
    taken = visits_checked;
    wait (visits_checked - taken == 200);
    in_throughput = 1'b0;
    host_mode = HostIdle;
    ready_mode = ReadyAlways;
    wait_drained(1'b1);

    // Latency of the same visits one at a time
    measure_latency   = 1'b1;
    visit_gap_percent = 95;
    for (int j = 0; j < 50; j++) send_q.push_back(slow_visit());
    wait_drained();
    measure_latency = 1'b0;
  endtask

  // Directed slews with their results worked by hand from the slew rule. The
  // visits are full rate on a clean ring, 1 to 8 blocks behind the fill, with
  // the carrier still so that a span moves only the code.
  typedef struct {
    string name;
    int len;
    int dlen;
    int slen;
    int chip;
    logic [31:0] frac;
    int sec;
    logic [31:0] epoch;
    int skipped;
    logic [31:0] slew;
    int ahead;
    logic [31:0] code_rate;
    int want_chip;
    logic [31:0] want_frac;
    int want_sec;
    logic [31:0] want_epoch;
    int want_skipped;
    bit new_epoch;
    bit want_span;
  } slew_case_t;

  function automatic visit_t slew_case_visit(slew_case_t c, longint block);
    visit_t v;
    hand_t  h;
    v = random_visit(ring, part);
    v.init = 1'b0;
    v.short_group = 1'b0;
    v.tick = 1'b0;
    v.cfg.decim = 1'b0;
    v.cfg.prim_len_m1 = ChipW'(c.len - 1);
    v.cfg.dump_len_m1 = ChipW'(c.dlen - 1);
    v.cfg.sec_len_m1 = SecW'(c.slen - 1);
    v.cfg.taps_n = TapsW'(3);
    v.ctl.code_rate = CodeRateW'(c.code_rate);
    v.ctl.carr_rate = '0;
    v.ctl.carr_pending = 1'b0;
    v.ctl.slew_pending = 1'b1;
    v.ctl.slew = c.slew;
    v.block = block_t'(block);
    v.nco.next_block = block_t'(block - c.ahead);
    v.nco.carr_freq = '0;
    v.nco.code_chip = ChipW'(c.chip);
    v.nco.code_frac = c.frac;
    v.nco.sec_index = SecW'(c.sec);
    v.nco.epoch = c.epoch;
    v.nco.skipped = SkippedW'(c.skipped);
    v.nco.taps_n = TapsW'(2);
    v.nco.epoch_invalid = 1'b0;
    v.nco.epoch_sat = 1'b1;
    v.nco.epoch_span = 1'b0;

    h.name = c.name;
    h.nco = v.nco;
    h.nco.code_chip = ChipW'(c.want_chip);
    h.nco.code_frac = c.want_frac;
    h.nco.sec_index = SecW'(c.want_sec);
    h.nco.epoch = c.want_epoch;
    h.nco.skipped = SkippedW'(c.want_skipped);
    h.nco.epoch_invalid = 1'b1;
    h.nco.epoch_span = c.want_span;
    if (c.new_epoch) begin
      h.nco.acc = '0;
      h.nco.epoch_sat = 1'b0;
      h.nco.taps_n = TapsW'(3);
    end
    hand_q.push_back(h);
    return v;
  endfunction

  task automatic run_slew_cases();
    slew_case_t cases[$];
    longint fill;

    // Fields as in slew_case_t: lengths, state, slew, blocks ahead, rate, the
    // worked state, new epoch and span flag

    // Over a period end and back (the worked example of the slew rule)
    cases.push_back('{"forward over a period end", 64, 64, 8, 60, 32'h0, 3, 100, 0, 32'h0008_8000,
                    0, 0, 4, 32'h8000_0000, 4, 101, 1, 1, 0});
    cases.push_back('{"back over a period start", 64, 64, 8, 4, 32'h8000_0000, 4, 101, 0,
                    32'hFFF7_8000, 0, 0, 60, 32'h0, 3, 100, 0, 1, 0});

    // Over an epoch boundary inside a period, and back to below epoch zero
    cases.push_back('{"forward over an epoch boundary", 128, 32, 4, 30, 32'h4000_0000, 1, 7, 2,
                    32'h0003_0000, 0, 0, 33, 32'h4000_0000, 1, 8, 3, 1, 0});
    cases.push_back('{"back over an epoch boundary", 128, 32, 4, 65, 32'h0, 2, 0, 0, 32'hFFFE_C000,
                    0, 0, 63, 32'hC000_0000, 2, 32'hFFFF_FFFF, 0, 1, 0});

    // Thousands of chips with L = 64 and D = 32: 78 periods and 156 epochs
    cases.push_back('{"forward over 78 periods", 64, 32, 5, 10, 32'h0, 0, 1000, 0, 32'h1388_8000, 0,
                    0, 18, 32'h8000_0000, 3, 1156, 156, 1, 0});
    cases.push_back('{"back over 78 periods", 64, 32, 5, 18, 32'h8000_0000, 3, 1156, 4,
                    32'hEC77_8000, 0, 0, 10, 32'h0, 0, 1000, 4, 1, 0});
    cases.push_back('{"forward over 78 periods, count saturates", 64, 32, 5, 10, 32'h0, 0, 1000,
                    65500, 32'h1388_8000, 0, 0, 18, 32'h8000_0000, 3, 1156, 65535, 1, 0});

    // Exactly the distance to a boundary, and back onto an epoch start or one
    // step (2^-16 chip) past it
    cases.push_back('{"lands on an epoch boundary", 64, 32, 3, 29, 32'h4000_0000, 2, 5, 0,
                    32'h0002_C000, 0, 0, 32, 32'h0, 2, 6, 1, 1, 0});
    cases.push_back('{"lands on a period end", 64, 32, 3, 61, 32'h4000_0000, 2, 5, 0, 32'h0002_C000,
                    0, 0, 0, 32'h0, 0, 6, 1, 1, 0});
    cases.push_back('{"back onto its own epoch start", 64, 32, 3, 33, 32'h8000_0000, 2, 5, 0,
                    32'hFFFE_8000, 0, 0, 32, 32'h0, 2, 5, 0, 0, 0});
    cases.push_back('{"back one step past its epoch start", 64, 32, 3, 33, 32'h8000_0000, 2, 5, 0,
                    32'hFFFE_7FFF, 0, 0, 31, 32'hFFFF_0000, 2, 4, 0, 1, 0});
    cases.push_back('{"back one step past a period start", 64, 32, 3, 0, 32'h0, 0, 5, 0,
                    32'hFFFF_FFFF, 0, 0, 63, 32'hFFFF_0000, 2, 4, 0, 1, 0});

    // On a no-op visit, and after a span in the same visit. The span of 14
    // blocks at one chip a block crosses chip 32 (epoch 10, one skipped),
    // and a slew of 40 chips either way then crosses a period end.
    cases.push_back('{"forward on a no-op visit", 64, 64, 8, 60, 32'h0, 3, 100, 0, 32'h0008_8000,
                    -3, 0, 4, 32'h8000_0000, 4, 101, 1, 1, 0});
    cases.push_back('{"back on a no-op visit", 64, 64, 8, 4, 32'h8000_0000, 4, 101, 0,
                    32'hFFF7_8000, -1, 0, 60, 32'h0, 3, 100, 0, 1, 0});
    cases.push_back('{"forward after a span", 64, 32, 5, 20, 32'h0, 1, 9, 0, 32'h0028_0000, 14,
                    32'h0100_0000, 10, 32'h0, 2, 11, 2, 1, 1});
    cases.push_back('{"back after a span", 64, 32, 5, 20, 32'h0, 1, 9, 0, 32'hFFD8_0000, 14,
                    32'h0100_0000, 58, 32'h0, 0, 8, 1, 1, 1});

    wait_drained();
    fill = pick_fill(1'b0);
    ring.build(fill);
    blk_tag  = ring.tag;
    blk_void = ring.voided;
    show_fill();
    ready_mode = ReadyAlways;
    host_mode = HostIdle;
    visit_gap_percent = 0;
    cross_check_on = 1'b1;
    foreach (cases[k]) send_q.push_back(slew_case_visit(cases[k], fill - 1 - k % 8));
    wait_drained();
    if (hand_q.size() != 0) fail("slew cases left unchecked");
  endtask

  function automatic void require(string name, longint count, longint minimum);
    $display("  %-28s %0d", name, count);
    if (count < minimum) fail($sformatf("%s: %0d, need at least %0d", name, count, minimum));
  endfunction

  initial begin
    void'($value$plusargs("batches=%d", num_batches));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    mem = new();
    ring = new();
    engine = new(mem, ring);
    part = '0;
    part.code_split = (CodeAddrW + 1)'(16384);
    engine.part = part;
    visit_valid = 1'b0;
    prep_ready = 1'b0;
    code_req_valid = 1'b0;
    search_req_valid = 1'b0;
    set_ring(pick_fill(1'b0));

    // Reset from time zero, with an edge so that the flops see it
    #1;
    rst_n = 1'b0;
    #(3 * HalfPeriod + 1234);
    rst_n = 1'b1;
    fill_memory();
    if (!$test$plusargs("no_slew_cases")) run_slew_cases();

    for (int index = 0; index < num_batches; index++) begin
      int choice;
      if (index % 100 == 50) begin
        // New partition and fresh code words, with no visit in flight
        choice = roll(4);
        case (choice)
          0: part.code_split = '0;
          1: part.code_split = (CodeAddrW + 1)'(CodeWords);
          default: part.code_split = (CodeAddrW + 1)'($urandom_range(CodeWords));
        endcase
        engine.part = part;
        host_mode   = HostChange;
        host_rate   = 90;
        repeat (2000) @(posedge clk);
        host_mode = HostIdle;
        wait_drained();
      end
      run_batch(index);
      if (index % 100 == 30) run_late_rounds();
    end
    run_wrap_reports();
    part.code_split = (CodeAddrW + 1)'(16384);
    engine.part = part;
    lost_on = 1'b0;
    run_throughput();

    $display("%0d cycles, %0d errors", cycle, errors);
    require("visits checked", visits_checked, num_batches);
    require("cross-checked with the model", cross_checked, num_batches);
    require("skipped counts checked", skips_checked, 100);
    require("host reads checked", host_reads_checked, 1000);
    require("host writes", host_writes, CodeWords);
    require("search reads checked", search_reads_checked, 100);
    require("resets", resets, 10);
    require("first-cycle visits", first_cycle_visits, 1);
    require("first-cycle host accesses", first_cycle_host, 1);
    require("compute visits", cover_compute, 100);
    require("no-op visits", cover_noop, 50);
    require("void visits", cover_void, 50);
    require("void visits over a boundary", cover_void_boundary, 1);
    require("short visits", cover_short, 30);
    require("short visits of one block", cover_short_one, 5);
    require("short void visits", cover_short_void, 1);
    require("commands on no-op visits", cover_noop_command, 10);
    require("one-block spans", cover_span_one, 10);
    require("spans of 2^20 blocks or more", cover_span_big, 10);
    require("spans past 2^24 blocks", cover_span_wrap24, 5);
    require("spans inside one epoch", cover_span_no_boundary, 10);
    require("spans ending on a boundary", cover_span_on_boundary, 1);
    require("saturated skip counts", cover_skipped_saturated, 5);
    require("slews", cover_slew, 50);
    require("slew cases checked", slew_cases_checked, 16);
    require("slews forward over a boundary", cover_slew_forward, 30);
    require("slews back over a boundary", cover_slew_back, 30);
    require("slews over several epochs", cover_slew_many, 20);
    require("slews forward over a period end", cover_slew_period, 20);
    require("slews back over a period start", cover_slew_period_back, 20);
    require("slews onto a boundary", cover_slew_on_boundary, 5);
    require("slews over a boundary after a span", cover_slew_after_span, 5);
    require("no-op slews over a boundary", cover_slew_noop_cross, 5);
    require("carrier commands", cover_carrier, 50);
    require("init on a boundary", cover_init_valid, 5);
    require("init off a boundary", cover_init_invalid, 5);
    require("windows across the code end", cover_window_wrap, 20);
    require("windows from chip zero", cover_chip_zero, 10);
    require("two words after the wrap", cover_window_two_after, 20);
    require("three words before the wrap", cover_window_three_before, 20);
    require("secondary wrap", cover_sec_wrap, 20);
    require("reads outside the partition", cover_outside, 10);
    require("decimated visits", cover_decim, 100);
    require("block numbers at the wrap", cover_block_wrap, 5);
    require("oldest readable block", cover_ring_edge, 10);
    require("overrun reports", cover_report, 20);
    require("overwritten blocks already reported", cover_report_repeat, 20);
    require("reports of a slot void later", cover_report_void_slot, 3);
    require("late rounds", cover_late_round, 10);
    require("late rounds with a void slot", cover_late_void, 2);
    require("lost posts reported", lost_reports, 20);
    if (lost_q.size() != 0) fail($sformatf("lost post of block %h not reported", lost_q[0]));
    require("late blocks across the wrap", cover_wrap_reports, 40);
    require("returning block numbers", cover_returning_block, 4);
    $display("  %-28s %0d", "overrun reports checked", reports_seen);
    if (reports_seen != reports_expected) fail("overrun reports missing");
    require("throughput takes", consumer_takes, 200);
    $display("  %-28s %0d", "throughput waits", consumer_waits);
    if (consumer_waits != 0) fail("the compute side waited for a preparation");
    $display("  %-28s %0d (mean %0.1f)", "max latency", max_latency,
             latency_count != 0 ? real'(latency_sum) / latency_count : 0.0);
    if (latency_count == 0 || max_latency > LatencyTarget) fail("latency target missed");
    $display("  %-28s %0d", "max host wait", max_host_wait);
    if (max_host_wait >= HostWaitBound) fail("host request starved");
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
