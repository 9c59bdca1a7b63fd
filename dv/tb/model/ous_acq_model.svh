// Acquisition: block phasors on the equalizer output, lag products,
// CORDIC estimates and the hand-off decision for the NCO

`ifndef OUS_ACQ_MODEL_SVH
`define OUS_ACQ_MODEL_SVH

// One sector as acquisition sees it; also the record the tests read
class ous_acq_sector;
  // Captured fields
  bit bypass;
  longint zone_step;
  longint rstep;
  int settle;
  int window;
  int lb;
  int lag;
  int deadline;
  int dmin;
  int reference;

  // Second reader: demodulator shifts U_r (2^-24 baud) and the joint
  // taps' response H_r at the preamble frequency
  int readers;
  longint shift[2];
  longint h_re[2];
  longint h_im[2];

  // Beats
  longint start_beat;
  longint start_phase;

  // Blocks, indexed by number
  longint block_i[OUS_ACQ_BLOCKS];
  longint block_q[OUS_ACQ_BLOCKS];
  longint block_i1[OUS_ACQ_BLOCKS];
  longint block_q1[OUS_ACQ_BLOCKS];
  bit block_hold[OUS_ACQ_BLOCKS];
  bit block_done[OUS_ACQ_BLOCKS];
  int blocks_needed;
  int pair_target;

  // Window and its sums
  longint d_re;
  longint d_im;
  int pairs;
  int accepted;
  int number_sum;
  longint sum_i;
  longint sum_q;
  bit window_done;
  int block_end;
  longint window_beat;
  int pair_late[$];
  int pair_early[$];
  int blocks_discarded;

  // Estimates, once the window has ended
  int alpha;
  int beta;
  int magnitude;
  longint rate;
  longint step_estimate;
  int phase_ref;
  longint mean_position;

  // Nominal baud count of the NCO beats
  longint nominal_phase;
  longint nominal_bauds;

  // Outcome
  bit released;
  bit handoff;
  bit fail;
  int fail_cause;
  longint handoff_beat;
  int handoff_bidx;
  longint jump;
  int phase_error;
  bit estimate_valid;
  bit [31:0] reg_step;
  bit [31:0] reg_phase;
  bit [31:0] reg_mag;

  // Loop results seen by the NCO around the jump, for the tests
  int applied_before_jump;
  int applied_after_jump;
  int straddle_pairs;

  function new();
    for (int m = 0; m < OUS_ACQ_BLOCKS; m++) begin
      block_i[m] = 0;
      block_q[m] = 0;
      block_i1[m] = 0;
      block_q1[m] = 0;
      block_hold[m] = 0;
      block_done[m] = 0;
    end
    readers = 1;
    for (int r = 0; r < 2; r++) begin
      shift[r] = 0;
      h_re[r] = 0;
      h_im[r] = 0;
    end
    start_beat = -1;
    start_phase = 0;
    d_re = 0;
    d_im = 0;
    pairs = 0;
    accepted = 0;
    number_sum = 0;
    sum_i = 0;
    sum_q = 0;
    window_done = 0;
    block_end = -1;
    window_beat = -1;
    blocks_discarded = 0;
    alpha = 0;
    beta = 0;
    magnitude = 0;
    rate = 0;
    step_estimate = 0;
    phase_ref = 0;
    mean_position = 0;
    nominal_phase = 0;
    nominal_bauds = 0;
    released = 0;
    handoff = 0;
    fail = 0;
    fail_cause = 0;
    handoff_beat = -1;
    handoff_bidx = -1;
    jump = 0;
    phase_error = 0;
    estimate_valid = 0;
    reg_step = '0;
    reg_phase = '0;
    reg_mag = '0;
    applied_before_jump = 0;
    applied_after_jump = 0;
    straddle_pairs = 0;
  endfunction
endclass

class ous_acq_model;
  localparam longint BeatSpan = longint'(OUS_LANES) <<< OUS_FRAC_W;
  localparam int Cause_deadline = 1;
  localparam int Cause_magnitude = 2;
  localparam int Cause_end = 3;

  // Quarter-wave table and CORDIC angles
  static const int K[64] = '{
      127, 127, 127, 127, 126, 126, 125, 125, 124, 124, 123, 122, 121, 120, 119, 118,
      117, 115, 114, 113, 111, 110, 108, 106, 105, 103, 101, 99, 97, 95, 93, 91,
      89, 86, 84, 82, 79, 77, 74, 72, 69, 67, 64, 61, 58, 56, 53, 50,
      47, 44, 41, 38, 35, 32, 29, 26, 23, 20, 17, 14, 11, 8, 5, 2
  };
  static const int T[12] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};

  int readers;

  // Sector at the equalizer output
  ous_acq_sector current;
  ous_acq_sector sectors[$];

  // Register events of the last decision
  bit ev_write;
  bit ev_fail;
  bit [31:0] ev_step;
  bit [31:0] ev_phase;
  bit [31:0] ev_mag;

  function new(int readers = 1);
    this.readers = readers;
    reset();
  endfunction

  function void reset();
    current = null;
    sectors.delete();
    clear_events();
  endfunction

  function void clear_events();
    ev_write = 0;
    ev_fail = 0;
    ev_step = '0;
    ev_phase = '0;
    ev_mag = '0;
  endfunction

  static function longint reciprocal_of(int n);
    return (longint'(65536) + longint'(n / 2)) / longint'(n);
  endfunction

  // Two's-complement width, 1 for 0
  static function int width_of(longint x);
    longint v;
    int n;
    v = (x < 0) ? ~x : x;
    n = 1;
    while (v != 0) begin
      v = v >>> 1;
      n++;
    end
    return n;
  endfunction

  // Vectoring CORDIC: angle in 2^-16 turn, X after the last step, shift h
  static function void cordic(longint x_in, longint y_in, output int angle, output longint x_out,
                              output int shift);
    longint x;
    longint y;
    longint x_next;
    longint y_next;
    int z;
    int n;
    n = width_of(x_in);
    if (width_of(y_in) > n) n = width_of(y_in);
    shift = (n > OUS_ACQ_NORM_W) ? n - OUS_ACQ_NORM_W : 0;
    x = x_in >>> shift;
    y = y_in >>> shift;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32768;
    end
    for (int i = 0; i < OUS_ACQ_ITER; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + T[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - T[i];
      end
      x = ous_sext(x_next, OUS_ACQ_CORDIC_W);
      y = ous_sext(y_next, OUS_ACQ_CORDIC_W);
    end
    angle = int'(ous_sext(longint'(z), OUS_ACQ_ANGLE_W));
    x_out = x;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS], longint beat_index);
    ous_acq_sector s;
    longint step;
    int code;
    s = new();
    s.bypass = stage[OUS_ZW_ACQ_MODE][OUS_ZF_BYPASS];
    step = longint'(stage[OUS_ZW_STEP][OUS_STEP_W-1:0]);
    if (step < NCO_STEP_MIN) step = NCO_STEP_MIN;
    if (step > NCO_STEP_MAX) step = NCO_STEP_MAX;
    s.zone_step = step;
    s.rstep = longint'(stage[OUS_ZW_RSTEP][OUS_RSTEP_W-1:0]);
    s.settle = int'(ous_field(stage[OUS_ZW_ACQ_WIN], OUS_ZF_SETTLE_LSB, OUS_ZF_SETTLE_W));
    s.window = int'(ous_field(stage[OUS_ZW_ACQ_WIN], OUS_ZF_WINDOW_LSB, OUS_ZF_WINDOW_W));
    code = int'(ous_field(stage[OUS_ZW_ACQ_WIN], OUS_ZF_BLOCK_LSB, OUS_ZF_BLOCK_W));
    s.lb = (code == 3) ? 4 : code + 2;
    s.lag = int'(ous_field(stage[OUS_ZW_ACQ_WIN], OUS_ZF_LAG_LSB, OUS_ZF_LAG_W));
    if (s.lag == 0) s.lag = 1;
    s.deadline = int'(ous_field(stage[OUS_ZW_ACQ_LIMIT], OUS_ZF_DEADLINE_LSB, OUS_ZF_DEADLINE_W));
    s.dmin = int'(ous_field(stage[OUS_ZW_ACQ_LIMIT], OUS_ZF_DMIN_LSB, OUS_ZF_DMIN_W));
    s.reference = int'(ous_field(stage[OUS_ZW_ACQ_REF], 0, OUS_ZF_REF_W));
    s.blocks_needed = s.window >> s.lb;
    s.pair_target = (s.blocks_needed - s.lag > 1) ? s.blocks_needed - s.lag : 1;
    s.readers = readers;
    if (readers > 1) begin
      for (int r = 0; r < 2; r++) begin
        longint offset;
        longint w[5];
        offset = ous_sext(ous_field(stage[OUS_ZW_OFFSET], (r == 0) ? OUS_ZF_OFS0_LSB : OUS_ZF_OFS1_LSB,
                                    OUS_ZF_OFS_W), OUS_ZF_OFS_W);
        if (offset > OUS_OFS_MAX) offset = OUS_OFS_MAX;
        if (offset < -OUS_OFS_MAX) offset = -OUS_OFS_MAX;
        s.shift[r] = (offset * s.rstep) >>> 6;
        for (int i = 0; i < 5; i++)
        w[i] = ous_sext(ous_field(stage[OUS_ZW_JEQ_TAP0+i], (r == 0) ? OUS_ZF_JEQ0_LSB : OUS_ZF_JEQ1_LSB,
                                  OUS_ZF_JEQ_W), OUS_ZF_JEQ_W);
        // w[i] is tap m = i - 2
        s.h_re[r] = w[2] - w[0] - w[4];
        s.h_im[r] = w[1] - w[3];
      end
    end
    s.start_beat = beat_index;
    current = s;
    sectors.push_back(s);
    if (sectors.size() > 1024) void'(sectors.pop_front());
  endfunction

  // Block number of sample x, or -1
  static function int block_of(ous_acq_sector s, longint x);
    longint v;
    longint m;
    v = ((x * s.rstep) >>> 24) - longint'(s.settle);
    if (v < 0) return -1;
    m = v >>> s.lb;
    return (m > OUS_ACQ_BLOCKS - 1) ? -1 : int'(m);
  endfunction

  // Phasor P_m of a block, with two readers their sum through the joint response
  static function void phasor(ous_acq_sector s, int m, output longint pi, output longint pq);
    longint re;
    longint im;
    if (s.readers > 1) begin
      re = s.h_re[0] * s.block_i[m] - s.h_im[0] * s.block_q[m] + s.h_re[1] * s.block_i1[m] -
          s.h_im[1] * s.block_q1[m];
      im = s.h_re[0] * s.block_q[m] + s.h_im[0] * s.block_i[m] + s.h_re[1] * s.block_q1[m] +
          s.h_im[1] * s.block_i1[m];
      pi = ous_sat(re >>> (s.lb + 12), OUS_ACQ_PH_W);
      pq = ous_sat(im >>> (s.lb + 12), OUS_ACQ_PH_W);
    end else begin
      pi = ous_sat(s.block_i[m] >>> (s.lb + 4), OUS_ACQ_PH_W);
      pq = ous_sat(s.block_q[m] >>> (s.lb + 4), OUS_ACQ_PH_W);
    end
  endfunction

  // Block m is complete: pair it and add it to the window
  function void complete_block(ous_acq_sector s, int m, longint beat_index);
    longint pi_m;
    longint pq_m;
    longint pi_e;
    longint pq_e;
    int e;
    s.block_done[m] = 1;
    if (s.window_done) return;
    if (s.block_hold[m]) begin
      s.blocks_discarded++;
      return;
    end
    phasor(s, m, pi_m, pq_m);
    s.accepted++;
    s.number_sum += m;
    s.sum_i += pi_m;
    s.sum_q += pq_m;
    e = m - s.lag;
    if (e >= 0 && s.block_done[e] && !s.block_hold[e]) begin
      phasor(s, e, pi_e, pq_e);
      s.d_re += pi_m * pi_e + pq_m * pq_e;
      s.d_im += pq_m * pi_e - pi_m * pq_e;
      s.pairs++;
      s.pair_late.push_back(m);
      s.pair_early.push_back(e);
      if (s.pairs == s.pair_target) begin
        s.window_done = 1;
        s.block_end = m;
        s.window_beat = beat_index;
        estimate(s);
      end
    end
  endfunction

  // Frequency, magnitude and phase of a finished window
  function void estimate(ous_acq_sector s);
    longint x_out;
    int shift;
    int angle;
    longint clamp;
    longint a_c;
    longint ds;
    longint step;
    cordic(s.d_re, s.d_im, angle, x_out, shift);
    s.alpha = angle;
    s.magnitude = int'(ous_usat((x_out <<< shift) >>> 16, OUS_ACQ_MAG_W));
    cordic(s.sum_i, s.sum_q, angle, x_out, shift);
    s.beta = angle;
    clamp = longint'(s.lag) <<< (s.lb + 7);
    a_c = longint'(s.alpha);
    if (a_c > clamp) a_c = clamp;
    if (a_c < -clamp) a_c = -clamp;
    s.rate = (a_c * reciprocal_of(s.lag)) >>> (6 + s.lb);
    ds = (s.zone_step * s.rate + (longint'(1) <<< 23)) >>> 24;
    step = s.zone_step - ds;
    if (step < NCO_STEP_MIN) step = NCO_STEP_MIN;
    if (step > NCO_STEP_MAX) step = NCO_STEP_MAX;
    s.step_estimate = step;
    s.phase_ref = int'((longint'(s.beta) <<< 2) & 16'hFFFF);
    s.mean_position = 256 * longint'(s.settle) + 128 * (longint'(1) <<< s.lb) +
        ((longint'(s.number_sum) * reciprocal_of(s.accepted)) >>> (8 - s.lb));
  endfunction

  // Quarter-wave cosine and sine of an 8-bit demodulator angle
  static function void demod(int angle, output int c, output int sn);
    int quarter;
    int f;
    quarter = angle >> 6;
    f = angle & 63;
    case (quarter)
      0: begin
        c  = K[f];
        sn = K[63-f];
      end
      1: begin
        c  = -K[63-f];
        sn = K[f];
      end
      2: begin
        c  = -K[f];
        sn = -K[63-f];
      end
      default: begin
        c  = K[63-f];
        sn = -K[f];
      end
    endcase
  endfunction

  // Equalizer output of one beat, in cycle b + 7; `second` is the second
  // reader's beat on ous_2r
  function void process(ous_beat beat, bit [31:0] stage[OUS_ZONE_WORDS], ous_beat second = null);
    ous_acq_sector s;
    longint x;
    longint u;
    int m;
    int angle;
    int c;
    int sn;
    int y;

    if (beat.is_capture()) capture(stage, beat.index);
    else if (beat.is_start()) current = null;
    s = current;
    beat.acq = s;
    if (s == null) return;
    if (beat.is_end()) current = null;
    if (s.bypass || !beat.is_active()) return;

    for (int i = 0; i < OUS_LANES; i++) begin
      x = longint'(OUS_LANES) * (beat.index - s.start_beat) + longint'(i);
      m = block_of(s, x);
      if (m < 0) continue;
      u = x * s.rstep;
      angle = int'(((u - s.shift[0]) >>> 18) & 255);
      demod(angle, c, sn);
      y = beat.fse_y[i];
      s.block_i[m] += longint'(y * c);
      s.block_q[m] += longint'(-y * sn);
      if (s.readers > 1 && second != null) begin
        angle = int'(((u - s.shift[1]) >>> 18) & 255);
        demod(angle, c, sn);
        y = second.fse_y[i];
        s.block_i1[m] += longint'(y * c);
        s.block_q1[m] += longint'(-y * sn);
      end
      if (beat.hold) s.block_hold[m] = 1;
      if (block_of(s, x + 1) != m) complete_block(s, m, beat.index);
    end
  endfunction

  // NCO baud count before the beat after the current one
  static function longint nco_bauds_next(ous_acq_sector s, longint nominal_next,
                                         longint phase_next);
    int behind;
    behind = 0;
    for (int i = 1; i <= 4; i++) if (phase_next + s.start_phase >= longint'(i) * s.zone_step) behind++;
    return nominal_next - longint'(behind);
  endfunction

  // Jump for the beat whose successor starts at NCO baud k
  static function longint jump_at(ous_acq_sector s, longint k);
    longint product;
    longint frac16;
    longint pos8;
    longint du;
    longint e;
    product = s.start_phase * s.rstep;
    frac16 = (product >>> 30) & 16'hFFFF;
    pos8 = product >>> 38;
    du = pos8 + 256 * k - s.mean_position;
    e = (frac16 + longint'(s.phase_ref) - longint'(s.reference) +
         ((s.rate * du + (longint'(1) <<< 15)) >>> 16)) & 16'hFFFF;
    e = ous_sext(e, 16);
    s.phase_error = int'(e);
    return ((-e) * s.step_estimate + (longint'(1) <<< 15)) >>> 16;
  endfunction

  // Decision for NCO beat t, in cycle t + 26. Marks the beat for the NCO.
  function void decide(ous_beat beat);
    ous_acq_sector s;
    longint count;
    longint nominal_next;
    longint phase_next;
    longint k_next;
    bit qualifies;
    bit released_now;
    longint earliest;

    clear_events();
    s = beat.acq;
    if (s == null || s.bypass) return;
    if (beat.is_end()) beat.acq_fail = s.fail;
    if (s.released) return;

    // The combination of two readers takes a stage, so their hand-off
    // comes a beat later
    earliest = s.window_beat + ((s.readers > 1) ? 1 : 0);
    count = 0;
    for (int j = 0; j < OUS_LANES; j++)
    if (s.nominal_phase + longint'(j) * s.zone_step < BeatSpan) count++;
    nominal_next = s.nominal_bauds + count;
    if (nominal_next > 65536) nominal_next = 65536;
    phase_next = s.nominal_phase + count * s.zone_step - BeatSpan;
    k_next = nco_bauds_next(s, nominal_next, phase_next);

    released_now = 0;
    if (beat.is_end()) begin
      released_now = 1;
      s.fail = 1;
      s.fail_cause = Cause_end;
      beat.acq_fail = 1;
    end else if (beat.is_active()) begin
      qualifies = (beat.index >= s.start_beat + OUS_ACQ_MIN_BEATS) && !beat.hold &&
          s.window_done && beat.index >= earliest && nominal_next <= longint'(s.deadline);
      if (qualifies) begin
        released_now = 1;
        if (s.magnitude >= s.dmin) s.handoff = 1;
        else begin
          s.fail = 1;
          s.fail_cause = Cause_magnitude;
        end
      end else if (nominal_next > longint'(s.deadline)) begin
        released_now = 1;
        s.fail = 1;
        s.fail_cause = Cause_deadline;
      end
      s.nominal_bauds = nominal_next;
      s.nominal_phase = phase_next;
    end
    if (!released_now) return;

    s.released = 1;
    s.estimate_valid = s.window_done && beat.index >= earliest;
    s.handoff_beat = beat.index;
    s.handoff_bidx = int'(k_next);
    s.reg_step = '0;
    s.reg_phase = '0;
    s.reg_mag = '0;
    if (s.estimate_valid) begin
      s.jump = jump_at(s, k_next);
      s.reg_step[OUS_STEP_W-1:0] = s.step_estimate[OUS_STEP_W-1:0];
      s.reg_step[OUS_AS_VALID] = 1;
      // Before beat s + 8 the start phase is not in yet, so no jump is shown
      if (beat.index >= s.start_beat + OUS_ACQ_MIN_BEATS) s.reg_phase = 32'(s.jump);
      s.reg_mag[15:0] = 16'(s.magnitude);
      s.reg_mag[OUS_AM_BLOCKS_LSB+:7] = 7'(s.accepted);
      s.reg_mag[OUS_AM_PAIRS_LSB+:6] = 6'(s.pairs);
    end
    s.reg_step[OUS_AS_HANDOFF] = s.handoff;
    s.reg_step[OUS_AS_FAIL_DEADLINE] = s.fail && s.fail_cause == Cause_deadline;
    s.reg_step[OUS_AS_FAIL_MAG] = s.fail && s.fail_cause == Cause_magnitude;
    s.reg_step[OUS_AS_FAIL_END] = s.fail && s.fail_cause == Cause_end;
    if (!s.handoff) s.jump = 0;
    beat.acq_release = 1;
    beat.acq_handoff = s.handoff;
    beat.acq_jump = s.jump;
    beat.acq_step = s.step_estimate;
    ev_write = 1;
    ev_fail = s.fail;
    ev_step = s.reg_step;
    ev_phase = s.reg_phase;
    ev_mag = s.reg_mag;
  endfunction
endclass

`endif
