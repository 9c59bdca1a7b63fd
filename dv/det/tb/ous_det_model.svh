// Bit-true transaction model of the soft detector

// One profile as software writes it
class ous_det_profile;
  bit [31:0] words[OUS_DET_PROF_WORDS];

  int w0[OUS_DET_CLASSES];
  int w1[OUS_DET_CLASSES];
  int w2[OUS_DET_CLASSES];
  int lambda[OUS_DET_CLASSES];
  int mean[OUS_DET_BRANCHES];
  int shift_e;
  int shift_llr;

  static function int signed_field(bit [31:0] word, int lsb, int width);
    int value;
    value = int'((word >> lsb) & ((32'd1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  static function int unsigned_field(bit [31:0] word, int lsb, int width);
    return int'((word >> lsb) & ((32'd1 << width) - 1));
  endfunction

  // Fields from the words
  function void unpack();
    for (int c = 0; c < OUS_DET_CLASSES; c++) begin
      w0[c] = signed_field(words[OUS_DET_PROF_WORD_CLASS+c], 0, OUS_DET_TAP_W);
      w1[c] = signed_field(words[OUS_DET_PROF_WORD_CLASS+c], 8, OUS_DET_TAP_W);
      w2[c] = signed_field(words[OUS_DET_PROF_WORD_CLASS+c], 16, OUS_DET_TAP_W);
      lambda[c] = unsigned_field(words[OUS_DET_PROF_WORD_CLASS+c], 24, OUS_DET_LAMBDA_W);
    end
    for (int i = 0; i < OUS_DET_BRANCHES / 2; i++) begin
      mean[2*i]   = signed_field(words[OUS_DET_PROF_WORD_MEAN+i], 0, OUS_DET_MEAN_W);
      mean[2*i+1] = signed_field(words[OUS_DET_PROF_WORD_MEAN+i], 16, OUS_DET_MEAN_W);
    end
    shift_e =
        unsigned_field(words[OUS_DET_PROF_WORD_SHIFT], OUS_DET_SHIFT_E_LSB, OUS_DET_SHIFT_E_W);
    shift_llr =
        unsigned_field(words[OUS_DET_PROF_WORD_SHIFT], OUS_DET_SHIFT_LLR_LSB, OUS_DET_SHIFT_LLR_W);
  endfunction

  // Words from the fields
  function void pack();
    for (int c = 0; c < OUS_DET_CLASSES; c++) begin
      words[OUS_DET_PROF_WORD_CLASS+c] = {8'(lambda[c]), 8'(w2[c]), 8'(w1[c]), 8'(w0[c])};
    end
    for (int i = 0; i < OUS_DET_BRANCHES / 2; i++)
    words[OUS_DET_PROF_WORD_MEAN+i] = {16'(mean[2*i+1]), 16'(mean[2*i])};
    words[OUS_DET_PROF_WORD_SHIFT] = '0;
    words[OUS_DET_PROF_WORD_SHIFT][OUS_DET_SHIFT_E_LSB+:OUS_DET_SHIFT_E_W] = shift_e;
    words[OUS_DET_PROF_WORD_SHIFT][OUS_DET_SHIFT_LLR_LSB+:OUS_DET_SHIFT_LLR_W] = shift_llr;
  endfunction

  function ous_det_profile copy();
    ous_det_profile p;
    p = new();
    p.words = words;
    p.unpack();
    return p;
  endfunction
endclass

// One beat at a stream port
class ous_det_beat;
  bit [63:0] data;
  bit [OUS_DET_TUSER_W-1:0] user;
  bit [OUS_DET_LANES-1:0] keep;
  bit last;
  bit [OUS_DET_TDEST_W-1:0] dest;

  function string image();
    return $sformatf("%016h %03h %02h %0d", data, user, keep, last);
  endfunction

  function bit same(ous_det_beat other);
    return data == other.data && user == other.user && keep == other.keep && last == other.last;
  endfunction
endclass

// Everything the model predicts of one sector
class ous_det_sector;
  ous_det_beat beats_in[$];
  ous_det_beat beats_out[$];
  int bauds;
  int z[$];
  int taken[$];
  int llr[$];
  bit hard[$];
  bit [OUS_DET_TDEST_W-1:0] profile_index;
  bit in_bad;
  bit frame;
  bit zero;
  bit first;
  bit bad;
  int saturated;
  bit [31:0] info;
  bit [OUS_DET_SAT_CNT_W-1:0] sat_count;
  int set_index;
  bit set_use;
  ous_det_profile profile;
endclass

class ous_det_model;
  localparam int BM_MAX = (1 << OUS_DET_BM_W) - 1;
  localparam int E_MAX = (1 << (OUS_DET_E_W - 1)) - 1;
  localparam int LLR_MAX = (1 << (OUS_DET_LLR_W - 1)) - 1;
  localparam int SM_MOD = 1 << OUS_DET_SM_W;
  localparam int SAT_MAX = (1 << OUS_DET_SAT_CNT_W) - 1;

  static function int round_shift(int x, int k);
    if (k == 0) return x;
    return (x + (1 << (k - 1))) >>> k;
  endfunction

  static function int ssat(int x, int n);
    int top;
    top = (1 << (n - 1)) - 1;
    if (x > top) return top;
    if (x < -top) return -top;
    return x;
  endfunction

  static function int usat(int x, int n);
    int top;
    top = (1 << n) - 1;
    if (x > top) return top;
    if (x < 0) return 0;
    return x;
  endfunction

  // Bauds taken from each beat, and the frame error
  static function void decode(ous_det_sector sector);
    sector.z.delete();
    sector.taken.delete();
    sector.frame = 1'b0;
    foreach (sector.beats_in[m]) begin
      ous_det_beat b;
      int r;
      b = sector.beats_in[m];
      if (!b.last) begin
        r = OUS_DET_LANES;
        if (b.keep != '1) sector.frame = 1'b1;
      end else begin
        r = 0;
        while (r < OUS_DET_LANES && b.keep[r]) r++;
        if (b.keep != ((1 << r) - 1)) sector.frame = 1'b1;
        sector.in_bad = b.user[OUS_DET_BAD_BIT];
      end
      sector.taken.push_back(r);
      for (int i = 0; i < r; i++) sector.z.push_back(int'($signed(b.data[8*i+:OUS_DET_Z_W])));
    end
    sector.bauds = sector.z.size();
  endfunction

  // Branch metrics of every baud up to the pad, 32 a baud
  static function void branch_metrics(int z[$], int bauds, ous_det_profile p, bit zero,
                                      ref int bm[]);
    int padded;
    padded = bauds + (bauds % 2);
    bm = new[padded * OUS_DET_BRANCHES];
    foreach (bm[i]) bm[i] = 0;
    if (zero) return;
    for (int k = OUS_DET_HIST; k < bauds; k++) begin
      int f[OUS_DET_CLASSES];
      for (int c = 0; c < OUS_DET_CLASSES; c++)
      f[c] = p.w0[c] * z[k] + p.w1[c] * z[k-1] + p.w2[c] * z[k-2];
      for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
        int e;
        e = ssat(round_shift(f[b>>2] - p.mean[b], p.shift_e), OUS_DET_E_W);
        bm[k*OUS_DET_BRANCHES+b] = usat(e * e + p.lambda[b>>2], OUS_DET_BM_W);
      end
    end
  endfunction

  // Raw LLRs of one sector in plain integers, window by window
  static function void detect_raw(int bm[], int bauds, ref int raw[$]);
    int padded;
    int windows;
    raw.delete();
    padded  = bauds + (bauds % 2);
    windows = (bauds + OUS_DET_WIN - 1) / OUS_DET_WIN;
    for (int j = 0; j < windows; j++) begin
      int s;
      int len;
      int eb;
      int fs;
      int alpha[][OUS_DET_STATES];
      int beta [][OUS_DET_STATES];
      s = OUS_DET_WIN * j;
      len = (bauds - s < OUS_DET_WIN) ? bauds - s : OUS_DET_WIN;
      eb = (s + OUS_DET_WIN + OUS_DET_WARM < padded) ? s + OUS_DET_WIN + OUS_DET_WARM : padded;
      fs = (s > OUS_DET_WARM) ? s - OUS_DET_WARM : 0;

      // Backward from eb, index k - s
      beta = new[eb - s + 1];
      for (int t = 0; t < OUS_DET_STATES; t++) beta[eb-s][t] = 0;
      for (int k = eb - 1; k > s; k--) begin
        for (int t = 0; t < OUS_DET_STATES; t++) beta[k-s][t] = '1 >> 1;
        for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
          int v;
          v = bm[k*OUS_DET_BRANCHES+b] + beta[k-s+1][b>>1];
          if (v < beta[k-s][b%16]) beta[k-s][b%16] = v;
        end
      end

      // Forward from fs, index k - fs
      alpha = new[s + len - fs];
      for (int t = 0; t < OUS_DET_STATES; t++) alpha[0][t] = 0;
      for (int k = fs; k < s + len - 1; k++) begin
        for (int t = 0; t < OUS_DET_STATES; t++) alpha[k-fs+1][t] = '1 >> 1;
        for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
          int v;
          v = alpha[k-fs][b%16] + bm[k*OUS_DET_BRANCHES+b];
          if (v < alpha[k-fs+1][b>>1]) alpha[k-fs+1][b>>1] = v;
        end
      end

      // LLRs of the window's own bauds
      for (int k = s; k < s + len; k++) begin
        int min0;
        int min1;
        min0 = '1 >> 1;
        min1 = '1 >> 1;
        for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
          int v;
          v = alpha[k-fs][b%16] + bm[k*OUS_DET_BRANCHES+b] + beta[k-s+1][b>>1];
          if (b < OUS_DET_STATES) begin
            if (v < min0) min0 = v;
          end else if (v < min1) min1 = v;
        end
        raw.push_back(min0 - min1);
      end
    end
  endfunction

  static function int deliver(int raw, int shift_llr, output bit saturated);
    int magnitude;
    magnitude = ((raw < 0) ? -raw : raw) >> shift_llr;
    saturated = magnitude > LLR_MAX;
    if (saturated) magnitude = LLR_MAX;
    return (raw < 0) ? -magnitude : magnitude;
  endfunction

  // Expected output beats, report and saturated count of a decoded sector
  static function void detect(ous_det_sector sector);
    int bm[];
    int raw[$];
    int baud;
    int shift_llr;
    decode(sector);
    branch_metrics(sector.z, sector.bauds, sector.profile, sector.zero, bm);
    detect_raw(bm, sector.bauds, raw);
    shift_llr = (sector.zero || sector.profile == null) ? 0 : sector.profile.shift_llr;
    sector.llr.delete();
    sector.hard.delete();
    sector.saturated = 0;
    foreach (raw[k]) begin
      bit sat;
      sector.llr.push_back(deliver(raw[k], shift_llr, sat));
      sector.hard.push_back(raw[k] > 0);
      if (sat) sector.saturated++;
    end
    sector.bad = sector.in_bad | sector.frame | sector.zero | sector.first;

    sector.beats_out.delete();
    baud = 0;
    foreach (sector.beats_in[m]) begin
      ous_det_beat b;
      b = new();
      for (int i = 0; i < sector.taken[m]; i++) begin
        b.data[8*i+:OUS_DET_LLR_W] = sector.llr[baud];
        b.user[i] = sector.hard[baud];
        b.keep[i] = 1'b1;
        baud++;
      end
      b.last = sector.beats_in[m].last;
      b.user[OUS_DET_BAD_BIT] = b.last & sector.bad;
      sector.beats_out.push_back(b);
    end

    sector.sat_count = (sector.saturated > SAT_MAX) ? SAT_MAX : sector.saturated;
    sector.info = '0;
    sector.info[OUS_DET_SI_COUNT_LSB+:OUS_DET_COUNT_W] = sector.bauds;
    sector.info[OUS_DET_SI_BAD] = sector.bad;
    sector.info[OUS_DET_SI_PROF_ERR] = sector.zero;
    sector.info[OUS_DET_SI_FRAME_ERR] = sector.frame;
    sector.info[OUS_DET_SI_FIRST] = sector.first;
    sector.info[OUS_DET_SI_PROF_LSB+:OUS_DET_PROF_W] = sector.profile_index;
    sector.info[OUS_DET_SI_IN_BAD] = sector.in_bad;
  endfunction

  // Second form of the recursions, as the hardware holds them: metrics
  // modulo 2^SM compared by the sign of their difference, radix-4 steps,
  // odd bauds formed inside the LLR pair, and T' relative to state 0. It
  // must agree with detect_raw exactly; the self-test compares the two.
  static function int wrap(int x);
    return x & (SM_MOD - 1);
  endfunction

  static function int as_signed(int x);
    x = wrap(x);
    return (x >= SM_MOD / 2) ? x - SM_MOD : x;
  endfunction

  static function bit less(int a, int b);
    return as_signed(a - b) < 0;
  endfunction

  static function void step_forward(int bm[], int k, int alpha_in[OUS_DET_STATES],
                                    output int alpha_out[OUS_DET_STATES]);
    bit seen[OUS_DET_STATES];
    foreach (seen[t]) seen[t] = 1'b0;
    for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
      int v;
      v = wrap(alpha_in[b%16] + bm[k*OUS_DET_BRANCHES+b]);
      if (!seen[b>>1] || less(v, alpha_out[b>>1])) alpha_out[b>>1] = v;
      seen[b>>1] = 1'b1;
    end
  endfunction

  static function void step_backward(int bm[], int k, int beta_in[OUS_DET_STATES],
                                     output int beta_out[OUS_DET_STATES]);
    bit seen[OUS_DET_STATES];
    foreach (seen[t]) seen[t] = 1'b0;
    for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
      int v;
      v = wrap(bm[k*OUS_DET_BRANCHES+b] + beta_in[b>>1]);
      if (!seen[b%16] || less(v, beta_out[b%16])) beta_out[b%16] = v;
      seen[b%16] = 1'b1;
    end
  endfunction

  // Radix-4: the minimum over the four two-baud paths in one compare
  static function void step4_forward(int bm[], int k, int alpha_in[OUS_DET_STATES],
                                     output int alpha_out[OUS_DET_STATES]);
    bit seen[OUS_DET_STATES];
    foreach (seen[t]) seen[t] = 1'b0;
    for (int b = 0; b < OUS_DET_BRANCHES; b++)
    for (int a = 0; a < 2; a++) begin
      int mid;
      int b2;
      int v;
      mid = b >> 1;
      b2  = 16 * a + mid;
      v   = wrap(alpha_in[b%16] + bm[k*OUS_DET_BRANCHES+b] + bm[(k+1)*OUS_DET_BRANCHES+b2]);
      if (!seen[b2>>1] || less(v, alpha_out[b2>>1])) alpha_out[b2>>1] = v;
      seen[b2>>1] = 1'b1;
    end
  endfunction

  static function void step4_backward(int bm[], int k, int beta_in[OUS_DET_STATES],
                                      output int beta_out[OUS_DET_STATES]);
    bit seen[OUS_DET_STATES];
    foreach (seen[t]) seen[t] = 1'b0;
    for (int b = 0; b < OUS_DET_BRANCHES; b++)
    for (int a = 0; a < 2; a++) begin
      int b2;
      int v;
      b2 = 16 * a + (b >> 1);
      v  = wrap(bm[k*OUS_DET_BRANCHES+b] + bm[(k+1)*OUS_DET_BRANCHES+b2] + beta_in[b2>>1]);
      if (!seen[b%16] || less(v, beta_out[b%16])) beta_out[b%16] = v;
      seen[b%16] = 1'b1;
    end
  endfunction

  static function int llr_relative(int bm[], int k, int alpha[OUS_DET_STATES],
                                   int beta[OUS_DET_STATES]);
    int min0;
    int min1;
    bit seen0;
    bit seen1;
    seen0 = 1'b0;
    seen1 = 1'b0;
    min0  = 0;
    min1  = 0;
    for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
      int t;
      t = as_signed(alpha[b%16] - alpha[0]) + bm[k*OUS_DET_BRANCHES+b] +
          as_signed(beta[b>>1] - beta[0]);
      if (t < -8 * BM_MAX || t > 9 * BM_MAX) $display("ERROR model: T' %0d out of its range", t);
      if (b < OUS_DET_STATES) begin
        if (!seen0 || t < min0) min0 = t;
        seen0 = 1'b1;
      end else begin
        if (!seen1 || t < min1) min1 = t;
        seen1 = 1'b1;
      end
    end
    return min0 - min1;
  endfunction

  static function void detect_modulo(int bm[], int bauds, ref int raw[$]);
    int padded;
    int windows;
    raw.delete();
    padded  = bauds + (bauds % 2);
    windows = (bauds + OUS_DET_WIN - 1) / OUS_DET_WIN;
    for (int j = 0; j < windows; j++) begin
      int s;
      int len;
      int len_padded;
      int eb;
      int fs;
      int beta_kept[int][OUS_DET_STATES];
      int beta[OUS_DET_STATES];
      int alpha[OUS_DET_STATES];
      s = OUS_DET_WIN * j;
      len = (bauds - s < OUS_DET_WIN) ? bauds - s : OUS_DET_WIN;
      len_padded = (s + len == bauds) ? len + (bauds % 2) : len;
      eb = (s + OUS_DET_WIN + OUS_DET_WARM < padded) ? s + OUS_DET_WIN + OUS_DET_WARM : padded;
      fs = (s > OUS_DET_WARM) ? s - OUS_DET_WARM : 0;

      foreach (beta[t]) beta[t] = 0;
      if (eb == s + len_padded) beta_kept[eb] = beta;
      for (int k = eb - 2; k >= s + 2; k -= 2) begin
        int next[OUS_DET_STATES];
        step4_backward(bm, k, beta, next);
        beta = next;
        if (k <= s + len_padded) beta_kept[k] = beta;
      end

      foreach (alpha[t]) alpha[t] = 0;
      for (int k = fs; k < s; k += 2) begin
        int next[OUS_DET_STATES];
        step4_forward(bm, k, alpha, next);
        alpha = next;
      end
      for (int k = s; k < s + len_padded; k += 2) begin
        int alpha_odd[OUS_DET_STATES];
        int beta_odd[OUS_DET_STATES];
        int next[OUS_DET_STATES];
        step_forward(bm, k, alpha, alpha_odd);
        step_backward(bm, k + 1, beta_kept[k+2], beta_odd);
        raw.push_back(llr_relative(bm, k, alpha, beta_odd));
        if (k + 1 < s + len) raw.push_back(llr_relative(bm, k + 1, alpha_odd, beta_kept[k+2]));
        if (k + 2 < s + len_padded) begin
          step4_forward(bm, k, alpha, next);
          alpha = next;
        end
      end
    end
  endfunction
endclass
