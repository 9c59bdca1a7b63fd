// Top-level tests

class ous_sector_plan;
  rand int unsigned zone;
  rand int unsigned gap;
  rand int unsigned ready_pct;
  rand int unsigned stall_pct;
  rand bit short_gate;
  rand int unsigned short_length;

  constraint c_zone {zone < 4;}
  constraint c_gap {
    gap dist {
      [ 0 :   3] := 2,
      [ 4 :  60] := 5,
      [61 : 200] := 3
    };
  }
  constraint c_ready {ready_pct inside {[30 : 100]};}
  constraint c_stall {stall_pct inside {[0 : 20]};}
  constraint c_short {
    short_gate dist {
      1 := 1,
      0 := 4
    };
    short_length inside {[1 : 6]};
  }
endclass

class ous_tests;
  localparam bit [23:0] STEP_125 = 24'h500000;
  localparam bit [23:0] STEP_200 = 24'h800000;
  localparam bit [23:0] STEP_333 = 24'hD51EB8;
  localparam bit [23:0] STEP_350 = 24'hE00000;
  localparam bit [31:0] MARK = 32'hB38F_0E5A;
  localparam int LOOP_BEATS = (OUS_TB_READERS > 1) ? OUS_LAT_LOOP_2R : OUS_LAT_LOOP;
  localparam int BACK_CYCLES = (OUS_TB_READERS > 1) ? OUS_LAT_BACK_2R : OUS_LAT_BACK;

  ous_env env;
  string name;
  bit count_check;
  int checks;
  bit joint_random;

  function new(ous_env env);
    this.env = env;
    count_check = 1'b1;
    checks = 0;
    joint_random = 1'b0;
  endfunction

  function void expect_equal(longint got, longint want, string what);
    checks++;
    if (got != want)
      ous_report::error(name, $sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  function void expect_true(bit condition, string what);
    checks++;
    if (!condition) ous_report::error(name, what);
  endfunction

  // Registers after a sector, compared by the register model; then cleared
  task sector_report(output bit [31:0] info, output bit [31:0] status);
    bit [31:0] v;
    env.regs.read(OUS_REG_STATUS, status);
    env.regs.read(OUS_REG_SECTOR_INFO, info);
    env.regs.read(OUS_REG_SECTOR_COUNT, v);
    env.regs.read(OUS_REG_SYNC_INDEX, v);
    env.regs.read(OUS_REG_SYNC_TIME, v);
    env.regs.read(OUS_REG_NCO_STEP, v);
    env.regs.read(OUS_REG_ACQ_STEP, v);
    env.regs.read(OUS_REG_ACQ_PHASE, v);
    env.regs.read(OUS_REG_ACQ_MAG, v);
    env.regs.read(OUS_REG_SEQ_STATUS, v);
    env.regs.clear_status();
    checks++;
  endtask

  task report_only();
    bit [31:0] info;
    bit [31:0] status;
    sector_report(info, status);
  endtask

  // Write and commit a zone; wait for its copy when it is the selected one
  task install_zone(int zone, ous_zone_cfg cfg);
    env.regs.program_zone(zone, cfg, env.gate_vif.zone_sel == 4'(zone));
  endtask

  // Zone with unit gain and a transparent equalizer, loop never closed
  task transparent_zone(int zone, bit [23:0] step);
    ous_zone_cfg cfg;
    cfg = new();
    cfg.transparent(step);
    install_zone(zone, cfg);
  endtask

  // Readback zone in acquisition mode, or closing the loop at `handoff`
  // bauds with no acquisition when `bypass` is set
  task readback_zone(int zone, bit [23:0] step, int handoff, int kp0 = -1, bit bypass = 1'b0);
    ous_zone_cfg cfg;
    cfg = new();
    // ous_2r keeps its readback zones in bypass: random sectors fail
    // acquisition now and then, and a failure on ous_2r does not yet mark
    // its sector bad (known issues), which acq_fail_2r shows
    if (bypass || OUS_TB_READERS > 1) cfg.readback_bypass(step, env.channel.pw50_centi, 16'(handoff));
    else cfg.readback(step, env.channel.pw50_centi, 16'(handoff));
    env.zone_delay[zone] = ous_zone_cfg::design_for(
        $rtoi(real'(step) / 4194.304 + 0.5), int'(env.channel.pw50_centi)).delay;
    if (joint_random) randomize_joint(cfg);
    if (kp0 >= 0) begin
      cfg.kp[0] = 5'(kp0);
      cfg.gear1 = 16'hFFFF;
      cfg.gear2 = 16'hFFFF;
    end
    install_zone(zone, cfg);
  endtask

  function bit [23:0] step_of(int osr_milli);
    return 24'($rtoi(real'(osr_milli) * 4194.304 + 0.5));
  endfunction

  // Random codes, at most 31 in magnitude
  function void queue_random(int beats, int lead);
    bit [47:0] b;
    for (int k = 0; k < lead; k++) env.adc.queue.push_back('0);
    for (int k = 0; k < beats; k++) begin
      for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'($urandom_range(62) - 31);
      env.adc.queue.push_back(b);
    end
  endfunction

  // A tone of period 8 samples, amplitude 20 codes, shifted by offset samples
  function void queue_tone(int beats, int lead, real offset);
    bit [47:0] b;
    real x;
    for (int k = 0; k < lead; k++) env.adc.queue.push_back('0);
    for (int m = 0; m < beats; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        x = 20.0 * $sin(2.0 * 3.14159265358979 * (real'(OUS_LANES * m + i) + offset) / 8.0);
        b[6*i+:6] = 6'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
      end
      env.adc.queue.push_back(b);
    end
  endfunction

  // Received sectors must hold exactly the open-loop baud counts
  function void check_open_loop_counts(int first_rx, int first_ref, int count, string what);
    for (int k = 0; k < count; k++) begin
      if (first_rx + k >= env.sb.rx.size() || first_ref + k >= env.sb.nco.sector_bauds.size()) begin
        ous_report::error(name, $sformatf("%s: sector %0d missing", what, k));
        continue;
      end
      expect_equal(env.sb.rx[first_rx+k].count(), env.sb.nco.sector_bauds[first_ref+k], $sformatf(
                   "%s: samples of sector %0d against the open-loop baud count", what, k));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Registers, strobes, errors and the two banks

  task t_regs();
    bit [31:0] v;
    bit [31:0] data;
    bit [11:0] rw[5];
    bit [11:0] ro[13];
    bit [11:0] addr;
    bit slverr;
    int zone;

    rw = '{
        OUS_REG_SYNC_PATTERN,
        OUS_REG_SYNC_CTRL,
        OUS_REG_SYNC_WINDOW,
        OUS_REG_TA_CTRL,
        OUS_REG_DROPOUT_CTRL
    };
    ro = '{
        OUS_REG_ID,
        OUS_REG_CONFIG,
        OUS_REG_ZONE_ACTIVE,
        OUS_REG_ZONE_VALID,
        OUS_REG_SEQ_STATUS,
        OUS_REG_SYNC_INDEX,
        OUS_REG_SYNC_TIME,
        OUS_REG_SECTOR_INFO,
        OUS_REG_SECTOR_COUNT,
        OUS_REG_NCO_STEP,
        OUS_REG_ACQ_STEP,
        OUS_REG_ACQ_PHASE,
        OUS_REG_ACQ_MAG
    };

    // Reset values
    for (addr = 12'h000; addr < 12'h060; addr += 12'h4) env.regs.read(addr, v);
    env.regs.read(OUS_REG_ID, v);
    expect_equal(v, OUS_ID_VALUE, "ID");

    // Read-write registers with random strobes
    repeat (40) begin
      addr = rw[$urandom_range(4)];
      env.apb.access(1'b1, addr, $urandom(), 4'($urandom_range(15)), v, slverr);
      env.regs.read(addr, v);
    end
    repeat (8) begin
      env.apb.access(1'b1, OUS_REG_IRQ_EN, $urandom(), 4'($urandom_range(15)), v, slverr);
      env.regs.read(OUS_REG_IRQ_EN, v);
    end

    // Errors: read-only writes, unmapped and unaligned addresses
    foreach (ro[i]) begin
      env.apb.access(1'b1, ro[i], $urandom(), 4'hF, v, slverr);
      expect_true(slverr, $sformatf("no PSLVERR on a write to read-only 0x%03h", ro[i]));
    end
    for (addr = 12'h038; addr < 12'h040; addr += 12'h4) begin
      env.apb.access(1'b0, addr, 0, 0, v, slverr);
      expect_true(slverr, $sformatf("no PSLVERR on unmapped 0x%03h", addr));
      env.apb.access(1'b1, addr, $urandom(), 4'hF, v, slverr);
    end
    repeat (6) begin
      addr = 12'($urandom_range(12'h0C0, 12'h7FC)) & 12'hFFC;
      env.apb.access(1'b0, addr, 0, 0, v, slverr);
      expect_true(slverr, $sformatf("no PSLVERR on unmapped 0x%03h", addr));
    end
    repeat (6) begin
      addr = 12'($urandom_range(12'hFFF)) | 12'h001;
      env.apb.access($urandom_range(1), addr, $urandom(), 4'hF, v, slverr);
      expect_true(slverr, $sformatf("no PSLVERR on unaligned 0x%03h", addr));
    end

    // Zone table: full and partial writes into the shadow bank, commit flips it
    zone = $urandom_range(1, 15);
    for (int w = 0; w < OUS_ZONE_WORDS; w++)
      env.regs.write(ous_regs::zone_addr(zone, w), 32'($urandom()));
    for (int w = 0; w < OUS_ZONE_WORDS; w++) env.regs.read(ous_regs::zone_addr(zone, w), v);
    env.apb.access(1'b1, ous_regs::zone_addr(zone, 3), $urandom(), 4'h7, v, slverr);
    expect_true(slverr, "no PSLVERR on a partial zone-table write");
    env.regs.read(ous_regs::zone_addr(zone, 3), v);
    env.regs.commit(zone);
    env.regs.read(OUS_REG_ZONE_ACTIVE, v);
    expect_equal(v[zone], 1, "ZONE_ACTIVE bit after commit");
    env.regs.read(OUS_REG_ZONE_VALID, v);
    expect_equal(v[zone], 1, "ZONE_VALID bit after commit");
    for (int w = 0; w < OUS_ZONE_WORDS; w++)
      env.regs.write(ous_regs::zone_addr(zone, w), 32'($urandom()));
    env.regs.commit(zone);
    for (int w = 0; w < OUS_ZONE_WORDS; w += 5) env.regs.read(ous_regs::zone_addr(zone, w), v);
    env.regs.read(OUS_REG_ZONE_COMMIT, v);
    expect_equal(v, 0, "ZONE_COMMIT read");
    env.regs.write(OUS_REG_ZONE_INVAL, 32'(1) << zone);
    env.regs.read(OUS_REG_ZONE_VALID, v);
    expect_equal(v[zone], 0, "ZONE_VALID bit after ZONE_INVAL");
    env.regs.read(OUS_REG_ZONE_INVAL, v);

    // Commit with stray upper bits, and a W1C clear of one byte only
    env.regs.write(OUS_REG_ZONE_COMMIT, 32'hFFFF_FFF0 | 32'(zone));
    env.regs.read(OUS_REG_ZONE_ACTIVE, v);
    env.gate.set_zone(4'(zone));
    env.cycles(80);
    env.regs.read(OUS_REG_STATUS, v);
    expect_true(v[OUS_ST_COPY_DONE], "COPY_DONE after a zone change");
    env.regs.write(OUS_REG_STATUS, 32'h3FF, 4'h1);
    env.regs.read(OUS_REG_STATUS, v);
    expect_true(v[OUS_ST_COPY_DONE], "COPY_DONE cleared by a write without its byte strobe");
    env.regs.write(OUS_REG_STATUS, 32'h3FF, 4'h2);
    env.regs.read(OUS_REG_STATUS, v);
    env.gate.set_zone(4'd0);

    // Interrupt from COPY_DONE, then cleared
    env.regs.write(OUS_REG_IRQ_EN, 32'h3FF);
    env.gate.set_zone(4'(zone));
    env.cycles(60);
    env.regs.read(OUS_REG_STATUS, v);
    expect_true(v[OUS_ST_COPY_DONE], "COPY_DONE after a zone change");
    env.regs.clear_status();
    env.cycles(3);
    env.regs.read(OUS_REG_STATUS, v);
    env.regs.write(OUS_REG_IRQ_EN, 32'h0);
    expect_true(env.sb.ctl.apb_transfers > 150, "APB transfers seen by the monitor");
  endtask

  // ---------------------------------------------------------------------
  // Zero phase: with P exactly 0 and S = 2.0 every instant is on an even
  // lane with mu = 0, so the stream is the ADC codes of lanes 0, 2, 4 and 6

  task t_zero_phase();
    ous_zone_cfg cfg;
    int beats;
    bit [47:0] sent[$];
    ous_rx_sector r;
    int k;
    bit [7:0] code;
    longint start_phase;
    bit seen_start;

    // A first sector with the loop pushing the phase below zero leaves
    // P clamped at exactly 0, and the open-loop sector after it starts there
    cfg = new();
    cfg.transparent(STEP_200);
    install_zone(0, cfg);
    cfg.handoff = 16'd8;
    cfg.kp[0]   = 5'd2;
    cfg.ki[0]   = 5'd24;
    cfg.gear1   = 16'hFFFF;
    cfg.gear2   = 16'hFFFF;
    install_zone(1, cfg);
    env.select_zone(1);
    queue_tone(30, 3, 3.0);
    env.gate_after(3, 30);
    env.drain();
    report_only();
    env.select_zone(0);

    beats = 21;
    queue_random(beats, 3);
    sent = env.adc.queue[3:$];
    seen_start = 1'b0;
    start_phase = -1;
    fork
      env.gate_after(3, beats);
      repeat (beats + 60) begin
        ous_beat b;
        @(posedge env.sys_vif.clk);
        b = env.sb.dp.find_beat(env.sb.dp.nco_beat);
        if (b != null && b.is_capture()) begin
          seen_start  = 1'b1;
          start_phase = env.sb.dp.nco_phase;
        end
      end
    join
    env.drain();
    report_only();
    expect_true(seen_start && start_phase == 0, $sformatf(
                "model phase at the start beat is %0d, not exactly zero", start_phase));
    if (env.sb.rx.size() != 2) begin
      ous_report::error(name, $sformatf("%0d sectors received, expected 2", env.sb.rx.size()));
      return;
    end
    r = env.sb.rx[1];
    expect_equal(r.count(), 4 * beats, "samples of the zero-phase sector");
    k = 0;
    foreach (sent[m])
      for (int i = 0; i < OUS_LANES; i += 2) begin
        code = 8'(signed'(sent[m][6*i+:6]));
        if (k < r.count()) begin
          expect_equal(r.sample[k], code, $sformatf("sample %0d (beat %0d lane %0d)", k, m, i));
          expect_equal(r.bits[k], !code[7], $sformatf("tentative bit %0d", k));
        end
        k++;
      end
    expect_true(!r.bad, "zero-phase sector marked bad");
  endtask

  // ---------------------------------------------------------------------
  // Seven outputs in one cycle followed by none

  task t_seven();
    int lengths[5];
    int seven_then_none;
    lengths = '{1, 1, 2, 9, 1};
    transparent_zone(0, OUS_STEP_MIN);
    seven_then_none = 0;
    fork
      foreach (lengths[s]) begin
        queue_random(lengths[s] + 2, 3);
        env.gate_after(3, lengths[s]);
        env.cycles(6);
      end
      begin
        // The packer input: a beat of seven slots, then a cycle with none
        int previous;
        previous = 0;
        repeat (200) begin
          @(posedge env.sys_vif.clk);
          #0.1;
          if (previous == 7 && env.sb.bus.cnt == 0) seven_then_none++;
          previous = env.sb.bus.sf[OUS_SF_ACTIVE] ? env.sb.bus.cnt : 0;
        end
      end
    join
    env.drain();
    report_only();
    expect_true(env.sb.slot_histogram[7] > 0, "no beat with seven slots reached the packer");
    expect_true(seven_then_none > 0, "no seven-slot beat followed by an empty one");
    check_open_loop_counts(0, 0, $size(lengths), "seven slots");
    if (env.sb.rx.size() > 0) begin
      expect_equal(env.sb.rx[0].count(), 7, "bauds of a one-beat sector at the minimum step");
      expect_equal(env.sb.rx[0].beats, 1, "beats of a one-beat sector at the minimum step");
    end
  endtask

  // ---------------------------------------------------------------------
  // Sync mark at the window edges. With S = 2.0 and a start phase below
  // 1/64 sample (the phase creeps by a few 2^-22 units a beat after reset),
  // baud k is ADC sample 2k, so the decisions and the mark are known exactly.

  function int mark_position(bit bits[$], int tolerance, int first, int length);
    bit [31:0] r;
    r = '0;
    foreach (bits[k]) begin
      r = {r[30:0], bits[k]};
      if (k >= first && k < first + length && $countones(r ^ MARK) <= tolerance) return k;
    end
    return -1;
  endfunction

  // Bits with the mark's last bit at baud `last`, filler drawn until the
  // only match in the window is the intended one
  function void mark_bits(int total, int last, int tolerance, int first, int length,
                          output bit bits[$]);
    int want;
    for (int attempt = 0; attempt < 100; attempt++) begin
      bits.delete();
      for (int k = 0; k < total; k++) bits.push_back($urandom_range(1));
      if (last >= 31 && last < total) for (int j = 0; j < 32; j++) bits[last-31+j] = MARK[31-j];
      want = (last >= first && last < first + length) ? last : -1;
      if (mark_position(bits, tolerance, first, length) == want) return;
    end
    ous_report::error(name, "no filler found for the sync test");
  endfunction

  task sync_sector(int total, int last, int tolerance, int first, int length, string what,
                   bit enabled = 1'b1);
    bit bits[$];
    int beats;
    int expect_index;
    bit [31:0] info;
    bit [31:0] status;
    bit [31:0] v;
    int rx_before;
    bit found;
    bit miss;
    mark_bits(total, last, tolerance, first, length, bits);
    expect_index = mark_position(bits, tolerance, first, length);
    rx_before = env.sb.rx.size();
    env.queue_nrz(bits, STEP_200, 20, 3, 2, beats);
    env.gate_after(3, beats);
    env.drain();
    sector_report(info, status);
    found = enabled && expect_index >= 0;
    miss  = enabled && expect_index < 0;
    expect_equal(info[OUS_SI_SYNC_FOUND], found, {what, ": SECTOR_INFO sync found"});
    expect_equal(info[OUS_SI_SYNC_MISS], miss, {what, ": SECTOR_INFO sync miss"});
    expect_equal(info[OUS_SI_BAD], miss, {what, ": SECTOR_INFO bad"});
    expect_equal(info[15:0], 4 * beats, {what, ": SECTOR_INFO bauds"});
    expect_equal(status[OUS_ST_SYNC_FOUND], found, {what, ": STATUS.SYNC_FOUND"});
    expect_equal(status[OUS_ST_SYNC_MISS], miss, {what, ": STATUS.SYNC_MISS"});
    if (found) begin
      env.regs.read(OUS_REG_SYNC_INDEX, v);
      expect_equal(v[15:0], expect_index, {what, ": SYNC_INDEX"});
      env.regs.read(OUS_REG_SYNC_TIME, v);
      expect_equal(v[21:0], 128 * expect_index, {what, ": SYNC_TIME"});
    end
    if (env.sb.rx.size() == rx_before + 1)
      expect_equal(env.sb.rx[rx_before].bad, miss, {what, ": bad flag on TLAST"});
    else ous_report::error(name, {what, ": sector not received"});
  endtask

  task t_sync_window();
    int first;
    int length;
    first  = 48;
    length = 20;
    transparent_zone(0, STEP_200);
    env.regs.set_sync(MARK, 1'b1, 2, first, length);
    sync_sector(120, first, 2, first, length, "mark at the first window position");
    sync_sector(120, first + length - 1, 2, first, length, "mark at the last window position");
    sync_sector(120, first + length, 2, first, length, "mark one after the window");
    sync_sector(120, first - 1, 2, first, length, "mark one before the window");
    sync_sector(120, first + 5, 0, first, length, "mark inside, tolerance 0");
  endtask

  // Sector ending with the window open, and before it opens
  task t_sync_end();
    transparent_zone(0, STEP_200);
    env.regs.set_sync(MARK, 1'b1, 3, 40, 200);
    sync_sector(80, 500, 3, 40, 200, "sector ends with the window open");
    env.regs.set_sync(MARK, 1'b1, 3, 200, 50);
    sync_sector(80, 500, 3, 200, 50, "sector ends before the window opens");
    env.regs.set_sync(MARK, 1'b1, 3, 40, 60);
    sync_sector(120, 70, 3, 40, 60, "mark inside the window");
    env.regs.set_sync(MARK, 1'b0, 3, 40, 60);
    sync_sector(80, 500, 3, 40, 60, "sync disabled", 1'b0);
  endtask

  // Register update cycles. Every register that changes on an internal
  // event is read back to back through a sector with a mark, an asperity
  // hold, a zone step load and a close, four times with the reads shifted
  // by one cycle against the events, so that reads land on both sides of
  // each update. The control
  // model compares each read with the value of its own cycle.
  task t_status_timing();
    bit [11:0] regs[7];
    bit bits[$];
    bit [47:0] b;
    bit [31:0] v;
    int beats;
    bit done;
    regs = '{
        OUS_REG_STATUS,
        OUS_REG_SECTOR_COUNT,
        OUS_REG_SECTOR_INFO,
        OUS_REG_SYNC_INDEX,
        OUS_REG_SYNC_TIME,
        OUS_REG_NCO_STEP,
        OUS_REG_SEQ_STATUS
    };
    // The second zone's step differs by 2^-14 sample, so NCO_STEP changes
    // at every start beat while the NRZ bits still decode
    transparent_zone(0, STEP_200);
    transparent_zone(1, STEP_200 + 24'h100);
    env.regs.set_sync(MARK, 1'b1, 2, 48, 32);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd2, 6'h0, 10'd300});
    env.regs.write(OUS_REG_IRQ_EN, 32'h3FF);
    foreach (regs[r]) begin
      for (int parity = 0; parity < 4; parity++) begin
        env.select_zone(parity % 2);
        env.regs.clear_status();
        // The mark and the end move two beats a pass and the reads one cycle
        mark_bits(120 + 8 * parity, 56 + 8 * parity, 2, 48, 32, bits);
        env.queue_nrz(bits, STEP_200, 20, 3, 2, beats);
        for (int m = 22; m < 24; m++) begin
          for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'd31;
          env.adc.queue[3+m] = b;
        end
        done = 1'b0;
        fork
          begin
            env.gate_after(3, beats);
            env.cycles(50);
            done = 1'b1;
          end
          begin
            env.cycles(parity);
            while (!done) env.regs.read(regs[r], v);
          end
        join
        env.drain();
        report_only();
      end
    end
    foreach (regs[r]) begin
      int index;
      index = env.sb.ctl.volatile_index(regs[r]);
      $display("MEASURE status timing: 0x%03h read %0d times in the cycle before an update, %0d in its first cycle",
               regs[r], env.sb.ctl.last_reads[index], env.sb.ctl.first_reads[index]);
      expect_true(env.sb.ctl.last_reads[index] > 0 && env.sb.ctl.first_reads[index] > 0,
                  $sformatf("0x%03h not read on both sides of an update", regs[r]));
    end
  endtask

  // ---------------------------------------------------------------------
  // Normal readback sectors, in acquisition mode or in bypass

  task osr_sectors(int osr_milli, int count, bit bypass = 1'b0);
    bit [31:0] info;
    bit [31:0] status;
    env.channel.osr_milli = osr_milli;
    env.channel.data_bits = 320;
    env.channel.freq_ppm  = 300;
    env.channel.preamble_bits = 256;
    readback_zone(1, step_of(osr_milli), 24, -1, bypass);
    env.select_zone(1);
    env.regs.set_sync(env.channel.sync_pattern, 1'b1, 6, 200, 200);
    env.regs.write(OUS_REG_IRQ_EN, 32'h3FF);
    env.sink.set_random(85);
    for (int s = 0; s < count; s++) begin
      env.channel_sector();
      env.drain();
      sector_report(info, status);
      expect_equal(status[OUS_ST_SECTOR_DONE], 1, "SECTOR_DONE after a sector");
    end
    expect_equal(env.sb.rx.size(), count, "sectors received");
    expect_true(3 * env.readback_found() >= 2 * count,
                $sformatf("%0d of %0d readback sectors found the mark", env.readback_found(), count));
  endtask

  // Zone switches between the extreme steps, loop open, NRZ input
  task t_osr_switch();
    bit bits[$];
    int beats;
    int mark_last;
    int rx_before;
    bit [31:0] info;
    bit [31:0] status;
    bit [31:0] v;
    bit [23:0] steps[4];
    longint phase;
    steps = '{STEP_333, STEP_125, STEP_333, STEP_125};
    mark_last = 140;
    transparent_zone(2, STEP_333);
    transparent_zone(3, STEP_125);
    env.regs.set_sync(MARK, 1'b1, 4, 60, 160);
    env.sink.set_random(90);
    foreach (steps[s]) begin
      env.select_zone(steps[s] == STEP_333 ? 2 : 3);
      mark_bits(220, mark_last, 4, 60, 160, bits);
      rx_before = env.sb.rx.size();

      // Cells centred on the predicted instants, so baud k carries bit k
      env.align();
      phase = env.sb.nco.predict_phase(1 + 3);
      env.queue_nrz(bits, steps[s], 20, 3, 2, beats, phase);
      env.gate_after(3, beats);
      env.drain();
      sector_report(info, status);
      expect_equal(env.sb.nco.start_phase[$], phase, $sformatf(
                   "sector %0d: predicted start phase", s));
      if (info[OUS_SI_SYNC_FOUND]) begin
        env.regs.read(OUS_REG_SYNC_INDEX, v);
        expect_equal(v[15:0], mark_last, $sformatf("sector %0d: SYNC_INDEX", s));
      end else if (steps[s] == STEP_333) begin
        ous_report::error(name, $sformatf("sector %0d at OSR 3.33: no sync mark", s));
        if (env.sb.rx.size() > rx_before) begin
          string sent_bits;
          string got_bits;
          sent_bits = "";
          got_bits  = "";
          foreach (bits[k]) sent_bits = {sent_bits, bits[k] ? "1" : "0"};
          foreach (env.sb.rx[rx_before].bits[k])
          got_bits = {got_bits, env.sb.rx[rx_before].bits[k] ? "1" : "0"};
          $display("sent %s", sent_bits);
          $display("got  %s", got_bits);
        end
      end
      check_open_loop_counts(rx_before, env.sb.nco.sector_bauds.size() - 1, 1, $sformatf(
                             "sector %0d", s));
    end

    // Tracking sectors back to back in one zone, so loop results of the
    // first are still in flight when the second starts, then a switch
    env.channel.data_bits = 192;
    env.channel.freq_ppm  = 400;
    env.channel.osr_milli = 3330;
    readback_zone(4, STEP_333, 16);
    env.channel.osr_milli = 1250;
    readback_zone(5, STEP_125, 16);
    foreach (steps[s]) begin
      env.channel.osr_milli = (steps[s] == STEP_333) ? 3330 : 1250;
      env.select_zone(steps[s] == STEP_333 ? 4 : 5);
      env.channel_sector(0);
      env.cycles(1);
      env.channel_sector(0);
      env.drain();
      sector_report(info, status);
    end
  endtask

  // ---------------------------------------------------------------------
  // Zone-table conflicts

  task expect_zone_error(int rx_index, string what);
    if (env.sb.rx.size() <= rx_index) begin
      ous_report::error(name, {what, ": no sector received"});
      return;
    end
    expect_true(
        env.sb.rx[rx_index].bad && env.sb.rx[rx_index].count() == 0 &&
                    env.sb.rx[rx_index].beats == 1,
        {what, ": not an empty bad sector"});
  endtask

  task t_conflicts();
    bit [31:0] v;
    bit [31:0] info;
    bit [31:0] status;
    int n;
    ous_zone_cfg cfg;
    cfg = new();

    transparent_zone(0, STEP_200);
    transparent_zone(1, STEP_333);
    env.select_zone(0);

    // Zone select changing in the rise cycle
    n = env.sb.rx.size();
    queue_random(12, 0);
    env.gate.set(1'b1, 4'd1);
    env.cycles(8);
    env.gate.set_gate(1'b0);
    env.drain();
    sector_report(info, status);
    expect_zone_error(n, "zone select changed in the rise cycle");
    expect_true(info[OUS_SI_ZONE_ERR] && status[OUS_ST_ZONE_ERR],
                "ZONE_ERR after a changed select");
    env.select_zone(1);
    queue_random(10, 0);
    env.gate.pulse(8);
    env.drain();
    report_only();
    expect_true(env.sb.rx.size() == n + 2 && !env.sb.rx[n+1].bad, "sector after the copy");

    // APB traffic while a copy runs
    env.gate.set_zone(4'd0);
    env.regs.read(OUS_REG_STATUS, v);
    env.regs.read(ous_regs::zone_addr(5, 7), v);
    env.regs.write(ous_regs::zone_addr(5, 7), 32'h1234_5678);
    env.regs.read(ous_regs::zone_addr(5, 7), v);
    env.regs.write(OUS_REG_SYNC_WINDOW, 32'h0010_0020);
    env.select_zone(0);

    // Commit of the staged zone while its copy runs
    cfg.transparent(STEP_125);
    env.regs.write_zone(0, cfg);
    env.gate.set_zone(4'd1);
    env.cycles(2);
    env.gate.set_zone(4'd0);
    env.cycles(1);
    env.regs.commit(0);
    env.select_zone(0);
    queue_random(10, 0);
    n = env.sb.rx.size();
    env.gate.pulse(8);
    env.drain();
    report_only();
    expect_true(env.sb.rx.size() == n + 1 && !env.sb.rx[n].bad,
                "sector after a commit during a copy");
    check_open_loop_counts(n, env.sb.nco.sector_bauds.size() - 1, 1,
                           "step of the recommitted zone");

    // Read gate during a copy
    n = env.sb.rx.size();
    env.gate.set_zone(4'd1);
    env.cycles(6);
    env.gate.pulse(5);
    env.drain();
    report_only();
    expect_zone_error(n, "read gate during a copy");

    // Read gate on an invalid zone
    env.select_zone(1);
    env.regs.write(OUS_REG_ZONE_INVAL, 32'h0000_0002);
    env.cycles(60);
    n = env.sb.rx.size();
    env.gate.pulse(4);
    env.drain();
    sector_report(info, status);
    expect_zone_error(n, "read gate on an invalid zone");
    env.regs.read(OUS_REG_SEQ_STATUS, v);
    expect_true(!v[OUS_SEQ_VALID], "staged zone still valid after ZONE_INVAL");

    // Read gate while stale: the capture lock of the previous sector keeps
    // the copy from starting
    cfg.transparent(STEP_333);
    env.regs.write_zone(1, cfg);
    env.regs.commit(1);
    env.select_zone(1);
    n = env.sb.rx.size();
    queue_random(4, 0);
    env.gate.pulse(1);
    env.gate.set_zone(4'd0);
    env.cycles(4);
    env.gate.pulse(3);
    env.drain();
    report_only();
    expect_true(env.sb.rx.size() == n + 2 && !env.sb.rx[n].bad,
                "one-beat sector rx_before the stale rise");
    expect_zone_error(n + 1, "read gate while stale");

    // Zone select changing while the gate is high
    env.select_zone(0);
    n = env.sb.rx.size();
    queue_random(20, 0);
    fork
      env.gate.pulse(16);
      begin
        env.cycles(5);
        env.gate.set_zone(4'd1);
      end
    join
    env.drain();
    env.regs.read(OUS_REG_SEQ_STATUS, v);
    expect_equal(v[3:0], 1, "staged zone after a change under the gate");
    report_only();
    expect_true(env.sb.rx.size() == n + 1 && !env.sb.rx[n].bad,
                "sector with a select change under the gate");
    expect_true(env.sb.ctl.zone_errors >= 4, "zone-error sectors seen by the model");
    // Zone select away and back while the gate is high: the staging is
    // stale only while the select differs, so no copy follows
    env.select_zone(0);
    env.regs.clear_status();
    n = env.sb.ctl.copies_done;
    queue_random(20, 0);
    fork
      env.gate.pulse(16);
      begin
        env.cycles(4);
        env.gate.set_zone(4'd1);
        env.cycles(4);
        env.gate.set_zone(4'd0);
      end
    join
    env.drain();
    report_only();
    expect_equal(env.sb.ctl.copies_done, n, "copies after a select that came back under the gate");

  endtask

  // Read-gate rises on the last cycle of a copy and on the cycle after it,
  // with the copy started by a select change and by the end of the capture
  // lock. Rises land by the model's copy counter, so a copy that runs one
  // cycle early or late in the design turns a zone error into a sector or
  // the other way round.
  task rise_at_copy_end(int extra, bit expect_zone_err, string what);
    int n;
    n = env.sb.rx.size();
    env.wait_copy_cycle(33);
    repeat (extra) @(negedge env.sys_vif.clk);
    env.gate_vif.rd_gate = 1'b1;
    env.cycles(3);
    env.gate_vif.rd_gate = 1'b0;
    env.drain();
    if (env.sb.rx.size() <= n) begin
      ous_report::error(name, {what, ": no sector"});
      return;
    end
    n = env.sb.rx.size() - 1;
    expect_equal(env.sb.rx[n].bad && env.sb.rx[n].count() == 0, expect_zone_err, {
                 what, ": zone error"});
  endtask

  task t_copy_edges();
    env.adc.idle_amplitude = 20;
    transparent_zone(0, STEP_200);
    transparent_zone(1, STEP_125);
    env.select_zone(0);
    for (int extra = 0; extra < 2; extra++) begin
      // Copy started by a select change
      env.gate.set_zone(4'd1);
      rise_at_copy_end(extra, extra == 0, $sformatf("select change, rise %0d after the copy", extra
                       ));
      env.gate.set_zone(4'd0);
      env.drain();
      env.select_zone(0);

      // Copy started when the capture lock of a one-cycle sector ends
      env.gate.pulse(1);
      env.gate.set_zone(4'd1);
      rise_at_copy_end(extra, extra == 0, $sformatf(
                       "end of the lock, rise %0d after the copy", extra));
      env.gate.set_zone(4'd0);
      env.drain();
      env.select_zone(0);
    end
    expect_true(env.sb.ctl.zone_errors >= 2, "zone errors at the copy end");
  endtask

  // Hold in tracking: an asperity burst and a dropout inside a closed-loop
  // sector; the loop must coast and the samples still flow
  task t_hold();
    ous_zone_cfg cfg;
    bit [31:0] info;
    bit [31:0] status;
    bit [47:0] b;
    int first;
    cfg = new();
    cfg.transparent(STEP_200);
    cfg.handoff = 16'd16;
    cfg.kp[0]   = 5'd6;
    cfg.ki[0]   = 5'd12;
    cfg.gear1   = 16'hFFFF;
    cfg.gear2   = 16'hFFFF;
    install_zone(0, cfg);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd4, 6'h0, 10'd300});
    env.regs.write(OUS_REG_DROPOUT_CTRL, {8'h0, 8'd3, 2'h0, 14'd500});
    env.regs.write(OUS_REG_IRQ_EN, 32'(1) << OUS_ST_HOLD);
    env.regs.clear_status();
    queue_tone(70, 3, 1.5);
    first = 3;
    for (int m = 20; m < 23; m++) begin
      for (int i = 0; i < OUS_LANES; i++) b[6*i+:6] = 6'd31;
      env.adc.queue[first+m] = b;
    end
    for (int m = 40; m < 48; m++) env.adc.queue[first+m] = '0;
    env.gate_after(3, 70);
    env.drain();
    sector_report(info, status);
    expect_true(status[OUS_ST_HOLD], "STATUS.HOLD after an asperity and a dropout");
    expect_true(env.sb.hold_events >= 2, "the model saw no hold");
    expect_true(env.sb.rx.size() == 1 && env.sb.rx[0].count() > 272 && env.sb.rx[0].count() < 288,
                "about four samples a beat delivered through hold");
  endtask

  // A weak but healthy sector after a strong one. The dropout threshold sits
  // below the weak sector's magnitude before the gain, so the gain loop must
  // level it without any hold.
  task t_weak_sector();
    ous_zone_cfg cfg;
    bit [31:0] info;
    bit [31:0] status;
    bit [47:0] b;
    real amplitude[2];
    real x;
    real head;
    real tail;
    int n;
    amplitude = '{21.0, 7.0};
    cfg = new();
    cfg.transparent(STEP_200);
    cfg.gain_loop  = 1'b1;
    cfg.gain_ref   = 8'd40;
    cfg.gain_shift = 4'd6;
    cfg.gain_load  = 1'b0;
    install_zone(0, cfg);
    env.regs.write(OUS_REG_DROPOUT_CTRL, {8'h0, 8'd3, 2'h0, 14'd300});
    env.regs.clear_status();
    foreach (amplitude[k]) begin
      for (int m = 0; m < 3; m++) env.adc.queue.push_back('0);
      for (int m = 0; m < 160; m++) begin
        for (int i = 0; i < OUS_LANES; i++) begin
          x = amplitude[k] * $sin(2.0 * 3.14159265358979 * (real'(OUS_LANES * m + i) + 0.5) / 8.0);
          b[6*i+:6] = 6'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
        end
        env.adc.queue.push_back(b);
      end
      env.gate_after(3, 160);
      env.drain();
    end
    sector_report(info, status);
    expect_true(!status[OUS_ST_HOLD], "no hold on the weak sector");
    expect_equal(env.sb.hold_events, 0, "hold events seen by the model");
    expect_equal(env.sb.rx.size(), 2, "sectors received");
    if (env.sb.rx.size() == 2) begin
      n = env.sb.rx[1].count();
      head = 0.0;
      tail = 0.0;
      for (int k = 0; k < 64 && k < n; k++) begin
        head += $itor($signed(env.sb.rx[1].sample[k]) < 0 ? -$signed(env.sb.rx[1].sample[k]) :
                      $signed(env.sb.rx[1].sample[k]));
        tail += $itor($signed(env.sb.rx[1].sample[n-1-k]) < 0 ? -$signed(env.sb.rx[1].sample[n-1-k]) :
                      $signed(env.sb.rx[1].sample[n-1-k]));
      end
      expect_true(n > 128 && tail > 2.0 * head, "the gain loop levelled the weak sector");
    end
  endtask

  // Gain accumulator driven into both clamps: a loud tone against a zero
  // reference, then a quiet one against the largest reference
  task t_gain_limits();
    ous_zone_cfg cfg;
    bit [31:0] info;
    bit [31:0] status;
    bit [47:0] b;
    real amplitude[2];
    bit [7:0] reference[2];
    real x;
    amplitude = '{24.0, 2.0};
    reference = '{8'd0, 8'd255};
    foreach (amplitude[k]) begin
      cfg = new();
      cfg.transparent(STEP_200);
      cfg.gain_loop  = 1'b1;
      cfg.gain_ref   = reference[k];
      cfg.gain_shift = 4'd0;
      cfg.gain_load  = 1'b1;
      install_zone(k, cfg);
      env.select_zone(k);
      for (int m = 0; m < 3; m++) env.adc.queue.push_back('0);
      for (int m = 0; m < 60; m++) begin
        for (int i = 0; i < OUS_LANES; i++) begin
          x = amplitude[k] * $sin(2.0 * 3.14159265358979 * (real'(OUS_LANES * m + i) + 0.5) / 8.0);
          b[6*i+:6] = 6'($rtoi(x < 0.0 ? x - 0.5 : x + 0.5));
        end
        env.adc.queue.push_back(b);
      end
      env.gate_after(3, 60);
      env.drain();
      sector_report(info, status);
    end
    expect_equal(env.sb.rx.size(), 2, "sectors received");
  endtask

  // Step register driven into its limits. With a ramp that stays above
  // zero every decision is +1, so the detector sum has the sign of the
  // slope: a rising ramp pushes the step up, a falling one down.
  task t_step_sat();
    ous_zone_cfg cfg;
    bit [31:0] info;
    bit [31:0] status;
    bit [23:0] steps[2];
    bit [47:0] b;
    int clamps;
    int code;
    steps = '{OUS_STEP_MIN + 24'h100, 24'hEFF000};
    cfg   = new();
    foreach (steps[k]) begin
      cfg.transparent(steps[k]);
      cfg.handoff = 16'd8;
      cfg.kp[0]   = 5'd20;
      cfg.ki[0]   = 5'd0;
      cfg.gear1   = 16'hFFFF;
      cfg.gear2   = 16'hFFFF;
      install_zone(k, cfg);
      env.select_zone(k);
      env.regs.clear_status();
      env.align();
      for (int m = 0; m < 640; m++) begin
        for (int i = 0; i < OUS_LANES; i++) begin
          code = 2 + (29 * (OUS_LANES * m + i)) / (OUS_LANES * 640);
          b[6*i+:6] = 6'((k == 0) ? 33 - code : code);
        end
        env.adc.queue.push_back(b);
      end

      // Gate held until the model clamps the step, at most 600 beats
      clamps = env.sb.sat_events;
      env.gate.set_gate(1'b1);
      for (int n = 0; n < 600 && env.sb.sat_events == clamps; n++) env.cycles(1);
      env.cycles(12);
      env.gate.set_gate(1'b0);
      env.adc.queue.delete();
      expect_true(env.sb.sat_events > clamps, $sformatf(
                  "the model never clamped step %06h", steps[k]));
      env.drain();
      sector_report(info, status);
      expect_true(status[OUS_ST_STEP_SAT], $sformatf("no STEP_SAT from step %06h", steps[k]));
    end
  endtask

  // Sequencer stress: short gates, select changes, commits and
  // invalidations at random times, so rises land on every edge of the copy
  // and the capture lock
  task t_seq_stress();
    ous_zone_cfg cfg;
    bit [23:0] steps[4];
    longint stop;
    bit [31:0] v;
    steps = '{STEP_200, STEP_125, STEP_333, 24'hA00000};
    cfg = new();
    env.adc.idle_amplitude = 31;
    for (int z = 0; z < 4; z++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg.transparent(bank == 0 ? steps[z] : steps[3-z]);
        env.regs.write_zone(z, cfg);
        env.regs.commit(z);
      end
    end
    env.select_zone(0);
    env.sink.set_random(70, 10, 10, 120);
    stop = env.sb.cycle + 4000;
    fork
      while (env.sb.cycle < stop) begin
        env.cycles($urandom_range(0, 70));
        env.gate.pulse($urandom_range(1, 24));
      end
      while (env.sb.cycle < stop) begin
        env.cycles($urandom_range(5, 160));
        env.gate.set_zone(4'($urandom_range(3)));
      end
      while (env.sb.cycle < stop) begin
        env.cycles($urandom_range(0, 40));
        case ($urandom_range(
            7
        ))
          0: env.regs.commit($urandom_range(3));
          1: env.regs.write(OUS_REG_ZONE_INVAL, 32'(1) << $urandom_range(3));
          2: env.regs.read(ous_regs::zone_addr($urandom_range(3), $urandom_range(31)), v);
          3: begin
            bit [11:0] addrs[$];
            repeat ($urandom_range(
                2, 6
            ))
            addrs.push_back($urandom_range(1) ? OUS_REG_SEQ_STATUS : ous_regs::zone_addr(
                            $urandom_range(3), $urandom_range(31)));
            env.apb.burst(addrs);
          end
          default: env.regs.read(OUS_REG_SEQ_STATUS, v);
        endcase
      end
    join
    for (int z = 0; z < 4; z++) env.regs.commit(z);
    env.drain();
    report_only();
    $display("NOTE  seq_stress: %0d rises, %0d zone errors, %0d copies", env.sb.ctl.rises,
             env.sb.ctl.zone_errors, env.sb.ctl.copies_done);
    expect_true(env.sb.ctl.zone_errors > 5 && env.sb.ctl.rises - env.sb.ctl.zone_errors > 5,
                "too few valid or zone-error sectors to mean anything");
  endtask

  // ---------------------------------------------------------------------
  // Backpressure

  task t_backpressure();
    bit [31:0] info;
    bit [31:0] status;
    env.channel.data_bits = 384;
    readback_zone(0, STEP_125, 32);
    readback_zone(1, STEP_200, 32);
    env.regs.write(OUS_REG_IRQ_EN, 32'h3FF);
    for (int s = 0; s < 4; s++) begin
      env.channel.osr_milli = (s % 2 == 0) ? 1250 : 2000;
      env.select_zone(s % 2);
      env.sink.set_random($urandom_range(40, 75), 15, 10, 70);
      env.channel_sector();
      env.drain();
      sector_report(info, status);
    end
    expect_true(env.sb.pck.max_level > 8, "the FIFO never filled beyond 8 beats");
  endtask

  // Stall longer than the FIFO across sectors and one-cycle gates
  task t_long_stall();
    bit [31:0] info;
    bit [31:0] status;
    int n;
    transparent_zone(0, STEP_125);
    n = env.sb.rx.size();
    env.sink.hold_low = 1'b1;
    queue_random(400, 0);
    env.gate.pulse(90);
    env.cycles(6);
    env.gate.pulse(40);
    env.cycles(3);
    repeat (24) begin
      env.gate.pulse(1);
      env.cycles(1);
    end
    env.cycles(150);
    env.sink.hold_low = 1'b0;
    env.sink.set_random(100);
    env.drain();
    sector_report(info, status);
    expect_true(status[OUS_ST_OVERFLOW], "OVERFLOW after a long stall");
    expect_equal(env.sb.rx.size() - n, 26, "TLAST beats after the stall");
    expect_true(env.sb.pck.closes_pending_total > 0, "no close was ever pending");

    // Stall released in the middle of a run of one-cycle gates
    n = env.sb.rx.size();
    env.sink.hold_low = 1'b1;
    queue_random(300, 0);
    env.gate.pulse(100);
    env.cycles(2);
    fork
      repeat (40) begin
        env.gate.pulse(1);
        env.cycles(1);
      end
      begin
        env.cycles(50);
        env.sink.hold_low = 1'b0;
        env.sink.set_random(60);
      end
    join
    env.drain();
    report_only();
    expect_equal(env.sb.rx.size() - n, 41, "TLAST beats after a release under one-cycle gates");
  endtask

  // TDEST of each sector: zones back to back, zone-error sectors and a
  // select change under the gate, also on closes that wait behind a full
  // FIFO. The zones expected are those the test drove at each rise.
  task sector_in_zone(int zone, int length, ref int expected[$]);
    env.select_zone(zone);
    queue_random(length + 4, 0);
    env.gate.pulse(length);
    expected.push_back(zone);
  endtask

  task zone_error_rise(int zone, ref int expected[$]);
    env.gate.set(1'b1, 4'(zone));
    env.gate.set_gate(1'b0);
    env.cycles(2);
    expected.push_back(zone);
  endtask

  task select_change_under_gate(int zone, int moved, ref int expected[$]);
    env.select_zone(zone);
    queue_random(24, 0);
    fork
      env.gate.pulse(20);
      begin
        env.cycles(6);
        env.gate.set_zone(4'(moved));
      end
    join
    expected.push_back(zone);
  endtask

  task t_tdest_zones();
    int expected[$];
    bit seen[int];
    int n;
    int pending_before;
    bit [31:0] info;
    bit [31:0] status;

    transparent_zone(2, STEP_125);
    transparent_zone(5, STEP_200);
    transparent_zone(9, STEP_333);
    n = env.sb.rx.size();
    pending_before = env.sb.pck.closes_pending_total;

    // Sink held low: beats of three zones fill the FIFO, and the later
    // closes wait with their zones
    env.sink.hold_low = 1'b1;
    sector_in_zone(2, 60, expected);
    sector_in_zone(5, 40, expected);
    zone_error_rise(3, expected);
    zone_error_rise(12, expected);
    zone_error_rise(6, expected);
    select_change_under_gate(9, 2, expected);
    zone_error_rise(15, expected);
    env.cycles(20);
    env.sink.hold_low = 1'b0;
    env.sink.set_random(70);
    env.drain();
    sector_report(info, status);
    expect_true(status[OUS_ST_ZONE_ERR], "ZONE_ERR after zone-error rises");
    expect_true(env.sb.pck.closes_pending_total > pending_before, "no close waited behind the FIFO");

    // Zones back to back with the sink taking beats, and select changes
    // under the gate
    select_change_under_gate(2, 5, expected);
    sector_in_zone(9, 12, expected);
    sector_in_zone(5, 30, expected);
    sector_in_zone(2, 1, expected);
    zone_error_rise(0, expected);
    select_change_under_gate(2, 9, expected);
    sector_in_zone(9, 20, expected);
    env.drain();
    report_only();

    expect_equal(env.sb.rx.size() - n, expected.size(), "sectors received");
    for (int k = 0; k < expected.size() && n + k < env.sb.rx.size(); k++) begin
      expect_equal(env.sb.rx[n+k].dest, expected[k], $sformatf("TDEST of sector %0d", k));
      expect_true(!env.sb.rx[n+k].dest_mixed, $sformatf("TDEST changed within sector %0d", k));
    end
    expect_true(env.sb.tdest_checked > 0, "no beat compared");
    foreach (expected[k]) seen[expected[k]] = 1'b1;
    $display("MEASURE tdest: %0d sectors in %0d zones, %0d closes pending, %0d beats compared",
             expected.size(), seen.num(), env.sb.pck.closes_pending_total - pending_before,
             env.sb.tdest_checked);
  endtask

  // More than 255 pending closes
  task t_close_lost();
    bit [31:0] info;
    bit [31:0] status;
    transparent_zone(0, STEP_125);
    env.sink.hold_low = 1'b1;
    queue_random(120, 0);
    env.gate.pulse(100);
    env.cycles(2);
    repeat (300) begin
      env.gate.pulse(1);
      env.cycles(1);
    end
    env.cycles(20);
    env.sink.hold_low = 1'b0;
    env.drain();
    sector_report(info, status);
    expect_true(status[OUS_ST_CLOSE_LOST], "CLOSE_LOST after more than 255 pending closes");
    expect_true(env.sb.pck.close_lost > 0, "the model lost no close");
    count_check = 1'b0;
    expect_equal(env.sb.rx.size(), 301 - env.sb.pck.close_lost, "TLAST beats with lost closes");
  endtask

  // A long sector that starts behind pending closes and outlives them. Its
  // first beats are dropped behind the closes, so every later beat must be
  // dropped too and the sector closes empty and bad.
  task t_close_hole();
    bit [31:0] info;
    bit [31:0] status;
    int n;
    int dropped_before;
    transparent_zone(0, STEP_125);
    n = env.sb.rx.size();
    dropped_before = env.sb.pck.dropped_behind_close;
    env.sink.hold_low = 1'b1;
    queue_random(700, 0);
    env.gate.pulse(90);
    env.cycles(6);
    repeat (30) begin
      env.gate.pulse(1);
      env.cycles(1);
    end
    fork
      env.gate.pulse(300);
      begin
        env.cycles(40);
        env.sink.hold_low = 1'b0;
        env.sink.set_random(100);
      end
    join
    env.drain();
    sector_report(info, status);
    expect_equal(env.sb.rx.size() - n, 32, "TLAST beats");
    expect_true(env.sb.pck.dropped_behind_close > dropped_before,
                "no beat was dropped behind a pending close");
    expect_true(env.sb.pck.due_after_pending > 0,
                "the long sector never had a beat due after the pending closes cleared");
    if (env.sb.rx.size() == n + 32)
      expect_true(env.sb.rx[n+31].bad && env.sb.rx[n+31].count() == 0,
                  $sformatf("long sector: bad %0d with %0d samples, expected bad and empty",
                            env.sb.rx[n+31].bad, env.sb.rx[n+31].count()));
  endtask

  // ---------------------------------------------------------------------
  // Reset alone in mid-traffic, then an access and a gate in the first cycle

  task t_reset_mid();
    bit [31:0] v;
    bit [31:0] seq;
    bit [31:0] info;
    bit [31:0] status;
    int n;
    int crossed;
    readback_zone(0, STEP_200, 24);
    env.channel.data_bits = 512;
    env.sink.set_random(50, 10, 20, 60);
    fork
      env.channel_sector();
      begin
        // Stall first, so TVALID is surely high when reset is asserted
        env.cycles($urandom_range(60, 150));
        env.sink.hold_low = 1'b1;
        env.cycles(12);
        expect_true(env.axis_high(), "TVALID low before the reset");
        env.reset_assert();
        env.sink.hold_low = 1'b0;
      end
    join
    env.cycles(3);
    env.gate.set_gate(1'b0);
    n = env.sb.rx.size();
    env.reset_release();
    // The gate stays high long enough for a second read: no copy can start
    // then, so SEQ_STATUS still shows the state that reset left
    fork
      begin
        env.regs.read(OUS_REG_ID, v);
        env.regs.read(OUS_REG_SEQ_STATUS, seq);
      end
      begin
        env.gate.set_gate(1'b1);
        env.cycles(20);
        env.gate.set_gate(1'b0);
      end
    join
    expect_equal(v, OUS_ID_VALUE, "ID read in the first cycle after reset");
    expect_equal(seq[OUS_SEQ_VALID], 0, "staged zone valid after reset");
    expect_equal(seq[OUS_SEQ_STALE], 1, "staging stale after reset");
    env.drain();
    expect_true(env.sb.rx.size() == n + 1 && env.sb.rx[n].bad && env.sb.rx[n].count() == 0,
                "read gate in the first cycle after reset is not a zone error");
    env.regs.read(OUS_REG_ZONE_VALID, v);
    expect_equal(v, 0, "ZONE_VALID after reset");
    sector_report(info, status);

    // The zone is usable again once committed
    env.sink.set_random(80);
    readback_zone(0, STEP_200, 24);
    env.channel_sector();
    env.drain();
    sector_report(info, status);
    expect_true(env.sb.rx.size() == n + 2 && env.sb.rx[n+1].count() > 0, "sector after reset");

    // A read that waits on a staging copy when rst_n falls. The master is not
    // reset, so the access phase runs on through the reset.
    transparent_zone(1, STEP_200);
    env.gate.set_zone(4'd1);
    env.wait_copy_cycle(3);
    crossed = env.sb.ctl.apb_crossed;
    fork
      env.regs.read(OUS_REG_SEQ_STATUS, seq);
      begin
        @(posedge env.apb.vif.penable);
        env.cycles(3);
        env.reset_assert();
        expect_equal(env.apb.vif.pready, 0, "PREADY at the fall of rst_n during the copy");
        @(env.apb.vif.mon_cb);
        expect_equal(env.apb.vif.mon_cb.pready, 0, "PREADY before the first edge after the fall");
        env.cycles(4);
        env.reset_release();
      end
    join
    expect_equal(env.sb.ctl.apb_crossed - crossed, 1, "reads under way in reset that completed");
    expect_equal(seq[OUS_SEQ_ZONE_LSB+:4], 0, "staged zone read through the reset");
    expect_equal(seq[OUS_SEQ_VALID], 0, "staged zone valid read through the reset");
    expect_equal(seq[OUS_SEQ_STALE], 1, "staging stale read through the reset");
    env.drain();
    count_check = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // One-cycle resets in the middle of sectors, under backpressure and with
  // register reads beside them

  // rst_n falls during the access phase of a read. A register read completes
  // at the next edge, a zone-table read after its wait state at the edge
  // that enters reset.
  task pulse_in_access(bit [11:0] addr, ref int at_access);
    bit [31:0] v;
    fork
      env.regs.read(addr, v);
      begin
        @(posedge env.apb.vif.penable);
        #($urandom_range(1, 13) / 10.0);
        if (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1) at_access++;
        env.reset_pulse();
      end
    join
  endtask

  task pulse_in_sector(int pulse, int length, const ref bit [11:0] reads[$], ref int at_access);
    bit [31:0] v;
    longint stop;
    env.cycles(1);
    stop = env.sb.cycle + $urandom_range(20, length - 40);
    while (env.sb.cycle < stop) begin
      env.regs.read(reads[$urandom_range(reads.size() - 1)], v);
      env.cycles($urandom_range(0, 3));
    end
    case (pulse % 3)
      0: pulse_in_access(OUS_REG_STATUS, at_access);
      1: pulse_in_access(reads[$urandom_range(7)], at_access);
      default: begin
        @(posedge env.sys_vif.clk);
        #($urandom_range(2, 28) / 10.0);
        env.reset_pulse();
      end
    endcase

    // Set up in the first cycle out of reset
    env.regs.read(OUS_REG_ID, v);
    expect_equal(v, OUS_ID_VALUE, $sformatf("ID read in the first cycle after pulse %0d", pulse));
  endtask

  task t_reset_pulse();
    bit [11:0] reads[$];
    int at_access;
    int length;
    int n;
    bit ok;
    transparent_zone(0, STEP_125);

    // Zone 3 is never committed, so its shadow words stay known across resets
    for (int w = 0; w < 8; w++) begin
      env.regs.write(ous_regs::zone_addr(3, w), $urandom());
      reads.push_back(ous_regs::zone_addr(3, w));
    end
    reads = {reads, OUS_REG_ID, OUS_REG_STATUS, OUS_REG_SEQ_STATUS, OUS_REG_SECTOR_COUNT,
             OUS_REG_ZONE_VALID, OUS_REG_NCO_STEP};
    at_access = 0;
    for (int pulse = 0; pulse < 6; pulse++) begin
      env.sink.set_random($urandom_range(40, 90), 10, 5, 40);
      n = env.sb.rx.size();
      queue_random(110, 0);
      env.gate.pulse(100);
      env.drain();
      expect_true(env.sb.rx.size() == n + 1 && !env.sb.rx[n].bad && env.sb.rx[n].count() > 0,
                  $sformatf("whole sector before pulse %0d", pulse));

      // The sector in flight is dropped without TLAST. The gate is still high
      // when reset ends, which opens a zone-error sector.
      n = env.sb.rx.size();
      length = $urandom_range(90, 160);
      queue_random(length + 8, 0);
      fork
        env.gate.pulse(length);
        pulse_in_sector(pulse, length, reads, at_access);
      join
      env.drain();
      expect_true(env.sb.rx.size() == n + 1 && env.sb.rx[n].bad && env.sb.rx[n].count() == 0,
                  $sformatf("pulse %0d: %0d sectors received, expected one empty zone-error sector",
                            pulse, env.sb.rx.size() - n));

      // Every zone is invalid after reset, and a commit makes zone 0 live
      // again from the words the table kept
      env.regs.write(OUS_REG_STATUS, 32'(1) << OUS_ST_COPY_DONE);
      env.regs.commit(0);
      env.regs.wait_copy_done(ok);
      env.regs.wait_staged(0, ok);
      report_only();
    end

    n = env.sb.rx.size();
    queue_random(110, 0);
    env.gate.pulse(100);
    env.drain();
    expect_true(env.sb.rx.size() == n + 1 && !env.sb.rx[n].bad && env.sb.rx[n].count() > 0,
                "whole sector after the last pulse");
    expect_true(at_access >= 2, $sformatf("%0d pulses fell in an access phase", at_access));
  endtask

  // ---------------------------------------------------------------------
  // Resets while loop results are in flight, each followed by the earliest
  // good sector that the staging allows

  // The commit goes out in the first cycle after reset, and the gate rises
  // as soon as the staging holds the zone again. The zone words stay in the
  // bank that the first commit made live, so each commit after a reset makes
  // that bank live again.
  task sector_after_reset(int round);
    bit [31:0] info;
    bit [31:0] status;
    bit ok;
    int n;
    n = env.sb.rx.size();
    env.regs.commit(0);
    env.regs.wait_copy_done(ok);
    env.regs.wait_staged(0, ok);
    env.adc.queue.delete();
    queue_random(110, 0);
    env.gate.pulse(100);
    env.drain();
    sector_report(info, status);
    expect_true(env.sb.rx.size() == n + 1 && !env.sb.rx[n].bad && env.sb.rx[n].count() > 0,
                $sformatf("round %0d: one good sector after the reset, %0d received",
                          round, env.sb.rx.size() - n));
    expect_true(status[OUS_ST_FREQ_LIM], $sformatf("round %0d: the loop never reached FREQ_LIM", round));
  endtask

  task t_reset_loop();
    ous_zone_cfg cfg;
    cfg = new();
    cfg.transparent(STEP_200);
    cfg.handoff = 16'd0;
    cfg.kp[0] = 5'd4;
    cfg.ki[0] = 5'd8;
    cfg.gear1 = 16'hFFFF;
    cfg.gear2 = 16'hFFFF;
    cfg.freq_limit = 16'h0040;
    cfg.freq_limit_on = 1'b1;
    install_zone(0, cfg);
    env.select_zone(0);
    env.sink.set_random(80, 5, 5, 30);
    for (int round = 0; round < 8; round++) begin
      // Tracking from the first beat, so results are in flight at the reset
      queue_random(260, 0);
      env.gate.set_gate(1'b1);
      env.cycles($urandom_range(45, 150));

      // Even rounds hold rst_n low over several edges, odd ones over one
      if (round % 2 == 0) begin
        env.reset_assert();
        env.gate.set_gate(1'b0);
        env.cycles($urandom_range(0, 3));
        env.reset_release();
      end else begin
        env.gate.set_gate(1'b0);
        @(posedge env.sys_vif.clk);
        #($urandom_range(2, 28) / 10.0);
        env.reset_pulse();
      end
      sector_after_reset(round);
    end
  endtask

  // Random initial state, then reset and ordinary traffic
  task t_random_init();
    bit [31:0] v;
    readback_zone(2, STEP_333, 24);
    env.select_zone(2);
    env.channel.osr_milli = 3330;
    env.channel.data_bits = 256;
    env.sink.set_random(70);
    for (int w = 0; w < OUS_ZONE_WORDS; w += 7) env.regs.read(ous_regs::zone_addr(9, w), v);
    env.channel_sector();
    env.drain();
    report_only();
    env.gate.pulse(1);
    env.drain();
    report_only();
    expect_equal(env.sb.rx.size(), 2, "sectors after a start from random state");
  endtask

  // ---------------------------------------------------------------------
  // Large adjustments at S = 3.33. The loop asks for far more than 1/8
  // sample a beat, so the NCO saturates A both ways. A positive one can put
  // the next beat's first instant past T and a negative one can give a beat
  // one more instant, and every beat must still keep two instants.

  task t_phase_clamp();
    int active_beats;
    int min_slots;
    int max_slots;
    int n;
    env.channel.osr_milli = 3330;
    env.channel.data_bits = 640;
    env.channel.freq_ppm  = 2000;
    readback_zone(0, STEP_333, 8, 0, 1'b1);
    env.select_zone(0);
    env.sink.set_random(100);
    n = env.sb.rx.size();
    active_beats = 0;
    min_slots = 8;
    max_slots = 0;
    record_start();
    fork
      env.channel_sector();
      begin
        repeat (900) begin
          @(posedge env.sys_vif.clk);
          #0.1;
          if (env.sb.bus.sf[OUS_SF_ACTIVE]) begin
            active_beats++;
            if (env.sb.bus.cnt < min_slots) min_slots = env.sb.bus.cnt;
            if (env.sb.bus.cnt > max_slots) max_slots = env.sb.bus.cnt;
          end
        end
      end
    join
    env.drain();
    record_check("large adjustments at 3.33");
    report_only();
    $display("MEASURE nco large adjustments: %0d and %0d saturated, %0d past T, %0d extra instants, %0d to %0d slots",
             saturated_up, saturated_down, past_step, extra_instants, min_slots, max_slots);
    expect_true(saturated_up > 0 && saturated_down > 0, "the NCO did not saturate adjustments both ways");
    expect_true(past_step > 0, "no adjustment put the next beat's first instant past T");
    expect_true(extra_instants > 0, "no adjustment gave a beat one more instant");
    expect_true(min_slots >= 2 && max_slots <= 7, $sformatf("sector beats with %0d to %0d instants",
                                                            min_slots, max_slots));
    if (env.sb.rx.size() == n + 1)
      expect_true(env.sb.rx[n].count() >= 2 * active_beats, "fewer than two samples per beat");
    else ous_report::error(name, "no sector received");
  endtask

  // ---------------------------------------------------------------------
  // Loop latency: two sectors with the same input and start phase, one
  // with the loop closed from baud 40. With S = 2.0 every beat has four
  // bauds, so the first differing sample gives the beat the loop reacted in.

  task t_loop_latency();
    ous_zone_cfg cfg;
    ous_rx_sector open_loop;
    ous_rx_sector closed_loop;
    int handoff;
    int first_diff;
    int track_beat;
    int react_beat;
    handoff = 40;
    cfg = new();
    cfg.transparent(STEP_200);
    install_zone(0, cfg);
    cfg.handoff = 16'(handoff);
    cfg.kp[0]   = 5'd2;
    cfg.ki[0]   = 5'd20;
    cfg.gear1   = 16'hFFFF;
    cfg.gear2   = 16'hFFFF;
    install_zone(1, cfg);
    env.select_zone(0);
    queue_tone(40, 4, 0.5);
    env.gate_after(4, 40);
    env.drain();
    report_only();
    env.select_zone(1);
    queue_tone(40, 4, 0.5);
    env.gate_after(4, 40);
    env.drain();
    report_only();
    if (env.sb.rx.size() != 2) begin
      ous_report::error(name, "two sectors expected");
      return;
    end
    open_loop   = env.sb.rx[0];
    closed_loop = env.sb.rx[1];
    first_diff  = -1;
    for (int k = 0; k < open_loop.count() && k < closed_loop.count(); k++)
      if (open_loop.sample[k] != closed_loop.sample[k]) begin
        first_diff = k;
        break;
      end
    track_beat = (handoff + 3) / 4;
    react_beat = first_diff / 4;
    $display(
        "MEASURE loop: tracking from beat %0d, first changed sample %0d in beat %0d, %0d beats later",
        track_beat, first_diff, react_beat, react_beat - track_beat);
    $display("MEASURE loop: NCO to NCO %0d cycles, interpolator output to NCO %0d cycles",
             react_beat - track_beat - 1, react_beat - track_beat - 1 - OUS_LAT_ITP);
    expect_true(first_diff >= 0, "the closed loop never changed a sample");
    expect_equal(react_beat - track_beat, LOOP_BEATS + 1,
                 "beats from the first tracking beat to the first moved instant");
    expect_equal(react_beat - track_beat - 1 - OUS_LAT_ITP, BACK_CYCLES,
                 "interpolator output to NCO");
    expect_true(react_beat - track_beat - 1 - OUS_LAT_ITP <= 10,
                "interpolator output to NCO above 10 cycles");
    expect_equal(open_loop.count(), 160, "open-loop samples");
  endtask

  // ---------------------------------------------------------------------
  // Constrained-random traffic over four zones

  // Register traffic beside a running sector: reads of every register and
  // now and then a new sync window or detector threshold
  task apb_traffic(int cycles);
    bit [31:0] v;
    bit [11:0] reads[8];
    longint stop;
    reads = '{
        OUS_REG_STATUS,
        OUS_REG_SEQ_STATUS,
        OUS_REG_SECTOR_COUNT,
        OUS_REG_NCO_STEP,
        OUS_REG_SYNC_INDEX,
        OUS_REG_SYNC_TIME,
        OUS_REG_SECTOR_INFO,
        OUS_REG_ZONE_VALID
    };
    stop = env.sb.cycle + cycles;
    while (env.sb.cycle < stop) begin
      case ($urandom_range(
          9
      ))
        0:
        env.regs.write(OUS_REG_SYNC_WINDOW, {
                       16'($urandom_range(120, 260)), 16'($urandom_range(60, 120))});
        1:
        env.regs.write(OUS_REG_TA_CTRL, {
                       8'h0, 8'($urandom_range(2, 8)), 6'h0, 10'($urandom_range(150, 400))});
        2: env.regs.write(OUS_REG_SYNC_CTRL, {18'h0, 6'($urandom_range(2, 8)), 7'h0, 1'b1});
        default: env.regs.read(reads[$urandom_range(7)], v);
      endcase
      env.cycles($urandom_range(0, 12));
    end
  endtask

  task t_random();
    ous_sector_plan plan;
    bit [31:0] info;
    bit [31:0] status;
    int osr[4];
    int zone_pw50[4];
    int current_zone;
    plan = new();
    osr = '{1250, 2000, 2670, 3330};
    env.channel.data_bits = 256;
    env.regs.write(OUS_REG_IRQ_EN, 32'($urandom_range(1023)));
    env.regs.write(OUS_REG_TA_CTRL, 32'h0004_00C8);
    env.regs.write(OUS_REG_DROPOUT_CTRL, 32'h0003_012C);
    for (int z = 0; z < 4; z++) begin
      env.channel.osr_milli = osr[z];
      env.channel.pw50_centi = $urandom_range(160, 260);
      zone_pw50[z] = env.channel.pw50_centi;
      readback_zone(z, step_of(osr[z]), $urandom_range(8, 64));
    end
    env.regs.set_sync(env.channel.sync_pattern, 1'b1, 6, 90, 240);
    current_zone = -1;
    for (int s = 0; s < 8; s++) begin
      if (!plan.randomize()) ous_report::error(name, "sector plan randomize failed");
      if (!env.channel.randomize()) ous_report::error(name, "channel randomize failed");
      env.channel.osr_milli = osr[plan.zone];
      env.channel.pw50_centi = zone_pw50[plan.zone];
      env.channel.freq_ppm  = env.channel.freq_ppm / 10;
      env.sink.set_random(plan.ready_pct, plan.stall_pct, 5, 90);
      if (plan.zone != current_zone) begin
        env.select_zone(plan.zone);
        current_zone = plan.zone;
      end
      if (plan.short_gate) begin
        env.adc.use_channel = 1'b1;
        env.gate.pulse(plan.short_length);
        env.cycles(plan.gap);
      end else begin
        fork
          env.channel_sector();
          apb_traffic(300);
        join
        env.cycles(plan.gap);
      end
      if (s % 3 == 2) begin
        env.drain();
        sector_report(info, status);
      end
    end
    env.drain();
    report_only();
    expect_true(env.sb.rx.size() == 8, "eight sectors received");
  endtask

  `include "ous_tests_lms.svh"
  `include "ous_tests_acq.svh"
  `include "ous_tests_2r.svh"
  `include "ous_tests_nco.svh"
  `include "ous_tests_cover.svh"

  // ---------------------------------------------------------------------

  task run(string test_name, output bit known);
    name  = test_name;
    known = 1'b1;
    case (test_name)
      "regs": t_regs();
      "zero_phase": t_zero_phase();
      "seven": t_seven();
      "sync_window": t_sync_window();
      "sync_end": t_sync_end();
      "osr125": osr_sectors(1250, 3);
      "osr200": osr_sectors(2000, 3, 1'b1);
      "osr333": osr_sectors(3330, 3);
      "osr_switch": t_osr_switch();
      "conflicts": t_conflicts();
      "backpressure": t_backpressure();
      "long_stall": t_long_stall();
      "close_lost": t_close_lost();
      "tdest_zones": t_tdest_zones();
      "close_hole": t_close_hole();
      "status_timing": t_status_timing();
      "reset_mid": t_reset_mid();
      "reset_pulse": t_reset_pulse();
      "reset_loop": t_reset_loop();
      "random_init": t_random_init();
      "phase_clamp": t_phase_clamp();
      "loop_latency": t_loop_latency();
      "random": t_random();
      "seq_stress": t_seq_stress();
      "copy_edges": t_copy_edges();
      "hold": t_hold();
      "step_sat": t_step_sat();
      "weak_sector": t_weak_sector();
      "gain_limits": t_gain_limits();
      "lms_regs": t_lms_regs();
      "lms_pw50": t_lms_pw50();
      "lms_hold": t_lms_hold();
      "lms_off": t_lms_off();
      "lms_zone": t_lms_zone();
      "acq_latency": t_acq_latency();
      "acq_jump": t_acq_jump();
      "acq_hold": t_acq_hold();
      "acq_asperity": t_acq_asperity();
      "acq_gap": t_acq_gap();
      "acq_half": t_acq_half();
      "acq_none": t_acq_none();
      "acq_short": t_acq_short();
      "acq_fields": t_acq_fields();
      "acq_timing": t_acq_timing();
      "nco_steps": t_nco_steps();
      "nco_handoff": t_nco_handoff();
      "nco_freq_limit": t_nco_freq_limit();
      "cover_zones": t_cover_zones();
      default: known = 1'b0;
    endcase
    if (known || OUS_TB_READERS < 2) return;
    known = 1'b1;
    case (test_name)
      "offsets": t_offsets();
      "offset_wrap": t_offset_wrap();
      "lane7_offset": t_lane7_offset();
      "asperity_one": t_asperity_one();
      "lookahead": t_lookahead();
      "random_2r": t_random_2r();
      "acq_2r": t_acq_2r();
      "acq_asperity_2r": t_acq_asperity_2r();
      "acq_deadline_2r": t_acq_deadline_2r();
      "lms_hold_2r": t_lms_hold_2r();
      "lms_snap_2r": t_lms_snap_2r();
      "zone_switch_2r": t_zone_switch_2r();
      "acq_fail_2r": t_acq_fail_2r();
      "acq_offset_clamp_2r": t_acq_offset_clamp_2r();
      default: known = 1'b0;
    endcase
  endtask
endclass
