// Top-level tests of ous_2r, members of ous_tests

  // Offset pairs of the null tests: reader 1 is reader 0 delayed by `delay`
  // samples, so the two banks read the same point of the track exactly when
  // o_1 - o_0 = 64 * delay
  typedef struct {
    int offset0;
    int offset1;
    int delay;
  } ous_offset_case_t;

  // Joint taps set only on the centre, one weight per reader
  function void joint_centre(ous_zone_cfg cfg, int weight0, int weight1);
    foreach (cfg.jeq[r, i]) cfg.jeq[r][i] = '0;
    cfg.jeq[0][OUS_JEQ_TAPS/2] = 10'(weight0);
    cfg.jeq[1][OUS_JEQ_TAPS/2] = 10'(weight1);
  endfunction

  // A smooth signal on both readers, reader 1 delayed by `delay` samples.
  // It runs through the lead beats and `tail` beats past the gate, so every
  // interpolator window inside the sector sees the same track on both.
  function void queue_pair(int beats, int lead, int tail, int delay, real period, real phase);
    bit [47:0] first;
    bit [47:0] second;
    real x;
    int n;
    for (int m = 0; m < lead + beats + tail; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        n = OUS_LANES * m + i;
        x = 24.0 * $sin(2.0 * 3.14159265358979 * (real'(n) + phase) / period);
        first[6*i+:6] = 6'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
        x = 24.0 * $sin(2.0 * 3.14159265358979 * (real'(n - delay) + phase) / period);
        second[6*i+:6] = 6'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
      end
      env.adc.queue.push_back(first);
      env.adc.queue_second.push_back(second);
    end
  endfunction

  // One open-loop sector with y = z_0 - z_1; returns the received sector or null
  task null_sector(bit [23:0] step, ous_offset_case_t c, int beats, real period,
                   output ous_rx_sector r);
    ous_zone_cfg cfg;
    int n;
    cfg = new();
    cfg.transparent(step);
    cfg.offset[0] = 9'(c.offset0);
    cfg.offset[1] = 9'(c.offset1);
    joint_centre(cfg, 256, -256);
    install_zone(0, cfg);
    env.select_zone(0);
    n = env.sb.rx.size();
    queue_pair(beats, 3, 4, c.delay, period, real'($urandom_range(999)) / 100.0);
    env.gate_after(3, beats);
    env.drain();
    report_only();
    r = (env.sb.rx.size() == n + 1) ? env.sb.rx[n] : null;
    if (r == null) ous_report::error(name, "no sector received");
  endtask

  // Every sample of a sector within `limit` of zero, and at least `least` of them
  function void expect_small(ous_rx_sector r, int limit, int least, string what);
    int worst;
    int value;
    if (r == null) return;
    worst = 0;
    foreach (r.sample[k]) begin
      value = int'(signed'(r.sample[k]));
      if (value < 0) value = -value;
      if (value > worst) worst = value;
    end
    expect_true(r.count() >= least, $sformatf("%s: %0d samples, expected at least %0d", what,
                                              r.count(), least));
    expect_true(worst <= limit, $sformatf("%s: a stream sample of %0d, limit %0d", what, worst, limit
                ));
  endfunction

  // ---------------------------------------------------------------------
  // Offsets of +2, -2 and 0 samples. With reader 1 the delayed copy of
  // reader 0 and the offsets set to undo the delay, the joint output
  // z_0 - z_1 is zero for every baud. A delay the offsets do not undo must
  // leave a signal. Fields beyond +-128 are clamped to +-2 samples.

  task t_offsets();
    ous_offset_case_t cases[$];
    ous_rx_sector r;
    int nonzero;
    cases = '{'{0, 128, 2}, '{0, -128, -2}, '{128, 0, -2}, '{-128, 128, 4}, '{0, 0, 0}, '{37, 37, 0},
              '{0, 200, 2}, '{0, -256, -2}, '{255, -129, -4}};
    foreach (cases[i]) begin
      null_sector(step_of(2370), cases[i], 24, 11.3, r);
      expect_small(r, 0, 40, $sformatf("offsets %0d and %0d, delay %0d", cases[i].offset0,
                                       cases[i].offset1, cases[i].delay));
    end

    // Control: one sample of delay left over
    null_sector(step_of(2370), '{0, 128, 1}, 24, 11.3, r);
    nonzero = 0;
    if (r != null) foreach (r.sample[k]) if (r.sample[k] != 0) nonzero++;
    expect_true(r != null && nonzero > r.count() / 2, $sformatf(
                "a delay of one sample left %0d nonzero samples", nonzero));
  endtask

  // ---------------------------------------------------------------------
  // Offsets whose fraction wraps across a sample boundary: 63/64 against
  // 1 0/64 and -1/64, with the carry into the next sample. The null pairs
  // are exact; the same track read at 63/64 and at 64/64 may differ by at
  // most what the signal moves in 1/64 sample.

  task t_offset_wrap();
    ous_offset_case_t cases[$];
    ous_rx_sector r;
    cases = '{'{-1, 63, 1}, '{63, 127, 1}, '{0, 64, 1}, '{-65, -1, 1}, '{-64, 0, 1}, '{63, -1, 0}};
    foreach (cases[i]) begin
      if (cases[i].delay == 0) continue;
      null_sector(step_of(2370), cases[i], 24, 11.3, r);
      expect_small(r, 0, 40, $sformatf("offsets %0d and %0d, delay %0d", cases[i].offset0,
                                       cases[i].offset1, cases[i].delay));
    end

    // 63/64 against 1 sample, and -1/64 against 0, on the same track
    null_sector(step_of(2370), '{63, 64, 0}, 24, 11.3, r);
    expect_small(r, 1, 40, "63/64 against 64/64");
    null_sector(step_of(2370), '{-1, 0, 0}, 24, 11.3, r);
    expect_small(r, 1, 40, "-1/64 against 0");
  endtask

  // ---------------------------------------------------------------------
  // Lane 7 at the largest offsets. At a step of 1.17 samples most beats have
  // seven instants, the last of them in lane 7, and the phase sweeps every
  // mu. With o = +127 an instant in lane 7 with mu above 0 reads samples 8
  // to 11, as far as any instant reaches.

  task t_lane7_offset();
    ous_offset_case_t cases[$];
    ous_rx_sector r;
    int lane7;
    int farthest;
    cases = '{'{0, 128, 2}, '{-1, 127, 2}, '{-128, 127, 4}};
    lane7 = 0;
    farthest = 0;
    fork
      foreach (cases[i]) begin
        null_sector(step_of(1170), cases[i], 40, 13.7, r);
        expect_small(r, 0, 200, $sformatf("offsets %0d and %0d at a step of 1.17",
                                          cases[i].offset0, cases[i].offset1));
      end
      repeat (40000) begin
        @(posedge env.sys_vif.clk);
        #0.1;
        if (env.sb.bus.sf[OUS_SF_ACTIVE])
          for (int j = 0; j < int'(env.sb.bus.cnt); j++)
          if (env.sb.dp.out_lane[j] == OUS_LANES - 1) begin
            lane7++;
            if (env.sb.dp.itp.offset[1] == 127 && env.sb.dp.out_mu[j] > 0) farthest++;
          end
      end
    join_any
    disable fork;
    $display("MEASURE lane7_offset: %0d lane-7 instants, %0d of them reaching sample 11", lane7, farthest);
    expect_true(lane7 > 20, $sformatf("%0d lane-7 instants at the largest offsets", lane7));
    expect_true(farthest > 5, $sformatf("%0d lane-7 instants reaching sample 11", farthest));
  endtask

  // ---------------------------------------------------------------------
  // An asperity on one reader only. Hold is the OR of both readers, so the
  // loop coasts and STATUS.HOLD is set although the other reader is clean,
  // and the samples keep flowing. Then the same on the other reader, and a
  // Lorentzian sector whose asperity hits reader 1 alone.

  task asperity_sector(int reader, output bit [31:0] status, output int count);
    ous_zone_cfg cfg;
    bit [31:0] info;
    bit [47:0] b;
    int n;
    int holds;
    cfg = new();
    cfg.transparent(STEP_200);
    cfg.handoff = 16'd16;
    cfg.kp[0]   = 5'd6;
    cfg.ki[0]   = 5'd12;
    cfg.gear1   = 16'hFFFF;
    cfg.gear2   = 16'hFFFF;
    joint_centre(cfg, (reader == 0) ? 0 : 256, (reader == 0) ? 256 : 0);
    install_zone(0, cfg);
    env.select_zone(0);
    env.regs.clear_status();
    holds = env.sb.hold_events;
    n = env.sb.rx.size();
    queue_pair(70, 3, 4, 0, 8.0, 1.5);
    for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'd31;
    for (int m = 20; m < 23; m++) begin
      if (reader == 0) env.adc.queue[3+m] = b;
      else env.adc.queue_second[3+m] = b;
    end
    env.gate_after(3, 70);
    env.drain();
    sector_report(info, status);
    expect_true(env.sb.hold_events > holds, $sformatf(
                "the model saw no hold for an asperity on reader %0d", reader));
    count = (env.sb.rx.size() == n + 1) ? env.sb.rx[n].count() : -1;
  endtask

  task t_asperity_one();
    bit [31:0] status;
    bit [31:0] info;
    int count;
    int n;
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd4, 6'h0, 10'd300});
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_HOLD);
    for (int reader = 0; reader < 2; reader++) begin
      asperity_sector(reader, status, count);
      expect_true(status[OUS_ST_HOLD], $sformatf(
                  "STATUS.HOLD after an asperity on reader %0d, weighted 0", reader));
      expect_true(count > 272 && count < 288, $sformatf(
                  "%0d samples through an asperity on reader %0d", count, reader));
    end

    // Lorentzian sector with the asperity on reader 1
    env.channel.readers = 2;
    env.channel.reader_offset = '{0.25, -0.5};
    env.channel.reader_gain = '{1.0, 0.8};
    env.channel.asperity_reader = 1;
    env.channel.asperity_count = 1;
    env.channel.osr_milli = 2000;
    env.channel.data_bits = 320;

    // A strong, long burst, so that the detector fires wherever it lands
    env.channel.asperity_lsb_min = 24.0;
    env.channel.defect_beats_min = 12;
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd4, 6'h0, 10'd220});
    begin
      ous_zone_cfg cfg;
      cfg = new();
      cfg.readback_bypass(STEP_200, env.channel.pw50_centi, 16'd24);
      cfg.offset = '{9'sd16, -9'sd32};
      joint_centre(cfg, 156, 125);
      install_zone(1, cfg);
    end
    env.select_zone(1);
    env.regs.clear_status();
    n = env.sb.rx.size();
    env.channel_sector();
    env.drain();
    sector_report(info, status);
    expect_true(status[OUS_ST_HOLD], "STATUS.HOLD after a channel asperity on reader 1");
    expect_true(env.sb.rx.size() == n + 1, "the Lorentzian sector was received");
  endtask

  // ---------------------------------------------------------------------
  // Joint-equalizer look-ahead (design review DR-10): S = 3.33, a large
  // frequency offset and a loop gain that asks for jumps past the clamp,
  // with joint taps at m = -2 and +2. Every active beat must keep two
  // instants, so the output of a beat's last baud has z[k+2] from the next
  // beat; the model gathers z[k+2] wherever it lies and is compared bit by bit.

  task t_lookahead();
    ous_zone_cfg cfg;
    int active_beats;
    int min_slots;
    int carry_beats;
    int n;
    env.channel.readers = 2;
    env.channel.reader_offset = '{0.5, -0.75};
    env.channel.reader_gain = '{1.0, 0.9};
    env.channel.osr_milli = 3330;
    env.channel.data_bits = 384;
    env.channel.freq_ppm = 2000;
    cfg = new();
    cfg.readback_bypass(STEP_333, env.channel.pw50_centi, 16'd8);
    cfg.kp[0] = 5'd0;
    cfg.gear1 = 16'hFFFF;
    cfg.gear2 = 16'hFFFF;
    cfg.offset = '{9'sd32, -9'sd48};
    cfg.jeq[0] = '{10'sd12, -10'sd20, 10'sd140, -10'sd20, 10'sd12};
    cfg.jeq[1] = '{10'sd10, -10'sd18, 10'sd126, -10'sd18, 10'sd10};
    install_zone(0, cfg);
    env.select_zone(0);
    env.sink.set_random(100);
    n = env.sb.rx.size();
    active_beats = 0;
    min_slots = 8;
    carry_beats = 0;
    fork
      env.channel_sector();
      repeat (600) begin
        @(posedge env.sys_vif.clk);
        if (env.sb.dp.nco_saturated) carry_beats++;
        if (env.sb.bus.sf[OUS_SF_ACTIVE]) begin
          active_beats++;
          if (env.sb.bus.cnt < min_slots) min_slots = env.sb.bus.cnt;
        end
      end
    join
    env.drain();
    report_only();
    expect_true(carry_beats > 0, "the NCO never saturated an adjustment");
    expect_true(min_slots >= 2, $sformatf("a sector beat with %0d instants", min_slots));
    if (env.sb.rx.size() == n + 1)
      expect_true(env.sb.rx[n].count() >= 2 * active_beats, "fewer than two samples per beat");
    else ous_report::error(name, "no sector received");
  endtask

  // ---------------------------------------------------------------------
  // Random two-reader sectors: offsets over the whole range, random joint
  // taps, unequal amplitudes, asperities on either reader or both

  task t_random_2r();
    env.channel.readers = 2;
    env.channel.reader_offset = '{real'($urandom_range(256)) / 64.0 - 2.0,
                                  real'($urandom_range(256)) / 64.0 - 2.0};
    env.channel.reader_gain = '{1.0, real'($urandom_range(700, 1000)) / 1000.0};
    env.channel.asperity_reader = $urandom_range(2);
    joint_random = 1'b1;
    t_random();
  endtask

  // Offsets near the channel's, and small random taps around maximum-ratio
  // combining, for the zones of t_random_2r
  function void randomize_joint(ous_zone_cfg cfg);
    int centre[2];
    for (int r = 0; r < 2; r++) begin
      cfg.offset[r] = 9'($rtoi(env.channel.reader_offset[r] * 64.0) + $urandom_range(4) - 2);
      centre[r] = $rtoi(256.0 * env.channel.reader_gain[r] /
                        (env.channel.reader_gain[0] * env.channel.reader_gain[0] +
                         env.channel.reader_gain[1] * env.channel.reader_gain[1]));
      for (int i = 0; i < OUS_JEQ_TAPS; i++)
      cfg.jeq[r][i] = (i == OUS_JEQ_TAPS / 2) ? 10'(centre[r]) : 10'($urandom_range(40) - 20);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Acquisition and LMS on two readers. The preambles are made here as in
  // the one-reader acquisition tests, with each reader seeing the track
  // `delay[r]` samples late and at its own amplitude. A zone offset of
  // 64 * delay[r] then makes both banks read the track at the NCO instants,
  // so the jump must still land on the bit centres.

  function void queue_preamble_pair(int count, real spb, real first, real delay[2],
                                    real amplitude[2], real pw50 = 2.0);
    bit [47:0] made[$];
    env.adc.queue.delete();
    env.adc.queue_second.delete();
    preamble_beats(count, spb, pw50, first + delay[0], amplitude[0], 400, 64, 0.0, made);
    foreach (made[m]) env.adc.queue.push_back(made[m]);
    preamble_beats(count, spb, pw50, first + delay[1], amplitude[1], 400, 64, 0.0, made);
    foreach (made[m]) env.adc.queue_second.push_back(made[m]);
  endfunction

  // Full-scale beats on one reader's queue
  function void burst_on(int reader, int first_beat, int beats);
    bit [47:0] b;
    for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'd31;
    for (int m = first_beat; m < first_beat + beats; m++) begin
      if (reader == 0 && m < env.adc.queue.size()) env.adc.queue[m] = b;
      if (reader == 1 && m < env.adc.queue_second.size()) env.adc.queue_second[m] = b;
    end
  endfunction

  // Beats that each reader's own detectors flag in the model's front ends,
  // counted until holds_done is set. Reader 0's record carries the OR of
  // both holds, so its own flags are read from the asperity and defect bits.
  int reader_holds[2];
  bit holds_done;

  task count_reader_holds();
    ous_beat first;
    ous_beat second;
    longint b;
    while (!holds_done) begin
      @(posedge env.sys_vif.clk);
      #0.1;
      b = env.sb.dp.cycle_count - 1 - ous_dp_model::AtFe;
      first = env.sb.dp.find_beat(b);
      second = env.sb.dp.second_at(b);
      if (first == null || second.index != b) continue;
      if (first.asperity || first.defect) reader_holds[0]++;
      if (second.hold) reader_holds[1]++;
    end
  endtask

  // One two-reader acquisition sector from an idle NCO, aimed `aim` bauds
  // after the zone step's instants, with an optional burst on one reader
  // `burst_at` beats after the start beat. Returns the model's record.
  task acq_sector_pair(bit [23:0] zone_step, real aim, int beats, real delay[2], real amplitude[2],
                       int burst_reader, int burst_at, output int record, input int burst_beats = 1,
                       input real pw50 = 2.0);
    longint start_phase;
    longint step;
    real spb;
    real first;
    int records_before;
    int lead;
    lead = 6;
    env.align();
    acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
    start_phase = idle_phase_at(acq_start_beat, step);
    spb = step_real(zone_step);
    first = step_real(start_phase) + (aim - 0.5) * spb + real'(lead * OUS_LANES);
    while (first > 4.0 * spb) first -= 4.0 * spb;
    queue_preamble_pair(lead + beats + 2, spb, first, delay, amplitude, pw50);
    if (burst_at >= 0) burst_on(burst_reader, lead + burst_at, burst_beats);
    records_before = env.sb.dp.acq.sectors.size();
    reader_holds = '{0, 0};
    holds_done = 1'b0;
    fork
      count_reader_holds();
      begin
        env.gate_after(lead, beats);
        env.drain();
        holds_done = 1'b1;
      end
    join
    record = (env.sb.dp.acq.sectors.size() > records_before) ? records_before : -1;
    if (record >= 0)
      expect_equal(env.sb.dp.acq.sectors[record].start_phase, start_phase,
                   "start phase predicted for the preamble");
  endtask

  // The record used both readers, each demodulated at its own offset
  function void check_readers(ous_acq_sector r, ous_zone_cfg cfg, string what);
    longint offset;
    expect_equal(r.readers, 2, {what, ": readers in the acquisition record"});
    for (int k = 0; k < 2; k++) begin
      offset = longint'(cfg.offset[k]);
      if (offset > OUS_OFS_MAX) offset = OUS_OFS_MAX;
      if (offset < -OUS_OFS_MAX) offset = -OUS_OFS_MAX;
      expect_equal(r.shift[k], (offset * longint'(cfg.rstep)) >>> 6, $sformatf(
                   "%s: demodulator shift of reader %0d", what, k));
    end
  endfunction

  function void check_aim(ous_acq_sector r, bit [23:0] step, real aim, string what);
    real error;
    error = wrap_bauds(real'(r.jump) / real'(step) - aim);
    expect_true(error < 0.04 && error > -0.04, $sformatf("%s: jump %0.4f T, preamble needs %0.4f T",
                                                         what, real'(r.jump) / real'(step), aim));
  endfunction

  // Hand-off at OSR 1.25, 2.00 and 3.33 with reader offsets of both signs
  // and unequal amplitudes. The deadline is baud 120, and each window is
  // the longest up to 96 bauds that meets it by the rule, 80 bauds at
  // OSR 1.25 because the two-reader hand-off comes a beat after the window.
  task t_acq_2r();
    bit [23:0] steps[3];
    real aims[3];
    int offsets[3][2];
    int windows[3];
    int lags[3];
    real delay[2];
    real amplitude[2];
    ous_zone_cfg cfg;
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int served;
    string what;
    bit [31:0] v;
    steps = '{STEP_125, STEP_200, STEP_333};
    aims = '{0.27, -0.31, 0.44};
    offsets = '{'{-40, 72}, '{100, -90}, '{-128, 127}};
    foreach (steps[s]) windows[s] = window_for(steps[s], 16, 4, 120, 96);
    lags = '{2, 3, 3};
    amplitude = '{22.0, 17.0};
    foreach (steps[s]) begin
      what = $sformatf("step %06h, offsets %0d and %0d", steps[s], offsets[s][0], offsets[s][1]);
      cfg = acq_zone(steps[s], 16, windows[s], 2, lags[s], 120);
      cfg.offset = '{9'(offsets[s][0]), 9'(offsets[s][1])};
      joint_centre(cfg, 150, 106);

      // Symmetric side taps leave the response at the preamble real
      if (s == 2) cfg.jeq[1] = '{-10'sd8, 10'sd12, 10'sd118, 10'sd12, -10'sd8};
      install_zone(s, cfg);
      env.select_zone(s);
      env.regs.clear_status();
      plan = new(steps[s], 16, windows[s], 4, lags[s]);
      plan.hold.delete();
      plan.run();
      delay = '{real'(offsets[s][0]) / 64.0, real'(offsets[s][1]) / 64.0};
      acq_sector_pair(steps[s], aims[s], 60 + 20 * s, delay, amplitude, 0, -1, record);
      r = handoff_record(record, what);
      env.regs.read(OUS_REG_ACQ_STEP, v);
      expect_true(v[OUS_AS_HANDOFF] && v[OUS_AS_VALID], {what, ": ACQ_STEP without hand-off and estimate"});
      acq_verdict(1'b0, what);
      if (r == null) continue;
      check_readers(r, cfg, what);
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), {what, ": hand-off beat"});
      served = r.handoff_bidx + int'($signed(v[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W]));
      expect_true(served <= 120, $sformatf("%s: first baud served %0d", what, served));
      check_aim(r, steps[s], aims[s], what);
      expect_true(r.step_estimate > steps[s] - steps[s] / 2000 &&
                  r.step_estimate < steps[s] + steps[s] / 2000, {what, ": step estimate off by 500 ppm"});
      $display("MEASURE acq 2r: step %06h offsets %0d/%0d, hand-off beat s + %0d baud %0d, jump %0.4f T for %0.4f T",
               steps[s], offsets[s][0], offsets[s][1], r.handoff_beat - acq_start_beat,
               r.handoff_bidx, real'(r.jump) / real'(steps[s]), aims[s]);
    end
  endtask

  // An asperity on one reader during the preamble. Hold is the OR of both
  // readers, so the blocks it touches are discarded and the window grows
  // as with one reader. The last case raises hold from the beat after the
  // window's last beat, where only two readers can hand off: no block is
  // lost, and the hand-off waits for the first beat without hold.
  task t_acq_asperity_2r();
    bit [23:0] steps[3];
    int burst_reader[3];
    int burst_at[3];
    real aims[3];
    int offsets[3][2];
    real delay[2];
    real amplitude[2];
    ous_zone_cfg cfg;
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int hangover;
    int holds;
    string what;
    bit [31:0] info;
    bit [31:0] status;
    steps = '{STEP_200, STEP_333, STEP_125};
    burst_reader = '{1, 0, 1};
    burst_at = '{12, 20, -1};
    aims = '{0.36, -0.12, -0.41};
    offsets = '{'{-64, 37}, '{90, -20}, '{0, -110}};
    amplitude = '{20.0, 23.0};
    hangover = 2;
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'(hangover), 6'h0, 10'd150});
    foreach (steps[s]) begin
      cfg = acq_zone(steps[s]);
      cfg.offset = '{9'(offsets[s][0]), 9'(offsets[s][1])};
      joint_centre(cfg, 120, 136);
      install_zone(s, cfg);
      env.select_zone(s);
      env.regs.clear_status();
      plan = new(steps[s], 16, 96, 4, 3);
      if (burst_at[s] < 0) begin
        plan.hold.delete();
        plan.run();
        burst_at[s] = plan.window_beat + 1;
      end
      what = $sformatf("asperity on reader %0d at beat s + %0d, step %06h", burst_reader[s],
                       burst_at[s], steps[s]);
      burst_hold(plan, burst_at[s], 1, hangover);
      plan.run();
      if (s == 2) expect_equal(plan.discarded, 0, "planned blocks lost to a hold after the window");
      else expect_true(plan.discarded > 0, "planned burst inside the window");
      delay = '{real'(offsets[s][0]) / 64.0, real'(offsets[s][1]) / 64.0};
      holds = env.sb.hold_events;
      acq_sector_pair(steps[s], aims[s], 100, delay, amplitude, burst_reader[s], burst_at[s], record);
      r = handoff_record(record, what);
      sector_report(info, status);
      expect_true(status[OUS_ST_HOLD], {what, ": STATUS.HOLD"});
      expect_good_sector(info, what);
      expect_true(env.sb.hold_events > holds, {what, ": the model saw no hold"});
      expect_true(reader_holds[burst_reader[s]] > 0 && reader_holds[1-burst_reader[s]] == 0,
                  $sformatf("%s: own holds of readers 0 and 1 were %0d and %0d", what,
                            reader_holds[0], reader_holds[1]));
      if (r == null) continue;
      check_readers(r, cfg, what);
      compare_plan(r, plan, what);
      expect_equal(r.blocks_discarded, plan.discarded, {what, ": blocks discarded"});
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), {what, ": hand-off beat"});
      if (s == 2)
        expect_true(r.handoff_beat - acq_start_beat > burst_at[s] + 1 + hangover, {
                    what, ": hand-off inside the hold"});
      check_aim(r, steps[s], aims[s], what);
      $display("MEASURE acq asperity 2r: reader %0d, step %06h, %0d blocks discarded, window end beat s + %0d, hand-off beat s + %0d",
               burst_reader[s], steps[s], r.blocks_discarded, r.window_beat - acq_start_beat,
               r.handoff_beat - acq_start_beat);
    end
  endtask

  // The zone of target sector 775 (seed 100775: OSR 1.471, PW50/T 2.56,
  // reader offsets 91 and 116, reader 1 at 0.808 of reader 0), whose first
  // baud after the jump was 121. With its 112-baud window from baud 0 the
  // hand-off beat has a nominal count of 120, which meets the deadline, and
  // a jump that skips a preamble baud then serves baud 121 first. The window
  // that the rule picks must hand off in time with the same jump.
  task t_acq_deadline_2r();
    localparam bit [23:0] Step = 24'h5E24DD;
    localparam int Deadline = 120;
    int windows[2];
    real delay[2];
    real amplitude[2];
    real aim;
    ous_zone_cfg cfg;
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int lag;
    int count;
    int wrap;
    int served;
    string what;
    bit [31:0] v;
    aim = -0.45;
    windows = '{112, window_for(Step, 0, 4, Deadline, 112)};
    expect_true(windows[1] < windows[0], "the rule kept the 112-baud window");
    delay = '{91.0 / 64.0, 116.0 / 64.0};
    amplitude = '{22.0, 22.0 * 0.808};
    foreach (windows[w]) begin
      what = $sformatf("window of %0d bauds", windows[w]);
      lag = (windows[w] / 16 + 1) / 2;
      cfg = acq_zone(Step, 0, windows[w], 2, lag, Deadline);
      cfg.offset = '{9'sd91, 9'sd116};
      joint_centre(cfg, 155, 125);
      install_zone(w, cfg);
      env.select_zone(w);
      env.regs.clear_status();
      plan = new(Step, 0, windows[w], 4, lag);
      plan.hold.delete();
      plan.run();
      count = plan.nominal_bauds(plan.handoff_beat(), Step);
      acq_sector_pair(Step, aim, 60, delay, amplitude, 0, -1, record, 1, 2.56);
      r = handoff_record(record, what);
      env.regs.read(OUS_REG_ACQ_STEP, v);
      wrap = int'($signed(v[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W]));
      acq_verdict(1'b0, what);
      if (r == null) continue;
      check_readers(r, cfg, what);
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), {what, ": hand-off beat"});
      expect_equal(r.nominal_bauds, count, {what, ": nominal count of the hand-off beat"});
      served = r.handoff_bidx + wrap;
      expect_true(r.handoff_bidx <= count && served <= count + 1, $sformatf(
                  "%s: first baud served %0d, nominal count %0d", what, served, count));
      what = $sformatf("%s, nominal count %0d, first baud served %0d", what, count, served);
      if (w == 0)
        expect_true(count == Deadline && served == Deadline + 1, {what, ", not sector 775"});
      else expect_true(count < Deadline && served <= Deadline, {what, ", past the deadline"});
      check_aim(r, Step, aim, what);
      $display(
          "MEASURE acq deadline 2r: window %0d, beat s + %0d, count %0d, k' %0d, m %0d, served %0d",
          windows[w], r.handoff_beat - acq_start_beat, count, r.handoff_bidx, wrap, served);
    end
  endtask

  function void expect_good_sector(bit [31:0] info, string what);
    expect_equal(info[OUS_SI_ACQ_FAIL], 0, {what, ": SECTOR_INFO acquisition fail"});
    expect_equal(info[OUS_SI_BAD], 0, {what, ": SECTOR_INFO bad"});
  endfunction

  // Readback zone for the channel's two readers in acquisition mode: the
  // offsets are the channel's, and the centre joint taps combine the
  // readers by their gains
  task readback_zone_2r(int zone, int osr_milli, bit lms, output ous_zone_cfg cfg);
    int centre;
    real power;
    cfg = new();
    cfg.readback(step_of(osr_milli), env.channel.pw50_centi, 16'd24);
    power = env.channel.reader_gain[0] * env.channel.reader_gain[0] +
        env.channel.reader_gain[1] * env.channel.reader_gain[1];
    foreach (cfg.jeq[r, i]) cfg.jeq[r][i] = '0;
    for (int r = 0; r < 2; r++) begin
      cfg.offset[r] = 9'($rtoi($floor(env.channel.reader_offset[r] * 64.0 + 0.5)));
      centre = $rtoi($floor(256.0 * env.channel.reader_gain[r] / power + 0.5));
      cfg.jeq[r][OUS_JEQ_TAPS/2] = 10'(centre);
    end
    cfg.lms_en = lms;
    cfg.lms_shift = 4'd5;
    install_zone(zone, cfg);
    env.zone_delay[zone] = ous_zone_cfg::design_for(osr_milli, int'(env.channel.pw50_centi)).delay;
  endtask

  // Snapshot now, then the taps of both readers
  task snap_both(output int taps[2][OUS_FSE_TAPS]);
    env.regs.write(OUS_REG_LMS_SNAP, 32'(1) << OUS_SNAP_TAKE);
    read_both(taps);
  endtask

  task read_both(output int taps[2][OUS_FSE_TAPS]);
    bit [31:0] v;
    for (int r = 0; r < 2; r++)
    for (int w = 0; w < OUS_LMS_TAP_WORDS; w++) begin
      env.regs.read(OUS_REG_LMS_TAP0 + 12'(r) * OUS_LMS_TAP_STRIDE + 12'(4 * w), v);
      taps[r][2*w] = int'(ous_sext(longint'(v[9:0]), OUS_TAP_W));
      taps[r][2*w+1] = int'(ous_sext(longint'(v[25:16]), OUS_TAP_W));
    end
  endtask

  // The model's acquisition of the last sector handed off
  function void expect_handoff_2r(int records_before, string what);
    if (env.sb.dp.acq.sectors.size() <= records_before) begin
      ous_report::error(name, {what, ": the model made no acquisition record"});
      return;
    end
    expect_true(env.sb.dp.acq.sectors[records_before].handoff, {what, ": acquisition did not hand off"});
  endfunction

  // Hold on one reader while LMS adapts. Full-scale beats replace one
  // reader's channel beats twice in tracking, once the model has made LMS
  // updates, on reader 1 in the first sector and reader 0 in the second.
  // Hold is the OR of both readers, so both equalizers must skip the
  // updates of the held beats. Snapshots of both readers' taps are read
  // all through and compared with the model's taps of their own cycle.
  task t_lms_hold_2r();
    ous_zone_cfg cfg;
    int taps[2][OUS_FSE_TAPS];
    int skipped[2];
    int updates[2];
    int snaps;
    int records_before;
    int reader;
    bit done;
    bit [47:0] burst;
    string what;
    for (int i = 0; i < OUS_LANES; i++) burst[6*i+:6] = 6'd31;
    env.channel.readers = 2;
    env.channel.reader_offset = '{0.375, -0.625};
    env.channel.reader_gain = '{1.0, 0.85};
    env.channel.osr_milli = 2000;
    env.channel.pw50_centi = 220;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 1024;
    env.channel.asperity_count = 0;
    env.channel.dropout_count = 0;
    readback_zone_2r(0, 2000, 1'b1, cfg);
    env.select_zone(0);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd3, 6'h0, 10'd260});
    env.regs.write(OUS_REG_DROPOUT_CTRL, 32'h0);
    env.sink.set_random(90);
    snaps = 0;
    for (int sector = 0; sector < 2; sector++) begin
      reader = 1 - sector;
      what = $sformatf("hold on reader %0d in tracking", reader);
      skipped = '{env.sb.dp.fse.hold_skips, env.sb.dp.fse_second.hold_skips};
      updates = '{env.sb.dp.fse.updates, env.sb.dp.fse_second.updates};
      records_before = env.sb.dp.acq.sectors.size();
      reader_holds = '{0, 0};
      holds_done = 1'b0;
      done = 1'b0;
      fork
        begin
          env.channel_sector();
          done = 1'b1;
          env.drain();
          holds_done = 1'b1;
        end
        count_reader_holds();
        begin
          for (int burst_count = 0; burst_count < 2; burst_count++) begin
            while (!done && env.sb.dp.fse.updates < updates[0] + 40 + 200 * burst_count) env.cycles(1);
            if (done) break;
            repeat (2) begin
              if (reader == 0) env.adc.overlay_first.push_back(burst);
              else env.adc.overlay_second.push_back(burst);
            end
          end
        end
        while (!done) begin
          snap_both(taps);
          snaps++;
          env.cycles($urandom_range(0, 20));
        end
      join
      report_only();
      $display("MEASURE lms hold 2r: reader %0d held, %0d and %0d updates, %0d and %0d tracking beats skipped for hold, own holds %0d and %0d",
               reader, env.sb.dp.fse.updates - updates[0], env.sb.dp.fse_second.updates - updates[1],
               env.sb.dp.fse.hold_skips - skipped[0], env.sb.dp.fse_second.hold_skips - skipped[1],
               reader_holds[0], reader_holds[1]);
      expect_handoff_2r(records_before, what);
      expect_true(env.sb.dp.fse.updates > updates[0] + 100 && env.sb.dp.fse_second.updates > updates[1] + 100,
                  {what, ": fewer than 100 LMS updates on a reader"});
      expect_true(env.sb.dp.fse.hold_skips > skipped[0] && env.sb.dp.fse_second.hold_skips > skipped[1],
                  {what, ": an equalizer skipped no update for hold"});
      expect_true(reader_holds[reader] > 0 && reader_holds[1-reader] == 0, $sformatf(
                  "%s: own holds of readers 0 and 1 were %0d and %0d", what, reader_holds[0],
                  reader_holds[1]));
    end
    expect_true(snaps >= 8, $sformatf("%0d snapshots read", snaps));
  endtask

  // Snapshots of both equalizers. Reader 1 is inverted, with a negative
  // centre joint tap, so it adapts against the inverted joint error and
  // its taps move the same way as reader 0's. LMS_TAP1 is checked after
  // reset, for errors, at once before gear 1 and in mid-sector, and at the
  // end beat.
  task t_lms_snap_2r();
    ous_zone_cfg cfg;
    int taps[2][OUS_FSE_TAPS];
    int loaded[OUS_FSE_TAPS];
    int updates[2];
    int same;
    int opposite;
    int step[2];
    int records_before;
    bit [31:0] v;
    bit slverr;
    bit done;

    // Reset value, write errors, and the words past LMS_TAP1
    read_both(taps);
    foreach (taps[r, m]) expect_equal(taps[r][m], 0, $sformatf("reader %0d tap %0d after reset", r, m));
    for (int w = 0; w < OUS_LMS_TAP_WORDS; w++) begin
      env.apb.access(1'b1, OUS_REG_LMS_TAP0 + OUS_LMS_TAP_STRIDE + 12'(4 * w), $urandom(), 4'hF, v,
                     slverr);
      expect_true(slverr, "no PSLVERR on a write to LMS_TAP1");
      env.apb.access(1'b0, OUS_REG_LMS_TAP0 + 2 * OUS_LMS_TAP_STRIDE + 12'(4 * w), 0, 0, v, slverr);
      expect_true(slverr, "no PSLVERR on a read past LMS_TAP1");
    end

    env.channel.readers = 2;
    env.channel.reader_offset = '{-0.25, 0.5};
    env.channel.reader_gain = '{1.0, -0.8};
    env.channel.osr_milli = 1250;
    env.channel.pw50_centi = 200;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 1536;
    readback_zone_2r(0, 1250, 1'b1, cfg);
    zone_taps(cfg, loaded);
    env.select_zone(0);
    env.sink.set_random(100);
    env.adc.use_channel = 1'b1;
    env.cycles(OUS_LAT_NCO + 4);
    updates = '{env.sb.dp.fse.updates, env.sb.dp.fse_second.updates};
    records_before = env.sb.dp.acq.sectors.size();
    done = 1'b0;
    fork
      begin
        env.channel_sector();
        done = 1'b1;
      end
      begin
        // The start beat loads the taps 5 cycles after the rise, and gear 1
        // begins about 30 beats later
        env.cycles(20);
        snap_both(taps);
        for (int r = 0; r < 2; r++)
        expect_equal(taps_differ(taps[r], loaded), 0, $sformatf(
                     "reader %0d taps before gear 1 differ from the zone", r));
        while (!done && env.sb.dp.fse.updates < updates[0] + 120) env.cycles(1);
        snap_both(taps);
        for (int r = 0; r < 2; r++)
        expect_true(taps_differ(taps[r], loaded) > 0, $sformatf(
                    "reader %0d taps still the zone's after 120 updates", r));
        env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
      end
    join
    env.drain();
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[2:0], 3'b100, "LMS_SNAP after the end beat");
    read_both(taps);
    report_only();
    expect_handoff_2r(records_before, "inverted reader 1");
    expect_true(env.sb.dp.fse_second.centre_negative && !env.sb.dp.fse.centre_negative,
                "the model did not take reader 1's centre joint tap as negative");
    expect_true(env.sb.dp.fse.updates > updates[0] + 200 && env.sb.dp.fse_second.updates > updates[1] + 200,
                "fewer than 200 LMS updates on a reader");

    // Moves of the same tap on both readers
    same = 0;
    opposite = 0;
    foreach (loaded[m]) begin
      step[0] = taps[0][m] - loaded[m];
      step[1] = taps[1][m] - loaded[m];
      if (step[0] * step[1] > 0) same++;
      if (step[0] * step[1] < 0) opposite++;
    end
    $display("MEASURE lms snap 2r: %0d and %0d taps moved, %0d taps differ between readers, %0d moved the same way, %0d opposite",
             taps_differ(taps[0], loaded), taps_differ(taps[1], loaded), taps_differ(taps[0], taps[1]),
             same, opposite);
    expect_true(taps_differ(taps[0], loaded) >= 4 && taps_differ(taps[1], loaded) >= 4,
                "fewer than 4 taps moved on a reader");
    expect_true(taps_differ(taps[0], taps[1]) > 0, "LMS_TAP1 equals LMS_TAP");
    expect_true(same >= 4 && same >= 2 * opposite, "the inverted reader's taps did not follow reader 0's");
  endtask

  // Zone switch with acquisition between a zone whose reader 1 is offset by
  // 1 26/64 samples and one with no offset at another step, back to back:
  // the next sector rises as soon as its zone is staged, while the last
  // beats of the one before are still in the pipeline. Each sector must
  // demodulate and interpolate with its own zone's offsets.
  task t_zone_switch_2r();
    ous_zone_cfg cfg[2];
    bit [23:0] steps[2];
    int offsets[2][2];
    int order[3];
    real aims[3];
    real delay[2];
    real amplitude[2];
    real spb;
    real first;
    real aim;
    longint end_beat;
    longint gap;
    int records_before;
    int zone;
    int lead;
    int beats;
    ous_acq_sector r;
    bit [31:0] v;
    string what;
    steps = '{STEP_200, STEP_333};
    offsets = '{'{0, 90}, '{0, 0}};
    order = '{0, 1, 0};
    aims = '{0.18, -0.29, 0.05};
    amplitude = '{21.0, 19.0};
    lead = 1;
    for (int z = 0; z < 2; z++) begin
      cfg[z] = acq_zone(steps[z]);
      cfg[z].offset = '{9'(offsets[z][0]), 9'(offsets[z][1])};
      joint_centre(cfg[z], 128 + 22 * z, 128 - 22 * z);
      install_zone(z, cfg[z]);
    end
    env.select_zone(order[0]);
    end_beat = -1;
    gap = -1;
    foreach (order[n]) begin
      zone = order[n];
      what = $sformatf("sector %0d in zone %0d", n, zone);
      if (n > 0)
        while (env.sb.ctl.stale_now(4'(zone)) || env.sb.ctl.copying || !env.sb.ctl.staged_valid)
          env.cycles(1);

      // The start phase follows the last sector, so the preamble is placed
      // from any point and the aim is taken from the model's start phase
      env.align();
      acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
      if (end_beat >= 0) begin
        gap = acq_start_beat - end_beat;
        expect_true(gap < env.sb.dp.AtOut, $sformatf(
                    "%s starts %0d beats after the last end beat, which has left the pipeline", what, gap));
      end
      spb = step_real(steps[zone]);
      first = aims[n] * spb + 3.0;
      delay = '{real'(offsets[zone][0]) / 64.0, real'(offsets[zone][1]) / 64.0};
      beats = (zone == 0) ? 80 : 100;
      queue_preamble_pair(lead + beats + 2, spb, first, delay, amplitude);
      records_before = env.sb.dp.acq.sectors.size();
      fork
        env.gate_after(lead, beats);
        begin
          // The registers still hold the last sector's outcome
          env.cycles(lead + 12);
          env.regs.read(OUS_REG_ACQ_STEP, v);
          env.regs.read(OUS_REG_ACQ_PHASE, v);
          env.regs.read(OUS_REG_ACQ_MAG, v);
        end
        begin
          // The next zone is selected while the gate is still high, which
          // has no effect until it falls, so that its copy starts at once
          env.cycles(lead + beats - 4);
          if (n + 1 < $size(order)) env.gate.set_zone(4'(order[n+1]));
        end
      join
      end_beat = acq_start_beat + beats;
      r = handoff_record((env.sb.dp.acq.sectors.size() > records_before) ? records_before : -1, what);
      if (r == null) continue;
      check_readers(r, cfg[zone], what);
      expect_equal(env.sb.dp.acq.sectors[records_before].start_beat, acq_start_beat, {
                   what, ": start beat"});
      aim = wrap_bauds((first + 0.5 * spb - real'(lead * OUS_LANES) - step_real(r.start_phase)) / spb);
      check_aim(r, steps[zone], aim, what);
      $display("MEASURE zone switch 2r: %s, start %0d beats after the last end beat, hand-off baud %0d, jump %0.4f T for %0.4f T",
               what, gap, r.handoff_bidx, real'(r.jump) / real'(steps[zone]), aim);
    end
    env.drain();
    report_only();
    expect_equal(env.sb.ctl.zone_errors, 0, "zone errors in the switch");
  endtask

  // Acquisition failures on ous_2r: no preamble (low |D|), a sector that
  // ends before the hand-off, and hold on one reader from the hand-off beat
  // past the deadline. Each must set ACQ_FAIL and raise irq, and mark its
  // sector bad on the TLAST beat and in SECTOR_INFO, as with one reader.
  task t_acq_fail_2r();
    int causes[3];
    int lengths[3];
    int cause_bit[3];
    real amplitude[2];
    real delay[2];
    ous_zone_cfg cfg;
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int burst_at;
    string what;
    bit [31:0] v;
    causes = '{ous_acq_model::Cause_magnitude, ous_acq_model::Cause_end, ous_acq_model::Cause_deadline};
    cause_bit = '{OUS_AS_FAIL_MAG, OUS_AS_FAIL_END, OUS_AS_FAIL_DEADLINE};
    lengths = '{80, 12, 80};
    delay = '{-0.5, 1.25};
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd2, 6'h0, 10'd150});
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_ACQ_FAIL);
    foreach (causes[c]) begin
      what = $sformatf("failure cause %0d", causes[c]);
      cfg = acq_zone(STEP_200);
      cfg.offset = '{-9'sd32, 9'sd80};
      joint_centre(cfg, 128, 128);
      install_zone(c, cfg);
      env.select_zone(c);
      env.regs.clear_status();
      amplitude = (causes[c] == ous_acq_model::Cause_magnitude) ? '{0.0, 0.0} : '{21.0, 18.0};
      burst_at = -1;
      if (causes[c] == ous_acq_model::Cause_deadline) begin
        plan = new(STEP_200, 16, 96, 4, 3);
        plan.hold.delete();
        plan.run();
        burst_at = plan.handoff_beat();
      end
      acq_sector_pair(STEP_200, 0.2, lengths[c], delay, amplitude, 1, burst_at, record, 20);
      if (record < 0) ous_report::error(name, {what, ": the model made no acquisition record"});
      else begin
        r = env.sb.dp.acq.sectors[record];
        expect_true(r.fail && !r.handoff && r.fail_cause == causes[c], $sformatf(
                    "%s: the model decided hand-off %0d, failure %0d, cause %0d", what, r.handoff,
                    r.fail, r.fail_cause));
      end
      expect_true(env.sb.sys_vif.irq === 1'b1, {what, ": no irq after ACQ_FAIL"});
      env.regs.read(OUS_REG_ACQ_STEP, v);
      expect_equal(v[cause_bit[c]], 1, {what, ": failure bit of ACQ_STEP"});
      acq_verdict(1'b1, what);
      env.cycles(4);
      expect_true(env.sb.sys_vif.irq === 1'b0, {what, ": irq still high after STATUS was cleared"});
    end
  endtask

  // An acquisition register read in cycle t + after for the hand-off beat t,
  // by the register timing, from its value before the sector and after it
  function bit [31:0] acq_read_due(bit [11:0] addr, int after, bit [31:0] prior, bit [31:0] now);
    bit [31:0] v;
    if (after < 27) return prior;
    v = now;
    if (addr == OUS_REG_ACQ_STEP && after < 29) v[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] = '0;
    return v;
  endfunction

  // Reads back to back, one every two cycles, the first completing in cycle
  // `first` of the model's beat numbering
  task reads_from(longint first, bit [11:0] addrs[$], output bit [31:0] got[$]);
    bit [31:0] v;
    bit slverr;
    got.delete();
    while (env.sb.dp.cycle_count < first - 2) env.cycles(1);
    expect_equal(env.sb.dp.cycle_count, first - 2, "cycle before the first timed read");
    foreach (addrs[i]) begin
      env.apb.access(1'b0, addrs[i], 32'h0, 4'h0, v, slverr, i < addrs.size() - 1);
      got.push_back(v);
    end
    expect_equal(env.sb.dp.cycle_count, first + 2 * addrs.size() - 1, "cycle after the timed reads");
  endtask

  // Samples, tentative bits and bad flags in which two received sectors
  // differ, or -1 when one is missing
  function int rx_differ(ous_rx_sector a, ous_rx_sector b);
    int n;
    if (a == null || b == null) return -1;
    n = (a.count() > b.count()) ? a.count() - b.count() : b.count() - a.count();
    for (int k = 0; k < a.count() && k < b.count(); k++)
    if (a.sample[k] != b.sample[k] || a.bits[k] != b.bits[k]) n++;
    if (a.bad != b.bad) n++;
    return n;
  endfunction

  // Reader offsets beyond +-128 in an acquisition zone. Both the
  // interpolator and the demodulator must take the clamped offset, so every
  // pair below is the sector of +128/-128 written directly. The tracks are
  // 2 samples late on reader 0 and 2 early on reader 1. Each sector follows
  // a reset, so it starts from NCO phase 0 on the same beats, and the
  // registers and the stream are compared with the model and, without it,
  // with the first sector. ACQ_PHASE and ACQ_STEP are read back to back from
  // t + 26 or t + 27 of the hand-off beat t, so that the reads land on both
  // sides of each change.
  task t_acq_offset_clamp_2r();
    localparam int Lead = 6;
    localparam int Beats = 64;
    localparam int Handoff = 28;
    localparam real Aim = 0.31;
    int pairs[5][2];
    real delay[2];
    real amplitude[2];
    real spb;
    real first;
    bit [47:0] made0[$];
    bit [47:0] made1[$];
    ous_zone_cfg cfg;
    ous_acq_sector r;
    acq_plan plan;
    ous_rx_sector rx;
    ous_rx_sector reference_rx;
    bit [31:0] reference[3];
    bit [31:0] prior[2];
    bit [31:0] model_prior[2];
    bit [31:0] after[3];
    bit [31:0] model_after[2];
    bit [11:0] addrs[$];
    bit [31:0] got[$];
    longint start_phase;
    longint step;
    int record;
    int n;
    int skew;
    int at;
    int slot;
    string what;
    pairs = '{'{128, -128}, '{184, -163}, '{255, -256}, '{129, -129}, '{200, -200}};
    delay = '{2.0, -2.0};
    amplitude = '{21.0, 18.0};
    reference_rx = null;
    reference = '{0, 0, 0};

    // Window of 7 blocks of 16 bauds from baud 0: the last block ends in
    // beat s + 27, and two readers hand off a beat later
    plan = new(STEP_200, 0, 112, 4, 4);
    plan.hold.delete();
    plan.run();
    expect_equal(plan.handoff_beat(), Handoff, "planned hand-off beat");

    // The same beats for every sector, from NCO phase 0
    spb = step_real(STEP_200);
    first = (Aim - 0.5) * spb + real'(Lead * OUS_LANES);
    while (first > 4.0 * spb) first -= 4.0 * spb;
    preamble_beats(Lead + Beats + 2, spb, 2.0, first + delay[0], amplitude[0], 400, 0, 0.0, made0);
    preamble_beats(Lead + Beats + 2, spb, 2.0, first + delay[1], amplitude[1], 400, 0, 0.0, made1);

    foreach (pairs[k]) begin
      what = $sformatf("offsets %0d and %0d", pairs[k][0], pairs[k][1]);
      env.reset();
      cfg = acq_zone(STEP_200, 0, 112, 2, 4, 120, 0);
      cfg.offset = '{9'(pairs[k][0]), 9'(pairs[k][1])};
      joint_centre(cfg, 128, 128);
      install_zone(0, cfg);
      env.select_zone(0);
      env.regs.clear_status();
      env.regs.read(OUS_REG_ACQ_STEP, prior[0]);
      env.regs.read(OUS_REG_ACQ_PHASE, prior[1]);
      model_prior = '{env.sb.ctl.acq_step, env.sb.ctl.acq_phase};

      env.adc.queue.delete();
      env.adc.queue_second.delete();
      env.align();
      acq_start_beat = env.sb.dp.cycle_count + 1 + Lead;
      start_phase = idle_phase_at(acq_start_beat, step);
      expect_equal(start_phase, 0, {what, ": NCO phase on the start beat"});
      foreach (made0[m]) env.adc.queue.push_back(made0[m]);
      foreach (made1[m]) env.adc.queue_second.push_back(made1[m]);

      // Reads from t + 26 on even sectors and t + 27 on odd ones, starting
      // with ACQ_PHASE or ACQ_STEP in turn every two sectors
      skew = k % 2;
      if ((k / 2) % 2 == 0)
        addrs = '{OUS_REG_ACQ_PHASE, OUS_REG_ACQ_STEP, OUS_REG_ACQ_PHASE, OUS_REG_ACQ_STEP};
      else addrs = '{OUS_REG_ACQ_STEP, OUS_REG_ACQ_PHASE, OUS_REG_ACQ_STEP, OUS_REG_ACQ_PHASE};
      record = env.sb.dp.acq.sectors.size();
      n = env.sb.rx.size();
      fork
        env.gate_after(Lead, Beats);
        reads_from(acq_start_beat + Handoff + 26 + skew, addrs, got);
      join
      env.drain();
      env.regs.read(OUS_REG_ACQ_STEP, after[0]);
      env.regs.read(OUS_REG_ACQ_PHASE, after[1]);
      env.regs.read(OUS_REG_ACQ_MAG, after[2]);
      acq_verdict(1'b0, what);
      rx = (env.sb.rx.size() == n + 1) ? env.sb.rx[n] : null;
      expect_true(rx != null && rx.count() > 200, {what, ": sector not received whole"});

      // Against the model, which demodulates at the clamped offsets
      r = handoff_record((env.sb.dp.acq.sectors.size() > record) ? record : -1, what);
      if (r != null) begin
        check_readers(r, cfg, what);
        expect_equal(r.handoff_beat - acq_start_beat, Handoff, {what, ": hand-off beat"});
        check_aim(r, STEP_200, Aim, what);
        model_after = '{env.sb.ctl.acq_step, env.sb.ctl.acq_phase};
        expect_equal(model_after[1], r.reg_phase, {what, ": ACQ_PHASE of the model's register file"});
        expect_equal(after[0], model_after[0], {what, ": ACQ_STEP after the sector"});
        expect_equal(after[1], model_after[1], {what, ": ACQ_PHASE after the sector"});
        expect_equal(after[2], r.reg_mag, {what, ": ACQ_MAG after the sector"});
        foreach (got[i]) begin
          at = 26 + skew + 2 * i;
          slot = (addrs[i] == OUS_REG_ACQ_STEP) ? 0 : 1;
          expect_equal(got[i], acq_read_due(addrs[i], at, model_prior[slot], model_after[slot]), $sformatf(
                       "%s: 0x%03h read in t + %0d, model", what, addrs[i], at));
        end
      end

      // Against the sector of +128/-128, without the model
      if (k == 0) begin
        reference = after;
        reference_rx = rx;
        expect_true(after[0][OUS_AS_HANDOFF] && after[0][OUS_AS_VALID], {
                    what, ": ACQ_STEP without hand-off and estimate"});
      end else begin
        expect_equal(after[0], reference[0], {what, ": ACQ_STEP against +128/-128"});
        expect_equal(after[1], reference[1], {what, ": ACQ_PHASE against +128/-128"});
        expect_equal(after[2], reference[2], {what, ": ACQ_MAG against +128/-128"});
        foreach (got[i]) begin
          at = 26 + skew + 2 * i;
          slot = (addrs[i] == OUS_REG_ACQ_STEP) ? 0 : 1;
          expect_equal(got[i], acq_read_due(addrs[i], at, prior[slot], reference[slot]), $sformatf(
                       "%s: 0x%03h read in t + %0d, against +128/-128", what, addrs[i], at));
        end
        expect_equal(rx_differ(rx, reference_rx), 0, {
                     what, ": stream samples and bits that differ from +128/-128"});
      end
      $display("MEASURE acq offset clamp 2r: %s, ACQ_STEP 0x%08h ACQ_PHASE 0x%08h ACQ_MAG 0x%08h, %0d samples",
               what, after[0], after[1], after[2], (rx == null) ? -1 : rx.count());
    end
  endtask
