// Detector window reference in plain integers, for the engine testbench
package eng_ref_pkg;

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WordW = 32;
  localparam int BeatW = OUS_DET_LANES * OUS_DET_Z_W;
  localparam int SetBits = OUS_DET_PROF_BITS;
  localparam int LlrMax = 2 ** (OUS_DET_LLR_W - 1) - 1;
  localparam int EMax = 2 ** (OUS_DET_E_W - 1) - 1;
  localparam int BmMax = 2 ** OUS_DET_BM_W - 1;
  localparam int ZMax = 2 ** (OUS_DET_Z_W - 1) - 1;
  localparam int Span = OUS_DET_WIN + OUS_DET_WARM;

  // Field spaces of the profile words, from the interface specification
  localparam int TapSpace = 8;
  localparam int LambdaLsb = 24;
  localparam int MeanSpace = 16;

  function automatic int sext(logic [WordW-1:0] value, int width);
    int v = int'(value & ((64'd1 << width) - 1));
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  function automatic int ssat(int x, int top);
    if (x > top) return top;
    if (x < -top) return -top;
    return x;
  endfunction

  // One active set: the words and the tables they give
  class det_profile;
    logic [SetBits-1:0] bits;
    int w0[OUS_DET_CLASSES];
    int w1[OUS_DET_CLASSES];
    int w2[OUS_DET_CLASSES];
    int lambda[OUS_DET_CLASSES];
    int mean[OUS_DET_BRANCHES];
    int shift_e;
    int shift_llr;

    function logic [WordW-1:0] word(int w);
      return bits[WordW*w+:WordW];
    endfunction

    function void decode();
      for (int c = 0; c < OUS_DET_CLASSES; c++) begin
        logic [WordW-1:0] v = word(OUS_DET_PROF_WORD_CLASS + c);
        w0[c] = sext(v, OUS_DET_TAP_W);
        w1[c] = sext(v >> TapSpace, OUS_DET_TAP_W);
        w2[c] = sext(v >> (2 * TapSpace), OUS_DET_TAP_W);
        lambda[c] = int'((v >> LambdaLsb) & ((1 << OUS_DET_LAMBDA_W) - 1));
      end
      for (int i = 0; i < OUS_DET_BRANCHES / 2; i++) begin
        logic [WordW-1:0] v = word(OUS_DET_PROF_WORD_MEAN + i);
        mean[2*i]   = sext(v, OUS_DET_MEAN_W);
        mean[2*i+1] = sext(v >> MeanSpace, OUS_DET_MEAN_W);
      end
      shift_e = int'((word(OUS_DET_PROF_WORD_SHIFT) >> OUS_DET_SHIFT_E_LSB) &
                     ((1 << OUS_DET_SHIFT_E_W) - 1));
      shift_llr = int'((word(OUS_DET_PROF_WORD_SHIFT) >> OUS_DET_SHIFT_LLR_LSB) &
                       ((1 << OUS_DET_SHIFT_LLR_W) - 1));
    endfunction

    // Every word random, shift word included
    function void make_random();
      for (int w = 0; w < OUS_DET_PROF_WORDS; w++) bits[WordW*w+:WordW] = $urandom;
      decode();
    endfunction

    // Tables matched to a three-tap target, with small offsets, so the
    // metrics of the right path stay small and the LLRs spread
    function void make_channel(int h[3]);
      logic [WordW-1:0] v;
      for (int c = 0; c < OUS_DET_CLASSES; c++) begin
        int t0 = 12 + $urandom_range(8);
        int t1 = $urandom_range(10) - 5;
        int t2 = $urandom_range(6) - 3;
        int l = $urandom_range(40);
        v = '0;
        v[0+:OUS_DET_TAP_W] = OUS_DET_TAP_W'(t0);
        v[TapSpace+:OUS_DET_TAP_W] = OUS_DET_TAP_W'(t1);
        v[2*TapSpace+:OUS_DET_TAP_W] = OUS_DET_TAP_W'(t2);
        v[LambdaLsb+:OUS_DET_LAMBDA_W] = OUS_DET_LAMBDA_W'(l);
        bits[WordW*(OUS_DET_PROF_WORD_CLASS+c)+:WordW] = v;
      end
      decode();
      for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
        int c = b >> 2;
        int y0 = noiseless(b, 0, h);
        int y1 = noiseless(b, 1, h);
        int y2 = noiseless(b, 2, h);
        mean[b] = w0[c] * y0 + w1[c] * y1 + w2[c] * y2 + $urandom_range(16) - 8;
      end
      for (int i = 0; i < OUS_DET_BRANCHES / 2; i++) begin
        v = '0;
        v[0+:OUS_DET_MEAN_W] = OUS_DET_MEAN_W'(mean[2*i]);
        v[MeanSpace+:OUS_DET_MEAN_W] = OUS_DET_MEAN_W'(mean[2*i+1]);
        bits[WordW*(OUS_DET_PROF_WORD_MEAN+i)+:WordW] = v;
      end
      v = $urandom;
      v[OUS_DET_SHIFT_E_LSB+:OUS_DET_SHIFT_E_W] = OUS_DET_SHIFT_E_W'(2 + $urandom_range(4));
      v[OUS_DET_SHIFT_LLR_LSB+:OUS_DET_SHIFT_LLR_W] = OUS_DET_SHIFT_LLR_W'($urandom_range(7));
      bits[WordW*OUS_DET_PROF_WORD_SHIFT+:WordW] = v;
      decode();
    endfunction

    // Sample of baud k - d given the branch bits, NRZ levels +-1
    static function int noiseless(int b, int d, int h[3]);
      int y = 0;
      for (int i = 0; i < 3; i++) begin
        int bit_at = (b >> (4 - d - i)) & 1;
        y += h[i] * (2 * bit_at - 1);
      end
      return y;
    endfunction
  endclass

  // One window of one sector, with its descriptor and expected output
  class det_window;
    int n;
    int j;
    int s;
    int len;
    int np;
    int lp;
    int eb;
    int fs;
    int span;
    int tail;
    int tlast_beat;
    int first_beat;
    int end_beat;
    bit last;
    bit pad;
    bit first;
    bit cancel;
    bit zero;
    bit set;
    bit reload;
    int id;
    int z[];
    int llr[];
    bit hard[];
    int sat;
    longint open_cycle;
    longint row_cycle[OUS_DET_ROWS];
    longint row_seen[OUS_DET_ROWS];

    // Sector shape and window index; tail_full picks a full TLAST beat
    // over an empty one when n is a multiple of 8
    function void shape(int sector_bauds, int window, bit tail_full);
      n = sector_bauds;
      j = window;
      s = OUS_DET_WIN * j;
      first = (j == 0);
      if (n % OUS_DET_LANES != 0) begin
        tlast_beat = n / OUS_DET_LANES;
        tail = n % OUS_DET_LANES;
      end else if (tail_full) begin
        tlast_beat = n / OUS_DET_LANES - 1;
        tail = OUS_DET_LANES;
      end else begin
        tlast_beat = n / OUS_DET_LANES;
        tail = 0;
      end
      cancel = (n <= s);
      len = cancel ? 0 : ((n - s < OUS_DET_WIN) ? n - s : OUS_DET_WIN);
      last = !cancel && (n <= s + OUS_DET_WIN);
      np = n + n % 2;
      lp = last ? np - s : len;
      eb = (np < s + Span) ? np : s + Span;
      fs = (s > OUS_DET_WARM) ? s - OUS_DET_WARM : 0;
      span = eb - s;
      pad = !cancel && (n % 2 == 1) && (eb == np);
      first_beat = (j == 0) ? 0 : OUS_DET_WIN_BEATS * j - OUS_DET_PRE_BEATS;
      end_beat = OUS_DET_WIN_BEATS * j + OUS_DET_WIN_BEATS + OUS_DET_WARM_BEATS - 1;
      if (tlast_beat < end_beat) end_beat = tlast_beat;
      z = new[n];
      foreach (z[k]) z[k] = 0;
    endfunction

    function int first_baud();
      return OUS_DET_LANES * first_beat;
    endfunction

    function int end_baud();
      int e = OUS_DET_LANES * (end_beat + 1);
      return (e < n) ? e : n;
    endfunction

    function void samples_random();
      for (int k = first_baud(); k < end_baud(); k++) z[k] = sext($urandom, OUS_DET_Z_W);
    endfunction

    function void samples_channel(int h[3], int noise);
      bit a[];
      int lo = first_baud();
      a = new[n + 2];
      foreach (a[k]) a[k] = 1'($urandom);
      for (int k = lo; k < end_baud(); k++) begin
        int y = 0;
        for (int i = 0; i < 3; i++) y += h[i] * (2 * int'(a[k+2-i]) - 1);
        y += $urandom_range(2 * noise) - noise;
        if (y > ZMax) y = ZMax;
        if (y < -ZMax - 1) y = -ZMax - 1;
        z[k] = y;
      end
    endfunction

    function logic [BeatW-1:0] beat(int b);
      logic [BeatW-1:0] data = '0;
      for (int i = 0; i < OUS_DET_LANES; i++) begin
        int k = OUS_DET_LANES * b + i;
        if (k < n) data[OUS_DET_Z_W*i+:OUS_DET_Z_W] = OUS_DET_Z_W'(z[k]);
      end
      return data;
    endfunction

    function int bm(det_profile p, int k, int b);
      int c = b >> 2;
      int f;
      int diff;
      int e;
      int m;
      if (zero || k < OUS_DET_HIST || k >= n) return 0;
      f = p.w0[c] * z[k] + p.w1[c] * z[k-1] + p.w2[c] * z[k-2];
      diff = f - p.mean[b];
      e = (p.shift_e > 0) ? (diff + (1 << (p.shift_e - 1))) >>> p.shift_e : diff;
      e = ssat(e, EMax);
      m = e * e + p.lambda[c];
      return (m > BmMax) ? BmMax : m;
    endfunction

    // Backward from eb, forward from fs, LLRs of [s, s + len)
    function void predict(det_profile p);
      int beta  [][  OUS_DET_STATES];
      int alpha [][  OUS_DET_STATES];
      int metric[][OUS_DET_BRANCHES];
      llr = new[len];
      hard = new[len];
      sat = 0;
      metric = new[eb - fs];
      for (int k = fs; k < eb; k++)
      for (int b = 0; b < OUS_DET_BRANCHES; b++) metric[k-fs][b] = bm(p, k, b);
      beta = new[eb - s + 1];
      for (int st = 0; st < OUS_DET_STATES; st++) beta[eb-s][st] = 0;
      for (int k = eb - 1; k > s; k--) begin
        for (int st = 0; st < OUS_DET_STATES; st++) begin
          int best = -1;
          for (int a = 0; a < 2; a++) begin
            int b = OUS_DET_STATES * a + st;
            int t = metric[k-fs][b] + beta[k+1-s][b>>1];
            if (best < 0 || t < best) best = t;
          end
          beta[k-s][st] = best;
        end
      end
      alpha = new[s + len - fs];
      for (int st = 0; st < OUS_DET_STATES; st++) alpha[0][st] = 0;
      for (int k = fs; k < s + len - 1; k++) begin
        for (int st = 0; st < OUS_DET_STATES; st++) alpha[k+1-fs][st] = -1;
        for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
          int t = alpha[k-fs][b%OUS_DET_STATES] + metric[k-fs][b];
          if (alpha[k+1-fs][b>>1] < 0 || t < alpha[k+1-fs][b>>1]) alpha[k+1-fs][b>>1] = t;
        end
      end
      for (int k = s; k < s + len; k++) begin
        int min0 = -1;
        int min1 = -1;
        int raw;
        int mag;
        for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
          int t = alpha[k-fs][b%OUS_DET_STATES] + metric[k-fs][b] + beta[k+1-s][b>>1];
          if (b < OUS_DET_STATES) begin
            if (min0 < 0 || t < min0) min0 = t;
          end else if (min1 < 0 || t < min1) min1 = t;
        end
        raw = min0 - min1;
        mag = ((raw < 0) ? -raw : raw) >> p.shift_llr;
        if (mag > LlrMax) begin
          sat++;
          mag = LlrMax;
        end
        llr[k-s]  = (raw < 0) ? -mag : mag;
        hard[k-s] = (raw > 0);
      end
    endfunction

    // Row r as the output buffer shows it: LLR of lane i in [8i+7:8i],
    // hard decisions above, lanes past the window 0
    function logic [OUS_DET_LANES*(OUS_DET_LLR_W+1)-1:0] row(int r);
      logic [OUS_DET_LANES*(OUS_DET_LLR_W+1)-1:0] data = '0;
      for (int i = 0; i < OUS_DET_LANES; i++) begin
        int k = OUS_DET_LANES * r + i;
        if (k < len) begin
          data[OUS_DET_LLR_W*i+:OUS_DET_LLR_W] = OUS_DET_LLR_W'(llr[k]);
          data[OUS_DET_LANES*OUS_DET_LLR_W+i]  = hard[k];
        end
      end
      return data;
    endfunction

    function int rows();
      return (len + OUS_DET_LANES - 1) / OUS_DET_LANES;
    endfunction

    function string name();
      return $sformatf(
          "window %0d (n %0d, j %0d, len %0d, span %0d%s%s%s%s, set %0d)",
          id,
          n,
          j,
          len,
          span,
          last ? ", last" : "",
          pad ? ", pad" : "",
          cancel ? ", cancel" : "",
          zero ? ", zero" : "",
          set
      );
    endfunction
  endclass

endpackage
