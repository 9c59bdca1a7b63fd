  // ---------------------------------------------------------------------
  // Directed runs for cover points of the test plan that no other test
  // reaches

  // A short sector on every zone, each one a zone switch. Every zone has its
  // own step, so a sector run on the wrong zone shows in its samples.
  task t_cover_zones();
    int first_rx;
    int first_ref;
    int zone;
    bit [23:0] step;

    for (int z = 0; z < OUS_ZONES; z++) begin
      step = OUS_STEP_MIN + 24'(z) * 24'h2A000;
      transparent_zone(z, step);
    end
    first_rx  = env.sb.rx.size();
    first_ref = env.sb.nco.sector_bauds.size();
    for (int k = 0; k < OUS_ZONES; k++) begin
      zone = (7 * k + 3) % OUS_ZONES;
      env.select_zone(zone);
      queue_random(14, 3);
      env.gate_after(3, 11);
      env.drain();
    end
    report_only();

    check_open_loop_counts(first_rx, first_ref, OUS_ZONES, "zone sweep");
    for (int k = 0; k < OUS_ZONES; k++)
      if (first_rx + k < env.sb.rx.size())
        expect_true(!env.sb.rx[first_rx+k].bad, $sformatf("zone sweep: sector %0d marked bad", k));
  endtask
