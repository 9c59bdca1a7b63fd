// NCO, baud and sample indices, tracking flag and Farrow interpolators

`ifndef OUS_ITP_MODEL_SVH
`define OUS_ITP_MODEL_SVH

class ous_itp_model;
  localparam longint BeatSpan = longint'(OUS_LANES) <<< OUS_FRAC_W;
  localparam int FreqLimitWord = 26;

  // Captured fields
  bit [31:0] zone_step;
  bit [31:0] acq_mode;
  int offset[2];
  longint freq_limit;
  bit freq_limit_on;

  // NCO state, with the step at the start of tracking as the limit's centre
  longint phase;
  longint step;
  longint reference;
  int epoch;

  // Sector counters
  int bidx;
  int sidx;
  bit track_latch;

  // The sector's acquisition, and the beat of its hand-off
  ous_acq_sector acq;
  longint handoff_beat;

  function new();
    reset();
  endfunction

  function void reset();
    zone_step = '0;
    acq_mode = '0;
    offset[0] = 0;
    offset[1] = 0;
    freq_limit = 0;
    freq_limit_on = 0;
    phase = 0;
    step = longint'(OUS_STEP_RESET);
    reference = longint'(OUS_STEP_RESET);
    epoch = 0;
    bidx = 0;
    sidx = 0;
    track_latch = 0;
    acq = null;
    handoff_beat = -1;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS]);
    zone_step = stage[OUS_ZW_STEP];
    acq_mode  = stage[OUS_ZW_ACQ_MODE];
    freq_limit = longint'(stage[FreqLimitWord][15:0]);
    freq_limit_on = stage[FreqLimitWord][16];
    for (int r = 0; r < 2; r++) begin
      int lsb;
      lsb = (r == 0) ? OUS_ZF_OFS0_LSB : OUS_ZF_OFS1_LSB;
      offset[r] = int'(ous_sext(ous_field(stage[OUS_ZW_OFFSET], lsb, OUS_ZF_OFS_W), OUS_ZF_OFS_W));
      if (offset[r] > OUS_OFS_MAX) offset[r] = OUS_OFS_MAX;
      if (offset[r] < -OUS_OFS_MAX) offset[r] = -OUS_OFS_MAX;
    end
  endfunction

  // Cubic Lagrange interpolator in Farrow form
  static function int farrow(int xm1, int x0, int x1, int x2, int mu);
    longint c1;
    longint c2;
    longint c3;
    longint m1;
    longint m2;
    longint m3;
    longint k;
    longint t;
    k  = longint'(mu);
    c1 = -2 * longint'(xm1) - 3 * longint'(x0) + 6 * longint'(x1) - longint'(x2);
    c2 = 3 * longint'(xm1) - 6 * longint'(x0) + 3 * longint'(x1);
    c3 = -longint'(xm1) + 3 * longint'(x0) - 3 * longint'(x1) + longint'(x2);
    m1 = 16 * k;
    m2 = (k * k) >>> 2;
    m3 = (k * k * k) >>> 8;
    t  = c1 * m1 + c2 * m2 + c3 * m3;
    return int'(ous_sat(
        longint'(x0) + ((t * OUS_FAR_RECIP + (longint'(1) <<< 21)) >>> OUS_FAR_SHIFT), OUS_ITP_W
    ));
  endfunction

  // One reader's sample of an instant in lane `lane` with phase `mu`, read at
  // the reader's clamped offset. Samples -3 to 11 are lanes 5 to 7 of the
  // previous beat, the beat itself and lanes 0 to 3 of the next.
  static function int offset_sample(ous_beat previous, ous_beat beat, ous_beat next, int lane, int mu,
                                    int offset);
    int whole;
    int fraction;
    int sum;
    int mu_reader;
    int p;
    int x[15];
    whole = offset >>> 6;
    fraction = offset & 63;
    sum = mu + fraction;
    mu_reader = sum & 63;
    p = lane + whole + (sum >> 6);
    for (int n = -3; n < 12; n++) begin
      if (n < 0) x[n+3] = previous.fse_y[OUS_LANES+n];
      else if (n < OUS_LANES) x[n+3] = beat.fse_y[n];
      else x[n+3] = next.fse_y[n-OUS_LANES];
    end
    return farrow(x[p+2], x[p+3], x[p+4], x[p+5], mu_reader);
  endfunction

  // Window lane p = i + I + c and mu of one reader's bank, by the offset rule
  static function void reader_place(int lane, int mu, int offset, output int lane_r, output int mu_r);
    int sum;
    sum = mu + (offset & 63);
    mu_r = sum & 63;
    lane_r = lane + (offset >>> 6) + (sum >> 6);
  endfunction

  // Both banks of ous_2r on the slots of a beat already through process()
  function void second_reader(ous_beat beat, ous_beat previous, ous_beat next, ous_beat second,
                              ous_beat second_previous, ous_beat second_next);
    for (int j = 0; j < int'(beat.slot_cnt); j++) begin
      beat.slot_zr[0][j] = offset_sample(previous, beat, next, beat.slot_lane[j], beat.slot_mu[j],
                                         offset[0]);
      beat.slot_zr[1][j] = offset_sample(second_previous, second, second_next, beat.slot_lane[j],
                                         beat.slot_mu[j], offset[1]);
    end
    for (int r = 0; r < 2; r++)
    reader_place(beat.slot_lane[0], beat.slot_mu[0], offset[r], beat.reader_lane[r], beat.reader_mu[r]);
  endfunction

  // Zone step clamped to the legal range, with a flag when it was out of range
  function longint loaded_step(output bit clamped);
    longint value;
    value = longint'(zone_step[OUS_STEP_W-1:0]);
    clamped = 1;
    if (value < NCO_STEP_MIN) return NCO_STEP_MIN;
    if (value > NCO_STEP_MAX) return NCO_STEP_MAX;
    clamped = 0;
    return value;
  endfunction

  // NCO beat t; previous and next carry the neighbouring equalizer beats,
  // loop_source is beat t-9. Returns 1 when the step is clamped to its
  // legal range; the frequency limit is flagged in the beat.
  function bit process(ous_beat beat, ous_beat previous, ous_beat next, ous_beat loop_source);
    longint step_used;
    longint step_load;
    longint instant;
    longint q;
    longint v;
    longint phase_next;
    longint adjust;
    longint dstep;
    longint step_next;
    longint handoff;
    longint wanted;
    longint limited;
    int count;
    int wrap;
    int x[OUS_LANES+3];
    bit start;
    bit acting;
    bit handing_off;
    bit extra;
    bit load_clamped;
    bit clamped;
    bit held;

    // A zone-error beat is neither a start nor active here
    start = beat.is_capture();
    acting = beat.is_active() && !start;
    if (start) begin
      epoch = (epoch + 1) % (1 << OUS_EPOCH_W);
      bidx = 0;
      sidx = 0;
      track_latch = 0;
      acq = beat.acq;
      handoff_beat = -1;
      if (acq != null) acq.start_phase = phase;
    end
    step_load = loaded_step(load_clamped);
    step_used = start ? step_load : step;

    // Tracking in acquisition-bypass mode; with acquisition, from the beat
    // after the hand-off or the failure
    handoff = ous_field(acq_mode, OUS_ZF_HANDOFF_LSB, OUS_BIDX_W);
    if (beat.is_active() && acq_mode[OUS_ZF_BYPASS] && (track_latch || longint'(bidx) >= handoff)) begin
      track_latch = 1;
    end
    beat.track = beat.is_active() && track_latch;

    // Loop result of beat t-9, only on active beats after the start beat,
    // saturated to 1/8 sample. The hand-off beat takes the jump instead.
    handing_off = acting && beat.acq_handoff;
    beat.loop_applied = acting && !beat.hold && loop_source.track && !loop_source.hold &&
                        (loop_source.epoch == epoch) && !beat.acq_handoff;
    adjust = 0;
    dstep = 0;
    if (beat.loop_applied) begin
      adjust = ous_sat(loop_source.loop_adjust, NCO_ADJUST_W);
      dstep = loop_source.loop_dstep;
      beat.nco_saturated = (adjust != loop_source.loop_adjust);
    end
    if (handing_off) adjust = beat.acq_jump;
    if (acq != null && beat.loop_applied) begin
      if (handoff_beat < 0 || loop_source.index <= handoff_beat) acq.applied_before_jump++;
      else acq.applied_after_jump++;
    end

    // Regular instants, and Q, the next one counted from the next beat
    count = 0;
    for (int j = 0; j < OUS_SLOTS; j++) begin
      if (phase + j * step_used < BeatSpan) count++;
    end
    q = phase + count * step_used - BeatSpan;

    // The adjustment moves the next instant. Moved before the next beat it
    // is one more instant of this beat. The jump does the same where a lane
    // is free for it, and otherwise skips that baud (m = +1); one so late
    // that the next beat would hold a single instant repeats a baud (m = -1).
    v = q + adjust;
    extra = 0;
    wrap = 0;
    if (handing_off) begin
      if (v >= BeatSpan - beat.acq_step) begin
        wrap = -1;
        phase_next = v - beat.acq_step;
      end else if (v >= 0) begin
        phase_next = v;
      end else begin
        if (count <= OUS_SLOTS - 1 &&
            ((BeatSpan + v) >>> OUS_FRAC_W) > ((phase + (count - 1) * step_used) >>> OUS_FRAC_W))
          extra = 1;
        else wrap = 1;
        phase_next = v + beat.acq_step;
      end
    end else if (v < 0) begin
      extra = 1;
      phase_next = v + step_used;
    end else begin
      phase_next = v;
    end
    beat.instants = count + extra;

    // Interpolated slots
    x[0] = previous.fse_y[OUS_LANES-1];
    for (int i = 0; i < OUS_LANES; i++) x[i+1] = beat.fse_y[i];
    x[OUS_LANES+1] = next.fse_y[0];
    x[OUS_LANES+2] = next.fse_y[1];
    beat.slot_cnt  = beat.is_active() ? beat.instants : 0;
    for (int j = 0; j < OUS_SLOTS; j++) begin
      instant = (j < count) ? phase + j * step_used : BeatSpan + v;
      if (j < int'(beat.slot_cnt)) begin
        beat.slot_instant[j] = instant;
        beat.slot_lane[j] = int'(instant >>> OUS_FRAC_W);
        beat.slot_mu[j] = int'((instant >>> (OUS_FRAC_W - OUS_MU_W)) & ((1 << OUS_MU_W) - 1));
        beat.slot_z[j] = farrow(
            x[beat.slot_lane[j]],
            x[beat.slot_lane[j]+1],
            x[beat.slot_lane[j]+2],
            x[beat.slot_lane[j]+3],
            beat.slot_mu[j]
        );
      end
    end
    beat.bidx = bidx;
    beat.sidx = sidx;
    beat.epoch = epoch;

    // Step update, first match wins. A loop update is held within the
    // zone's limit around the step at the start of tracking, then clamped.
    clamped = 0;
    held = 0;
    if (start) begin
      step_next = step_load;
      clamped = load_clamped;
      reference = step_load;
    end else if (beat.hold) begin
      step_next = step;
    end else if (beat.acq_handoff) begin
      step_next = beat.acq_step;
      reference = beat.acq_step;
    end else if (beat.is_active()) begin
      wanted = step + dstep;
      limited = wanted;
      if (freq_limit_on) begin
        if (limited < reference - freq_limit) limited = reference - freq_limit;
        if (limited > reference + freq_limit) limited = reference + freq_limit;
      end
      held = (limited != wanted);
      step_next = limited;
      if (step_next < NCO_STEP_MIN) step_next = NCO_STEP_MIN;
      if (step_next > NCO_STEP_MAX) step_next = NCO_STEP_MAX;
      clamped = (step_next != limited);
    end else begin
      step_next = step;
    end

    beat.nco_phase = phase;
    beat.nco_step_used = step_used;
    beat.nco_adjust = adjust;
    beat.nco_dstep = dstep;
    beat.nco_step_next = step_next;
    beat.nco_extra = extra;
    beat.nco_wrap = wrap;
    beat.nco_freq_lim = held;
    beat.nco_step_sat = clamped;

    phase = phase_next;
    step = step_next;

    // Zero-phase start on the hand-off; tracking after any release. The
    // baud index follows the baud that the jump skipped or repeats.
    if (beat.acq_handoff) begin
      epoch = (epoch + 1) % (1 << OUS_EPOCH_W);
      handoff_beat = beat.index;
    end
    if (beat.acq_release && beat.is_active()) track_latch = 1;
    if (beat.is_active())
      bidx = (bidx + int'(beat.slot_cnt) + wrap + (1 << OUS_BIDX_W)) % (1 << OUS_BIDX_W);
    sidx = (sidx + OUS_LANES) % (1 << OUS_SIDX_W);
    return clamped;
  endfunction
endclass

`endif
