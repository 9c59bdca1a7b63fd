  // ---------------------------------------------------------------------
  // Acquisition, inside class ous_tests

  // We make the preamble here rather than in the channel, so that its phase
  // against the sector's NCO instants is known. The zones are transparent
  // (equalizer output four times the ADC code) with g0 alone as target, so
  // the right instants are the bit centres of the 2T pattern.
  localparam longint EIGHT = longint'(8) <<< OUS_FRAC_W;

  // The plan class comes after the tests that use it
  typedef class acq_plan;

  // Beat index, in model cycles, of the start beat of the next gate_after
  longint acq_start_beat;

  // Acquisition zone with a transparent path
  function ous_zone_cfg acq_zone(bit [23:0] step, int settle = 16, int window = 96, int block = 2,
                                 int lag = 3, int deadline = 160, int dmin = 2);
    ous_zone_cfg cfg;
    cfg = new();
    cfg.transparent(step);
    cfg.kp[0] = 5'd8;
    cfg.ki[0] = 5'd14;
    cfg.gear1 = 16'hFFFF;
    cfg.gear2 = 16'hFFFF;
    cfg.acquisition(settle, window, block, lag, deadline, dmin);
    return cfg;
  endfunction

  // NCO phase on the beat `beat` (model numbering), running idle from the
  // model's NCO state. Only valid while nothing is in flight.
  function longint idle_phase_at(longint beat, output longint step);
    longint phase;
    longint next_beat;
    int count;
    phase = env.sb.dp.itp.phase;
    step = env.sb.dp.itp.step;
    next_beat = env.sb.dp.cycle_count - env.sb.dp.AtNco;
    for (longint t = next_beat; t < beat; t++) begin
      count = 0;
      for (int j = 0; j < OUS_SLOTS; j++) if (phase + j * step < EIGHT) count++;
      phase = phase + count * step - EIGHT;
    end
    return phase;
  endfunction

  // Lorentzian 2T preamble, then random data. Cell boundaries lie at
  // first + k * spb samples from lane 0 of the first queued beat, and the
  // pattern changes level on every second boundary. An isolated transition
  // peaks at `amplitude` codes.
  function void queue_preamble(int beats, real spb, real pw50, real first, real amplitude,
                               int preamble_bits, int data_bits = 0, real noise = 0.0);
    bit [47:0] made[$];
    preamble_beats(beats, spb, pw50, first, amplitude, preamble_bits, data_bits, noise, made);
    foreach (made[m]) env.adc.queue.push_back(made[m]);
  endfunction

  function void preamble_beats(int beats, real spb, real pw50, real first, real amplitude,
                               int preamble_bits, int data_bits, real noise,
                               output bit [47:0] made[$]);
    real edge_time[$];
    real edge_sign[$];
    int level;
    int next_level;
    int total;
    int low;
    real t;
    real x;
    real sum;
    bit [47:0] b;
    int code;

    // Transitions, starting well ahead of the first beat
    made.delete();
    level = -1;
    total = preamble_bits + data_bits;
    for (int k = -24; k < total; k++) begin
      if (k < preamble_bits) next_level = ((((k % 4) + 4) % 4) < 2) ? 1 : -1;
      else next_level = $urandom_range(1) ? 1 : -1;
      if (next_level != level) begin
        edge_time.push_back(first + real'(k) * spb);
        edge_sign.push_back(real'(next_level - level) / 2.0);
      end
      level = next_level;
    end

    low = 0;
    for (int m = 0; m < beats; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        t = real'(OUS_LANES * m + i);
        sum = 0.0;
        while (low < edge_time.size() && edge_time[low] < t - 20.0 * pw50 * spb) low++;
        for (int e = low; e < edge_time.size(); e++) begin
          x = 2.0 * (t - edge_time[e]) / (pw50 * spb);
          if (x < -40.0) break;
          sum += edge_sign[e] / (1.0 + x * x);
        end
        sum = amplitude * sum;
        if (noise > 0.0) sum += noise * env.channel.gauss();
        code = $rtoi($floor(sum + 0.5));
        if (code > 31) code = 31;
        if (code < -32) code = -32;
        b[6*i+:6] = 6'(code);
      end
      made.push_back(b);
    end
  endfunction

  // One acquisition sector. The bit centres sit `offset` bauds after the
  // NCO instants of the zone step (so the jump should be about `offset`
  // bauds), the true baud is `ppm` longer than the zone step. Returns the
  // index of the model's acquisition record, or -1.
  task acq_sector(bit [23:0] zone_step, real offset, int beats, int preamble_bits = 400,
                  real ppm = 0.0, real pw50 = 2.0, real noise = 0.0, int lead = 6,
                  output int record);
    longint start_phase;
    longint step;
    real spb;
    real first;
    int records_before;
    env.adc.queue.delete();
    env.align();
    acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
    start_phase = idle_phase_at(acq_start_beat, step);
    spb = real'(zone_step) / real'(longint'(1) <<< OUS_FRAC_W) * (1.0 + ppm * 1.0e-6);
    first = real'(start_phase) / real'(longint'(1) <<< OUS_FRAC_W) + (offset - 0.5) * spb +
        real'(lead * OUS_LANES);

    // Back the pattern up by whole periods so it runs through the lead
    while (first > 4.0 * spb) first -= 4.0 * spb;
    queue_preamble(lead + beats + 2, spb, pw50, first, 22.0, preamble_bits, 64, noise);
    records_before = env.sb.dp.acq.sectors.size();
    env.gate_after(lead, beats);
    env.drain();
    record = (env.sb.dp.acq.sectors.size() > records_before) ? records_before : -1;
    if (record >= 0)
      expect_equal(env.sb.dp.acq.sectors[record].start_phase, start_phase,
                   "start phase predicted for the preamble");
  endtask

  // Wrapped difference of two phases, in bauds, within [-0.5, 0.5)
  function real wrap_bauds(real x);
    return x - $floor(x + 0.5);
  endfunction

  function real step_real(longint step);
    return real'(step) / real'(longint'(1) <<< OUS_FRAC_W);
  endfunction

  // The record of a sector that must have handed off
  function ous_acq_sector handoff_record(int record, string what);
    ous_acq_sector r;
    if (record < 0) begin
      ous_report::error(name, {what, ": the model made no acquisition record"});
      return null;
    end
    r = env.sb.dp.acq.sectors[record];
    expect_true(r.handoff && !r.fail, $sformatf("%s: acquisition did not hand off (cause %0d)", what,
                                                r.fail_cause));
    return r;
  endfunction

  // The last received sector and the registers after it
  task acq_verdict(bit fail, string what);
    bit [31:0] info;
    bit [31:0] status;
    sector_report(info, status);
    expect_equal(info[OUS_SI_ACQ_FAIL], fail, {what, ": SECTOR_INFO acquisition fail"});
    expect_equal(status[OUS_ST_ACQ_FAIL], fail, {what, ": STATUS.ACQ_FAIL"});
    expect_equal(info[OUS_SI_BAD], fail, {what, ": SECTOR_INFO bad"});
    if (env.sb.rx.size() > 0) expect_equal(env.sb.rx[$].bad, fail, {what, ": bad flag on TLAST"});
    else ous_report::error(name, {what, ": no sector received"});
  endtask

  // Hand-off by baud 120 at the extreme steps, with the jump and the step
  // estimate against the preamble that was sent (DR-2). Each window is the
  // longest up to 96 bauds that meets the deadline on this top by the rule.
  task t_acq_latency();
    bit [23:0] steps[3];
    real offsets[3];
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int window;
    int count;
    int served;
    real error;
    bit [31:0] v;
    steps = '{STEP_125, STEP_200, STEP_333};
    offsets = '{0.31, -0.22, 0.12};
    foreach (steps[s]) begin
      window = window_for(steps[s], 16, 4, 120, 96);
      install_zone(s, acq_zone(steps[s], 16, window, 2, 3, 120));
      env.select_zone(s);
      env.regs.clear_status();
      plan = new(steps[s], 16, window, 4, 3);
      plan.run();
      count = plan.nominal_bauds(plan.handoff_beat(), steps[s]);
      acq_sector(steps[s], offsets[s], 60 + 20 * s, 400, 0.0, 2.0, 0.0, 6, record);
      r = handoff_record(record, $sformatf("OSR step %06h", steps[s]));
      env.regs.read(OUS_REG_ACQ_STEP, v);
      acq_verdict(1'b0, $sformatf("OSR step %06h", steps[s]));
      if (r == null) continue;
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), "hand-off beat");
      expect_equal(r.nominal_bauds, count, "nominal count of the hand-off beat");
      expect_true(
          r.handoff_bidx >= 16 + window && r.handoff_bidx <= count, $sformatf(
          "hand-off baud %0d before the window end or past the count %0d", r.handoff_bidx, count));
      served = r.handoff_bidx + int'($signed(v[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W]));
      expect_true(served <= 120, $sformatf("first baud served %0d after baud 120", served));
      error = wrap_bauds(real'(r.jump) / real'(steps[s]) - offsets[s]);
      $display("MEASURE acq latency: step %06h hand-off baud %0d, jump %0.4f T for %0.4f T, step %0.1f ppm",
               steps[s], r.handoff_bidx, real'(r.jump) / real'(steps[s]), offsets[s],
               (real'(r.step_estimate) / real'(steps[s]) - 1.0) * 1.0e6);
      expect_true(error < 0.04 && error > -0.04, $sformatf(
                  "jump %0.4f T, preamble needs %0.4f T", real'(r.jump) / real'(steps[s]), offsets[s]));
      expect_true(r.step_estimate > steps[s] - steps[s] / 2000 &&
                  r.step_estimate < steps[s] + steps[s] / 2000, "step estimate off by 500 ppm");
    end
  endtask

  // A large jump with a hot loop: sums of bauds before the jump, and the
  // pair that straddles it, must not reach the NCO (DR-3)
  task t_acq_jump();
    ous_zone_cfg cfg;
    ous_acq_sector r;
    int record;
    real offsets[2];
    offsets = '{-0.45, 0.45};
    foreach (offsets[s]) begin
      cfg = acq_zone(STEP_200);
      cfg.kp[0] = 5'd3;
      cfg.ki[0] = 5'd9;
      install_zone(0, cfg);
      env.select_zone(0);
      acq_sector(STEP_200, offsets[s], 80, 400, 0.0, 2.0, 0.0, 6, record);
      r = handoff_record(record, $sformatf("jump %0.2f T", offsets[s]));
      acq_verdict(1'b0, "large jump");
      if (r == null) continue;
      expect_true(r.jump * (offsets[s] < 0 ? -1 : 1) > longint'(STEP_200) / 4, $sformatf(
                  "jump %0d for a preamble %0.2f T away", r.jump, offsets[s]));
      expect_equal(r.applied_before_jump, 0, "loop results applied from before the jump");
      expect_equal(r.straddle_pairs, 1, "detector pairs across the epoch change seen by the slicer");
      expect_true(r.applied_after_jump > 0, "no loop result applied after the jump");
    end
  endtask

  // Window of a sector worked out here from the acquisition rules, for a
  // set of hold beats counted from the start beat
  class acq_plan;
    longint rstep;
    int settle;
    int lb;
    int lag;
    int pair_target;
    bit hold[int];
    int block_end;
    int window_beat;
    int discarded;
    int late[$];
    int early[$];

    function new(bit [23:0] step, int settle, int window, int lb, int lag);
      this.rstep = ((longint'(1) <<< 46) + longint'(step) / 2) / longint'(step);
      this.settle = settle;
      this.lb = lb;
      this.lag = lag;
      pair_target = ((window >> lb) - lag > 1) ? (window >> lb) - lag : 1;
    endfunction

    // First sample of block m, counted from lane 0 of the start beat
    function longint first_sample(int m);
      longint bound;
      bound = longint'(settle + (m << lb)) <<< 24;
      return (bound + rstep - 1) / rstep;
    endfunction

    function bit block_held(int m);
      for (longint b = first_sample(m) / 8; b <= (first_sample(m + 1) - 1) / 8; b++)
        if (hold.exists(int'(b))) return 1;
      return 0;
    endfunction

    function void run();
      bit valid[64];
      int pairs;
      late.delete();
      early.delete();
      discarded = 0;
      block_end = -1;
      window_beat = -1;
      pairs = 0;
      for (int m = 0; m < 64; m++) begin
        valid[m] = !block_held(m);
        if (!valid[m]) begin
          discarded++;
          continue;
        end
        if (m >= lag && valid[m-lag]) begin
          late.push_back(m);
          early.push_back(m - lag);
          pairs++;
          if (pairs == pair_target) begin
            block_end = m;
            window_beat = int'((first_sample(m + 1) - 1) / 8);
            return;
          end
        end
      end
    endfunction

    // Hand-off beat: the first beat from the window end, and at least 8
    // beats after the start, without hold. The combination of two readers
    // takes a stage, so their earliest is the beat after the window's last.
    function int handoff_beat();
      int t;
      t = window_beat + ((OUS_TB_READERS > 1) ? 1 : 0);
      if (t < OUS_ACQ_MIN_BEATS) t = OUS_ACQ_MIN_BEATS;
      while (hold.exists(t)) t++;
      return t;
    endfunction

    // Nominal bauds before beat t + 1, as the deadline counts them
    function int nominal_bauds(int t, bit [23:0] step);
      longint phase;
      int bauds;
      int count;
      phase = 0;
      bauds = 0;
      for (int b = 0; b <= t; b++) begin
        count = 0;
        for (int j = 0; j < OUS_LANES; j++)
        if (phase + longint'(j) * longint'(step) < EIGHT) count++;
        bauds += count;
        phase = phase + longint'(count) * longint'(step) - EIGHT;
      end
      return bauds;
    endfunction
  endclass

  // Longest window of whole blocks, up to `longest`, whose first baud served
  // after the jump is at most `deadline` on this top. That baud can be one
  // past the nominal count when the jump skips a baud.
  function int window_for(bit [23:0] step, int settle, int lb, int deadline, int longest);
    acq_plan plan;
    for (int window = longest; window > (2 << lb); window -= 1 << lb) begin
      plan = new(step, settle, window, lb, 1);
      plan.run();
      if (plan.nominal_bauds(plan.handoff_beat(), step) + 1 <= deadline) return window;
    end
    return 2 << lb;
  endfunction

  // Overwrite queued beats with a full-scale burst; the asperity detector
  // flags each burst beat and the one after it, then its hangover
  function void queue_burst(int first_beat, int beats);
    bit [47:0] b;
    for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'd31;
    for (int m = first_beat; m < first_beat + beats && m < env.adc.queue.size(); m++)
      env.adc.queue[m] = b;
  endfunction

  // Hold beats of a burst, from the start beat
  function void burst_hold(acq_plan plan, int burst_at, int burst_beats, int hangover);
    plan.hold.delete();
    for (int t = burst_at; t <= burst_at + burst_beats + hangover; t++) plan.hold[t] = 1;
  endfunction

  // Same as acq_sector, with a burst `burst_at` beats after the start beat
  task acq_sector_burst(bit [23:0] zone_step, real offset, int beats, int burst_at,
                        int burst_beats, output int record);
    longint start_phase;
    longint step;
    real spb;
    real first;
    int records_before;
    int lead;
    lead = 6;
    env.adc.queue.delete();
    env.align();
    acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
    start_phase = idle_phase_at(acq_start_beat, step);
    spb = step_real(zone_step);
    first = step_real(start_phase) + (offset - 0.5) * spb + real'(lead * OUS_LANES);
    while (first > 4.0 * spb) first -= 4.0 * spb;
    queue_preamble(lead + beats + 2, spb, 2.0, first, 22.0, 400, 64);
    if (burst_at >= 0) queue_burst(lead + burst_at, burst_beats);
    records_before = env.sb.dp.acq.sectors.size();
    env.gate_after(lead, beats);
    env.drain();
    record = (env.sb.dp.acq.sectors.size() > records_before) ? records_before : -1;
    if (record >= 0)
      expect_equal(env.sb.dp.acq.sectors[record].start_phase, start_phase,
                   "start phase predicted for the preamble");
  endtask

  // The model's window against the plan
  function void compare_plan(ous_acq_sector r, acq_plan plan, string what);
    expect_equal(r.block_end, plan.block_end, {what, ": last block of the window"});
    expect_equal(r.window_beat - acq_start_beat, plan.window_beat, {what, ": window end beat"});
    expect_equal(r.pair_late.size(), plan.late.size(), {what, ": pairs"});
    foreach (plan.late[p])
      if (p < r.pair_late.size()) begin
        expect_equal(r.pair_late[p], plan.late[p], $sformatf("%s: later block of pair %0d", what, p));
        expect_equal(r.pair_early[p], plan.early[p], $sformatf("%s: earlier block of pair %0d", what,
                                                               p));
      end
  endfunction

  // Hold on the beat that would hand off. In one reader that beat holds
  // the last sample of the window, so the window loses that block, grows
  // by one, and the hand-off waits for the first beat without hold. Two
  // readers hand off a beat after the window, so there the hold only
  // defers the hand-off. Then a hold that outlasts the deadline fails the
  // sector. (DR-4)
  task t_acq_hold();
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int hangover;
    int burst_at;
    real error;
    hangover = 3;
    install_zone(0, acq_zone(STEP_200));
    env.select_zone(0);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'(hangover), 6'h0, 10'd150});
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_ACQ_FAIL);
    env.regs.clear_status();

    plan = new(STEP_200, 16, 96, 4, 3);
    plan.run();
    burst_at = plan.handoff_beat();
    burst_hold(plan, burst_at, 1, hangover);
    plan.run();
    acq_sector_burst(STEP_200, 0.27, 80, burst_at, 1, record);
    r = handoff_record(record, "hold on the hand-off beat");
    acq_verdict(1'b0, "hold on the hand-off beat");
    if (r != null) begin
      compare_plan(r, plan, "hold on the hand-off beat");
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), "hand-off beat after a hold");
      expect_true(r.handoff_beat - acq_start_beat > burst_at + 1 + hangover,
                  "hand-off inside the hold");
      error = wrap_bauds(real'(r.jump) / real'(STEP_200) - 0.27);
      expect_true(error < 0.04 && error > -0.04, $sformatf(
                  "jump %0.4f T after a deferred hand-off, preamble needs 0.27 T",
                  real'(r.jump) / real'(STEP_200)));
    end
    expect_true(env.sb.sys_vif.irq === 1'b0, "irq without an acquisition failure");

    // A window that ends before beat s + 8 at OSR 1.25 (blocks 0 to 2 of 16
    // bauds, lag 1), then hold from beat s + 8: the estimate waits, and the
    // hand-off takes the first beat without hold with the jump projected there
    install_zone(1, acq_zone(STEP_125, 0, 48, 2, 1, 160));
    env.select_zone(1);
    plan = new(STEP_125, 0, 48, 4, 1);
    plan.run();
    expect_true(plan.window_beat < OUS_ACQ_MIN_BEATS, "planned window ends before beat s + 8");
    burst_at = OUS_ACQ_MIN_BEATS;
    burst_hold(plan, burst_at, 1, hangover);
    plan.run();
    acq_sector_burst(STEP_125, -0.35, 40, burst_at, 1, record);
    r = handoff_record(record, "hold after an early window");
    acq_verdict(1'b0, "hold after an early window");
    if (r != null) begin
      compare_plan(r, plan, "hold after an early window");
      expect_equal(r.handoff_beat - acq_start_beat, burst_at + 2 + hangover,
                   "hand-off on the first beat after the hold");
      error = wrap_bauds(real'(r.jump) / real'(STEP_125) + 0.35);
      $display("MEASURE acq hold: hand-off at beat s + %0d, baud %0d, jump %0.4f T for -0.35 T",
               r.handoff_beat - acq_start_beat, r.handoff_bidx, real'(r.jump) / real'(STEP_125));
      expect_true(error < 0.04 && error > -0.04, $sformatf(
                  "jump %0.4f T after a hold that deferred the hand-off, preamble needs -0.35 T",
                  real'(r.jump) / real'(STEP_125)));
    end
    env.select_zone(0);

    // Hold from the window end until past the deadline
    plan = new(STEP_200, 16, 96, 4, 3);
    plan.hold.delete();
    plan.run();
    burst_at = plan.handoff_beat();
    acq_sector_burst(STEP_200, 0.27, 80, burst_at, 20, record);
    if (record < 0) ous_report::error(name, "no acquisition record for a hold past the deadline");
    else begin
      r = env.sb.dp.acq.sectors[record];
      expect_true(r.fail && !r.handoff, "hold past the deadline did not fail");
      expect_equal(r.fail_cause, 1, "failure cause of a hold past the deadline");
      expect_equal(r.jump, 0, "jump on a failed acquisition");
    end
    expect_true(env.sb.sys_vif.irq === 1'b1, "no irq after ACQ_FAIL");
    acq_verdict(1'b1, "hold past the deadline");
    env.cycles(4);
    expect_true(env.sb.sys_vif.irq === 1'b0, "irq still high after STATUS was cleared");
  endtask

  // An asperity in mid-preamble at each extreme step: the blocks under
  // hold are discarded and the window grows by whole blocks (requirements
  // corner case). The grown window of two readers at OSR 1.25 hands off at
  // a nominal count of 166, so the deadline sits at 200.
  task t_acq_asperity();
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int count;
    real error;
    real offsets[3];
    bit [23:0] steps[3];
    int burst_at[3];
    steps = '{STEP_125, STEP_200, STEP_333};
    offsets = '{-0.18, 0.36, 0.05};
    burst_at = '{8, 12, 20};
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd2, 6'h0, 10'd150});
    foreach (steps[s]) begin
      install_zone(s, acq_zone(steps[s], 16, 96, 2, 3, 200));
      env.select_zone(s);
      plan = new(steps[s], 16, 96, 4, 3);
      burst_hold(plan, burst_at[s], 1, 2);
      plan.run();
      count = plan.nominal_bauds(plan.handoff_beat(), steps[s]);
      acq_sector_burst(steps[s], offsets[s], 100, burst_at[s], 1, record);
      r = handoff_record(record, "asperity in the preamble");
      acq_verdict(1'b0, "asperity in the preamble");
      if (r == null) continue;
      compare_plan(r, plan, $sformatf("asperity at step %06h", steps[s]));
      expect_equal(r.handoff_beat - acq_start_beat, plan.handoff_beat(), "hand-off beat");
      expect_equal(r.blocks_discarded, plan.discarded, "blocks discarded");
      expect_equal(r.nominal_bauds, count, "nominal count of the hand-off beat");
      expect_true(
          r.handoff_bidx > 16 + 96 && r.handoff_bidx <= count, $sformatf(
          "hand-off baud %0d after a discarded block, nominal count %0d", r.handoff_bidx, count));
      error = wrap_bauds(real'(r.jump) / real'(steps[s]) - offsets[s]);
      expect_true(error < 0.04 && error > -0.04, $sformatf(
                  "jump %0.4f T after an asperity, preamble needs %0.4f T",
                  real'(r.jump) / real'(steps[s]), offsets[s]));
      $display("MEASURE acq asperity: step %06h, %0d blocks discarded, hand-off baud %0d",
               steps[s], r.blocks_discarded, r.handoff_bidx);
    end
  endtask

  // The second review's gap case: B = 16, W = 96, L = 3, hold over block 3
  // alone. Blocks keep their numbers through the gap, so blocks 4 and 5
  // pair with 1 and 2, block 3 pairs with nothing, and 7-4 completes the
  // three pairs. (R2-3)
  task t_acq_gap();
    ous_acq_sector r;
    acq_plan plan;
    int record;
    int burst_at;
    longint first;
    longint last;
    install_zone(0, acq_zone(STEP_200, 16, 96, 2, 3, 200));
    env.select_zone(0);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd0, 6'h0, 10'd150});

    // A one-beat burst holds two beats, both inside block 3
    plan = new(STEP_200, 16, 96, 4, 3);
    first = plan.first_sample(3);
    last = plan.first_sample(4) - 1;
    burst_at = int'((first + 7) / 8);
    expect_true(8 * (burst_at + 2) - 1 <= last, "burst planned inside block 3");
    burst_hold(plan, burst_at, 1, 0);
    plan.run();
    expect_equal(plan.discarded, 1, "planned blocks under hold");
    expect_true(plan.late.size() == 3 && plan.late[0] == 4 && plan.early[0] == 1 &&
                plan.late[1] == 5 && plan.early[1] == 2 && plan.late[2] == 7 && plan.early[2] == 4,
                "planned pairs are not 4-1, 5-2 and 7-4");
    acq_sector_burst(STEP_200, -0.3, 90, burst_at, 1, record);
    r = handoff_record(record, "gap over block 3");
    acq_verdict(1'b0, "gap over block 3");
    if (r == null) return;
    compare_plan(r, plan, "gap over block 3");
    expect_equal(r.blocks_discarded, 1, "blocks discarded");
    expect_equal(r.accepted, 7, "accepted blocks 0 to 7 less block 3");
    expect_true(r.handoff_bidx >= 144 && r.handoff_bidx <= 149, $sformatf(
                "hand-off baud %0d after a window grown to block 7", r.handoff_bidx));
  endtask

  // No preamble at all: the sector fails, its TLAST is bad and irq rises.
  // Tracking starts from the zone step with no jump.
  task t_acq_none();
    ous_acq_sector r;
    int record;
    bit [31:0] v;
    install_zone(0, acq_zone(STEP_333));
    env.select_zone(0);
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_ACQ_FAIL);
    env.regs.clear_status();
    env.align();
    for (int m = 0; m < 96; m++) env.adc.queue.push_back('0);
    record = env.sb.dp.acq.sectors.size();
    env.gate_after(4, 80);
    env.drain();
    if (env.sb.dp.acq.sectors.size() <= record)
      ous_report::error(name, "no acquisition record for a sector without preamble");
    else begin
      r = env.sb.dp.acq.sectors[record];
      expect_true(r.fail && !r.handoff, "a sector without preamble did not fail");
      expect_equal(r.fail_cause, 2, "failure cause without preamble");
      expect_equal(r.jump, 0, "jump without preamble");
    end
    expect_true(env.sb.sys_vif.irq === 1'b1, "no irq after ACQ_FAIL");
    env.regs.read(OUS_REG_NCO_STEP, v);
    expect_equal(v[23:0], STEP_333, "NCO step after a failed acquisition on a silent sector");
    env.regs.read(OUS_REG_ACQ_STEP, v);
    expect_equal(v[OUS_AS_FAIL_MAG], 1, "ACQ_STEP low-magnitude failure bit");
    expect_equal(v[OUS_AS_HANDOFF], 0, "ACQ_STEP hand-off bit");
    acq_verdict(1'b1, "no preamble");
    env.cycles(4);
    expect_true(env.sb.sys_vif.irq === 1'b0, "irq still high after STATUS was cleared");
  endtask

  // Edges from the model's ACQ_FAIL event to irq. STATUS is set on the edge
  // that ends cycle t + 26, where the model makes its event, and irq is
  // registered from STATUS, so it follows one edge later (cycle t + 28).
  task watch_irq(int limit, output int delay);
    int events;
    longint event_cycle;
    events = env.sb.acq_fail_events;
    event_cycle = -1;
    delay = -1;
    repeat (limit) begin
      @(posedge env.sys_vif.clk);
      #0.1;
      if (event_cycle < 0 && env.sb.acq_fail_events != events) begin
        event_cycle = env.sb.cycle;
        if (env.sb.sys_vif.irq !== 1'b0) begin
          delay = 0;
          return;
        end
      end else if (event_cycle >= 0 && env.sb.sys_vif.irq === 1'b1) begin
        delay = int'(env.sb.cycle - event_cycle);
        return;
      end
    end
  endtask

  // A sector that ends before the hand-off fails, and the failure rides on
  // its TLAST beat (DR-5)
  task t_acq_short();
    ous_acq_sector r;
    int record;
    int lengths[3];
    int delay;
    bit [31:0] v;
    lengths = '{1, 12, 27};
    install_zone(0, acq_zone(STEP_200));
    env.select_zone(0);
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_ACQ_FAIL);
    foreach (lengths[s]) begin
      env.regs.clear_status();
      fork
        acq_sector(STEP_200, 0.1, lengths[s], 400, 0.0, 2.0, 0.0, 6, record);
        watch_irq(400, delay);
      join
      expect_equal(delay, 1, "edges from the model's ACQ_FAIL event to irq");
      if (record < 0) ous_report::error(name, "no acquisition record for a short sector");
      else begin
        r = env.sb.dp.acq.sectors[record];
        expect_true(r.fail && r.fail_cause == 3, "a short sector did not fail at its end");
      end
      expect_true(env.sb.sys_vif.irq === 1'b1, "no irq after a short sector");
      env.regs.read(OUS_REG_ACQ_STEP, v);
      expect_equal(v[OUS_AS_FAIL_END], 1, "ACQ_STEP sector-end failure bit");
      acq_verdict(1'b1, $sformatf("sector of %0d beats", lengths[s]));
    end
  endtask

  // The acquisition rules run here on planned beats of a transparent zone
  // (equalizer output four times the ADC code, the same beats on both
  // readers of ous_2r), for stimulus planning only
  function ous_acq_sector offline_acquisition(ous_zone_cfg cfg, bit [47:0] made[$],
                                              longint start_phase, int lead, int beats);
    ous_acq_model model;
    ous_beat list[$];
    ous_beat b;
    bit [31:0] stage[OUS_ZONE_WORDS];
    ous_acq_sector sector;
    model = new(OUS_TB_READERS);
    foreach (stage[w]) stage[w] = cfg.word(w);
    for (int k = 0; k <= lead + beats && k < made.size(); k++) begin
      b = new();
      b.clear(k);
      if (k == lead) b.sf = 4'b0101;
      else if (k > lead && k < lead + beats) b.sf = 4'b0100;
      else if (k == lead + beats) b.sf = 4'b0010;
      for (int i = 0; i < OUS_LANES; i++) b.fse_y[i] = 4 * int'($signed(made[k][6*i+:6]));
      model.process(b, stage, b);
      list.push_back(b);
    end
    if (model.sectors.size() == 0) return null;
    sector = model.sectors[0];
    sector.start_phase = start_phase;
    for (int k = lead; k < list.size(); k++) model.decide(list[k]);
    return sector;
  endfunction

  // A phase error of exactly half a baud: the jump is +S_a/2. Each sector
  // follows a reset, so the NCO idles at phase 0 and the start phase is
  // known before the zone is written; the reference phase is then set so
  // that the planned error is exactly 0x8000. The sector at a step of 3.5,
  // whose jump wraps, runs three times with ACQ_STEP read back to back from
  // a different cycle, so that reads land on both sides of the cycle in
  // which m reaches it.
  task t_acq_half();
    ous_zone_cfg cfg;
    ous_acq_sector plan;
    ous_acq_sector r;
    bit [23:0] steps[5];
    real offsets[5];
    int read_from[5];
    bit reading;
    bit [47:0] made[$];
    bit [31:0] v;
    longint start_phase;
    longint step;
    real spb;
    real first;
    int lead;
    int beats;
    int record;
    int held_back;
    int index;
    longint next_first;
    steps = '{STEP_333, STEP_125, STEP_350, STEP_350, STEP_350};
    offsets = '{0.47, -0.52, 0.2, 0.2, 0.2};
    read_from = '{-1, -1, 0, 1, 2};
    beats = 90;
    lead = 6;
    foreach (steps[s]) begin
      if (s > 0) env.reset();
      spb = step_real(steps[s]);
      first = (offsets[s] - 0.5) * spb + real'(lead * OUS_LANES);
      while (first > 4.0 * spb) first -= 4.0 * spb;
      preamble_beats(lead + beats + 2, spb, 2.0, first, 22.0, 400, 0, 0.0, made);

      // At a step of 3.5 the settle is chosen so that the half-baud jump
      // lands past the NCO's clamp: with P_s = 0 the next beat's first
      // instant before the jump is k' S - 8 (t + 1 - s) samples. At 3.33
      // that instant never comes within 0.04 sample of the clamp.
      for (int settle = 16; settle < 48; settle++) begin
        cfg = acq_zone(steps[s], settle, 96, 2, 3, 200);
        plan = offline_acquisition(cfg, made, 0, lead, beats);
        if (plan == null || !plan.handoff) continue;
        next_first = plan.handoff_bidx * longint'(steps[s]) - (plan.handoff_beat - lead + 1) * EIGHT;
        if (steps[s] != STEP_350 ||
            next_first + longint'(steps[s]) / 2 > EIGHT - longint'(steps[s]) - longint'(OUS_PHASE_GUARD))
          break;
      end
      if (plan == null || !plan.handoff) begin
        ous_report::error(name, "the planned sector does not hand off");
        continue;
      end
      cfg.acq_ref = 16'((int'(cfg.acq_ref) + plan.phase_error + 32768) & 16'hFFFF);
      plan = offline_acquisition(cfg, made, 0, lead, beats);
      expect_equal(plan.phase_error, -32768, "planned phase error");

      install_zone(s % 3, cfg);
      env.select_zone(s % 3);
      env.adc.queue.delete();
      env.align();
      acq_start_beat = env.sb.dp.cycle_count + 1 + lead;
      start_phase = idle_phase_at(acq_start_beat, step);
      expect_equal(start_phase, 0, "idle NCO phase after reset");
      foreach (made[m]) env.adc.queue.push_back(made[m]);
      record = env.sb.dp.acq.sectors.size();
      held_back = 0;
      reading = 1'b1;
      fork
        begin
          env.gate_after(lead, beats);
          env.cycles(40);
          reading = 1'b0;
        end
        if (read_from[s] >= 0) begin
          env.cycles(read_from[s]);
          while (reading) env.regs.read(OUS_REG_ACQ_STEP, v);
        end
        begin
          // The hand-off beat whose jump wraps modulo the step
          repeat (beats + 40) begin
            @(posedge env.sys_vif.clk);
            #0.1;
            if (env.sb.dp.nco_wrap != 0 && env.sb.dp.nco_beat > acq_start_beat) held_back++;
          end
        end
      join
      env.drain();
      record = (env.sb.dp.acq.sectors.size() > record) ? record : -1;
      r = handoff_record(record, "half-baud error");
      acq_verdict(1'b0, "half-baud error");
      if (r == null) continue;
      expect_equal(r.start_phase, start_phase, "start phase predicted for the preamble");
      expect_equal(r.phase_error, -32768, "phase error of the sector");
      expect_equal(r.jump, (32768 * r.step_estimate + 32768) >>> 16, "jump for half a baud");
      env.regs.read(OUS_REG_ACQ_PHASE, v);
      expect_equal(longint'($signed(v)), r.jump, "ACQ_PHASE for half a baud");
      $display("MEASURE acq half: step %06h, jump %0d for estimate %06h, %0d wrapped jumps",
               steps[s], r.jump, r.step_estimate, held_back);
      if (steps[s] == STEP_350) begin
        expect_true(held_back > 0, "the half-baud jump did not wrap at step 3.5");
        env.regs.read(OUS_REG_ACQ_STEP, v);
        expect_true(v[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] != '0, "ACQ_STEP without the m of a wrapped jump");
      end
    end
    index = env.sb.ctl.volatile_index(OUS_REG_ACQ_STEP);
    $display("MEASURE acq half: ACQ_STEP read %0d times in the cycle before a change, %0d in the first cycle after it",
             env.sb.ctl.last_reads[index], env.sb.ctl.first_reads[index]);
  endtask

  // Windows of 1 to 63 blocks of 4 bauds with lags of 1 to 15, so that every
  // entry of the reciprocal tables of the estimate is used once
  task t_acq_fields();
    ous_zone_cfg cfg;
    ous_acq_sector r;
    int record;
    int blocks;
    int lag;
    int want;
    int handoffs;
    handoffs = 0;
    for (int n = 1; n <= 63; n++) begin
      blocks = n;
      lag = (n % 15) + 1;
      cfg = acq_zone(STEP_125, 0, 4 * blocks, 0, lag, 400, 0);
      install_zone(n % 2, cfg);
      env.select_zone(n % 2);
      acq_sector(STEP_125, 0.1 * real'(n % 9) - 0.4, 12 + (4 * blocks + 4 * lag) * 5 / 32, 400,
                 0.0, 2.0, 0.0, 6, record);
      r = handoff_record(record, $sformatf("window of %0d blocks, lag %0d", blocks, lag));
      report_only();
      if (r == null) continue;
      handoffs++;
      want = (blocks > lag + 1) ? blocks : lag + 1;
      expect_equal(r.accepted, want, $sformatf("accepted blocks, window of %0d, lag %0d", blocks, lag));
    end
    expect_equal(handoffs, 63, "hand-offs over the table sweep");
  endtask

  // ACQ_STEP, ACQ_PHASE and ACQ_MAG read back to back through a hand-off,
  // in each of two zones four times with the reads shifted a cycle against
  // the write. The sectors alternate between the zones, whose steps, aims
  // and pulse widths differ, so that every field changes at each hand-off
  // and the scoreboard sees reads in the cycle before the write and in the
  // first cycle after it.
  task t_acq_timing();
    bit [11:0] regs[3];
    bit [23:0] steps[2];
    real aims[2];
    real widths[2];
    bit [31:0] v;
    bit [31:0] last[3];
    bit done;
    int record;
    int index;
    ous_acq_sector r;
    regs = '{OUS_REG_ACQ_STEP, OUS_REG_ACQ_PHASE, OUS_REG_ACQ_MAG};
    steps = '{STEP_200, STEP_200 + 24'h4000};
    aims = '{0.21, -0.34};
    widths = '{2.0, 1.6};
    install_zone(0, acq_zone(steps[0]));
    install_zone(1, acq_zone(steps[1]));
    last = '{0, 0, 0};
    foreach (regs[k]) begin
      for (int parity = 0; parity < 8; parity++) begin
        env.select_zone(parity % 2);
        done = 1'b0;
        fork
          begin
            acq_sector(steps[parity%2], aims[parity%2], 80, 400, 0.0, widths[parity%2], 0.0, 6, record);
            done = 1'b1;
          end
          begin
            env.cycles(parity / 2);
            while (!done) env.regs.read(regs[k], v);
          end
        join
        r = handoff_record(record, $sformatf("timing pass %0d of 0x%03h", parity, regs[k]));
        report_only();
        if (r == null) continue;
        expect_true(r.reg_step != last[0] && r.reg_phase != last[1] && r.reg_mag != last[2],
                    "an acquisition register kept its value across two sectors");
        last = '{r.reg_step, r.reg_phase, r.reg_mag};
      end
    end
    foreach (regs[k]) begin
      index = env.sb.ctl.volatile_index(regs[k]);
      $display("MEASURE acq timing: 0x%03h read %0d times in the cycle before a write, %0d in the first cycle after it",
               regs[k], env.sb.ctl.last_reads[index], env.sb.ctl.first_reads[index]);
      expect_true(env.sb.ctl.last_reads[index] > 0 && env.sb.ctl.first_reads[index] > 0,
                  $sformatf("0x%03h not read on both sides of a write", regs[k]));
    end
  endtask
