// Self-test of the detector model on hand-worked cases and against its second form

module tb_det_model_selftest;
  import ous_det_model_pkg::*;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Plain profile: f = z on every class, means and bias 0
  function automatic ous_det_profile plain_profile();
    ous_det_profile p;
    p = new();
    for (int c = 0; c < OUS_DET_CLASSES; c++) begin
      p.w0[c] = 1;
      p.w1[c] = 0;
      p.w2[c] = 0;
      p.lambda[c] = 0;
    end
    foreach (p.mean[b]) p.mean[b] = 0;
    p.shift_e   = 0;
    p.shift_llr = 0;
    p.pack();
    p.unpack();
    return p;
  endfunction

  function automatic ous_det_sector sector_of(int z[$], ous_det_profile p, int keep_last = -1);
    ous_det_sector sector;
    int beats;
    sector = new();
    sector.profile = p;
    beats = z.size() / OUS_DET_LANES + 1;
    for (int m = 0; m < beats; m++) begin
      ous_det_beat b;
      b = new();
      for (int i = 0; i < OUS_DET_LANES; i++) begin
        int k;
        k = OUS_DET_LANES * m + i;
        if (k < z.size()) begin
          b.data[8*i+:8] = 8'(z[k]);
          b.keep[i] = 1'b1;
        end
      end
      b.last = (m == beats - 1);
      if (b.last && keep_last >= 0) b.keep = 8'(keep_last);
      sector.beats_in.push_back(b);
    end
    return sector;
  endfunction

  function automatic string list_image(int values[$]);
    string s;
    s = "";
    foreach (values[k]) s = {s, $sformatf(" %0d", values[k])};
    return s;
  endfunction

  // Three bauds, one branch matching at baud 2: bits 1 0 1
  task automatic hand_three();
    ous_det_profile p;
    ous_det_sector sector;
    int want[$];
    p = plain_profile();
    p.mean[21] = 5;
    p.pack();
    p.unpack();
    sector = sector_of('{0, 0, 5}, p);
    ous_det_model::detect(sector);
    want = '{25, -25, 25};
    check(sector.llr == want, {"three bauds: LLRs", list_image(sector.llr)});
    check(sector.hard[0] && !sector.hard[1] && sector.hard[2], "three bauds: decisions");
    check(
        sector.beats_out.size() == 1 && sector.beats_out[0].keep == 8'h07 &&
          sector.beats_out[0].data == 64'h19E719 && sector.beats_out[0].user == 9'h005,
        {"three bauds: beat ", sector.beats_out[0].image()});
    check(sector.info == 32'h0000_0003 && sector.sat_count == 0, $sformatf(
          "three bauds: info %08h", sector.info));

    // Shifted magnitude truncates toward zero on both signs
    p.shift_llr = 1;
    p.pack();
    sector = sector_of('{0, 0, 5}, p);
    ous_det_model::detect(sector);
    want = '{12, -12, 12};
    check(sector.llr == want, {"three bauds, shift 1: LLRs", list_image(sector.llr)});

    // Saturation on all three, metric 255 against 0
    p = plain_profile();
    p.mean[21] = 100;
    p.pack();
    sector = sector_of('{0, 0, 100}, p);
    sector.profile_index = 4'hA;
    ous_det_model::detect(sector);
    want = '{127, -127, 127};
    check(sector.llr == want, {"saturated: LLRs", list_image(sector.llr)});
    check(sector.saturated == 3 && sector.sat_count == 3, "saturated: count 3");
    check(sector.info == 32'h00A0_0003, $sformatf("saturated: info %08h", sector.info));
  endtask

  // Rounding and saturation of the error and the metric at baud 2
  task automatic hand_metrics();
    ous_det_profile p;
    int bm[];
    int z[$];
    p = plain_profile();
    p.shift_e = 1;
    p.lambda[0] = 7;
    p.mean[0] = -3;
    p.mean[1] = 3;
    p.mean[4] = -100;
    p.w0[2] = 3;
    p.w1[2] = -2;
    p.w2[2] = 1;
    p.mean[8] = 1;
    p.pack();
    p.unpack();
    z = '{-4, 5, 0};
    ous_det_model::branch_metrics(z, 3, p, 1'b0, bm);
    check(bm.size() == 4 * OUS_DET_BRANCHES, "metrics: pad baud present");
    // diff 3 rounds to 2, plus lambda 7
    check(bm[64+0] == 11, $sformatf("metrics: b0 %0d", bm[64+0]));
    // diff -3 rounds to -1, class 0 bias 7 again
    check(bm[64+1] == 8, $sformatf("metrics: b1 %0d", bm[64+1]));
    // diff 100 rounds to 50, clamps to 31, 961 clamps to 255
    check(bm[64+4] == 255, $sformatf("metrics: b4 %0d", bm[64+4]));
    // f = 3*0 - 2*5 + 1*(-4) = -14, diff -15, rounds to -7
    check(bm[64+8] == 49, $sformatf("metrics: b8 %0d", bm[64+8]));
    check(bm[0+4] == 0 && bm[32+4] == 0 && bm[96+4] == 0, "metrics: bauds 0, 1 and pad zero");
    p.shift_e = 0;
    ous_det_model::branch_metrics(z, 3, p, 1'b1, bm);
    check(bm[64+4] == 0, "metrics: invalid profile zero");
  endtask

  // Framing of malformed and short sectors
  task automatic framing();
    ous_det_profile p;
    ous_det_sector sector;
    ous_det_beat b;
    p = plain_profile();

    // Empty sector: one TLAST beat with TKEEP 0
    sector = new();
    sector.profile = p;
    b = new();
    b.last = 1'b1;
    sector.beats_in.push_back(b);
    sector.first = 1'b1;
    ous_det_model::detect(sector);
    check(
        sector.bauds == 0 && sector.beats_out.size() == 1 && sector.beats_out[0].keep == 0 &&
          sector.beats_out[0].last && sector.beats_out[0].user == 9'h100 && !sector.frame,
        "empty first sector: one bad beat");
    check(sector.info == 32'h0009_0000, $sformatf("empty first sector: info %08h", sector.info));

    // Hole on TLAST: lanes 0 and 1 taken, frame error, bad
    sector = sector_of('{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11}, p, 8'h0B);
    ous_det_model::detect(sector);
    check(sector.bauds == 10 && sector.frame && sector.bad, "hole: 10 bauds, frame error");
    check(sector.beats_out[1].keep == 8'h03 && sector.beats_out[1].user[8],
          "hole: TKEEP 0x03, bad");
    check(sector.beats_out[0].user[8] == 0, "hole: no bad flag before TLAST");

    // TKEEP not 0xFF before TLAST: 8 bauds taken anyway
    sector = sector_of('{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11}, p);
    sector.beats_in[0].keep = 8'h0F;
    ous_det_model::detect(sector);
    check(
        sector.bauds == 11 && sector.frame && sector.beats_out[0].keep == 8'hFF &&
          sector.beats_out[1].keep == 8'h07,
        "short keep before TLAST: 11 bauds");

    // Well formed, input bad flag
    sector = sector_of('{1, 2, 3, 4, 5, 6, 7, 8}, p);
    sector.beats_in[1].user = 9'h1FF;
    ous_det_model::detect(sector);
    check(
        sector.bauds == 8 && !sector.frame && sector.in_bad && sector.bad &&
          sector.beats_out.size() == 2 && sector.beats_out[1].keep == 0,
        "input bad, closing beat with TKEEP 0");
    check(sector.beats_out[1].user == 9'h100 && sector.info == 32'h0101_0008, $sformatf(
          "input bad: info %08h", sector.info));

    // Invalid profile: every LLR 0
    sector = sector_of('{10, -20, 30, -40, 50}, p);
    sector.zero = 1'b1;
    ous_det_model::detect(sector);
    check(
        sector.beats_out[0].data == 0 && sector.beats_out[0].user == 9'h100 &&
          sector.info == 32'h0003_0005,
        "invalid profile: zero LLRs, bad");
  endtask

  // Noise-free partial response on a matching profile: every decision right,
  // across window edges and with the pad
  task automatic noise_free();
    int lengths[$] = '{1, 2, 3, 16, 127, 128, 129, 159, 160, 161, 300, 301, 1000, 4095, 4096};
    ous_det_profile p;
    p = plain_profile();
    for (int b = 0; b < OUS_DET_BRANCHES; b++)
      p.mean[b] = 8 * (2 * ((b >> 4) & 1) - 1) + 6 * (2 * ((b >> 3) & 1) - 1) + 4 * (2 * ((b >> 2) & 1) - 1);
    p.pack();
    p.unpack();
    foreach (lengths[n]) begin
      int z[$];
      bit bits[$];
      int errors;
      ous_det_sector sector;
      for (int k = 0; k < lengths[n] + 2; k++) bits.push_back($urandom_range(1));
      for (int k = 2; k < lengths[n] + 2; k++)
      z.push_back(8 * (2 * bits[k] - 1) + 6 * (2 * bits[k-1] - 1) + 4 * (2 * bits[k-2] - 1));
      sector = sector_of(z, p);
      ous_det_model::detect(sector);
      errors = 0;
      for (int k = 0; k < lengths[n]; k++) if (sector.hard[k] != bits[k+2]) errors++;
      // The first two bauds have no metric; with three or more bauds the
      // samples that follow decide them
      check(errors == 0 || lengths[n] < 3, $sformatf(
            "noise-free %0d bauds: %0d errors", lengths[n], errors));
      check(sector.beats_out.size() == lengths[n] / 8 + 1, $sformatf(
            "noise-free %0d bauds: beats", lengths[n]));
    end
  endtask

  // Random profiles and samples: both forms agree
  task automatic both_forms(int sectors);
    int lengths[$] = '{
        1,
        2,
        3,
        5,
        32,
        127,
        128,
        129,
        130,
        158,
        159,
        161,
        255,
        256,
        257,
        289,
        300,
        301
    };
    for (int n = 0; n < sectors; n++) begin
      ous_det_profile p;
      int z[$];
      int bm[];
      int raw[$];
      int raw_mod[$];
      int bauds;
      int diffs;
      p = new();
      foreach (p.words[w]) p.words[w] = $urandom();
      if (n % 3 == 0) p.words[OUS_DET_PROF_WORD_SHIFT] = 32'h0;
      p.unpack();
      bauds = (n < lengths.size()) ? lengths[n] : $urandom_range(1, 700);
      for (int k = 0; k < bauds; k++) z.push_back($urandom_range(255) - 128);
      ous_det_model::branch_metrics(z, bauds, p, 1'b0, bm);
      ous_det_model::detect_raw(bm, bauds, raw);
      ous_det_model::detect_modulo(bm, bauds, raw_mod);
      diffs = 0;
      foreach (raw[k]) if (raw_mod.size() <= k || raw_mod[k] != raw[k]) diffs++;
      check(raw.size() == bauds && raw_mod.size() == bauds && diffs == 0, $sformatf(
            "both forms, %0d bauds, shift_e %0d: %0d differ", bauds, p.shift_e, diffs));
    end
  endtask

  initial begin
    hand_three();
    hand_metrics();
    framing();
    noise_free();
    both_forms(60);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
