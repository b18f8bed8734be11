// Directed and random cases of the correlator engine testbench

localparam bit [31:0] ChipPer64 = 32'h0400_0000;
localparam bit [31:0] MaxCodeRate = 32'h07FF_FFFF;

// Three satellites on noise, tracked by full-rate, BOC, client 1 and decimated channels
task automatic case_basic();
  sx_ref_channel chans[$];
  sx_sat sat;
  longint start;
  longint first;
  real chip_rate;
  real chips;
  bit [31:0] frac;
  start = next_block + 2;
  first = start * BlockSamples;
  sig   = new(SigNoisy, longint'(seed));
  sig.begin_at(next_block * BlockSamples);
  sat = sat_from_memory(1000, 1023, 1'b0, 100.25, 1200.0);
  sig.add_sat(sat);
  sat = sat_from_memory(2000, 4092, 1'b1, 3000.6, -2500.0);
  sig.add_sat(sat);
  sat = sat_from_memory(CodeSplit + 500, 1023, 1'b0, 10.0, 300.0);
  sig.add_sat(sat);

  chip_rate = ChipRate * (1.0 + 1200.0 / CarrierL1) / SampleRate;
  chips = 100.25 + chip_rate * real'(first);
  chips = chips - 1023.0 * $floor(chips / 1023.0);
  frac = 32'(longint'((chips - $floor(chips)) * 4294967296.0));
  chans.push_back(make_channel(
                  0,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  1,
                  1000,
                  3000,
                  5000,
                  int'($floor(
                      chips
                  )),
                  0,
                  frac,
                  32'h0,
                  start,
                  2,
                  freq_word(
                      1200.0
                  ),
                  0,
                  rate_word(
                      1200.0)
                  ));
  chans.push_back(make_channel(
                  5,
                  1'b0,
                  1'b0,
                  1'b1,
                  4092,
                  44,
                  25,
                  2000,
                  3000,
                  5000,
                  1234,
                  7,
                  32'h8000_0000,
                  32'h4000_0000,
                  start,
                  4,
                  freq_word(
                      -2500.0
                  ),
                  0,
                  rate_word(
                      -2500.0)
                  ));
  chans.push_back(make_channel(
                  70,
                  1'b1,
                  1'b0,
                  1'b0,
                  1023,
                  1023,
                  20,
                  500,
                  600,
                  700,
                  5,
                  3,
                  32'h1234_5678,
                  32'h9000_0000,
                  start,
                  3,
                  freq_word(
                      300.0
                  ),
                  0,
                  rate_word(
                      300.0)
                  ));
  chans.push_back(make_channel(
                  9,
                  1'b0,
                  1'b1,
                  1'b0,
                  1023,
                  33,
                  1,
                  1000,
                  3000,
                  5000,
                  int'($floor(
                      chips
                  )),
                  0,
                  frac,
                  32'h0,
                  start,
                  4,
                  freq_word(
                      1200.0
                  ),
                  0,
                  rate_word(
                      1200.0)
                  ));
  phase_of[9] = 1;
  chans.push_back(make_channel(
                  100,
                  1'b1,
                  1'b1,
                  1'b1,
                  4092,
                  4092,
                  1,
                  2000,
                  2100,
                  2200,
                  17,
                  0,
                  32'h0,
                  32'h0,
                  start + 1,
                  3,
                  freq_word(
                      -800.0
                  ),
                  0,
                  rate_word(
                      -800.0)
                  ));
  phase_of[100] = 2;
  rounds(chans, 70, 10);
  wait_quiet("basic");
endtask

// Epochs ending on the first, last, and lane 0 or 7 sample of a visit
task automatic case_edges();
  sx_ref_channel chans[$];
  longint start;
  start = next_block + 1;
  sig   = new(SigRandom, longint'(seed) + 11);
  // 64 samples a chip and 32-chip epochs, so an epoch is exactly eight blocks
  chans.push_back(make_channel(
                  1,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  3,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  ChipPer64
                  ));
  chans.push_back(make_channel(
                  2,
                  1'b0,
                  1'b0,
                  1'b1,
                  64,
                  32,
                  3,
                  300,
                  400,
                  500,
                  31,
                  2,
                  32'hFC00_0000,
                  32'h0,
                  start,
                  2,
                  freq_word(
                      500.0
                  ),
                  0,
                  ChipPer64
                  ));
  chans.push_back(make_channel(
                  3,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  1,
                  300,
                  400,
                  500,
                  31,
                  0,
                  32'hE000_0000,
                  32'h0,
                  start,
                  3,
                  64'd0,
                  0,
                  ChipPer64
                  ));
  chans.push_back(make_channel(
                  4,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  1,
                  300,
                  400,
                  500,
                  31,
                  0,
                  32'hE400_0000,
                  32'h0,
                  start,
                  3,
                  64'd0,
                  0,
                  ChipPer64
                  ));
  chans.push_back(make_channel(
                  6,
                  1'b0,
                  1'b1,
                  1'b0,
                  64,
                  32,
                  2,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  ChipPer64 >> 2
                  ));
  phase_of[6] = int'((start + 3) % 4);
  chans.push_back(make_channel(
                  7,
                  1'b0,
                  1'b1,
                  1'b1,
                  64,
                  32,
                  2,
                  300,
                  400,
                  500,
                  31,
                  1,
                  32'hFC00_0000,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  ChipPer64 >> 2
                  ));
  phase_of[7] = int'((start + 3) % 4);
  repeat (6) begin
    longint b;
    repeat (8) begin
      b = round_block();
      round_next = b + 1;
      foreach (chans[k]) begin
        if (!due(chans[k], b)) continue;
        // Ticks on the samples either side of each boundary
        case (chans[k].chan)
          1: request(chans[k], b, 1'b1, 255);
          2: request(chans[k], b, 1'b1, (b % 2 == 0) ? 0 : 1);
          3: request(chans[k], b, 1'b1, (b % 2 == 0) ? 7 : 8);
          6: request(chans[k], b, 1'b1, 1020);
          7: request(chans[k], b, 1'b1, (b % 8 == 3) ? 0 : 4);
          default: request(chans[k], b);
        endcase
      end
      while (next_block <= b) write_block(next_block);
    end
  end
  wait_quiet("edges");
endtask

// Code and secondary wraps at the largest code rate, BOC and decimated
task automatic case_wrap();
  sx_ref_channel chans[$];
  longint start;
  start = next_block + 1;
  sig   = new(SigRandom, longint'(seed) + 12);
  chans.push_back(make_channel(
                  10,
                  1'b0,
                  1'b0,
                  1'b1,
                  64,
                  64,
                  5,
                  600,
                  700,
                  800,
                  60,
                  4,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  freq_word(
                      2000.0
                  ),
                  0,
                  MaxCodeRate
                  ));
  chans.push_back(make_channel(
                  11,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  3,
                  600,
                  700,
                  800,
                  0,
                  2,
                  32'hFFFF_FFFF,
                  32'h0,
                  start,
                  2,
                  freq_word(
                      -4000.0
                  ),
                  0,
                  MaxCodeRate
                  ));
  chans.push_back(make_channel(
                  12,
                  1'b0,
                  1'b1,
                  1'b0,
                  128,
                  32,
                  7,
                  600,
                  700,
                  800,
                  100,
                  6,
                  32'h0,
                  32'h0,
                  start,
                  3,
                  64'd0,
                  0,
                  MaxCodeRate
                  ));
  phase_of[12] = 0;
  chans.push_back(make_channel(
                  13,
                  1'b0,
                  1'b0,
                  1'b0,
                  16384,
                  512,
                  4096,
                  6000,
                  7000,
                  8000,
                  16380,
                  4095,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  MaxCodeRate
                  ));
  chans.push_back(make_channel(
                  71,
                  1'b1,
                  1'b1,
                  1'b1,
                  16384,
                  16384,
                  4096,
                  1000,
                  2000,
                  3000,
                  16370,
                  4095,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  MaxCodeRate
                  ));
  phase_of[71] = 2;
  rounds(chans, 48, 20);
  wait_quiet("wrap");
endtask

// Visits before the start block, and a decimated start inside a group
task automatic case_noop();
  sx_ref_channel chans[$];
  longint start;
  longint group_first;
  start = next_block + 5;
  sig   = new(SigRandom, longint'(seed) + 13);
  chans.push_back(make_channel(
                  14,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  7,
                  0,
                  32'h1000_0000,
                  32'h0,
                  start,
                  3,
                  freq_word(
                      700.0
                  ),
                  1000,
                  rate_word(
                      700.0)
                  ));
  // Group b0 .. b0+3 with the start at b0+2, so the first group is skipped
  group_first = next_block + 4 - (next_block % 4);
  chans.push_back(make_channel(
                  15,
                  1'b0,
                  1'b1,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  7,
                  0,
                  32'h1000_0000,
                  32'h0,
                  group_first + 2,
                  3,
                  freq_word(
                      700.0
                  ),
                  1000,
                  rate_word(
                      700.0)
                  ));
  phase_of[15] = 3;
  rounds(chans, 3, 50);
  // Commands while only no-op visits happen
  void'(chans[0].write_reg(RegSlew, 32'h0001_8000));
  void'(chans[0].write_reg(RegFreqLo, 32'h0));
  void'(chans[0].write_reg(RegFreqHi, 32'h1));
  void'(chans[1].write_reg(RegSlew, 32'hFFFF_0000));
  rounds(chans, 16, 50);
  wait_quiet("noop");
endtask

// Spans short and long, ending on a boundary, and with a rate
task automatic case_span();
  sx_ref_channel a;
  sx_ref_channel b;
  sx_ref_channel c;
  sx_ref_channel d;
  sx_ref_channel e;
  sx_ref_channel chans[$];
  longint start;
  sig = new(SigRandom, longint'(seed) + 14);
  start = next_block + 1;
  a = make_channel(
      16,
      1'b0,
      1'b0,
      1'b0,
      64,
      32,
      5,
      300,
      400,
      500,
      0,
      0,
      32'h0,
      32'h0,
      start,
      4,
      freq_word(
          900.0
      ),
      40000,
      ChipPer64
  );
  b = make_channel(
      17,
      1'b0,
      1'b0,
      1'b1,
      1023,
      33,
      20,
      1100,
      1200,
      1300,
      3,
      1,
      32'h0,
      32'h0,
      start,
      3,
      freq_word(
          -900.0
      ),
      -40000,
      rate_word(
          -900.0)
  );
  c = make_channel(
      18,
      1'b0,
      1'b1,
      1'b0,
      64,
      32,
      5,
      300,
      400,
      500,
      0,
      0,
      32'h0,
      32'h0,
      start,
      2,
      freq_word(
          100.0
      ),
      123456,
      MaxCodeRate
  );
  phase_of[18] = int'((start + 3) % 4);
  d = make_channel(
      19,
      1'b0,
      1'b0,
      1'b0,
      64,
      32,
      5,
      300,
      400,
      500,
      20,
      0,
      32'h0,
      32'h0,
      start,
      2,
      freq_word(
          100.0
      ),
      7,
      MaxCodeRate
  );
  e = make_channel(
      72,
      1'b1,
      1'b0,
      1'b0,
      2046,
      1023,
      9,
      100,
      200,
      300,
      1000,
      8,
      32'h0,
      32'h0,
      start,
      2,
      freq_word(
          100.0
      ),
      7,
      rate_word(
          100.0)
  );

  // One block, then a gap of seven blocks that ends exactly on the next boundary
  write_blocks(1);
  request(a, start);
  request(b, start);
  request(d, start);
  request(e, start);
  write_blocks(8);
  request(a, start + 8);
  request(b, start + 3);
  request(b, start + 8);
  request(d, start + 2);
  write_blocks(12);
  request(a, start + 10);
  request(a, start + 19);
  request(b, start + 20);
  request(c, start + 19 - ((start + 19 - longint'(phase_of[18])) % 4));
  request(d, start + 20, 1'b1, 5);
  write_blocks(4);
  chans = '{a, b, c, d, e};
  rounds(chans, 8, 10);
  wait_quiet("span short");

  // Long gaps; the skipped count saturates for channels c and d
  jump_ring(next_block + 20_000);
  rounds(chans, 6, 10);
  jump_ring(next_block + 300_001);
  rounds(chans, 6, 10);
  // A span of 2^24 + 5 blocks counts as five
  jump_ring(next_block + (64'd1 << 24) + 5);
  rounds(chans, 6, 10);
  wait_quiet("span long");
endtask

// Void blocks and blocks overwritten before the visit
task automatic case_void();
  sx_ref_channel chans[$];
  sx_ref_channel lag;
  longint start;
  longint old;
  sig   = new(SigRandom, longint'(seed) + 15);
  start = next_block + 1;
  chans.push_back(make_channel(
                  20,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  7,
                  0,
                  32'h1000_0000,
                  32'h0,
                  start,
                  3,
                  freq_word(
                      700.0
                  ),
                  1000,
                  rate_word(
                      700.0)
                  ));
  chans.push_back(make_channel(
                  21,
                  1'b0,
                  1'b1,
                  1'b1,
                  64,
                  32,
                  4,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  freq_word(
                      -50.0
                  ),
                  -3000,
                  MaxCodeRate
                  ));
  phase_of[21] = 1;
  chans.push_back(make_channel(
                  22,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  4,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  freq_word(
                      -50.0
                  ),
                  -3000,
                  MaxCodeRate
                  ));
  lag = make_channel(
      23,
      1'b0,
      1'b0,
      1'b0,
      64,
      32,
      4,
      300,
      400,
      500,
      5,
      0,
      32'h0,
      32'h0,
      start,
      4,
      freq_word(
          -50.0
      ),
      -3000,
      MaxCodeRate
  );
  rounds(chans, 4, 0);
  request(lag, next_block - 1);
  repeat (10) begin
    void_plan[next_block] = 1'b1;
    rounds(chans, 3, 20);
  end
  // The lagging channel reaches for a block the ring no longer holds
  old = next_block - 1;
  rounds(chans, 17, 0);
  request(lag, old, 1'b1, 4);
  request(lag, next_block - 1);
  rounds(chans, 4, 0);
  wait_quiet("void");
endtask

// Carrier and slew commands, each applied once
task automatic case_commands();
  sx_ref_channel chans[$];
  sx_ref_channel a;
  sx_ref_channel b;
  sx_ref_channel c;
  longint start;
  sig = new(SigRandom, longint'(seed) + 16);
  start = next_block + 1;
  a = make_channel(
      24,
      1'b0,
      1'b0,
      1'b0,
      1023,
      1023,
      1,
      900,
      950,
      990,
      2,
      0,
      32'h0,
      32'h0,
      start,
      3,
      freq_word(
          700.0
      ),
      5000,
      rate_word(
          700.0)
  );
  b = make_channel(
      25,
      1'b0,
      1'b1,
      1'b1,
      4092,
      1023,
      25,
      2000,
      3000,
      5000,
      0,
      0,
      32'h0,
      32'h0,
      start,
      4,
      freq_word(
          -300.0
      ),
      0,
      rate_word(
          -300.0)
  );
  phase_of[25] = 0;
  c = make_channel(
      26,
      1'b0,
      1'b0,
      1'b0,
      128,
      32,
      2,
      300,
      400,
      500,
      0,
      0,
      32'h0,
      32'h0,
      start,
      2,
      64'd0,
      0,
      ChipPer64
  );
  chans = '{a, b, c};
  rounds(chans, 3, 0);

  // Rate alone must not reload the frequency
  void'(a.write_reg(RegRate, 32'hFFFF_0000));
  rounds(chans, 3, 0);
  void'(a.write_reg(RegFreqLo, 32'h0012_3456));
  void'(a.write_reg(RegFreqHi, 32'h0000_0001));
  rounds(chans, 3, 0);

  // Slew then a code rate write; the slew stays applied once
  void'(a.write_reg(RegSlew, 32'h0003_4000));
  void'(a.write_reg(RegCodeRate, rate_word(0.0)));
  void'(b.write_reg(RegSlew, 32'hFFF0_0000));
  void'(c.write_reg(RegSlew, 32'hFFFF_8000));
  rounds(chans, 8, 10);

  // A slew back across chip 0 and a forward slew over a boundary
  void'(c.write_reg(RegSlew, 32'hFF00_0000));
  rounds(chans, 4, 0);
  void'(c.write_reg(RegSlew, 32'h0020_0000));
  rounds(chans, 4, 0);

  // Seventeen carrier commands between two visits act once
  for (int k = 0; k < 17; k++) begin
    void'(b.write_reg(RegFreqLo, 32'(k * 1000)));
    void'(b.write_reg(RegFreqHi, 32'h0000_FFFF));
  end
  rounds(chans, 8, 0);

  // A slew and then a frequency write, which must not repeat the slew
  void'(a.write_reg(RegSlew, 32'h0001_0000));
  rounds(chans, 2, 0);
  void'(a.write_reg(RegFreqLo, 32'h0000_1000));
  void'(a.write_reg(RegFreqHi, 32'h0000_0000));
  rounds(chans, 3, 0);

  // Sixteen slews between two visits of the decimated channel act once, with
  // the last word, where a four-bit command number would have wrapped
  wait_quiet("commands, before the slews");
  for (int k = 1; k <= 16; k++) void'(b.write_reg(RegSlew, 32'(k) << 16));
  rounds(chans, 8, 0);
  wait_quiet("commands");
endtask

// Open-loop frequency ramps, up to the 48-bit wrap
task automatic case_ramp();
  sx_ref_channel chans[$];
  longint start;
  sig   = new(SigRandom, longint'(seed) + 17);
  start = next_block + 1;
  chans.push_back(make_channel(
                  27,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  2,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  3,
                  freq_word(
                      4000.0
                  ),
                  123456789,
                  rate_word(
                      4000.0)
                  ));
  chans.push_back(make_channel(
                  28,
                  1'b0,
                  1'b1,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  2,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  3,
                  freq_word(
                      -4000.0
                  ),
                  -98765432,
                  rate_word(
                      -4000.0)
                  ));
  phase_of[28] = 2;
  chans.push_back(make_channel(
                  29,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  1,
                  900,
                  950,
                  990,
                  2,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  3,
                  64'sh7FFF_FFFF_FFFF - 64'sd100 * 64'sd2147483647,
                  2147483647,
                  rate_word(
                      0.0)
                  ));
  rounds(chans, 200, 5);
  wait_quiet("ramp");
endtask

// Live changes of N across boundaries
task automatic case_taps();
  sx_ref_channel chans[$];
  longint start;
  sig   = new(SigRandom, longint'(seed) + 18);
  start = next_block + 1;
  chans.push_back(make_channel(
                  30,
                  1'b0,
                  1'b0,
                  1'b1,
                  64,
                  32,
                  1,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  2,
                  64'd0,
                  0,
                  ChipPer64
                  ));
  chans.push_back(make_channel(
                  31,
                  1'b0,
                  1'b1,
                  1'b0,
                  64,
                  32,
                  1,
                  300,
                  400,
                  500,
                  0,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  2,
                  64'd0,
                  0,
                  ChipPer64
                  ));
  phase_of[31] = 0;
  for (int k = 0; k < 12; k++) begin
    int taps;
    taps = 2 + (k % 3);
    foreach (chans[j]) void'(chans[j].write_reg(RegTrack, {23'd0, 1'b1, 5'd1, 3'(taps)}));
    rounds(chans, 3, 0);
  end
  wait_quiet("taps");
endtask

// Accumulators clamp both ways on a constant input
task automatic case_saturation();
  sx_ref_channel chans[$];
  longint start;
  sig = new(SigConst, 1);
  sig.const_i = 7;
  sig.const_q = 7;
  start = next_block + 1;
  // 19 chips at 2^-13 chip a sample end the epoch after exactly 608 blocks
  chans.push_back(make_channel(
                  32,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  1,
                  ZeroWords,
                  ZeroWords,
                  ZeroWords,
                  13,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  32'h0008_0000
                  ));
  chans.push_back(make_channel(
                  33,
                  1'b0,
                  1'b0,
                  1'b0,
                  64,
                  32,
                  1,
                  OneWords,
                  OneWords,
                  ZeroWords,
                  13,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  2,
                  64'd0,
                  0,
                  32'h0008_0000
                  ));
  rounds(chans, 610, 0);
  wait_quiet("saturation");
endtask

// Reads outside the owner's code partition return zero
task automatic case_partition();
  sx_ref_channel chans[$];
  longint start;
  sig   = new(SigRandom, longint'(seed) + 19);
  start = next_block + 1;
  chans.push_back(make_channel(
                  34,
                  1'b0,
                  1'b0,
                  1'b0,
                  1023,
                  33,
                  64,
                  CodeSplit - 10,
                  CodeSplit - 5,
                  CodeSplit - 1,
                  300,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  rate_word(
                      0.0)
                  ));
  chans.push_back(make_channel(
                  73,
                  1'b1,
                  1'b0,
                  1'b1,
                  1023,
                  33,
                  64,
                  int'(CodeWords) - CodeSplit - 8,
                  int'(CodeWords) - CodeSplit - 2,
                  int'(CodeWords) - CodeSplit - 1,
                  200,
                  40,
                  32'h0,
                  32'h0,
                  start,
                  4,
                  64'd0,
                  0,
                  MaxCodeRate
                  ));
  rounds(chans, 24, 0);
  wait_quiet("partition");
endtask

// Core reset in mid-traffic, then a visit in the first cycle after it
task automatic case_reset();
  sx_ref_channel chans[$];
  longint start;
  sig   = new(SigRandom, longint'(seed) + 20);
  start = next_block + 1;
  for (int k = 0; k < 6; k++)
    chans.push_back(make_channel(
                    40 + k,
                    1'b0,
                    k % 2 == 1,
                    1'b0,
                    1023,
                    33,
                    1,
                    900,
                    950,
                    990,
                    k,
                    0,
                    32'h0,
                    32'h0,
                    start,
                    3,
                    freq_word(
                        100.0
                    ),
                    0,
                    rate_word(
                        100.0)
                    ));
  rounds(chans, 6, 0);
  repeat (40 + $urandom_range(60)) @(posedge clk);
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  pending.delete();
  in_flight.delete();
  code_ops.delete();
  code_wait.delete();
  search_ops.delete();
  search_wait.delete();
  foreach (expect_of[c]) begin
    expect_of[c].nco.delete();
    expect_of[c].dump.delete();
    expect_of[c].tick.delete();
    busy[c] = 1'b0;
  end
  last_accept = -1;
  repeat (5) @(posedge clk);

  // Fresh enables are queued so the first visit is offered at once
  foreach (chans[k]) begin
    generation[chans[k].chan] = generation[chans[k].chan] + 1'b1;
    chans[k].cfg.start_block  = block_t'(next_block - 1);
    chans[k].enabled(generation[chans[k].chan]);
    request(chans[k], next_block - 1);
  end
  code_read(1234);
  @(negedge clk);
  rst_n = 1'b1;
  rounds(chans, 8, 10);
  wait_quiet("reset");
endtask

// Decimated channels moved to each other phase, under a rate ramp. The first
// visit in the new phase is short, so every block enters the epochs once.
task automatic case_short();
  sx_ref_channel chans[$];
  longint start;
  sig   = new(SigRandom, longint'(seed) + 29);
  start = next_block + 1;
  for (int k = 0; k < 3; k++) begin
    chans.push_back(make_channel(
                    40 + k,
                    1'(k),
                    1'b1,
                    1'(k == 1),
                    1023,
                    33,
                    1,
                    900,
                    950,
                    990,
                    $urandom_range(
                        1000
                    ),
                    0,
                    $urandom(),
                    $urandom(),
                    start,
                    2 + k,
                    freq_word(
                        1500.0 * (k - 1)
                    ),
                    400000 * (k - 1) + 777,
                    rate_word(
                        1500.0 * (k - 1))
                    ));
    phase_of[40+k] = k;
  end
  rounds(chans, 12);

  // Moves by one, two, three and two blocks. As in the scheduler, a channel
  // changes phase right after a round of its old phase has visited it.
  for (int step = 1; step <= 4; step++) begin
    int todo[int];
    foreach (chans[k]) todo[chans[k].chan] = step == 4 ? 2 : step;
    if (step == 4) void'(chans[0].write_reg(RegSlew, 32'h0003_0000));
    repeat (12) begin
      longint b;
      rounds(chans, 1);
      b = round_next - 1;
      foreach (chans[k]) begin
        int c;
        c = chans[k].chan;
        if (todo.exists(c) && b % 4 == longint'(phase_of[c])) begin
          phase_of[c]   = (phase_of[c] + todo[c]) % 4;
          short_next[c] = 1'b1;
          todo.delete(c);
        end
      end
    end
  end
  wait_quiet("short");
endtask

// Random channels, commands, skips, void blocks and re-enables
task automatic case_random(int channel_count, int blocks);
  sx_ref_channel chans[$];
  int lengths[8] = '{64, 128, 1023, 2046, 4092, 10230, 16384, 0};
  sig = new(SigRandom, longint'(seed) * 31 + 7);
  idle_percent = 5;
  search_percent = 2;
  for (int k = 0; k < channel_count; k++) begin
    int chan;
    bit taken;
    do begin
      chan  = $urandom_range(NumChannels - 1);
      taken = 1'b0;
      foreach (chans[j]) if (chans[j].chan == chan) taken = 1'b1;
    end while (taken);
    chans.push_back(random_channel(chan, lengths));
  end

  for (int blk = 0; blk < blocks; blk++) begin
    longint b;
    b = round_block();
    round_next = b + 1;
    if ($urandom_range(99) < 3) void_plan[b+1] = 1'b1;
    foreach (chans[k]) begin
      sx_ref_channel ch;
      ch = chans[k];
      // Live writes
      if ($urandom_range(99) < 4) begin
        void'(ch.write_reg(RegFreqLo, $urandom()));
        void'(ch.write_reg(RegFreqHi, {16'd0, 16'($urandom())}));
      end
      if ($urandom_range(99) < 4) void'(ch.write_reg(RegRate, $urandom()));
      if ($urandom_range(99) < 3) void'(ch.write_reg(RegCodeRate, $urandom() & MaxCodeRate));
      if ($urandom_range(99) < 3) void'(ch.write_reg(RegSlew, $urandom()));
      if ($urandom_range(99) < 3)
        void'(ch.write_reg(RegTrack, {23'd0, 1'($urandom()), 5'd1, 3'(2 + $urandom_range(2))}));
      // Disable and enable again with a new configuration
      if ($urandom_range(999) < 8) begin
        chans[k] = random_channel(ch.chan, lengths);
        ch = chans[k];
      end
      if (due(ch, b) && $urandom_range(99) >= 4) begin
        bit with_tick;
        with_tick = $urandom_range(99) < 8;
        request(ch, b, with_tick, ch.cfg.decim ? 4 * $urandom_range(255) : $urandom_range(255));
      end
    end
    // Host traffic on the scratch words
    if ($urandom_range(99) < 20)
      code_write(ScratchWords + $urandom_range(CodeSplit - ScratchWords - 1), $urandom());
    if ($urandom_range(99) < 20) code_read($urandom_range(CodeWords - 1));
    while (next_block <= b) write_block(next_block);
  end
  wait_quiet("random");
  idle_percent   = 0;
  search_percent = 0;
endtask

function automatic sx_ref_channel random_channel(int chan, int lengths[8]);
  bit client;
  int len;
  int dump_len;
  int sec_len;
  int words;
  int divisors[$];
  int prim_base;
  int data_base;
  int sec_base;
  int part_words;
  int first_word;
  bit decim;
  sx_ref_channel ch;
  client = chan >= 64;
  len = lengths[$urandom_range(7)];
  if (len == 0) len = 64 + $urandom_range(16384 - 64);
  for (int d = 32; d <= len; d++) if (len % d == 0) divisors.push_back(d);
  dump_len = divisors[$urandom_range(divisors.size()-1)];
  case ($urandom_range(
      3
  ))
    0: sec_len = 1;
    1: sec_len = 1 + $urandom_range(30);
    2: sec_len = 1 + $urandom_range(4095);
    default: sec_len = 4096;
  endcase
  words = (len + 31) / 32;
  part_words = client ? int'(CodeWords) - CodeSplit : ScratchWords;
  first_word = client ? 0 : 128;
  prim_base = first_word + $urandom_range(part_words - first_word - words);
  data_base = first_word + $urandom_range(part_words - first_word - words);
  sec_base = first_word + $urandom_range(part_words - first_word - (sec_len + 31) / 32);
  decim = $urandom_range(99) < 30;
  ch = make_channel(
      chan,
      client,
      decim,
      1'($urandom()),
      len,
      dump_len,
      sec_len,
      prim_base,
      data_base,
      sec_base,
      $urandom_range(
          len - 1
      ),
      $urandom_range(
          sec_len - 1
      ),
      $urandom(),
      $urandom(),
      next_block + $urandom_range(
          6
      ),
      2 + $urandom_range(
          2
      ),
      freq_word(
          real'($urandom_range(10000)) - 5000.0
      ),
      $urandom_range(
          2000
      ) - 1000,
      $urandom() & MaxCodeRate
  );
  phase_of[chan] = $urandom_range(3);
  return ch;
endfunction

// One channel from plusargs, or one visit at a set distance behind the fill block
task automatic case_probe(int probe);
  sx_ref_channel chans[$];
  longint start;
  int len;
  int dump_len;
  int base;
  int init_chip;
  int decim;
  int boc;
  int taps;
  int ahead;
  bit [31:0] code_rate;
  sig = new($test$plusargs("const") ? SigConst : SigRandom, longint'(seed) + 21);
  sig.const_i = 7;
  sig.const_q = 7;
  start = next_block + 2;
  if (probe == 2) begin
    // With ahead = 15 the block is 15 behind the fill block and its slot still holds it
    ahead = 2;
    void'($value$plusargs("ahead=%d", ahead));
    start = next_block;
    chans.push_back(make_channel(
                    3,
                    1'b0,
                    1'b0,
                    1'b0,
                    1023,
                    33,
                    1,
                    1000,
                    3000,
                    5000,
                    10,
                    0,
                    32'h0,
                    32'h0,
                    start,
                    4,
                    freq_word(
                        1200.0
                    ),
                    0,
                    rate_word(
                        1200.0)
                    ));
    while (next_block < start + ahead) write_block(next_block);
    request(chans[0], start, 1'b1, 5);
    wait_quiet("probe");
    return;
  end
  len = 1023;
  dump_len = 33;
  base = 1000;
  init_chip = 10;
  decim = 0;
  boc = 0;
  taps = 4;
  code_rate = rate_word(0.0);
  void'($value$plusargs("len=%d", len));
  void'($value$plusargs("dump=%d", dump_len));
  void'($value$plusargs("base=%d", base));
  void'($value$plusargs("init=%d", init_chip));
  void'($value$plusargs("decim=%d", decim));
  void'($value$plusargs("boc=%d", boc));
  void'($value$plusargs("taps=%d", taps));
  void'($value$plusargs("rate=%h", code_rate));
  chans.push_back(make_channel(
                  3,
                  1'b0,
                  1'(decim),
                  1'(boc),
                  len,
                  dump_len,
                  1,
                  base,
                  base,
                  base,
                  init_chip,
                  0,
                  32'h0,
                  32'h0,
                  start,
                  taps,
                  64'd0,
                  0,
                  code_rate
                  ));
  rounds(chans, 12, $test$plusargs("noticks") ? 0 : 50);
  wait_quiet("probe");
endtask

// Worked checks of recorded outputs, independent of the engine model
function automatic void expect_state(string name, nco_t got, int chip, bit [31:0] frac, int sec,
                                     bit [31:0] epoch, int skipped, bit invalid, bit span);
  checks++;
  if (got.code_chip != ChipW'(chip) || got.code_frac != frac || got.sec_index != SecW'(sec) ||
      got.epoch != epoch || got.skipped != SkippedW'(skipped) || got.epoch_invalid != invalid ||
      got.epoch_span != span)
    fail($sformatf(
         "%s\n  expected chip %0d frac %h sec %0d epoch %0d skipped %0d inv %0d span %0d\n  observed %s",
         name,
         chip,
         frac,
         sec,
         epoch,
         skipped,
         invalid,
         span,
         nco_fields(
             got
         )
         ));
endfunction

function automatic void expect_dump(string name, dump_t got, bit [31:0] epoch, int skipped,
                                    bit invalid, bit span);
  checks++;
  if (got.epoch != epoch || got.skipped != SkippedW'(skipped) || got.invalid != invalid ||
      got.span != span)
    fail($sformatf(
         "%s\n  expected epoch %0d skipped %0d inv %0d span %0d\n  observed %s",
         name,
         epoch,
         skipped,
         invalid,
         span,
         dump_fields(
             got
         )
         ));
endfunction

function automatic void expect_tick(string name, tick_latch_t got, int chip, bit [31:0] frac,
                                    int sec, bit [31:0] epoch);
  checks++;
  if (got.invalid || got.code_chip != ChipW'(chip) || got.code_frac != frac ||
      got.sec_index != SecW'(sec) || got.epoch != epoch)
    fail($sformatf(
         "%s\n  expected chip %0d frac %h sec %0d epoch %0d\n  observed %s",
         name,
         chip,
         frac,
         sec,
         epoch,
         tick_fields(
             got
         )
         ));
endfunction

function automatic void clear_seen(int chan);
  seen_of[chan].nco.delete();
  seen_of[chan].dump.delete();
  seen_of[chan].tick.delete();
endfunction

// Slews across a period end, forward and back, at one chip a block (C = 2^24)
// with L = D = 64 and Ls = 8. Channel 48 slews +8.5 chips from chip 60 and
// channel 49 slews -8.5 chips from chip 4 of its second period.
task automatic case_slew_rule();
  sx_ref_channel forward;
  sx_ref_channel back;
  longint start;
  sig = new(SigRandom, longint'(seed) + 48);
  start = next_block;
  forward = make_channel(
      48,
      1'b0,
      1'b0,
      1'b0,
      64,
      64,
      8,
      1000,
      1010,
      1020,
      54,
      3,
      32'h0,
      32'h0,
      start,
      3,
      64'd0,
      0,
      32'h0100_0000
  );
  back = make_channel(
      49,
      1'b0,
      1'b0,
      1'b0,
      64,
      64,
      8,
      1100,
      1110,
      1120,
      62,
      4,
      32'h0,
      32'h0,
      start,
      3,
      64'd0,
      0,
      32'h0100_0000
  );
  clear_seen(48);
  clear_seen(49);
  recording = 1'b1;

  // Six blocks take channel 48 to chip 60 and channel 49 to chip 4 after
  // its first period end, and the visits of the seventh block apply the slews
  for (int j = 0; j < 67; j++) begin
    if (j == 6) begin
      void'(forward.write_reg(RegSlew, 32'h0008_8000));
      void'(back.write_reg(RegSlew, 32'hFFF7_8000));
    end
    request(forward, start + j);
    request(back, start + j);
  end
  wait_quiet("slew rule");
  recording = 1'b0;

  // Forward: chip 60 + 8.5 is chip 4.5 of the next period and epoch 1, with
  // one epoch skipped. Each visit adds a chip, so the dump of epoch 1 comes
  // from the visit of block 65, which ends at chip 0.5 of the period after.
  if (seen_of[48].nco.size() != 67) fail("slew rule: channel 48 writebacks missing");
  else begin
    expect_state("forward slew, state after the visit of the slew", seen_of[48].nco[6], 5,
                 32'h8000_0000, 4, 1, 1, 1'b1, 1'b0);
    expect_state("forward slew, state after the next boundary", seen_of[48].nco[65], 0,
                 32'h8000_0000, 5, 2, 0, 1'b0, 1'b0);
  end
  if (seen_of[48].dump.size() != 1) fail("slew rule: channel 48 should dump once");
  else expect_dump("forward slew, dump after it", seen_of[48].dump[0], 1, 1, 1'b1, 1'b0);

  // Back: chip 4 - 8.5 is chip 59.5 of the first period and epoch 0 again,
  // which is not counted as skipped. Epoch 0 is dumped a second time by the
  // visit of block 10.
  if (seen_of[49].nco.size() != 67) fail("slew rule: channel 49 writebacks missing");
  else begin
    expect_state("back slew, state after the visit of the slew", seen_of[49].nco[6], 60,
                 32'h8000_0000, 4, 0, 0, 1'b1, 1'b0);
    expect_state("back slew, state after the next boundary", seen_of[49].nco[10], 0, 32'h8000_0000,
                 5, 1, 0, 1'b0, 1'b0);
  end
  if (seen_of[49].dump.size() != 2) fail("slew rule: channel 49 should dump twice");
  else begin
    expect_dump("first epoch of channel 49", seen_of[49].dump[0], 0, 0, 1'b1, 1'b0);
    expect_dump("back slew, dump after it", seen_of[49].dump[1], 0, 0, 1'b1, 1'b0);
  end
endtask

// One decimated tick and its worked latch
typedef struct {
  string name;
  int init_chip;
  int group;
  int offset;
  int chip;
  bit [31:0] frac;
  int epoch;
} tick_case_t;

// Decimated ticks whose corrected position borrows across a boundary, each
// beside a full-rate channel on the same code phase at the same raw sample.
// L = 64, D = 32, Ls = 5 and C = 2^25, so a group moves eight chips and the
// correction of 3 Cs / 8 is 3/256 chip. A full-rate twin starts 3/256 chip
// behind its decimated channel, so both latch chip T - 3/256 at the tick.
task automatic case_tick_rule();
  tick_case_t cases[5];
  sx_ref_channel chans[$];
  longint start;
  // Period start at the first sample of a group (the worked example of the
  // tick rule), period start inside a group, epoch boundary inside a group,
  // epoch boundary at the first sample of a group, and no boundary
  cases[0] = '{"period start at a group start", 40, 3, 0, 63, 32'hFD00_0000, 0};
  cases[1] = '{"period start inside a group", 44, 2, 512, 63, 32'hFD00_0000, 0};
  cases[2] = '{"epoch boundary inside a group", 20, 1, 512, 31, 32'hFD00_0000, 0};
  cases[3] = '{"epoch boundary at a group start", 8, 3, 0, 31, 32'hFD00_0000, 0};
  cases[4] = '{"no boundary", 40, 1, 400, 51, 32'h1D00_0000, 0};
  sig = new(SigRandom, longint'(seed) + 52);
  start = next_block + 4 - next_block % 4;
  foreach (cases[k]) begin
    chans.push_back(make_channel(
                    52 + 2 * k,
                    1'b0,
                    1'b1,
                    1'b0,
                    64,
                    32,
                    5,
                    2000 + 10 * k,
                    2000 + 10 * k,
                    2004 + 10 * k,
                    cases[k].init_chip,
                    2,
                    32'h0,
                    32'h0,
                    start,
                    3,
                    64'd0,
                    0,
                    32'h0200_0000
                    ));
    phase_of[52+2*k] = int'((start + 3) % 4);
    chans.push_back(make_channel(
                    53 + 2 * k,
                    1'b0,
                    1'b0,
                    1'b0,
                    64,
                    32,
                    5,
                    2000 + 10 * k,
                    2000 + 10 * k,
                    2004 + 10 * k,
                    cases[k].init_chip - 1,
                    2,
                    32'hFD00_0000,
                    32'h0,
                    start,
                    3,
                    64'd0,
                    0,
                    32'h0200_0000
                    ));
    clear_seen(52 + 2 * k);
    clear_seen(53 + 2 * k);
  end
  recording = 1'b1;

  // Five groups, with each case's tick on its group and the twin's on the
  // group's first block
  for (int g = 0; g < 5; g++) begin
    foreach (cases[k]) begin
      bit with_tick;
      with_tick = cases[k].group == g;
      request(chans[2*k], start + 4 * g + 3, with_tick, cases[k].offset);
      for (int j = 0; j < 4; j++) begin
        request(chans[2*k+1], start + 4 * g + j, with_tick && j == cases[k].offset / 256,
                cases[k].offset % 256);
      end
    end
  end
  wait_quiet("tick rule");
  recording = 1'b0;

  foreach (cases[k]) begin
    if (seen_of[52+2*k].tick.size() != 1 || seen_of[53+2*k].tick.size() != 1) begin
      fail($sformatf("tick rule, %s: tick latches missing", cases[k].name));
    end else begin
      tick_latch_t decimated;
      tick_latch_t full_rate;
      decimated = seen_of[52+2*k].tick[0];
      full_rate = seen_of[53+2*k].tick[0];
      expect_tick($sformatf("decimated tick, %s", cases[k].name), decimated, cases[k].chip,
                  cases[k].frac, 2, cases[k].epoch);
      expect_tick($sformatf("full-rate tick, %s", cases[k].name), full_rate, cases[k].chip,
                  cases[k].frac, 2, cases[k].epoch);
      checks++;
      if ({decimated.code_chip, decimated.code_frac, decimated.sec_index, decimated.epoch} !=
          {full_rate.code_chip, full_rate.code_frac, full_rate.sec_index, full_rate.epoch})
        fail($sformatf("tick rule, %s: the decimated and full-rate latches differ", cases[k].name));
    end
  end
endtask

task automatic run_cases();
  string only;
  bit all;
  all = !$value$plusargs("case=%s", only);
  if (all || only == "basic") case_basic();
  if (all || only == "edges") case_edges();
  if (all || only == "wrap") case_wrap();
  if (all || only == "noop") case_noop();
  if (all || only == "span") case_span();
  if (all || only == "void") case_void();
  if (all || only == "commands") case_commands();
  if (all || only == "ramp") case_ramp();
  if (all || only == "taps") case_taps();
  if (all || only == "saturation") case_saturation();
  if (all || only == "partition") case_partition();
  if (all || only == "reset") case_reset();
  if (all || only == "short") case_short();
  if (all || only == "slew_rule") case_slew_rule();
  if (all || only == "tick_rule") case_tick_rule();
  if (all || only == "random") case_random(12, 400);
  if (!all && only == "probe") begin
    int probe;
    probe = 1;
    void'($value$plusargs("probe=%d", probe));
    case_probe(probe);
  end
endtask
