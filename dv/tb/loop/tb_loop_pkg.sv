// Double-precision model of the loop engine, written from doc/loop.rst
package tb_loop_pkg;

  import sx_pkg::*;

  localparam real SampleRate = 40.92e6;
  localparam real ChipRate = 1.023e6;
  localparam real WordPerHz = 2.0 ** 48 / SampleRate;
  localparam real CodeLsbPerChipRate = 2.0 ** 32 / SampleRate;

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
