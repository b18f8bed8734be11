// Double-precision model of the loop engine, written from doc/loop.rst
package tb_loop_pkg;

  import sx_pkg::*;

  localparam real SampleRate = 40.92e6;
  localparam real ChipRate = 1.023e6;
  localparam real WordPerHz = 2.0 ** 48 / SampleRate;
  localparam real CodeLsbPerChipRate = 2.0 ** 32 / SampleRate;

  // C/N0 error budget. The estimate adds two table logarithms (the quotient's
  // and K D's), each within 0.012 octave, so together they may be off by
  // 2 * 0.012 * 10 log10(2) = 0.0723 dB, and the result is cut to 2^-8 dB-Hz.
  localparam real Cn0TableDb = 2.0 * 0.012 * 3.0103;
  localparam real Cn0LsbDb = 1.0 / 256.0;

  // What one interval should produce
  class expect_t;
    bit          valid;
    bit          closed;
    real         freq_hz;
    real         code_rate;
    bit          locked;
    bit          lock_sure;
    int unsigned out_of_lock;
    bit          loss_event;
    bit          record;
    bit          lost;
    bit          cn0_valid;
    real         cn0_db;
    real         cn0_tol;
    bit          cn0_fresh;
    disc_out_t   in;
  endclass

  class chan_model;
    bit          known;
    gen_t        gen;
    real         vel;
    real         acc;
    real         lock_i;
    real         lock_q;
    bit          locked;
    int unsigned out_of_lock;
    real         s1;
    real         s2;
    int unsigned count;
    real         cn0_db;
    real         cn0_tol;
    bit          cn0_valid;
    int unsigned rec_count;
    bit          lost;
  endclass

  class loop_model;
    chan_model chans[NumChannels];

    function new();
      for (int c = 0; c < NumChannels; c++) begin
        chans[c] = new();
      end
    endfunction

    static function real coherent_time(disc_out_t in);
      return real'(in.trk.coh_k) * real'(in.trk.dump_len_m1 + 1) / ChipRate;
    endfunction

    // Allowed C/N0 error of one period, from the table budget and the
    // quantization of the quotient. The quotient carries 16 fraction bits and
    // its denominator is cut to 16 significant bits, a relative error of
    // 2^-16 / ratio + 2^-15. A ratio below T reads as 0 dB-Hz either way, so
    // we count its step from T. When S2 passes 46 bits, S1 and S2 lose their
    // low bits to the shift, which moves S1^2 by up to 2 S1 + 1 and M S2 by up
    // to M in shifted units, against the denominator M S2 - S1^2.
    static function real cn0_tolerance(real s1, real s2, real len, real ratio, real t);
      real relative;
      int  shift;
      relative = 2.0 ** -15 + 2.0 ** -16 / (ratio > t ? ratio : t);
      shift = 0;
      while (s2 / 4.0 ** shift >= 2.0 ** 46) shift++;
      if (shift > 0) begin
        real s1_cut;
        real s2_cut;
        real den_cut;
        s1_cut  = $floor(s1 / 2.0 ** shift);
        s2_cut  = $floor(s2 / 4.0 ** shift);
        den_cut = len * s2_cut - s1_cut * s1_cut;
        if (den_cut < 1.0 || s1_cut < 1.0) return Cn0TableDb + Cn0LsbDb;
        relative += (len + 2.0 * s1_cut + 1.0) / den_cut + (2.0 * s1_cut + 1.0) / (s1_cut * s1_cut);
      end
      return Cn0TableDb + Cn0LsbDb + 10.0 * $log10(1.0 + relative);
    endfunction

    static function real word_to_hz(logic signed [CarrFreqW-1:0] word);
      return real'(word) / WordPerHz;
    endfunction

    // Kaplan's digital loop filters, rectangular integration
    static function void coefficients(disc_out_t in, output real out_p, output real vel_p,
                                      output real acc_p, output real vel_f, output real acc_f);
      real t;
      real w;
      real wf;
      t = coherent_time(in);
      if (in.trk.loop.third) begin
        w = real'(in.trk.loop_bw.pll_bw) / 8.0 / 0.7845;
        wf = real'(in.trk.loop_bw.fll_bw) / 8.0 / 0.53;
        out_p = 2.4 * w;
        vel_p = 1.1 * t * w * w;
        acc_p = t * t * w * w * w;
        vel_f = 1.414 * wf;
        acc_f = t * wf * wf;
      end else begin
        w = real'(in.trk.loop_bw.pll_bw) / 8.0 / 0.53;
        wf = 4.0 * real'(in.trk.loop_bw.fll_bw) / 8.0;
        out_p = 1.414 * w;
        vel_p = t * w * w;
        acc_p = 0.0;
        vel_f = wf;
        acc_f = 0.0;
      end
    endfunction

    function expect_t step(disc_out_t in);
      expect_t e;
      chan_model m;
      bit seed;
      real phase;
      real dphase;
      real out_p, vel_p, acc_p, vel_f, acc_f;
      real f;
      real ai, aq;
      real rate;

      e = new();
      e.in = in;
      m = chans[in.chan];
      seed = in.first || !m.known || m.gen != in.gen;

      if (seed) begin
        m.known = 1'b1;
        m.gen = in.gen;
        m.acc = 0.0;
        m.lock_i = 0.0;
        m.lock_q = 0.0;
        m.locked = 1'b0;
        m.out_of_lock = 0;
        m.s1 = 0.0;
        m.s2 = 0.0;
        m.count = 0;
        m.cn0_db = 0.0;
        m.cn0_tol = 0.0;
        m.cn0_valid = 1'b0;
        m.rec_count = 0;
        m.lost = 1'b0;
      end
      if (seed || !in.trk.loop.closed) begin
        m.vel = word_to_hz(in.carr_freq);
        m.acc = 0.0;
      end

      e.valid = !in.invalid;
      e.closed = in.trk.loop.closed && !in.invalid;
      e.freq_hz = word_to_hz(in.carr_freq);
      e.code_rate = real'(in.code_rate);

      if (!in.invalid) begin
        // Filters
        coefficients(in, out_p, vel_p, acc_p, vel_f, acc_f);
        phase  = real'(in.phase_err) / 65536.0;
        dphase = (in.trk.loop.fll && in.freq_valid) ? real'(in.freq_err) / 65536.0 : 0.0;
        if (in.trk.loop.third) begin
          m.acc = m.acc + acc_p * phase + acc_f * dphase;
        end else begin
          m.acc = 0.0;
        end
        m.vel = m.vel + m.acc + vel_p * phase + vel_f * dphase;
        f = m.vel + out_p * phase;
        e.freq_hz = f;
        rate = 2.0 ** 32 / 40.0 + f / 1540.0 * CodeLsbPerChipRate +
            4.0 * real'(in.trk.loop_bw.dll_bw) / 64.0 * real'(in.code_err) / 4096.0 *
            CodeLsbPerChipRate;
        if (rate < 0.0) rate = 0.0;
        if (rate > 2.0 ** 27 - 1.0) rate = 2.0 ** 27 - 1.0;
        e.code_rate = rate;

        // Lock detector
        ai = real'(in.prompt_i < 0 ? -in.prompt_i : in.prompt_i);
        aq = real'(in.prompt_q < 0 ? -in.prompt_q : in.prompt_q);
        if (seed) begin
          m.lock_i = ai;
          m.lock_q = aq;
        end else begin
          m.lock_i = m.lock_i + (ai - m.lock_i) / 16.0;
          m.lock_q = m.lock_q + (aq - m.lock_q) / 16.0;
        end
        m.locked = m.lock_i > 1.5 * m.lock_q;
        e.lock_sure = (m.lock_i > 1.52 * m.lock_q + 4.0) || (m.lock_i < 1.48 * m.lock_q - 4.0);
        if (m.locked) begin
          m.out_of_lock = 0;
        end else begin
          m.out_of_lock++;
        end
        e.loss_event = !m.locked && in.trk.loop.lol_limit != 0 &&
            m.out_of_lock == 32'(in.trk.loop.lol_limit);

        // C/N0 by signal and noise variance
        m.s1 += ai;
        m.s2 += ai * ai + aq * aq;
        if (m.count == 32'(in.trk.loop.cn0_len_m1)) begin
          real len;
          real ratio;
          len = real'(in.trk.loop.cn0_len_m1 + 1);
          ratio = m.s1 * m.s1 / (len * m.s2 - m.s1 * m.s1);
          m.cn0_db = 10.0 * $log10(ratio / coherent_time(in));
          m.cn0_tol = cn0_tolerance(m.s1, m.s2, len, ratio, coherent_time(in));
          if (m.cn0_db < 0.0) m.cn0_db = 0.0;
          // The quotient saturates at 2^16, so the estimate does too
          if (m.cn0_db > 10.0 * $log10(65535.0 / coherent_time(in))) begin
            m.cn0_db = 10.0 * $log10(65535.0 / coherent_time(in));
          end
          m.cn0_valid = 1'b1;
          e.cn0_fresh = 1'b1;
          m.s1 = 0.0;
          m.s2 = 0.0;
          m.count = 0;
        end else begin
          m.count++;
        end
      end

      e.locked = m.locked;
      e.out_of_lock = m.out_of_lock;
      e.cn0_valid = m.cn0_valid;
      e.cn0_db = m.cn0_db;
      e.cn0_tol = m.cn0_tol;

      // Record pacing; a lost interval waits for the next record
      if (m.rec_count >= in.trk.loop.rec_every_m1) begin
        m.rec_count = 0;
        e.record = in.trk.loop.trk_rec;
      end else begin
        m.rec_count++;
      end
      e.lost = m.lost || in.lost;
      m.lost = e.lost && !e.record;
      return e;
    endfunction
  endclass

endpackage
