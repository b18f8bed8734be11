// Discriminator testbench: noiseless correlation shapes against the double-precision method
module tb_disc;
  import sx_pkg::*;
  import sx_ref_trk_pkg::*;
  import tb_disc_pkg::*;

  localparam int ClockPeriod = 1746;
  localparam longint Watchdog = 64'd40_000_000;
  localparam int MaxOutstanding = 3;
  localparam int SweepChannels = 120;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Discriminator ports
  logic dump_valid;
  dump_t dump;
  logic [NumChannels-1:0] enabled;
  logic out_valid;
  logic out_ready;
  disc_out_t out;
  logic div_req_valid;
  logic div_req_ready;
  div_req_t div_req;
  logic div_rsp_valid;
  logic [DivQuotW-1:0] div_rsp_quot;
  logic lost_valid;
  logic lost_client;

  sx_disc dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dump_valid_i   (dump_valid),
      .dump_i         (dump),
      .enabled_i      (enabled),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out),
      .div_req_valid_i(div_req_valid),
      .div_req_ready_o(div_req_ready),
      .div_req_i      (div_req),
      .div_rsp_valid_o(div_rsp_valid),
      .div_rsp_quot_o (div_rsp_quot),
      .lost_valid_o   (lost_valid),
      .lost_client_o  (lost_client)
  );

  tb_disc_scoreboard board;
  tb_disc_dump queue[$];
  longint epoch_next[NumChannels];
  int losses;
  int seed;
  string part;

  // Output side with random backpressure
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) board.received(out);
      if (lost_valid) losses++;
      out_ready <= ($urandom_range(0, 9) != 0);
    end
  end

  function automatic dump_t base_dump(int chan, int n, int k, int offset, int eps, bit pilot);
    dump_t d = '0;
    d.chan = chan_t'(chan);
    d.client = 1'(chan >= 64);
    d.gen = gen_t'(chan % 16);
    d.epoch = EpochW'(epoch_next[chan]);
    epoch_next[chan]++;
    d.taps_n = TapsW'(n);
    d.trk.boc = 1'b1;
    d.trk.pilot = pilot;
    d.trk.dump_len_m1 = ChipW'(1022);
    d.trk.coh_k = 5'(k);
    d.trk.coh_offset = 5'(offset);
    d.trk.loop.eps = 6'(eps);
    d.trk.loop.closed = 1'b1;
    d.trk.loop_bw.pll_bw = 10'd80;
    d.trk.loop_bw.dll_bw = 10'd64;
    d.carr_freq = CarrFreqW'({$urandom(), $urandom()});
    d.code_rate = CodeRateW'($urandom());
    return d;
  endfunction

  // Noiseless taps of one shape with the peak at offset chips, rotated by the carrier phase
  function automatic tb_disc_dump shaped(int chan, sx_trk_shape_e shape, int n, real offset,
                                         real amplitude, real carrier, int eps, bit pilot,
                                         int k = 1, int coh_offset = 0);
    tb_disc_dump item = new();
    item.d = base_dump(chan, n, k, coh_offset, eps, pilot);
    item.d.trk.boc = shape != ShapeBpsk;
    for (int j = 4 - n; j <= 4 + n; j++) begin
      real r = sx_ref_shape::value(shape, real'(j - 4) / 4.0 - offset);
      item.d.corr[j].i = AccW'(longint'($floor(amplitude * r * $cos(2.0 * TrkPi * carrier) + 0.5)));
      item.d.corr[j].q = AccW'(longint'($floor(amplitude * r * $sin(2.0 * TrkPi * carrier) + 0.5)));
    end
    item.d.corr[DataArm].i = AccW'(longint'($floor(amplitude * $cos(2.0 * TrkPi * carrier) + 0.5)));
    item.d.corr[DataArm].q = AccW'(longint'($floor(amplitude * $sin(2.0 * TrkPi * carrier) + 0.5)));
    item.shape = shape;
    item.offset = offset;
    item.sweep = (k == 1);
    return item;
  endfunction

  function automatic real random_amplitude();
    return $pow(2.0, 16.0 + 6.0 * real'($urandom_range(0, 1000)) / 1000.0);
  endfunction

  function automatic real random_phase();
    return real'($urandom_range(0, 99999)) / 100000.0;
  endfunction

  // Every shape and N across the array and a quarter chip beyond, 0.005 chip apart
  task automatic plan_sweep();
    int chan = 0;
    int eps_set  [4] = '{2, 4, 6, 8};
    for (int s = int'(ShapeBoc); s <= int'(ShapeTmboc); s++) begin
      for (int n = 2; n <= 4; n++) begin
        int reach = (n + 2) * 50;
        for (int i = -reach; i <= reach; i++) begin
          queue.push_back(shaped(
                          chan,
                          sx_trk_shape_e'(s),
                          n,
                          real'(i) * 0.005,
                          random_amplitude(),
                          random_phase(),
                          eps_set[$urandom_range(
                              0, 3
                          )],
                          1'($urandom_range(
                              0, 1))
                          ));
          chan = (chan + 1) % SweepChannels;
        end
      end
    end
  endtask

  // Taps with Q = 0 and a peak on the right edge pair, the ε tap at a chosen value
  function automatic tb_disc_dump edge_dump(int chan, int n, int eps, longint peak_i,
                                            longint test_i);
    tb_disc_dump item = new();
    item.d = base_dump(chan, n, 1, 0, eps, 1'b1);
    for (int j = 4 - n; j <= 4 + n; j++) item.d.corr[j].i = AccW'(peak_i / 8);
    item.d.corr[4+n-1].i = AccW'(peak_i);
    item.d.corr[4+n].i = AccW'(peak_i / 2);
    item.d.corr[4+n-2].i = AccW'(peak_i / 4);
    item.d.corr[n].i = AccW'(test_i);
    item.d.corr[n+1].i = AccW'(test_i / 2);
    item.sweep = 1'b0;
    return item;
  endfunction

  // An ε tap whose CORDIC envelope is exactly eps / 64 of the peak's, found
  // with the specified CORDIC
  task automatic plan_eps_exact(int chan, int n, int eps, output bit found);
    found = 1'b0;
    for (longint peak_i = 4_000_000; peak_i < 4_000_400 && !found; peak_i++) begin
      longint peak_env = sx_ref_disc::cordic(peak_i, 0, 1'b1).magnitude;
      longint target = longint'(eps) * peak_env;
      longint guess;
      if (target % 64 != 0) continue;
      guess = longint'(real'(target / 64) / 1.6467602581);
      for (longint test_i = guess - 8; test_i <= guess + 8 && !found; test_i++) begin
        if (64 * sx_ref_disc::cordic(test_i, 0, 1'b1).magnitude == target) begin
          tb_disc_dump met = edge_dump(chan, n, eps, peak_i, test_i);
          tb_disc_dump below = edge_dump(chan, n, eps, peak_i, test_i - 1);
          met.allowed_cases   = 'b11100;
          below.allowed_cases = 'b10;
          queue.push_back(met);
          queue.push_back(below);
          found = 1'b1;
        end
      end
    end
  endtask

  // Peaks midway between the edge taps and beyond the array, for every shape and N
  task automatic plan_edges();
    for (int s = int'(ShapeBoc); s <= int'(ShapeTmboc); s++) begin
      for (int n = 2; n <= 4; n++) begin
        for (int side = -1; side <= 1; side += 2) begin
          tb_disc_dump between = shaped(
              30 + n,
              sx_trk_shape_e'(s),
              n,
              real'(side) * (real'(n) - 0.5) / 4.0,
              random_amplitude(),
              random_phase(),
              4,
              1'b1
          );
          tb_disc_dump outside = shaped(
              40 + n,
              sx_trk_shape_e'(s),
              n,
              real'(side) * (real'(n + 1) / 4.0 + 0.1),
              random_amplitude(),
              random_phase(),
              4,
              1'b1
          );
          between.allowed_cases = (side > 0) ? 'b1100 : 'b1100000000;
          outside.allowed_cases = (side > 0) ? 'b10 : 'b10000000000;
          outside.want_zero = 1'b1;
          queue.push_back(between);
          queue.push_back(outside);
        end
      end
    end
  endtask

  // Coherent intervals of K dumps with offsets, invalid dumps, a change of N,
  // a new generation, skipped epochs, negative epoch counts and a disabled
  // channel
  task automatic plan_intervals();
    for (int c = 0; c < 24; c++) begin
      int  k = 2 + c % 5;
      int  coh_offset = c % k;
      int  n = 2 + c % 3;
      real offset = real'($urandom_range(0, 200)) / 1000.0 - 0.1;
      real carrier = random_phase();
      real drift = real'($urandom_range(0, 400)) / 1000.0 - 0.2;
      int  chan = 100 + c;

      // Every third channel counts up from below zero
      if (c % 3 == 0) epoch_next[chan] = -longint'(2 * k + c);
      for (int step = 0; step < 6 * k + 3; step++) begin
        tb_disc_dump item = shaped(
            chan, ShapeBoc, n, offset, 2.0e5, carrier, 4, 1'(c % 2), k, coh_offset
        );
        carrier += drift / real'(k);
        case (c % 6)
          1: if (step == 2 * k + 1) item.d.invalid = 1'b1;
          2: if (step == 3 * k) item.d.taps_n = TapsW'(n == 4 ? 2 : n + 1);
          3: if (step >= 3 * k) item.d.gen = gen_t'(chan % 16 + 1);
          4:
          if (step == 2 * k) begin
            epoch_next[chan] += 1;
            item.d.epoch = EpochW'(longint'(item.d.epoch) + 1);
          end
          5: if (step == 2 * k + 1) item.d.saturated = 1'b1;
          default: ;
        endcase
        queue.push_back(item);
      end
    end
  endtask

  // Sends the queue at visit pace, keeping the update queue short
  task automatic drive();
    while (queue.size() > 0) begin
      tb_disc_dump item = queue.pop_front();
      // One interval per channel in flight, as at the real pace of one per
      // coherent interval, because a second one finding the first unread is
      // dropped by design
      while (board.outstanding() >= MaxOutstanding || board.expected[item.d.chan].size() > 0) begin
        @(posedge clk);
      end
      dump <= item.d;
      dump_valid <= 1'b1;
      if (enabled[item.d.chan]) board.sent(item);
      @(posedge clk);
      dump_valid <= 1'b0;
      dump <= '0;
      repeat ($urandom_range(VisitCycles - 1, 2 * VisitCycles)) @(posedge clk);
    end
  endtask

  task automatic drain();
    longint start = cycle;
    while (board.outstanding() > 0 && cycle - start < 200_000) @(posedge clk);
    repeat (2000) @(posedge clk);
    board.check(board.outstanding() == 0, $sformatf(
                "%0d intervals never came out", board.outstanding()));
  endtask

  // A falling enable in the middle of an interval, and dumps while disabled
  task automatic disable_midway();
    int chan = 90;
    for (int step = 0; step < 12; step++) begin
      if (step == 5) begin
        enabled[chan] <= 1'b0;
        @(posedge clk);
        board.disabled(chan);
      end
      if (step == 8) begin
        enabled[chan] <= 1'b1;
        @(posedge clk);
      end
      queue.push_back(shaped(chan, ShapeCboc, 3, 0.1, 3.0e5, random_phase(), 4, 1'b1, 3, 0));
      drive();
    end
  endtask

  initial begin
    bit found;
    cycle = 0;
    rst_n = 1'b0;
    dump_valid = 1'b0;
    dump = '0;
    enabled = '1;
    out_ready = 1'b1;
    div_req_valid = 1'b0;
    div_req = '0;
    losses = 0;
    seed = 101;
    part = "sweep";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("part=%s", part));
    void'($urandom(seed));
    board = new();
    board.check_sign = part == "sign";
    foreach (epoch_next[c]) epoch_next[c] = longint'($urandom_range(0, 1000));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (part == "sweep" || part == "sign") begin
      plan_sweep();
      drive();
    end else begin
      // ε met exactly and one LSB below it, on the right and for every N
      for (int n = 2; n <= 4; n++) begin
        plan_eps_exact(10 + n, n, 4 + 2 * n, found);
        board.check(found, $sformatf("no envelope pair meets ε exactly for N=%0d", n));
      end
      drive();
      plan_edges();
      drive();
      plan_intervals();
      drive();
      disable_midway();
      // All taps zero, at every N
      for (int n = 2; n <= 4; n++) begin
        queue.push_back(shaped(18 + n, ShapeBoc, n, 0.0, 0.0, 0.0, 4, 1'b0));
      end
      drive();
    end
    drain();

    board.check(losses == 0, $sformatf("%0d lost intervals at visit pace", losses));
    board.report();
    if (part == "corners") begin
      board.check(board.case_seen[1] >= 3 && board.case_seen[0] >= 3 && board.invalid_seen >= 4,
                  $sformatf(
                  "corner cases not reached: case 1 %0d, case 0 %0d, invalid %0d",
                  board.case_seen[1],
                  board.case_seen[0],
                  board.invalid_seen
                  ));
    end else begin
      for (int k = 1; k <= 10; k++) begin
        board.check(board.case_seen[k] > 0, $sformatf("the sweep never reached case %0d", k));
      end
    end
    $display("  %0d checks, %0d errors, %0d cycles", board.checks, board.errors, cycle);
    if (board.errors == 0 && board.outputs > 0) $display("TEST PASSED");
    else $display("ERROR: test failed with %0d errors", board.errors);
    $finish;
  end

  initial begin
    #(Watchdog * ClockPeriod);
    $display("ERROR: watchdog after %0d cycles", cycle);
    $finish;
  end
endmodule
