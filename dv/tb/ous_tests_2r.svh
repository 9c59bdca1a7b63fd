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
