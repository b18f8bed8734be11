// Preparation reference, ring state and random visits for tb_corr_prep
package tb_corr_prep_pkg;
  import sx_pkg::*;
  import sx_ref_pkg::*;

  localparam longint Block32 = 64'h1_0000_0000;
  localparam longint Mask24 = 64'hFF_FFFF;
  localparam int ReadableBehind = RingBlocks - 2;

  // Ring slots as the ingest reports them
  class tb_ring extends sx_ref_samples;
    logic [RingBlocks-1:0][BlockTagW-1:0] tag;
    logic [RingBlocks-1:0] voided;
    longint fill;

    // A consistent ring: slot k holds the newest block at or before fill
    function void build(longint fill_block);
      fill = fill_block & Mask32;
      for (int i = 0; i < RingBlocks; i++) begin
        longint b;
        b = (fill - i) & Mask32;
        tag[b%RingBlocks] = BlockTagW'(b >> 4);
        voided[b%RingBlocks] = 1'b0;
      end
    endfunction

    // Readable: tag and void flag of the slot, and between one and
    // ReadableBehind blocks behind the block being written
    virtual function bit readable(longint block);
      longint behind;
      int slot;
      behind = (fill - block) & Mask32;
      if (behind < 1 || behind > ReadableBehind) return 1'b0;
      slot = int'(block & 15);
      if (tag[slot] != BlockTagW'((block & Mask32) >> 4)) return 1'b0;
      if (voided[slot]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Expected output of one visit
  class tb_expect;
    prep_t p;
    bit cross_check;
    int span_blocks;
    longint crossed;
    bit slewed;
    longint slew_crossed;
    longint slew_periods;
    longint void_crossed;
    int short_blocks;
    bit overwritten;
    longint oldest;
    bit report;
    int report_seq;
    string name;
    bit hand_valid;
    nco_t hand;
  endclass

  // Carrier phase step per channel sample
  function automatic longint phase_step(nco_t n, int m);
    return ((longint'($signed(n.carr_freq)) * m) >>> 16) & Mask32;
  endfunction

  // Span advance across K blocks, as the engine page defines it. It dumps
  // nothing and adds the epochs it drops to the skipped count.
  function automatic longint span(visit_t v, ref nco_t n, input longint blocks, input int m);
    longint k;
    longint samples;
    longint len;
    longint dlen;
    longint slen;
    longint r;
    longint t;
    longint x;
    longint skipped;

    k = blocks & Mask24;
    samples = 256 * k / m;
    len = longint'(v.cfg.prim_len_m1) + 1;
    dlen = longint'(v.cfg.dump_len_m1) + 1;
    slen = longint'(v.cfg.sec_len_m1) + 1;

    r = longint'(n.code_frac) + samples * longint'(v.ctl.code_rate) * m;
    t = longint'(n.code_chip) + (r >> 32);
    x = t / dlen - longint'(n.code_chip) / dlen;
    n.carr_phase = CarrPhaseW'(longint'(n.carr_phase) + samples * phase_step(n, m));
    n.carr_freq =
        CarrFreqW'(longint'($signed(n.carr_freq)) + k * longint'($signed(v.ctl.carr_rate)));
    n.code_chip = ChipW'(t % len);
    n.code_frac = CodeFracW'(r);
    n.sec_index = SecW'((longint'(n.sec_index) + t / len) % slen);

    n.epoch_invalid = 1'b1;
    n.epoch_span = 1'b1;
    if (x == 0) return x;

    skipped = longint'(n.skipped) + x;
    n.skipped = SkippedW'(skipped > 65535 ? 65535 : skipped);
    n.epoch = EpochW'(longint'(n.epoch) + x);
    n.acc = '0;
    n.epoch_sat = 1'b0;
    n.taps_n = v.cfg.taps_n;
    return x;
  endfunction

  // Slew of the code phase by the signed SLEW word in 2^-16 chip. The
  // position is not reduced before the index and count are taken from it, so
  // a slew across period ends steps the secondary index either way. Epochs
  // jumped forward count as skipped, and epochs jumped back will be run again.
  function automatic longint slew(visit_t v, ref nco_t n, output longint periods);
    longint len;
    longint dlen;
    longint slen;
    longint p;
    longint t;
    longint x;
    longint skipped;

    len = longint'(v.cfg.prim_len_m1) + 1;
    dlen = longint'(v.cfg.dump_len_m1) + 1;
    slen = longint'(v.cfg.sec_len_m1) + 1;

    p = longint'(n.code_chip) * Two32 + longint'(n.code_frac) +
        longint'($signed(v.ctl.slew)) * 65536;
    t = floor_div(p, Two32);
    x = floor_div(t, dlen) - longint'(n.code_chip) / dlen;
    periods = floor_div(t, len);
    n.code_chip = ChipW'(mod_pos(t, len));
    n.code_frac = CodeFracW'(p);
    n.sec_index = SecW'(mod_pos(longint'(n.sec_index) + periods, slen));
    n.epoch = EpochW'(longint'(n.epoch) + x);
    n.epoch_invalid = 1'b1;
    if (x == 0) return x;

    if (x > 0) begin
      skipped   = longint'(n.skipped) + x;
      n.skipped = SkippedW'(skipped > 65535 ? 65535 : skipped);
    end
    n.acc = '0;
    n.epoch_sat = 1'b0;
    n.taps_n = v.cfg.taps_n;
    return x;
  endfunction

  // Steps 1 to 5 of a visit, the state at the first sample of b0 and the
  // windows
  function automatic tb_expect prepare(visit_t v, tb_ring ring, sx_ref_code_mem mem, part_t part);
    tb_expect e;
    nco_t n;
    int m;
    longint len;
    longint dlen;
    longint slen;
    longint b0;
    longint b1;
    int ahead;
    int blocks;
    bit all_readable;

    e = new();
    e.p = '0;
    m = v.cfg.decim ? 4 : 1;
    len = longint'(v.cfg.prim_len_m1) + 1;
    dlen = longint'(v.cfg.dump_len_m1) + 1;
    slen = longint'(v.cfg.sec_len_m1) + 1;
    b1 = longint'(v.block);
    b0 = (b1 - (m - 1)) & Mask32;
    n = v.nco;

    // Init
    if (v.init) begin
      n = '0;
      n.carr_phase = v.cfg.init_carr;
      n.carr_freq = v.ctl.carr_freq;
      n.code_chip = v.cfg.init_chip;
      n.code_frac = v.cfg.init_frac;
      n.sec_index = v.cfg.init_sec;
      n.next_block = v.cfg.start_block;
      n.taps_n = v.cfg.taps_n;
      n.epoch_invalid = !(longint'(v.cfg.init_chip) % dlen == 0 && v.cfg.init_frac == 0);
    end

    // Block numbers are 32 bits, so "before" is a signed 32-bit difference.
    // A short visit starts at the next block when that lies inside the group.
    ahead  = int'(32'(b0 - longint'(n.next_block)));
    blocks = m;
    if (v.short_group && v.cfg.decim && ahead >= -3 && ahead <= -1) begin
      blocks = 4 + ahead;
      b0 = longint'(n.next_block);
      e.short_blocks = blocks;
      ahead = 0;
    end

    if (ahead > 0) begin
      e.span_blocks = ahead;
      e.crossed = span(v, n, longint'(ahead), m);
    end

    // Commands, also on a no-op visit
    if (!v.init && v.ctl.carr_pending) begin
      n.carr_freq = v.ctl.carr_freq;
    end
    if (!v.init && v.ctl.slew_pending) begin
      e.slewed = 1'b1;
      e.slew_crossed = slew(v, n, e.slew_periods);
    end

    if (ahead < 0) begin
      e.p.mode = VisitNoop;
    end else begin
      // Overwritten: b0 more than ReadableBehind blocks behind the block being
      // written, unless its slot still holds it as a void block
      begin
        longint behind0;
        int slot0;
        behind0 = (ring.fill - b0) & Mask32;
        slot0 = int'(b0 % RingBlocks);
        e.oldest = b0;
        e.overwritten = behind0 > ReadableBehind && behind0 < Block32 / 2 &&
            !(ring.voided[slot0] && ring.tag[slot0] == BlockTagW'(b0 >> 4));
      end

      // Void check
      all_readable = 1'b1;
      for (int j = 0; j < blocks; j++) begin
        if (!ring.readable((b0 + j) & Mask32)) all_readable = 1'b0;
      end

      if (all_readable) begin
        e.p.mode = VisitCompute;
        for (int j = 0; j < WindowChips; j++) begin
          int chip;
          chip = int'(mod_pos(longint'(n.code_chip) - 1 + j, len));
          e.p.pilot_window[j] =
              mem.chip(v.client, int'(part.code_split), int'(v.cfg.prim_base), chip);
          e.p.data_window[j] =
              mem.chip(v.client, int'(part.code_split), int'(v.cfg.data_base), chip);
        end
        for (int j = 0; j < 3; j++) begin
          e.p.sec_window[j] = mem.chip(
              v.client,
              int'(part.code_split),
              int'(v.cfg.sec_base),
              int'(mod_pos(
                  longint'(n.sec_index) - 1 + j, slen))
          );
        end
      end else begin
        e.p.mode = VisitVoid;
        e.void_crossed = span(v, n, blocks, m);
        n.next_block = block_t'(b1 + 1);
      end
    end

    e.p.spanned = ahead > 0;
    e.p.blocks = 3'(v.cfg.decim ? blocks : 1);
    e.p.chan = v.chan;
    e.p.client = v.client;
    e.p.gen = v.gen;
    e.p.block = v.block;
    e.p.decim = v.cfg.decim;
    e.p.boc = v.cfg.boc;
    e.p.tick = v.tick;
    e.p.tick_offset = v.tick_offset;
    e.p.prim_len_m1 = v.cfg.prim_len_m1;
    e.p.sec_len_m1 = v.cfg.sec_len_m1;
    e.p.dump_len_m1 = v.cfg.dump_len_m1;
    e.p.taps_n = v.cfg.taps_n;
    e.p.rec_raw = v.cfg.rec_raw;
    e.p.carr_rate = v.ctl.carr_rate;
    e.p.code_rate = v.ctl.code_rate;
    e.p.trk.boc = v.cfg.boc;
    e.p.trk.pilot = v.cfg.pilot;
    e.p.trk.dump_len_m1 = v.cfg.dump_len_m1;
    e.p.trk.coh_k = v.cfg.coh_k;
    e.p.trk.coh_offset = v.cfg.coh_offset;
    e.p.trk.loop = v.cfg.loop;
    e.p.trk.loop_bw = v.cfg.loop_bw;
    e.p.carr_step = CarrPhaseW'(phase_step(n, m));
    e.p.code_step = CodeFracW'(longint'(v.ctl.code_rate) * m);
    e.p.chips_to_boundary = (ChipW + 1)'(dlen - longint'(n.code_chip) % dlen);
    e.p.chips_to_wrap = (ChipW + 1)'(len - longint'(n.code_chip));
    e.p.nco = n;
    return e;
  endfunction

  // Random numbers
  function automatic longint pick_range(longint low, longint high);
    longint span_width;
    span_width = high - low + 1;
    return low + longint'({$urandom(), $urandom()} % span_width);
  endfunction

  // One of sides outcomes, from 0
  function automatic int roll(int sides);
    return $urandom_range(sides - 1);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Code and dump lengths: D divides L, 32 <= D <= L, 64 <= L <= 16384
  function automatic cfg_t pick_lengths(cfg_t cfg);
    int choice;
    int dlen;
    int multiple;
    int max_multiple;
    int choices[12] = '{32, 33, 64, 93, 100, 341, 1023, 2046, 4092, 5115, 10230, 16384};
    dlen = chance(70) ? choices[$urandom_range(11)] : int'(pick_range(32, 16384));
    max_multiple = 16384 / dlen;
    choice = roll(4);
    case (choice)
      0: multiple = 1;
      1: multiple = max_multiple;
      default: multiple = int'(pick_range(1, max_multiple));
    endcase
    if (dlen * multiple < 64) multiple = (64 + dlen - 1) / dlen;
    cfg.dump_len_m1 = ChipW'(dlen - 1);
    cfg.prim_len_m1 = ChipW'(dlen * multiple - 1);
    choice = roll(9);
    case (choice)
      0, 1: cfg.sec_len_m1 = '0;
      2: cfg.sec_len_m1 = SecW'(4095);
      3: cfg.sec_len_m1 = SecW'($urandom_range(1, 3));
      4: cfg.sec_len_m1 = SecW'(pick_range(31, 100));
      5: cfg.sec_len_m1 = SecW'(32 * $urandom_range(1, 4) + $urandom_range(2) - 1);
      default: cfg.sec_len_m1 = SecW'($urandom_range(4095));
    endcase
    return cfg;
  endfunction

  // A word base inside the owner's partition, near its end, or past it
  function automatic logic [CodeAddrW-1:0] pick_base(bit client, part_t part);
    int owned;
    owned = client ? int'(CodeWords) - int'(part.code_split) : int'(part.code_split);
    if (owned > 0 && chance(80)) begin
      if (chance(20)) return CodeAddrW'(owned - $urandom_range(1, owned < 8 ? owned : 8));
      return CodeAddrW'($urandom_range(owned - 1));
    end
    return CodeAddrW'($urandom());
  endfunction

  function automatic logic [ChipW-1:0] pick_chip(longint len);
    int choice;
    choice = roll(7);
    case (choice)
      0: return '0;
      1: return ChipW'(len - 1);
      2: return ChipW'(len - $urandom_range(1, len < 45 ? len : 45));
      3: return ChipW'(len - $urandom_range(1, 8));
      default: return ChipW'(pick_range(0, len - 1));
    endcase
  endfunction

  function automatic logic [SecW-1:0] pick_sec(longint slen);
    int choice;
    choice = roll(5);
    case (choice)
      0: return '0;
      1: return SecW'(slen - 1);
      2: return SecW'(mod_pos(32 * pick_range(1, 4) + $urandom_range(2) - 1, slen));
      default: return SecW'(pick_range(0, slen - 1));
    endcase
  endfunction

  function automatic logic [CodeFracW-1:0] pick_frac();
    int choice;
    choice = roll(6);
    case (choice)
      0: return '0;
      1: return '1;
      2: return CodeFracW'(32'hFFFF_0000 + $urandom_range(65535));
      default: return $urandom();
    endcase
  endfunction

  // Blocks from b0 to the channel's next block: 0 is the usual case
  function automatic longint pick_ahead(bit decim);
    int choice;
    choice = roll(20);
    case (choice)
      0, 1, 2, 3, 4, 5, 6: return 0;
      7, 8: return -pick_range(1, 5);
      9: return -pick_range(6, 1 << 20);
      10, 11, 12: return pick_range(1, 3) * (decim ? 4 : 1);
      13: return 1;
      14: return pick_range(1, 64);
      15: return pick_range(65, 1 << 12);
      16: return pick_range(1 << 12, 1 << 20);
      17: return pick_range((1 << 24) - 16, (1 << 24) + 16);
      18: return pick_range(1 << 20, (1 << 24) + (1 << 20));
      default: return decim ? 4 * pick_range(1, 50) : pick_range(1, 200);
    endcase
  endfunction

  // One random visit against the ring
  function automatic visit_t random_visit(tb_ring ring, part_t part);
    int choice;
    visit_t v;
    longint len;
    longint dlen;
    longint slen;
    longint b0;
    longint next;
    int behind;
    int m;

    v = '0;
    v.chan = chan_t'($urandom());
    v.client = 1'(($urandom()));
    v.gen = gen_t'($urandom());
    v.tick = chance(20);
    v.tick_offset = 10'($urandom_range(255) * 4);

    v.cfg.boc = 1'($urandom());
    v.cfg.pilot = 1'($urandom());
    v.cfg.decim = chance(35);
    v.cfg = pick_lengths(v.cfg);
    len = longint'(v.cfg.prim_len_m1) + 1;
    dlen = longint'(v.cfg.dump_len_m1) + 1;
    slen = longint'(v.cfg.sec_len_m1) + 1;
    m = v.cfg.decim ? 4 : 1;
    v.cfg.prim_base = pick_base(v.client, part);
    v.cfg.data_base = chance(30) ? v.cfg.prim_base : pick_base(v.client, part);
    v.cfg.sec_base = pick_base(v.client, part);
    v.cfg.taps_n = TapsW'($urandom_range(2, 4));
    v.cfg.coh_k = 5'($urandom_range(1, 20));
    v.cfg.rec_raw = 1'($urandom());
    v.cfg.coh_offset = 5'($urandom());
    v.cfg.loop = {4'b0, 28'($urandom())};
    v.cfg.loop_bw = {2'b0, 30'($urandom())};
    v.cfg.init_chip = chance(40) ? ChipW'(dlen * pick_range(0, len / dlen - 1)) : pick_chip(len);
    v.cfg.init_sec = pick_sec(slen);
    v.cfg.init_frac = chance(40) ? '0 : pick_frac();
    v.cfg.init_carr = $urandom();

    choice = roll(5);

    case (choice)
      0: v.ctl.code_rate = '0;
      1: v.ctl.code_rate = CodeRateW'((1 << 27) - 1);
      2: v.ctl.code_rate = CodeRateW'(107374182 + $signed($urandom_range(2000000)) - 1000000);
      default: v.ctl.code_rate = CodeRateW'($urandom_range((1 << 27) - 1));
    endcase
    v.ctl.carr_freq = {$urandom(), $urandom()};
    v.ctl.carr_rate = chance(30) ? 32'($signed($urandom_range(2000)) - 1000) : $urandom();
    choice = roll(6);
    case (choice)
      0: v.ctl.slew = 32'($signed($urandom_range(200)) - 100);
      1: v.ctl.slew = chance(50) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      2: v.ctl.slew = {16'($signed($urandom_range(64)) - 32), 16'h0};
      default: v.ctl.slew = $urandom();
    endcase
    v.ctl.carr_pending = chance(40);
    v.ctl.slew_pending = chance(40);

    v.nco.carr_phase = $urandom();
    v.nco.carr_freq = {$urandom(), $urandom()};
    v.nco.code_chip = pick_chip(len);
    v.nco.code_frac = pick_frac();
    v.nco.sec_index = pick_sec(slen);
    v.nco.epoch = chance(10) ? '1 - EpochW'($urandom_range(3)) : $urandom();
    v.nco.taps_n = TapsW'($urandom_range(2, 4));
    v.nco.epoch_invalid = 1'($urandom());
    v.nco.epoch_sat = 1'($urandom());
    v.nco.epoch_span = 1'($urandom());
    v.nco.skipped = chance(20) ? SkippedW'(65535 - $urandom_range(3)) : SkippedW'($urandom());
    for (int j = 0; j < NumCorr; j++) begin
      v.nco.acc[j].i = AccW'($urandom());
      v.nco.acc[j].q = AccW'($urandom());
    end

    // Slews to the next boundary or back to the epoch start, exactly or one
    // step either side, and slews of up to three periods
    if (v.ctl.slew_pending && chance(40)) begin
      longint chip;
      longint distance;
      chip = longint'(v.nco.code_chip);
      v.nco.code_frac[15:0] = '0;
      choice = roll(4);
      case (choice)
        0: distance = (dlen - chip % dlen) * 65536 - longint'(v.nco.code_frac >> 16);
        1: distance = -((chip % dlen) * 65536 + longint'(v.nco.code_frac >> 16));
        2: distance = (len - chip) * 65536 - longint'(v.nco.code_frac >> 16);
        default:
        distance = (len < 8192 ? pick_range(-3, 3) : pick_range(-1, 1)) * len * 65536 +
            pick_range(-65536, 65536);
      endcase
      v.ctl.slew = 32'(distance + pick_range(-1, 1));
    end

    // Block numbers: b1 behind the fill block, mostly readable
    choice = roll(10);
    case (choice)
      0: behind = 0;
      1: behind = ReadableBehind - (m - 1) + $urandom_range(1, 3);
      2: behind = ReadableBehind - (m - 1);
      3: behind = $urandom_range(17, 40);
      default: behind = $urandom_range(1, ReadableBehind - (m - 1));
    endcase
    v.block = block_t'(ring.fill - behind);
    b0 = (longint'(v.block) - (m - 1)) & Mask32;
    next = (b0 - pick_ahead(v.cfg.decim)) & Mask32;

    // Short visit of a moved channel, mostly with the next block inside the
    // group
    v.short_group = v.cfg.decim && chance(30);
    if (v.short_group && chance(70)) next = (b0 + $urandom_range(1, 3)) & Mask32;
    // A one-block span or void block that ends exactly on a boundary: C is
    // whole chips per block, and the code lands on a multiple of D
    if (chance(4)) begin
      int chips;
      chips = $urandom_range(1, 7);
      v.cfg.decim = 1'b0;
      v.block = block_t'(ring.fill - $urandom_range(1, ReadableBehind));
      b0 = longint'(v.block);
      next = (b0 - $urandom_range(1)) & Mask32;
      v.ctl.code_rate = CodeRateW'(chips << 24);
      v.ctl.slew_pending = 1'b0;
      v.short_group = 1'b0;
      v.nco.code_frac = '0;
      v.nco.code_chip = ChipW'(mod_pos(dlen * pick_range(1, len / dlen) - chips, len));
    end

    v.init = chance(15);
    if (v.init) begin
      v.cfg.start_block = block_t'(next);
      v.nco.next_block  = $urandom();
    end else begin
      v.nco.next_block  = block_t'(next);
      v.cfg.start_block = $urandom();
    end
    return v;
  endfunction

  // Fill block for a batch: far from the 32-bit wrap unless asked
  function automatic longint pick_fill(bit wrap);
    if (wrap) return (Block32 + longint'($signed($urandom_range(80)) - 40)) & Mask32;
    return pick_range(1 << 26, Block32 - (1 << 26));
  endfunction
endpackage
