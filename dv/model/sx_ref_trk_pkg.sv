// Tracking reference: correlation shapes, discriminators and loop filters in double precision
package sx_ref_trk_pkg;
  import sx_pkg::*;

  localparam real TrkPi = 3.14159265358979323846;

  // The fitted vertex stops one output LSB inside its interval
  localparam real VertexClamp = 0.125 - 1.0 / 4096.0;

  typedef enum int {
    ShapeBpsk,
    ShapeBoc,
    ShapeCboc,
    ShapeTmboc
  } sx_trk_shape_e;

  // Normalized correlation shapes of the correlator-array paper, section 2.1
  class sx_ref_shape;

    // Closed form of the BOC(p,1) autocorrelation (equation 2), tau in chips
    static function real boc_auto(int p, real tau);
      real a = tau < 0.0 ? -tau : tau;
      int  k;
      real value;
      if (a >= 1.0) return 0.0;
      k = int'($ceil(2.0 * real'(p) * a));
      value = (real'(-k * k + 2 * k * p + k - p) / real'(p)) - real'(4 * p - 2 * k + 1) * a;
      return (k % 2 == 1) ? value : -value;
    endfunction

    // Chip pulse of a sine-phased BOC(p,1) subcarrier, or BPSK for p = 0
    static function real pulse(int p, real t);
      int half;
      if (t < 0.0 || t >= 1.0) return 0.0;
      if (p == 0) return 1.0;
      half = int'($floor(t * 2.0 * real'(p)));
      return (half % 2 == 0) ? 1.0 : -1.0;
    endfunction

    // Exact correlation of two chip pulses over random codes: the integral
    // of pulse(a, t) * pulse(b, t + tau), summed segment by segment
    static function real pulse_corr(int a, int b, real tau);
      int  segs_a = (a == 0) ? 1 : 2 * a;
      int  segs_b = (b == 0) ? 1 : 2 * b;
      real sum = 0.0;
      for (int i = 0; i < segs_a; i++) begin
        real a0 = real'(i) / real'(segs_a);
        real a1 = real'(i + 1) / real'(segs_a);
        real sa = (i % 2 == 0) ? 1.0 : -1.0;
        for (int j = 0; j < segs_b; j++) begin
          real b0 = real'(j) / real'(segs_b) - tau;
          real b1 = real'(j + 1) / real'(segs_b) - tau;
          real sb = (j % 2 == 0) ? 1.0 : -1.0;
          real lo = a0 > b0 ? a0 : b0;
          real hi = a1 < b1 ? a1 : b1;
          if (hi > lo) sum += sa * sb * (hi - lo);
        end
      end
      return sum;
    endfunction

    // Equations 2 to 4; CBOC takes the plus sign of the cross term
    static function real value(sx_trk_shape_e shape, real tau);
      case (shape)
        ShapeBpsk: return (tau < 1.0 && tau > -1.0) ? 1.0 - (tau < 0.0 ? -tau : tau) : 0.0;
        ShapeBoc: return boc_auto(1, tau);
        ShapeCboc:
        return 10.0 / 11.0 * boc_auto(
            1, tau
        ) + 1.0 / 11.0 * boc_auto(
            6, tau
        ) + 2.0 * $sqrt(
            10.0
        ) / 11.0 * pulse_corr(
            1, 6, tau
        );
        default: return 29.0 / 33.0 * boc_auto(1, tau) + 4.0 / 33.0 * boc_auto(6, tau);
      endcase
    endfunction

    // Correlation of the shape's signal with a BOC(1,1) replica (BPSK with a
    // BPSK one), the shape that a tracking channel sees
    static function real replica(sx_trk_shape_e shape, real tau);
      case (shape)
        ShapeBpsk: return pulse_corr(0, 0, tau);
        ShapeBoc: return pulse_corr(1, 1, tau);
        ShapeCboc:
        return $sqrt(
            10.0 / 11.0
        ) * pulse_corr(
            1, 1, tau
        ) + $sqrt(
            1.0 / 11.0
        ) * pulse_corr(
            6, 1, tau
        );
        default: return 29.0 / 33.0 * pulse_corr(1, 1, tau) + 4.0 / 33.0 * pulse_corr(6, 1, tau);
      endcase
    endfunction

    static function string name(sx_trk_shape_e shape);
      case (shape)
        ShapeBpsk: return "BPSK(1)";
        ShapeBoc:  return "BOC(1,1)";
        ShapeCboc: return "CBOC(6,1,1/11)";
        default:   return "TMBOC(6,1,4/33)";
      endcase
    endfunction
  endclass

  // Outcomes of the code discriminator that the envelope tolerance admits.
  // Index 0 is the outcome of the exact comparisons.
  class sx_ref_code_est;
    real chips[$];
    int  cases[$];
    real peak;

    function void add(real value, int code_case);
      foreach (chips[k]) if (chips[k] == value && cases[k] == code_case) return;
      chips.push_back(value);
      cases.push_back(code_case);
    endfunction

    // Admitted outcome nearest to an observed estimate
    function real nearest(real observed, output int code_case);
      real best = chips[0];
      code_case = cases[0];
      foreach (chips[k]) begin
        if ((chips[k] - observed) ** 2 < (best - observed) ** 2) begin
          best = chips[k];
          code_case = cases[k];
        end
      end
      return best;
    endfunction

    function bit has_case(int code_case);
      foreach (cases[k]) if (cases[k] == code_case) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Result of the bit-exact vectoring CORDIC
  typedef struct {
    longint magnitude;
    int     angle;
  } sx_ref_cordic_t;

  // Fixed-point results of one interval
  typedef struct {
    longint env[NumTaps];
    longint peak_env;
    int     code_case;
    int     code_err;
    int     phase_err;
    int     freq_err;
  } sx_ref_disc_fixed_t;

  // Correlator-array code discriminator and carrier discriminators. Taps are
  // numbered 0 to 8 as in the dump, tap j at (j - 4) / 4 chip, with L = 4 - N
  // and R = 4 + N the edge taps.
  class sx_ref_disc;
    static function real abs(real x);
      return x < 0.0 ? -x : x;
    endfunction

    static function real envelope(real i, real q);
      return $sqrt(i * i + q * q);
    endfunction

    static function real tap_x(int j);
      return real'(j - 4) / 4.0;
    endfunction

    // Decision of the case table on envelopes u, given as reals so that the
    // exact and the fixed-point path share it. A tie within tol goes the way
    // of right_tie, out_tie or max_pick where the caller asks for it.
    static function int decide(real u[NumTaps], int n, int eps, int max_pick, int out_tie,
                               int right_tie, real tol, output int m, output bit right);
      real eps_tol = 128.0 * tol;
      int  lo = 4 - n;
      int  hi = 4 + n;
      real peak = -1.0;
      int  test;
      real diff;
      bit  fails;
      m = lo;
      for (int j = lo; j <= hi; j++) if (u[j] > peak) peak = u[j];
      if (peak <= 0.0) return 0;
      if (max_pick < 0) begin
        for (int j = hi; j >= lo; j--) if (u[j] == peak) m = j;
      end else begin
        m = max_pick;
      end
      right = 1'b0;

      // ε test one chip inside the near edge
      if (m >= hi - 1 || m <= lo + 1) begin
        test  = (m >= hi - 1) ? hi - 4 : lo + 4;
        diff  = 64.0 * u[test] - real'(eps) * peak;
        fails = (out_tie < 0 || abs(diff) > eps_tol) ? diff < 0.0 : out_tie == 1;
        if (fails) return (m >= hi - 1) ? 1 : 10;
      end

      if (m == hi) begin
        right = 1'b0;
        return 2;
      end
      if (m == lo) begin
        right = 1'b1;
        return 9;
      end
      if (m == hi - 1) begin
        diff  = u[hi] - u[hi-2];
        right = (right_tie < 0 || abs(diff) > tol) ? diff > 0.0 : right_tie == 1;
        return right ? 3 : 4;
      end
      if (m == lo + 1) begin
        diff  = u[lo+2] - u[lo];
        right = (right_tie < 0 || abs(diff) > tol) ? diff >= 0.0 : right_tie == 1;
        return right ? 7 : 8;
      end
      diff = u[m+1] - u[m-1];
      right = (right_tie < 0 || abs(diff) > tol) ? (diff > 0.0 || (diff == 0.0 && m < 4)) :
          right_tie == 1;
      return right ? 5 : 6;
    endfunction

    // Interval [k, k + 1] of a case and its four nodes, virtual ones included
    static function void nodes(real u[NumTaps], int n, int m, bit right, output int k,
                               output real v[4]);
      int lo = 4 - n;
      int hi = 4 + n;
      k = right ? m : m - 1;
      for (int i = 0; i < 4; i++) begin
        int j = k - 1 + i;
        if (j > hi) v[i] = u[hi-2] + u[hi] - u[hi-1];
        else if (j < lo) v[i] = u[lo+2] + u[lo] - u[lo+1];
        else v[i] = u[j];
      end
    endfunction

    // Estimate in chips on exact envelopes
    static function real estimate(real u[NumTaps], int n, int code_case, int m, bit right);
      int k;
      real v[4];
      real peak = 0.0;
      real den;
      real f;
      for (int j = 4 - n; j <= 4 + n; j++) if (u[j] > peak) peak = u[j];
      if (code_case == 0) return 0.0;
      if (code_case == 1) return real'(n) * abs(u[n] - u[n+1]) / peak;
      if (code_case == 10) return -real'(n) * abs(u[4-n+4] - u[4-n+3]) / peak;
      nodes(u, n, m, right, k, v);
      den = v[1] + v[2] - v[0] - v[3];
      f   = (den <= 0.0) ? VertexClamp : abs(v[2] - v[1]) / (2.0 * den);
      if (f > VertexClamp) f = VertexClamp;
      if (v[2] < v[1]) f = -f;
      else if (v[2] == v[1]) f = 0.0;
      return real'(2 * k - 7) / 8.0 + f;
    endfunction

    // Every outcome that comparisons within tol of their thresholds admit,
    // on exact envelopes; index 0 is the outcome of exact comparisons
    static function sx_ref_code_est code(real u[NumTaps], int n, int eps, real tol);
      sx_ref_code_est est = new();
      int m;
      bit right;
      int code_case;
      real peak = 0.0;
      for (int j = 4 - n; j <= 4 + n; j++) if (u[j] > peak) peak = u[j];
      est.peak  = peak;
      code_case = decide(u, n, eps, -1, -1, -1, 0.0, m, right);
      est.add(estimate(u, n, code_case, m, right), code_case);
      if (tol <= 0.0 || peak <= 0.0) return est;
      for (int pick = 4 - n; pick <= 4 + n; pick++) begin
        if (u[pick] < peak - tol) continue;
        for (int out_tie = 0; out_tie < 2; out_tie++) begin
          for (int right_tie = 0; right_tie < 2; right_tie++) begin
            code_case = decide(u, n, eps, pick, out_tie, right_tie, tol, m, right);
            est.add(estimate(u, n, code_case, m, right), code_case);
          end
        end
      end
      return est;
    endfunction

    // Vectoring CORDIC, bit for bit as the discriminator computes it
    static function sx_ref_cordic_t cordic(longint x, longint y, bit four_quadrant);
      sx_ref_cordic_t result;
      longint xr = x * 16;
      longint yr = y * 16;
      longint z = 0;
      longint angles[18] = '{
          2097152,
          1238021,
          654136,
          332050,
          166669,
          83416,
          41718,
          20860,
          10430,
          5215,
          2608,
          1304,
          652,
          326,
          163,
          81,
          41,
          20
      };
      if (xr < 0) begin
        xr = -xr;
        yr = -yr;
        if (four_quadrant) z = 64'd8388608;
      end
      for (int i = 0; i < 18; i++) begin
        longint xn;
        longint yn;
        if (yr >= 0) begin
          xn = xr + (yr >>> i);
          yn = yr - (xr >>> i);
          z  = z + angles[i];
        end else begin
          xn = xr - (yr >>> i);
          yn = yr + (xr >>> i);
          z  = z - angles[i];
        end
        xr = xn;
        yr = yn;
      end
      // The angle register is 24 bits and wraps
      z = z & 64'hFF_FFFF;
      if (z >= 64'h80_0000) z = z - 64'h100_0000;
      result.magnitude = xr >>> 4;
      result.angle = int'($signed(16'((z + 128) >>> 8)));
      return result;
    endfunction

    // Mantissa of a prompt for the cross and dot products
    static function void normalize(longint i, longint q, output longint mi, output longint mq);
      longint a = (i < 0 ? -i : i) > (q < 0 ? -q : q) ? (i < 0 ? -i : i) : (q < 0 ? -q : q);
      int bits = 0;
      int shift;
      while (a > 0) begin
        bits++;
        a = a >> 1;
      end
      shift = bits > 15 ? bits - 15 : 0;
      mi = i >>> shift;
      mq = q >>> shift;
    endfunction

    // Every fixed-point result of an interval from its coherent sums
    static function sx_ref_disc_fixed_t fixed(longint sum_i[NumCorr], longint sum_q[NumCorr], int n,
                                              int eps, bit pilot, bit prev_ok, longint prev_i,
                                              longint prev_q);
      sx_ref_disc_fixed_t r;
      real u[NumTaps];
      longint peak = 0;
      int m;
      bit right;
      for (int j = 0; j < NumTaps; j++) begin
        r.env[j] = 0;
        u[j] = 0.0;
      end
      for (int j = 4 - n; j <= 4 + n; j++) begin
        sx_ref_cordic_t c = cordic(sum_i[j], sum_q[j], 1'b1);
        r.env[j] = c.magnitude;
        u[j] = real'(c.magnitude);
        if (c.magnitude > peak) peak = c.magnitude;
      end
      r.peak_env  = (peak * 39797) >>> 16;

      // Case decisions on integers, exactly, through the shared table
      r.code_case = decide(u, n, eps, -1, -1, -1, 0.0, m, right);
      begin
        longint tau;
        if (r.code_case == 0) tau = 0;
        else if (r.code_case == 1 || r.code_case == 10) begin
          longint a = (r.code_case == 1) ? r.env[n] : r.env[8-n];
          longint b = (r.code_case == 1) ? r.env[n+1] : r.env[7-n];
          longint diff = a > b ? a - b : b - a;
          longint q = (diff << 16) / peak;
          tau = (r.code_case == 1) ? longint'(n) * q : -longint'(n) * q;
        end else begin
          int k;
          real v[4];
          longint vi[4];
          longint den;
          longint diff;
          longint f;
          nodes(u, n, m, right, k, v);
          foreach (vi[i]) vi[i] = longint'(v[i]);
          den  = vi[1] + vi[2] - vi[0] - vi[3];
          diff = vi[2] - vi[1];
          if (den <= 0) f = 8176;
          else begin
            f = ((diff < 0 ? -diff : diff) << 15) / den;
            if (f > 8176) f = 8176;
          end
          if (diff < 0) f = -f;
          else if (diff == 0) f = 0;
          tau = longint'(2 * k - 7) * 8192 + f;
        end
        r.code_err = int'((tau + 8) >>> 4);
      end

      r.phase_err = cordic(sum_i[4], sum_q[4], pilot).angle;
      if (prev_ok) begin
        longint pi;
        longint pq;
        longint ci;
        longint cq;
        normalize(prev_i, prev_q, pi, pq);
        normalize(sum_i[4], sum_q[4], ci, cq);
        r.freq_err = cordic(pi * ci + pq * cq, pi * cq - pq * ci, pilot).angle;
      end else begin
        r.freq_err = 0;
      end
      return r;
    endfunction

    // Carrier phase of a prompt in cycles: four-quadrant for pilots, two-quadrant otherwise
    static function real phase(real i, real q, bit pilot);
      if (pilot) return $atan2(q, i) / (2.0 * TrkPi);
      if (i == 0.0) return (q == 0.0) ? 0.0 : ((q > 0.0) ? 0.25 : -0.25);
      return $atan(q / i) / (2.0 * TrkPi);
    endfunction

    // Phase advance from the previous prompt to this one in cycles per interval
    static function real freq(real prev_i, real prev_q, real i, real q, bit pilot);
      real cross_product = prev_i * q - prev_q * i;
      real dot_product = prev_i * i + prev_q * q;
      if (pilot) return $atan2(cross_product, dot_product) / (2.0 * TrkPi);
      if (dot_product == 0.0) return (cross_product == 0.0) ? 0.0 : 0.25;
      return $atan(cross_product / dot_product) / (2.0 * TrkPi);
    endfunction
  endclass

  // One finished coherent interval as the intake rules make it
  class sx_ref_interval;
    int     chan;
    bit     client;
    gen_t   gen;
    longint epoch;
    bit     invalid;
    bit     saturated;
    bit     first;
    int     taps_n;
    longint sum_i     [NumCorr];
    longint sum_q     [NumCorr];
    dump_t  last;
    bit     follows;
    bit     prev_ok;
    longint prev_i;
    longint prev_q;
  endclass

  // Intake of one channel: interval boundaries, validity and the previous prompt
  class sx_ref_intake;
    bit             open;
    gen_t           gen;
    longint         start;
    int             count;
    sx_ref_interval building;

    // Whether the last dump handled finished an interval
    bit             finished;

    // Previous processed interval of this generation since the enable
    bit             have_prev;
    gen_t           prev_gen;
    bit             prev_valid;
    longint         prev_epoch;
    longint         prev_i;
    longint         prev_q;

    // A falling enable forgets the open interval and the previous prompt
    function void disabled();
      open = 1'b0;
      finished = 1'b0;
      have_prev = 1'b0;
    endfunction

    // Adds a dump of an enabled channel; returns the interval it finishes, if any
    function sx_ref_interval add(dump_t d);
      int k = (d.trk.coh_k == 0) ? 1 : int'(d.trk.coh_k);
      longint e = longint'(d.epoch);
      longint since = (e - start) & 64'hFFFF_FFFF;
      longint residue = longint'($signed(d.epoch)) % longint'(k);
      sx_ref_interval done;
      if (!(open && d.gen == gen && since < longint'(k))) begin
        open = 1'b0;

        // The start rule reads the count as signed, with floor modulo
        if (residue < 0) residue += longint'(k);
        if (residue != longint'(d.trk.coh_offset)) begin
          finished = 1'b0;
          return null;
        end
        open = 1'b1;
        gen = d.gen;
        start = e;
        building = new();
        building.chan = int'(d.chan);
        building.gen = d.gen;
        building.epoch = e;
        building.taps_n = int'(d.taps_n);
        building.follows = finished;
        foreach (building.sum_i[j]) begin
          building.sum_i[j] = 0;
          building.sum_q[j] = 0;
        end
        since = 0;
      end
      foreach (building.sum_i[j]) begin
        building.sum_i[j] += longint'($signed(d.corr[j].i));
        building.sum_q[j] += longint'($signed(d.corr[j].q));
      end
      building.invalid |= d.invalid || int'(d.taps_n) != building.taps_n;
      building.saturated |= d.saturated;
      building.last = d;
      building.client = d.client;
      finished = since == longint'(k - 1);
      if (!finished) return null;
      open = 1'b0;
      done = building;
      done.first = !(have_prev && prev_gen == done.gen);
      done.prev_ok = have_prev && prev_gen == done.gen && prev_valid && !done.invalid &&
          done.follows && ((done.epoch - prev_epoch) & 64'hFFFF) == longint'(k);
      done.prev_i = prev_i;
      done.prev_q = prev_q;
      have_prev = 1'b1;
      prev_gen = done.gen;
      prev_valid = !done.invalid;
      prev_epoch = done.epoch;
      prev_i = done.sum_i[4];
      prev_q = done.sum_q[4];
      return done;
    endfunction
  endclass

  // Carrier and carrier-aided code loop of one channel in double precision.
  // Frequencies are in Hz, phase and FLL errors in cycles, code errors in chips.
  class sx_ref_loop;
    bit  third;
    bit  fll;
    bit  closed;
    real t;
    real c_op;
    real c_vp;
    real c_ap;
    real c_vf;
    real c_af;
    real dll_bw;

    real v;
    real a;
    real freq;
    real code_rate;

    // Lock detector and loss-of-lock count
    real lock_i;
    real lock_q;
    bit  locked;
    int  out_of_lock;
    int  lol_limit;
    bit  seeded;

    function void configure(trk_cfg_t trk);
      real w;
      real wf;
      real bp = real'(trk.loop_bw.pll_bw) / 8.0;
      real bf = real'(trk.loop_bw.fll_bw) / 8.0;
      third = trk.loop.third;
      fll = trk.loop.fll;
      closed = trk.loop.closed;
      lol_limit = int'(trk.loop.lol_limit);
      dll_bw = real'(trk.loop_bw.dll_bw) / 64.0;
      t = real'(trk.coh_k == 0 ? 1 : trk.coh_k) * real'(int'(trk.dump_len_m1) + 1) / 1.023e6;
      if (third) begin
        w = bp / 0.7845;
        wf = bf / 0.53;
        c_op = 2.4 * w;
        c_vp = 1.1 * t * w * w;
        c_ap = t * t * w * w * w;
        c_vf = 1.414 * wf;
        c_af = t * wf * wf;
      end else begin
        w = bp / 0.53;
        wf = 4.0 * bf;
        c_op = 1.414 * w;
        c_vp = t * w * w;
        c_ap = 0.0;
        c_vf = wf;
        c_af = 0.0;
      end
    endfunction

    // Seed from the engine's running frequency in Hz and the first prompt. At
    // an enable that frequency is the written FREQ plus RATE per visited
    // block, and an invalid first interval seeds with zero prompts.
    function void seed(real engine_hz, real prompt_i, real prompt_q);
      v = engine_hz;
      a = 0.0;
      lock_i = prompt_i < 0.0 ? -prompt_i : prompt_i;
      lock_q = prompt_q < 0.0 ? -prompt_q : prompt_q;
      out_of_lock = 0;
      seeded = 1'b1;
    endfunction

    // One valid interval; returns 1 when it raises the loss-of-lock event
    function bit update(real phase_err, real freq_err, bit freq_valid, real code_err,
                        real engine_hz, real prompt_i, real prompt_q);
      real d = (fll && freq_valid) ? freq_err : 0.0;
      bit  event_now = 1'b0;
      if (!closed) begin
        v = engine_hz;
        a = 0.0;
      end
      a = third ? a + c_ap * phase_err + c_af * d : 0.0;
      v = v + a + c_vp * phase_err + c_vf * d;
      freq = v + c_op * phase_err;
      code_rate = 4294967296.0 / 40.0 + (freq / 1540.0 + 4.0 * dll_bw * code_err) *
          4294967296.0 / 40.92e6;
      if (code_rate < 0.0) code_rate = 0.0;
      if (code_rate > 134217727.0) code_rate = 134217727.0;
      lock_i += ((prompt_i < 0.0 ? -prompt_i : prompt_i) - lock_i) / 16.0;
      lock_q += ((prompt_q < 0.0 ? -prompt_q : prompt_q) - lock_q) / 16.0;
      locked = lock_i > 1.5 * lock_q;
      if (locked) out_of_lock = 0;
      else begin
        out_of_lock++;
        event_now = lol_limit != 0 && out_of_lock == lol_limit;
      end
      return event_now;
    endfunction

    // Phase error trajectory of the loop from a start frequency error in Hz
    // under a Doppler ramp in Hz/s, with ideal discriminators: the phase error
    // is the mean over each interval, the FLL error its change. Returns the
    // mean phase error over intervals first to last (0-based).
    function real predict_phase(real freq_error, real doppler_rate, int first, int last);
      real true_phase = 0.0;
      real nco_phase = 0.0;
      real true_freq = 0.0;
      real nco_freq = freq_error;
      real p = 0.0;
      real previous = 0.0;
      real sum = 0.0;
      v = nco_freq;
      a = 0.0;
      for (int k = 0; k <= last; k++) begin
        real start_difference = true_phase - nco_phase;
        true_phase += true_freq * t + 0.5 * doppler_rate * t * t;
        true_freq += doppler_rate * t;
        nco_phase += nco_freq * t;
        p = (start_difference + true_phase - nco_phase) / 2.0;
        a = third ? a + c_ap * p + c_af * (fll && k > 0 ? p - previous : 0.0) : 0.0;
        v = v + a + c_vp * p + c_vf * (fll && k > 0 ? p - previous : 0.0);
        nco_freq = v + c_op * p;
        previous = p;
        if (k >= first) sum += p;
      end
      return sum / real'(last - first + 1);
    endfunction

    // Code error after a number of valid intervals of the carrier-aided DLL,
    // which removes 4 B_d T of the error per interval for a discriminator of
    // unit gain
    function real predict_code(real code_error, int intervals);
      return code_error * $pow(1.0 - 4.0 * dll_bw * t, real'(intervals));
    endfunction

    // Settled phase error in cycles under a constant Doppler rate in Hz/s.
    // A third-order loop follows a ramp with no error; a second-order loop
    // needs the error that makes c_vp p per interval equal the ramp.
    function real settled_phase(real doppler_rate);
      if (third) return 0.0;
      return doppler_rate * t / c_vp;
    endfunction
  endclass

endpackage
