// Transaction-level reference model of the baseband
package sx_ref_pkg;
  import sx_pkg::*;

  localparam longint Two32 = 64'h1_0000_0000;
  localparam longint Mask32 = 64'hFFFF_FFFF;
  localparam longint SkippedMax = (64'd1 << SkippedW) - 1;

  // Integer helpers
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint mod_pos(longint a, longint b);
    longint r;
    r = a % b;
    if (r < 0) r = r + b;
    return r;
  endfunction

  function automatic longint wrap48(longint a);
    return (a <<< 16) >>> 16;
  endfunction

  function automatic longint sext32(longint a);
    return (a <<< 32) >>> 32;
  endfunction

  // Carrier table, cos and sin of 2 pi (k + 0.5) / 32 scaled by 7
  // verilog_format: off
  function automatic int cos_table(int k);
    int table_values[32] = '{7, 7, 6, 5, 4, 3, 2, 1, -1, -2, -3, -4, -5, -6, -7, -7,
                             -7, -7, -6, -5, -4, -3, -2, -1, 1, 2, 3, 4, 5, 6, 7, 7};
    return table_values[k];
  endfunction

  function automatic int sin_table(int k);
    int table_values[32] = '{1, 2, 3, 4, 5, 6, 7, 7, 7, 7, 6, 5, 4, 3, 2, 1,
                             -1, -2, -3, -4, -5, -6, -7, -7, -7, -7, -6, -5, -4, -3, -2, -1};
    return table_values[k];
  endfunction
  // verilog_format: on

  // Code memory
  class sx_ref_code_mem;
    bit [31:0] word[CodeWords];

    function void write(int addr, bit [31:0] data);
      word[addr] = data;
    endfunction

    function bit [31:0] read(int addr);
      return word[addr];
    endfunction

    function void place(int addr, bit chips[]);
      foreach (chips[j]) word[addr+j/32][j%32] = chips[j];
    endfunction

    // Bases are relative to the owner's partition; a word outside it reads as zero
    function bit chip(bit client, int code_split, int base, int j);
      int part_lo;
      int part_hi;
      longint addr;
      part_lo = client ? code_split : 0;
      part_hi = client ? int'(CodeWords) : code_split;
      addr = longint'(part_lo) + longint'(base) + longint'(j / 32);
      if (addr < part_lo || addr >= part_hi) return 1'b0;
      return word[int'(addr)][j%32];
    endfunction
  endclass

  // Samples of the time base by absolute index
  class sx_ref_samples;
    raw_sample_t sample_store[longint];
    bit missing[longint];
    bit void_block[longint];

    function void set(longint idx, raw_sample_t s);
      sample_store[idx] = s;
      if (missing.exists(idx)) missing.delete(idx);
    endfunction

    function void set_missing(longint idx, longint count);
      for (longint k = idx; k < idx + count; k++) missing[k] = 1'b1;
      for (
          longint b = floor_div(idx, BlockSamples);
          b <= floor_div(idx + count - 1, BlockSamples);
          b++
      )
      void_block[b] = 1'b1;
    endfunction

    function void mark_void(longint block);
      void_block[block] = 1'b1;
    endfunction

    function void clear_void(longint block);
      if (void_block.exists(block)) void_block.delete(block);
    endfunction

    virtual function raw_sample_t raw(longint idx);
      if (missing.exists(idx) || !sample_store.exists(idx)) return '0;
      return sample_store[idx];
    endfunction

    virtual function dec_sample_t dec(longint j);
      int sum_i;
      int sum_q;
      raw_sample_t s;
      dec_sample_t d;
      sum_i = 0;
      sum_q = 0;
      for (int k = 0; k < 4; k++) begin
        s = raw(4 * j + k);
        sum_i += int'(s.i);
        sum_q += int'(s.q);
      end
      d.i = DecSampleW'(sum_i);
      d.q = DecSampleW'(sum_q);
      return d;
    endfunction

    virtual function bit readable(longint block);
      if (void_block.exists(block)) return 1'b0;
      for (longint k = block * BlockSamples; k < (block + 1) * BlockSamples; k++)
      if (missing.exists(k) || !sample_store.exists(k)) return 1'b0;
      return 1'b1;
    endfunction

    function void forget_before(longint idx);
      longint k;
      if (sample_store.first(k))
        while (k < idx) begin
          sample_store.delete(k);
          if (!sample_store.first(k)) break;
        end
    endfunction
  endclass

  // One closed epoch
  class sx_ref_dump;
    dump_t d;

    function new(dump_t value);
      d = value;
    endfunction

    // Raw dump record of the interface page: header with the full epoch and
    // skipped count, then the 2N + 1 reported taps from slot 0 and, for a
    // pilot channel below N = 4, the data arm after them
    function bit [RecordW-1:0] raw_record(bit gap, bit overrun, chan_t rel_chan);
      bit [RecordW-1:0] rec;
      int n = int'(d.taps_n);
      rec = '0;
      rec[3:0] = RecRawDump;
      rec[4] = gap;
      rec[5] = d.invalid;
      rec[6] = d.saturated;
      rec[7] = d.span;
      rec[11:9] = d.taps_n;
      rec[18:12] = rel_chan;
      rec[22:19] = d.gen;
      rec[23] = d.trk.pilot;
      rec[63:32] = d.epoch;
      rec[79:64] = d.skipped;
      for (int k = 0; k <= 2 * n; k++) begin
        rec[80+48*k+:24]  = d.corr[4-n+k].i;
        rec[104+48*k+:24] = d.corr[4-n+k].q;
      end
      if (d.trk.pilot && n < 4) begin
        rec[80+48*(2*n+1)+:24]  = d.corr[DataArm].i;
        rec[104+48*(2*n+1)+:24] = d.corr[DataArm].q;
      end
      return rec;
    endfunction

    // A pilot channel at N = 4 sends its data arm in a second record
    function bit has_second_record();
      return d.trk.pilot && d.taps_n == 3'd4;
    endfunction

    function bit [RecordW-1:0] raw_second_record(chan_t rel_chan);
      bit [RecordW-1:0] rec;
      rec = '0;
      rec[79:0] = raw_record(1'b0, 1'b0, rel_chan) [79:0];
      rec[8] = 1'b1;
      rec[80+:24] = d.corr[DataArm].i;
      rec[104+:24] = d.corr[DataArm].q;
      return rec;
    endfunction

    function string sprint();
      string s;
      s = $sformatf(
          "chan %0d client %0d gen %0d epoch %0d N %0d inv %0d sat %0d span %0d skip %0d raw %0d",
          d.chan,
          d.client,
          d.gen,
          d.epoch,
          d.taps_n,
          d.invalid,
          d.saturated,
          d.span,
          d.skipped,
          d.rec_raw
      );
      for (int j = 0; j < NumCorr; j++)
      s = {s, $sformatf(" [%0d] %0d,%0d", j, int'(d.corr[j].i), int'(d.corr[j].q))};
      return s;
    endfunction
  endclass

  // Record encodings other than the raw dump
  class sx_ref_records;
    static function bit [RecordW-1:0] event_record(event_kind_e kind, bit [31:0] count,
                                                   sample_index_t index, bit gap);
      bit [RecordW-1:0] rec;
      rec = '0;
      rec[3:0] = RecEvent;
      rec[4] = gap;
      rec[11:8] = kind;
      rec[63:32] = count;
      rec[103:64] = index;
      return rec;
    endfunction
  endclass

  // Measurement tick of one client. Tick k falls on raw sample start + k period.
  class sx_ref_tick;
    longint start;
    longint period;

    function new(longint tick_start, longint tick_period);
      start  = tick_start;
      period = tick_period;
    endfunction

    function longint index(longint k);
      return start + k * period;
    endfunction

    function longint block(longint k);
      return floor_div(index(k), BlockSamples);
    endfunction

    // First tick whose block has not been posted when the enable lands
    function longint first_number(longint last_posted_block);
      longint k = 0;
      while (block(k) <= last_posted_block) k++;
      return k;
    endfunction

    // Tick inside the raw samples of blocks b0 to b1, with its offset from
    // the first of them; -1 when there is none
    function longint number_in(longint b0, longint b1, longint first, output int offset);
      longint k;
      offset = 0;
      if (period <= 0) return -1;
      k = floor_div(b0 * BlockSamples - start + period - 1, period);
      if (k < first) k = first;
      if (index(k) >= (b1 + 1) * BlockSamples) return -1;
      offset = int'(index(k) - b0 * BlockSamples);
      return k;
    endfunction

    // Type 1 record of one channel
    static function bit [RecordW-1:0] record(tick_latch_t latch, gen_t gen, chan_t rel_chan,
                                             longint number, longint tick_index, bit gap);
      bit [RecordW-1:0] rec;
      rec = '0;
      rec[3:0] = RecTick;
      rec[4] = gap;
      rec[5] = latch.invalid;
      rec[18:12] = rel_chan;
      rec[22:19] = gen;
      rec[63:32] = number[31:0];
      rec[103:64] = tick_index[39:0];
      rec[141:128] = latch.code_chip;
      rec[191:160] = latch.code_frac;
      rec[203:192] = latch.sec_index;
      rec[255:224] = latch.epoch;
      rec[287:256] = latch.carr_phase;
      rec[335:288] = latch.carr_freq;
      return rec;
    endfunction

    // Bits that an invalid latch still defines: type, flags, channel,
    // generation, number and sample index
    static function bit [RecordW-1:0] header_mask();
      bit [RecordW-1:0] mask;
      mask = '0;
      mask[103:0] = '1;
      return mask;
    endfunction
  endclass

  // Outcome of one visit
  class sx_ref_result;
    nco_t nco;
    visit_mode_e mode;
    sx_ref_dump dumps[$];
    bit tick_valid;
    tick_latch_t tick;
  endclass

  // Engine: one visit, steps 1 to 7
  class sx_ref_engine;
    sx_ref_code_mem code;
    sx_ref_samples samples;
    part_t part;

    function new(sx_ref_code_mem code_mem, sx_ref_samples sample_store);
      code = code_mem;
      samples = sample_store;
      part = '0;
      part.code_split = (CodeAddrW + 1)'(CodeWords / 2);
    endfunction

    // Working state of a visit, wider than nco_t
    protected longint phi;
    protected longint freq;
    protected longint chip;
    protected longint frac;
    protected longint sec;
    protected longint epoch;
    protected longint acc_i[NumCorr];
    protected longint acc_q[NumCorr];
    protected bit ep_invalid;
    protected bit ep_sat;
    protected bit ep_span;
    protected int ep_taps;
    protected longint ep_skipped;

    protected function void load(nco_t n);
      phi   = longint'(n.carr_phase);
      freq  = longint'($signed(n.carr_freq));
      chip  = longint'(n.code_chip);
      frac  = longint'(n.code_frac);
      sec   = longint'(n.sec_index);
      epoch = longint'(n.epoch);
      for (int j = 0; j < NumCorr; j++) begin
        acc_i[j] = longint'($signed(n.acc[j].i));
        acc_q[j] = longint'($signed(n.acc[j].q));
      end
      ep_invalid = n.epoch_invalid;
      ep_sat = n.epoch_sat;
      ep_span = n.epoch_span;
      ep_taps = int'(n.taps_n);
      ep_skipped = longint'(n.skipped);
    endfunction

    protected function void store(ref nco_t n);
      n.carr_phase = CarrPhaseW'(phi);
      n.carr_freq = CarrFreqW'(freq);
      n.code_chip = ChipW'(chip);
      n.code_frac = CodeFracW'(frac);
      n.sec_index = SecW'(sec);
      n.epoch = EpochW'(epoch);
      for (int j = 0; j < NumCorr; j++) begin
        n.acc[j].i = AccW'(acc_i[j]);
        n.acc[j].q = AccW'(acc_q[j]);
      end
      n.epoch_invalid = ep_invalid;
      n.epoch_sat = ep_sat;
      n.epoch_span = ep_span;
      n.taps_n = TapsW'(ep_taps);
      n.skipped = SkippedW'(ep_skipped);
    endfunction

    protected function void open_epoch(int taps);
      for (int j = 0; j < NumCorr; j++) begin
        acc_i[j] = 0;
        acc_q[j] = 0;
      end
      ep_invalid = 1'b0;
      ep_sat = 1'b0;
      ep_span = 1'b0;
      ep_taps = taps;
      ep_skipped = 0;
    endfunction

    protected function sx_ref_dump close_epoch(visit_t v);
      sx_ref_dump dumped;
      dump_t d;
      d = '0;
      d.chan = v.chan;
      d.client = v.client;
      d.gen = v.gen;
      d.epoch = EpochW'(epoch);
      d.taps_n = TapsW'(ep_taps);
      d.invalid = ep_invalid;
      d.saturated = ep_sat;
      d.span = ep_span;
      d.skipped = SkippedW'(ep_skipped);
      d.rec_raw = v.cfg.rec_raw;
      d.trk.boc = v.cfg.boc;
      d.trk.pilot = v.cfg.pilot;
      d.trk.dump_len_m1 = v.cfg.dump_len_m1;
      d.trk.coh_k = v.cfg.coh_k;
      d.trk.coh_offset = v.cfg.coh_offset;
      d.trk.loop = v.cfg.loop;
      d.trk.loop_bw = v.cfg.loop_bw;
      d.carr_freq = CarrFreqW'(freq);
      d.code_rate = v.ctl.code_rate;
      for (int j = 0; j < NumCorr; j++) begin
        if (j == DataArm || (j >= 4 - ep_taps && j <= 4 + ep_taps)) begin
          d.corr[j].i = AccW'(acc_i[j]);
          d.corr[j].q = AccW'(acc_q[j]);
        end
      end
      dumped = new(d);
      return dumped;
    endfunction

    // Carrier phase step per channel sample, bits 47:16 of F * m
    protected function longint carr_step(int m);
      return ((freq * m) >>> 16) & Mask32;
    endfunction

    // Span advance across blocks, from the state before the span. It dumps
    // nothing, and the skipped count keeps growing until the next dump.
    protected function void span_advance(visit_t v, longint blocks, int m);
      longint k;
      longint samples_in_span;
      longint cs;
      longint r;
      longint t;
      longint len;
      longint dlen;
      longint slen;
      longint crossed;
      longint step;
      k = blocks & 64'hFF_FFFF;
      samples_in_span = (BlockSamples * k) / m;
      cs = longint'(v.ctl.code_rate) * m;
      len = longint'(v.cfg.prim_len_m1) + 1;
      dlen = longint'(v.cfg.dump_len_m1) + 1;
      slen = longint'(v.cfg.sec_len_m1) + 1;
      step = carr_step(m);

      r = frac + samples_in_span * cs;
      t = chip + (r >>> 32);
      crossed = floor_div(t, dlen) - floor_div(chip, dlen);
      frac = r & Mask32;
      chip = mod_pos(t, len);
      sec = mod_pos(sec + floor_div(t, len), slen);
      phi = (phi + samples_in_span * step) & Mask32;
      freq = wrap48(freq + k * longint'($signed(v.ctl.carr_rate)));

      if (crossed > 0) begin
        longint skipped;
        skipped = ep_skipped + crossed;
        epoch   = (epoch + crossed) & Mask32;
        open_epoch(int'(v.cfg.taps_n));
        ep_skipped = (skipped > SkippedMax) ? SkippedMax : skipped;
      end
      ep_invalid = 1'b1;
      ep_span = 1'b1;
    endfunction

    protected function int sample_i(bit decim, longint b0, int n);
      if (decim) return int'($signed(samples.dec(64 * b0 + n).i));
      return int'($signed(samples.raw(BlockSamples * b0 + n).i));
    endfunction

    protected function int sample_q(bit decim, longint b0, int n);
      if (decim) return int'($signed(samples.dec(64 * b0 + n).q));
      return int'($signed(samples.raw(BlockSamples * b0 + n).q));
    endfunction

    // Tick latch from the state at the start of the visit's samples. The
    // secondary index and epoch count follow the corrected position, so a
    // decimated correction that borrows across a boundary steps them back.
    protected function tick_latch_t latch(visit_t v, int m, bit invalid);
      tick_latch_t tl;
      longint cs;
      longint step;
      longint n;
      longint pos;
      longint t;
      longint len;
      longint dlen;
      longint slen;
      longint step_signed;
      cs = longint'(v.ctl.code_rate) * m;
      step = carr_step(m);
      len = longint'(v.cfg.prim_len_m1) + 1;
      dlen = longint'(v.cfg.dump_len_m1) + 1;
      slen = longint'(v.cfg.sec_len_m1) + 1;
      n = longint'(v.tick_offset) / m;
      pos = chip * Two32 + frac + n * cs;
      step_signed = sext32(step);
      if (m == 4) pos = pos - floor_div(3 * cs, 8);
      t = floor_div(pos, Two32);
      tl = '0;
      tl.chan = v.chan;
      tl.client = v.client;
      tl.invalid = invalid;
      tl.code_chip = ChipW'(mod_pos(t, len));
      tl.code_frac = CodeFracW'(pos & Mask32);
      tl.sec_index = SecW'(mod_pos(sec + floor_div(t, len), slen));
      tl.epoch = EpochW'((epoch + floor_div(t, dlen) - floor_div(chip, dlen)) & Mask32);
      tl.carr_freq = CarrFreqW'(freq);
      if (m == 4) begin
        tl.carr_phase = CarrPhaseW'((phi + n * step - floor_div(3 * step_signed, 8)) & Mask32);
      end else begin
        tl.carr_phase = CarrPhaseW'((phi + n * step) & Mask32);
      end
      return tl;
    endfunction

    // Slew from the unwrapped position. Every period end it crosses steps
    // the secondary index and every boundary the epoch count, either way. A
    // forward crossing counts the epoch in progress and the ones jumped over
    // as skipped, and a backward one drops the epoch in progress uncounted,
    // because the replica will run through it again.
    protected function void slew(visit_t v, longint len, longint dlen, longint slen);
      longint pos;
      longint t;
      longint crossed;
      longint skipped;
      pos = chip * Two32 + frac + longint'($signed(v.ctl.slew)) * 65536;
      t = floor_div(pos, Two32);
      crossed = floor_div(t, dlen) - floor_div(chip, dlen);
      frac = pos & Mask32;
      chip = mod_pos(t, len);
      sec = mod_pos(sec + floor_div(t, len), slen);
      epoch = (epoch + crossed) & Mask32;
      skipped = ep_skipped + ((crossed > 0) ? crossed : 0);
      if (crossed != 0) begin
        bit span_kept;
        span_kept = ep_span;
        open_epoch(int'(v.cfg.taps_n));
        ep_span = span_kept;
      end
      ep_skipped = (skipped > SkippedMax) ? SkippedMax : skipped;
      ep_invalid = 1'b1;
    endfunction

    function sx_ref_result visit(visit_t v);
      sx_ref_result res;
      int m;
      longint b0;
      longint b1;
      longint nb;
      longint blocks;
      int visit_samples;
      bit noop;
      bit spanned;
      longint len;
      longint dlen;
      longint slen;
      longint cs;
      longint step;
      longint r;
      longint t;
      bit readable_all;
      int boundary;
      nco_t nco;

      res = new();
      m = v.cfg.decim ? 4 : 1;
      b1 = longint'(v.block);
      b0 = v.cfg.decim ? b1 - 3 : b1;
      len = longint'(v.cfg.prim_len_m1) + 1;
      dlen = longint'(v.cfg.dump_len_m1) + 1;
      slen = longint'(v.cfg.sec_len_m1) + 1;
      nco = v.nco;

      // Init
      if (v.init) begin
        nco = '0;
        nco.carr_phase = v.cfg.init_carr;
        nco.carr_freq = v.ctl.carr_freq;
        nco.code_chip = v.cfg.init_chip;
        nco.code_frac = v.cfg.init_frac;
        nco.sec_index = v.cfg.init_sec;
        nco.epoch = '0;
        nco.next_block = v.cfg.start_block;
        nco.taps_n = v.cfg.taps_n;
        nco.epoch_invalid = !((longint'(v.cfg.init_chip) % dlen == 0) && (v.cfg.init_frac == 0));
      end
      load(nco);
      nb = longint'(nco.next_block);

      // Short visit of a moved decimated channel, from its next block
      if (v.short_group && v.cfg.decim && blocks_before(
              nb, b1
          ) >= 0 && blocks_before(
              nb, b1
          ) <= 2) begin
        b0 = b1 - blocks_before(nb, b1);
      end
      blocks = b1 - b0 + 1;
      visit_samples = int'(BlockSamples * blocks / m);

      // No-op and span; a visit that spans latches its tick as invalid
      noop = blocks_before(b0, nb) > 0;
      spanned = !noop && blocks_before(nb, b0) > 0;
      if (spanned) span_advance(v, blocks_before(nb, b0), m);

      // Commands, on no-op visits too, because the context read cleared the bits
      if (!v.init && v.ctl.carr_pending) freq = longint'($signed(v.ctl.carr_freq));
      if (!v.init && v.ctl.slew_pending) slew(v, len, dlen, slen);

      if (noop) begin
        res.mode = VisitNoop;
        if (v.tick) begin
          res.tick_valid = 1'b1;
          res.tick = latch(v, m, 1'b1);
        end
        store(nco);
        res.nco = nco;
        return res;
      end

      // Void check
      readable_all = 1'b1;
      for (longint b = b0; b <= b1; b++) if (!samples.readable(b)) readable_all = 1'b0;

      if (!readable_all) begin
        res.mode = VisitVoid;
        if (v.tick) begin
          res.tick_valid = 1'b1;
          res.tick = latch(v, m, 1'b1);
        end
        span_advance(v, blocks, m);
      end else begin
        res.mode = VisitCompute;
        cs = longint'(v.ctl.code_rate) * m;
        step = carr_step(m);

        // Boundary sample, visit_samples when the last sample closes the epoch
        boundary = visit_samples + 1;
        for (int n = 1; n <= visit_samples; n++) begin
          longint here;
          longint previous;
          here = floor_div(chip + ((frac + n * cs) >>> 32), dlen);
          previous = floor_div(chip + ((frac + (n - 1) * cs) >>> 32), dlen);
          if (here > previous && boundary > visit_samples) boundary = n;
        end

        if (v.tick) begin
          res.tick_valid = 1'b1;
          res.tick = latch(v, m, spanned);
        end

        compute(v, b0, m, cs, step, len, slen, boundary, visit_samples, res);

        // Writeback of phase and frequency
        phi = (phi + visit_samples * step) & Mask32;
        freq = wrap48(freq + blocks * longint'($signed(v.ctl.carr_rate)));
        r = frac + visit_samples * cs;
        t = chip + (r >>> 32);
        frac = r & Mask32;
        chip = mod_pos(t, len);
        if (t >= len) sec = mod_pos(sec + 1, slen);
      end

      // Writeback
      store(nco);
      nco.next_block = block_t'(b1 + 1);
      res.nco = nco;
      return res;
    endfunction

    // Signed 32-bit distance from block a to block b, because block numbers wrap
    protected function longint blocks_before(longint a, longint b);
      return sext32((b - a) & Mask32);
    endfunction

    // Correlation of eight lanes a cycle with the epoch split
    protected function void compute(visit_t v, longint b0, int m, longint cs, longint step,
                                    longint len, longint slen, int boundary, int visit_samples,
                                    sx_ref_result res);
      longint sum_i[2][NumCorr];
      longint sum_q[2][NumCorr];
      bit used[2];
      bit opened;
      opened = 1'b0;
      for (int cycle = 0; cycle < visit_samples / LanesPerWord; cycle++) begin
        for (int e = 0; e < 2; e++) begin
          used[e] = 1'b0;
          for (int j = 0; j < NumCorr; j++) begin
            sum_i[e][j] = 0;
            sum_q[e][j] = 0;
          end
        end

        for (int lane = 0; lane < LanesPerWord; lane++) begin
          int n;
          int e;
          longint phase;
          int k;
          int si;
          int sq;
          int iw;
          int qw;
          longint r;
          longint qn;
          n = cycle * LanesPerWord + lane;
          e = (n >= boundary) ? 1 : 0;
          used[e] = 1'b1;
          phase = (phi + n * step) & Mask32;
          k = int'(phase >> 27);
          si = sample_i(v.cfg.decim, b0, n);
          sq = sample_q(v.cfg.decim, b0, n);
          iw = si * cos_table(k) + sq * sin_table(k);
          qw = sq * cos_table(k) - si * sin_table(k);
          r = frac + n * cs;
          qn = r >>> 30;
          for (int tap = 0; tap <= NumTaps; tap++) begin
            longint tq;
            longint u;
            longint h;
            longint a;
            longint p;
            bit b;
            bit z;
            bit sub;
            bit neg;
            tq  = qn + ((tap == DataArm) ? 0 : tap - 4);
            u   = tq >>> 2;
            h   = tq & 3;
            a   = chip + u;
            p   = (a < 0) ? -1 : ((a >= len) ? 1 : 0);
            sub = v.cfg.boc && (h >= 2);
            if (tap == DataArm) begin
              b = code.chip(v.client, int'(part.code_split), int'(v.cfg.data_base),
                            int'(a - p * len));
              neg = b ^ sub;
            end else begin
              b = code.chip(v.client, int'(part.code_split), int'(v.cfg.prim_base),
                            int'(a - p * len));
              z = code.chip(
                  v.client,
                  int'(part.code_split),
                  int'(v.cfg.sec_base),
                  int'(mod_pos(
                      sec + p, slen))
              );
              neg = b ^ z ^ sub;
            end
            sum_i[e][tap] += neg ? -iw : iw;
            sum_q[e][tap] += neg ? -qw : qw;
          end
        end

        // Old epoch first, then the one opened at the boundary
        if (used[0]) accumulate(sum_i[0], sum_q[0]);
        if (used[1]) begin
          if (!opened) begin
            res.dumps.push_back(close_epoch(v));
            epoch = (epoch + 1) & Mask32;
            open_epoch(int'(v.cfg.taps_n));
            opened = 1'b1;
          end
          accumulate(sum_i[1], sum_q[1]);
        end
      end

      // A boundary after the last sample closes the whole visit
      if (boundary == visit_samples) begin
        res.dumps.push_back(close_epoch(v));
        epoch = (epoch + 1) & Mask32;
        open_epoch(int'(v.cfg.taps_n));
      end
    endfunction

    protected function void accumulate(longint add_i[NumCorr], longint add_q[NumCorr]);
      for (int j = 0; j < NumCorr; j++) begin
        acc_i[j] = clamp(acc_i[j] + add_i[j]);
        acc_q[j] = clamp(acc_q[j] + add_q[j]);
      end
    endfunction

    protected function longint clamp(longint x);
      longint hi;
      longint lo;
      hi = (64'sd1 <<< (AccW - 1)) - 1;
      lo = -(64'sd1 <<< (AccW - 1));
      if (x > hi) begin
        ep_sat = 1'b1;
        return hi;
      end
      if (x < lo) begin
        ep_sat = 1'b1;
        return lo;
      end
      return x;
    endfunction
  endclass

  // Channel context as the scheduler holds it
  class sx_ref_channel;
    int   chan;
    bit   client;
    gen_t gen;
    cfg_t cfg;
    ctl_t ctl;
    nco_t nco;
    bit   first_visit;
    bit   is_enabled;
    int   code_words_owned;

    function new(int channel, bit owner);
      chan = channel;
      client = owner;
      gen = '0;
      cfg = '0;
      ctl = '0;
      nco = '0;
      first_visit = 1'b0;
      is_enabled = 1'b0;
      code_words_owned = 0;
    endfunction

    protected function bit code_fits(longint base, longint chips);
      if (code_words_owned == 0) return 1'b1;
      return base + (chips + 31) / 32 <= code_words_owned;
    endfunction

    // Channel page write; 0 where the page answers SLVERR or the executor
    // drops the write. The loop owns the control words while the channel is
    // enabled in closed loop, and the host and the search own them otherwise,
    // so a loop write to a disabled or draining channel is dropped.
    function bit write_reg(chan_reg_e word, bit [31:0] data, cmd_src_e src = SrcHost);
      bit structural;
      bit control;
      structural = word inside {RegMode, RegPrim, RegData, RegSec, RegDump, RegInitCode,
                                RegInitFrac, RegInitCarr, RegStart};
      control = word inside {RegFreqLo, RegFreqHi, RegRate, RegCodeRate, RegSlew};
      if (structural && is_enabled) return 1'b0;
      if (control && (loop_owns() != (src == SrcLoop))) return 1'b0;
      case (word)
        RegMode: begin
          if (data[31:3] != 0) return 1'b0;
          cfg.boc   = data[0];
          cfg.pilot = data[1];
          cfg.decim = data[2];
        end
        RegPrim: begin
          if (data[31:30] != 0 || data[15] != 0) return 1'b0;
          if (!code_fits(data[14:0], longint'(data[29:16]) + 1)) return 1'b0;
          cfg.prim_base   = data[14:0];
          cfg.prim_len_m1 = data[29:16];
        end
        RegData: begin
          if (data[31:15] != 0) return 1'b0;
          if (!code_fits(data[14:0], longint'(cfg.prim_len_m1) + 1)) return 1'b0;
          cfg.data_base = data[14:0];
        end
        RegSec: begin
          if (data[31:28] != 0 || data[15] != 0) return 1'b0;
          if (!code_fits(data[14:0], longint'(data[27:16]) + 1)) return 1'b0;
          cfg.sec_base   = data[14:0];
          cfg.sec_len_m1 = data[27:16];
        end
        RegDump: begin
          if (data[31:14] != 0) return 1'b0;
          cfg.dump_len_m1 = data[13:0];
        end
        RegInitCode: begin
          if (data[31:28] != 0 || data[15:14] != 0) return 1'b0;
          cfg.init_chip = data[13:0];
          cfg.init_sec  = data[27:16];
        end
        RegInitFrac: cfg.init_frac = data;
        RegInitCarr: cfg.init_carr = data;
        RegStart:    cfg.start_block = data;
        RegTrack: begin
          if (data[31:14] != 0) return 1'b0;
          if (data[2:0] < 2 || data[2:0] > 4) return 1'b0;
          if (data[7:3] < 1 || data[7:3] > 20) return 1'b0;
          cfg.taps_n     = data[2:0];
          cfg.coh_k      = data[7:3];
          cfg.rec_raw    = data[8];
          cfg.coh_offset = data[13:9];
        end
        RegLoop: begin
          if (data[31:28] != 0) return 1'b0;
          cfg.loop = loop_word_t'(data);
        end
        RegLoopBw: begin
          if (data[31:30] != 0) return 1'b0;
          cfg.loop_bw = loop_bw_t'(data);
        end
        RegFreqLo:   ctl.carr_freq[31:0] = data;
        RegFreqHi: begin
          if (data[31:16] != 0) return 1'b0;
          ctl.carr_freq[47:32] = data[15:0];
          ctl.carr_pending = 1'b1;
        end
        RegRate:     ctl.carr_rate = data;
        RegCodeRate: begin
          if (data[31:27] != 0) return 1'b0;
          ctl.code_rate = data;
        end
        RegSlew: begin
          ctl.slew = data;
          ctl.slew_pending = 1'b1;
        end
        default:     return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // A loop update carries the generation of its interval
    function bit loop_write(chan_reg_e word, bit [31:0] data, gen_t cmd_gen);
      if (cmd_gen != gen) return 1'b0;
      return write_reg(word, data, SrcLoop);
    endfunction

    function bit loop_owns();
      return is_enabled && cfg.loop.closed;
    endfunction

    function void enabled(gen_t generation);
      gen = generation;
      first_visit = 1'b1;
      is_enabled = 1'b1;
      ctl.carr_pending = 1'b1;
      ctl.slew_pending = 1'b1;
    endfunction

    function void disabled();
      is_enabled = 1'b0;
    endfunction

    function visit_t make_visit(longint block, bit tick = 1'b0, int tick_offset = 0,
                                bit short_group = 1'b0);
      visit_t v;
      v = '0;
      v.chan = chan_t'(chan);
      v.client = client;
      v.gen = gen;
      v.block = block_t'(block);
      v.init = first_visit;
      v.short_group = short_group;
      v.tick = tick;
      v.tick_offset = 10'(tick_offset);
      v.cfg = cfg;
      v.ctl = ctl;
      v.nco = nco;
      return v;
    endfunction

    // The visit's context read clears both pending bits
    function sx_ref_result run(sx_ref_engine engine, longint block, bit tick = 1'b0,
                               int tick_offset = 0, bit short_group = 1'b0);
      sx_ref_result res;
      res = engine.visit(make_visit(block, tick, tick_offset, short_group));
      nco = res.nco;
      first_visit = 1'b0;
      ctl.carr_pending = 1'b0;
      ctl.slew_pending = 1'b0;
      return res;
    endfunction
  endclass

  // Admission rules of the scheduler
  typedef enum int {
    BalanceIdle,
    BalanceWait,
    BalanceShort
  } balance_e;

  // One rebalancing move. The switch block is the round at whose start the
  // channel changed phase and the short block the round of its short visit,
  // both -1 until the switch.
  typedef struct {
    int       chan;
    int from;
    int       to;
    longint   switch_block;
    longint   short_block;
  } sx_ref_move_t;

  class sx_ref_admission;
    part_t part;
    int cost[2];
    bit enabled[NumChannels];
    bit draining[NumChannels];
    bit decim[NumChannels];
    int phase[NumChannels];
    int phase_count[2][4];
    gen_t gen[NumChannels];

    // Rebalancer of each client. Held quarter units stay in cost until a
    // plan finds the phases within one. Every move that switched goes to
    // the log. A bench sees a release in released (the units of the last
    // one) and a new move in planned (moves chosen so far).
    int held[2];
    int released[2];
    int planned[2];
    balance_e balance[2];
    sx_ref_move_t move[2];
    bit short_issued[2];
    sx_ref_move_t log[$];
    longint last_round;

    function new();
      part = '0;
      part.chan_split = (ChanW + 1)'(NumChannels / 2);
      part.quota0 = QuarterW'(188);
      part.quota1 = QuarterW'(188);
      part.code_split = (CodeAddrW + 1)'(CodeWords / 2);
      cost = '{0, 0};
      foreach (enabled[c]) begin
        enabled[c] = 1'b0;
        draining[c] = 1'b0;
        decim[c] = 1'b0;
        phase[c] = 0;
        gen[c] = '0;
      end
      foreach (phase_count[i, j]) phase_count[i][j] = 0;
      held = '{0, 0};
      released = '{0, 0};
      planned = '{0, 0};
      balance = '{BalanceIdle, BalanceIdle};
      short_issued = '{1'b0, 1'b0};
      last_round = -1;
    endfunction

    function bit owner(int chan);
      return chan >= int'(part.chan_split);
    endfunction

    static function bit cfg_ok(cfg_t cfg, ctl_t ctl);
      longint len;
      longint dlen;
      longint slen;
      len  = longint'(cfg.prim_len_m1) + 1;
      dlen = longint'(cfg.dump_len_m1) + 1;
      slen = longint'(cfg.sec_len_m1) + 1;
      if (len < 64 || len > 16384) return 1'b0;
      if (dlen < 32 || dlen > len || len % dlen != 0) return 1'b0;
      if (slen < 1 || slen > 4096) return 1'b0;
      if (longint'(ctl.code_rate) >= (64'd1 << 27)) return 1'b0;
      if (cfg.taps_n < 2 || cfg.taps_n > 4) return 1'b0;
      if (longint'(cfg.init_chip) >= len || longint'(cfg.init_sec) >= slen) return 1'b0;
      return 1'b1;
    endfunction

    function bit balancing(bit client);
      return balance[client] != BalanceIdle;
    endfunction

    // Outcome of an enable without acting on it
    function admit_e check_enable(int chan, cfg_t cfg, ctl_t ctl);
      bit client;
      int charge;
      int quota;
      client = owner(chan);
      charge = cfg.decim ? DecimatedCost : FullRateCost;
      quota  = client ? int'(part.quota1) : int'(part.quota0);
      if (!part.locked) return AdmitNotLocked;
      if (enabled[chan] || draining[chan] || balancing(client)) return AdmitBusy;
      if (!cfg_ok(cfg, ctl)) return AdmitRefused;
      if (cost[client] + charge > quota) return AdmitOverQuota;
      if (cost[0] + cost[1] + charge > int'(TotalQuarters)) return AdmitOverTotal;
      return AdmitAccepted;
    endfunction

    function admit_e enable_chan(int chan, cfg_t cfg, ctl_t ctl);
      bit client;
      int best;
      admit_e status;
      status = check_enable(chan, cfg, ctl);
      if (status != AdmitAccepted) return status;
      client = owner(chan);
      cost[client] += cfg.decim ? DecimatedCost : FullRateCost;
      enabled[chan] = 1'b1;
      decim[chan] = cfg.decim;
      gen[chan] = gen[chan] + 1'b1;
      if (cfg.decim) begin
        best = 0;
        for (int p = 1; p < 4; p++)
        if (phase_count[client][p] < phase_count[client][best]) best = p;
        phase[chan] = best;
        phase_count[client][best]++;
      end
      return AdmitAccepted;
    endfunction

    // A decimated disable leaves its quarter unit held and starts a
    // rebalance, or plans again when it takes the channel being moved
    // before its short visit was issued
    function admit_e disable_chan(int chan);
      bit client;
      client = owner(chan);
      if (!enabled[chan]) return AdmitBusy;
      enabled[chan]  = 1'b0;
      draining[chan] = 1'b1;
      if (!decim[chan]) begin
        cost[client] -= FullRateCost;
        return AdmitAccepted;
      end
      phase_count[client][phase[chan]]--;
      held[client] += DecimatedCost;
      if (balancing(client) && move[client].chan == chan && !short_issued[client]) begin
        balance[client] = BalanceIdle;
        plan(client);
      end else if (!balancing(client)) begin
        plan(client);
      end
      return AdmitAccepted;
    endfunction

    function void drained(int chan);
      draining[chan] = 1'b0;
    endfunction

    function bit balanced(bit client);
      int high;
      int low;
      high = phase_count[client][0];
      low  = phase_count[client][0];
      for (int p = 1; p < 4; p++) begin
        if (phase_count[client][p] > high) high = phase_count[client][p];
        if (phase_count[client][p] < low) low = phase_count[client][p];
      end
      return high - low < 2;
    endfunction

    // Plan, pick and select: release the held charge when the phases are
    // within one, otherwise choose the lowest enabled decimated channel of
    // the fullest phase for the emptiest (lowest phase number on a tie)
    function void plan(bit client);
      int fullest;
      int emptiest;
      if (balanced(client)) begin
        released[client] = held[client];
        cost[client] -= held[client];
        held[client] = 0;
        balance[client] = BalanceIdle;
        return;
      end
      fullest  = 0;
      emptiest = 0;
      for (int p = 1; p < 4; p++) begin
        if (phase_count[client][p] > phase_count[client][fullest]) fullest = p;
        if (phase_count[client][p] < phase_count[client][emptiest]) emptiest = p;
      end
      move[client].chan = -1;
      for (int c = NumChannels - 1; c >= 0; c--) begin
        if (enabled[c] && decim[c] && owner(c) == client && phase[c] == fullest) begin
          move[client].chan = c;
        end
      end
      if (move[client].chan < 0) begin
        $error("rebalance: phase %0d of client %0d counts %0d but holds no channel", fullest,
               client, phase_count[client][fullest]);
        balance[client] = BalanceIdle;
        return;
      end
      move[client].from = fullest;
      move[client].to = emptiest;
      move[client].switch_block = -1;
      move[client].short_block = -1;
      balance[client] = BalanceWait;
      short_issued[client] = 1'b0;
      planned[client]++;
    endfunction

    // The round of block b starts. A move waiting for a round of its old
    // phase switches the channel to the new phase, and its short visit
    // falls in the first round of that phase.
    function void round_start(longint b);
      for (int k = 0; k < 2; k++) begin
        if (balance[k] == BalanceWait && int'(b % 4) == move[k].from) switch_move(1'(k), b);
      end
      if (b > last_round) last_round = b;
    endfunction

    // The client's move switches at the start of the round of block b
    function void switch_move(bit client, longint b);
      int c;
      if (balance[client] != BalanceWait) return;
      c = move[client].chan;
      phase[c] = move[client].to;
      phase_count[client][move[client].from]--;
      phase_count[client][move[client].to]++;
      move[client].switch_block = b;
      move[client].short_block = b + (move[client].to - move[client].from + 4) % 4;
      balance[client] = BalanceShort;
      log.push_back(move[client]);
    endfunction

    // The short visit of the client's move has been issued
    function void short_issue(bit client);
      if (balance[client] == BalanceShort) short_issued[client] = 1'b1;
    endfunction

    // The short visit has written back, so the rebalancer plans again
    function void short_done(bit client);
      if (balance[client] != BalanceShort) return;
      short_issued[client] = 1'b1;
      balance[client] = BalanceIdle;
      plan(client);
    endfunction

    // Moves the client's rebalancer will make from its present state, in
    // order, when no enable or disable comes between them. The model itself
    // is left as it is.
    function void rebalance(bit client, ref sx_ref_move_t moves[$]);
      sx_ref_admission trial;
      longint b;
      trial = new this;
      moves.delete();
      b = last_round;
      while (trial.balancing(
          client
      ) && moves.size() < NumChannels) begin
        b++;
        if (trial.balance[client] == BalanceShort && trial.move[client].short_block < b) begin
          trial.short_done(client);
        end
        if (trial.balance[client] == BalanceWait && int'(b % 4) == trial.move[client].from) begin
          trial.switch_move(client, b);
          moves.push_back(trial.move[client]);
        end
      end
    endfunction

    // Rounds up to block b started in order, each short visit written back
    // before the next round starts and issued in its own round. Within the
    // budget of the scheduler page every visit of a round has written back
    // before the next block is posted, so a bench with a steady engine can
    // step the rebalancer by blocks alone.
    function void advance(longint b);
      if (!balancing(1'b0) && !balancing(1'b1) && b > last_round) last_round = b - 1;
      for (longint r = last_round + 1; r <= b; r++) begin
        for (int k = 0; k < 2; k++) begin
          if (balance[k] == BalanceShort && move[k].short_block < r) short_done(1'(k));
        end
        round_start(r);
        for (int k = 0; k < 2; k++) begin
          if (balance[k] == BalanceShort && move[k].short_block == r) short_issue(1'(k));
        end
      end
    endfunction
  endclass

  // Search hand-over: the projection of a detection to the channel's start
  // block and the command sequence that writes it into the channel
  class sx_ref_handover;
    localparam int StepFirstWrite = 9;
    localparam int StepFirstCtl = 13;
    localparam int StepEnable = 17;
    localparam int StepDone = 31;

    // Inputs from the result record and the job
    longint doppler;
    longint fine;
    bit fine_valid;
    longint center_hz;
    longint job_rate;
    longint code_len;
    longint snap_start;
    longint code_phase;
    longint start_block;

    // Projection
    longint carr_word;
    longint code_rate;
    longint init_chip;
    longint init_frac;

    // Outcome of run()
    int step;
    admit_e outcome;
    int undo_writes;

    static function longint sign_of(longint x);
      return x < 0 ? -1 : 1;
    endfunction

    static function longint magnitude(longint x);
      return x < 0 ? -x : x;
    endfunction

    function void project();
      longint f = doppler + (fine_valid ? fine : 0);
      longint offset = f - 256 * center_hz;
      longint r = sign_of(offset) * ((magnitude(offset) * 178667) >>> 24);
      longint elapsed;
      longint x;
      longint period = code_len * Two32;
      code_rate = job_rate + sign_of(r) * ((job_rate * magnitude(r)) >>> 32);
      if (code_rate < 0) code_rate = 0;
      if (code_rate > (64'd1 << 27) - 1) code_rate = (64'd1 << 27) - 1;
      carr_word = sign_of(f) * ((magnitude(f) * 64'd1760938271) >>> 16);
      elapsed = 256 * mod_pos(256 * start_block - snap_start, 64'd1 << 40) - 4 * code_phase;
      x = ((magnitude(elapsed) * code_rate) >>> 8) % period;
      if (elapsed < 0 && x != 0) x = period - x;
      init_chip = x >>> 32;
      init_frac = x & Mask32;
    endfunction

    // Page words in the order of steps 9 to 16
    function void words(output chan_reg_e word[8], output bit [31:0] data[8]);
      word = '{
          RegInitCode,
          RegInitFrac,
          RegInitCarr,
          RegStart,
          RegFreqLo,
          RegFreqHi,
          RegRate,
          RegCodeRate
      };
      data[0] = 32'(init_chip);
      data[1] = 32'(init_frac);
      data[2] = 32'h0;
      data[3] = 32'(start_block);
      data[4] = carr_word[31:0];
      data[5] = {16'h0, carr_word[47:32]};
      data[6] = 32'h0;
      data[7] = 32'(code_rate);
    endfunction

    // Steps 9 to 17 on the channel and admission models. A refusal leaves
    // the words as they were, and step and outcome name the refused step.
    function void run(sx_ref_channel ch, sx_ref_admission adm);
      chan_reg_e word[8];
      bit [31:0] data[8];
      cfg_t saved_cfg = ch.cfg;
      ctl_t saved_ctl = ch.ctl;
      words(word, data);
      undo_writes = 0;
      if (adm.enabled[ch.chan] || adm.draining[ch.chan]) begin
        step = StepFirstWrite;
        outcome = AdmitBusy;
        return;
      end
      foreach (word[k]) begin
        if (!ch.write_reg(word[k], data[k], SrcSearch)) begin
          step = StepFirstWrite + k;
          outcome = AdmitStale;
          undo_writes = k;
          ch.cfg = saved_cfg;
          ch.ctl = saved_ctl;
          return;
        end
      end
      outcome = adm.enable_chan(ch.chan, ch.cfg, ch.ctl);
      if (outcome != AdmitAccepted) begin
        step = StepEnable;
        undo_writes = 8;
        ch.cfg = saved_cfg;
        ch.ctl = saved_ctl;
        return;
      end
      step = StepDone;
      ch.enabled(adm.gen[ch.chan]);
    endfunction
  endclass

  // Double-precision path for the error bounds
  class sx_ref_ideal;
    // Code phase in chips at raw sample idx, constant code rate, no slew
    static function real code_phase(cfg_t cfg, ctl_t ctl, longint idx);
      real start;
      real chips;
      real len;
      start = real'(cfg.init_chip) + real'(cfg.init_frac) / 4294967296.0;
      chips = start + real'(ctl.code_rate) / 4294967296.0 *
              real'(idx - longint'(cfg.start_block) * BlockSamples);
      len = real'(longint'(cfg.prim_len_m1) + 1);
      return chips - len * $floor(chips / len);
    endfunction

    // Carrier phase in cycles at raw sample idx, from the enable frequency and rate
    static function real carr_phase(cfg_t cfg, ctl_t ctl, longint idx);
      real t;
      real f;
      real rate;
      real cycles;
      t = real'(idx - longint'(cfg.start_block) * BlockSamples);
      f = real'($signed(ctl.carr_freq)) / 281474976710656.0;
      rate = real'($signed(ctl.carr_rate)) / 281474976710656.0 / 256.0;
      cycles = real'(cfg.init_carr) / 4294967296.0 + f * t + 0.5 * rate * t * t;
      return cycles - $floor(cycles);
    endfunction
  endclass

endpackage
