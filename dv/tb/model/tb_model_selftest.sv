// Self-test of the datapath reference model against properties of the specification

module tb_model_selftest;
  import ous_model_pkg::*;

  localparam longint BeatSpan = longint'(OUS_LANES) <<< OUS_FRAC_W;
  localparam int Latency = OUS_LAT_NCO + OUS_LAT_ITP + OUS_LAT_TL + OUS_LAT_SM;
  localparam longint StepMin = 64'h4A4925;
  localparam longint StepMax = 64'hF00000;
  localparam longint Eighth = longint'(1) <<< 19;

  ous_dp_model model;
  int passed;
  int failed;

  // Inputs held by the testbench
  bit [31:0] stage[32];
  bit [31:0] sync_pattern;
  bit [31:0] sync_ctrl;
  bit [31:0] sync_window;
  bit [31:0] ta_ctrl;
  bit [31:0] dropout_ctrl;

  // Read-gate sequencer
  bit gate_previous;
  bit sector_open;

  // Event counts of a run
  int found_count;
  int miss_count;
  int hold_count;
  int step_sat_count;
  int found_bidx;
  int found_time;

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function void reset_all();
    model.reset();
    gate_previous = 0;
    sector_open = 0;
    found_count = 0;
    miss_count = 0;
    hold_count = 0;
    step_sat_count = 0;
    found_bidx = -1;
    found_time = -1;
    for (int w = 0; w < 32; w++) stage[w] = '0;
    sync_pattern = '0;
    sync_ctrl = '0;
    sync_window = '0;
    ta_ctrl = '0;
    dropout_ctrl = '0;
  endfunction

  // Zone with unit front end, identity equalizer, slicer on sign and an open loop
  function void set_zone(longint zone_step, int handoff, int kp, int ki);
    for (int w = 0; w < 32; w++) stage[w] = '0;
    stage[OUS_ZW_STEP] = zone_step[31:0];
    stage[OUS_ZW_FSE_TAP0] = 32'd256;
    stage[OUS_ZW_TARGET] = 32'd64;
    for (int g = 0; g < OUS_GEARS; g++) begin
      stage[OUS_ZW_LOOP_GAIN][OUS_ZF_GEAR_STRIDE*g+:10] = {ki[4:0], kp[4:0]};
    end
    stage[OUS_ZW_GEAR] = 32'hFFFF_FFFF;
    stage[OUS_ZW_ACQ_MODE] = (32'd1 << OUS_ZF_BYPASS) | handoff[15:0];
  endfunction

  function bit [3:0] next_flags(bit gate, bit zone_err);
    bit [3:0] flags;
    flags = '0;
    if (gate && !gate_previous) begin
      if (zone_err) begin
        flags[OUS_SF_START] = 1;
        flags[OUS_SF_END]   = 1;
        flags[OUS_SF_ZERR]  = 1;
      end else begin
        flags[OUS_SF_START] = 1;
        flags[OUS_SF_ACTIVE] = 1;
        sector_open = 1;
      end
    end else if (gate && sector_open) begin
      flags[OUS_SF_ACTIVE] = 1;
    end else if (!gate && sector_open) begin
      flags[OUS_SF_END] = 1;
      sector_open = 0;
    end
    gate_previous = gate;
    return flags;
  endfunction

  function void run_cycle(bit [47:0] adc, bit gate, bit zone_err);
    model.cycle(adc, next_flags(gate, zone_err), stage, sync_pattern, sync_ctrl, sync_window,
                ta_ctrl, dropout_ctrl);
    if (model.ev_found) begin
      found_count++;
      found_bidx = model.ev_bidx;
      found_time = model.ev_time;
    end
    if (model.ev_miss) miss_count++;
    if (model.ev_hold) hold_count++;
    if (model.ev_step_sat) step_sat_count++;
  endfunction

  function bit [47:0] pack(int sample[8]);
    bit [47:0] adc;
    for (int i = 0; i < 8; i++) adc[6*i+:6] = sample[i][5:0];
    return adc;
  endfunction

  function bit [47:0] random_adc(int amplitude);
    int sample[8];
    for (int i = 0; i < 8; i++) sample[i] = $urandom_range(2 * amplitude) - amplitude;
    return pack(sample);
  endfunction

  function bit [47:0] constant_adc(int value);
    int sample[8];
    for (int i = 0; i < 8; i++) sample[i] = value;
    return pack(sample);
  endfunction

  // Real cubic Lagrange through four points at fraction t
  function real lagrange(real xm1, real x0, real x1, real x2, real t);
    return xm1 * (-t * (t - 1.0) * (t - 2.0) / 6.0) + x0 * ((t + 1.0) * (t - 1.0) * (t - 2.0) / 2.0)
         + x1 * (-(t + 1.0) * t * (t - 2.0) / 2.0) + x2 * ((t + 1.0) * t * (t - 1.0) / 6.0);
  endfunction

  function void test_farrow();
    int x[4];
    int z;
    int zero_bad;
    int far_bad;
    int formula_bad;
    real ideal;
    real weighted;
    real direct;
    zero_bad = 0;
    far_bad = 0;
    formula_bad = 0;
    for (int trial = 0; trial < 4000; trial++) begin
      for (int i = 0; i < 4; i++) x[i] = $urandom_range(1023) - 512;
      z = ous_itp_model::farrow(x[0], x[1], x[2], x[3], 0);
      if (z != x[1]) zero_bad++;
      for (int i = 0; i < 4; i++) x[i] = $urandom_range(600) - 300;
      for (int mu = 1; mu < 64; mu++) begin
        z = ous_itp_model::farrow(x[0], x[1], x[2], x[3], mu);
        ideal = lagrange(x[0], x[1], x[2], x[3], mu / 64.0);
        if (ideal > 511.0) ideal = 511.0;
        if (ideal < -512.0) ideal = -512.0;
        if (z - ideal > 2.0 || ideal - z > 2.0) far_bad++;

        // The fixed-point formula evaluated in reals
        weighted = (-2.0 * x[0] - 3.0 * x[1] + 6.0 * x[2] - x[3]) * (16.0 * mu)
                 + (3.0 * x[0] - 6.0 * x[1] + 3.0 * x[2]) * $floor(mu * mu / 4.0) +
            (-x[0] + 3.0 * x[1] - 3.0 * x[2] + x[3]) * $floor(mu * mu * mu / 256.0);
        direct = x[1] + $floor((weighted * 683.0 + 2097152.0) / 4194304.0);
        if (direct > 511.0) direct = 511.0;
        if (direct < -512.0) direct = -512.0;
        if (real'(z) != direct) formula_bad++;
      end
    end
    check(zero_bad == 0, "Farrow at mu 0 returns x_i");
    check(far_bad == 0, "Farrow within 2 LSB of the real Lagrange cubic");
    check(formula_bad == 0, "Farrow matches its formula evaluated in reals");
  endfunction

  // Legal step for a zone step, independent of the model
  function longint clamp_step(longint zone_step);
    if (zone_step < StepMin) return StepMin;
    if (zone_step > StepMax) return StepMax;
    return zone_step;
  endfunction

  // Open-loop sectors at a constant step put baud k exactly at P_s + k S, with
  // zone steps outside the legal range clamped on the start beat. A step of
  // exactly 8/7 lies below the range and is clamped too.
  function void test_open_loop_instants();
    longint steps[7];
    longint expected_step;
    longint start_beat;
    longint start_phase;
    longint expected;
    longint actual;
    longint after;
    int checked;
    int position_bad;
    int lane_bad;
    int gap_bad;
    int start_step_bad;
    int register_bad;
    int saturated;
    int saturation_bad;
    int cycle_in_sector;
    longint first_start;
    ous_beat start_record;
    steps[0] = 24'h800000;
    steps[1] = NCO_STEP_MIN;
    steps[2] = NCO_STEP_MAX;
    steps[3] = 24'h5A3C17;
    steps[4] = 24'h400000;
    steps[5] = 24'hFFFFFF;
    steps[6] = 24'h492492;
    reset_all();
    checked = 0;
    position_bad = 0;
    lane_bad = 0;
    gap_bad = 0;
    start_step_bad = 0;
    register_bad = 0;
    saturation_bad = 0;
    start_beat = -1;
    start_phase = 0;
    for (int s = 0; s < 7; s++) begin
      set_zone(steps[s], 16'hFFFF, 0, 0);
      expected_step = clamp_step(steps[s]);
      saturated = step_sat_count;
      first_start = model.cycle_count + 7 + s;
      for (int c = 0; c < 120; c++) begin
        run_cycle(random_adc(20), c >= 7 + s && c < 67 + s, 0);
        if (model.out_sf[OUS_SF_START]) begin
          start_beat   = model.out_beat;
          start_record = model.find_beat(start_beat);
          start_phase  = start_record.nco_phase;
          if (start_record.nco_step_used != expected_step) start_step_bad++;
        end
        if (model.nco_beat == first_start + 1 && model.step != expected_step[23:0]) register_bad++;
        if (model.out_sf[OUS_SF_ACTIVE] && start_beat >= 0) begin
          cycle_in_sector = int'(model.out_beat - start_beat);
          for (int j = 0; j < int'(model.out_cnt); j++) begin
            expected = start_phase + longint'(model.out_slot_bidx[j]) * expected_step;
            actual   = longint'(cycle_in_sector) * BeatSpan + model.out_instant[j];
            if (expected != actual) position_bad++;
            if (model.out_lane[j] != int'(model.out_instant[j] >>> OUS_FRAC_W) ||
                model.out_mu[j] != int'((model.out_instant[j] >>> 16) & 63))
              lane_bad++;
            checked++;
          end
          after = start_phase + longint'(model.out_bidx + model.out_cnt) * expected_step;
          if (after < longint'(cycle_in_sector + 1) * BeatSpan) gap_bad++;
        end
      end
      if (step_sat_count - saturated != ((expected_step != steps[s]) ? 1 : 0)) saturation_bad++;
    end
    check(OUS_STEP_MAX == 24'hF00000 && OUS_STEP_MIN == 24'h4A4925,
          "step range: the include file gives 65/56 to 3.75 samples");
    check(checked > 400, "open loop: bauds were checked");
    check(position_bad == 0, "open loop: instants are P_s + k S");
    check(lane_bad == 0, "open loop: lane and mu follow the instant");
    check(gap_bad == 0, "open loop: no instant of a beat is left out");
    check(start_step_bad == 0, "zone step clamped to the legal range on the start beat");
    check(register_bad == 0, "step register holds the clamped zone step after the start beat");
    check(saturation_bad == 0, "STEP_SAT exactly once for each zone step out of range");
  endfunction

  // Random input with the loop closed at high gain. Every adjustment is
  // placed whole: the next phase is Q + A, or Q + A + T with one more
  // instant at c_n + A when that lies before the next beat.
  function void test_slot_counts();
    longint step_value;
    longint q;
    longint v;
    int checked;
    int count_bad;
    int starts;
    int applied;
    int continuity_bad;
    int extra_seen;
    int extra_bad;
    int saturated;
    int bound_bad;
    int idle_bad;
    int lane_bad;
    int length;
    int rounded;
    int sample_bad;
    ous_beat current;
    ous_beat previous;
    reset_all();
    checked = 0;
    count_bad = 0;
    starts = 0;
    applied = 0;
    continuity_bad = 0;
    extra_seen = 0;
    extra_bad = 0;
    saturated = 0;
    bound_bad = 0;
    idle_bad = 0;
    lane_bad = 0;
    sample_bad = 0;
    for (int s = 0; s < 12; s++) begin
      step_value = StepMin + $urandom_range(int'(StepMax - StepMin));
      if (s < 2) step_value = StepMin;
      set_zone(step_value, 0, $urandom_range(2), $urandom_range(6));
      length = 36 + $urandom_range(40);
      for (int c = 0; c < length + 4; c++) begin
        run_cycle(random_adc(31), c >= 2 && c < length, 0);
        if (model.nco_loop_applied) applied++;
        if (model.nco_saturated) saturated++;

        current  = model.find_beat(model.nco_beat);
        previous = model.find_beat(model.nco_beat - 1);
        if (current != null && previous != null) begin
          q = previous.nco_phase;
          for (int j = 0; j < previous.instants - previous.nco_extra; j++) q += previous.nco_step_used;
          q -= BeatSpan;
          v = q + previous.nco_adjust;
          if (previous.nco_adjust > Eighth || previous.nco_adjust < -Eighth) bound_bad++;
          if (q < 0 || q >= previous.nco_step_used) continuity_bad++;
          if (v < 0) begin
            if (!previous.nco_extra || current.nco_phase != v + previous.nco_step_used) extra_bad++;
            else extra_seen++;
          end else if (previous.nco_extra || current.nco_phase != v) continuity_bad++;
          if (!current.is_active() || current.is_start()) begin
            if (current.nco_adjust != 0 || current.nco_dstep != 0 || current.loop_applied ||
                current.nco_extra)
              idle_bad++;
          end
        end

        if (model.out_sf[OUS_SF_ACTIVE]) begin
          if (model.out_cnt < 2 || model.out_cnt > 7) count_bad++;
          if (model.out_sf[OUS_SF_START]) starts++;
          checked++;
          for (int j = 0; j < int'(model.out_cnt); j++) begin
            if (model.out_lane[j] < 0 || model.out_lane[j] > 7 ||
                (j > 0 && model.out_lane[j] <= model.out_lane[j-1]))
              lane_bad++;
            rounded = (model.out_z[j] + 2) >>> 2;
            if (rounded > 127) rounded = 127;
            if (rounded < -128) rounded = -128;
            if ($signed(
                    model.out_sample[j]
                ) != rounded || model.out_bit[j] != (model.out_z[j] >= 0))
              sample_bad++;
          end
        end
      end
    end
    for (int c = 0; c < 40; c++) run_cycle(random_adc(31), 0, 0);
    check(checked > 300 && starts == 12, "slot counts: beats were checked");
    check(count_bad == 0, "slot counts: 2 to 7 on every active beat, start beats included");
    check(lane_bad == 0, "slot counts: one instant a lane at most, in lane order");
    check(sample_bad == 0, "stream sample is z rounded and saturated, bit is its sign");
    check(applied > 100, "slot counts: the loop was closed");
    check(saturated > 0 && bound_bad == 0, "adjustments saturate to 1/8 sample");
    check(continuity_bad == 0, "next phase is Q + A when that is not negative");
    check(extra_seen > 0 && extra_bad == 0, "an adjustment before the next beat is one more instant");
    check(idle_bad == 0, "A and dS are 0 off the active beats and on the start beat");
  endfunction

  // Sectors tracking at a low step with a hot loop, each followed one to three
  // beats after its end by a start at 3.75 samples or above, and the reverse
  function void test_fast_start();
    longint step_value;
    int length;
    int gap;
    int checked;
    int count_bad;
    int fast_starts;
    int start_phase_bad;
    int pushed;
    int phase_bad;
    int applied;
    int applied_bad;
    ous_beat current;
    ous_beat previous;
    reset_all();
    checked = 0;
    count_bad = 0;
    fast_starts = 0;
    start_phase_bad = 0;
    pushed = 0;
    phase_bad = 0;
    applied = 0;
    applied_bad = 0;
    for (int s = 0; s < 60; s++) begin
      if (s % 2 == 0) begin
        step_value = StepMin + $urandom_range(24'h100000);
        set_zone(step_value, 0, 0, 12 + $urandom_range(3));
        stage[OUS_ZW_FSE_TAP0] = {6'd0, 10'd511, 6'd0, 10'd511};
        stage[OUS_ZW_TARGET] = 32'd400;
      end else begin
        step_value = (s % 4 == 1) ? 24'hF00000 : 24'hF00000 + $urandom_range(24'h0FFFFF);
        set_zone(step_value, 0, $urandom_range(1), 2 + $urandom_range(4));
      end
      length = 36 + $urandom_range(20);
      gap = 1 + (s / 2) % 3;
      for (int c = 0; c < length + gap; c++) begin
        run_cycle(random_adc(31), c < length, 0);

        current  = model.find_beat(model.nco_beat);
        previous = model.find_beat(model.nco_beat - 1);
        if (current != null && current.loop_applied) begin
          applied++;
          if (!current.is_active() || current.is_start() || current.hold) applied_bad++;
        end

        // A positive adjustment can take the next phase past T, never past T + 1/8
        if (current != null && previous != null && previous.is_active()) begin
          if (current.nco_phase >= previous.nco_step_used) pushed++;
          if (current.nco_phase >= previous.nco_step_used + Eighth) phase_bad++;
        end

        if (model.out_sf[OUS_SF_ACTIVE]) begin
          checked++;
          if (model.out_cnt < 2 || model.out_cnt > 7) count_bad++;
          if (model.out_sf[OUS_SF_START]) begin
            current = model.find_beat(model.out_beat);
            if (current.nco_step_used == StepMax) fast_starts++;
            if (current.nco_phase >= StepMax) start_phase_bad++;
          end
        end
      end
    end
    for (int c = 0; c < 40; c++) run_cycle(random_adc(31), 0, 0);
    check(fast_starts == 30 && pushed > 0 && applied > 1000,
          "fast start: sectors at 3.75 after sectors with the phase pushed past T");
    check(phase_bad == 0, "fast start: the next phase stays below T + 1/8");
    check(count_bad == 0 && checked > 2000, "fast start: 2 to 7 instants on every active beat");
    check(start_phase_bad == 0, "fast start: every start beat begins below 3.75 samples");
    check(applied_bad == 0, "loop results applied only to active beats without hold after the start");
  endfunction

  // One NCO beat of a bare interpolator model. A loop result rides on a
  // tracking source beat of the current epoch; flags as on the bus.
  function ous_beat nco_step_beat(ous_itp_model unit, bit [3:0] flags, longint adjust = 0,
                                  longint dstep = 0, bit hold = 0);
    ous_beat beat;
    ous_beat side;
    ous_beat source;
    beat = new();
    side = new();
    source = new();
    beat.sf = flags;
    beat.hold = hold;
    source.track = 1;
    source.epoch = unit.epoch;
    source.loop_adjust = adjust;
    source.loop_dstep = dstep;
    void'(unit.process(beat, side, side, source));
    return beat;
  endfunction

  function ous_beat nco_handoff_beat(ous_itp_model unit, longint jump, longint estimate);
    ous_beat beat;
    ous_beat side;
    beat = new();
    side = new();
    beat.sf = 4'b1 << OUS_SF_ACTIVE;
    beat.acq_handoff = 1;
    beat.acq_release = 1;
    beat.acq_jump = jump;
    beat.acq_step = estimate;
    void'(unit.process(beat, side, side, side));
    return beat;
  endfunction

  function ous_itp_model nco_sector(longint zone_step, bit bypass, int limit = -1);
    ous_itp_model unit;
    bit [31:0] zone[32];
    unit = new();
    for (int w = 0; w < 32; w++) zone[w] = '0;
    zone[OUS_ZW_STEP] = zone_step[31:0];
    zone[OUS_ZW_ACQ_MODE] = bypass ? (32'd1 << OUS_ZF_BYPASS) : 32'd0;
    if (limit >= 0) zone[26] = (32'd1 << 16) | 32'(limit);
    unit.capture(zone);
    return unit;
  endfunction

  // The worked example of the datapath specification, the saturation of A,
  // and an extra instant at the smallest step with the largest pull
  function void test_nco_extra();
    localparam longint Start = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    localparam longint Active = 4'b1 << OUS_SF_ACTIVE;
    ous_itp_model unit;
    ous_beat beat;
    longint a;
    int bad;

    unit = nco_sector(24'h800000, 1'b1);
    beat = nco_step_beat(unit, Start);
    check(beat.slot_cnt == 4 && unit.phase == 0, "worked example: instants 0, 2, 4, 6 and Q = 0");
    a = -209715;
    beat = nco_step_beat(unit, Active, a);
    check(beat.loop_applied && beat.slot_cnt == 5 && beat.nco_extra,
          "worked example: an adjustment of -0.05 gives a fifth instant");
    check(beat.slot_lane[4] == 7 && beat.slot_mu[4] == 60 && beat.slot_instant[4] == BeatSpan + a,
          $sformatf("worked example: fifth instant at 7.95, lane 7, mu 60 (lane %0d, mu %0d)",
                    beat.slot_lane[4], beat.slot_mu[4]));
    check(unit.phase == a + 24'h800000, "worked example: the next beat starts at 1.95");
    check(unit.bidx == 9, "worked example: the baud index counts the extra instant");

    // Adjustments beyond 1/8 sample are saturated in the NCO
    beat = nco_step_beat(unit, Active, longint'(1) <<< 25);
    check(beat.nco_adjust == Eighth - 1 && beat.nco_saturated, "A saturates to sat_20 above");
    beat = nco_step_beat(unit, Active, -(longint'(1) <<< 25));
    check(beat.nco_adjust == -Eighth && beat.nco_saturated, "A saturates to sat_20 below");
    beat = nco_step_beat(unit, Active, Eighth - 1);
    check(!beat.nco_saturated, "A within sat_20 is not flagged");

    // Smallest step, the instant before the beat end pulled back by 1/8:
    // never an eighth instant, never two in a lane
    bad = 0;
    for (longint p = 0; p < StepMin; p += 24'h01F3B1) begin
      unit = nco_sector(StepMin, 1'b1);
      beat = nco_step_beat(unit, Start);
      unit.phase = p;
      beat = nco_step_beat(unit, Active, -Eighth);
      if (beat.slot_cnt > 7 || beat.slot_cnt < 6) bad++;
      for (int j = 1; j < int'(beat.slot_cnt); j++)
        if (beat.slot_lane[j] <= beat.slot_lane[j-1]) bad++;
    end
    check(bad == 0, "at the smallest step a pull of 1/8 gives 6 or 7 instants in distinct lanes");

    // No extra instant under hold or off the active beats
    unit = nco_sector(24'h800000, 1'b1);
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, -Eighth, 0, 1'b1);
    check(!beat.loop_applied && !beat.nco_extra && beat.slot_cnt == 4 && unit.phase == 0,
          "hold: A is 0, no extra instant");
  endfunction

  // The four rows of the hand-off rule: the jump placed in the next beat
  // (m = 0), as one more instant of this beat (m = 0), too late for the
  // next beat (m = -1), and before the next beat with no lane or slot free
  // for it (m = +1, by the lane of the last instant and by a full beat).
  // Phases and jumps are in 1/16 sample unless marked.
  function void test_nco_handoff();
    localparam longint Start = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    localparam longint Sixteenth = longint'(1) <<< 18;
    ous_itp_model unit;
    ous_beat beat;
    longint step[6];
    longint phase[6];
    longint jump[6];
    longint next_phase[6];
    int count[6];
    int wrap[6];
    string what[6];
    int first_index;
    int epoch;
    what = '{"in the next beat", "one more instant (worked example)", "too late, m = -1",
             "lane taken, m = +1", "beat full, m = +1", "one more instant at 3.33"};
    step = '{32 * Sixteenth, 32 * Sixteenth, 56 * Sixteenth, 20 * Sixteenth, StepMin, 24'hD51EB8};
    phase = '{0, 5 * Sixteenth, 8 * Sixteenth, 15 * Sixteenth, 24'h066666, 24'h800000};
    jump = '{8 * Sixteenth, -8 * Sixteenth, 28 * Sixteenth, -10 * Sixteenth, -(longint'(1) <<< 21),
             -24'h600000};
    count = '{4, 5, 3, 6, 7, 3};
    wrap = '{0, 0, -1, 1, 1, 0};
    next_phase = '{8 * Sixteenth, 29 * Sixteenth, 20 * Sixteenth, 17 * Sixteenth,
                   24'h066666 + 7 * StepMin - BeatSpan - (longint'(1) <<< 21) + StepMin,
                   24'h800000 + 3 * 24'hD51EB8 - BeatSpan - 24'h600000};
    for (int k = 0; k < 6; k++) begin
      unit = nco_sector(step[k], 1'b0);
      beat = nco_step_beat(unit, Start);
      unit.phase = phase[k];
      first_index = unit.bidx;
      epoch = unit.epoch;
      beat = nco_handoff_beat(unit, jump[k], step[k]);
      check(beat.nco_wrap == wrap[k] && beat.slot_cnt == count[k] && unit.phase == next_phase[k],
            $sformatf("hand-off %s: m %0d, n %0d, next phase %0d (expected %0d, %0d, %0d)", what[k],
                      beat.nco_wrap, beat.slot_cnt, unit.phase, wrap[k], count[k], next_phase[k]));
      check(unit.bidx == first_index + count[k] + wrap[k],
            $sformatf("hand-off %s: the baud index adds n + m", what[k]));
      check(unit.step == step[k] && unit.reference == step[k] && unit.epoch == (epoch + 1) % 16,
            $sformatf("hand-off %s: S and S_0 take S_a, and the epoch steps", what[k]));
      if (beat.nco_extra)
        check(beat.slot_instant[count[k]-1] == phase[k] + (count[k] - 1) * step[k] + jump[k],
              $sformatf("hand-off %s: the extra instant is c_n + J", what[k]));
    end

    // The worked example's extra instant: 7.8125 in lane 7
    unit = nco_sector(32 * Sixteenth, 1'b0);
    beat = nco_step_beat(unit, Start);
    unit.phase = 5 * Sixteenth;
    beat = nco_handoff_beat(unit, -8 * Sixteenth, 32 * Sixteenth);
    check(beat.nco_extra && beat.slot_lane[4] == 7 && beat.slot_mu[4] == 52,
          $sformatf("hand-off: extra instant in lane 7 at mu 52 (lane %0d, mu %0d)", beat.slot_lane[4],
                    beat.slot_mu[4]));
  endfunction

  // Frequency limit around S_0: both directions, with STEP_SAT at once, hold,
  // the limit disabled, and S_0 taken again on the next start
  function void test_freq_limit();
    localparam longint Start = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    localparam longint Active = 4'b1 << OUS_SF_ACTIVE;
    ous_itp_model unit;
    ous_beat beat;
    bit clamped;

    unit = nco_sector(24'h800000, 1'b1, 'h100);
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, 0, 'h80);
    beat = nco_step_beat(unit, Active, 0, 'h80);
    check(unit.step == 24'h800100 && !beat.nco_freq_lim, "limit: updates up to S_0 + L pass");
    beat = nco_step_beat(unit, Active, 0, 'h80);
    check(unit.step == 24'h800100 && beat.nco_freq_lim && !beat.nco_step_sat,
          "limit: an update past S_0 + L is held there and flagged");
    beat = nco_step_beat(unit, Active, 0, 0, 1'b1);
    check(unit.step == 24'h800100 && !beat.nco_freq_lim, "limit: hold leaves S as it is");
    beat = nco_step_beat(unit, Active, 0, -'h300);
    check(unit.step == 24'h7FFF00 && beat.nco_freq_lim, "limit: an update below S_0 - L is held there");
    beat = nco_step_beat(unit, Active, 0, 0);
    check(unit.step == 24'h7FFF00 && !beat.nco_freq_lim, "limit: no update, no flag");

    // Limit and legal range in one update
    unit = nco_sector(24'hF00000, 1'b1, 'h1000);
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, 0, 'h2000);
    check(unit.step == 24'hF00000 && beat.nco_freq_lim && beat.nco_step_sat,
          "limit: FREQ_LIM and STEP_SAT raised by one update");

    // Enable clear: the same update passes
    unit = nco_sector(24'h800000, 1'b1);
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, 0, 'h4000);
    check(unit.step == 24'h804000 && !beat.nco_freq_lim, "limit: disabled, the step follows the loop");

    // The next start takes S_0 from its own zone step
    unit = nco_sector(24'h800000, 1'b1, 'h10);
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, 0, 'h40);
    check(unit.step == 24'h800010, "limit: first sector held at S_0 + L");
    unit.zone_step = 24'h700000;
    beat = nco_step_beat(unit, Start);
    beat = nco_step_beat(unit, Active, 0, -'h40);
    check(unit.reference == 24'h700000 && unit.step == 24'h6FFFF0 && beat.nco_freq_lim,
          "limit: S_0 is the zone step of the new start");
    check(unit.loaded_step(clamped) == 24'h700000 && !clamped, "limit: start beat loads unclamped");
  endfunction

  // Zero input keeps the closed loop still; random input moves it
  function void test_zero_input(bit zero);
    longint start_beat;
    longint start_phase;
    longint step_value;
    int applied;
    int moved;
    int position_bad;
    int step_bad;
    ous_beat start_record;
    reset_all();
    for (int c = 0; c < 4; c++) run_cycle(constant_adc(0), 0, 0);
    step_value = 24'h6A0F31;
    set_zone(step_value, 0, 0, 0);
    applied = 0;
    moved = 0;
    position_bad = 0;
    step_bad = 0;
    start_beat = -1;
    start_phase = 0;
    for (int c = 0; c < 160; c++) begin
      run_cycle(zero ? constant_adc(0) : random_adc(31), c >= 3 && c < 100, 0);
      if (model.nco_loop_applied) begin
        applied++;
        if (model.nco_adjust != 0 || model.nco_dstep != 0) moved++;
      end
      if (model.out_sf[OUS_SF_START]) begin
        start_beat   = model.out_beat;
        start_record = model.find_beat(start_beat);
        start_phase  = start_record.nco_phase;
      end
      if (model.out_sf[OUS_SF_ACTIVE] && start_beat >= 0) begin
        for (int j = 0; j < int'(model.out_cnt); j++) begin
          if (start_phase + longint'(model.out_slot_bidx[j]) * step_value !=
              longint'(model.out_beat - start_beat) * BeatSpan + model.out_instant[j])
            position_bad++;
        end
        if (model.find_beat(model.out_beat).nco_step_used != step_value) step_bad++;
      end
    end
    if (zero) begin
      check(applied > 80, "zero input: loop results were applied");
      check(moved == 0, "zero input: A and dS stay 0");
      check(position_bad == 0, "zero input: instants stay at P_s + k S");
      check(step_bad == 0, "zero input: step stays at the zone step");
      check(step_sat_count == 0, "zero input: no step clamp from reset on");
    end else begin
      check(applied > 80 && moved > 0, "random input: the closed loop moves");
      check(position_bad > 0, "random input: instants leave P_s + k S");
    end
  endfunction

  // First applied loop result comes exactly OUS_LAT_LOOP beats after hand-off,
  // also when a sector starts while results of the previous one are in flight
  function void test_loop_delay();
    longint first_applied[2];
    int sector;
    int value_bad;
    ous_beat source;
    reset_all();
    set_zone(24'h700000, 0, 3, 8);
    first_applied[0] = -1;
    first_applied[1] = -1;
    value_bad = 0;
    for (int c = 0; c < 120; c++) begin
      run_cycle(random_adc(25), (c >= 5 && c < 40) || (c >= 41 && c < 80), 0);
      if (model.nco_loop_applied) begin
        sector = (model.nco_beat < 41) ? 0 : 1;
        if (first_applied[sector] < 0) first_applied[sector] = model.nco_beat;
        source = model.find_beat(model.nco_beat - OUS_LAT_LOOP);
        if (source == null || ous_sat(source.loop_adjust, 20) != model.nco_adjust ||
            source.loop_dstep != model.nco_dstep)
          value_bad++;
      end
    end
    check(first_applied[0] == 5 + OUS_LAT_LOOP,
          "loop delay: first result applied 9 beats after hand-off");
    check(first_applied[1] == 41 + OUS_LAT_LOOP,
          "loop delay: results of the previous sector are discarded");
    check(value_bad == 0, "loop delay: the NCO applies the result of beat t-9");
  endfunction

  // Equalizer against a direct convolution of the whole FE output sequence
  function void test_equalizer();
    ous_fse_model unit;
    ous_beat beat;
    bit [31:0] zone[32];
    int taps[16];
    int v[400];
    longint acc;
    longint expected;
    int wrong;
    unit = new();
    beat = new();
    for (int w = 0; w < 32; w++) zone[w] = '0;
    for (int m = 0; m < 16; m++) begin
      taps[m] = $urandom_range(1023) - 512;
      if (m % 2 == 0) zone[OUS_ZW_FSE_TAP0+m/2][9:0] = taps[m][9:0];
      else zone[OUS_ZW_FSE_TAP0+m/2][25:16] = taps[m][9:0];
    end
    for (int n = 0; n < 400; n++) v[n] = $urandom_range(255) - 128;
    wrong = 0;
    for (int b = 0; b < 50; b++) begin
      beat.clear(b);
      if (b == 10) begin
        beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
        unit.capture(zone);
      end
      for (int i = 0; i < 8; i++) beat.fe_v[i] = v[8*b+i];
      unit.process(beat);
      for (int i = 0; i < 8; i++) begin
        acc = 0;
        if (b >= 10) begin
          for (int m = 0; m < 16; m++) if (8 * b + i - m >= 0) acc += taps[m] * v[8*b+i-m];
        end
        expected = (acc + 128) >>> 8;
        if (expected > 511) expected = 511;
        if (expected < -512) expected = -512;
        if (beat.fse_y[i] != expected) wrong++;
      end
    end
    check(wrong == 0, "equalizer: new taps on the whole start beat, history kept");
  endfunction

  // Dropout flags from the beat that completes the count until the first healthy beat
  function void test_dropout();
    ous_beat record;
    int hold_bad;
    bit expected;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    dropout_ctrl = (32'd3 << 16) | 32'd200;
    for (int c = 0; c < 50; c++) begin
      run_cycle((c >= 20 && c < 26) || (c >= 30 && c < 32) ? constant_adc(1) : constant_adc(9),
                c >= 5, 0);
    end
    hold_bad = 0;
    for (int b = 15; b < 40; b++) begin
      record   = model.find_beat(b);
      expected = (b >= 22 && b < 26);
      if (record == null || record.hold != expected || record.defect != expected) hold_bad++;
    end
    check(hold_bad == 0, "dropout: defect from the third low beat to the last");
  endfunction

  // Raised cosine with a roll-off of 0.5, period in samples
  function real raised_cosine(real t, real period);
    real x;
    real pi;
    pi = 3.141592653589793;
    x  = t / period;
    if (x == 0.0) return 1.0;
    if ((1.0 - x * x) < 1.0e-9 && (1.0 - x * x) > -1.0e-9) return 0.0;
    return ($sin(pi * x) / (pi * x)) * $cos(pi * 0.5 * x) / (1.0 - x * x);
  endfunction

  // Clean readback at a baud period of 2.3 samples, zone step 400 ppm off and a
  // phase offset of 0.37 T. The closed loop must pull the instants onto the
  // bauds; the open loop, as a control, must not.
  function void test_lock(bit closed);
    localparam int Bauds = 4000;
    localparam int First = 10;
    localparam int Last = 1150;
    real period;
    real offset;
    real signal;
    real time_now;
    real baud_position;
    real error;
    real square_sum;
    int measured;
    int nearest;
    int quantized;
    bit symbols[Bauds];
    bit [47:0] adc;
    reset_all();
    period = 2.3;
    offset = 0.37 * period;
    set_zone(longint'(period * (1.0 + 400.0e-6) * 4194304.0), closed ? 0 : 16'hFFFF, 7, 6);
    stage[OUS_ZW_TARGET] = 32'd100;
    for (int k = 0; k < Bauds; k++) symbols[k] = $urandom_range(1);
    square_sum = 0.0;
    measured   = 0;
    for (int c = 0; c < Last + 50; c++) begin
      for (int i = 0; i < 8; i++) begin
        time_now = (c - First) * 8.0 + i;
        nearest  = int'($floor((time_now - offset) / period));
        signal   = 0.0;
        for (int k = nearest - 8; k <= nearest + 8; k++) begin
          if (k >= 0 && k < Bauds)
            signal += (symbols[k] ? 25.0 : -25.0) * raised_cosine(
                time_now - offset - k * period, period
            );
        end
        quantized = int'($floor(signal + 0.5));
        if (quantized > 31) quantized = 31;
        if (quantized < -32) quantized = -32;
        adc[6*i+:6] = quantized[5:0];
      end
      run_cycle(adc, c >= First && c < Last, 0);
      if (model.out_sf[OUS_SF_ACTIVE] && model.out_beat > (First + Last) / 2) begin
        for (int j = 0; j < int'(model.out_cnt); j++) begin
          baud_position = ((model.out_beat - First) * 8.0 + model.out_instant[j] / 4194304.0
                           - offset) / period;
          error = baud_position - $floor(baud_position + 0.5);
          square_sum += error * error;
          measured++;
        end
      end
    end
    if (closed) begin
      check(measured > 1000 && $sqrt(square_sum / measured) < 0.02,
            "clean readback: closed loop locks within 2% T RMS");
    end else begin
      check(measured > 1000 && $sqrt(square_sum / measured) > 0.1,
            "clean readback: open loop drifts past 10% T RMS");
    end
  endfunction

  // A start beat and an end beat leave exactly Latency cycles after entering
  function void test_latency();
    int start_cycle;
    int end_cycle;
    int seen_start;
    int seen_end;
    int wrong;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    start_cycle = 11;
    end_cycle = 29;
    seen_start = -1;
    seen_end = -1;
    wrong = 0;
    for (int c = 0; c < 80; c++) begin
      run_cycle(random_adc(10), c >= start_cycle && c < end_cycle, 0);
      if (model.out_sf[OUS_SF_START]) begin
        if (seen_start >= 0) wrong++;
        seen_start = c;
      end
      if (model.out_sf[OUS_SF_END]) begin
        if (seen_end >= 0) wrong++;
        seen_end = c;
      end
    end
    check(Latency == 35, "latency: the include files give 35 cycles");
    check(seen_start == start_cycle + 35, "latency: start beat after exactly 35 cycles");
    check(seen_end == end_cycle + 35, "latency: end beat after exactly 35 cycles");
    check(wrong == 0, "latency: one start and one end on the bus");
  endfunction

  // Sync mark planted at baud position, with mu 0 everywhere at a step of 2
  function void run_sync_case(int position, int flips, int tolerance, bit expect_found, int first,
                              int length, string what);
    localparam int Bauds = 160;
    bit planted[Bauds];
    bit [31:0] mark;
    int sample[8];
    int baud;
    int verdicts;
    int verdict_found;
    int verdict_miss;
    int stream_bad;
    int bauds_seen;
    int miss_place;
    longint miss_beat;
    longint start_phase;
    ous_beat start_record;

    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    mark = 32'hB5E3_1C96;
    sync_pattern = mark;
    sync_ctrl = (32'(tolerance) << OUS_SYNC_TOL_LSB) | 32'd1;
    sync_window = (32'(length) << 16) | 32'(first);
    for (int k = 0; k < Bauds; k++) planted[k] = $urandom_range(1);
    for (int i = 0; i < 32; i++) planted[position-i] = mark[i];
    for (int i = 0; i < flips; i++) planted[position-3*i-1] = !planted[position-3*i-1];

    verdicts = 0;
    verdict_found = 0;
    verdict_miss = 0;
    stream_bad = 0;
    bauds_seen = 0;
    miss_place = 0;
    miss_beat = -1;
    start_phase = -1;
    for (int c = 0; c < 5 + Bauds / 4 + 50; c++) begin
      for (int i = 0; i < 8; i++) begin
        baud = (c - 5) * 4 + i / 2;
        sample[i] = 0;
        if (i % 2 == 0 && baud >= 0 && baud < Bauds) sample[i] = planted[baud] ? 20 : -20;
      end
      run_cycle(pack(sample), c >= 5 && c < 5 + Bauds / 4, 0);

      // A miss must come with the beat that brings the baud count to the end
      // of the window, or with the end beat when the window never closed
      if (model.ev_miss) miss_beat = c - (OUS_LAT_NCO + OUS_LAT_ITP + OUS_LAT_TL);
      if (model.out_beat == miss_beat) begin
        if (model.out_sf[OUS_SF_ACTIVE] && model.out_bidx < first + length &&
            model.out_bidx + int'(model.out_cnt) >= first + length)
          miss_place++;
        if (model.out_sf[OUS_SF_END] && bauds_seen < first + length) miss_place++;
      end
      if (model.out_sf[OUS_SF_ACTIVE]) bauds_seen += int'(model.out_cnt);

      if (model.out_sf[OUS_SF_START]) begin
        start_record = model.find_beat(model.out_beat);
        start_phase  = start_record.nco_phase;
      end
      if (model.out_sf[OUS_SF_ACTIVE]) begin
        for (int j = 0; j < int'(model.out_cnt); j++) begin
          baud = model.out_slot_bidx[j];
          if (baud >= Bauds || $signed(
                  model.out_sample[j]
              ) != (planted[baud] ? 20 : -20) || model.out_bit[j] != planted[baud])
            stream_bad++;
        end
      end
      if (model.out_sf[OUS_SF_END]) begin
        verdicts++;
        verdict_found = model.out_sync_found;
        verdict_miss  = model.out_sync_miss;
      end
    end
    check(start_phase == 0, {what, ": first sector after reset starts at phase 0"});
    check(stream_bad == 0, {what, ": stream samples and bits follow the ADC"});
    check(verdicts == 1, {what, ": one end beat"});
    if (expect_found) begin
      check(found_count == 1 && miss_count == 0 && verdict_found && !verdict_miss, {
            what, ": mark found"});
      check(found_bidx == position && found_time == 128 * position, {
            what, ": stamp is the baud index and timestamp of the last bit"});
    end else begin
      check(found_count == 0 && miss_count == 1 && !verdict_found && verdict_miss, {
            what, ": sync miss"});
      check(miss_place == 1, {what, ": miss decided when the window closes or on the end beat"});
    end
  endfunction

  function void test_sync();
    run_sync_case(41, 0, 0, 1, 41, 24, "sync at the first window position");
    run_sync_case(64, 0, 0, 1, 41, 24, "sync at the last window position");
    run_sync_case(40, 0, 0, 0, 41, 24, "sync one baud before the window");
    run_sync_case(65, 0, 0, 0, 41, 24, "sync one baud after the window");
    run_sync_case(50, 2, 2, 1, 41, 24, "sync with two errors at tolerance 2");
    run_sync_case(50, 2, 1, 0, 41, 24, "sync with two errors at tolerance 1");
    run_sync_case(155, 0, 0, 1, 150, 40, "sync in a window cut by the sector end");
    run_sync_case(100, 0, 0, 0, 150, 40, "sync window open at the sector end");
    run_sync_case(100, 0, 0, 0, 170, 40, "sync window after the sector end");
  endfunction

  // Worked example: g0 100, g1 50, g2 -20 on z = -60, -20, 40, 0
  function void test_slicer();
    ous_tl_model unit;
    ous_beat beat;
    bit [31:0] zone[32];
    int z[4];
    z[0] = -60;
    z[1] = -20;
    z[2] = 40;
    z[3] = 0;
    unit = new();
    beat = new();
    for (int w = 0; w < 32; w++) zone[w] = '0;
    zone[OUS_ZW_TARGET] = {2'b00, 10'(-20), 10'(50), 10'(100)};
    zone[OUS_ZW_LOOP_GAIN] = {2'b00, 5'd2, 5'd1, 5'd12, 5'd3, 5'd10, 5'd4};
    zone[OUS_ZW_GEAR] = {16'd200, 16'd100};
    unit.capture(zone);

    beat.clear(0);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    beat.slot_cnt = 4;
    for (int j = 0; j < 4; j++) beat.slot_z[j] = z[j];
    beat.epoch = 3;
    unit.process(beat);
    check(!beat.slot_bit[0] && beat.slot_bit[1] && !beat.slot_bit[2] && beat.slot_bit[3],
          "slicer: decisions of the worked example");
    check(
        beat.slot_ideal[0] == -130 && beat.slot_ideal[1] == 70 && beat.slot_ideal[2] == -30 &&
          beat.slot_ideal[3] == 30,
        "slicer: ideal samples of the worked example");
    check(beat.ted_sum == 121, "detector: sum of the worked example");
    check(beat.gear == 0 && beat.loop_adjust == 121 * 65536 / 16 && beat.loop_dstep == 7,
          "loop filter: gear 0 shifts");

    // Next beat in gear 1 and a new epoch, so its first baud pairs with nothing
    beat.clear(1);
    beat.sf = 4'b1 << OUS_SF_ACTIVE;
    beat.slot_cnt = 2;
    beat.slot_z[0] = 100;
    beat.slot_z[1] = 100;
    beat.bidx = 150;
    beat.epoch = 4;
    unit.process(beat);
    // a: th 50 - 20 = 30, so +1 twice; d = 100 + 50 + 20 = 170 then 100 + 50 - 20 = 130
    check(beat.slot_ideal[0] == 170 && beat.slot_ideal[1] == 130,
          "slicer: decisions carry across beats");
    check(beat.ted_sum == ((100 * 170 - 100 * 130) >>> 6), "detector: pair across epochs left out");
    check(
        beat.gear == 1 && beat.loop_adjust == (((100 * 170 - 100 * 130) >>> 6) * 65536) >>> 3
          && beat.loop_dstep == ((((100 * 170 - 100 * 130) >>> 6) * 64) >>> 12),
        "loop filter: gear 1 shifts");

    // Gear 2 on a sum of 3142144 >>> 6, which saturates
    zone[OUS_ZW_TARGET] = {2'b00, 10'd511, 10'(-512), 10'd511};
    unit.capture(zone);
    beat.clear(2);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    beat.slot_cnt = 7;
    for (int j = 0; j < 7; j++) beat.slot_z[j] = (j % 4 < 2) ? 511 : -512;
    beat.bidx  = 300;
    beat.epoch = 5;
    unit.process(beat);
    check(beat.gear == 2 && beat.ted_sum == 32767, "detector: sum saturates to 16 bits");
    check(beat.loop_adjust == 33554431 && beat.loop_dstep == 32767,
          "loop filter: A and dS saturate to 26 and 16 bits");
  endfunction

  // Stamp of a mark with a fractional instant and a sample index about to wrap
  function void test_sync_stamp();
    ous_sm_model unit;
    ous_beat beat;
    unit = new();
    beat = new();
    unit.capture(32'h0000_0001, 32'h0000_0001, 32'h0008_0000);
    beat.clear(0);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    beat.slot_cnt = 3;
    beat.slot_bit[2] = 1;
    beat.slot_lane[2] = 6;
    beat.slot_mu[2] = 37;
    beat.bidx = 0;
    beat.sidx = 16'hFFF8;
    unit.process(beat);
    check(
        unit.ev_found && unit.ev_bidx == 2 &&
          unit.ev_time == (((32'hFFF8 + 6) * 64 + 37) & 32'h3F_FFFF),
        "sync: stamp of a fractional instant near the sample index wrap");
    beat.clear(1);
    beat.sf = (4'b1 << OUS_SF_ACTIVE);
    beat.slot_cnt = 3;
    beat.slot_bit[0] = 1;
    beat.slot_lane[0] = 1;
    beat.bidx = 3;
    beat.sidx = 0;
    unit.process(beat);
    check(!unit.ev_found && !unit.ev_miss, "sync: one mark a sector");
    beat.clear(2);
    beat.sf = (4'b1 << OUS_SF_END);
    unit.process(beat);
    check(beat.sync_found && !beat.sync_miss && !unit.ev_miss, "sync: verdict on the end beat");
  endfunction

  // DC update reaches the third beat after it; a gain load is used at once
  function void test_front_end();
    ous_beat record;
    int values[6];
    int expected;
    longint gain_acc;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    stage[OUS_ZW_FE_CTRL] = (32'd1 << OUS_ZF_DC_EN) | (32'd3 << OUS_ZF_KDC_LSB);
    for (int c = 0; c < 20; c++) run_cycle(constant_adc(10), c >= 5, 0);
    for (int k = 0; k < 6; k++) begin
      record = model.find_beat(4 + k);
      values[k] = (record == null) ? -1 : record.fe_v[0];
    end
    check(values[0] == 40 && values[1] == 40 && values[2] == 40 && values[3] == 40,
          "front end: DC update not seen before the third beat");
    check(values[4] == 38, "front end: DC update of the start beat applies to beat b+3");

    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    stage[OUS_ZW_FE_CTRL] = (32'd1 << OUS_ZF_GAIN_LOAD) | (32'd1 << OUS_ZF_GAIN_EN) |
                            (32'd4 << OUS_ZF_KGAIN_LSB) | 32'd50;
    stage[OUS_ZW_FE_GAIN] = 32'h180;
    for (int c = 0; c < 20; c++) run_cycle(constant_adc(10), c >= 5, 0);
    for (int k = 0; k < 5; k++) begin
      record = model.find_beat(4 + k);
      values[k] = (record == null) ? -1 : record.fe_v[0];
    end
    gain_acc = (longint'(32'h180) << 8) + (((8 * 50 - 8 * 60) * 256) >>> 4);
    expected = int'((160 * (gain_acc >> 8) + 512) >>> 10);
    check(values[0] == 40 && values[1] == 60 && values[2] == 60 && values[3] == 60,
          "front end: loaded gain is used from the start beat");
    check(values[4] == expected, "front end: gain update of the start beat applies to beat b+3");
  endfunction

  // Asperity hold with hangover, and coasting NCO
  function void test_hold();
    ous_beat record;
    int hold_bad;
    int coast_bad;
    reset_all();
    set_zone(24'h7A0000, 0, 1, 2);
    ta_ctrl = (32'd3 << 16) | 32'd100;
    for (int c = 0; c < 90; c++) begin
      run_cycle(c == 30 ? constant_adc(31) : random_adc(2), c >= 5 && c < 60, 0);
    end
    hold_bad  = 0;
    coast_bad = 0;
    for (int b = 26; b < 40; b++) begin
      record = model.find_beat(b);
      if (record == null || record.hold != (b >= 30 && b <= 34)) hold_bad++;
      if (record != null && record.hold &&
          (record.nco_adjust != 0 || record.nco_dstep != 0 || record.loop_applied ||
           record.nco_step_next != record.nco_step_used))
        coast_bad++;
    end
    check(hold_bad == 0, "hold: asperity beat, its neighbour and three hangover beats");
    check(hold_count == 5, "hold: one event per active beat with hold");
    check(coast_bad == 0, "hold: NCO coasts with A and dS at 0 and S frozen");
  endfunction

  // Zone-error sector carries no bauds and no sync verdict
  function void test_zone_error();
    int zone_error_seen;
    int bauds;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    sync_ctrl = 32'd1;
    sync_window = 32'h0010_0000;
    zone_error_seen = 0;
    bauds = 0;
    for (int c = 0; c < 70; c++) begin
      run_cycle(random_adc(20), c >= 4 && c < 12, 1);
      if (model.out_sf == ((4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_END) | (4'b1 << OUS_SF_ZERR)))
        zone_error_seen++;
      if (model.out_sf[OUS_SF_ACTIVE] || model.out_sf[OUS_SF_END] && !model.out_sf[OUS_SF_ZERR])
        zone_error_seen += 100;
      bauds += int'(model.out_cnt);
    end
    check(zone_error_seen == 1, "zone error: one start-end beat and nothing else");
    check(bauds == 0, "zone error: no bauds");
    check(found_count == 0 && miss_count == 0, "zone error: no sync verdict");
  endfunction

  // After reset the step is 2.0 and the phase and epoch are 0. A read
  // gate already high at reset opens a zone-error sector that moves none of them.
  function void test_reset_state();
    ous_beat record;
    int register_bad;
    int state_bad;
    int start_bad;
    int starts;
    reset_all();
    check(model.step == OUS_STEP_RESET && OUS_STEP_RESET == 24'h800000,
          "reset: step register at 2.0");

    // Zone step out of range, which the zone-error sector must not load
    set_zone(24'h100000, 16'hFFFF, 0, 0);
    register_bad = 0;
    state_bad = 0;
    start_bad = 0;
    starts = 0;
    for (int c = 0; c < 60; c++) begin
      run_cycle(random_adc(20), c < 12, 1);
      if (model.step != OUS_STEP_RESET) register_bad++;
    end
    for (int b = 0; b <= 60 - 1 - OUS_LAT_NCO; b++) begin
      record = model.find_beat(b);
      if (record == null || record.nco_phase != 0 || record.nco_extra != 0 ||
          record.nco_step_used != OUS_STEP_RESET || record.nco_step_next != OUS_STEP_RESET ||
          record.epoch != 0 || record.slot_cnt != 0)
        state_bad++;
    end
    record = model.find_beat(0);
    check(record != null && record.is_zone_err(), "reset: a gate high at reset is a zone error");
    check(register_bad == 0, "reset: step register stays at 2.0 through a zone-error sector");
    check(state_bad == 0, "reset: phase and epoch 0 and step 2.0 until the first start");

    // First real sector
    set_zone(24'h6A0000, 16'hFFFF, 0, 0);
    for (int c = 60; c < 140; c++) begin
      run_cycle(random_adc(20), c >= 70 && c < 100, 0);
      if (model.out_sf[OUS_SF_START]) begin
        starts++;
        record = model.find_beat(model.out_beat);
        if (record.epoch != 1 || record.nco_phase != 0 || record.sidx != 0 || record.bidx != 0)
          start_bad++;
      end
    end
    check(starts == 1 && start_bad == 0, "reset: first sector has epoch 1 and starts at phase 0");
    check(step_sat_count == 0, "reset: no STEP_SAT before or after the first sector");
  endfunction

  // A zone-error beat between two sectors changes no epoch, index or step at
  // the NCO, even with an out-of-range zone step staged
  function void test_zone_error_between();
    ous_beat record;
    ous_beat previous;
    int zone_error_beats;
    int zone_error_bad;
    int second_bad;
    int first_epoch;
    bit gate;
    reset_all();
    set_zone(24'h6A0000, 16'hFFFF, 0, 0);
    zone_error_beats = 0;
    zone_error_bad = 0;
    second_bad = 0;
    first_epoch = -1;
    for (int c = 0; c < 150; c++) begin
      if (c == 46) stage[OUS_ZW_STEP] = 32'hFFFFFF;
      if (c == 80) stage[OUS_ZW_STEP] = 32'h700000;
      gate = (c >= 5 && c < 45) || (c >= 47 && c < 50) || (c >= 80 && c < 110);
      run_cycle(random_adc(20), gate, c >= 47 && c < 50);
      record = model.find_beat(model.nco_beat);
      previous = model.find_beat(model.nco_beat - 1);
      if (record != null && previous != null) begin
        if (model.nco_beat == 5) first_epoch = record.epoch;
        if (record.is_zone_err()) begin
          zone_error_beats++;
          if (record.epoch != first_epoch || record.sidx != (previous.sidx + 8) % 65536 ||
              record.bidx != previous.bidx + int'(previous.slot_cnt) || record.track ||
              record.nco_step_used != 24'h6A0000 || record.nco_step_next != 24'h6A0000 ||
              record.slot_cnt != 0 || model.ev_step_sat)
            zone_error_bad++;
        end
        if (model.nco_beat == 80 && (record.epoch != (first_epoch + 1) % 16 ||
                                     record.sidx != 0 || record.nco_step_used != 24'h700000))
          second_bad++;
      end
    end
    check(zone_error_beats == 1 && zone_error_bad == 0,
          "zone error: no epoch, index or step change at the NCO");
    check(first_epoch >= 0 && second_bad == 0, "zone error: next sector takes the next epoch");
    check(step_sat_count == 0, "zone error: an out-of-range zone step is not loaded");
  endfunction

  // Slicer and sync state are kept across a zone-error beat
  function void test_zone_error_units();
    ous_tl_model slicer;
    ous_sm_model sync;
    ous_beat beat;
    bit [31:0] zone[32];
    slicer = new();
    sync = new();
    beat = new();
    for (int w = 0; w < 32; w++) zone[w] = '0;
    zone[OUS_ZW_TARGET] = {2'b00, 10'(-20), 10'(50), 10'(100)};
    slicer.capture(zone);
    sync.capture(32'h0000_0003, 32'h0000_0001, 32'h0100_0000);

    beat.clear(0);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    beat.slot_cnt = 2;
    beat.slot_z[0] = 100;
    beat.slot_z[1] = 100;
    beat.epoch = 1;
    slicer.process(beat);
    sync.process(beat);
    check(beat.slot_bit[0] && beat.slot_bit[1] && sync.ev_found,
          "zone error units: first sector decides +1 twice and finds the mark");

    beat.clear(1);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_END) | (4'b1 << OUS_SF_ZERR);
    beat.epoch = 1;
    slicer.process(beat);
    sync.process(beat);
    check(!beat.sync_found && !beat.sync_miss && !sync.ev_miss,
          "zone error units: no verdict on a zone-error beat");

    // th = 50 - 20 = 30, so z = 10 gives -1 and d = -100 + 50 - 20 = -70. The
    // pair with the last baud (z 100, d 170) gives (10 * 170 + 100 * 70) >>> 6.
    beat.clear(2);
    beat.sf = 4'b1 << OUS_SF_ACTIVE;
    beat.slot_cnt = 1;
    beat.slot_z[0] = 10;
    beat.bidx = 2;
    beat.epoch = 1;
    slicer.process(beat);
    sync.process(beat);
    check(!beat.slot_bit[0] && beat.slot_ideal[0] == -70 && beat.ted_sum == 135,
          "zone error units: slicer history and detector pairing kept");

    beat.clear(3);
    beat.sf = 4'b1 << OUS_SF_END;
    sync.process(beat);
    check(beat.sync_found && !beat.sync_miss, "zone error units: mark kept to the end beat");
  endfunction

  // Window compares on the 16-bit baud index near its wrap
  function void test_sync_wrap();
    ous_sm_model unit;
    ous_beat beat;
    unit = new();
    beat = new();

    // Window 65530 to 65539. The mark completes on baud 65537, which is index 1.
    unit.capture(32'h0000_0001, 32'h0000_0001, {16'd10, 16'd65530});
    beat.clear(0);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    unit.process(beat);
    beat.clear(1);
    beat.sf = 4'b1 << OUS_SF_ACTIVE;
    beat.slot_cnt = 7;
    beat.slot_bit[4] = 1;
    beat.bidx = 65533;
    unit.process(beat);
    check(!unit.ev_found && unit.ev_miss,
          "sync wrap: a wrapped index is outside the window, which closes on this beat");

    // Same window, mark completing on baud 65534
    beat.clear(2);
    beat.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
    unit.process(beat);
    beat.clear(3);
    beat.sf = 4'b1 << OUS_SF_ACTIVE;
    beat.slot_cnt = 7;
    beat.slot_bit[1] = 1;
    beat.bidx = 65533;
    unit.process(beat);
    check(unit.ev_found && unit.ev_bidx == 65534 && !unit.ev_miss,
          "sync wrap: mark inside the window before the wrap");
  endfunction

  // Gain of a sector that starts one beat after the previous one ends. Beat
  // b uses the gain after the updates of beats up to b-3. A load at start
  // beat s replaces the update of beat s-3, and later updates add to it.
  function void test_gain_load_gap();
    localparam int Beats = 40;
    localparam int FirstStart = 5;
    localparam int SecondStart = 16;
    longint gain_acc;
    longint increment[Beats];
    int load_only;
    int v;
    int expected[Beats];
    int wrong;
    bit active;
    ous_beat record;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    stage[OUS_ZW_FE_CTRL] = (32'd1 << OUS_ZF_GAIN_LOAD) | (32'd1 << OUS_ZF_GAIN_EN) |
                            (32'd3 << OUS_ZF_KGAIN_LSB) | 32'd200;
    stage[OUS_ZW_FE_GAIN] = 32'h180;

    // Gain recurrence at a constant ADC code of 10 (u = 160)
    gain_acc = 20'h10000;
    for (int b = 0; b < Beats; b++) begin
      if (b >= 3) gain_acc += increment[b-3];
      if (gain_acc < 0) gain_acc = 0;
      if (gain_acc > 20'hFFFFF) gain_acc = 20'hFFFFF;
      if (b == FirstStart) gain_acc = 32'h180 << 8;
      if (b == SecondStart) gain_acc = 32'h0C0 << 8;
      v = int'((160 * (gain_acc >> 8) + 512) >>> 10);
      if (v > 127) v = 127;
      expected[b] = v;
      active = (b >= FirstStart && b < SecondStart - 1) || b >= SecondStart;
      increment[b] = active ? (((8 * 200 - 8 * v) * 256) >>> 3) : 0;
    end
    load_only = int'((160 * 32'h0C0 + 512) >>> 10);

    wrong = 0;
    for (int c = 0; c < Beats + 2; c++) begin
      if (c == 10) stage[OUS_ZW_FE_GAIN] = 32'h0C0;
      run_cycle(constant_adc(10), (c >= FirstStart && c < SecondStart - 1) || c >= SecondStart, 0);
    end
    for (int b = 0; b < Beats; b++) begin
      record = model.find_beat(b);
      if (record == null || record.fe_v[0] != expected[b]) wrong++;
    end
    check(increment[SecondStart-2] != 0 && expected[SecondStart+1] != load_only,
          "gain load: the last update of the previous sector lands after the start beat");
    check(wrong == 0, "gain load: only the update due on the start beat is replaced");
  endfunction

  // Detectors run between sectors on the thresholds of the last start, and
  // their counters carry across a start
  function void test_detectors_across_start();
    ous_beat record;
    int before_bad;
    int across_bad;
    int long_bad;
    bit expected;
    bit [47:0] adc;
    reset_all();
    set_zone(24'h800000, 16'hFFFF, 0, 0);
    dropout_ctrl = (32'd4 << OUS_DO_COUNT_LSB) | 32'd200;
    ta_ctrl = (32'd2 << OUS_TA_HANG_LSB) | 32'd300;

    // Nothing is captured before the first start
    before_bad = 0;
    for (int c = 0; c < 10; c++) run_cycle((c == 2 || c == 3) ? constant_adc(31) : constant_adc(1), 0, 0);
    for (int b = 0; b < 10; b++) begin
      record = model.find_beat(b);
      if (record == null || record.hold) before_bad++;
    end
    check(before_bad == 0, "detectors: thresholds are 0 until the first start");

    // Sector 10 to 19, end beat 20, start 22. Low beats 17 to 24, spike at 40.
    for (int c = 10; c < 60; c++) begin
      adc = constant_adc(9);
      if (c >= 17 && c < 25) adc = constant_adc(1);
      if (c == 40) adc = constant_adc(31);
      run_cycle(adc, (c >= 10 && c < 20) || (c >= 22 && c < 38), 0);
    end
    across_bad = 0;
    for (int b = 12; b < 46; b++) begin
      record = model.find_beat(b);
      expected = (b >= 20 && b < 25) || (b >= 40 && b <= 43);
      if (record == null || record.hold != expected) across_bad++;
    end
    check(across_bad == 0, "detectors: run counter and hangover carry across gaps and starts");

    // Run counter stops at 255, so a long dropout stays flagged
    dropout_ctrl = (32'd255 << OUS_DO_COUNT_LSB) | 32'd200;
    ta_ctrl = '0;
    long_bad = 0;
    for (int c = 60; c < 400; c++) begin
      run_cycle((c >= 62) ? constant_adc(1) : constant_adc(9), c == 61, 0);
      record = model.find_beat(c - OUS_LAT_CTL);
      if (record == null || record.defect != (c - OUS_LAT_CTL >= 62 + 254)) long_bad++;
    end
    check(long_bad == 0, "detectors: a dropout longer than 255 beats stays flagged");
  endfunction

  // Acquisition zone on the identity path: settle 16, window 96, B = 16, L = 3
  function void set_acq_zone(longint zone_step, int deadline, int dmin);
    set_zone(zone_step, 0, 8, 14);
    stage[OUS_ZW_ACQ_MODE] = '0;
    stage[OUS_ZW_RSTEP] = 32'(((longint'(1) <<< 46) + zone_step / 2) / zone_step);
    stage[OUS_ZW_ACQ_WIN] = 32'(16 | (96 << 8) | (2 << 16) | (3 << 18));
    stage[OUS_ZW_ACQ_LIMIT] = 32'(deadline | (dmin << 16));
    stage[OUS_ZW_ACQ_REF] = 32'h8000;
  endfunction

  // CORDIC angle and gain against real arithmetic, on vectors of every size
  function void test_acq_cordic();
    longint x;
    longint y;
    longint x_out;
    int angle;
    int shift;
    int worst;
    int bad_gain;
    int over;
    real want;
    real error;
    real gain;
    real limit;
    worst = 0;
    over = 0;
    bad_gain = 0;
    for (int n = 0; n < 2000; n++) begin
      x = longint'($urandom()) - longint'(32'h8000_0000);
      y = longint'($urandom()) - longint'(32'h8000_0000);
      x = x >>> $urandom_range(31);
      y = y >>> $urandom_range(31);
      if (n < 4) begin
        x = (n % 2 == 0) ? -longint'(1) <<< 38 : 5;
        y = (n < 2) ? 0 : -3;
      end
      if (x == 0 && y == 0) continue;
      ous_acq_model::cordic(x, y, angle, x_out, shift);
      want = $atan2(real'(y), real'(x)) / (2.0 * 3.14159265358979) * 65536.0;
      error = real'(angle) - want;
      if (error > 32768.0) error -= 65536.0;
      if (error < -32768.0) error += 65536.0;
      if (error < 0.0) error = -error;
      // Bound: residual angle after 12 steps (atan 2^-11, 5.1 units), table
      // rounding (12 x 0.5), and one LSB of Y truncated in each of the 12
      // steps against the magnitude the gain brings
      limit = 11.2 + 12.0 * 65536.0 / (2.0 * 3.14159265358979 * 1.6468 *
          $sqrt(real'(x) * real'(x) + real'(y) * real'(y)) / $pow(2.0, real'(shift)));
      if (error > limit) over++;
      if ($rtoi(error) > worst && $sqrt(real'(x) * real'(x) + real'(y) * real'(y)) > 4096.0)
        worst = $rtoi(error);
      gain = real'(x_out) * $pow(2.0, real'(shift)) /
          $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
      if ($sqrt(real'(x) * real'(x) + real'(y) * real'(y)) > 65536.0 && (gain < 1.64 || gain > 1.655))
        bad_gain++;
    end
    check(over == 0, $sformatf("acquisition CORDIC: %0d angles beyond the error bound, worst %0d units of 2^-16 turn above 4096",
                               over, worst));
    check(bad_gain == 0, $sformatf("acquisition CORDIC: %0d magnitudes off the gain", bad_gain));
  endfunction

  // Clean preamble tones at a frequency offset: the step estimate, the jump
  // against the known phase, and the three failures
  function void acq_tone_sector(longint zone_step, real ppm, real offset, int beats,
                                output ous_acq_sector result);
    real spb;
    real x;
    real p0;
    int sample[8];
    int count;
    count = model.acq.sectors.size();
    spb = real'(zone_step) / real'(longint'(1) <<< OUS_FRAC_W) * (1.0 + ppm * 1.0e-6);
    p0 = real'(model.itp.phase) / real'(longint'(1) <<< OUS_FRAC_W);
    for (int c = 0; c < beats + 60; c++) begin
      for (int i = 0; i < 8; i++) begin
        // Peaks at the bit boundaries of the 2T pattern, so bit centres sit at 45 degrees
        x = 20.0 * $cos(2.0 * 3.14159265358979 * (real'(8 * (c - 27) + i) - p0 - (offset - 0.5) *
                                                   spb) / (4.0 * spb));
        sample[i] = $rtoi($floor(x + 0.5));
      end
      run_cycle(pack(sample), c >= 27 && c < 27 + beats, 0);
    end
    result = (model.acq.sectors.size() > count) ? model.acq.sectors[count] : null;
  endfunction

  function void test_acquisition();
    ous_acq_sector r;
    real ppm[4];
    longint steps[4];
    real error;
    real step_error;
    real spb_true;
    real want;
    ppm = '{2500.0, -2500.0, 1000.0, 0.0};
    steps = '{longint'(24'h500000), longint'(24'h800000), longint'(24'hD51EB8), longint'(24'h666666)};
    foreach (ppm[n]) begin
      reset_all();
      set_acq_zone(steps[n], 200, 1);
      for (int c = 0; c < 30; c++) run_cycle(constant_adc(0), 0, 0);
      acq_tone_sector(steps[n], ppm[n], 0.2, 80, r);
      check(r != null && r.handoff, $sformatf("acquisition: tone %0.0f ppm hands off", ppm[n]));
      if (r == null || !r.handoff) continue;
      step_error = (real'(r.step_estimate) / (real'(steps[n]) * (1.0 + ppm[n] * 1.0e-6)) - 1.0) *
          1.0e6;
      check(step_error < 60.0 && step_error > -60.0, $sformatf(
            "acquisition: step estimate %0.1f ppm off at %0.0f ppm", step_error, ppm[n]));
      // The bit centres drift from the zone-step instants by the offset at every baud
      spb_true = real'(steps[n]) * (1.0 + ppm[n] * 1.0e-6);
      want = (0.2 * spb_true + real'(r.handoff_bidx) * (spb_true - real'(steps[n]))) / spb_true;
      want = want - $floor(want + 0.5);
      error = real'(r.jump) / spb_true - want;
      check(error < 0.03 && error > -0.03, $sformatf(
            "acquisition: jump %0.4f T where the tone needs %0.4f T at %0.0f ppm",
            real'(r.jump) / spb_true, want, ppm[n]));
      check(r.pairs == 3 && r.accepted == 6 && r.block_end == 5, "acquisition: window of six blocks");
    end

    // Silence fails on the magnitude, a short sector at its end, a late window at the deadline
    reset_all();
    set_acq_zone(longint'(24'h800000), 200, 1);
    for (int c = 0; c < 120; c++) run_cycle(constant_adc(0), c >= 10 && c < 80, 0);
    r = model.acq.sectors[$];
    check(r.fail && r.fail_cause == 2 && r.reg_step[OUS_AS_FAIL_MAG],
          "acquisition: silence fails on the magnitude");
    for (int c = 0; c < 60; c++) run_cycle(constant_adc(0), c >= 10 && c < 20, 0);
    r = model.acq.sectors[$];
    check(r.fail && r.fail_cause == 3 && r.reg_step[OUS_AS_FAIL_END] && !r.reg_step[OUS_AS_VALID],
          "acquisition: a short sector fails at its end");
    set_acq_zone(longint'(24'h800000), 100, 1);
    acq_tone_sector(longint'(24'h800000), 0.0, 0.0, 60, r);
    check(r != null && r.fail && r.fail_cause == 1 && r.reg_step[OUS_AS_FAIL_DEADLINE],
          "acquisition: a deadline before the window end fails");
  endfunction

  // Reader offsets: the example table of the specification, lane 7 with
  // mu = 40, on a ramp x[n] = 16 n so the window start shows in the result
  function void test_offsets();
    ous_beat previous;
    ous_beat beat;
    ous_beat next;
    int offsets[6];
    int windows[6];
    int mus[6];
    int got;
    int want;
    previous = new();
    beat = new();
    next = new();
    for (int i = 0; i < OUS_LANES; i++) begin
      previous.fse_y[i] = 16 * (i - 8);
      beat.fse_y[i] = 16 * i;
      next.fse_y[i] = 16 * (i + 8);
    end
    offsets = '{0, 26, 128, 127, -1, -128};
    windows = '{7, 8, 9, 9, 7, 5};
    mus = '{40, 2, 40, 39, 39, 40};
    foreach (offsets[n]) begin
      got  = ous_itp_model::offset_sample(previous, beat, next, 7, 40, offsets[n]);
      want = ous_itp_model::farrow(16 * (windows[n] - 1), 16 * windows[n], 16 * (windows[n] + 1),
                                   16 * (windows[n] + 2), mus[n]);
      check(got == want, $sformatf("offsets: o = %0d read %0d, table gives window at %0d, mu %0d (%0d)",
                                   offsets[n], got, windows[n], mus[n], want));
    end
    got = ous_itp_model::offset_sample(previous, beat, next, 0, 0, -128);
    check(got == 16 * -2, $sformatf("offsets: lane 0, mu 0, o = -128 reads x[-2] (%0d)", got));
  endfunction

  // Two-reader regressor lane and acquisition phasor: the examples of the
  // specification, and a unit or mean joint tap giving one reader's phasor
  function void test_two_reader_adaptation();
    ous_acq_sector s;
    int lane;
    int mu;
    longint pi;
    longint pq;
    ous_itp_model::reader_place(0, 0, -128, lane, mu);
    check(lane == -2 && mu == 0, $sformatf("reader lane: o = -128 at lane 0, mu 0 gives %0d, mu %0d", lane, mu));
    ous_itp_model::reader_place(7, 40, 26, lane, mu);
    check(lane == 8 && mu == 2, $sformatf("reader lane: o = +26 at lane 7, mu 40 gives %0d, mu %0d", lane, mu));
    ous_itp_model::reader_place(7, 63, 127, lane, mu);
    check(lane == 9 && mu == 62, $sformatf("reader lane: o = +127 at lane 7, mu 63 gives %0d, mu %0d", lane, mu));

    s = new();
    s.readers = 2;
    s.lb = 4;
    s.block_i[0] = 123456;
    s.block_q[0] = -65432;
    s.block_i1[0] = -777777;
    s.block_q1[0] = 4321;
    s.h_re = '{256, 0};
    s.h_im = '{0, 0};
    ous_acq_model::phasor(s, 0, pi, pq);
    check(pi == (longint'(123456) >>> 8) && pq == (-longint'(65432) >>> 8),
          $sformatf("acquisition: a unit joint tap gives reader 0's phasor (%0d, %0d)", pi, pq));
    s.block_i1[0] = s.block_i[0];
    s.block_q1[0] = s.block_q[0];
    s.h_re = '{128, 128};
    ous_acq_model::phasor(s, 0, pi, pq);
    check(pi == (longint'(123456) >>> 8) && pq == (-longint'(65432) >>> 8),
          $sformatf("acquisition: mean joint taps on equal readers give the phasor (%0d, %0d)", pi, pq));

    // A delay of one baud turns the preamble by a quarter turn: w[-1] alone
    s.h_re = '{0, 0};
    s.h_im = '{256, 0};
    s.block_i1[0] = 0;
    s.block_q1[0] = 0;
    ous_acq_model::phasor(s, 0, pi, pq);
    check(pi == (longint'(65432) >>> 8) && pq == (longint'(123456) >>> 8),
          $sformatf("acquisition: tap m = -1 turns the phasor by a quarter turn (%0d, %0d)", pi, pq));
  endfunction

  // Joint equalizer: unity and mean taps, the direction of m, zero history
  // at a start beat and zero past the sector's end
  function void test_joint();
    ous_jeq_model unit;
    ous_beat beats[5];
    bit [31:0] words[32];
    foreach (beats[b]) begin
      beats[b] = new();
      beats[b].sf = 4'b0;
      beats[b].sf[OUS_SF_ACTIVE] = 1'b1;
      beats[b].slot_cnt = 2;
      for (int j = 0; j < 2; j++) begin
        beats[b].slot_zr[0][j] = 10 * (2 * b + j) + 1;
        beats[b].slot_zr[1][j] = -3 * (2 * b + j);
      end
    end
    unit = new();
    foreach (words[w]) words[w] = '0;

    // w_0[0] = 256 gives z_0
    words[OUS_ZW_JEQ_TAP0+2] = 32'd256;
    unit.capture(words);
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 41 && beats[2].slot_z[1] == 51, "joint: unity tap gives z_0");

    // w_0[0] = w_1[0] = 128 gives the rounded mean: (41 - 12 + 1) >> 1 = 15
    words[OUS_ZW_JEQ_TAP0+2] = 32'd128 | (32'd128 << 16);
    unit.capture(words);
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 15, $sformatf("joint: mean tap gives %0d, not 15", beats[2].slot_z[0]));

    // m = -2 weighs the sample two bauds later, across the beat boundary
    words[OUS_ZW_JEQ_TAP0+2] = '0;
    words[OUS_ZW_JEQ_TAP0] = 32'd256;
    unit.capture(words);
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[1] == 71, $sformatf("joint: m = -2 of baud 5 is z[7], got %0d",
                                             beats[2].slot_z[1]));

    // m = +2 weighs two bauds earlier; nothing before a start beat
    words[OUS_ZW_JEQ_TAP0] = '0;
    words[OUS_ZW_JEQ_TAP0+4] = 32'd256;
    unit.capture(words);
    beats[2].sf[OUS_SF_START] = 1'b1;
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 0 && beats[2].slot_z[1] == 0, "joint: no history at a start beat");
    beats[2].sf[OUS_SF_START] = 1'b0;
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 21, $sformatf("joint: m = +2 of baud 4 is z[2], got %0d",
                                             beats[2].slot_z[0]));

    // Nothing past the last active beat
    words[OUS_ZW_JEQ_TAP0+4] = '0;
    words[OUS_ZW_JEQ_TAP0] = 32'd256;
    unit.capture(words);
    beats[3].sf[OUS_SF_ACTIVE] = 1'b0;
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 0 && beats[2].slot_z[1] == 0, "joint: nothing past the sector's end");

    // Output saturates to 10 bits
    words[OUS_ZW_JEQ_TAP0] = '0;
    words[OUS_ZW_JEQ_TAP0+2] = 32'd511 | (32'd511 << 16);
    unit.capture(words);
    beats[2].slot_zr[0][0] = 511;
    beats[2].slot_zr[1][0] = 511;
    unit.process(beats[0], beats[1], beats[2], beats[3], beats[4]);
    check(beats[2].slot_z[0] == 511, "joint: output saturates at 511");
  endfunction

  initial begin
    model  = new();
    passed = 0;
    failed = 0;
    test_farrow();
    test_open_loop_instants();
    test_slot_counts();
    test_fast_start();
    test_nco_extra();
    test_nco_handoff();
    test_freq_limit();
    test_zero_input(1);
    test_zero_input(0);
    test_loop_delay();
    test_lock(1);
    test_lock(0);
    test_latency();
    test_sync();
    test_equalizer();
    test_dropout();
    test_slicer();
    test_sync_stamp();
    test_front_end();
    test_hold();
    test_zone_error();
    test_reset_state();
    test_zone_error_between();
    test_zone_error_units();
    test_sync_wrap();
    test_gain_load_gap();
    test_detectors_across_start();
    test_acq_cordic();
    test_acquisition();
    test_offsets();
    test_joint();
    test_two_reader_adaptation();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
