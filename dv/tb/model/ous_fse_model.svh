// Equalizer: 16-tap FIR at the ADC rate with sign-sign LMS

`ifndef OUS_FSE_MODEL_SVH
`define OUS_FSE_MODEL_SVH

class ous_fse_model;
  // LMS accumulators, units of 2^-15; the taps are their top 10 bits
  int acc[OUS_FSE_TAPS];
  bit [31:0] fse_ctrl;
  int gear1;

  // On ous_2r: this reader's centre joint tap is negative
  bit centre_negative;

  // Taps that equalized the last beat processed
  int taps_used[OUS_FSE_TAPS];

  // Latest start beat (zone errors included) that reached the equalizer
  longint last_start;

  // FE output history, index 0 the newest sample
  int history[OUS_FSE_TAPS-1];

  // Counts
  int updates;
  int dropped_updates;
  int hold_skips;

  function new();
    reset();
    updates = 0;
    dropped_updates = 0;
    hold_skips = 0;
  endfunction

  function void reset();
    for (int m = 0; m < OUS_FSE_TAPS; m++) begin
      acc[m] = 0;
      taps_used[m] = 0;
    end
    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) history[m] = 0;
    fse_ctrl = '0;
    gear1 = 0;
    centre_negative = 0;
    last_start = -(longint'(1) << 40);
  endfunction

  function int tap(int m);
    return acc[m] >>> OUS_LMS_FRAC_W;
  endfunction

  // `reader` is 0 or 1 on ous_2r, where the sign of that reader's centre
  // joint tap is captured with FSE_CTRL
  function void capture(bit [31:0] stage[OUS_ZONE_WORDS], int reader = -1);
    bit [31:0] word;
    for (int i = 0; i < OUS_FSE_TAPS / 2; i++) begin
      word = stage[OUS_ZW_FSE_TAP0+i];
      acc[2*i] = int'(ous_sext(longint'(word[9:0]), OUS_TAP_W)) <<< OUS_LMS_FRAC_W;
      acc[2*i+1] = int'(ous_sext(longint'(word[25:16]), OUS_TAP_W)) <<< OUS_LMS_FRAC_W;
    end
    fse_ctrl = stage[OUS_ZW_FSE_CTRL];
    gear1 = int'(ous_field(stage[OUS_ZW_GEAR], OUS_ZF_GEAR1_LSB, OUS_BIDX_W));
    word = stage[OUS_ZW_JEQ_TAP0+2];
    centre_negative = 1'b0;
    if (reader >= 0)
      centre_negative = word[((reader == 0) ? OUS_ZF_JEQ0_LSB : OUS_ZF_JEQ1_LSB) + OUS_ZF_JEQ_W - 1];
  endfunction

  // A start beat, with or without zone error, reaching the equalizer
  function void start_seen(longint beat_index);
    last_start = beat_index;
  endfunction

  // Whether NCO beat u makes an update, counting the ones that do not
  function bit updates_from(ous_beat u);
    if (!fse_ctrl[OUS_ZF_LMS_EN]) return 1'b0;
    if (!u.track || u.slot_cnt == 0 || u.bidx < gear1) return 1'b0;
    if (u.hold) begin
      hold_skips++;
      return 1'b0;
    end
    if (last_start > u.index) begin
      dropped_updates++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One step of every tap but the main one. Sample n of the window is the
  // regressor's newest sample, window[k] its sample k.
  function void step_taps(int window[], int n, int mu, int error_sign);
    int main;
    int shift;
    int v0;
    int v1;
    int regressor;
    longint next;
    main = int'(ous_field(fse_ctrl, OUS_ZF_MAIN_LSB, OUS_ZF_MAIN_W));
    shift = int'(ous_field(fse_ctrl, OUS_ZF_LMS_MU_LSB, OUS_ZF_LMS_MU_W));
    for (int m = 0; m < OUS_FSE_TAPS; m++) begin
      if (m == main) continue;
      v0 = window[n-m];
      v1 = window[n-m+1];
      regressor = 64 * v0 + mu * (v1 - v0);
      next = longint'(acc[m]) - longint'(error_sign * ((regressor >= 0) ? 1 : -1)) * (longint'(1) << shift);
      acc[m] = int'(ous_sat(next, OUS_LMS_ACC_W));
    end
    updates++;
  endfunction

  // Update from NCO beat u, made before the equalizer takes beat u + 32.
  // fe holds FE beats u - 2 to u + 1.
  function bit update(ous_beat u, ous_beat fe[4]);
    int window[];
    if (!updates_from(u)) return 1'b0;
    window = new[4 * OUS_LANES];
    foreach (window[k]) window[k] = fe[k/OUS_LANES].fe_v[k%OUS_LANES];

    // Sample n of FE beat u - 2 is index 16 + lane of the window
    step_taps(window, 2 * OUS_LANES + u.slot_lane[0], u.slot_mu[0],
              (u.slot_z[0] - u.slot_ideal[0] >= 0) ? 1 : -1);
    return 1'b1;
  endfunction

  // Update of one ous_2r reader from joint beat u, made before the
  // equalizer takes beat u + 35. fe holds this reader's FE beats u - 3 to
  // u + 1, and lane (-2 .. 9) and mu are where its bank interpolated slot 0.
  // The error is that of the joint output, inverted when the reader's
  // centre joint tap is negative.
  function bit update_reader(ous_beat u, ous_beat fe[5], int lane, int mu);
    int window[];
    int error_sign;
    if (!updates_from(u)) return 1'b0;
    window = new[5 * OUS_LANES];
    foreach (window[k]) window[k] = fe[k/OUS_LANES].fe_v[k%OUS_LANES];
    error_sign = (u.slot_z[0] - u.slot_ideal[0] >= 0) ? 1 : -1;
    if (centre_negative) error_sign = -error_sign;
    step_taps(window, 3 * OUS_LANES + lane, mu, error_sign);
    return 1'b1;
  endfunction

  function void process(ous_beat beat);
    int line[OUS_FSE_TAPS-1+OUS_LANES];
    int taps[OUS_FSE_TAPS];
    longint sum;

    for (int m = 0; m < OUS_FSE_TAPS; m++) taps[m] = tap(m);
    taps_used = taps;

    // Oldest sample first
    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) line[m] = history[OUS_FSE_TAPS-2-m];
    for (int i = 0; i < OUS_LANES; i++) line[OUS_FSE_TAPS-1+i] = beat.fe_v[i];

    for (int i = 0; i < OUS_LANES; i++) begin
      sum = 0;
      for (int m = 0; m < OUS_FSE_TAPS; m++) begin
        sum += longint'(taps[m]) * longint'(line[OUS_FSE_TAPS-1+i-m]);
      end
      beat.fse_y[i] = int'(ous_sat(ous_round(sum, OUS_FSE_SHIFT), OUS_FSE_W));
    end

    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) history[m] = line[OUS_FSE_TAPS-1+OUS_LANES-1-m];
  endfunction
endclass

`endif
