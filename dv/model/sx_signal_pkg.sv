// Front-end signal synthesis for the testbenches
package sx_signal_pkg;
  import sx_pkg::*;

  localparam real SampleRate = 40.92e6;
  localparam real ChipRate = 1.023e6;
  localparam real CarrierL1 = 1575.42e6;
  localparam real Pi = 3.14159265358979323846;
  localparam int MaxSats = 12;

  typedef enum int {
    SigNoisy,
    SigClean,
    SigConst,
    SigRandom
  } sig_mode_e;

  // Reproducible generator, independent of the simulator's own streams
  class sx_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      return int'(next() % longint'(n));
    endfunction

    function bit flip();
      return next() >> 63;
    endfunction

    // Uniform in (0, 1)
    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
    endfunction
  endclass

  // One satellite
  class sx_sat;
    bit code[];
    bit sec[];
    bit data_code[];
    bit data[];
    bit boc;
    real code_phase;
    // Chips per second before code Doppler
    real chip_rate;
    real doppler;
    real doppler_rate;
    real carr_phase;
    real cn0;
    real amplitude;
    // MBOC pilot: 1 CBOC(6,1,1/11) with the plus sign, 2 TMBOC(6,1,4/33)
    int mboc;
    // The satellite is gone from this time on, in seconds, when not negative
    real end_time;

    function new();
      boc = 1'b0;
      code_phase = 0.0;
      chip_rate = ChipRate;
      doppler = 0.0;
      doppler_rate = 0.0;
      carr_phase = 0.0;
      cn0 = 45.0;
      amplitude = 4.0;
      mboc = 0;
      end_time = -1.0;
    endfunction

    function void random_codes(sx_rng rng, int len, int sec_len = 0, int data_len = 0,
                               bit with_data_code = 1'b0);
      code = new[len];
      foreach (code[j]) code[j] = rng.flip();
      sec = new[sec_len];
      foreach (sec[j]) sec[j] = rng.flip();
      data = new[data_len];
      foreach (data[j]) data[j] = rng.flip();
      data_code = new[with_data_code ? len : 0];
      foreach (data_code[j]) data_code[j] = rng.flip();
    endfunction

    // Chip of a per-period sequence, repeating
    protected function bit pick(bit chips[], longint period);
      longint size;
      longint wrapped;
      int index;
      size = longint'(chips.size());
      wrapped = period % size;
      if (wrapped < 0) wrapped = wrapped + size;
      index = int'(wrapped);
      return chips[index];
    endfunction

    // Baseband value before noise, in amplitude units
    function void value(real t, output real re, output real im);
      real excess;
      real chips;
      real cycles;
      longint whole;
      longint period;
      int len;
      real sign;
      real frac_chip;
      real level;
      len = code.size();
      excess = doppler * t + 0.5 * doppler_rate * t * t;
      chips = code_phase + chip_rate * (t + excess / CarrierL1);
      cycles = carr_phase + excess;
      whole = longint'($floor(chips));
      frac_chip = chips - real'(whole);
      period = (whole >= 0) ? whole / len : (whole - len + 1) / len;
      whole = whole - period * len;
      sign = code[whole] ? -1.0 : 1.0;
      if (sec.size() > 0 && pick(sec, period)) sign = -sign;
      if (data_code.size() > 0) begin
        real data_sign;
        data_sign = data_code[whole] ? -1.0 : 1.0;
        if (data.size() > 0 && pick(data, period)) data_sign = -data_sign;
        level = (sign + data_sign) / $sqrt(2.0);
      end else begin
        if (data.size() > 0 && pick(data, period)) sign = -sign;
        level = sign;
      end
      if (boc && mboc == 1) begin
        real boc6 = (int'($floor(frac_chip * 12.0)) % 2 == 1) ? -1.0 : 1.0;
        real boc1 = (frac_chip >= 0.5) ? -1.0 : 1.0;
        level = level * ($sqrt(10.0 / 11.0) * boc1 + $sqrt(1.0 / 11.0) * boc6);
      end else if (boc && mboc == 2 && (whole % 33) inside {0, 4, 6, 29}) begin
        if (int'($floor(frac_chip * 12.0)) % 2 == 1) level = -level;
      end else if (boc && frac_chip >= 0.5) level = -level;
      if (end_time >= 0.0 && t >= end_time) level = 0.0;
      re = level * $cos(2.0 * Pi * cycles);
      im = level * $sin(2.0 * Pi * cycles);
    endfunction
  endclass

  // Sum of satellites, noise, band limit and 4-bit quantization
  class sx_signal;
    sig_mode_e mode;
    longint unsigned seed;
    real scale;
    real noise_sigma;
    bit band_limit;
    real cutoff;
    int const_i;
    int const_q;
    sx_sat sats[$];

    protected sx_rng rng;
    protected real fir[];
    protected real hist_re[$];
    protected real hist_im[$];
    protected raw_sample_t cache[longint];
    protected longint next_index;
    protected bit started;

    function new(sig_mode_e sig_mode = SigNoisy, longint unsigned sig_seed = 1);
      mode = sig_mode;
      seed = sig_seed;
      noise_sigma = 1.0;
      band_limit = (sig_mode == SigNoisy);
      cutoff = 7.5e6;
      scale = 0.0;
      const_i = 1;
      const_q = 0;
      started = 1'b0;
      next_index = 0;
    endfunction

    function void add_sat(sx_sat s);
      if (sats.size() >= MaxSats) $fatal(1, "signal: more than %0d satellites", MaxSats);
      sats.push_back(s);
    endfunction

    // Windowed-sinc low-pass, 31 taps, Hamming window, unit gain at DC
    protected function void make_fir();
      int  taps;
      real sum;
      real x;
      taps = 31;
      fir  = new[taps];
      sum  = 0.0;
      for (int k = 0; k < taps; k++) begin
        x = real'(k - taps / 2);
        if (k == taps / 2) fir[k] = 2.0 * cutoff / SampleRate;
        else fir[k] = $sin(2.0 * Pi * cutoff / SampleRate * x) / (Pi * x);
        fir[k] = fir[k] * (0.54 - 0.46 * $cos(2.0 * Pi * real'(k) / real'(taps - 1)));
        sum += fir[k];
      end
      foreach (fir[k]) fir[k] = fir[k] / sum;
    endfunction

    protected function void start();
      real gain;
      started = 1'b1;
      rng = new(seed);
      if (band_limit) make_fir();
      else begin
        fir = new[1];
        fir[0] = 1.0;
      end
      // Noise after the filter at about 2.5 LSB unless set
      if (scale == 0.0) begin
        gain = 0.0;
        foreach (fir[k]) gain += fir[k] * fir[k];
        scale = (mode == SigNoisy) ? 2.5 / (noise_sigma * $sqrt(gain)) : 1.0;
      end
      for (int k = 0; k < fir.size(); k++) begin
        hist_re.push_back(0.0);
        hist_im.push_back(0.0);
      end
    endfunction

    // Amplitude per component for a C/N0 in dB-Hz against the unfiltered noise
    protected function real amplitude(sx_sat s);
      if (mode == SigClean) return s.amplitude;
      return $sqrt($pow(10.0, s.cn0 / 10.0) * 2.0 * noise_sigma * noise_sigma / SampleRate);
    endfunction

    protected function int quantize(real x);
      int q;
      q = int'($floor(x * scale + 0.5));
      if (q > 7) q = 7;
      if (q < -8) q = -8;
      return q;
    endfunction

    protected function raw_sample_t make_next();
      real re;
      real im;
      real sat_re;
      real sat_im;
      real t;
      real out_re;
      real out_im;
      raw_sample_t s;
      t  = real'(next_index) / SampleRate;
      re = 0.0;
      im = 0.0;
      foreach (sats[k]) begin
        sats[k].value(t, sat_re, sat_im);
        re += amplitude(sats[k]) * sat_re;
        im += amplitude(sats[k]) * sat_im;
      end
      if (mode == SigNoisy) begin
        re += noise_sigma * rng.gauss();
        im += noise_sigma * rng.gauss();
      end
      void'(hist_re.pop_front());
      void'(hist_im.pop_front());
      hist_re.push_back(re);
      hist_im.push_back(im);
      out_re = 0.0;
      out_im = 0.0;
      foreach (fir[k]) begin
        out_re += fir[k] * hist_re[fir.size()-1-k];
        out_im += fir[k] * hist_im[fir.size()-1-k];
      end
      // The filter delay is left in; the satellites' phases are at the filter input
      s.i = RawSampleW'(quantize(out_re));
      s.q = RawSampleW'(quantize(out_im));
      return s;
    endfunction

    protected function raw_sample_t pattern(longint idx);
      raw_sample_t s;
      sx_rng hash;
      if (mode == SigConst) begin
        s.i = RawSampleW'(const_i);
        s.q = RawSampleW'(const_q);
      end else begin
        hash = new(seed * 64'h2545_F491_4F6C_DD1D + longint'(idx));
        void'(hash.next());
        s = 8'(hash.next() >> 40);
      end
      return s;
    endfunction

    // Start the sequence at a later index instead of zero
    function void begin_at(longint idx);
      if (!started) start();
      if (next_index < idx) next_index = idx;
    endfunction

    // Raw sample at an absolute index; made in sequence and cached
    function raw_sample_t sample (longint idx);
      if (mode == SigConst || mode == SigRandom) return pattern(idx);
      if (!started) start();
      if (cache.exists(idx)) return cache[idx];
      if (idx < next_index) $fatal(1, "signal: sample %0d was already released", idx);
      while (next_index <= idx) begin
        cache[next_index] = make_next();
        next_index++;
      end
      return cache[idx];
    endfunction

    // Drop cached samples below idx to bound memory in long runs
    function void release_before(longint idx);
      longint k;
      while (cache.first(k) && k < idx) cache.delete(k);
    endfunction
  endclass

endpackage
