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
  logic overrun;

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
      .overrun_o      (overrun)
  );

  tb_disc_scoreboard board;
  tb_disc_dump queue[$];
  longint epoch_next[NumChannels];
  int overruns;
  int seed;
  string part;

  // Output side with random backpressure
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) board.received(out);
      if (overrun) overruns++;
      out_ready <= ($urandom_range(0, 9) != 0);
    end
  end

  // Noiseless taps of one shape with the peak at offset chips, rotated by the carrier phase
  function automatic tb_disc_dump shaped(int chan, sx_trk_shape_e shape, int n, real offset,
                                         real amplitude, real carrier, int eps, bit pilot);
    tb_disc_dump item = new();
    dump_t d = '0;
    d.chan = chan_t'(chan);
    d.client = 1'(chan >= 64);
    d.gen = gen_t'(chan % 16);
    d.epoch = EpochW'(epoch_next[chan]);
    epoch_next[chan]++;
    d.taps_n = TapsW'(n);
    d.trk.boc = shape != ShapeBpsk;
    d.trk.pilot = pilot;
    d.trk.dump_len_m1 = ChipW'(1022);
    d.trk.coh_k = 5'd1;
    d.trk.coh_offset = 5'd0;
    d.trk.loop.eps = 6'(eps);
    d.trk.loop.closed = 1'b1;
    d.trk.loop_bw.pll_bw = 10'd80;
    d.trk.loop_bw.dll_bw = 10'd64;
    d.carr_freq = CarrFreqW'($urandom());
    d.code_rate = CodeRateW'($urandom());
    for (int j = 4 - n; j <= 4 + n; j++) begin
      real r = sx_ref_shape::value(shape, real'(j - 4) / 4.0 - offset);
      d.corr[j].i = AccW'(longint'($floor(amplitude * r * $cos(2.0 * TrkPi * carrier) + 0.5)));
      d.corr[j].q = AccW'(longint'($floor(amplitude * r * $sin(2.0 * TrkPi * carrier) + 0.5)));
    end
    d.corr[DataArm] = d.corr[4];
    item.d = d;
    item.shape = shape;
    item.offset = offset;
    item.amplitude = amplitude;
    item.carrier = carrier;
    item.sweep = 1'b1;
    return item;
  endfunction

  function automatic real random_amplitude();
    return $pow(2.0, 16.0 + 6.0 * real'($urandom_range(0, 1000)) / 1000.0);
  endfunction

  function automatic real random_phase();
    return real'($urandom_range(0, 99999)) / 100000.0;
  endfunction

  // Sweep of every shape and N across the array and a quarter chip beyond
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

  // Sends the queue at visit pace, keeping the update queue from filling
  task automatic drive();
    while (queue.size() > 0) begin
      tb_disc_dump item = queue.pop_front();
      while (board.outstanding() >= MaxOutstanding) @(posedge clk);
      dump <= item.d;
      dump_valid <= 1'b1;
      board.sent(item);
      @(posedge clk);
      dump_valid <= 1'b0;
      dump <= '0;
      repeat ($urandom_range(VisitCycles - 1, 2 * VisitCycles)) @(posedge clk);
    end
  endtask

  task automatic drain();
    longint start = cycle;
    while (board.outstanding() > 0 && cycle - start < 200_000) @(posedge clk);
    board.check(board.outstanding() == 0, $sformatf(
                "%0d intervals never came out", board.outstanding()));
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    dump_valid = 1'b0;
    dump = '0;
    enabled = '1;
    out_ready = 1'b1;
    div_req_valid = 1'b0;
    div_req = '0;
    overruns = 0;
    seed = 101;
    part = "sweep";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("part=%s", part));
    void'($urandom(seed));
    board = new();
    foreach (epoch_next[c]) epoch_next[c] = longint'($urandom_range(0, 1000));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (part == "sweep") plan_sweep();
    drive();
    drain();

    board.check(overruns == 0, $sformatf("%0d overrun pulses at visit pace", overruns));
    board.report();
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
