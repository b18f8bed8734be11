// Signal generator and integer model of the search datapath for the unit bench
package tb_search_core_pkg;

  localparam int SnapSamples = 81840;
  localparam int RawSamples = 4 * SnapSamples;
  localparam int MsSamples = 10230;
  localparam longint StepScale = 27514660;
  localparam real RawRate = 40.92e6;
  localparam real Pi = 3.14159265358979323846;

  // Carrier table of the datapath, 7 cos and 7 sin of 2 pi (k + 0.5) / 32
  function automatic int table_cos(int k);
    int values[32] = '{
        7,
        7,
        6,
        5,
        4,
        3,
        2,
        1,
        -1,
        -2,
        -3,
        -4,
        -5,
        -6,
        -7,
        -7,
        -7,
        -7,
        -6,
        -5,
        -4,
        -3,
        -2,
        -1,
        1,
        2,
        3,
        4,
        5,
        6,
        7,
        7
    };
    return values[k];
  endfunction

  function automatic int table_sin(int k);
    return table_cos((k + 24) % 32);
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic int quantize4(real value);
    int rounded;
    rounded = int'(value);
    if (rounded > 7) return 7;
    if (rounded < -8) return -8;
    return rounded;
  endfunction

  // One satellite in noise, as the ingest tap would present it
  class sky;
    bit code[];
    int unsigned rate;
    bit boc;
    real code_start;
    real doppler;
    real carrier_phase;
    real amplitude;
    real noise;
    int decimated_i[];
    int decimated_q[];

    // Raw sample k carries the chip at (k - code_start) * rate / 2^32
    function void generate_samples();
      real chip_position;
      real phase;
      real value_i;
      real value_q;
      int  chip;
      int  sign;
      decimated_i = new[SnapSamples];
      decimated_q = new[SnapSamples];
      for (int n = 0; n < SnapSamples; n++) begin
        decimated_i[n] = 0;
        decimated_q[n] = 0;
        for (int k = 4 * n; k < 4 * n + 4; k++) begin
          chip_position = (real'(k) - code_start) * real'(rate) / 4294967296.0;
          chip = int'($floor(chip_position)) % code.size();
          if (chip < 0) chip += code.size();
          sign = code[chip] ? -1 : 1;
          if (boc && (chip_position - $floor(chip_position)) >= 0.5) sign = -sign;
          phase   = 2.0 * Pi * doppler * real'(k) / RawRate + carrier_phase;
          value_i = amplitude * sign * $cos(phase) + noise * gaussian();
          value_q = amplitude * sign * $sin(phase) + noise * gaussian();
          decimated_i[n] += quantize4(value_i);
          decimated_q[n] += quantize4(value_q);
        end
      end
    endfunction
  endclass

  typedef struct {
    int unsigned code_base;
    int code_len;
    bit boc;
    int unsigned code_rate;
    int start_phase;
    int phases_m1;
    int step;
    int bins_m1;
    int center_hz;
    int spacing_hz;
    int noncoh_m1;
    int threshold;
    bit fine;
  } job_cfg_t;

  typedef struct {
    bit detected;
    longint unsigned peak;
    longint unsigned grid_sum;
    int peak_phase;
    int peak_bin;
    int code_phase;
    int doppler;
    int sub_i[64];
    int sub_q[64];
  } result_t;

  // Integer model of the datapath, written from the unit's description
  class search_model;
    bit code[];
    int sample_i[SnapSamples];
    int sample_q[SnapSamples];
    job_cfg_t job;

    // Requantization of a decimated sample: (x + 2) >>> 2
    function void store(int index, int decimated_i, int decimated_q);
      sample_i[index] = (decimated_i + 2) >>> 2;
      sample_q[index] = (decimated_q + 2) >>> 2;
    endfunction

    // Replica bit of sample n for a phase in 2^-8 samples, taken at the
    // centre of the sample (3/8 of it after its start)
    function bit replica(int n, longint point);
      longint numerator;
      longint position;
      longint chip;
      longint rate4;
      rate4 = 4 * longint'(job.code_rate);
      numerator = (256 * longint'(n) + 96 - point) * rate4;
      if (numerator >= 0) position = (numerator + 255) / 256;
      else position = -((-numerator) / 256);
      chip = (position >>> 32) % job.code_len;
      if (chip < 0) chip += job.code_len;
      return code[chip] ^ (job.boc && position[31]);
    endfunction

    function int unsigned nco_step(longint frequency);
      longint magnitude;
      longint step;
      magnitude = frequency < 0 ? -frequency : frequency;
      step = (magnitude * StepScale) >> 24;
      return frequency < 0 ? int'(-step) : int'(step);
    endfunction

    // Coherent sums over samples first .. first + count - 1
    function void coherent(longint point, longint frequency, int first, int count, output int sum_i,
                           output int sum_q);
      int unsigned step;
      int unsigned phase;
      int k;
      int wiped_i;
      int wiped_q;
      step  = nco_step(frequency);
      sum_i = 0;
      sum_q = 0;
      for (int n = first; n < first + count; n++) begin
        phase = step * n;
        k = phase >> 27;
        wiped_i = sample_i[n] * table_cos(k) + sample_q[n] * table_sin(k);
        wiped_q = sample_q[n] * table_cos(k) - sample_i[n] * table_sin(k);
        if (replica(n, point)) begin
          sum_i -= wiped_i;
          sum_q -= wiped_q;
        end else begin
          sum_i += wiped_i;
          sum_q += wiped_q;
        end
      end
    endfunction

    function int scale(int value);
      int shifted;
      shifted = value >>> 5;
      if (shifted > 32767) return 32767;
      if (shifted < -32767) return -32767;
      return shifted;
    endfunction

    function longint unsigned cell_power(longint point, longint frequency);
      int sum_i;
      int sum_q;
      longint unsigned total;
      total = 0;
      for (int ms = 0; ms <= job.noncoh_m1; ms++) begin
        coherent(point, frequency, ms * MsSamples, MsSamples, sum_i, sum_q);
        total += longint'(scale(sum_i) * scale(sum_i)) + longint'(scale(sum_q) * scale(sum_q));
        if (total > 64'hffff_ffff) total = 64'hffff_ffff;
      end
      return total;
    endfunction

    function longint phase_point(int index);
      return 256 * (longint'(job.start_phase) + longint'(index) * job.step);
    endfunction

    function longint bin_frequency(int bin);
      return 256 * (longint'(job.center_hz) + longint'(bin - job.bins_m1 / 2) * job.spacing_hz);
    endfunction

    // Vertex offset along one axis in 2^-8 units, as the integer procedure
    function longint vertex(longint unsigned early, longint unsigned middle, longint unsigned late,
                            int spacing);
      longint difference;
      longint curvature;
      longint magnitude;
      longint offset;
      difference = longint'(late) - longint'(early);
      curvature  = 2 * longint'(middle) - longint'(early) - longint'(late);
      magnitude  = difference < 0 ? -difference : difference;
      if (magnitude == 0) return 0;
      if (curvature <= 0) begin
        offset = 256 * spacing;
      end else begin
        while (curvature >= 64'h100_0000) begin
          curvature >>= 1;
          magnitude >>= 1;
        end
        if (magnitude >= 2 * curvature) offset = 256 * spacing;
        else offset = (magnitude * spacing * 128) / curvature;
      end
      return difference < 0 ? -offset : offset;
    endfunction

    function longint clamp(longint value, longint low, longint high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    function result_t run();
      result_t result;
      longint unsigned value;
      longint unsigned cells;
      longint unsigned code_values[3];
      longint unsigned bin_values[3];
      longint centre_code;
      longint centre_doppler;
      longint point;
      int sum_i;
      int sum_q;
      int first;
      int last;
      result = '{default: 0};

      // Grid
      for (int bin = 0; bin <= job.bins_m1; bin++) begin
        for (int index = 0; index <= job.phases_m1; index++) begin
          value = cell_power(phase_point(index), bin_frequency(bin));
          result.grid_sum += value;
          if (value > result.peak) begin
            result.peak = value;
            result.peak_phase = index;
            result.peak_bin = bin;
          end
        end
      end

      // Threshold
      cells = longint'(job.phases_m1 + 1) * longint'(job.bins_m1 + 1);
      result.detected = result.peak != 0 &&
          result.peak * 16 * cells >= longint'(job.threshold) * result.grid_sum;
      centre_code = phase_point(result.peak_phase);
      centre_doppler = bin_frequency(result.peak_bin);
      result.code_phase = int'(centre_code);
      result.doppler = int'(centre_doppler);
      if (!result.detected) return result;

      // Refinement
      for (int side = -1; side <= 1; side++) begin
        code_values[side+1] =
            cell_power(phase_point(result.peak_phase + side), bin_frequency(result.peak_bin));
        bin_values[side+1] =
            cell_power(phase_point(result.peak_phase), bin_frequency(result.peak_bin + side));
      end
      result.code_phase = int'(clamp(
          centre_code + vertex(
              code_values[0], code_values[1], code_values[2], job.step
          ),
          phase_point(
              0
          ),
          phase_point(
              job.phases_m1)
      ));
      result.doppler = int'(clamp(
          centre_doppler + vertex(
              bin_values[0], bin_values[1], bin_values[2], job.spacing_hz
          ),
          bin_frequency(
              0
          ),
          bin_frequency(
              job.bins_m1)
      ));
      if (!job.fine) return result;

      // Sub-blocks
      point = result.code_phase;
      for (int k = 0; k < 64; k++) begin
        first = (k * 5115) / 4;
        last  = ((k + 1) * 5115) / 4;
        coherent(point, result.doppler, first, last - first, sum_i, sum_q);
        result.sub_i[k] = sum_i;
        result.sub_q[k] = sum_q;
      end
      return result;
    endfunction
  endclass

endpackage
