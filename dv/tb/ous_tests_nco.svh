  // ---------------------------------------------------------------------
  // NCO placement rule, hand-off wrap and frequency limit, inside class ous_tests

  localparam bit [23:0] STEP_8_7 = 24'h492492;
  localparam bit [23:0] STEP_8_6 = 24'h555555;
  localparam bit [23:0] STEP_8_5 = 24'h666666;
  localparam bit [23:0] STEP_8_3 = 24'hAAAAAB;

  // Bauds as the model places them, against those the interpolator of the
  // design delivers (the instant monitor bound to it)
  ous_instant_pkg::instant_t model_instants[$];
  bit recording;
  int recorder;

  // Cases the model went through while recording
  int extra_instants;
  int saturated_up;
  int saturated_down;
  int run_up;
  int run_down;
  int longest_up;
  int longest_down;
  int past_step;
  int handoff_rows[5];
  int freq_lim_beats;

  // STATUS reads in the cycle before and the first cycle of a FREQ_LIM rise
  int freq_lim_before;
  int freq_lim_first;
  longint last_status_read;

  task record_start();
    ous_instant_pkg::log.delete();
    model_instants.delete();
    extra_instants = 0;
    saturated_up = 0;
    saturated_down = 0;
    run_up = 0;
    run_down = 0;
    longest_up = 0;
    longest_down = 0;
    past_step = 0;
    handoff_rows = '{0, 0, 0, 0, 0};
    freq_lim_beats = 0;
    recording = 1'b1;
    recorder++;

    // A watcher left from an earlier recording stops at its next cycle
    fork
      begin
        int id;
        id = recorder;
        while (recording && id == recorder) begin
          @(posedge env.sys_vif.clk);
          #0.1;
          if (recording && id == recorder) note_cycle();
        end
      end
    join_none
  endtask

  // One cycle, after the scoreboard has stepped the model through it
  function void note_cycle();
    ous_beat beat;
    ous_beat previous;
    ous_instant_pkg::instant_t entry;
    note_status_read();
    beat = env.sb.dp.find_beat(env.sb.dp.nco_beat);
    if (beat == null) return;
    if (beat.is_active()) begin
      for (int j = 0; j < int'(beat.slot_cnt); j++) begin
        entry.baud = (beat.bidx + j) % (1 << OUS_BIDX_W);
        entry.sample = beat.sidx;
        entry.lane = beat.slot_lane[j];
        entry.mu = beat.slot_mu[j];
        entry.epoch = beat.epoch;
        entry.track = beat.track;
        entry.hold = beat.hold;
        entry.step = 0;
        model_instants.push_back(entry);
      end
    end
    if (beat.nco_extra) extra_instants++;
    if (beat.nco_saturated && beat.nco_adjust > 0) saturated_up++;
    if (beat.nco_saturated && beat.nco_adjust < 0) saturated_down++;
    if (beat.nco_freq_lim) freq_lim_beats++;
    if (beat.acq_handoff && beat.is_active()) handoff_rows[handoff_row(beat.nco_wrap, beat.nco_extra)]++;
    run_up = (beat.loop_applied && beat.nco_adjust > 0) ? run_up + 1 : 0;
    run_down = (beat.loop_applied && beat.nco_adjust < 0) ? run_down + 1 : 0;
    if (run_up > longest_up) longest_up = run_up;
    if (run_down > longest_down) longest_down = run_down;

    // A positive adjustment that puts the next beat's first instant past T
    previous = env.sb.dp.find_beat(env.sb.dp.nco_beat - 1);
    if (previous != null && previous.is_active() && !previous.acq_handoff &&
        beat.nco_phase >= previous.nco_step_used)
      past_step++;
  endfunction

  // A STATUS read that completed in the cycle the scoreboard just stepped,
  // placed against the FREQ_LIM bit of the register model's history
  function void note_status_read();
    longint c;
    int here;
    int earlier;
    bit now_set;
    bit before_set;
    c = env.sb.ctl.now - 1;
    if (c < 2) return;
    here = int'(c % env.sb.ctl.HIST);
    earlier = int'((c - 1) % env.sb.ctl.HIST);
    if (env.sb.ctl.hist_cycle[here] != c || env.sb.ctl.hist_cycle[earlier] != c - 1) return;
    now_set = env.sb.ctl.hist[here][env.sb.ctl.V_STATUS][env.sb.ctl.ST_FREQ_LIM];
    before_set = env.sb.ctl.hist[earlier][env.sb.ctl.V_STATUS][env.sb.ctl.ST_FREQ_LIM];
    if (now_set && !before_set) begin
      if (status_read_in(c)) freq_lim_first++;
      if (last_status_read == c - 1) freq_lim_before++;
    end
    if (status_read_in(c)) last_status_read = c;
  endfunction

  function bit status_read_in(longint c);
    ous_cycle_t s;
    if (env.sb.ctl.now - 1 != c) return 1'b0;
    s = env.sb.prev;
    return s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 && s.pwrite === 1'b0 &&
        s.paddr == OUS_REG_STATUS;
  endfunction

  // Every baud delivered since record_start: index, sample index, lane, mu
  // and epoch as the model has them
  function void record_check(string what);
    int count;
    int wrong;
    ous_instant_pkg::instant_t got;
    ous_instant_pkg::instant_t want;
    recording = 1'b0;
    count = (ous_instant_pkg::log.size() < model_instants.size()) ? ous_instant_pkg::log.size() :
        model_instants.size();
    expect_equal(ous_instant_pkg::log.size(), model_instants.size(), {what, ": bauds delivered"});
    expect_true(count > 0, {what, ": no baud delivered"});
    wrong = 0;
    for (int k = 0; k < count; k++) begin
      got  = ous_instant_pkg::log[k];
      want = model_instants[k];
      if (got.baud != want.baud || got.sample != want.sample || got.lane != want.lane ||
          got.mu != want.mu || got.epoch != want.epoch) begin
        wrong++;
        if (wrong <= 5)
          ous_report::error(name, $sformatf(
                            "%s: baud %0d of the record is index %0d sample %0d lane %0d mu %0d epoch %0d, model index %0d sample %0d lane %0d mu %0d epoch %0d",
                            what, k, got.baud, got.sample, got.lane, got.mu, got.epoch, want.baud,
                            want.sample, want.lane, want.mu, want.epoch));
      end
    end
    checks++;
    $display("MEASURE nco %s: %0d bauds compared, %0d differ", what, count, wrong);
  endfunction

  // A sawtooth of positive codes, falling over `fall` beats and rising over
  // `rise`. The detector sum keeps the sign of the slope, so the loop makes
  // runs of large adjustments both ways, and the longer fall walks the next
  // instant back through a whole step.
  function void queue_sawtooth(int beats, int lead, int fall, int rise);
    bit [47:0] b;
    int n;
    int period;
    int level;
    period = OUS_LANES * (fall + rise);
    for (int k = 0; k < lead; k++) env.adc.queue.push_back('0);
    for (int m = 0; m < beats; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        n = (OUS_LANES * m + i) % period;
        if (n < OUS_LANES * fall) level = 30 - (30 * n) / (OUS_LANES * fall);
        else level = (30 * (n - OUS_LANES * fall)) / (OUS_LANES * rise);
        b[6*i+:6] = 6'(1 + level);
      end
      env.adc.queue.push_back(b);
    end
  endfunction

  // A ramp of positive codes over `beats` beats, rising or falling
  function void queue_ramp(int beats, int lead, bit rising);
    bit [47:0] b;
    int code;
    for (int k = 0; k < lead; k++) env.adc.queue.push_back('0);
    for (int m = 0; m < beats; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        code = 2 + (29 * (OUS_LANES * m + i)) / (OUS_LANES * beats);
        b[6*i+:6] = 6'(rising ? code : 33 - code);
      end
      env.adc.queue.push_back(b);
    end
  endfunction

  // A transparent zone whose loop closes at baud 8 with gain shifts kp, ki
  function ous_zone_cfg loop_zone(bit [23:0] step, int kp, int ki);
    ous_zone_cfg cfg;
    cfg = new();
    cfg.transparent(step);
    cfg.handoff = 16'd8;
    cfg.kp[0] = 5'(kp);
    cfg.ki[0] = 5'(ki);
    cfg.gear1 = 16'hFFFF;
    cfg.gear2 = 16'hFFFF;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------
  // Every step of the list under runs of large adjustments both ways. At
  // 8/7 the zone step is clamped to the minimum and raises STEP_SAT.

  task t_nco_steps();
    bit [23:0] steps[7];
    bit [31:0] info;
    bit [31:0] status;
    bit [31:0] v;
    int sat_before;
    int beats;
    int extra;
    int up;
    int down;
    int sat_up;
    int sat_down;
    steps = '{STEP_8_7, NCO_STEP_MIN[23:0], STEP_8_6, STEP_8_5, STEP_200, STEP_8_3, NCO_STEP_MAX[23:0]};
    beats = 72;
    foreach (steps[k]) begin
      extra = 0;
      up = 0;
      down = 0;
      sat_up = 0;
      sat_down = 0;
      sat_before = env.sb.sat_events;

      // Near the smallest step the next instant drifts by 1/8 a beat of its
      // own, which a saturated pull just cancels, so a smaller gain is
      // tried when the first sector made no extra instant
      for (int pass = 0; pass < 3 && (pass == 0 || extra == 0); pass++) begin
        install_zone(k % 2, loop_zone(steps[k], pass, 31));
        env.select_zone(k % 2);
        env.regs.clear_status();
        record_start();
        queue_sawtooth(beats, 3, 12, 4);
        env.gate_after(3, beats);
        env.drain();
        record_check($sformatf("step %06h kp %0d", steps[k], pass));
        sector_report(info, status);
        env.regs.read(OUS_REG_NCO_STEP, v);
        $display("MEASURE nco step %06h kp %0d: %0d extra instants, runs of %0d up and %0d down, %0d and %0d saturated, %0d past T",
                 steps[k], pass, extra_instants, longest_up, longest_down, saturated_up,
                 saturated_down, past_step);
        extra += extra_instants;
        if (longest_up > up) up = longest_up;
        if (longest_down > down) down = longest_down;
        sat_up += saturated_up;
        sat_down += saturated_down;
        if (steps[k] == STEP_8_7 && pass == 0) expect_true(status[OUS_ST_STEP_SAT], "step 8/7: no STEP_SAT");
        if (env.sb.rx.size() > 0) expect_true(!env.sb.rx[$].bad, "sector marked bad");
      end
      expect_true(extra > 0, $sformatf("step %06h: no extra instant", steps[k]));
      expect_true(up >= 3 && down >= 3, $sformatf(
                  "step %06h: runs of positive and negative adjustments of %0d and %0d beats",
                  steps[k], up, down));
      expect_true(sat_up > 0 && sat_down > 0, $sformatf(
                  "step %06h: adjustments saturated up %0d and down %0d times", steps[k], sat_up,
                  sat_down));
      if (steps[k] == STEP_8_7)
        expect_true(env.sb.sat_events > sat_before, "step 8/7: the model did not clamp the zone step");
    end
  endtask

  // Acquisition of a planned sector, run apart from the bench on the beats
  // it will receive, with the reader count of the design (both readers get
  // the same beats)
  function ous_acq_sector nco_plan(ous_zone_cfg cfg, bit [47:0] made[$], int lead, int beats);
    ous_acq_model model;
    ous_beat list[$];
    ous_beat b;
    ous_beat second;
    bit [31:0] stage[OUS_ZONE_WORDS];
    ous_acq_sector sector;
    model = new(OUS_TB_READERS);
    foreach (stage[w]) stage[w] = cfg.word(w);
    for (int k = 0; k <= lead + beats && k < made.size(); k++) begin
      b = new();
      b.clear(k);
      if (k == lead) b.sf = (4'b1 << OUS_SF_START) | (4'b1 << OUS_SF_ACTIVE);
      else if (k > lead && k < lead + beats) b.sf = 4'b1 << OUS_SF_ACTIVE;
      else if (k == lead + beats) b.sf = 4'b1 << OUS_SF_END;
      for (int i = 0; i < OUS_LANES; i++) b.fse_y[i] = 4 * int'($signed(made[k][6*i+:6]));
      second = null;
      if (OUS_TB_READERS > 1) begin
        second = new();
        second.clear(k);
        second.sf = b.sf;
        second.fse_y = b.fse_y;
      end
      model.process(b, stage, second);
      list.push_back(b);
    end
    if (model.sectors.size() == 0) return null;
    sector = model.sectors[0];
    sector.start_phase = 0;
    for (int k = lead; k < list.size(); k++) model.decide(list[k]);
    return sector;
  endfunction

  // Row of the hand-off rule: 1 the jump lands in the next beat, 2 too late
  // for it (m = -1), 3 one more instant of this beat, 4 no room (m = +1)
  function int handoff_row(int wrap, bit extra);
    if (wrap < 0) return 2;
    if (wrap > 0) return 4;
    return extra ? 3 : 1;
  endfunction

  // The row a planned hand-off falls in, worked out from the rule with the
  // NCO at phase 0 on the start beat: the next instant Q, the last regular
  // instant 8 + Q - S and n_0 follow from k'
  function int planned_row(ous_acq_sector plan, longint step, int lead);
    longint q;
    longint v;
    longint regular;
    q = plan.handoff_bidx * step - (plan.handoff_beat - lead + 1) * EIGHT;
    v = q + plan.jump;
    regular = (EIGHT + q) / step;
    if (v >= EIGHT - plan.step_estimate) return 2;
    if (v >= 0) return 1;
    if (regular <= OUS_SLOTS - 1 && ((EIGHT + v) >>> OUS_FRAC_W) > ((EIGHT + q - step) >>> OUS_FRAC_W))
      return 3;
    return 4;
  endfunction

  // ---------------------------------------------------------------------
  // Hand-off jumps from -T/2 to +T/2 and every row of the hand-off rule.
  // Each sector follows a reset, so that the NCO starts at phase 0 and the
  // plan is exact. The settle is searched for a hand-off whose next instant
  // Q puts the jump in the wanted row, and the reference phase then sets
  // the error. At S = 2.0 from phase 0 every Q is 0, so a jump of -T/2 gives
  // one more instant there. A repeated baud needs a step above about 3.2,
  // and at 3.33 from phase 0 every Q lies on a third of a sample, none of
  // them high enough, so it is taken at 3.75. A skipped baud needs a small
  // step.

  task t_nco_handoff();
    bit [23:0] steps[4];
    int targets[5];
    int wanted[4][5];
    ous_zone_cfg cfg;
    ous_acq_sector plan;
    ous_acq_sector r;
    bit [47:0] made[$];
    bit [31:0] v;
    longint start_phase;
    longint step;
    real jump_min;
    real jump_max;
    int row;
    int record;
    int lead;
    int beats;
    int sectors;
    int seen[5];
    bit found;
    real spb;
    real first;
    steps = '{STEP_200, STEP_333, NCO_STEP_MAX[23:0], STEP_125};
    // Phase errors in 2^-16 baud: -T/2 is the largest positive error
    targets = '{32767, 16384, 0, -16384, -32768};
    wanted = '{'{3, 0, 1, 0, 0}, '{0, -1, 1, -1, 0}, '{0, -1, -1, -1, 2}, '{4, -1, 1, -1, 0}};
    lead = 6;
    beats = 90;
    jump_min = 0.0;
    jump_max = 0.0;
    sectors = 0;
    seen = '{0, 0, 0, 0, 0};
    foreach (steps[s]) begin
      spb = step_real(steps[s]);
      first = (0.3 - 0.5) * spb + real'(lead * OUS_LANES);
      while (first > 4.0 * spb) first -= 4.0 * spb;
      preamble_beats(lead + beats + 2, spb, 2.0, first, 22.0, 400, 0, 0.0, made);
      foreach (targets[t]) begin
        if (wanted[s][t] < 0) continue;
        found = 1'b0;
        for (int settle = 8; settle < 48 && !found; settle++) begin
          cfg = acq_zone(steps[s], settle, 96, 2, 3, 200);
          plan = nco_plan(cfg, made, lead, beats);
          if (plan == null || !plan.handoff) continue;
          cfg.acq_ref = 16'((int'(cfg.acq_ref) + plan.phase_error - targets[t]) & 16'hFFFF);
          plan = nco_plan(cfg, made, lead, beats);
          if (plan == null || !plan.handoff || plan.phase_error != targets[t]) continue;
          row = planned_row(plan, longint'(steps[s]), lead);
          found = (wanted[s][t] == 0) || (row == wanted[s][t]);
        end
        if (!found) begin
          ous_report::error(name, $sformatf("step %06h: no settle gives a hand-off in row %0d",
                                            steps[s], wanted[s][t]));
          continue;
        end

        env.reset();
        install_zone(0, cfg);
        env.select_zone(0);
        env.regs.clear_status();
        env.adc.queue.delete();
        env.align();
        acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
        start_phase = idle_phase_at(acq_start_beat, step);
        expect_equal(start_phase, 0, "idle NCO phase after reset");
        foreach (made[m]) env.adc.queue.push_back(made[m]);
        record = env.sb.dp.acq.sectors.size();
        record_start();
        env.gate_after(lead, beats);
        env.drain();
        record_check($sformatf("step %06h error %0d", steps[s], targets[t]));
        record = (env.sb.dp.acq.sectors.size() > record) ? record : -1;
        r = handoff_record(record, $sformatf("step %06h error %0d", steps[s], targets[t]));
        acq_verdict(1'b0, $sformatf("step %06h error %0d", steps[s], targets[t]));
        env.regs.read(OUS_REG_ACQ_STEP, v);
        sectors++;
        if (r == null) continue;
        expect_equal(r.phase_error, targets[t], "phase error of the sector");
        expect_equal(r.jump, plan.jump, "jump of the sector against the plan");
        expect_equal(handoff_rows[row], 1, $sformatf("step %06h: hand-off in row %0d as planned",
                                                     steps[s], row));
        foreach (seen[k]) seen[k] += handoff_rows[k];
        if (real'(r.jump) / real'(r.step_estimate) < jump_min) jump_min = real'(r.jump) / real'(r.step_estimate);
        if (real'(r.jump) / real'(r.step_estimate) > jump_max) jump_max = real'(r.jump) / real'(r.step_estimate);
        $display("MEASURE nco hand-off: step %06h, jump %0d (%0.3f T), row %0d, ACQ_STEP %08h",
                 steps[s], r.jump, real'(r.jump) / real'(r.step_estimate), row, v);
      end
    end
    expect_equal(sectors, 13, "hand-off sectors run");
    expect_true(seen[1] > 0 && seen[2] > 0 && seen[3] > 0 && seen[4] > 0, $sformatf(
                "hand-offs in rows 1 to 4 of the rule: %0d, %0d, %0d and %0d", seen[1], seen[2],
                seen[3], seen[4]));
    expect_true(jump_min < -0.499 && jump_max > 0.499, $sformatf(
                "jumps reach -T/2 and +T/2 (%0.4f T to %0.4f T)", jump_min, jump_max));
  endtask

  // ---------------------------------------------------------------------
  // Frequency limit: reached both ways, a gear shift and hold while
  // limited, a switch to an unlimited zone and back, and FREQ_LIM read in
  // the cycle before and the first cycle it reads set.

  task status_burst(int parity, ref bit done);
    bit [11:0] addrs[$];
    env.cycles(parity);
    while (!done) begin
      addrs.delete();
      repeat (16) addrs.push_back(OUS_REG_STATUS);
      env.apb.burst(addrs);
      env.cycles(2);
    end
  endtask

  // One ramp sector on `zone`, with STATUS read back to back throughout
  task limit_sector(int zone, bit rising, int parity, int hold_beat = -1);
    bit done;
    int beats;
    beats = 90;
    env.select_zone(zone);
    env.regs.clear_status();
    queue_ramp(beats, 3, rising);
    if (hold_beat >= 0)
      for (int m = hold_beat; m < hold_beat + 4; m++) env.adc.queue[3+m] = '0;
    done = 1'b0;
    fork
      begin
        env.gate_after(3, beats);
        env.cycles(40);
        done = 1'b1;
      end
      status_burst(parity, done);
    join
    env.drain();
  endtask

  task t_nco_freq_limit();
    ous_zone_cfg limited;
    ous_zone_cfg unlimited;
    bit [31:0] info;
    bit [31:0] status;
    bit [31:0] v;
    longint limit;
    longint reference;
    int before_gear;
    int after_gear;
    int hold_beats;
    int hold_bad;
    int outside;
    int attempts;
    ous_beat beat;
    ous_beat source;

    limit = 'h300;
    reference = STEP_200;
    limited = loop_zone(STEP_200, 20, 0);
    limited.freq_limit = 16'(limit);
    limited.freq_limit_on = 1'b1;
    limited.gear1 = 16'd120;
    limited.kp[1] = 5'd20;
    limited.ki[1] = 5'd1;
    unlimited = loop_zone(STEP_200, 20, 0);
    install_zone(0, limited);
    install_zone(1, unlimited);
    env.regs.write(OUS_REG_DROPOUT_CTRL, {8'h0, 8'd1, 2'h0, 14'd200});
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << env.sb.ctl.ST_FREQ_LIM);
    freq_lim_before = 0;
    freq_lim_first = 0;
    last_status_read = -1;

    // Up, then down, on the limited zone
    for (int k = 0; k < 2; k++) begin
      record_start();
      limit_sector(0, k == 0, k);
      record_check(k == 0 ? "limit up" : "limit down");
      sector_report(info, status);
      env.regs.read(OUS_REG_NCO_STEP, v);
      expect_true(freq_lim_beats > 0, $sformatf("limited zone, ramp %s: the limit never held",
                                                k == 0 ? "up" : "down"));
      expect_true(status[env.sb.ctl.ST_FREQ_LIM], "no FREQ_LIM after a limited sector");
      expect_equal(v, (k == 0) ? reference + limit : reference - limit, "step held at the limit");
    end

    // The same ramp on the unlimited zone must pass the limit, then the
    // limited zone again, with hold and a gear shift while limited
    record_start();
    limit_sector(1, 1'b1, 0);
    record_check("unlimited");
    sector_report(info, status);
    env.regs.read(OUS_REG_NCO_STEP, v);
    expect_true(!status[env.sb.ctl.ST_FREQ_LIM] && freq_lim_beats == 0, "FREQ_LIM on the unlimited zone");
    expect_true(v > reference + limit, $sformatf("the unlimited zone stopped at step %06h", v));

    record_start();
    before_gear = 0;
    after_gear = 0;
    hold_beats = 0;
    hold_bad = 0;
    outside = 0;
    fork
      limit_sector(0, 1'b1, 1, 60);
      begin
        // Watch the NCO beats of the sector: limited before and after the
        // gear shift, frozen under hold, never outside the limit
        repeat (200) begin
          @(posedge env.sys_vif.clk);
          #0.1;
          beat = env.sb.dp.find_beat(env.sb.dp.nco_beat);
          if (beat == null || !beat.is_active() || beat.is_start()) continue;
          if (beat.nco_step_next > reference + limit || beat.nco_step_next < reference - limit) outside++;
          if (beat.hold) begin
            hold_beats++;
            if (beat.nco_step_next != beat.nco_step_used || beat.nco_freq_lim) hold_bad++;
          end
          source = env.sb.dp.find_beat(env.sb.dp.nco_beat - LOOP_BEATS);
          if (beat.nco_freq_lim && source != null && source.gear == 0) before_gear++;
          if (beat.nco_freq_lim && source != null && source.gear == 1) after_gear++;
        end
      end
    join
    record_check("limit with hold and gear shift");
    sector_report(info, status);
    env.regs.read(OUS_REG_NCO_STEP, v);
    expect_true(hold_beats >= 4 && hold_bad == 0, $sformatf(
                "hold while limited: %0d hold beats, %0d moved the step", hold_beats, hold_bad));
    expect_true(before_gear > 0 && after_gear > 0, $sformatf(
                "limit held %0d times before and %0d after the gear shift", before_gear, after_gear));
    expect_equal(outside, 0, "steps outside the limit");

    // Further limited sectors until FREQ_LIM was read on both sides of a rise
    attempts = 0;
    while ((freq_lim_before == 0 || freq_lim_first == 0) && attempts < 4) begin
      record_start();
      limit_sector(0, attempts % 2 == 0, attempts % 2);
      record_check("limit timing");
      report_only();
      attempts++;
    end
    $display("MEASURE nco limit: FREQ_LIM read %0d times in the cycle before a rise, %0d in its first cycle",
             freq_lim_before, freq_lim_first);
    expect_true(freq_lim_before > 0 && freq_lim_first > 0,
                "FREQ_LIM not read in the cycle before and the first cycle of a rise");
  endtask
