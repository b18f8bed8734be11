// Unit testbench of the correlator engine against the reference model
module tb_corr;
  import sx_pkg::*;
  import sx_ref_pkg::*;
  import sx_signal_pkg::*;
  import tb_corr_pkg::*;

  localparam int ClockPeriod = 1746;
  localparam longint Watchdog = 64'd6_000_000;
  localparam int CodeSplit = 12288;
  localparam int ZeroWords = 0;
  localparam int OneWords = 64;
  localparam int ScratchWords = 12000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Engine ports
  part_t part;
  logic visit_valid;
  logic visit_ready;
  visit_t visit;
  logic [RingBlocks-1:0][BlockTagW-1:0] blk_tag;
  logic [RingBlocks-1:0] blk_void;
  block_t fill_block;
  logic raw_rd_en;
  logic [RawAddrW-1:0] raw_rd_addr;
  logic [RawWordW-1:0] raw_rd_data;
  logic dec_rd_en;
  logic [DecAddrW-1:0] dec_rd_addr;
  logic [DecWordW-1:0] dec_rd_data;
  logic nco_wr_valid;
  chan_t nco_wr_chan;
  nco_t nco_wr_data;
  logic dump_valid;
  dump_t dump;
  logic tick_valid;
  tick_latch_t tick;
  logic code_req_valid;
  logic code_req_ready;
  logic code_req_we;
  logic [CodeAddrW-1:0] code_req_addr;
  logic [31:0] code_req_wdata;
  logic code_rsp_valid;
  logic [31:0] code_rsp_rdata;
  logic search_req_valid;
  logic search_req_ready;
  logic [CodeAddrW-1:0] search_req_addr;
  logic search_rsp_valid;
  logic overrun_valid;
  block_t overrun_block;
  logic [31:0] search_rsp_rdata;

  sx_corr dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .part_i(part),
      .visit_valid_i(visit_valid),
      .visit_ready_o(visit_ready),
      .visit_i(visit),
      .blk_tag_i(blk_tag),
      .blk_void_i(blk_void),
      .fill_block_i(fill_block),
      .lost_valid_i(1'b0),
      .lost_block_i('0),
      .raw_rd_en_o(raw_rd_en),
      .raw_rd_addr_o(raw_rd_addr),
      .raw_rd_data_i(raw_rd_data),
      .dec_rd_en_o(dec_rd_en),
      .dec_rd_addr_o(dec_rd_addr),
      .dec_rd_data_i(dec_rd_data),
      .nco_wr_valid_o(nco_wr_valid),
      .nco_wr_chan_o(nco_wr_chan),
      .nco_wr_data_o(nco_wr_data),
      .dump_valid_o(dump_valid),
      .dump_o(dump),
      .tick_valid_o(tick_valid),
      .tick_o(tick),
      .code_req_valid_i(code_req_valid),
      .code_req_ready_o(code_req_ready),
      .code_req_we_i(code_req_we),
      .code_req_addr_i(code_req_addr),
      .code_req_wdata_i(code_req_wdata),
      .code_rsp_valid_o(code_rsp_valid),
      .code_rsp_rdata_o(code_rsp_rdata),
      .search_req_valid_i(search_req_valid),
      .search_req_ready_o(search_req_ready),
      .search_req_addr_i(search_req_addr),
      .search_rsp_valid_o(search_rsp_valid),
      .search_rsp_rdata_o(search_rsp_rdata),
      .overrun_valid_o   (overrun_valid),
      .overrun_block_o   (overrun_block)
  );

  // Ring memories, read data the cycle after the enable
  logic [RawWordW-1:0] raw_mem[RawRingWords];
  logic [DecWordW-1:0] dec_mem[DecRingWords];

  always_ff @(posedge clk) begin
    if (raw_rd_en) raw_rd_data <= raw_mem[raw_rd_addr];
    if (dec_rd_en) dec_rd_data <= dec_mem[dec_rd_addr];
  end

  // Model and bench state
  sx_ref_code_mem code_mem;
  tb_ring ring;
  sx_ref_engine engine;
  sx_signal sig;
  tb_visit pending[$];
  tb_visit in_flight[$];
  tb_expect expect_of[NumChannels];
  tb_expect seen_of[NumChannels];
  bit recording;
  nco_t last_nco[NumChannels];
  bit busy[NumChannels];
  gen_t generation[NumChannels];
  int phase_of[NumChannels];
  bit short_next[NumChannels];
  bit void_plan[longint];
  int seed;
  bit trace;
  int errors;
  int checks;
  longint cycle;
  longint next_block;
  longint round_next;
  bit driving;
  int idle_percent;
  longint last_accept;
  int back_to_back;
  int max_interval;
  int count_nco;
  int count_dump;
  int count_tick;
  int count_code;
  int count_search;
  int count_saturated;
  int count_span_dumps;
  int count_noop;
  int count_void;
  int count_two_dumps;
  int count_skipped_dumps;
  int count_short;

  typedef struct {
    bit we;
    int addr;
    bit [31:0] data;
  } code_op_t;

  code_op_t code_ops[$];
  code_op_t code_wait[$];
  bit code_driving;
  int search_ops[$];
  bit [31:0] search_wait[$];
  bit search_driving;
  int search_percent;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // Output checks
  function automatic void check_outputs();
    tb_expect e;
    if (nco_wr_valid) begin
      e = expect_of[nco_wr_chan];
      checks++;
      count_nco++;
      if (e.nco.size() == 0) fail($sformatf("nco_wr for channel %0d without a visit", nco_wr_chan));
      else begin
        nco_t expected;
        expected = e.nco.pop_front();
        if (nco_wr_data !== expected)
          fail($sformatf(
               "nco_wr channel %0d\n  expected %s\n  observed %s",
               nco_wr_chan,
               nco_fields(
                   expected
               ),
               nco_fields(
                   nco_wr_data
               )
               ));
      end
      last_nco[nco_wr_chan] = nco_wr_data;
      if (recording) seen_of[nco_wr_chan].nco.push_back(nco_wr_data);
      busy[nco_wr_chan] = 1'b0;
      foreach (in_flight[k])
      if (in_flight[k].ch.chan == int'(nco_wr_chan)) begin
        in_flight.delete(k);
        break;
      end
    end

    if (dump_valid) begin
      e = expect_of[dump.chan];
      checks++;
      count_dump++;
      if (recording) seen_of[dump.chan].dump.push_back(dump);
      if (e.dump.size() == 0) fail($sformatf("unexpected dump %s", dump_fields(dump)));
      else begin
        dump_t expected;
        expected = e.dump.pop_front();
        if (dump !== expected)
          fail($sformatf(
               "dump channel %0d (trk %h/%h freq %h/%h rate %h/%h)\n  expected %s\n  observed %s",
               dump.chan,
               expected.trk,
               dump.trk,
               expected.carr_freq,
               dump.carr_freq,
               expected.code_rate,
               dump.code_rate,
               dump_fields(
                   expected
               ),
               dump_fields(
                   dump
               )
               ));
      end
    end

    if (tick_valid) begin
      e = expect_of[tick.chan];
      checks++;
      count_tick++;
      if (recording) seen_of[tick.chan].tick.push_back(tick);
      if (e.tick.size() == 0) fail($sformatf("unexpected tick latch %s", tick_fields(tick)));
      else begin
        tick_latch_t expected;
        bit same;
        expected = e.tick.pop_front();
        if (trace) $display("trace: tick %s observed inv %0d", tick_fields(expected), tick.invalid);
        // Only the channel, client and flag of an invalid latch are defined
        if (expected.invalid)
          same = tick.chan == expected.chan && tick.client == expected.client && tick.invalid;
        else same = tick === expected;
        if (!same)
          fail($sformatf(
               "tick latch\n  expected %s\n  observed %s", tick_fields(expected), tick_fields(tick)
               ));
      end
    end

    if (code_rsp_valid) begin
      checks++;
      count_code++;
      if (code_wait.size() == 0) fail("code response without a request");
      else begin
        code_op_t op;
        op = code_wait.pop_front();
        if (!op.we && code_rsp_rdata !== op.data)
          fail($sformatf(
               "code read word %0d expected %h observed %h", op.addr, op.data, code_rsp_rdata));
      end
    end

    if (search_rsp_valid) begin
      checks++;
      count_search++;
      if (search_wait.size() == 0) fail("search response without a request");
      else begin
        bit [31:0] expected;
        expected = search_wait.pop_front();
        if (search_rsp_rdata !== expected)
          fail($sformatf("search read expected %h observed %h", expected, search_rsp_rdata));
      end
    end
  endfunction

  function automatic nco_t random_nco();
    nco_t n;
    for (int k = 0; k < $bits(nco_t); k += 32) n[k+:32] = $urandom();
    return n;
  endfunction

  // Visit issue in the role of the scheduler
  function automatic void drive_visit();
    tb_visit t;
    if (driving && visit_ready) begin
      t = pending.pop_front();
      busy[t.ch.chan] = 1'b1;
      in_flight.push_back(t);
      t.ch.nco = t.expected.nco;
      expect_of[t.ch.chan].nco.push_back(t.expected.nco);
      foreach (t.expected.dumps[k]) begin
        expect_of[t.ch.chan].dump.push_back(t.expected.dumps[k].d);
        if (t.expected.dumps[k].d.span) count_span_dumps++;
        if (t.expected.dumps[k].d.saturated) count_saturated++;
      end
      if (t.expected.dumps.size() > 1) count_two_dumps++;
      foreach (t.expected.dumps[k]) if (t.expected.dumps[k].d.skipped != 0) count_skipped_dumps++;
      if (t.v.short_group) count_short++;
      if (t.expected.tick_valid) expect_of[t.ch.chan].tick.push_back(t.expected.tick);
      if (trace)
        $display(
            "trace: cycle %0d accept chan %0d client %0d block %0d init %0d tick %0d/%0d mode %s nb %0d dumps %0d",
            cycle,
            t.v.chan,
            t.v.client,
            t.v.block,
            t.v.init,
            t.v.tick,
            t.v.tick_offset,
            t.expected.mode.name(),
            t.v.nco.next_block,
            t.expected.dumps.size()
        );
      if (trace)
        $display(
            "trace: visit %h ring fill %0d void %h tags %h", t.v, fill_block, blk_void, blk_tag
        );
      if (t.expected.mode == VisitNoop) count_noop++;
      if (t.expected.mode == VisitVoid) count_void++;
      if (last_accept >= 0 && t.drive_cycle == last_accept) begin
        back_to_back++;
        if (int'(cycle - last_accept) > max_interval) max_interval = int'(cycle - last_accept);
      end
      last_accept = cycle;
      visit_valid <= 1'b0;
      driving = 1'b0;
    end

    if (!driving && pending.size() > 0 && !busy[pending[0].ch.chan] && ($urandom_range(
            99
        ) >= idle_percent)) begin
      t = pending[0];
      t.v.nco = t.v.init ? random_nco() : last_nco[t.ch.chan];
      t.expected = engine.visit(t.v);
      // Back to back only when driven in the cycle of the previous accept
      t.drive_cycle = cycle;
      visit <= t.v;
      visit_valid <= 1'b1;
      driving = 1'b1;
    end
  endfunction

  function automatic void drive_code();
    code_op_t op;
    if (code_driving && code_req_ready) begin
      op = code_ops.pop_front();
      if (op.we) code_mem.write(op.addr, op.data);
      else op.data = code_mem.read(op.addr);
      code_wait.push_back(op);
      code_req_valid <= 1'b0;
      code_driving = 1'b0;
    end
    if (!code_driving && code_ops.size() > 0) begin
      op = code_ops[0];
      code_req_valid <= 1'b1;
      code_req_we <= op.we;
      code_req_addr <= CodeAddrW'(op.addr);
      code_req_wdata <= op.data;
      code_driving = 1'b1;
    end
  endfunction

  // Search reads avoid the scratch words, which the host may be writing
  function automatic void drive_search();
    int addr;
    if (search_driving && search_req_ready) begin
      addr = search_ops.pop_front();
      search_wait.push_back(code_mem.read(addr));
      search_req_valid <= 1'b0;
      search_driving = 1'b0;
    end
    if (!search_driving && search_percent > 0 && $urandom_range(999) < search_percent) begin
      addr = int'($urandom_range(CodeWords - 1));
      if (addr >= ScratchWords && addr < CodeSplit) addr = addr - 1000;
      search_ops.push_back(addr);
    end
    if (!search_driving && search_ops.size() > 0) begin
      search_req_valid <= 1'b1;
      search_req_addr  <= CodeAddrW'(search_ops[0]);
      search_driving = 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid <= 1'b0;
      code_req_valid <= 1'b0;
      search_req_valid <= 1'b0;
      driving = 1'b0;
      code_driving = 1'b0;
      search_driving = 1'b0;
    end else begin
      cycle++;
      if (cycle > Watchdog) begin
        fail("watchdog expired");
        $finish;
      end
      check_outputs();
      drive_visit();
      drive_code();
      drive_search();
    end
  end

  // Nothing is accepted or produced in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (visit_ready !== 1'b0 || code_req_ready !== 1'b0 || search_req_ready !== 1'b0)
        fail("a ready output is high in reset");
      if (nco_wr_valid !== 1'b0 || dump_valid !== 1'b0 || tick_valid !== 1'b0 ||
          code_rsp_valid !== 1'b0 || search_rsp_valid !== 1'b0)
        fail("a valid output is high in reset");
    end else begin
      if ($isunknown(
              {
                visit_ready,
                nco_wr_valid,
                dump_valid,
                tick_valid,
                code_req_ready,
                code_rsp_valid,
                search_req_ready,
                search_rsp_valid,
                raw_rd_en,
                dec_rd_en
              }
          ))
        fail("control output unknown");
    end
  end

  // Sequence helpers
  task automatic request(sx_ref_channel ch, longint block, bit with_tick = 1'b0,
                         int tick_offset = 0, bit short_group = 1'b0);
    tb_visit t;
    // Visits name only blocks at least two behind the block being filled
    while (next_block <= block + 1) write_block(next_block);
    t = new(ch, block, with_tick, tick_offset, short_group);
    // The scheduler's context read clears the pending bits
    ch.ctl.carr_pending = 1'b0;
    ch.ctl.slew_pending = 1'b0;
    for (longint b = t.first_block; b <= t.last_block; b++)
      if (ring.aliased(b)) begin
        $display("note: visit of channel %0d at block %0d skipped, its tag is aliased", ch.chan,
                 block);
        return;
      end
    pending.push_back(t);
    ch.first_visit = 1'b0;
  endtask

  // Outstanding visits stay within 14 blocks of the block being filled
  function automatic bit holds_ring(longint b);
    foreach (pending[k]) if (pending[k].first_block < b - 13) return 1'b1;
    foreach (in_flight[k]) if (in_flight[k].first_block < b - 13) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit quiet();
    if (pending.size() > 0 || in_flight.size() > 0 || code_ops.size() > 0 ||
        code_wait.size() > 0 || search_ops.size() > 0 || search_wait.size() > 0)
      return 1'b0;
    foreach (expect_of[c])
    if (expect_of[c].nco.size() > 0 || expect_of[c].dump.size() > 0 || expect_of[c].tick.size() > 0)
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(string where);
    longint limit;
    int keep_search;
    keep_search = search_percent;
    search_percent = 0;
    limit = cycle + 200_000;
    while (!quiet() && cycle < limit) @(posedge clk);
    if (!quiet()) begin
      fail($sformatf(
           "%s: outputs missing (%0d pending, %0d in flight)",
           where,
           pending.size(),
           in_flight.size()
           ));
      foreach (expect_of[c]) begin
        if (expect_of[c].nco.size() > 0)
          $display(
              "  channel %0d still expects %0d nco writes, %0d dumps, %0d ticks",
              c,
              expect_of[c].nco.size(),
              expect_of[c].dump.size(),
              expect_of[c].tick.size()
          );
        expect_of[c].nco.delete();
        expect_of[c].dump.delete();
        expect_of[c].tick.delete();
      end
      pending.delete();
      in_flight.delete();
      foreach (busy[c]) busy[c] = 1'b0;
    end
    repeat (50) @(posedge clk);
    search_percent = keep_search;
  endtask

  function automatic bit [RawWordW-1:0] raw_word(longint first);
    bit [RawWordW-1:0] w;
    for (int lane = 0; lane < LanesPerWord; lane++) w[8*lane+:8] = ring.raw(first + lane);
    return w;
  endfunction

  function automatic bit [DecWordW-1:0] dec_word(longint first);
    bit [DecWordW-1:0] w;
    for (int lane = 0; lane < LanesPerWord; lane++) w[12*lane+:12] = ring.dec(first + lane);
    return w;
  endfunction

  // Write block b into its slot; block b + 1 is then being filled in the next slot
  task automatic write_block(longint b, bit void_flag = 1'b0);
    int slot;
    int next_slot;
    bit [BlockW-1:0] number;
    slot = int'(b % RingBlocks);
    next_slot = int'((b + 1) % RingBlocks);
    while (holds_ring(b)) @(posedge clk);
    @(negedge clk);
    for (longint k = b * BlockSamples; k < (b + 1) * BlockSamples; k++) ring.set(k, sig.sample(k));
    for (int k = 0; k < BlockSamples / LanesPerWord; k++)
      raw_mem[slot*32+k] = raw_word(b * BlockSamples + k * LanesPerWord);
    for (int k = 0; k < BlockSamples / 4 / LanesPerWord; k++)
      dec_mem[(slot*8+k)%DecRingWords] = dec_word(b * 64 + k * LanesPerWord);
    number = BlockW'(b);
    blk_tag[slot] = number[11:4];
    if (void_plan.exists(b)) begin
      void_flag = 1'b1;
      void_plan.delete(b);
    end
    blk_void[slot] = void_flag;
    ring.tag[slot] = number[11:4];
    ring.void_slot[slot] = void_flag;
    ring.slot_block[slot] = b;
    number = BlockW'(b + 1);
    blk_tag[next_slot] = number[11:4];
    blk_void[next_slot] = 1'b1;
    ring.tag[next_slot] = number[11:4];
    ring.void_slot[next_slot] = 1'b1;
    ring.slot_block[next_slot] = b + 1;
    fill_block = BlockW'(b + 1);
    ring.fill = b + 1;
    if (b > 64) ring.forget_before((b - 64) * BlockSamples);
    sig.release_before((b - 4) * BlockSamples);
    next_block = b + 1;
  endtask

  task automatic write_blocks(int count);
    repeat (count) write_block(next_block);
  endtask

  // Move the ring far ahead, as after a long gap
  task automatic jump_ring(longint to_block);
    wait_quiet("jump");
    sig = new(SigRandom, longint'(seed) * 977 + longint'(to_block));
    next_block = to_block;
  endtask

  function automatic bit [31:0] bits32(longint value);
    return 32'(value);
  endfunction

  // Channel set up through its page, as the host would
  function automatic sx_ref_channel make_channel(
      int chan, bit client, bit decim, bit boc, int len, int dump_len, int sec_len, int prim_base,
      int data_base, int sec_base, int init_chip, int init_sec, bit [31:0] init_frac,
      bit [31:0] init_carr, longint start, int taps, longint freq, int rate, bit [31:0] code_rate,
      bit rec_raw = 1'b1);
    sx_ref_channel ch;
    bit ok;
    ch = new(chan, client);
    ok = 1'b1;
    ok &= ch.write_reg(RegMode, {29'd0, decim, 1'b0, boc});
    ok &= ch.write_reg(RegPrim, {2'd0, 14'(len - 1), 1'b0, 15'(prim_base)});
    ok &= ch.write_reg(RegData, {17'd0, 15'(data_base)});
    ok &= ch.write_reg(RegSec, {4'd0, 12'(sec_len - 1), 1'b0, 15'(sec_base)});
    ok &= ch.write_reg(RegDump, {18'd0, 14'(dump_len - 1)});
    ok &= ch.write_reg(RegInitCode, {4'd0, 12'(init_sec), 2'd0, 14'(init_chip)});
    ok &= ch.write_reg(RegInitFrac, init_frac);
    ok &= ch.write_reg(RegInitCarr, init_carr);
    ok &= ch.write_reg(RegStart, bits32(start));
    ok &= ch.write_reg(RegTrack, {23'd0, rec_raw, 5'd1, 3'(taps)});
    ok &= ch.write_reg(RegFreqLo, bits32(freq));
    ok &= ch.write_reg(RegFreqHi, {16'd0, 16'(freq >>> 32)});
    ok &= ch.write_reg(RegRate, bits32(rate));
    ok &= ch.write_reg(RegCodeRate, code_rate);
    if (!ok) fail($sformatf("bench: channel %0d page write refused", chan));
    if (!sx_ref_admission::cfg_ok(ch.cfg, ch.ctl))
      fail($sformatf("bench: channel %0d outside the engine limits", chan));
    generation[chan] = generation[chan] + 1'b1;
    ch.enabled(generation[chan]);
    return ch;
  endfunction

  // Visit every channel for the blocks in order, as the scheduler's rounds do
  function automatic bit due(sx_ref_channel ch, longint b);
    return !ch.cfg.decim || (b % 4 == longint'(phase_of[ch.chan]));
  endfunction

  // Rounds carry on from the last block they visited unless the ring has moved on
  function automatic longint round_block();
    return (round_next >= next_block - 1) ? round_next : next_block;
  endfunction

  task automatic rounds(sx_ref_channel chans[$], int blocks, int tick_percent = 0);
    longint b;
    repeat (blocks) begin
      b = round_block();
      round_next = b + 1;
      foreach (chans[k]) begin
        if (due(chans[k], b)) begin
          bit with_tick;
          int offset;
          with_tick = $urandom_range(99) < tick_percent;
          offset = chans[k].cfg.decim ? 4 * $urandom_range(255) : $urandom_range(255);
          request(chans[k], b, with_tick, offset, short_next[chans[k].chan]);
          short_next[chans[k].chan] = 1'b0;
        end
      end
      while (next_block <= b) write_block(next_block);
    end
  endtask

  // Host code memory access
  task automatic code_write(int addr, bit [31:0] data);
    code_op_t op;
    op.we   = 1'b1;
    op.addr = addr;
    op.data = data;
    code_ops.push_back(op);
  endtask

  task automatic code_read(int addr);
    code_op_t op;
    op.we   = 1'b0;
    op.addr = addr;
    op.data = '0;
    code_ops.push_back(op);
  endtask

  task automatic load_code_memory();
    for (int w = 0; w < int'(CodeWords); w++) begin
      bit [31:0] data;
      data = $urandom();
      if (w >= ZeroWords && w < ZeroWords + 64) data = '0;
      if (w >= OneWords && w < OneWords + 64) data = '1;
      code_write(w, data);
    end
    wait_quiet("code load");
    for (int k = 0; k < 200; k++) code_read(int'($urandom_range(CodeWords - 1)));
    wait_quiet("code readback");
  endtask

  // Satellite whose primary code is the code memory at a global word
  function automatic sx_sat sat_from_memory(int global_base, int len, bit boc, real chip_at_zero,
                                            real doppler);
    sx_sat s;
    s = new();
    s.code = new[len];
    foreach (s.code[j]) s.code[j] = code_mem.word[global_base+j/32][j%32];
    s.boc = boc;
    s.code_phase = chip_at_zero;
    s.doppler = doppler;
    s.cn0 = 50.0;
    return s;
  endfunction

  // Code rate word of a chip rate with Doppler
  function automatic bit [31:0] rate_word(real doppler);
    return 32'(longint'(ChipRate * (1.0 + doppler / CarrierL1) / SampleRate * 4294967296.0));
  endfunction

  function automatic longint freq_word(real hz);
    return longint'(hz / SampleRate * 281474976710656.0);
  endfunction

  `include "tb_corr_cases.svh"

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    code_mem = new();
    ring = new();
    engine = new(code_mem, ring);
    foreach (expect_of[c]) begin
      expect_of[c] = new();
      seen_of[c] = new();
      busy[c] = 1'b0;
      generation[c] = '0;
      phase_of[c] = 3;
      last_nco[c] = '0;
    end
    errors = 0;
    checks = 0;
    recording = 1'b0;
    cycle = 0;
    last_accept = -1;
    idle_percent = 0;
    search_percent = 0;
    next_block = 1000;
    round_next = 0;
    sig = new(SigRandom, longint'(seed));

    part = '0;
    part.locked = 1'b1;
    part.chan_split = 8'd64;
    part.quota0 = 9'd188;
    part.quota1 = 9'd188;
    part.code_split = 16'(CodeSplit);
    engine.part = part;

    visit = '0;
    visit_valid = 1'b0;
    code_req_valid = 1'b0;
    code_req_we = 1'b0;
    code_req_addr = '0;
    code_req_wdata = '0;
    search_req_valid = 1'b0;
    search_req_addr = '0;
    blk_tag = '1;
    blk_void = '1;
    fill_block = '0;
    foreach (raw_mem[k]) raw_mem[k] = '0;
    foreach (dec_mem[k]) dec_mem[k] = '0;

    // Assert the reset with an edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    load_code_memory();
    run_cases();

    wait_quiet("end");
    repeat (200) @(posedge clk);
    $display("checks %0d: nco %0d, dumps %0d, ticks %0d, code %0d, search %0d", checks, count_nco,
             count_dump, count_tick, count_code, count_search);
    $display(
        "coverage: span dumps %0d, skipped counts %0d, saturated dumps %0d, no-op %0d, void %0d, short %0d",
        count_span_dumps, count_skipped_dumps, count_saturated, count_noop, count_void,
        count_short);
    if (count_two_dumps != 0) fail($sformatf("%0d visits with two dumps", count_two_dumps));
    $display("throughput: %0d back-to-back visits, longest interval %0d cycles", back_to_back,
             max_interval);
    if (max_interval > int'(VisitCycles))
      fail($sformatf("visit interval %0d cycles is over %0d", max_interval, VisitCycles));
    // The full run must reach every condition the directed cases aim at
    if (!$test$plusargs("case=")) begin
      if (back_to_back < 100) fail("too few back-to-back visits to measure the visit rate");
      if (count_span_dumps == 0 || count_saturated == 0 || count_noop == 0 || count_void == 0 ||
          count_skipped_dumps == 0 || count_short < 6)
        fail("a directed case did not reach its condition");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("ERROR: test failed with %0d errors after %0d checks", errors, checks);
    $finish;
  end

endmodule
