// Designer's unit test of the discriminator, the CORDIC and the divider. Every
// expected value is worked out here in real or wide integer arithmetic.

module tb_disc_unit;
  import sx_pkg::*;

  localparam int unsigned HalfPeriod = 873;
  localparam int unsigned CordicTagW = 8;
  localparam real Pi = 3.14159265358979323846;
  localparam int unsigned Timeout = 20000;
  localparam real FitLimit = 0.125 - 1.0 / 4096.0;

  // Each of the 18 shifts can truncate one unit of the four guard bits, which
  // turns the vector by up to 18 / (16 |v|) radian; in 2^-16 cycle per unit
  // of |v| that is 65536 * 18 / (16 * 2 pi)
  localparam real AngleSlack = 65536.0 * 18.0 / (16.0 * 2.0 * 3.14159265358979323846);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
      if (errors > 30) $fatal(1, "too many errors");
    end
  endfunction

  // Device under test
  logic dump_valid = 1'b0;
  dump_t dump = '0;
  logic [NumChannels-1:0] enabled = '1;
  logic out_valid;
  logic out_ready = 1'b1;
  disc_out_t out;
  logic div_req_valid = 1'b0;
  logic div_req_ready;
  div_req_t div_req = '0;
  logic div_rsp_valid;
  logic [DivQuotW-1:0] div_rsp_quot;
  logic lost_valid;
  logic lost_client;

  sx_disc u_dut (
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

  // A CORDIC of its own for the direct checks
  logic cordic_in_valid = 1'b0;
  logic signed [32:0] cordic_x = '0;
  logic signed [32:0] cordic_y = '0;
  logic cordic_quad4 = 1'b0;
  logic [CordicTagW-1:0] cordic_tag = '0;
  logic cordic_out_valid;
  logic [33:0] cordic_mag;
  logic signed [15:0] cordic_angle;
  logic [CordicTagW-1:0] cordic_out_tag;

  sx_cordic #(
      .InW (33),
      .TagW(CordicTagW)
  ) u_cordic (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (cordic_in_valid),
      .in_x_i     (cordic_x),
      .in_y_i     (cordic_y),
      .in_quad4_i (cordic_quad4),
      .in_tag_i   (cordic_tag),
      .out_valid_o(cordic_out_valid),
      .out_mag_o  (cordic_mag),
      .out_angle_o(cordic_angle),
      .out_tag_o  (cordic_out_tag)
  );

  // Results, lost intervals and divider responses as they happen
  typedef struct {
    bit     client;
    longint cycle;
  } loss_t;

  disc_out_t results[$];
  loss_t losses[$];
  longint dump_cycles[$];
  logic [DivQuotW-1:0] quotients[$];
  bit random_ready = 1'b0;
  bit hold_ready = 1'b0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) results.push_back(out);
    if (rst_n && lost_valid) losses.push_back('{client: lost_client, cycle: cycle});
    if (rst_n && dump_valid) dump_cycles.push_back(cycle);
    if (rst_n && div_rsp_valid) quotients.push_back(div_rsp_quot);
  end

  always @(negedge clk) begin
    out_ready <= hold_ready ? 1'b0 : random_ready ? 1'($urandom_range(0, 1)) : 1'b1;
  end

  // CORDIC gain after 18 iterations
  function automatic real cordic_gain();
    real gain = 1.0;
    for (int i = 0; i < 18; i++) gain = gain * $sqrt(1.0 + 2.0 ** (-2.0 * i));
    return gain;
  endfunction

  // Angle in 2^-16 cycle, distance on the circle
  function automatic int angle_distance(int got, real expected_cycles);
    real diff;
    diff = real'(got) / 65536.0 - expected_cycles;
    diff = diff - $floor(diff + 0.5);
    return int'($rtoi((diff < 0 ? -diff : diff) * 65536.0 + 0.5));
  endfunction

  // Correlation shapes, tau in chips
  function automatic real boc_order(real tau, int order);
    real magnitude;
    int  k;
    magnitude = tau < 0 ? -tau : tau;
    if (magnitude >= 1.0) return 0.0;
    k = int'($ceil(2.0 * order * magnitude));
    if (k == 0) return 1.0;
    return ((k % 2 == 1) ? 1.0 : -1.0) *
        ((-k * k + 2.0 * k * order + k - order) / order - (4.0 * order - 2.0 * k + 1.0) * magnitude);
  endfunction

  function automatic real shape(real tau, int kind);
    if (kind == 0) return boc_order(tau, 1);
    return 29.0 / 33.0 * boc_order(tau, 1) + 4.0 / 33.0 * boc_order(tau, 6);
  endfunction

  // The code discriminator's method in real arithmetic
  function automatic void model_code(input real u[9], input int n, input int eps,
                                     output int case_id, output real tau);
    int left;
    int right;
    int peak_tap;
    real peak;
    int low;
    real v[4];
    real num;
    real den;
    real fraction;
    left = 4 - n;
    right = 4 + n;
    peak = -1.0;
    peak_tap = left;
    for (int j = left; j <= right; j++) begin
      if (u[j] > peak) begin
        peak = u[j];
        peak_tap = j;
      end
    end
    if (peak == 0.0) begin
      case_id = 0;
      tau = 0.0;
      return;
    end
    if (peak_tap >= right - 1) begin
      if (64.0 * u[right-4] < eps * peak) begin
        case_id = 1;
        tau = n * ((u[n] > u[n+1]) ? u[n] - u[n+1] : u[n+1] - u[n]) / peak;
        return;
      end
      if (peak_tap == right || u[right] > u[right-2]) begin
        case_id = peak_tap == right ? 2 : 3;
        low = right - 1;
        v = '{u[right-2], u[right-1], u[right], u[right-2] + u[right] - u[right-1]};
      end else begin
        case_id = 4;
        low = right - 2;
        v = '{u[right-3], u[right-2], u[right-1], u[right]};
      end
    end else if (peak_tap <= left + 1) begin
      if (64.0 * u[left+4] < eps * peak) begin
        case_id = 10;
        tau = -n * ((u[8-n] > u[7-n]) ? u[8-n] - u[7-n] : u[7-n] - u[8-n]) / peak;
        return;
      end
      if (peak_tap == left || u[left] > u[left+2]) begin
        case_id = peak_tap == left ? 9 : 8;
        low = left;
        v = '{u[left+2] + u[left] - u[left+1], u[left], u[left+1], u[left+2]};
      end else begin
        case_id = 7;
        low = left + 1;
        v = '{u[left], u[left+1], u[left+2], u[left+3]};
      end
    end else begin
      if (u[peak_tap+1] > u[peak_tap-1] || (u[peak_tap+1] == u[peak_tap-1] && peak_tap < 4)) begin
        case_id = 5;
        low = peak_tap;
      end else begin
        case_id = 6;
        low = peak_tap - 1;
      end
      v = '{u[low-1], u[low], u[low+1], u[low+2]};
    end
    num = v[2] - v[1];
    den = v[1] + v[2] - v[0] - v[3];
    if (den <= 0.0) fraction = num == 0.0 ? 0.0 : FitLimit;
    else
      fraction = (num < 0 ? -num : num) / (2.0 * den) > FitLimit ? FitLimit :
        (num < 0 ? -num : num) / (2.0 * den);
    tau = (2.0 * low - 7.0) / 8.0 + (num < 0 ? -fraction : (num > 0 ? fraction : 0.0));
  endfunction

  // Dump of one channel; taps outside 4 - N .. 4 + N are zero
  function automatic dump_t make_dump(int chan, int gen, longint epoch, int taps_n, int coh_k,
                                      int offset, bit pilot);
    dump_t d;
    d = '0;
    d.chan = chan;
    d.client = chan[0];
    d.gen = gen;
    d.epoch = epoch[31:0];
    d.taps_n = taps_n;
    d.trk.pilot = pilot;
    d.trk.coh_k = coh_k;
    d.trk.coh_offset = offset;
    d.trk.loop.eps = 6'd2;
    d.carr_freq = 48'(chan * 1000 + epoch);
    d.code_rate = 32'(chan * 7 + epoch);
    return d;
  endfunction

  // Residue of the start rule. The epoch count is read as a signed 32-bit
  // number and reduced with floor modulo, so the result lies in 0 .. K - 1.
  function automatic int epoch_residue(logic [EpochW-1:0] epoch, int coh_k);
    longint value;
    longint residue;
    value   = longint'($signed(epoch));
    residue = value % longint'(coh_k);
    if (residue < 0) residue += longint'(coh_k);
    return int'(residue);
  endfunction

  // Dumps since the interval's first, as the 32-bit unsigned difference
  function automatic longint epoch_since(longint epoch, longint start);
    logic [EpochW-1:0] since;
    since = EpochW'(epoch - start);
    return longint'(since);
  endfunction

  task automatic send(dump_t d, int gap = 40);
    @(negedge clk);
    dump_valid = 1'b1;
    dump = d;
    @(negedge clk);
    dump_valid = 1'b0;
    repeat (gap - 1) @(negedge clk);
  endtask

  task automatic wait_results(int count);
    int waited = 0;
    while (results.size() < count && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    check(results.size() >= count, $sformatf(
          "timeout waiting for %0d results, have %0d", count, results.size()));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // CORDIC against real arithmetic

  typedef struct {
    real magnitude;
    real angle;
    bit  quad4;
  } cordic_expect_t;

  task automatic test_cordic();
    cordic_expect_t expected[$];
    int sent = 0;
    int checked = 0;
    real gain;
    gain = cordic_gain();
    fork
      begin
        for (int index = 0; index < 3000; index++) begin
          longint x;
          longint y;
          real radius;
          real phase;
          bit quad4;
          if (index < 8) begin
            x = index[0] ? -longint'(1 << 20) : longint'(1 << 20);
            y = index[1] ? -longint'(777) : (index[2] ? 0 : longint'(1 << 19));
          end else begin
            radius = 2.0 ** ($urandom_range(10, 31) + $urandom_range(0, 999) / 1000.0);
            phase = 2.0 * Pi * $urandom_range(0, 1 << 20) / 1048576.0;
            x = longint'($rtoi(radius * $cos(phase)));
            y = longint'($rtoi(radius * $sin(phase)));
          end
          quad4 = index % 3 != 0;
          @(negedge clk);
          cordic_in_valid = 1'b1;
          cordic_x = 33'(x);
          cordic_y = 33'(y);
          cordic_quad4 = quad4;
          cordic_tag = CordicTagW'(index);
          expected.push_back('{magnitude: $sqrt(real'(x) * real'(x) + real'(y) * real'(y)),
                             angle:
                             quad4
                             ?
                             $atan2(real'(y), real'(x)) / (2.0 * Pi)
                             : (
                             x
                             == 0 ?
                             (y >= 0 ? 0.25 : -0.25)
                             : $atan(
                                 real'(y) / real'(x)
                             ) / (
                             2.0 * Pi
                             )
                             ),
                             quad4: quad4});
          sent++;
        end
        @(negedge clk);
        cordic_in_valid = 1'b0;
      end
      begin
        while (checked < 3000) begin
          @(posedge clk);
          if (cordic_out_valid) begin
            cordic_expect_t e;
            real mag_error;
            check(expected.size() != 0, "CORDIC output without input");
            e = expected.pop_front();
            check(cordic_out_tag == CordicTagW'(checked), "CORDIC tag out of order");
            mag_error = real'(cordic_mag) - gain * e.magnitude;
            check((mag_error < 0 ? -mag_error : mag_error) <= 6.0 + 1.0e-5 * e.magnitude, $sformatf(
                  "CORDIC magnitude %0d, expected %f", cordic_mag, gain * e.magnitude));
            check(real'(angle_distance(cordic_angle, e.angle)) <= 1.0 + AngleSlack / e.magnitude,
                  $sformatf(
                  "CORDIC angle %0d, expected %f cycle (quad4 %0d)", cordic_angle, e.angle, e.quad4
                  ));
            checked++;
          end
        end
      end
    join
    $display("cordic: %0d vectors checked", checked);
  endtask

  // ---------------------------------------------------------------------------
  // Divider through the loop engine's port, one request in flight

  int div_checked = 0;
  bit div_stop = 1'b0;

  task automatic divide_once(logic [DivNumW-1:0] num, logic [DivDenW-1:0] den);
    logic [DivQuotW-1:0] expected;
    longint unsigned wide;
    int waited = 0;
    if (den == 0) expected = '1;
    else begin
      wide = 64'(num) / 64'(den);
      expected = wide > 64'hffff_ffff ? '1 : 32'(wide);
    end
    @(negedge clk);
    div_req_valid = 1'b1;
    div_req.num   = num;
    div_req.den   = den;
    do @(posedge clk); while (!div_req_ready);
    @(negedge clk);
    div_req_valid = 1'b0;
    while (quotients.size() == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    check(quotients.size() == 1, "divider response missing or duplicated");
    if (quotients.size() != 0) begin
      logic [DivQuotW-1:0] got;
      got = quotients.pop_front();
      check(got == expected, $sformatf(
            "divide %0d / %0d gave %0d, expected %0d", num, den, got, expected));
    end
    div_checked++;
  endtask

  task automatic divider_traffic(int count);
    for (int index = 0; index < count && !div_stop; index++) begin
      logic [DivNumW-1:0] num;
      logic [DivDenW-1:0] den;
      int shape_pick;
      shape_pick = $urandom_range(0, 5);
      num = {$urandom(), $urandom()} >> $urandom_range(0, 47);
      den = $urandom() >> $urandom_range(0, 31);
      if (shape_pick == 0) den = '0;
      if (shape_pick == 1) num = {16'(den), 32'($urandom())};
      if (shape_pick == 2) num = {16'(den) - 16'd1, 32'hffff_ffff};
      divide_once(num, den);
      repeat ($urandom_range(0, 60)) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Intake: K-dump sums, interval alignment, prompt phase and frequency

  typedef struct {
    longint i[NumCorr];
    longint q[NumCorr];
  } sums_t;

  function automatic dump_t rotating_dump(int chan, int gen, longint epoch, int coh_k, int offset,
                                          bit pilot, real step, ref sums_t sums);
    dump_t d;
    real   phase;
    d = make_dump(chan, gen, epoch, 2, coh_k, offset, pilot);
    phase = 0.3 + step * epoch;
    for (int tap = 0; tap < NumCorr; tap++) begin
      real amplitude;
      if (tap == DataArm) amplitude = 300000.0;
      else if (tap < 2 || tap > 6) amplitude = 0.0;
      else amplitude = 2000000.0 * shape((tap - 4) / 4.0, 0) + 17.0 * tap;
      d.corr[tap].i = acc_t'($rtoi(amplitude * $cos(2.0 * Pi * phase)));
      d.corr[tap].q = acc_t'($rtoi(amplitude * $sin(2.0 * Pi * phase)));
      sums.i[tap] += longint'(d.corr[tap].i);
      sums.q[tap] += longint'(d.corr[tap].q);
    end
    return d;
  endfunction

  function automatic void check_sums(disc_out_t r, sums_t sums, string label);
    real envelope;
    real peak;
    check(longint'(r.prompt_i) == sums.i[4] && longint'(r.prompt_q) == sums.q[4], $sformatf(
          "%s: prompt sums %0d %0d, expected %0d %0d",
          label,
          r.prompt_i,
          r.prompt_q,
          sums.i[4],
          sums.q[4]
          ));
    check(longint'(r.data_i) == sums.i[DataArm] && longint'(r.data_q) == sums.q[DataArm], $sformatf(
          "%s: data arm sums differ", label));
    peak = 0.0;
    for (int tap = 2; tap <= 6; tap++) begin
      envelope = $sqrt(real'(sums.i[tap]) ** 2 + real'(sums.q[tap]) ** 2);
      if (envelope > peak) peak = envelope;
    end
    check(
        real'(r.peak_env) > peak * (1.0 - 1.0e-4) - 2.0 &&
              real'(r.peak_env) < peak * (1.0 + 1.0e-4) + 2.0,
        $sformatf("%s: peak_env %0d, expected %f", label, r.peak_env, peak));
  endfunction

  task automatic test_intervals();
    sums_t sums[$];
    sums_t open;
    real step;
    int first_result;
    step = 0.0123;
    first_result = results.size();
    open = '{default: '0};

    // K = 4 from offset 1: epoch 0 is discarded, 1..4, 5..8 and 9..12 are
    // intervals, 13 opens one that never finishes
    for (longint epoch = 0; epoch < 14; epoch++) begin
      dump_t d;
      sums_t scratch;
      scratch = '{default: '0};
      if (epoch >= 1 && (epoch - 1) % 4 == 0) open = '{default: '0};
      if (epoch >= 1) d = rotating_dump(5, 3, epoch, 4, 1, 1'b1, step, open);
      else d = rotating_dump(5, 3, epoch, 4, 1, 1'b1, step, scratch);
      send(d);
      if (epoch >= 1 && (epoch - 1) % 4 == 3) sums.push_back(open);
    end
    wait_results(first_result + 3);
    idle(400);
    check(results.size() == first_result + 3, "intervals: wrong number of results");
    for (int index = 0; index < 3 && first_result + index < results.size(); index++) begin
      disc_out_t r;
      real expected_phase;
      real previous_phase;
      r = results[first_result+index];
      check(r.chan == 5 && r.gen == 3 && r.client == 1'b1, "intervals: channel fields");
      check(r.epoch == 32'(1 + 4 * index), $sformatf("intervals: epoch %0d", r.epoch));
      check(r.first == (index == 0), "intervals: first flag");
      check(r.freq_valid == (index != 0), "intervals: freq_valid");
      check(!r.invalid && !r.saturated, "intervals: flags");
      check(r.carr_freq == 48'(5000 + 4 + 4 * index) && r.code_rate == 32'(35 + 4 + 4 * index),
            "intervals: last dump's carrier frequency and code rate");
      check_sums(r, sums[index], $sformatf("interval %0d", index));
      expected_phase = $atan2(real'(sums[index].q[4]), real'(sums[index].i[4])) / (2.0 * Pi);
      check(angle_distance(r.phase_err, expected_phase) <= 1, $sformatf(
            "intervals: phase_err %0d, expected %f cycle", r.phase_err, expected_phase));
      if (index != 0) begin
        previous_phase = $atan2(real'(sums[index-1].q[4]), real'(sums[index-1].i[4])) / (2.0 * Pi);
        check(angle_distance(r.freq_err, expected_phase - previous_phase) <= 3, $sformatf(
              "intervals: freq_err %0d, expected %f cycle",
              r.freq_err,
              expected_phase - previous_phase
              ));
      end
    end
    $display("intervals: %0d results checked", results.size() - first_result);
  endtask

  // Two-quadrant carrier discriminators on a data channel with a bit flip
  task automatic test_data_channel();
    int first_result;
    dump_t d;
    real phase[2];
    first_result = results.size();
    phase = '{0.2, 0.2 + 0.5 + 0.01};
    for (int index = 0; index < 2; index++) begin
      d = make_dump(9, 1, index, 2, 1, 0, 1'b0);
      for (int tap = 2; tap <= 6; tap++) begin
        real amplitude;
        amplitude = 1500000.0 * shape((tap - 4) / 4.0, 0) + 5.0;
        d.corr[tap].i = acc_t'($rtoi(amplitude * $cos(2.0 * Pi * phase[index])));
        d.corr[tap].q = acc_t'($rtoi(amplitude * $sin(2.0 * Pi * phase[index])));
      end
      send(d);
    end
    wait_results(first_result + 2);
    if (results.size() >= first_result + 2) begin
      disc_out_t r;
      r = results[first_result+1];
      check(r.freq_valid, "data channel: freq_valid");
      check(angle_distance(r.phase_err, 0.21) <= 2, $sformatf(
            "data channel: phase_err %0d, expected 0.21 cycle", r.phase_err));
      check(angle_distance(r.freq_err, 0.01) <= 3, $sformatf(
            "data channel: freq_err %0d, expected 0.01 cycle", r.freq_err));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Restart on a new generation, invalid dumps, a change of N and disables

  task automatic test_restarts();
    int first_result;
    sums_t sums;
    dump_t d;
    first_result = results.size();

    // Channel 6, K = 2: the generation-2 dump at epoch 1 starts nothing
    send(make_dump(6, 1, 0, 2, 2, 0, 1'b1));
    send(make_dump(6, 2, 1, 2, 2, 0, 1'b1));
    sums = '{default: '0};
    for (longint epoch = 2; epoch < 4; epoch++) begin
      d = make_dump(6, 2, epoch, 2, 2, 0, 1'b1);
      d.corr[4].i = acc_t'(1000 * epoch);
      d.corr[4].q = acc_t'(-77);
      sums.i[4] += longint'(d.corr[4].i);
      sums.q[4] += longint'(d.corr[4].q);
      send(d);
    end
    wait_results(first_result + 1);
    idle(300);
    check(results.size() == first_result + 1, "restart: one result expected");
    if (results.size() > first_result) begin
      disc_out_t r;
      r = results[first_result];
      check(r.gen == 2 && r.epoch == 2 && r.first, "restart: new generation's first interval");
      check(longint'(r.prompt_i) == sums.i[4] && longint'(r.prompt_q) == sums.q[4],
            "restart: sums include only the new generation");
    end

    // Channel 7, K = 2: an invalid dump, then a change of N inside an interval
    first_result = results.size();
    send(make_dump(7, 0, 0, 2, 2, 0, 1'b1));
    d = make_dump(7, 0, 1, 2, 2, 0, 1'b1);
    d.invalid = 1'b1;
    send(d);
    send(make_dump(7, 0, 2, 2, 2, 0, 1'b1));
    send(make_dump(7, 0, 3, 3, 2, 0, 1'b1));
    d = make_dump(7, 0, 4, 3, 2, 0, 1'b1);
    d.saturated = 1'b1;
    send(d);
    send(make_dump(7, 0, 5, 3, 2, 0, 1'b1));
    wait_results(first_result + 3);
    if (results.size() >= first_result + 3) begin
      check(results[first_result].invalid, "invalid dump makes the interval invalid");
      check(results[first_result+1].invalid, "change of N makes the interval invalid");
      check(!results[first_result+2].invalid && results[first_result+2].saturated,
            "saturation flag of a valid interval");
      check(!results[first_result+2].freq_valid, "no frequency after an invalid interval");
      check(results[first_result+2].taps_n == 3, "N of the interval");
    end

    // Channel 8: a disable in mid-interval drops it and forgets the prompt
    first_result = results.size();
    send(make_dump(8, 0, 0, 2, 2, 0, 1'b1));
    send(make_dump(8, 0, 1, 2, 2, 0, 1'b1));
    send(make_dump(8, 0, 2, 2, 2, 0, 1'b1));
    @(negedge clk);
    enabled[8] = 1'b0;
    send(make_dump(8, 0, 3, 2, 2, 0, 1'b1));
    enabled[8] = 1'b1;
    send(make_dump(8, 0, 4, 2, 2, 0, 1'b1));
    send(make_dump(8, 0, 5, 2, 2, 0, 1'b1));
    wait_results(first_result + 2);
    idle(300);
    check(results.size() == first_result + 2, "disable: two results expected");
    if (results.size() >= first_result + 2) begin
      check(results[first_result].epoch == 0 && results[first_result+1].epoch == 4,
            "disable: the interval from epoch 2 is dropped");
      check(results[first_result+1].first, "disable: first set after the disable");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot overrun: a third dump in three cycles finds both intake slots taken.
  // It makes its interval invalid and is not a lost interval.

  task automatic test_slot_overrun();
    int first_result;
    int first_losses;
    dump_t burst[3];
    first_result = results.size();
    first_losses = losses.size();

    // Channel 12 with K = 3 opens an interval whose middle dump is lost
    send(make_dump(12, 0, 0, 2, 3, 0, 1'b1));
    burst[0] = make_dump(13, 0, 0, 2, 1, 0, 1'b1);
    burst[1] = make_dump(14, 0, 0, 2, 1, 0, 1'b1);
    burst[2] = make_dump(12, 0, 1, 2, 3, 0, 1'b1);
    @(negedge clk);
    for (int index = 0; index < 3; index++) begin
      dump_valid = 1'b1;
      dump = burst[index];
      @(negedge clk);
    end
    dump_valid = 1'b0;
    idle(60);
    check(losses.size() == first_losses, $sformatf(
          "slot overrun: %0d lost intervals reported, expected none", losses.size() - first_losses
          ));
    send(make_dump(12, 0, 2, 2, 3, 0, 1'b1));
    wait_results(first_result + 3);
    idle(300);
    check(results.size() == first_result + 3, "overrun: three results expected");
    if (results.size() >= first_result + 3) begin
      check(results[first_result].chan == 13 && results[first_result+1].chan == 14,
            "overrun: the first two dumps of the burst are kept");
      check(results[first_result+2].chan == 12 && results[first_result+2].invalid,
            "overrun: the interval that lost a dump is invalid");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lost intervals: with the result port held, each channel keeps one finished
  // interval in the update stage or the queue and one more in its second
  // entry, so every later interval is lost. A loss is reported 15 cycles after
  // the interval's last dump reaches the idle intake, with the owner, and the
  // channel's next queued interval carries the flag.

  localparam int LostDelay = 15;

  task automatic expect_losses(int first_loss, bit clients[$], longint cycles[$], string label);
    check(losses.size() - first_loss == clients.size(), $sformatf(
          "%s: %0d lost intervals reported, expected %0d",
          label,
          losses.size() - first_loss,
          clients.size()
          ));
    for (int index = 0; index < clients.size() && first_loss + index < losses.size(); index++) begin
      loss_t loss;
      loss = losses[first_loss+index];
      check(loss.client == clients[index], $sformatf(
            "%s: loss %0d reported for client %0d, expected %0d",
            label,
            index,
            loss.client,
            clients[index]
            ));
      check(loss.cycle == cycles[index] + LostDelay, $sformatf(
            "%s: loss %0d reported %0d cycles after its dump, expected %0d",
            label,
            index,
            loss.cycle - cycles[index],
            LostDelay
            ));
    end
  endtask

  task automatic test_lost_intervals();
    int first_result;
    int first_loss;
    bit clients[$];
    longint cycles[$];
    first_result = results.size();
    first_loss   = losses.size();

    @(negedge clk);
    hold_ready = 1'b1;

    // Channel 20 of client 0 with K = 1: epoch 0 waits in the update stage,
    // epoch 1 in the queue, and epochs 2 to 4 are lost
    for (longint epoch = 0; epoch < 5; epoch++) begin
      send(make_dump(20, 0, epoch, 2, 1, 0, 1'b1));
      if (epoch >= 2) begin
        clients.push_back(1'b0);
        cycles.push_back(dump_cycles[$]);
      end
    end

    // Channel 21 of client 1 with K = 2: epochs 0 and 1 wait in the queue, and
    // the intervals ending at epochs 3 and 5 are lost
    for (longint epoch = 0; epoch < 6; epoch++) begin
      send(make_dump(21, 0, epoch, 2, 2, 0, 1'b1));
      if (epoch == 3 || epoch == 5) begin
        clients.push_back(1'b1);
        cycles.push_back(dump_cycles[$]);
      end
    end
    idle(40);
    expect_losses(first_loss, clients, cycles, "lost intervals");
    check(results.size() == first_result, "lost intervals: a result passed the held port");

    @(negedge clk);
    hold_ready = 1'b0;
    wait_results(first_result + 3);
    idle(300);
    check(results.size() == first_result + 3, "lost intervals: three waiting results expected");
    if (results.size() >= first_result + 3) begin
      check(
          results[first_result].chan == 20 && results[first_result].epoch == 0 &&
                results[first_result+1].chan == 20 && results[first_result+1].epoch == 1 &&
                results[first_result+2].chan == 21 && results[first_result+2].epoch == 0,
          "lost intervals: the kept intervals come out in queue order");
      for (int index = 0; index < 3; index++) begin
        check(!results[first_result+index].lost, $sformatf(
              "lost intervals: result %0d was queued before the loss but has the flag", index));
      end
    end

    // The next queued interval of each channel carries the flag, the one after
    // it does not
    first_result = results.size();
    for (longint epoch = 5; epoch < 7; epoch++) send(make_dump(20, 0, epoch, 2, 1, 0, 1'b1));
    for (longint epoch = 6; epoch < 10; epoch++) send(make_dump(21, 0, epoch, 2, 2, 0, 1'b1));
    wait_results(first_result + 4);
    idle(300);
    check(results.size() == first_result + 4, "lost flag: four results expected");
    if (results.size() >= first_result + 4) begin
      check(
          results[first_result].chan == 20 && results[first_result].epoch == 5 &&
                results[first_result].lost,
          "lost flag: channel 20's next interval carries it");
      check(results[first_result+1].chan == 20 && !results[first_result+1].lost,
            "lost flag: channel 20's second interval after the loss is clear");
      check(
          results[first_result+2].chan == 21 && results[first_result+2].epoch == 6 &&
                results[first_result+2].lost,
          "lost flag: channel 21's next interval carries it");
      check(results[first_result+3].chan == 21 && !results[first_result+3].lost,
            "lost flag: channel 21's second interval after the loss is clear");
    end
    check(losses.size() == first_loss + clients.size(), "lost flag: a loss with the port free");
    $display("lost intervals: %0d losses checked", losses.size() - first_loss);
  endtask

  // A disable and re-enable while the channel has an interval waiting in the
  // queue and its lost flag set. The enable clears both, so the new
  // generation's interval is neither lost nor flagged, and the old interval
  // gives no result.

  task automatic test_reenable_pending();
    int first_result;
    int first_loss;
    bit clients[$];
    longint cycles[$];
    first_result = results.size();
    first_loss   = losses.size();

    @(negedge clk);
    hold_ready = 1'b1;
    send(make_dump(31, 0, 0, 2, 1, 0, 1'b1));
    send(make_dump(30, 0, 0, 2, 1, 0, 1'b1));
    send(make_dump(30, 0, 1, 2, 1, 0, 1'b1));
    clients.push_back(1'b0);
    cycles.push_back(dump_cycles[$]);
    idle(40);
    expect_losses(first_loss, clients, cycles, "re-enable, before");

    @(negedge clk);
    enabled[30] = 1'b0;
    repeat (4) @(negedge clk);
    enabled[30] = 1'b1;
    send(make_dump(30, 1, 2, 2, 1, 0, 1'b1));
    idle(40);
    expect_losses(first_loss, clients, cycles, "re-enable, after");

    @(negedge clk);
    hold_ready = 1'b0;
    wait_results(first_result + 2);
    idle(400);
    check(results.size() == first_result + 2, $sformatf(
          "re-enable: %0d results, expected 2", results.size() - first_result));
    if (results.size() >= first_result + 2) begin
      check(results[first_result].chan == 31, "re-enable: the held result comes first");
      check(
          results[first_result+1].chan == 30 && results[first_result+1].gen == 1 &&
                results[first_result+1].epoch == 2,
          "re-enable: the old interval is discarded");
      check(!results[first_result+1].lost && results[first_result+1].first,
            "re-enable: the new generation's first result has no lost flag");
    end
  endtask

  // Most intervals of one channel that can wait at once: one per enable, with
  // each enable's visit a round later, against a queue that the loop engine
  // may drain at 1,000 cycles per interval. Channel 60 holds the update stage
  // at the held port, and every enable of channel 61 queues one interval. Only
  // the last of them is current, so it is the one result of channel 61.

  localparam int MostWaiting = 37;

  task automatic test_waiting_limit();
    int first_result;
    int first_loss;
    first_result = results.size();
    first_loss   = losses.size();

    @(negedge clk);
    hold_ready = 1'b1;
    send(make_dump(60, 0, 0, 2, 1, 0, 1'b1));
    for (int tenure = 0; tenure < MostWaiting; tenure++) begin
      @(negedge clk);
      enabled[61] = 1'b0;
      repeat (2) @(negedge clk);
      enabled[61] = 1'b1;
      send(make_dump(61, tenure % 16, 3 * tenure, 2, 1, 0, 1'b1));
    end
    idle(40);
    check(
        u_dut.u_intake.queue_count == 8'(MostWaiting), $sformatf(
        "waiting limit: %0d intervals queued, expected %0d", u_dut.u_intake.queue_count, MostWaiting
        ));
    check(losses.size() == first_loss, "waiting limit: an enable counted a loss");

    @(negedge clk);
    hold_ready = 1'b0;
    wait_results(first_result + 2);
    idle(MostWaiting * 20 + 300);
    check(results.size() == first_result + 2, $sformatf(
          "waiting limit: %0d results, expected 2", results.size() - first_result));
    if (results.size() >= first_result + 2) begin
      check(results[first_result].chan == 60, "waiting limit: the held result comes first");
      check(
          results[first_result+1].chan == 61 &&
                results[first_result+1].gen == 4'((MostWaiting - 1) % 16) &&
                results[first_result+1].epoch == 32'(3 * (MostWaiting - 1)),
          "waiting limit: a stale interval gave the result");
      check(results[first_result+1].first && !results[first_result+1].lost,
            "waiting limit: the current interval is not a fresh one");
    end
    $display("waiting limit: %0d intervals of one channel queued", MostWaiting);
  endtask

  // ---------------------------------------------------------------------------
  // Start rule on signed epoch counts. One channel per run, K of 1, 2, 3, 5, 7
  // and 20 at offsets 0 and K - 1, with counts from -45 across zero and from
  // 0x7FFFFFF0 across the signed wrap to 0x80000010.

  localparam int SignedFirst = 70;
  localparam int SignedGen = 9;

  // Hand-worked residues, to catch a fault in the model itself
  task automatic check_residues();
    check(epoch_residue(32'hFFFF_FFFF, 20) == 19, "residue of -1 modulo 20");
    check(epoch_residue(32'hFFFF_FFFE, 3) == 1, "residue of -2 modulo 3");
    check(epoch_residue(32'hFFFF_FFD3, 7) == 4, "residue of -45 modulo 7");
    check(epoch_residue(32'hFFFF_FFD8, 20) == 0, "residue of -40 modulo 20");
    check(epoch_residue(32'h7FFF_FFFF, 20) == 7, "residue of 2^31 - 1 modulo 20");
    check(epoch_residue(32'h8000_0000, 20) == 12, "residue of -2^31 modulo 20");
    check(epoch_residue(32'h8000_0000, 7) == 5, "residue of -2^31 modulo 7");
    check(epoch_residue(32'h8000_0000, 3) == 1, "residue of -2^31 modulo 3");
    check(epoch_residue(32'd41, 1) == 0, "residue modulo 1");
  endtask

  typedef struct {
    logic [EpochW-1:0] start;
    logic [EpochW-1:0] last;
    longint            sum_i;
    longint            sum_q;
    longint            data_i;
    bit                first;
    bit                freq_valid;
    logic [47:0]       carr_freq;
  } signed_expect_t;

  task automatic signed_run(int chan, int coh_k, int offset, longint first_epoch, int count,
                            output int intervals);
    signed_expect_t expected[$];
    signed_expect_t building;
    logic [EpochW-1:0] prev_start;
    bit open;
    bit have_prev;
    string roles;
    string label;
    string want_starts;
    string got_starts;
    string role;
    int first_result;
    int first_losses;
    label = $sformatf("signed K %0d offset %0d from %0d", coh_k, offset, first_epoch);
    first_result = results.size();
    first_losses = losses.size();
    open = 1'b0;
    have_prev = 1'b0;
    prev_start = '0;
    building = '{default: '0};
    roles = "";
    want_starts = "";
    got_starts = "";

    for (int index = 0; index < count; index++) begin
      dump_t d;
      logic [EpochW-1:0] epoch;
      epoch = EpochW'(first_epoch + index);
      d = make_dump(chan, SignedGen, first_epoch + index, 2, coh_k, offset, 1'b1);
      d.corr[4].i = acc_t'(1 << (index % 20));
      d.corr[4].q = acc_t'(-37 * (index + 1));
      d.corr[DataArm].i = acc_t'(11 * index + 3);

      // Role of the dump: S starts, C continues, F finishes, - is dropped
      role = "-";
      if (open && EpochW'(epoch - building.start) < EpochW'(coh_k)) begin
        building.sum_i += longint'(d.corr[4].i);
        building.sum_q += longint'(d.corr[4].q);
        building.data_i += longint'(d.corr[DataArm].i);
        role = "C";
      end else begin
        open = 1'b0;
        if (epoch_residue(epoch, coh_k) == offset) begin
          open = 1'b1;
          building = '{default: '0};
          building.start = epoch;
          building.sum_i = longint'(d.corr[4].i);
          building.sum_q = longint'(d.corr[4].q);
          building.data_i = longint'(d.corr[DataArm].i);
          role = "S";
        end
      end
      if (open && EpochW'(epoch - building.start) == EpochW'(coh_k - 1)) begin
        building.last = epoch;
        building.carr_freq = d.carr_freq;
        building.first = !have_prev;
        building.freq_valid = have_prev && 16'(building.start - prev_start) == 16'(coh_k);
        expected.push_back(building);
        have_prev = 1'b1;
        prev_start = building.start;
        open = 1'b0;
        role = "F";
      end
      roles = {roles, role};

      // Slower than one update per dump, so no interval waits twice
      send(d, 120);
    end
    idle(300);
    $display("%s: %s", label, roles);

    check(losses.size() == first_losses, $sformatf("%s: lost interval", label));
    // First epochs of the intervals, then each interval in full
    for (int index = 0; index < expected.size(); index++) begin
      want_starts = {want_starts, $sformatf(" %0d", $signed(expected[index].start))};
    end
    for (int index = first_result; index < results.size(); index++) begin
      got_starts = {got_starts, $sformatf(" %0d", $signed(results[index].epoch))};
    end
    check(got_starts == want_starts, $sformatf(
          "%s: intervals from epochs [%s ], expected [%s ]", label, got_starts, want_starts));
    for (
        int index = 0;
        got_starts == want_starts && index < expected.size() && first_result + index < results.size();
        index++
    ) begin
      disc_out_t r;
      signed_expect_t e;
      r = results[first_result+index];
      e = expected[index];
      check(int'(r.chan) == chan && int'(r.gen) == SignedGen && r.epoch == e.start, $sformatf(
            "%s: result %0d is channel %0d epoch %0d, expected channel %0d epoch %0d",
            label,
            index,
            r.chan,
            $signed(
                r.epoch
            ),
            chan,
            $signed(
                e.start
            )
            ));
      check(
          longint'(r.prompt_i) == e.sum_i && longint'(r.prompt_q) == e.sum_q &&
                longint'(r.data_i) == e.data_i,
          $sformatf(
          "%s: result %0d from epoch %0d sums prompt %0d %0d data %0d, expected %0d %0d %0d",
          label,
          index,
          $signed(
              e.start
          ),
          r.prompt_i,
          r.prompt_q,
          r.data_i,
          e.sum_i,
          e.sum_q,
          e.data_i
          ));
      check(r.carr_freq == e.carr_freq, $sformatf(
            "%s: result %0d from epoch %0d was not finished by epoch %0d",
            label,
            index,
            $signed(
                e.start
            ),
            $signed(
                e.last
            )
            ));
      check(r.first == e.first && r.freq_valid == e.freq_valid && !r.invalid && !r.lost, $sformatf(
            "%s: result %0d first %0d freq_valid %0d invalid %0d lost %0d, expected %0d %0d 0 0",
            label,
            index,
            r.first,
            r.freq_valid,
            r.invalid,
            r.lost,
            e.first,
            e.freq_valid
            ));
    end
    intervals = expected.size();
  endtask

  task automatic test_signed_epochs();
    int coh_ks[6] = '{1, 2, 3, 5, 7, 20};
    int chan;
    int total;
    chan  = SignedFirst;
    total = 0;
    check_residues();
    foreach (coh_ks[index]) begin
      for (int pick = 0; pick < 2; pick++) begin
        int offset;
        int intervals;
        offset = pick == 0 ? 0 : coh_ks[index] - 1;
        if (pick == 1 && offset == 0) continue;
        signed_run(chan, coh_ks[index], offset, -45, 51, intervals);
        check(intervals > 0, "signed epochs: a run across zero finishes no interval");
        total += intervals;
        signed_run(chan + 1, coh_ks[index], offset, 64'h7FFF_FFF0, 33, intervals);
        check(intervals > 0, "signed epochs: a run across the wrap finishes no interval");
        total += intervals;
        chan += 2;
      end
    end
    $display("signed epochs: %0d runs, %0d intervals checked", chan - SignedFirst, total);
  endtask

  // ---------------------------------------------------------------------------
  // Random intake traffic against the interval rules: epoch jumps, live
  // changes of K, the offset and N, new generations and disables

  localparam int RandomChannels = 6;
  localparam int RandomFirst = 100;

  typedef struct {
    bit     open;
    int     gen;
    longint start;
    longint sum_i;
    longint sum_q;
    longint data_i;
    bit     invalid;
    int     taps_n;
    int     taps_cfg;
    bit     prev_ok;
    int     prev_gen;
    longint prev_start;
    bit     prev_valid;
    bit     follows;
    bit     finished;
    longint epoch;
    int     coh_k;
    int     offset;
    bit     enabled;
  } lane_t;

  typedef struct {
    int     chan;
    int     gen;
    longint start;
    longint sum_i;
    longint sum_q;
    longint data_i;
    bit     invalid;
    int     taps_n;
    bit     first;
    bit     freq_valid;
    longint last_epoch;
  } expect_t;

  task automatic test_random_intake(int dumps);
    lane_t lanes[RandomChannels];
    expect_t expected[$];
    int first_result;
    int checked;
    int first_losses;
    first_result = results.size();
    first_losses = losses.size();
    foreach (lanes[c]) begin
      lanes[c] = '{default: 0};
      lanes[c].enabled = 1'b1;
      // Counts from below zero, and one lane that crosses the signed wrap
      if (c == RandomChannels - 1) lanes[c].epoch = 64'h8000_0000 - $urandom_range(20, 120);
      else lanes[c].epoch = longint'($urandom_range(0, 100)) - 60;
      lanes[c].coh_k = $urandom_range(1, 6);
      lanes[c].offset = $urandom_range(0, lanes[c].coh_k - 1);
      lanes[c].taps_cfg = 2;
    end
    for (int count = 0; count < dumps; count++) begin
      int c;
      int k;
      dump_t d;
      bit continues;
      c = $urandom_range(0, RandomChannels - 1);

      // Occasional live changes and restarts
      if ($urandom_range(0, 39) == 0) begin
        lanes[c].coh_k  = $urandom_range(1, 8);
        lanes[c].offset = $urandom_range(0, lanes[c].coh_k - 1);
      end
      if ($urandom_range(0, 59) == 0) lanes[c].taps_cfg = $urandom_range(2, 4);
      if ($urandom_range(0, 49) == 0) begin
        // Let finished intervals through first, since the update stage reads
        // the previous prompt's state when it takes an interval
        wait_results(first_result + expected.size());
        @(negedge clk);
        enabled[RandomFirst+c] = 1'b0;
        lanes[c].open = 1'b0;
        lanes[c].prev_ok = 1'b0;
        lanes[c].finished = 1'b0;
        repeat ($urandom_range(1, 5)) @(negedge clk);
        enabled[RandomFirst+c] = 1'b1;
        lanes[c].gen = (lanes[c].gen + 1) % 16;
      end
      if ($urandom_range(0, 29) == 0) lanes[c].epoch += $urandom_range(1, 40);
      if ($urandom_range(0, 39) == 0) lanes[c].epoch -= longint'($urandom_range(1, 40));

      k = lanes[c].coh_k;
      d = make_dump(RandomFirst + c, lanes[c].gen, lanes[c].epoch, lanes[c].taps_cfg, k,
                    lanes[c].offset, 1'b1);
      d.invalid = $urandom_range(0, 24) == 0;
      d.corr[4].i = acc_t'($urandom_range(0, 1 << 20) - (1 << 19));
      d.corr[4].q = acc_t'($urandom_range(0, 1 << 20) - (1 << 19));
      d.corr[DataArm].i = acc_t'($urandom_range(0, 1 << 20) - (1 << 19));

      // The interval rules
      continues = lanes[c].open && lanes[c].gen == int'(d.gen) &&
          epoch_since(lanes[c].epoch, lanes[c].start) < k;
      if (continues) begin
        lanes[c].sum_i += longint'(d.corr[4].i);
        lanes[c].sum_q += longint'(d.corr[4].q);
        lanes[c].data_i += longint'(d.corr[DataArm].i);
        lanes[c].invalid |= d.invalid || int'(d.taps_n) != lanes[c].taps_n;
      end else begin
        lanes[c].open = 1'b0;
        if (epoch_residue(32'(lanes[c].epoch), k) == lanes[c].offset) begin
          lanes[c].open = 1'b1;
          lanes[c].start = lanes[c].epoch;
          lanes[c].sum_i = longint'(d.corr[4].i);
          lanes[c].sum_q = longint'(d.corr[4].q);
          lanes[c].data_i = longint'(d.corr[DataArm].i);
          lanes[c].invalid = d.invalid;
          lanes[c].taps_n = int'(d.taps_n);
          lanes[c].follows = lanes[c].finished;
        end
      end
      lanes[c].finished = lanes[c].open && epoch_since(lanes[c].epoch, lanes[c].start) == k - 1;
      if (lanes[c].finished) begin
        expect_t e;
        e.chan = RandomFirst + c;
        e.gen = lanes[c].gen;
        e.start = lanes[c].start;
        e.sum_i = lanes[c].sum_i;
        e.sum_q = lanes[c].sum_q;
        e.data_i = lanes[c].data_i;
        e.invalid = lanes[c].invalid;
        e.taps_n = lanes[c].taps_n;
        e.first = !(lanes[c].prev_ok && lanes[c].prev_gen == lanes[c].gen);
        e.freq_valid = !e.first && lanes[c].prev_valid && !e.invalid && lanes[c].follows &&
            16'(lanes[c].start - lanes[c].prev_start) == 16'(k);
        e.last_epoch = lanes[c].epoch;
        expected.push_back(e);
        lanes[c].open = 1'b0;
        lanes[c].prev_ok = 1'b1;
        lanes[c].prev_gen = lanes[c].gen;
        lanes[c].prev_start = lanes[c].start;
        lanes[c].prev_valid = !e.invalid;
      end
      lanes[c].epoch++;

      if ($test$plusargs("trace"))
        $display(
            "dump chan %0d gen %0d epoch %0d K %0d off %0d inv %0d N %0d open %0d expected %0d",
            d.chan,
            d.gen,
            $signed(
                d.epoch
            ),
            k,
            lanes[c].offset,
            d.invalid,
            d.taps_n,
            lanes[c].open,
            expected.size()
        );

      // Slower than one update per dump, so no interval waits twice
      send(d, $urandom_range(80, 120));
    end
    idle(500);
    check(losses.size() == first_losses, "random intake: unexpected lost interval");
    check(results.size() == first_result + expected.size(), $sformatf(
          "random intake: %0d results, expected %0d", results.size() - first_result, expected.size()
          ));
    checked = 0;
    for (
        int index = 0; index < expected.size() && first_result + index < results.size(); index++
    ) begin
      disc_out_t r;
      expect_t   e;
      r = results[first_result+index];
      e = expected[index];
      check(int'(r.chan) == e.chan && int'(r.gen) == e.gen && r.epoch == 32'(e.start), $sformatf(
            "random intake %0d: channel %0d gen %0d epoch %0d, expected %0d %0d %0d",
            index,
            r.chan,
            r.gen,
            $signed(
                r.epoch
            ),
            e.chan,
            e.gen,
            $signed(
                32'(e.start)
            )
            ));
      check(
          longint'(r.prompt_i) == e.sum_i && longint'(r.prompt_q) == e.sum_q &&
                longint'(r.data_i) == e.data_i,
          $sformatf("random intake %0d: sums", index));
      check(r.invalid == e.invalid && r.first == e.first && r.freq_valid == e.freq_valid, $sformatf(
            "random intake %0d: invalid %0d first %0d freq_valid %0d, expected %0d %0d %0d",
            index,
            r.invalid,
            r.first,
            r.freq_valid,
            e.invalid,
            e.first,
            e.freq_valid
            ));
      check(int'(r.taps_n) == e.taps_n && r.carr_freq == 48'(e.chan * 1000 + e.last_epoch),
            $sformatf("random intake %0d: N or last dump", index));
      checked++;
    end
    begin
      int firsts = 0;
      int freqs = 0;
      int invalids = 0;
      int negatives = 0;
      foreach (expected[index]) begin
        negatives += int'($signed(32'(expected[index].start)) < 0);
        firsts += int'(expected[index].first);
        freqs += int'(expected[index].freq_valid);
        invalids += int'(expected[index].invalid);
      end
      $display(
          "random intake: %0d intervals checked, %0d first, %0d with frequency, %0d invalid, %0d from below zero",
          checked, firsts, freqs, invalids, negatives);
      check(firsts > 2 && freqs > 10 && invalids > 2 && negatives > 2,
            "random intake: too few special intervals");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Aligned burst at the engine's pace: 95 channels, K = 4, eight rounds

  localparam int BurstChannels = 95;
  localparam int BurstFirst = 30;
  localparam int BurstRounds = 8;

  longint result_time[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) result_time.push_back(cycle);
  end

  task automatic test_burst();
    sums_t sums[BurstChannels][2];
    int first_result;
    int first_losses;
    int first_time;
    longint span;
    first_result = results.size();
    first_losses = losses.size();
    first_time   = result_time.size();
    for (int round = 0; round < BurstRounds; round++) begin
      for (int index = 0; index < BurstChannels; index++) begin
        dump_t d;
        int interval;
        interval = round / 4;
        if (round % 4 == 0) sums[index][interval] = '{default: '0};
        d = make_dump(BurstFirst + index, 1, 100 + round, 2, 4, 0, 1'b1);
        for (int tap = 2; tap <= 6; tap++) begin
          d.corr[tap].i = acc_t'($urandom_range(0, 1 << 22) - (1 << 21));
          d.corr[tap].q = acc_t'($urandom_range(0, 1 << 22) - (1 << 21));
          sums[index][interval].i[tap] += longint'(d.corr[tap].i);
          sums[index][interval].q[tap] += longint'(d.corr[tap].q);
        end
        @(negedge clk);
        dump_valid = 1'b1;
        dump = d;
        @(negedge clk);
        dump_valid = 1'b0;
        repeat (VisitCycles - 2) @(negedge clk);
      end
    end
    wait_results(first_result + 2 * BurstChannels);
    idle(200);
    check(losses.size() == first_losses, "burst: lost interval at the engine's pace");
    check(results.size() == first_result + 2 * BurstChannels, "burst: result count");
    for (
        int index = 0; index < 2 * BurstChannels && first_result + index < results.size(); index++
    ) begin
      disc_out_t r;
      int channel;
      r = results[first_result+index];
      channel = index % BurstChannels;
      check(
          r.chan == chan_t'(BurstFirst + channel) && r.epoch == 32'(100 + 4 * (index /
                                                                                 BurstChannels)),
          $sformatf("burst: result %0d is channel %0d epoch %0d", index, r.chan, r.epoch));
      check(
          longint'(r.prompt_i) == sums[channel][index/BurstChannels].i[4] &&
                longint'(r.prompt_q) == sums[channel][index/BurstChannels].q[4],
          $sformatf("burst: prompt sums of result %0d", index));
    end
    if (result_time.size() >= first_time + BurstChannels) begin
      span = result_time[first_time+BurstChannels-1] - result_time[first_time];
      $display("burst: %0d intervals updated in %0d cycles, %0d per interval", BurstChannels, span,
               span / (BurstChannels - 1));
      check(span / (BurstChannels - 1) < 1000, "burst: update slower than 1,000 cycles");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Core reset in mid-traffic, then a dump and a divide in the first cycle
  // after it

  task automatic test_reset();
    int first_result;
    dump_t d;
    logic [DivQuotW-1:0] got;
    int waited;
    for (int index = 0; index < 6; index++) begin
      d = make_dump(40 + index, 1, 0, 2, 1, 0, 1'b1);
      d.corr[4].i = 24'sd1000;
      @(negedge clk);
      dump_valid = 1'b1;
      dump = d;
      @(negedge clk);
      dump_valid = 1'b0;
      repeat (20) @(negedge clk);
    end
    @(negedge clk);
    div_req_valid = 1'b1;
    div_req.num   = 48'd1000;
    div_req.den   = 32'd3;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    div_req_valid = 1'b0;
    d = make_dump(50, 1, 0, 2, 1, 0, 1'b1);
    dump_valid = 1'b1;
    dump = d;
    repeat (3) begin
      @(posedge clk);
      check(!out_valid && !div_req_ready && !div_rsp_valid && !lost_valid,
            "reset: outputs quiet in reset");
    end
    @(negedge clk);
    dump_valid = 1'b0;
    results.delete();
    quotients.delete();
    rst_n = 1'b1;

    // First cycle after reset
    d = make_dump(51, 2, 7, 2, 1, 0, 1'b1);
    d.corr[4].i = 24'sd4321;
    d.corr[4].q = -24'sd1234;
    dump_valid = 1'b1;
    dump = d;
    div_req_valid = 1'b1;
    div_req.num = 48'd1000000;
    div_req.den = 32'd7;
    @(negedge clk);
    dump_valid = 1'b0;
    while (!div_req_ready) @(negedge clk);
    @(negedge clk);
    div_req_valid = 1'b0;
    waited = 0;
    while ((quotients.size() == 0 || results.size() == 0) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(quotients.size() == 1, "reset: one divider response after reset");
    if (quotients.size() != 0) begin
      got = quotients.pop_front();
      check(got == 32'd142857, $sformatf("reset: quotient %0d after reset", got));
    end
    idle(200);
    check(results.size() == 1, $sformatf(
          "reset: %0d results after reset, expected 1", results.size()));
    if (results.size() != 0) begin
      first_result = 0;
      check(
          results[first_result].chan == 51 && results[first_result].prompt_i == 4321 &&
                results[first_result].prompt_q == -1234 && results[first_result].first,
          "reset: the dump in the first cycle after reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Code discriminator sweep against the method in real arithmetic

  int  sweep_points = 0;
  real worst_error = 0.0;

  task automatic test_code_sweep(int kind, int n);
    real amplitude;
    real phase;
    real step;
    int  point;
    step  = 1.0 / 32.0;
    point = 0;
    for (int index = 0; index < (n + 1) * 16; index++) begin
      real p;
      dump_t d;
      real u[9];
      int model_case;
      real model_tau;
      real got;
      real error;
      int first_result;
      p = -(n + 1) / 4.0 + 0.0037 + index * step;
      first_result = results.size();
      amplitude = 2.0 ** 20 + $urandom_range(0, 1 << 18);
      phase = $urandom_range(0, 65535) / 65536.0;
      d = make_dump(20 + n, 1, point, n, 1, 0, 1'b1);
      d.trk.loop.eps = 6'd2;
      u = '{default: 0.0};
      for (int tap = 4 - n; tap <= 4 + n; tap++) begin
        real value;
        value = amplitude * shape((tap - 4) / 4.0 - p, kind);
        d.corr[tap].i = acc_t'($rtoi(value * $cos(2.0 * Pi * phase)));
        d.corr[tap].q = acc_t'($rtoi(value * $sin(2.0 * Pi * phase)));
        u[tap] = $sqrt(real'(d.corr[tap].i) ** 2 + real'(d.corr[tap].q) ** 2);
      end

      // Loud taps outside the window on every other point
      // Only taps 4 - N .. 4 + N may be used, so these must change nothing.
      if (index % 2 == 1) begin
        for (int tap = 0; tap < NumTaps; tap++) begin
          if (tap < 4 - n || tap > 4 + n) begin
            d.corr[tap].i = acc_t'($rtoi(1.5 * amplitude * $cos(2.0 * Pi * (phase + 0.25))));
            d.corr[tap].q = acc_t'($rtoi(1.5 * amplitude * $sin(2.0 * Pi * (phase + 0.25))));
          end
        end
      end
      model_code(u, n, 2, model_case, model_tau);
      send(d, 20);
      wait_results(first_result + 1);
      if (results.size() > first_result) begin
        disc_out_t r;
        r = results[first_result];
        got = real'(r.code_err) / 4096.0;
        error = got - model_tau;
        if (error < 0) error = -error;
        if (p > -n / 4.0 && p < n / 4.0 && error > worst_error) worst_error = error;
        check(r.code_case == 4'(model_case), $sformatf(
              "shape %0d N %0d p %f: case %0d, expected %0d", kind, n, p, r.code_case, model_case));
        check(error <= 0.002, $sformatf(
              "shape %0d N %0d p %f: code %f, expected %f", kind, n, p, got, model_tau));
        check(r.code_err != 0 && (got > 0) == (p > 0), $sformatf(
              "shape %0d N %0d p %f: code %f has the wrong sign", kind, n, p, got));
      end
      point++;
      sweep_points++;
    end
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    repeat (5) @(negedge clk);
    check(!div_req_ready && !out_valid, "ready and valid low in reset");
    rst_n = 1'b1;
    @(negedge clk);

    test_cordic();

    fork
      divider_traffic(150);
      begin
        test_intervals();
        test_data_channel();
        test_restarts();
        test_slot_overrun();
        test_lost_intervals();
        test_reenable_pending();
        test_waiting_limit();
        test_signed_epochs();
      end
    join
    $display("divider: %0d requests checked", div_checked);

    test_random_intake(1500);
    test_burst();
    test_reset();

    random_ready = 1'b1;
    fork
      begin
        for (int kind = 0; kind < 2; kind++) begin
          for (int n = 2; n <= 4; n++) test_code_sweep(kind, n);
        end
        div_stop = 1'b1;
      end
      divider_traffic(100000);
    join
    $display("code sweep: %0d points, worst error %f chip inside +-N/4", sweep_points, worst_error);
    $display("divider: %0d requests checked", div_checked);

    idle(100);
    check(quotients.size() == 0, "spare divider responses");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(longint'(HalfPeriod) * 2 * 4000000);
    $fatal(1, "watchdog");
  end

endmodule
