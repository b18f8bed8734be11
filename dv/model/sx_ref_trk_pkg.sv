// Tracking reference: correlation shapes, discriminators and loop filters in double precision
package sx_ref_trk_pkg;
  import sx_pkg::*;

  localparam real TrkPi = 3.14159265358979323846;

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
  // Index 0 is the outcome of the exact envelopes.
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

  // Correlator-array code discriminator and carrier discriminators
  class sx_ref_disc;
    // Cases 1 and 10 compare the ε tap with the tap this many quarter chips
    // further in (the paper's text reads U(x1) - U(x3), its table U(x1) - U(x2))
    int edge_step = 2;
    // The vertex is clamped to its interpolation interval when set
    bit clamp = 1'b1;

    // Envelope of a tap from its coherent sums
    static function real envelope(real i, real q);
      return $sqrt(i * i + q * q);
    endfunction

    // Offset of tap p (1 .. 2N+1, the paper's numbering) in chips
    static function real tap_x(int n, int p);
      return real'(p - 1 - n) / 4.0;
    endfunction

    // Vertex of the constrained least-squares quadratic through u1 and u2 and
    // fitted to u0 and u3, nodes a quarter chip apart, as a fraction of the
    // interval from the u1 node
    function real vertex(real u0, real u1, real u2, real u3);
      real den = u1 + u2 - u0 - u3;
      real t;
      if (den <= 0.0) t = (u2 > u1) ? 1.0 : 0.0;
      else t = 0.5 + 2.0 * (u2 - u1) / den;
      if (clamp && t < 0.0) t = 0.0;
      if (clamp && t > 1.0) t = 1.0;
      return t;
    endfunction

    // Every outcome reachable when each comparison within tol of its
    // threshold may go either way. u[1..2N+1] in the paper's numbering,
    // eps in 1/64 of the largest envelope. Index 0 holds the outcome of the
    // exact comparisons, with the lowest tap winning a tie for the largest.
    function sx_ref_code_est code(real u[10], int n, int eps, real tol);
      sx_ref_code_est est = new();
      int last = 2 * n + 1;
      int m = 1;
      real peak = u[1];
      real threshold;
      for (int p = 2; p <= last; p++) begin
        if (u[p] > peak) begin
          peak = u[p];
          m = p;
        end
      end
      est.peak  = peak;
      threshold = real'(eps) * peak / 64.0;

      // Nothing to interpolate without a signal
      if (peak <= 0.0) begin
        est.add(0.0, 5);
        return est;
      end

      // Exact decisions
      outcome(est, u, n, m, outside(u, n, m, threshold), m == 1 || (m != last && u[m+1] > u[m-1]));
      if (tol <= 0.0) return est;

      // Decisions near a tie
      for (int p = 1; p <= last; p++) begin
        if (u[p] < peak - tol) continue;
        for (int out = 0; out < 2; out++) begin
          if (out == 1 && !out_allowed(u, n, p, threshold, 2.0 * tol, 1'b1)) continue;
          if (out == 0 && !out_allowed(u, n, p, threshold, 2.0 * tol, 1'b0)) continue;
          for (int right = 0; right < 2; right++) begin
            if (p == last && right == 1) continue;
            if (p == 1 && right == 0) continue;
            if (p != last && p != 1) begin
              if (right == 1 && u[p+1] - u[p-1] <= -tol) continue;
              if (right == 0 && u[p+1] - u[p-1] > tol) continue;
            end
            outcome(est, u, n, p, out == 1, right == 1);
          end
        end
      end
      return est;
    endfunction

    // Case 1 or 10: the largest tap at an edge pair and the tap a chip
    // further in below the threshold
    static function bit outside(real u[10], int n, int m, real threshold);
      int last = 2 * n + 1;
      if (m >= last - 1) return u[last-4] < threshold;
      if (m <= 2) return u[5] < threshold;
      return 1'b0;
    endfunction

    static function bit out_allowed(real u[10], int n, int m, real threshold, real tol, bit out);
      int  last = 2 * n + 1;
      real inner;
      if (m >= last - 1) inner = u[last-4];
      else if (m <= 2) inner = u[5];
      else return !out;
      return out ? inner < threshold + tol : inner >= threshold - tol;
    endfunction

    protected function void outcome(sx_ref_code_est est, real u[10], int n, int m, bit out,
                                    bit right);
      int  last = 2 * n + 1;
      real peak = est.peak;
      if (out && m >= last - 1) est.add(real'(n) * abs(u[last-4] - u[last-4+edge_step]) / peak, 1);
      else if (out) est.add(-real'(n) * abs(u[5] - u[5-edge_step]) / peak, 10);
      else interpolate(est, u, n, m, right);
    endfunction

    protected function void interpolate(sx_ref_code_est est, real u[10], int n, int m, bit right);
      int  last = 2 * n + 1;
      int  lo = right ? m : m - 1;
      real u0;
      real u3;
      int  code_case;
      // Cases by where the interval sits
      if (lo == last - 1) code_case = (m == last) ? 2 : 3;
      else if (lo == 1) code_case = (m == 1) ? 9 : 8;
      else if (m == last - 1) code_case = 4;
      else if (m == 2) code_case = 7;
      else code_case = right ? 5 : 6;
      // Virtual correlator a quarter chip beyond an edge
      u0 = (lo == 1) ? u[3] + u[1] - u[2] : u[lo-1];
      u3 = (lo == last - 1) ? u[last-2] + u[last] - u[last-1] : u[lo+2];
      est.add(tap_x(n, lo) + 0.25 * vertex(u0, u[lo], u[lo+1], u3), code_case);
    endfunction

    static function real abs(real x);
      return x < 0.0 ? -x : x;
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
      if (dot_product == 0.0)
        return (cross_product == 0.0) ? 0.0 : ((cross_product > 0.0) ? 0.25 : -0.25);
      return $atan(cross_product / dot_product) / (2.0 * TrkPi);
    endfunction
  endclass

  // Coherent interval bookkeeping of one channel
  class sx_ref_coh;
    bit have_gen;
    gen_t gen;
    bit open;
    int count;
    bit invalid;
    int taps_n;
    longint first_epoch;
    real sum_i[NumCorr];
    real sum_q[NumCorr];
    bit have_prev;
    real prev_i;
    real prev_q;

    // Adds a dump; returns 1 when it closes an interval
    function bit add(dump_t d);
      int k = int'(d.trk.coh_k) == 0 ? 1 : int'(d.trk.coh_k);
      longint epoch = longint'(d.epoch);
      if (!have_gen || d.gen != gen) begin
        have_gen = 1'b1;
        gen = d.gen;
        open = 1'b0;
        have_prev = 1'b0;
      end
      if (!open) begin
        if (int'(epoch % longint'(k)) != int'(d.trk.coh_offset)) return 1'b0;
        open = 1'b1;
        count = 0;
        invalid = 1'b0;
        taps_n = int'(d.taps_n);
        first_epoch = epoch;
        foreach (sum_i[j]) begin
          sum_i[j] = 0.0;
          sum_q[j] = 0.0;
        end
      end
      foreach (sum_i[j]) begin
        sum_i[j] += real'($signed(d.corr[j].i));
        sum_q[j] += real'($signed(d.corr[j].q));
      end
      invalid |= d.invalid || int'(d.taps_n) != taps_n;
      count++;
      if (count < k) return 1'b0;
      open = 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Carrier and code loop filters of one channel in double precision. The
  // carrier loop runs in Hz, the code loop in chips per second, and both are
  // updated once per coherent interval of t seconds.
  class sx_ref_loop;
    bit  third;
    bit  fll;
    real pll_bw;
    real fll_bw;
    real dll_bw;
    real t;

    real freq;
    real rate;
    real code_rate;
    real nominal_code_rate;

    function void configure(loop_bw_t bw, loop_word_t word, real interval_s);
      pll_bw = real'(bw.pll_bw) / 8.0;
      fll_bw = real'(bw.fll_bw) / 8.0;
      dll_bw = real'(bw.dll_bw) / 64.0;
      third = word.third;
      fll = word.fll;
      t = interval_s;
    endfunction

    // One update from the phase and frequency errors in cycles and the code
    // error in chips
    function void update(real phase_err, real freq_err, bit freq_valid, real code_err);
      real w0;
      real fll_w0 = fll_bw / 0.25;
      real f_err_hz = freq_valid ? freq_err / t : 0.0;
      if (third) begin
        w0 = pll_bw / 0.7845;
        rate += t * (w0 * w0 * w0 * phase_err + (fll ? fll_w0 * fll_w0 * f_err_hz : 0.0));
        freq += t * (rate + 1.1 * w0 * w0 * phase_err) + 2.4 * w0 * phase_err;
      end else begin
        w0 = pll_bw / 0.53;
        freq += t * (w0 * w0 * phase_err + (fll ? fll_w0 * f_err_hz : 0.0));
      end
      code_rate = nominal_code_rate * (1.0 + freq / 1575.42e6) + 4.0 * dll_bw * code_err;
    endfunction

    // Steady-state phase error of a loop under a constant Doppler rate in
    // Hz/s, in cycles: zero for a third-order loop, rate / w0^2 otherwise
    function real ramp_error(real doppler_rate);
      real w0 = pll_bw / 0.53;
      if (third) return 0.0;
      return doppler_rate / (w0 * w0) / (2.0 * TrkPi) * (2.0 * TrkPi);
    endfunction
  endclass

endpackage
