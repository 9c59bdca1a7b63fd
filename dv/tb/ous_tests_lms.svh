  // ---------------------------------------------------------------------
  // Sign-sign LMS in the equalizer. Included in the body of ous_tests.

  int lms_shift = 5;

  // Snapshot now, then the 16 taps of LMS_TAP
  task snap_now(output int taps[OUS_FSE_TAPS]);
    env.regs.write(OUS_REG_LMS_SNAP, 32'(1) << OUS_SNAP_TAKE);
    read_snapshot(taps);
  endtask

  task read_snapshot(output int taps[OUS_FSE_TAPS], input int reader = 0);
    bit [31:0] v;
    for (int w = 0; w < OUS_LMS_TAP_WORDS; w++) begin
      env.regs.read(OUS_REG_LMS_TAP0 + 12'(reader) * OUS_LMS_TAP_STRIDE + 12'(4 * w), v);
      taps[2*w] = int'(ous_sext(longint'(v[9:0]), OUS_TAP_W));
      taps[2*w+1] = int'(ous_sext(longint'(v[25:16]), OUS_TAP_W));
    end
  endtask

  function int taps_differ(int a[OUS_FSE_TAPS], int b[OUS_FSE_TAPS]);
    int count;
    count = 0;
    foreach (a[m]) if (a[m] != b[m]) count++;
    return count;
  endfunction

  function void zone_taps(ous_zone_cfg cfg, output int taps[OUS_FSE_TAPS]);
    foreach (taps[m]) taps[m] = int'(cfg.taps[m]);
  endfunction

  // A readback zone for the channel's PW50 whose taps and main tap were
  // designed for taps_pw50, as when the head or the media drifted
  function ous_zone_cfg lms_zone(int osr_milli, int design_pw50, bit enable, int taps_pw50 = -1,
                                 int handoff = 24);
    ous_zone_cfg cfg;
    ous_eq_design stale;
    cfg = new();
    // Bypass: a wrong-PW50 start loses lock in acquisition mode (known issue)
    cfg.readback_bypass(step_of(osr_milli), design_pw50, 16'(handoff));
    if (taps_pw50 >= 0) begin
      stale = ous_zone_cfg::design_for(osr_milli, taps_pw50);
      foreach (cfg.taps[m]) cfg.taps[m] = 10'(stale.tap_code[m]);
      cfg.main_tap = 4'(stale.main_tap);
    end
    cfg.lms_en = enable;
    void'($value$plusargs("LMS_SHIFT=%d", lms_shift));
    cfg.lms_shift = 4'(lms_shift);
    return cfg;
  endfunction

  task install_lms_zone(int zone, ous_zone_cfg cfg, int osr_milli, int design_pw50);
    install_zone(zone, cfg);
    env.zone_delay[zone] = ous_zone_cfg::design_for(osr_milli, design_pw50).delay;
  endtask

  // Output SNR of bits [first, last) of the channel's sector against the
  // zone's target on the written bits: sum d^2 over sum (y - d)^2, with y
  // four times the stream sample. Bauds are matched to bits from the placed
  // baud of bit 0, give or take 4 bauds, by the best agreement of the
  // tentative bits.
  function real sector_snr(ous_rx_sector rx, ous_zone_cfg cfg, int bit0, int first, int last,
                           output real agree);
    int best_offset;
    int best_count;
    int count;
    int k;
    int a[3];
    longint d;
    longint y;
    real signal;
    real noise;
    best_offset = 0;
    best_count = -1;
    for (int offset = -4; offset <= 4; offset++) begin
      count = 0;
      for (int j = first; j < last; j++) begin
        k = bit0 + offset + j;
        if (k >= 0 && k < rx.count() && rx.bits[k] == env.channel.get_bit(j)) count++;
      end
      if (count > best_count) begin
        best_count  = count;
        best_offset = offset;
      end
    end
    agree  = real'(best_count) / real'(last - first);
    signal = 0.0;
    noise  = 0.0;
    for (int j = first; j < last; j++) begin
      k = bit0 + best_offset + j;
      if (k < 0 || k >= rx.count() || j < 2) continue;
      for (int i = 0; i < 3; i++) a[i] = env.channel.get_bit(j - i) ? 1 : -1;
      d = longint'(cfg.g0) * a[0] + longint'(cfg.g1) * a[1] + longint'(cfg.g2) * a[2];
      y = 4 * longint'($signed(rx.sample[k]));
      signal += real'(d * d);
      noise  += real'((y - d) * (y - d));
    end
    if (noise <= 0.0) return 99.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  // Register view: reset values, access errors and the snapshot handshake
  task t_lms_regs();
    bit [31:0] v;
    bit [11:0] address;
    bit slverr;
    int taps[OUS_FSE_TAPS];
    int loaded[OUS_FSE_TAPS];
    ous_zone_cfg cfg;

    // Snapshot words of both readers, LMS_TAP1 unmapped in ous_1r
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v, 0, "LMS_SNAP after reset");
    for (int reader = 0; reader < OUS_TB_READERS; reader++) begin
      read_snapshot(taps, reader);
      foreach (taps[m])
      expect_equal(taps[m], 0, $sformatf("reader %0d tap %0d after reset", reader, m));
    end
    for (int w = 0; w < OUS_LMS_TAP_WORDS; w++)
      for (int reader = 0; reader < 2; reader++) begin
        address = OUS_REG_LMS_TAP0 + 12'(reader) * OUS_LMS_TAP_STRIDE + 12'(4 * w);
        env.apb.access(1'b1, address, $urandom(), 4'hF, v, slverr);
        expect_equal(slverr, !env.sb.ctl.legal(address, 1'b1, 4'hF), $sformatf(
                     "PSLVERR of a write to 0x%03h", address));
        env.apb.access(1'b0, address, 0, 0, v, slverr);
        expect_equal(slverr, !env.sb.ctl.legal(address, 1'b0, 4'h0), $sformatf(
                     "PSLVERR of a read of 0x%03h", address));
      end

    // Taps of a loaded zone, at once, then a pending request and its cancel
    cfg = lms_zone(2000, 200, 1'b1);
    install_lms_zone(0, cfg, 2000, 200);
    env.select_zone(0);
    queue_random(12, 2);
    env.gate_after(2, 8);
    env.drain();
    report_only();
    snap_now(taps);
    zone_taps(cfg, loaded);
    expect_equal(taps_differ(taps, loaded), 0, "taps after a short sector differ from the zone");
    for (int reader = 1; reader < OUS_TB_READERS; reader++) begin
      read_snapshot(taps, reader);
      expect_equal(taps_differ(taps, loaded), 0, $sformatf(
                   "reader %0d taps differ from the zone", reader));
    end
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[OUS_SNAP_DONE], 1, "DONE after a snapshot");
    env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[2:0], 3'b011, "LMS_SNAP with a request pending");
    env.regs.write(OUS_REG_LMS_SNAP, 32'h0);
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[2:0], 3'b000, "LMS_SNAP after a cancel");
    env.regs.write(OUS_REG_LMS_SNAP, 32'h3, 4'h0);
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[2:0], 3'b000, "LMS_SNAP after a write with no strobe");

    // A pending request taken at an end beat, read back at once
    env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
    queue_random(12, 2);
    env.gate_after(2, 8);
    env.drain();
    env.regs.read(OUS_REG_LMS_SNAP, v);
    expect_equal(v[2:0], 3'b100, "LMS_SNAP after the end beat");
    for (int reader = 0; reader < OUS_TB_READERS; reader++) begin
      read_snapshot(taps, reader);
      expect_equal(taps_differ(taps, loaded), 0, $sformatf(
                   "end-beat snapshot of reader %0d differs from the zone", reader));
    end
    report_only();
  endtask

  // The same sector twice from taps designed for the wrong PW50, once with
  // fixed taps and once with LMS. LMS must end at least 1 dB above the fixed
  // taps, and its lead must grow within the sector. The SNR is measured on
  // the channel's written bits, so it counts a slip of the loop as noise in
  // both runs alike.
  task t_lms_pw50();
    ous_zone_cfg fixed;
    ous_zone_cfg adapt;
    ous_rx_sector rx[2];
    int bit0[2];
    int loaded[OUS_FSE_TAPS];
    int final_taps[OUS_FSE_TAPS];
    int osr_milli;
    int taps_pw50;
    int channel_pw50;
    int first;
    int last;
    int early_end;
    real early[2];
    real late[2];
    real agree;
    string label[2];
    label = '{"fixed taps", "LMS"};
    osr_milli = 2000;
    taps_pw50 = 160;
    channel_pw50 = 260;
    void'($value$plusargs("LMS_OSR=%d", osr_milli));
    void'($value$plusargs("LMS_TAPS=%d", taps_pw50));
    void'($value$plusargs("LMS_CHANNEL=%d", channel_pw50));
    env.channel.osr_milli = osr_milli;
    env.channel.pw50_centi = channel_pw50;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 3072;
    env.channel.freq_ppm = 100;
    env.channel.speed_mod = 0.0;
    void'($value$plusargs("LMS_SNR=%f", env.channel.snr_db));
    fixed = lms_zone(osr_milli, channel_pw50, 1'b0, taps_pw50);
    adapt = lms_zone(osr_milli, channel_pw50, 1'b1, taps_pw50);
    install_lms_zone(0, fixed, osr_milli, taps_pw50);
    install_lms_zone(1, adapt, osr_milli, taps_pw50);
    env.regs.set_sync(env.channel.sync_pattern, 1'b1, 6, 200, 200);
    env.sink.set_random(100);
    env.sector_seed = 64'(1000 + env.channel.uniform_int(0, 100000));

    for (int pass = 0; pass < 2; pass++) begin
      env.select_zone(pass);
      if (pass == 1) env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
      env.channel_sector();
      bit0[pass] = env.bit0_baud;
      env.drain();
      report_only();
      rx[pass] = env.sb.rx[env.sb.rx.size()-1];
    end
    env.sector_seed = 0;

    // Data bits only, the first 512 against the last 1024
    first = env.channel.data_first_bit();
    last = int'(env.channel.num_bits());
    early_end = first + 512;
    for (int pass = 0; pass < 2; pass++) begin
      if (bit0[pass] < 0) begin
        ous_report::error(name, "sector not placed on the NCO");
        return;
      end
      early[pass] = sector_snr(rx[pass], fixed, bit0[pass], first, early_end, agree);
      late[pass] = sector_snr(rx[pass], fixed, bit0[pass], last - 1024, last, agree);
      $display("MEASURE lms %s: PW50/T %0.2f, taps designed for %0.2f, OSR %0.2f, output SNR %0.2f dB over the first 512 data bits, %0.2f dB over the last 1024 (bits agree %0.3f)",
               label[pass], real'(channel_pw50) / 100.0, real'(taps_pw50) / 100.0,
               real'(osr_milli) / 1000.0, early[pass], late[pass], agree);
    end
    read_snapshot(final_taps);
    zone_taps(adapt, loaded);
    $display("MEASURE lms: %0d model updates, %0d taps moved by the end beat", env.sb.dp.fse.updates,
             taps_differ(final_taps, loaded));
    expect_true(env.sb.dp.fse.updates > 100, "fewer than 100 LMS updates");
    expect_true(taps_differ(final_taps, loaded) >= 8, "fewer than 8 taps moved");
    $display("MEASURE lms: LMS against fixed taps %0.2f dB over the first 512 data bits, %0.2f dB over the last 1024",
             early[1] - early[0], late[1] - late[0]);
    expect_true(late[1] >= late[0] + 1.0, "LMS did not gain 1 dB over the fixed taps at the sector end");
    expect_true(late[1] - late[0] >= early[1] - early[0] + 0.5,
                "the gain of LMS over the fixed taps did not grow by 0.5 dB within the sector");
  endtask

  // Hold in tracking while LMS runs. The bound checker holds the taps still
  // for every update from a beat with hold; here the sector must have had
  // such beats, and updates on either side of them.
  task t_lms_hold();
    ous_zone_cfg cfg;
    int skipped;
    int updates;
    int taps[OUS_FSE_TAPS];
    int snaps;
    bit done;
    env.channel.osr_milli = 2000;
    env.channel.pw50_centi = 220;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 1024;
    env.channel.asperity_count = 2;
    env.channel.dropout_count = 1;
    env.channel.asperity_lsb_min = 25.0;
    env.channel.asperity_lsb_max = 30.0;
    cfg = lms_zone(2000, 180, 1'b1);
    install_lms_zone(0, cfg, 2000, 180);
    env.select_zone(0);
    env.regs.write(OUS_REG_TA_CTRL, {8'h0, 8'd4, 6'h0, 10'd150});
    env.regs.write(OUS_REG_DROPOUT_CTRL, {8'h0, 8'd3, 2'h0, 14'd300});
    env.sink.set_random(90);
    skipped = env.sb.dp.fse.hold_skips;
    updates = env.sb.dp.fse.updates;
    snaps = 0;
    // Snapshots all through the sectors, each read compared tap for tap
    // with the model's taps of the cycle it was taken in
    repeat (2) begin
      done = 1'b0;
      fork
        begin
          env.channel_sector();
          done = 1'b1;
        end
        while (!done) begin
          snap_now(taps);
          snaps++;
          env.cycles($urandom_range(0, 20));
        end
      join
      env.drain();
      report_only();
    end
    $display("MEASURE lms hold: %0d updates, %0d tracking beats skipped for hold, %0d snapshots read",
             env.sb.dp.fse.updates - updates, env.sb.dp.fse.hold_skips - skipped, snaps);
    expect_true(snaps > 10, "fewer than 10 snapshots read");
    expect_true(env.sb.dp.fse.hold_skips > skipped, "no tracking beat with hold in gear 1 or 2");
    expect_true(env.sb.dp.fse.updates > updates + 100, "fewer than 100 LMS updates");
  endtask

  // LMS_EN clear: the taps stay as loaded through a whole tracking sector
  task t_lms_off();
    ous_zone_cfg cfg;
    int loaded[OUS_FSE_TAPS];
    int taps[OUS_FSE_TAPS];
    env.channel.osr_milli = 2000;
    env.channel.pw50_centi = 240;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 1024;
    cfg = lms_zone(2000, 170, 1'b0);
    cfg.lms_shift = 4'd15;
    install_lms_zone(0, cfg, 2000, 170);
    env.select_zone(0);
    zone_taps(cfg, loaded);
    fork
      env.channel_sector();
      begin
        env.cycles(500);
        snap_now(taps);
        expect_equal(taps_differ(taps, loaded), 0, "taps moved in mid-sector with LMS_EN clear");
        env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
      end
    join
    env.drain();
    read_snapshot(taps);
    expect_equal(taps_differ(taps, loaded), 0, "taps at the end beat differ from the zone");
    expect_equal(env.sb.dp.fse.updates, 0, "the model made LMS updates with LMS_EN clear");
    report_only();
  endtask

  // Adapted taps never leak into the next sector: each start beat reloads
  // its zone, and a zone-error sector leaves the taps alone
  task t_lms_zone();
    ous_zone_cfg cfg[2];
    int loaded[2][OUS_FSE_TAPS];
    int taps[OUS_FSE_TAPS];
    int osr[2];
    int order[4];
    int zone;
    int moved;
    osr = '{2000, 3330};
    order = '{0, 1, 0, 1};
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 1024;
    env.channel.pw50_centi = 230;
    for (int z = 0; z < 2; z++) begin
      cfg[z] = lms_zone(osr[z], 170 + 40 * z, 1'b1);
      install_lms_zone(z, cfg[z], osr[z], 170 + 40 * z);
      zone_taps(cfg[z], loaded[z]);
    end
    moved = 0;
    env.adc.use_channel = 1'b1;
    env.cycles(OUS_LAT_NCO + 4);
    foreach (order[n]) begin
      zone = order[n];
      env.channel.osr_milli = osr[zone];
      env.select_zone(zone);
      env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
      fork
        env.channel_sector();
        begin
          // Before gear 1 the taps are the zone's, whatever came before
          env.cycles(30);
          env.regs.write(OUS_REG_LMS_SNAP, 32'h1);
          read_snapshot(taps);
          expect_equal(taps_differ(taps, loaded[zone]), 0,
                       $sformatf("sector %0d in zone %0d did not start from the zone's taps", n, zone));
          env.regs.write(OUS_REG_LMS_SNAP, 32'h3);
        end
      join
      env.drain();
      read_snapshot(taps);
      moved += taps_differ(taps, loaded[zone]);
      report_only();

      // A zone-error sector between the two
      if (n == 1) begin
        env.gate.set_zone(4'(zone ^ 1));
        env.gate.pulse(4);
        env.drain();
        report_only();
      end
    end
    $display("MEASURE lms zone: %0d tap changes at the end beats of 4 sectors", moved);
    expect_true(moved > 8, "LMS moved almost no tap in four sectors");
  endtask
