// Unit testbench of the fine-frequency FFT against a double-precision DFT
module tb_search_fft;
  import sx_pkg::*;
  import sx_search_pkg::*;

  localparam int ClockPeriod = 1746;
  localparam int Points = 128;
  localparam int SubBlocks = 64;
  localparam int NormTop = 14;
  localparam int DataW = 18;
  localparam int PowW = 2 * DataW + 1;
  localparam int CancelLimit = 64;
  localparam int TransformLimit = 1400;
  localparam int InputMax = (1 << (SubW - 1)) - 1;
  localparam real Pi = 3.14159265358979323846;

  // Every stage adds at most 2.42 LSB of complex error on a point below
  // 2^15.5: half the twiddle rounding (1.0), half the product rounding (0.71)
  // and the halving floor (0.71). With 0.71 from the input shift, seven
  // stages stay below 18 LSB.
  localparam real ErrorBound = 18.0;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  logic clear;
  logic sub_valid;
  logic [5:0] sub_index;
  logic signed [SubW-1:0] sub_i;
  logic signed [SubW-1:0] sub_q;
  logic collected;
  logic start;
  logic abort;
  logic busy;
  logic done;
  logic [6:0] peak_bin;
  logic [PowW-1:0] power_minus;
  logic [PowW-1:0] power_plus;

  sx_search_fft dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .sub_valid_i  (sub_valid),
      .sub_index_i  (sub_index),
      .sub_i_i      (sub_i),
      .sub_q_i      (sub_q),
      .collected_o  (collected),
      .start_i      (start),
      .abort_i      (abort),
      .busy_o       (busy),
      .done_o       (done),
      .peak_bin_o   (peak_bin),
      .power_minus_o(power_minus),
      .power_plus_o (power_plus)
  );

  // Handshake properties
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done held for more than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy)
  else $error("busy not raised after start");
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> ##[0:CancelLimit] !busy)
  else $error("busy held past the cancel limit");

  int  errors = 0;
  int  transforms = 0;
  int  longest = 0;
  real worst_error = 0.0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
      if (errors > 30) $fatal(1, "too many errors");
    end
  endfunction

  // Shadow of the transform memory, kept from its write port
  logic signed [DataW-1:0] bin_re[Points];
  logic signed [DataW-1:0] bin_im[Points];
  int written[Points];
  int run_id = 0;

  always @(posedge clk) begin
    if (dut.u_ram.wr_en_i) begin
      bin_re[dut.u_ram.wr_addr_i]  <= dut.u_ram.wr_data_i[DataW-1:0];
      bin_im[dut.u_ram.wr_addr_i]  <= dut.u_ram.wr_data_i[SubW+DataW-1:SubW];
      written[dut.u_ram.wr_addr_i] <= run_id;
    end
  end

  int in_re[SubBlocks];
  int in_im[SubBlocks];

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load(bit permuted);
    int order[SubBlocks];
    for (int n = 0; n < SubBlocks; n++) order[n] = n;
    if (permuted) order.shuffle();

    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    check(!collected, "collected still set after clear");

    for (int n = 0; n < SubBlocks; n++) begin
      if ($urandom_range(3) == 0) begin
        sub_valid <= 1'b0;
        idle($urandom_range(1, 5));
      end
      sub_valid <= 1'b1;
      sub_index <= 6'(order[n]);
      sub_i <= SubW'(in_re[order[n]]);
      sub_q <= SubW'(in_im[order[n]]);
      @(posedge clk);
      if (n > 0) check(!collected, $sformatf("collected after %0d sub-blocks", n));
    end
    sub_valid <= 1'b0;
    @(posedge clk);
    check(collected, "collected not set after 64 sub-blocks");
  endtask

  // Start a transform and wait for done, or stop it after abort_after cycles
  task automatic transform(int abort_after, output bit finished);
    int cycles = 0;
    finished = 1'b0;
    run_id++;

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    forever begin
      @(posedge clk);
      cycles++;
      if (abort_after > 0 && cycles == abort_after) begin
        check(busy && !done, $sformatf("transform over before the cancel at %0d", cycles));
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        cycles = 0;
        while (busy && cycles <= CancelLimit) begin
          @(posedge clk);
          cycles++;
          check(!done, "done after a cancel");
        end
        check(!busy, $sformatf("still busy %0d cycles after the cancel", cycles));
        repeat (2 * TransformLimit) begin
          @(posedge clk);
          check(!done && !busy, "activity after a cancel");
        end
        return;
      end
      if (done) break;
      check(busy, $sformatf("busy dropped %0d cycles after start without done", cycles));
      if (cycles > TransformLimit) begin
        check(1'b0, "transform never finished");
        return;
      end
    end
    @(posedge clk);
    check(!done && !busy, "busy or done held after done");
    finished = 1'b1;
    transforms++;
    if (cycles > longest) longest = cycles;
  endtask

  // Compare every bin with the DFT of the normalised input, then the scan
  task automatic check_bins(string label);
    int magnitude = 0;
    int top = 0;
    real scale;
    real ref_re[Points];
    real ref_im[Points];
    real ref_power[Points];
    longint power[Points];
    int ref_peak = 0;
    int expected_peak = 0;
    real second = -1.0;

    for (int n = 0; n < SubBlocks; n++) begin
      magnitude |= in_re[n] < 0 ? -in_re[n] : in_re[n];
      magnitude |= in_im[n] < 0 ? -in_im[n] : in_im[n];
    end
    for (int b = 0; b < SubW; b++) if (magnitude[b]) top = b;
    scale = 2.0 ** (NormTop - top);

    for (int k = 0; k < Points; k++) begin
      real angle;
      real distance;
      ref_re[k] = 0.0;
      ref_im[k] = 0.0;
      for (int n = 0; n < SubBlocks; n++) begin
        angle = 2.0 * Pi * real'((k * n) % Points) / real'(Points);
        ref_re[k] += scale * (in_re[n] * $cos(angle) + in_im[n] * $sin(angle));
        ref_im[k] += scale * (in_im[n] * $cos(angle) - in_re[n] * $sin(angle));
      end
      ref_re[k] /= real'(Points);
      ref_im[k] /= real'(Points);
      ref_power[k] = ref_re[k] * ref_re[k] + ref_im[k] * ref_im[k];

      check(written[k] == run_id, $sformatf("%s: bin %0d never written", label, k));
      distance = $sqrt((bin_re[k] - ref_re[k]) ** 2 + (bin_im[k] - ref_im[k]) ** 2);
      if (distance > worst_error) worst_error = distance;
      check(distance <= ErrorBound, $sformatf(
            "%s: bin %0d is (%0d, %0d), DFT (%.2f, %.2f), off by %.2f LSB",
            label,
            k,
            bin_re[k],
            bin_im[k],
            ref_re[k],
            ref_im[k],
            distance
            ));
      power[k] = longint'(bin_re[k]) * bin_re[k] + longint'(bin_im[k]) * bin_im[k];
    end

    // Largest power on the transformed bins, lowest bin on a tie
    for (int k = 1; k < Points; k++) begin
      if (power[k] > power[expected_peak]) expected_peak = k;
      if (ref_power[k] > ref_power[ref_peak]) ref_peak = k;
    end
    check(peak_bin == 7'(expected_peak), $sformatf(
          "%s: peak bin %0d, largest power in bin %0d", label, peak_bin, expected_peak));
    check(power_minus == PowW'(power[(expected_peak+Points-1)%Points]), $sformatf(
          "%s: lower neighbour power %0d, expected %0d",
          label,
          power_minus,
          power[(expected_peak+Points-1)%Points]
          ));
    check(power_plus == PowW'(power[(expected_peak+1)%Points]), $sformatf(
          "%s: upper neighbour power %0d, expected %0d",
          label,
          power_plus,
          power[(expected_peak+1)%Points]
          ));

    // A clear winner in the DFT must also win in the transform
    for (int k = 0; k < Points; k++) begin
      if (k != ref_peak && ref_power[k] > second) second = ref_power[k];
    end
    if ($sqrt(ref_power[ref_peak]) - $sqrt(second) > 2.0 * ErrorBound) begin
      check(peak_bin == 7'(ref_peak), $sformatf(
            "%s: peak bin %0d, DFT peak in bin %0d", label, peak_bin, ref_peak));
    end
  endtask

  task automatic fill_random(int bits);
    int limit = bits >= SubW - 1 ? InputMax : (1 << bits) - 1;
    for (int n = 0; n < SubBlocks; n++) begin
      in_re[n] = $urandom_range(2 * limit) - limit;
      in_im[n] = $urandom_range(2 * limit) - limit;
    end
    if (in_re[0] == 0 && in_im[0] == 0) in_re[0] = limit;
  endtask

  // A tone of f bins of the 128-point transform, with a little noise
  task automatic fill_tone(real f, real amplitude, int noise);
    real phase = 2.0 * Pi * real'($urandom_range(1023)) / 1024.0;
    for (int n = 0; n < SubBlocks; n++) begin
      real angle = 2.0 * Pi * f * real'(n) / real'(Points) + phase;
      in_re[n] = int'(amplitude * $cos(angle)) + $urandom_range(2 * noise) - noise;
      in_im[n] = int'(amplitude * $sin(angle)) + $urandom_range(2 * noise) - noise;
      if (in_re[n] > InputMax) in_re[n] = InputMax;
      if (in_re[n] < -InputMax) in_re[n] = -InputMax;
      if (in_im[n] > InputMax) in_im[n] = InputMax;
      if (in_im[n] < -InputMax) in_im[n] = -InputMax;
    end
  endtask

  task automatic run_case(string label, bit permuted);
    bit finished;
    load(permuted);
    transform(0, finished);
    if (finished) check_bins(label);
  endtask

  initial begin
    bit finished;
    rst_n = 1'b0;
    clear = 1'b0;
    sub_valid = 1'b0;
    sub_index = '0;
    sub_i = '0;
    sub_q = '0;
    start = 1'b0;
    abort = 1'b0;
    idle(5);
    rst_n = 1'b1;
    idle(2);
    check(!busy && !done && !collected, "outputs not idle after reset");

    // Random inputs over the whole range of the normalising shift
    for (int i = 0; i < 48; i++) begin
      fill_random($urandom_range(0, SubW - 1));
      run_case($sformatf("random %0d", i), i % 2 == 1);
    end

    // A tone on every bin, so that every bin is the peak once
    for (int k = 0; k < Points; k++) begin
      fill_tone(real'(k), real'($urandom_range(1 << 10, 1 << 22)), $urandom_range(8));
      run_case($sformatf("tone bin %0d", k), 1'b0);
    end

    // Tones between bins
    for (int i = 0; i < 32; i++) begin
      fill_tone(real'($urandom_range(12799)) / 100.0 - 64.0, real'($urandom_range(1 << 8, 1 << 22)),
                $urandom_range(64));
      run_case($sformatf("tone %0d between bins", i), 1'b0);
    end

    // An impulse gives equal bins, so the lowest bin wins the tie
    for (int n = 0; n < SubBlocks; n++) begin
      in_re[n] = 0;
      in_im[n] = 0;
    end
    in_re[0] = 1 << 14;
    run_case("impulse", 1'b0);
    check(peak_bin == 7'd0, "impulse: tie not resolved to bin 0");

    // Cancels across the transform and the scan, each followed by a full run
    for (int i = 0; i < 12; i++) begin
      fill_random(SubW - 1);
      load(1'b0);
      transform(i == 0 ? 1 : $urandom_range(2, longest - 4), finished);
      check(!finished, "cancelled transform finished");
      fill_tone(real'($urandom_range(Points - 1)) + 0.5, 1.0e6, 16);
      run_case($sformatf("after cancel %0d", i), 1'b0);
    end

    $display("%0d transforms, longest %0d cycles, worst bin error %.2f LSB (bound %.1f)",
             transforms, longest, worst_error, ErrorBound);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd2_000_000 * ClockPeriod);
    $display("ERROR watchdog expired");
    $finish;
  end

endmodule
