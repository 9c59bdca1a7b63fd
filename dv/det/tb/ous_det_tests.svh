// Top-level tests of the detector

class ous_det_tests;
  ous_det_env env;
  string name;
  int checks;
  bit known;

  // Shortest sector for which back-to-back sectors must never stall the
  // input: two windows (requirements)
  localparam int NoStallBauds = OUS_DET_WIN + 1;

  function new(ous_det_env env);
    this.env = env;
    checks   = 0;
  endfunction

  function void expect_equal(longint got, longint want, string what);
    checks++;
    if (got != want)
      ous_det_report::error(name, $sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  function void expect_cover(string point);
    expect_true(env.sb.covered.exists(point), {"cover point not reached: ", point});
  endfunction

  function void expect_true(bit condition, string what);
    checks++;
    if (!condition) ous_det_report::error(name, what);
  endfunction

  // A directed sector of `bauds` bauds on profile `dest`
  function ous_det_sector_item sector(int bauds, int dest = 0, bit in_bad = 1'b0,
                                      bit uniform = 1'b0);
    ous_det_sector_item item;
    item = new();
    item.bauds = bauds;
    item.dest = dest;
    item.in_bad = in_bad;
    item.malformed = 1'b0;
    item.uniform = uniform;
    item.build();
    return item;
  endfunction

  function ous_det_sector_item random_sector(
      bit [OUS_DET_TDEST_W-1:0] dests[$], int malformed_pct = 0, int gap_pct = 0, int gap_max = 8);
    ous_det_sector_item item;
    item = new();
    item.dests = dests;
    item.malformed_pct = malformed_pct;
    item.gap_pct = gap_pct;
    item.gap_max = gap_max;
    if (!item.randomize()) ous_det_report::error(name, "sector randomization failed");
    return item;
  endfunction

  // Sectors in a row; the test checks come from the scoreboard, and the
  // test itself checks the count that came out
  task stream(int count, bit [OUS_DET_TDEST_W-1:0] dests[$], int malformed_pct = 0, int gap_pct = 0,
              int gap_max = 8);
    longint count_before;
    count_before = env.sb.sectors_out;
    for (int n = 0; n < count; n++) begin
      env.send(random_sector(dests, malformed_pct, gap_pct, gap_max));
      while (env.source.queue.size() > 400) env.cycles(50);
    end
    env.drain();
    expect_equal(env.sb.sectors_out - count_before, count, "sectors out");
  endtask

  task read_check(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] v;
    env.apb.read(addr, v);
    expect_equal(v, want, what);
  endtask

  task run(string test_name, output bit known);
    name  = test_name;
    known = 1'b1;
    case (test_name)
      "smoke": smoke();
      "regs": regs();
      "random_len": random_len();
      "random_dest": random_dest();
      "prof_switch": prof_switch();
      "backpressure": backpressure();
      "long_stall": long_stall();
      "input_gaps": input_gaps();
      "frame_err": frame_err();
      "invalid_prof": invalid_prof();
      "reset_mid": reset_mid();
      "reset_pulse": reset_pulse();
      "reset_first": reset_first();
      "random_init": random_traffic();
      "random": random_traffic();
      "irq_status": irq_status();
      "throughput": throughput();
      "latency": latency();
      "dd1_odd_sector": dd1_odd_sector();
      "dd2_full_rate": dd2_full_rate();
      "dd3_short_switch": dd3_short_switch();
      "rate_sweep": rate_sweep();
      "dd4_commit_midstream": dd4_commit_midstream();
      "dd5_reset_cut": dd5_reset_cut();
      "dd6_first_bauds": dd6_first_bauds();
      "dd7_empty_sector": dd7_empty_sector();
      "dd8_tkeep_hole": dd8_tkeep_hole();
      "alone": alone();
      "replay": replay();
      default: known = 1'b0;
    endcase
  endtask

  task smoke();
    int lengths[$] = '{8, 1, 129, 300, 0, 1000};
    env.load_random_profile(0, 100);
    foreach (lengths[n]) env.send(sector(lengths[n]));
    env.drain();
    expect_equal(env.sb.sectors_out, lengths.size(), "sectors out");
    read_check(OUS_DET_REG_SECTOR_COUNT, lengths.size(), "SECTOR_COUNT");
  endtask

  // Every register, strobes and errors; the scoreboard checks each answer
  task regs();
    bit [11:0] read_only[$] = '{
        OUS_DET_REG_CONFIG,
        OUS_DET_REG_PROF_ACTIVE,
        OUS_DET_REG_PROF_VALID,
        OUS_DET_REG_SET_STATUS,
        OUS_DET_REG_SECTOR_INFO,
        OUS_DET_REG_SAT_COUNT,
        OUS_DET_REG_SECTOR_COUNT
    };
    bit [31:0] v;
    bit e;
    ous_det_profile_item item;
    read_check(OUS_DET_REG_ID, OUS_DET_ID_VALUE, "ID");
    env.apb.read(OUS_DET_REG_CONFIG, v);
    expect_equal(v[3:0], OUS_DET_ENGINES, "CONFIG engines");
    for (bit [11:0] a = 0; a < 12'h040; a += 4) env.apb.read(a, v);

    // Errors: unmapped, unaligned, read-only, table strobes and words past 24
    env.apb.access(1'b0, 12'h030, 0, 4'h0, v, e);
    expect_true(e && v == 0, "unmapped read answers PSLVERR and 0");
    env.apb.access(1'b0, 12'h7FC, 0, 4'h0, v, e);
    expect_true(e, "read below the table answers PSLVERR");
    env.apb.access(1'b0, 12'h00E, 0, 4'h0, v, e);
    expect_true(e, "unaligned read answers PSLVERR");
    env.apb.access(1'b1, OUS_DET_REG_ID, 32'hFFFF_FFFF, 4'hF, v, e);
    expect_true(e, "write to ID answers PSLVERR");
    foreach (read_only[k]) begin
      env.apb.access(1'b1, read_only[k], 32'hFFFF_FFFF, 4'hF, v, e);
      expect_true(e, $sformatf("write to read-only 0x%03h answers PSLVERR", read_only[k]));
    end
    env.apb.access(1'b1, OUS_DET_PROF_BASE, 32'h1234_5678, 4'h7, v, e);
    expect_true(e, "table write with PSTRB 0x7 answers PSLVERR");
    env.apb.access(1'b1, OUS_DET_PROF_BASE + 12'(4 * 25), 32'h1, 4'hF, v, e);
    expect_true(e, "table word 25 answers PSLVERR");
    env.apb.access(1'b0, OUS_DET_PROF_BASE + 12'(128 * 15 + 4 * 31), 0, 4'h0, v, e);
    expect_true(e, "table word 31 of profile 15 answers PSLVERR");

    // Strobes byte by byte, and PSTRB 0
    env.apb.write(OUS_DET_REG_IRQ_EN, 32'h1F, 4'h0);
    read_check(OUS_DET_REG_IRQ_EN, 0, "IRQ_EN after a write with PSTRB 0");
    env.apb.write(OUS_DET_REG_IRQ_EN, 32'h1F, 4'hE);
    read_check(OUS_DET_REG_IRQ_EN, 0, "IRQ_EN after a write without byte 0");
    env.apb.write(OUS_DET_REG_IRQ_EN, 32'hFFFF_FF15, 4'h1);
    read_check(OUS_DET_REG_IRQ_EN, 32'h15, "IRQ_EN five bits");
    env.apb.write(OUS_DET_REG_IRQ_EN, 32'h0);

    // Table: shadow words, commit, the old words in the new shadow
    for (int p = 0; p < OUS_DET_PROFILES; p++) begin
      item = new();
      void'(item.randomize());
      env.load_profile(p, item.profile, 1'b0);
      env.apb.read(OUS_DET_PROF_BASE + 12'(128 * p + 4 * $urandom_range(24)), v);
    end
    for (int w = 0; w < OUS_DET_PROF_WORDS; w++)
      env.apb.read(OUS_DET_PROF_BASE + 12'(128 * 3 + 4 * w), v);
    env.apb.write(OUS_DET_REG_PROF_COMMIT, 32'h3, 4'h2);
    read_check(OUS_DET_REG_PROF_VALID, 0, "commit without PSTRB bit 0 has no effect");
    env.apb.write(OUS_DET_REG_PROF_COMMIT, 32'hFFF3);
    read_check(OUS_DET_REG_PROF_ACTIVE, 32'h8, "PROF_ACTIVE after commit of 3");
    read_check(OUS_DET_REG_PROF_VALID, 32'h8, "PROF_VALID after commit of 3");
    for (int w = 0; w < OUS_DET_PROF_WORDS; w++)
      env.apb.read(OUS_DET_PROF_BASE + 12'(128 * 3 + 4 * w), v);
    env.apb.write(OUS_DET_REG_PROF_COMMIT, 32'h3);
    read_check(OUS_DET_REG_PROF_ACTIVE, 32'h0, "PROF_ACTIVE after a second commit of 3");
    for (int p = 0; p < OUS_DET_PROFILES; p++) env.apb.write(OUS_DET_REG_PROF_COMMIT, p);
    read_check(OUS_DET_REG_PROF_VALID, 32'hFFFF, "every profile valid");
    env.apb.write(OUS_DET_REG_PROF_INVAL, 32'h0000_A5A5, 4'h1);
    read_check(OUS_DET_REG_PROF_VALID, 32'hFF5A, "PROF_INVAL low byte only");
    env.apb.write(OUS_DET_REG_PROF_INVAL, 32'hFFFF_0F00);
    read_check(OUS_DET_REG_PROF_VALID, 32'hF05A, "PROF_INVAL");
    read_check(OUS_DET_REG_PROF_INVAL, 0, "PROF_INVAL reads 0");
    read_check(OUS_DET_REG_PROF_COMMIT, 0, "PROF_COMMIT reads 0");

    // A sector, then its registers, then W1C
    env.send(sector(200, 1));
    env.drain();
    for (bit [11:0] a = 0; a < 12'h030; a += 4) env.apb.read(a, v);
    env.apb.write(OUS_DET_REG_STATUS, 32'h1E);
    read_check(OUS_DET_REG_STATUS, 32'h1, "STATUS after clearing all but SECTOR_DONE");
    env.apb.write(OUS_DET_REG_STATUS, 32'h1, 4'h0);
    read_check(OUS_DET_REG_STATUS, 32'h1, "STATUS after a clear with PSTRB 0");
    env.apb.write(OUS_DET_REG_STATUS, 32'hFFFF_FFFF);
    read_check(OUS_DET_REG_STATUS, 32'h0, "STATUS after clearing all");
  endtask

  // Random profiles on four zones, half of them matched
  task setup_profiles(int count, int matched_pct = 80);
    for (int p = 0; p < count; p++) env.load_random_profile(p, matched_pct);
  endtask

  task random_len();
    setup_profiles(1);
    stream(60, '{0});
  endtask

  task random_dest();
    bit [OUS_DET_TDEST_W-1:0] dests[$];
    setup_profiles(OUS_DET_PROFILES, 60);
    for (int p = 0; p < OUS_DET_PROFILES; p++) dests.push_back(p);
    stream(60, dests);
  endtask

  // Commits and rewrites of the four zones while their sectors stream
  task prof_switch();
    bit done;
    setup_profiles(4);
    done = 1'b0;
    fork
      begin
        stream(80, '{0, 1, 2, 3});
        done = 1'b1;
      end
      begin
        while (!done) begin
          env.cycles($urandom_range(400, 20));
          if (!done) env.load_random_profile($urandom_range(3));
        end
      end
    join
    expect_cover("set shared");
    expect_cover("set copied");
  endtask

  task backpressure();
    setup_profiles(2);
    env.sink.set_random(50);
    stream(30, '{0, 1});
    env.sink.set_random(85);
    stream(30, '{0, 1});
    env.sink.set_random(100);
  endtask

  task long_stall();
    setup_profiles(2);
    env.sink.set_random(90, 3, 300, 3000);
    stream(40, '{0, 1});
    env.sink.set_random(100);
    expect_cover("output stall longer than the output FIFO");
  endtask

  task input_gaps();
    setup_profiles(2);
    stream(40, '{0, 1}, 0, 30, 40);
    stream(20, '{0, 1}, 0, 80, 3);
  endtask

  task frame_err();
    bit [31:0] v;
    setup_profiles(2);
    env.apb.write(OUS_DET_REG_STATUS, 32'h1F);
    env.send(sector(100, 0));
    env.drain();
    env.apb.read(OUS_DET_REG_STATUS, v);
    expect_true(!v[OUS_DET_ST_FRAME_ERR] && v[OUS_DET_ST_SECTOR_DONE],
                "STATUS after a well-formed sector: done, no frame error");
    stream(50, '{0, 1}, 40, 10, 4);
    env.apb.read(OUS_DET_REG_STATUS, v);
    expect_true(v[OUS_DET_ST_FRAME_ERR], "FRAME_ERR after malformed sectors");
    expect_true(env.sb.frame_beats > 0, "malformed beats were sent");
    expect_cover("malformed TKEEP before TLAST");
  endtask

  // Zones 0 to 7, half of them never valid, and invalidations in mid-stream
  task invalid_prof();
    bit done;
    bit [31:0] v;
    setup_profiles(4);
    done = 1'b0;
    fork
      begin
        stream(60, '{0, 1, 2, 3, 4, 5, 6, 7});
        done = 1'b1;
      end
      begin
        while (!done) begin
          env.cycles($urandom_range(600, 50));
          if (done) break;
          if ($urandom_range(1)) env.apb.write(OUS_DET_REG_PROF_INVAL, 32'(1 << $urandom_range(7)));
          else env.load_random_profile($urandom_range(7));
        end
      end
    join
    env.apb.read(OUS_DET_REG_STATUS, v);
    expect_true(v[OUS_DET_ST_PROF_ERR], "PROF_ERR after invalid-profile sectors");
    expect_true(env.sb.ctl.zero_sectors > 0, "some sectors ran on an invalid profile");
    expect_cover("invalid-profile sector");
  endtask

  // Traffic in flight on both streams: an input sector and an output
  // sector open, and a beat offered to a ready input
  function bit mid_traffic();
    return env.sb.open_sector != null && env.sb.out_beats.size() > 0 &&
        env.source.vif.tvalid === 1'b1 && env.source.vif.tready === 1'b1;
  endfunction

  task wait_mid_traffic(int limit = 20000);
    int waited;
    waited = 0;
    while (!mid_traffic() && waited < limit) begin
      @(negedge env.sys_vif.clk);
      waited++;
    end
    expect_true(mid_traffic(), $sformatf("traffic in flight on both streams within %0d cycles",
                                         limit));
  endtask

  // Called at the second rising edge after rst_n rises, where the logic
  // leaves reset, so the setup cycle is the first cycle after it
  task access_after_reset();
    bit [31:0] v;
    bit e;
    env.apb.access(1'b0, OUS_DET_REG_PROF_VALID, 0, 4'h0, v, e);
    expect_true(!e && v == 0, "first access after reset: PROF_VALID 0");
  endtask

  // The detector alone reset in mid-traffic, while the source, the sink and
  // the APB master run on; after each reset, an APB access and a stream
  // beat in the first cycle after it
  task reset_mid();
    for (int r = 0; r < 4; r++) begin
      int resets;
      int beats;
      longint sent;
      setup_profiles(2);
      env.sink.set_random(r % 2 ? 60 : 100);
      beats = 0;
      for (int n = 0; n < 12; n++) begin
        ous_det_sector_item item;
        item = random_sector('{0, 1});
        beats += item.items.size();
        env.send(item);
      end

      // Somewhere in the first half of the input, so both streams still run
      sent = env.source.beats_sent;
      beats = $urandom_range(beats / 2, 1);
      while (env.source.beats_sent - sent < beats) @(negedge env.sys_vif.clk);
      wait_mid_traffic();
      resets = env.sb.resets;
      env.reset_assert();
      env.cycles($urandom_range(6, 1));
      env.reset_release();
      @(posedge env.sys_vif.clk);
      @(posedge env.sys_vif.clk);
      fork
        access_after_reset();
        begin
          if (!env.source.busy()) env.send(sector(40, 1));
        end
      join
      env.sink.set_random(100);
      env.drain();
      expect_equal(env.sb.resets - resets, 1, "resets seen");
    end
    expect_cover("APB access in the first cycle after reset");
    expect_cover("stream beat offered in the first cycle after reset");
    expect_cover("reset with sectors in flight");
  endtask

  // After each reset, over one edge or several, a short sector comes
  // first. Its TLAST beat carries the only window's bauds, starts the
  // sector's last window or closes the sector with TKEEP 0, and one of the
  // sectors is empty. In half the rounds the profile is committed again in
  // the first cycle after reset, which makes the bank of the first load
  // live again. In the others the first sector runs on the invalid profile
  // and the profile is loaded anew behind it.
  task reset_first();
    int lengths[$] = '{1, 8, 129, 136, 128, 0, 5, 257, 256, 3, 384, 7};
    setup_profiles(1);
    env.sink.set_random(70, 2, 5, 40);
    foreach (lengths[n]) begin
      longint count_before;
      env.reset(n % 2 ? 1 : 4);
      count_before = env.sb.sectors_out;
      if (n % 4 < 2) begin
        env.apb.write(OUS_DET_REG_PROF_COMMIT, 32'h0);
        env.send(sector(lengths[n]));
      end else begin
        env.send(sector(lengths[n]));
        env.load_random_profile(0);
      end
      env.send(sector($urandom_range(300, 1)));
      env.drain();
      expect_equal(env.sb.sectors_out - count_before, 2,
                   $sformatf("sectors out after reset %0d, %0d bauds first", n, lengths[n]));
    end
    env.sink.set_random(100);
    expect_equal(env.sb.first_sectors, lengths.size(), "first sectors after a reset, each closed bad");
  endtask

  // One-cycle rst_n pulses in mid-sector on both streams with output
  // backpressure, several of them while an APB access is under way
  task reset_pulse();
    localparam int Pulses = 10;
    int after_accesses;
    bit done;
    setup_profiles(2);
    env.sink.set_random(70, 2, 20, 200);
    after_accesses = 0;
    done = 1'b0;
    fork
      begin
        while (!done) begin
          if (env.source.queue.size() < 300) env.send(random_sector('{0, 1}));
          else env.cycles(20);
        end
      end
      begin
        for (int r = 0; r < Pulses; r++) begin
          longint sectors_before;
          sectors_before = env.sb.sectors_out;
          env.cycles($urandom_range(600, 60));
          while (env.sb.sectors_out == sectors_before) @(negedge env.sys_vif.clk);
          wait_mid_traffic();
          pulse_with_access(r < 6 ? r : $urandom_range(6), after_accesses);
          setup_profiles(2);
        end
        done = 1'b1;
      end
    join
    env.sink.set_random(100);
    env.drain();
    expect_equal(env.sb.resets, Pulses, "resets seen");
    expect_equal(env.sb.first_sectors, Pulses + 1, "first sectors after a reset, each closed bad");
    expect_true(after_accesses >= Pulses / 2, $sformatf(
                "%0d accesses in the first cycle after a reset", after_accesses));
    expect_cover("reset with sectors in flight");
    expect_cover("input beat taken at the edge entering reset");
    expect_cover("output beat taken at the edge entering reset");
    expect_cover("APB transfer at the edge entering reset");
    expect_cover("APB access in the first cycle after reset");
    $display("MEASURE %s: %0d one-cycle resets, %0d cut output sectors checked, %0d accesses after a reset",
             name, env.sb.resets, env.sb.cut_sectors_checked, after_accesses);
  endtask

  // A one-cycle pulse, with the access of `mode` under way: its setup phase
  // starts at the next falling edge, and rst_n falls in that phase (offset
  // 0) or in its first access cycle (offset 1). A register access then
  // completes at the edge before the logic enters reset or at that edge,
  // and a table read, with its wait state, at that edge or after the reset.
  task pulse_with_access(int mode, inout int after_accesses);
    bit [11:0] addr;
    bit write;
    int offset;
    write = 1'b0;
    offset = 1;
    case (mode)
      0: addr = OUS_DET_REG_STATUS;
      1: addr = OUS_DET_PROF_BASE + 12'(4 * $urandom_range(OUS_DET_PROF_WORDS - 1));
      2: begin
        addr   = OUS_DET_REG_SECTOR_COUNT;
        offset = 0;
      end
      3: begin
        addr   = OUS_DET_PROF_BASE + 12'(128 + 4 * $urandom_range(OUS_DET_PROF_WORDS - 1));
        offset = 0;
      end
      4: begin
        addr   = OUS_DET_REG_IRQ_EN;
        write  = 1'b1;
        offset = 0;
      end
      5: begin
        addr  = OUS_DET_REG_IRQ_EN;
        write = 1'b1;
      end
      default: addr = '1;
    endcase
    fork
      begin
        bit [31:0] v;
        bit e;
        if (addr != '1) env.apb.access(write, addr, 32'h1F, 4'hF, v, e);
      end
      begin
        repeat (offset) @(negedge env.sys_vif.clk);
        env.reset_assert();
        env.reset_release();
        @(posedge env.sys_vif.clk);
        @(posedge env.sys_vif.clk);
        if (!env.apb.busy) begin
          access_after_reset();
          after_accesses++;
        end
      end
    join
  endtask

  task random_traffic();
    bit done;
    setup_profiles(4);
    env.sink.set_random(80, 2, 50, 400);
    done = 1'b0;
    fork
      begin
        stream(60, '{0, 1, 2, 3, 4}, 10, 20, 12);
        done = 1'b1;
      end
      begin
        while (!done) begin
          bit [31:0] v;
          env.cycles($urandom_range(300, 10));
          case ($urandom_range(
              4
          ))
            0: env.load_random_profile($urandom_range(3));
            1: env.apb.write(OUS_DET_REG_STATUS, $urandom_range(31));
            2: env.apb.write(OUS_DET_REG_IRQ_EN, $urandom_range(31));
            default: env.apb.read(12'(4 * $urandom_range(11)), v);
          endcase
        end
      end
    join
    env.sink.set_random(100);
  endtask

  // Register reads back to back in traffic: every read checked at its cycle
  task irq_status();
    bit done;
    setup_profiles(2);
    env.apb.write(OUS_DET_REG_IRQ_EN, 32'h1F);
    done = 1'b0;
    fork
      begin
        stream(30, '{0, 1, 5}, 20);
        done = 1'b1;
      end
      begin
        while (!done) begin
          bit [31:0] v;
          env.apb.read(OUS_DET_REG_STATUS, v);
          env.apb.read(OUS_DET_REG_SET_STATUS, v);
          env.apb.read(OUS_DET_REG_SECTOR_COUNT, v);
          env.apb.read(OUS_DET_REG_SECTOR_INFO, v);
          env.apb.read(OUS_DET_REG_SAT_COUNT, v);
          if ($urandom_range(3) == 0) env.apb.write(OUS_DET_REG_STATUS, $urandom_range(31));
          if ($urandom_range(7) == 0) env.apb.write(OUS_DET_REG_IRQ_EN, $urandom_range(31));
        end
      end
    join
    expect_true(env.sb.apb_reads_checked > 100, "register reads checked");
  endtask

  // One beat a cycle with the output ready: no stall for sectors of two
  // windows or more
  task full_rate(int count, int min_bauds, int max_bauds, bit [OUS_DET_TDEST_W-1:0] dests[$],
                 string what, bit check = 1'b1);
    longint stalls;
    longint beats;
    longint first;
    longint last;
    env.sink.set_random(100);
    for (int n = 0; n < count; n++) begin
      ous_det_sector_item item;
      item = sector($urandom_range(max_bauds, min_bauds), dests[n%dests.size()]);
      env.send(item);
    end
    beats = env.source.beats_sent;
    while (env.source.beats_sent == beats) @(negedge env.sys_vif.clk);
    env.source.stall_cycles = 0;
    env.source.count_stalls = 1'b1;
    first = env.sb.cycle;
    while (env.source.busy()) @(negedge env.sys_vif.clk);
    last = env.sb.cycle;
    env.source.count_stalls = 1'b0;
    stalls = env.source.stall_cycles;
    beats = env.source.beats_sent - beats;
    env.drain();
    $display("MEASURE %s: %0d beats in %0d cycles, %0d stall cycles", what, beats,
             last - first + 1, stalls);
    if (check) expect_equal(stalls, 0, {what, ": input stall cycles"});
  endtask

  task throughput();
    setup_profiles(1);
    full_rate(20, OUS_DET_WIN + 1, 4384, '{0}, "throughput random lengths of two windows or more");
    full_rate(30, OUS_DET_WIN + 1, 3 * OUS_DET_WIN, '{0},
              "throughput short sectors of two or three windows");
  endtask

  // Latency of single sectors after an idle input, and in a run
  task latency();
    int lengths[$] = '{
        0,
        1,
        7,
        8,
        16,
        32,
        33,
        64,
        128,
        129,
        160,
        161,
        200,
        255,
        256,
        257,
        288,
        289,
        384,
        500,
        1000,
        4095,
        4096,
        4384
    };
    setup_profiles(1);
    env.sb.latency_check = 1'b1;
    foreach (lengths[n]) begin
      env.send(sector(lengths[n]));
      env.drain();
      $display("MEASURE latency %0d bauds alone: %0d cycles", lengths[n], env.sb.latency_last);
    end
    env.sb.latency_max = 0;
    env.sb.latency_min = 1 << 30;
    for (int n = 0; n < 40; n++) env.send(sector($urandom_range(4384, 1)));
    env.drain();
    $display("MEASURE latency in a run of 40 sectors: %0d to %0d cycles", env.sb.latency_min,
             env.sb.latency_max);
    expect_true(env.sb.latency_count >= lengths.size() + 40, "latency measured on every sector");
  endtask

  task dd1_odd_sector();
    int lengths[$] = '{4095, 1, 3, 127, 129, 159, 161, 255, 257, 4093, 4095};
    ous_det_sector_item item;
    setup_profiles(1);
    foreach (lengths[n]) env.send(sector(lengths[n]));
    item = sector(4095);
    expect_equal(item.items[item.items.size()-1].beat.keep, 8'h7F, "TKEEP of the 4,095-baud TLAST");
    env.send(item);
    env.sink.set_random(70);
    foreach (lengths[n]) env.send(sector(lengths[n]));
    env.drain();
    expect_equal(env.sb.sectors_out, 2 * lengths.size() + 1, "sectors out");
    expect_cover("odd sector");
  endtask

  task dd2_full_rate();
    setup_profiles(1);
    full_rate(8, 4096, 4096, '{0}, "dd2 full rate, 4,096-baud sectors");
  endtask

  // Back-to-back sectors of one length, one profile and two in turn: no
  // stall from the no-stall bound up, the shorter ones only measured
  task rate_sweep();
    int lengths[$] = '{
        129,
        136,
        144,
        160,
        161,
        176,
        192,
        200,
        224,
        225,
        256,
        257,
        288,
        320,
        384,
        385,
        448,
        512,
        640,
        1024
    };
    setup_profiles(2);
    foreach (lengths[n]) begin
      bit check = lengths[n] >= NoStallBauds;
      full_rate(30, lengths[n], lengths[n], '{0}, $sformatf(
                "sweep %0d bauds on one profile", lengths[n]), check);
      full_rate(30, lengths[n], lengths[n], '{0, 1}, $sformatf(
                "sweep %0d bauds on two profiles in turn", lengths[n]), check);
    end
  endtask

  task dd3_short_switch();
    setup_profiles(2);
    full_rate(40, 136, 136, '{0}, "dd3 136-baud sectors on one profile");
    full_rate(40, 136, 136, '{0, 1}, "dd3 136-baud sectors on two profiles in turn");
  endtask

  // Zone 5 retrained word by word while its sectors stream
  task dd4_commit_midstream();
    bit done;
    int count_before;
    setup_profiles(1);
    env.load_random_profile(5, 100);
    count_before = env.sb.ctl.commits;
    done = 1'b0;
    fork
      begin
        for (int n = 0; n < 40; n++) env.send(sector($urandom_range(600, 20), 5));
        env.drain();
        done = 1'b1;
      end
      begin
        int round;
        round = 0;
        while (!done) begin
          ous_det_profile_item item;
          item = new();
          item.matched_pct = 100;
          void'(item.randomize());
          // Now and then an invalidation between commits, which first
          // beats still waiting in the input unit must see
          round++;
          if (round % 3 == 0) begin
            env.apb.write(OUS_DET_REG_PROF_INVAL, 32'h20);
            env.cycles($urandom_range(60, 1));
          end
          for (int w = 0; w < OUS_DET_PROF_WORDS && !done; w++) begin
            env.apb.write(OUS_DET_PROF_BASE + 12'(4 * (OUS_DET_PROF_STRIDE_WORDS * 5 + w)),
                          item.profile.words[w]);
            env.cycles($urandom_range(12));
          end
          if (!done) env.apb.write(OUS_DET_REG_PROF_COMMIT, 5);
        end
      end
    join
    expect_true(env.sb.ctl.commits - count_before >= 2, "zone 5 committed in mid-stream");
    expect_true(env.sb.ctl.copies >= 3, "zone 5 copied again after commits");
    expect_cover("APB access waited for a copy");
  endtask

  // Reset while an output sector is open; the next sector closes bad.
  // First with the whole sector taken in, then with the input cut too.
  task dd5_reset_cut();
    bit [31:0] v;
    ous_det_sector_item item;
    setup_profiles(1);
    env.send(sector(4096));
    wait_output_beats(400);
    env.reset(4);
    setup_profiles(1);
    env.send(sector(300));
    env.drain();
    expect_equal(env.sb.sectors_out, 1, "sectors out after a cut with the input complete");
    expect_equal(env.sb.bad_sectors, 1, "the first sector after reset is bad");

    item = new();
    item.bauds = 4096;
    item.gap_pct = 60;
    item.gap_max = 6;
    item.build();
    env.send(item);
    wait_output_beats(100);
    env.reset(4);
    expect_true(env.source.busy(), "the input still holds the cut sector's beats");
    setup_profiles(1);
    env.send(sector(300));
    env.drain();
    expect_equal(env.sb.sectors_out, 3, "sectors out: the rest of the cut one and the next");
    expect_equal(env.sb.bad_sectors, 2, "only the rest of the cut sector is bad");
    env.apb.read(OUS_DET_REG_SECTOR_INFO, v);
    expect_true(!v[OUS_DET_SI_FIRST] && !v[OUS_DET_SI_BAD], "second sector after reset is good");
  endtask

  task wait_output_beats(int count);
    longint count_before;
    count_before = env.sb.beats_out;
    while (env.sb.beats_out - count_before < count) @(negedge env.sys_vif.clk);
  endtask

  // With w1 = w2 = 0 the samples of bauds 0 and 1 enter no metric, so two
  // sectors that differ only there give the same beats
  task dd6_first_bauds();
    ous_det_profile_item item;
    ous_det_sector_item  first;
    ous_det_sector_item  second;
    item = new();
    item.matched_pct = 100;
    void'(item.randomize());
    for (int c = 0; c < OUS_DET_CLASSES; c++) begin
      item.profile.w1[c] = 0;
      item.profile.w2[c] = 0;
      item.profile.w0[c] = 1;
    end
    for (int b = 0; b < OUS_DET_BRANCHES; b++)
      item.profile.mean[b] = item.channel.ideal(b[4], b[3], b[2]);
    item.profile.pack();
    env.load_profile(0, item.profile);
    // The first sector after reset closes bad, so it is not one of the pairs
    env.send(sector(20));
    env.drain();
    env.sb.keep_delivered = 1'b1;
    for (int n = 0; n < 6; n++) begin
      first = sector($urandom_range(300, 3));
      second = new();
      second.bauds = first.bauds;
      second.z = first.z;
      second.z[0] = (first.z[0] > 0) ? -100 : 100;
      second.z[1] = (first.z[1] > 0) ? -100 : 100;
      second.make_beats();
      env.send(first);
      env.send(second);
    end
    env.drain();
    for (int n = 0; n < 6; n++)
      expect_true(env.sb.delivered[2*n] == env.sb.delivered[2*n+1], $sformatf(
                  "sector pair %0d: same output whatever bauds 0 and 1 hold", n));
  endtask

  // Empty sectors alone, in runs, first after reset and under backpressure
  task dd7_empty_sector();
    longint count_before;
    setup_profiles(2);
    env.send(sector(0));
    env.send(sector(300));
    for (int n = 0; n < 5; n++) env.send(sector(0, n % 2));
    env.send(sector(7));
    env.send(sector(0));
    env.drain();
    env.sink.set_random(40, 5, 20, 300);
    for (int n = 0; n < 40; n++)
      env.send(sector($urandom_range(3) == 0 ? $urandom_range(400) : 0, n % 2));
    env.drain();
    env.sink.set_random(100);
    env.reset();
    count_before = env.sb.sectors_out;
    setup_profiles(1);
    env.send(sector(0));
    env.send(sector(50));
    env.drain();
    expect_equal(env.sb.sectors_out - count_before, 2, "sectors out since the reset");
    expect_cover("empty sector");
  endtask

  // Every TKEEP with a hole on a TLAST beat
  task dd8_tkeep_hole();
    int holes;
    bit [31:0] v;
    setup_profiles(1);
    holes = 0;
    for (int keep = 0; keep < 256; keep++) begin
      ous_det_sector_item item;
      if (((keep + 1) & keep) == 0) continue;
      item = sector($urandom_range(4) * 8 + 8);
      item.items[item.items.size()-1].beat.keep = 8'(keep);
      item.items[item.items.size()-1].beat.data = {$urandom(), $urandom()};
      env.send(item);
      holes++;
    end
    env.drain();
    expect_equal(holes, 247, "TKEEP patterns with a hole");
    expect_equal(env.sb.frame_pulses, holes, "frame error events");
    env.apb.read(OUS_DET_REG_STATUS, v);
    expect_true(v[OUS_DET_ST_FRAME_ERR], "FRAME_ERR set");
    expect_cover("hole in TKEEP on TLAST");
  endtask

  // A sector of `full_beats` beats of eight bauds and a TLAST beat of
  // `tail_bauds`. TLAST with TKEEP 0xFF is built from the sector with TKEEP 0
  // by dropping its empty beat.
  function ous_det_sector_item framed_sector(int full_beats, int tail_bauds, int dest);
    ous_det_sector_item item;
    ous_det_beat last_beat;
    if (tail_bauds < OUS_DET_LANES) return sector(OUS_DET_LANES * full_beats + tail_bauds, dest);
    item = sector(OUS_DET_LANES * (full_beats + 1), dest);
    void'(item.items.pop_back());
    last_beat = item.items[item.items.size()-1].beat;
    last_beat.last = 1'b1;
    last_beat.user[OUS_DET_BAD_BIT] = item.in_bad;
    return item;
  endfunction

  // Traffic before a sector alone: nothing, a few sectors, a back-to-back
  // run under backpressure, a long sector, or a reset with the sets loaded
  // again. Profiles 0 and 1 stay in the two sets, and 5 is never valid.
  task alone_history(int kind);
    bit [OUS_DET_TDEST_W-1:0] dests[$] = '{0, 1, 5};
    case (kind)
      0, 1, 2: ;
      3, 4: begin
        repeat ($urandom_range(3, 1)) begin
          env.send(random_sector(dests));
          env.source.push_gap($urandom_range(40));
        end
      end
      5, 6: begin
        if ($urandom_range(1)) env.sink.set_random(70, 5, 5, 60);
        repeat ($urandom_range(12, 4)) env.send(random_sector(dests));
      end
      7: begin
        env.sink.set_random(50);
        env.send(sector($urandom_range(4384, 2000), $urandom_range(1)));
      end
      default: begin
        env.reset($urandom_range(4, 1));
        setup_profiles(2);
        env.send(sector($urandom_range(300), 0));
        env.send(sector($urandom_range(300), 1));
      end
    endcase
    while (env.source.busy()) @(negedge env.sys_vif.clk);
    env.sink.set_random(100);
    env.wait_idle();
  endtask

  // Sectors alone after idle gaps and varied histories, every output beat's
  // cycle against the timing model
  task alone();
    localparam int MaxBauds = 4384;
    int table_lengths[$] = '{
        0, 1, 7, 8, 16, 32, 33, 64, 128, 129, 160, 161, 200, 255, 256, 257, 288, 289, 384, 500,
        1000, 4095, 4096, 4384
    };
    int plan_full[$];
    int plan_tail[$];
    string failures[$];
    ous_det_timing timing;
    int checked;
    int beats_checked;
    int late;
    int latency_min;
    int latency_max;
    int gap_parity[2];
    int tails[OUS_DET_LANES+1];

    timing = new();
    timing.self_check(failures);
    foreach (failures[k]) ous_det_report::error(name, {"timing model: ", failures[k]});
    expect_equal(failures.size(), 0, "timing model against the worked cycle counts");

    // The latency cases with their usual TLAST, then every TLAST phase and
    // TKEEP in the first two windows, then random lengths and TKEEP
    foreach (table_lengths[k]) begin
      plan_full.push_back(table_lengths[k] / OUS_DET_LANES);
      plan_tail.push_back(table_lengths[k] % OUS_DET_LANES);
    end
    for (int full = 0; full < 2 * OUS_DET_WIN_BEATS; full++)
      for (int n = 0; n <= OUS_DET_LANES; n++) begin
        plan_full.push_back(full);
        plan_tail.push_back(n);
      end
    for (int k = 0; k < 80; k++) begin
      int full;
      full = $urandom_range(MaxBauds / OUS_DET_LANES);
      plan_full.push_back(full);
      plan_tail.push_back($urandom_range(full == MaxBauds / OUS_DET_LANES ? 0 : OUS_DET_LANES));
    end

    setup_profiles(2);
    env.send(sector($urandom_range(300), 0));
    env.send(sector($urandom_range(300), 1));
    env.wait_idle();
    env.sb.keep_timing = 1'b1;
    checked = 0;
    beats_checked = 0;
    late = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    gap_parity = '{0, 0};
    foreach (tails[n]) tails[n] = 0;

    while (plan_full.size() > 0) begin
      int pick;
      int full;
      int n;
      int dest;
      int gap;
      int errors;
      int latency;
      ous_det_sector_item item;
      ous_det_timing_record record;
      string what;

      pick = $urandom_range(plan_full.size() - 1);
      full = plan_full[pick];
      n = plan_tail[pick];
      plan_full.delete(pick);
      plan_tail.delete(pick);

      alone_history($urandom_range(9));
      env.sb.timings.delete();
      gap = $urandom_range(121);
      env.cycles(gap);
      dest = ($urandom_range(9) == 0) ? 5 : $urandom_range(1);
      item = framed_sector(full, n, dest);
      env.send(item);
      env.wait_idle();

      if (env.sb.timings.size() != 1) begin
        ous_det_report::error(name, $sformatf("%0d sectors came out for one sent alone",
                                              env.sb.timings.size()));
        continue;
      end
      record = env.sb.timings[0];
      what = $sformatf("sector %0d (%0d bauds, TLAST TKEEP 0x%02h, TDEST %0d, %0d idle cycles before)",
                       record.index, record.sector.bauds, 8'((1 << n) - 1), dest,
                       record.idle_cycles);
      expect_true(record.idle_cycles > 0 && !record.copied && record.accepted.size() == full + 1 &&
                  record.valid.size() == full + 1, {what, ": not sent alone"});
      if (record.accepted.size() != full + 1 || record.valid.size() != full + 1) continue;
      gap_parity[record.idle_cycles%2]++;
      tails[n]++;

      // One beat a cycle at the input
      for (int m = 1; m <= full; m++) begin
        checks++;
        if (record.accepted[m] - record.accepted[0] != m) begin
          ous_det_report::error(name, $sformatf("%s: input beat %0d accepted %0d cycles after the first, expected %0d",
                                                what, m, record.accepted[m] - record.accepted[0], m));
          break;
        end
      end

      // Every output beat, relative to the TLAST input beat
      timing.predict(full, n);
      foreach (timing.problems[k]) ous_det_report::error(name, {"timing model: ", timing.problems[k]});
      if (timing.beat_valid.size() != full + 1) continue;
      latency = int'(record.valid[full] - record.accepted[full]);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      checks++;
      if (latency != timing.latency) begin
        late++;
        ous_det_report::error(name, $sformatf(
                              "%s: TLAST out in cycle %0d, %0d cycles after TLAST in, expected %0d",
                              what, record.valid[full], latency, timing.latency));
      end
      errors = 0;
      foreach (record.valid[k]) begin
        longint got;
        longint want;
        got  = record.valid[k] - record.accepted[full];
        want = timing.beat_valid[k] - full;
        beats_checked++;
        checks++;
        if (got != want) begin
          errors++;
          if (errors <= 2)
            ous_det_report::error(name, $sformatf(
                                  "%s: output beat %0d valid in cycle %0d, %0d cycles after TLAST in, expected %0d",
                                  what, k, record.valid[k], got, want));
        end
      end
      if (errors > 2)
        ous_det_report::error(name, $sformatf("%s: %0d output beats off their cycle", what, errors));
      checked++;
    end
    env.sb.keep_timing = 1'b0;

    expect_equal(checked, table_lengths.size() + 2 * OUS_DET_WIN_BEATS * (OUS_DET_LANES + 1) + 80,
                 "sectors alone checked");
    expect_true(gap_parity[0] > 0 && gap_parity[1] > 0, "idle gaps of both parities");
    foreach (tails[n]) expect_true(tails[n] > 0, $sformatf("TLAST with %0d bauds", n));
    expect_true(env.sb.resets > 1, "resets between sectors alone");
    $display("MEASURE %s: %0d sectors alone, %0d output beats checked, latency %0d to %0d cycles, %0d late or early",
             name, checked, beats_checked, latency_min, latency_max, late);
  endtask

  // Replay of a stimulus file from the Python harness. APB writes and
  // ready changes wait until every beat before them has been taken.
  task replay();
    string stim;
    string dump;
    string line;
    int fd;
    int line_number;
    bit ended;
    if (!$value$plusargs("DET_STIM=%s", stim) || !$value$plusargs("DET_DUMP=%s", dump)) begin
      ous_det_report::error(name, "replay needs +DET_STIM and +DET_DUMP");
      return;
    end
    fd = $fopen(stim, "r");
    if (fd == 0) begin
      ous_det_report::error(name, {"cannot open ", stim});
      return;
    end
    env.sb.dump_fd = $fopen(dump, "w");
    if (env.sb.dump_fd == 0) begin
      ous_det_report::error(name, {"cannot write ", dump});
      return;
    end
    line_number = 0;
    ended = 1'b0;
    while (!ended && $fgets(
        line, fd
    )) begin
      string kind;
      int fields;
      bit [63:0] data;
      bit [31:0] a;
      bit [31:0] b;
      bit [31:0] c;
      bit [31:0] d;
      line_number++;
      if (line.len() <= 1) continue;
      kind = line.substr(0, 0);
      case (kind)
        "W": begin
          fields = $sscanf(line, "W %h %h", a, b);
          if (fields != 2) bad_line(line_number, line);
          wait_source_empty();
          env.apb.write(12'(a), b);
        end
        "B": begin
          ous_det_beat beat;
          fields = $sscanf(line, "B %h %h %h %h %h", data, a, b, c, d);
          if (fields != 5) bad_line(line_number, line);
          beat = new();
          beat.data = data;
          beat.user = 9'(a);
          beat.keep = 8'(b);
          beat.last = c[0];
          beat.dest = 4'(d);
          env.source.push_beat(beat);
        end
        "G": begin
          fields = $sscanf(line, "G %d", a);
          if (fields != 1) bad_line(line_number, line);
          if (a > 0) env.source.push_gap(a);
        end
        "Y": begin
          fields = $sscanf(line, "Y %d", a);
          if (fields != 1 || a > 100) bad_line(line_number, line);
          wait_source_empty();
          env.sink.set_random(a);
        end
        "E": ended = 1'b1;
        default: bad_line(line_number, line);
      endcase
      while (env.source.queue.size() > 2000) env.cycles(100);
    end
    $fclose(fd);
    expect_true(ended, "stimulus ends with E");
    env.drain();
    env.sink.set_random(100);
    $fclose(env.sb.dump_fd);
    env.sb.dump_fd = 0;
    $display("MEASURE replay: %0d beats in, %0d beats and %0d sectors out", env.sb.beats_in,
             env.sb.beats_out, env.sb.sectors_out);
    expect_true(env.sb.sectors_out > 0 || env.sb.beats_in == 0, "replay delivered its sectors");
  endtask

  function void bad_line(int line_number, string line);
    ous_det_report::error(name, $sformatf("stimulus line %0d not understood: %s", line_number, line
                          ));
  endfunction

  task wait_source_empty();
    while (env.source.busy()) @(negedge env.sys_vif.clk);
  endtask
endclass
