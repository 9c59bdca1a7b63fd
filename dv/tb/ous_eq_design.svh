// Equalizer, target and loop gains of a zone, by the harness's earlier design with a DC null

class ous_eq_design;
  localparam int TAPS = 16;
  localparam int SPAN = 100;
  localparam real FE_SCALE = 4.0;
  localparam real TAP_SCALE = 256.0;

  // Loop bandwidth per gear and integral ratio; gear 2 is set per baud
  localparam int GEAR1 = 192;
  localparam int GEAR2 = 320;
  localparam real ALPHA[3] = '{1.0 / 16.0, 1.0 / 16.0, 1.0 / 80.0};
  localparam real RATIO[3] = '{1.0 / 8.0, 1.0 / 4.0, 1.0 / 4.0};

  real osr;
  real pw50_t;
  real peak;
  real snr_db;

  // Results
  real delay;
  real target[3];
  real coef[TAPS];
  int tap_code[TAPS];
  int target_code[3];
  int main_tap;
  int kp[3];
  int ki[3];
  real gain_data;
  real gain_preamble;

  function new(int osr_milli, int pw50_centi, real peak = 16.0, real snr_db = 16.0);
    osr = real'(osr_milli) / 1000.0;
    pw50_t = real'(pw50_centi) / 100.0;
    this.peak = peak;
    this.snr_db = snr_db;
    solve_mmse();
    quantize();
    loop_gains();
  endfunction

  static function real lorentz(real t, real pw50);
    return 1.0 / (1.0 + (2.0 * t / pw50) * (2.0 * t / pw50));
  endfunction

  static function real bit_response(real t, real period, real pw50);
    return 0.5 * (lorentz(t, pw50) - lorentz(t - period, pw50));
  endfunction

  static function real bit_slope(real t, real period, real pw50);
    return (bit_response(t + 1.0e-4, period, pw50) - bit_response(t - 1.0e-4, period, pw50)) / 2.0e-4;
  endfunction

  // In-place Cholesky of a symmetric positive matrix, then n right-hand sides
  static function void cholesky_solve(ref real a[TAPS][TAPS], ref real b[TAPS][3]);
    real sum;
    for (int j = 0; j < TAPS; j++) begin
      sum = a[j][j];
      for (int k = 0; k < j; k++) sum -= a[j][k] * a[j][k];
      a[j][j] = $sqrt(sum);
      for (int i = j + 1; i < TAPS; i++) begin
        sum = a[i][j];
        for (int k = 0; k < j; k++) sum -= a[i][k] * a[j][k];
        a[i][j] = sum / a[j][j];
      end
    end
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < TAPS; i++) begin
        sum = b[i][c];
        for (int k = 0; k < i; k++) sum -= a[i][k] * b[k][c];
        b[i][c] = sum / a[i][i];
      end
      for (int i = TAPS - 1; i >= 0; i--) begin
        sum = b[i][c];
        for (int k = i + 1; k < TAPS; k++) sum -= a[k][i] * b[k][c];
        b[i][c] = sum / a[i][i];
      end
    end
  endfunction

  static function void invert3(real m[3][3], output real r[3][3]);
    real det;
    det = m[0][0] * (m[1][1] * m[2][2] - m[1][2] * m[2][1]) -
        m[0][1] * (m[1][0] * m[2][2] - m[1][2] * m[2][0]) +
        m[0][2] * (m[1][0] * m[2][1] - m[1][1] * m[2][0]);
    r[0][0] = (m[1][1] * m[2][2] - m[1][2] * m[2][1]) / det;
    r[0][1] = (m[0][2] * m[2][1] - m[0][1] * m[2][2]) / det;
    r[0][2] = (m[0][1] * m[1][2] - m[0][2] * m[1][1]) / det;
    r[1][0] = (m[1][2] * m[2][0] - m[1][0] * m[2][2]) / det;
    r[1][1] = (m[0][0] * m[2][2] - m[0][2] * m[2][0]) / det;
    r[1][2] = (m[0][2] * m[1][0] - m[0][0] * m[1][2]) / det;
    r[2][0] = (m[1][0] * m[2][1] - m[1][1] * m[2][0]) / det;
    r[2][1] = (m[0][1] * m[2][0] - m[0][0] * m[2][1]) / det;
    r[2][2] = (m[0][0] * m[1][1] - m[0][1] * m[1][0]) / det;
  endfunction

  // MMSE 16-tap equalizer and 3-tap target with g0 + g1 + g2 = 0 and g0 as
  // the reference, best over delays of 2 to 14 samples in steps of 1/8
  function void solve_mmse();
    real period;
    real pw50;
    real sigma2;
    real resp[TAPS][2*SPAN+1];
    real corr[TAPS][TAPS];
    real solved[TAPS][3];
    real xcorr[TAPS][3];
    real error[3][3];
    real inv[3][3];
    real a[2][2];
    real y[2];
    real det;
    real t[3];
    real mse;
    real best;
    real d;
    real scale;
    real largest;
    period = osr;
    pw50 = pw50_t * osr;
    sigma2 = peak * peak / $pow(10.0, snr_db / 10.0) * osr;
    best = -1.0;
    for (int step = 0; step < 96; step++) begin
      d = 2.0 + 0.125 * real'(step);
      for (int m = 0; m < TAPS; m++)
      for (int k = 0; k < 2 * SPAN + 1; k++)
      resp[m][k] = FE_SCALE * peak * bit_response(d - real'(m) + real'(k - SPAN) * period, period, pw50);
      for (int i = 0; i < TAPS; i++)
      for (int j = 0; j <= i; j++) begin
        corr[i][j] = 0.0;
        for (int k = 0; k < 2 * SPAN + 1; k++) corr[i][j] += resp[i][k] * resp[j][k];
        if (i == j) corr[i][j] += FE_SCALE * FE_SCALE * (sigma2 + 1.0 / 12.0);
        corr[j][i] = corr[i][j];
      end
      for (int m = 0; m < TAPS; m++)
      for (int c = 0; c < 3; c++) begin
        xcorr[m][c]  = FE_SCALE * peak * bit_response(d - real'(m) + real'(c) * period, period, pw50);
        solved[m][c] = xcorr[m][c];
      end
      cholesky_solve(corr, solved);
      for (int r = 0; r < 3; r++)
      for (int c = 0; c < 3; c++) begin
        error[r][c] = (r == c) ? 1.0 : 0.0;
        for (int m = 0; m < TAPS; m++) error[r][c] -= xcorr[m][r] * solved[m][c];
      end
      invert3(error, inv);

      // Constraint rows (1 0 0) and (1 1 1) against (1, 0)
      a[0][0] = inv[0][0];
      a[0][1] = inv[0][0] + inv[0][1] + inv[0][2];
      a[1][0] = inv[0][0] + inv[1][0] + inv[2][0];
      a[1][1] = 0.0;
      for (int r = 0; r < 3; r++) for (int c = 0; c < 3; c++) a[1][1] += inv[r][c];
      det  = a[0][0] * a[1][1] - a[0][1] * a[1][0];
      y[0] = a[1][1] / det;
      y[1] = -a[1][0] / det;
      for (int r = 0; r < 3; r++) t[r] = inv[r][0] * y[0] + (inv[r][0] + inv[r][1] + inv[r][2]) * y[1];

      mse = 0.0;
      for (int r = 0; r < 3; r++) for (int c = 0; c < 3; c++) mse += t[r] * error[r][c] * t[c];
      mse = mse / (t[0] * t[0] + t[1] * t[1] + t[2] * t[2]);
      if (best < 0.0 || mse < best) begin
        best  = mse;
        delay = d;
        foreach (target[r]) target[r] = t[r];
        for (int m = 0; m < TAPS; m++) coef[m] = solved[m][0] * t[0] + solved[m][1] * t[1] + solved[m][2] * t[2];
      end
    end

    largest = 0.0;
    foreach (coef[m]) if (magnitude(coef[m]) > largest) largest = magnitude(coef[m]);
    scale = 500.0 / TAP_SCALE / largest;
    foreach (coef[m]) coef[m] *= scale;
    foreach (target[r]) target[r] *= scale;
  endfunction

  static function real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  static function int clip(real x, int low, int high);
    int v;
    v = $rtoi(x < 0.0 ? x - 0.5 : x + 0.5);
    return (v < low) ? low : (v > high) ? high : v;
  endfunction

  function void quantize();
    int largest;
    largest  = -1;
    main_tap = 0;
    foreach (coef[m]) begin
      tap_code[m] = clip(coef[m] * TAP_SCALE, -512, 511);
      if ((tap_code[m] < 0 ? -tap_code[m] : tap_code[m]) > largest) begin
        largest  = tap_code[m] < 0 ? -tap_code[m] : tap_code[m];
        main_tap = m;
      end
    end
    foreach (target[r]) target_code[r] = clip(target[r], -512, 511);
  endfunction

  // Mean Mueller-Muller output per baud per sample of late timing, on random
  // data or on the 2T preamble
  function real ted_gain(bit preamble);
    real period;
    real pw50;
    real slopes[401];
    real total;
    real now_sum;
    real before_sum;
    real ideal_now;
    real ideal_before;
    period = osr;
    pw50 = pw50_t * osr;
    if (!preamble) begin
      total = 0.0;
      for (int i = 0; i < 3; i++)
      total += real'(target_code[i]) * (slope(1 + i, period, pw50) - slope(i - 1, period, pw50));
      return total;
    end
    for (int l = -200; l <= 200; l++) slopes[l+200] = slope(l, period, pw50);
    total = 0.0;
    for (int k = 0; k < 4; k++) begin
      now_sum = 0.0;
      before_sum = 0.0;
      for (int l = -200; l <= 200; l++) begin
        now_sum += (((k - l) % 4 + 4) % 4 < 2 ? 1.0 : -1.0) * slopes[l+200];
        before_sum += (((k - 1 - l) % 4 + 4) % 4 < 2 ? 1.0 : -1.0) * slopes[l+200];
      end
      ideal_now = 0.0;
      ideal_before = 0.0;
      for (int i = 0; i < 3; i++) begin
        ideal_before += real'(target_code[i]) * ((((k - 1 - i) % 4 + 4) % 4 < 2) ? 1.0 : -1.0);
        ideal_now += real'(target_code[i]) * ((((k - i) % 4 + 4) % 4 < 2) ? 1.0 : -1.0);
      end
      total += now_sum * ideal_before - before_sum * ideal_now;
    end
    return total / 4.0;
  endfunction

  function real slope(int lag, real period, real pw50);
    real sum;
    sum = 0.0;
    for (int m = 0; m < TAPS; m++)
    sum += real'(tap_code[m]) / TAP_SCALE * bit_slope(delay - real'(m) + real'(lag) * period, period, pw50);
    return FE_SCALE * peak * sum;
  endfunction

  static function int log2_round(real x);
    real v;
    v = $ln(x) / $ln(2.0);
    return $rtoi(v < 0.0 ? v - 0.5 : v + 0.5);
  endfunction

  function void loop_gains();
    real gains[3];
    real bauds;
    real alpha;
    real base;
    gain_data = ted_gain(1'b0);
    gain_preamble = ted_gain(1'b1);
    gains = '{gain_preamble, gain_preamble, gain_data};
    bauds = 8.0 / osr;
    for (int g = 0; g < 3; g++) begin
      alpha = ALPHA[g];
      if (g == 2) alpha = (alpha * bauds > 0.5) ? 0.5 : alpha * bauds;
      base  = magnitude(gains[g]) * bauds / 64.0;
      kp[g] = log2_round(base / alpha) - 6;
      ki[g] = log2_round(base * bauds / (alpha * alpha * RATIO[g])) - 16;
      kp[g] = (kp[g] < 0) ? 0 : (kp[g] > 31) ? 31 : kp[g];
      ki[g] = (ki[g] < 0) ? 0 : (ki[g] > 31) ? 31 : ki[g];
    end
  endfunction
endclass
