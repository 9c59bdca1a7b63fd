// Unit testbench of ous_itp against the reference model in itp_ref_pkg
module tb_ous_itp #(
    parameter int READERS = 1
);
  import itp_ref_pkg::*;

  localparam int BeatW = 80;
  localparam int OutLat = 4;
  localparam int LoopLat = 8;
  localparam int ShowMax = 20;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [READERS*BeatW-1:0] lad_data = '0;
  logic [3:0] lad_sf = '0;
  logic lad_hold = 1'b0;
  logic [23:0] cfg_step = '0;
  logic [31:0] cfg_acq_mode = '0;
  logic [READERS*9-1:0] cfg_offset = '0;
  logic tl_loop_valid = 1'b0;
  logic [25:0] tl_loop_adj = '0;
  logic [15:0] tl_loop_dstep = '0;
  logic [3:0] tl_loop_epoch = '0;
  logic [2:0] itp_slot_cnt;
  logic [READERS*70-1:0] itp_slot_data;
  logic [20:0] itp_slot_lane;
  logic [41:0] itp_slot_mu;
  logic [15:0] itp_bidx;
  logic [15:0] itp_sidx;
  logic [3:0] itp_epoch;
  logic itp_track;
  logic [3:0] itp_sf;
  logic itp_hold;
  logic [23:0] itp_step;
  logic itp_step_sat;

  always #1.5 clk = ~clk;

  ous_itp #(
      .READERS(READERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lad_data     (lad_data),
      .lad_sf       (lad_sf),
      .lad_hold     (lad_hold),
      .cfg_step     (cfg_step),
      .cfg_acq_mode (cfg_acq_mode),
      .cfg_offset   (cfg_offset),
      .tl_loop_valid(tl_loop_valid),
      .tl_loop_adj  (tl_loop_adj),
      .tl_loop_dstep(tl_loop_dstep),
      .tl_loop_epoch(tl_loop_epoch),
      .acq_handoff  (1'b0),
      .acq_release  (1'b0),
      .acq_jump     (26'd0),
      .acq_step     (24'd0),
      .itp_slot_cnt (itp_slot_cnt),
      .itp_slot_data(itp_slot_data),
      .itp_slot_lane(itp_slot_lane),
      .itp_slot_mu  (itp_slot_mu),
      .itp_bidx     (itp_bidx),
      .itp_sidx     (itp_sidx),
      .itp_epoch    (itp_epoch),
      .itp_track    (itp_track),
      .itp_sf       (itp_sf),
      .itp_hold     (itp_hold),
      .itp_step     (itp_step),
      .itp_start_phase(),
      .itp_step_sat (itp_step_sat)
  );

  // Stimulus plan, one entry per beat
  int plan_len;
  bit plan_gate[];
  bit plan_zerr[];
  bit plan_hold[];
  longint plan_step[];
  bit [31:0] plan_acq[];
  longint plan_adj[];
  longint plan_dstep[];
  bit plan_bad_epoch[];
  int plan_reset_at;
  int plan_last_start;
  int data_mode;

  // Results
  beat_t beats[];
  rec_t recs[];
  beat_t pre_beat;
  int mismatches;
  int checks;
  int tests_passed;
  int tests_failed;
  bit test_ok;

  // Counts of what the run went through
  int n_active;
  int n_slots;
  int n_track;
  int n_seven_then_none;
  int n_exact_wrap;
  int n_exact_end;
  int n_clamp_high;
  int n_clamp_low;
  int n_carry_in;
  int n_carry_sat;
  int n_carry_drop;
  int n_applied;
  int n_drop_epoch;
  int n_drop_hold;
  int n_drop_idle;
  int n_sat_high;
  int n_sat_low;
  int n_start_hold_load;
  int n_zerr;
  int n_reset;

  function automatic longint signed_range(longint low, longint high);
    return low + longint'($urandom_range(32'(high - low)));
  endfunction

  // Plan building
  function automatic void plan_init(int len);
    plan_len = len;
    plan_gate = new[len];
    plan_zerr = new[len];
    plan_hold = new[len];
    plan_step = new[len];
    plan_acq = new[len];
    plan_adj = new[len];
    plan_dstep = new[len];
    plan_bad_epoch = new[len];
    for (int c = 0; c < len; c++) begin
      plan_gate[c] = 0;
      plan_zerr[c] = 0;
      plan_hold[c] = 0;
      plan_step[c] = 2 * One;
      plan_acq[c] = '0;
      plan_adj[c] = 0;
      plan_dstep[c] = 0;
      plan_bad_epoch[c] = 0;
    end
    plan_reset_at = -1;
    plan_last_start = -1;
    data_mode = 0;
  endfunction

  // A sector of len beats from beat first. The zone fields are set up to two
  // beats ahead, never before the previous start, and kept until the next
  // sector sets its own.
  function automatic void add_sector(int first, int len, longint step, int handoff, bit bypass,
                                     bit zerr = 0);
    int setup = (first - 2 > plan_last_start + 1) ? first - 2 : plan_last_start + 1;
    plan_last_start = first;
    for (int c = first; c < first + len && c < plan_len; c++) plan_gate[c] = 1;
    plan_zerr[first] = zerr;
    for (int c = (setup > 0 ? setup : 0); c < plan_len; c++) begin
      plan_step[c] = step;
      plan_acq[c]  = {15'd0, bypass, 16'(handoff)};
    end
  endfunction

  function automatic void add_hold(int first, int len);
    for (int c = first; c < first + len && c < plan_len; c++) plan_hold[c] = 1;
  endfunction

  // Sector flags from the read gate, as the sequencer sets them
  function automatic void make_flags();
    bit open = 0;
    bit last_gate = 0;
    for (int c = 0; c < plan_len; c++) begin
      bit [3:0] sf = '0;
      if (c == plan_reset_at) begin
        open = 0;
        last_gate = 0;
      end
      if (plan_gate[c] && !last_gate) begin
        sf[SfStart] = 1;
        if (plan_zerr[c]) begin
          sf[SfEnd]  = 1;
          sf[SfZerr] = 1;
        end else begin
          sf[SfActive] = 1;
          open = 1;
        end
      end else if (plan_gate[c] && open) begin
        sf[SfActive] = 1;
      end else if (!plan_gate[c] && open) begin
        sf[SfEnd] = 1;
        open = 0;
      end
      last_gate = plan_gate[c];
      beats[c].sf = sf;
      beats[c].hold = plan_hold[c];
      beats[c].cfg_step = plan_step[c];
      beats[c].cfg_acq = plan_acq[c];
    end
  endfunction

  function automatic int sample_value();
    case (data_mode)
      1:
      return ($urandom_range(
          3
      ) == 0) ? (($urandom_range(
          1
      ) == 0) ? -512 : 511) : int'(signed_range(
          -512, 511
      ));
      default: return int'(signed_range(-512, 511));
    endcase
  endfunction

  function automatic beat_t random_beat();
    beat_t b;
    b = '{default: 0};
    for (int reader = 0; reader < MaxReaders; reader++) begin
      for (int i = 0; i < Lanes; i++) b.x[reader][i] = sample_value();
    end
    return b;
  endfunction

  function automatic rec_t empty_rec();
    rec_t r;
    r = '{default: 0};
    return r;
  endfunction

  // Drive the beat of cycle c
  task automatic drive_beat(beat_t b);
    for (int reader = 0; reader < READERS; reader++) begin
      for (int i = 0; i < Lanes; i++) lad_data[reader*BeatW+i*10+:10] = 10'(b.x[reader][i]);
    end
    lad_sf = b.sf;
    lad_hold = b.hold;
    cfg_step = 24'(b.cfg_step);
    cfg_acq_mode = b.cfg_acq;
  endtask

  // Compare the slot bus with the model
  task automatic check_slots(int t, rec_t e);
    bit bad = 0;
    checks++;
    if (int'(itp_slot_cnt) != e.cnt) bad = 1;
    for (int j = 0; j < Slots; j++) begin
      int lane = (j < e.cnt) ? e.lane[j] : 0;
      int mu = (j < e.cnt) ? e.mu[j] : 0;
      if (int'(itp_slot_lane[j*3+:3]) != lane) bad = 1;
      if (int'(itp_slot_mu[j*6+:6]) != mu) bad = 1;
      for (int reader = 0; reader < READERS; reader++) begin
        int z = (j < e.cnt) ? e.z[reader][j] : 0;
        if (int'($signed(itp_slot_data[reader*70+j*10+:10])) != z) bad = 1;
      end
    end
    if (e.indexed && (int'(itp_bidx) != e.bidx || int'(itp_sidx) != e.sidx)) bad = 1;
    if (int'(itp_epoch) != e.epoch || itp_track != e.track) bad = 1;
    if (itp_sf != e.sf || itp_hold != e.hold) bad = 1;
    if (bad) begin
      mismatches++;
      if (mismatches <= ShowMax) begin
        $error(
            "beat %0d: slots cnt %0d/%0d bidx %0d/%0d sidx %0d/%0d epoch %0d/%0d track %0d/%0d sf %h/%h hold %0d/%0d",
            t, itp_slot_cnt, e.cnt, itp_bidx, e.bidx, itp_sidx, e.sidx, itp_epoch, e.epoch,
            itp_track, e.track, itp_sf, e.sf, itp_hold, e.hold);
        for (int j = 0; j < Slots; j++) begin
          $display("    slot %0d: lane %0d/%0d mu %0d/%0d", j, itp_slot_lane[j*3+:3],
                   (j < e.cnt) ? e.lane[j] : 0, itp_slot_mu[j*6+:6], (j < e.cnt) ? e.mu[j] : 0);
          for (int reader = 0; reader < READERS; reader++)
          $display(
              "      reader %0d z %0d/%0d",
              reader,
              $signed(
                  itp_slot_data[reader*70+j*10+:10]
              ),
              (j < e.cnt) ? e.z[reader][j] : 0
          );
        end
      end
    end
  endtask

  // Compare the NCO registers with the model after beat t
  task automatic check_nco(int t, rec_t e);
    longint phase = longint'(u_dut.u_nco.itp_phase);
    longint carry = longint'($signed(u_dut.u_nco.itp_carry));
    checks++;
    if (phase != e.phase || carry != e.carry || longint'(itp_step) != e.step ||
        itp_step_sat != e.step_sat || int'(u_dut.u_nco.itp_epoch) != e.epoch) begin
      mismatches++;
      if (mismatches <= ShowMax)
        $error(
            "beat %0d: P %h/%h C %0d/%0d S %h/%h sat %0d/%0d epoch %0d/%0d",
            t,
            phase,
            e.phase,
            carry,
            e.carry,
            itp_step,
            e.step,
            itp_step_sat,
            e.step_sat,
            u_dut.u_nco.itp_epoch,
            e.epoch
        );
    end
  endtask

  task automatic count_events(int t);
    rec_t r = recs[t];
    if (r.sf[SfActive]) begin
      n_active++;
      n_slots += r.cnt;
      if (r.track) n_track++;
      if (r.exact_wrap) n_exact_wrap++;
      if (r.exact_end) n_exact_end++;
    end
    if (r.sf[SfZerr]) n_zerr++;
    if (t > 0 && recs[t-1].cnt == 7 && r.cnt == 0 && r.sf[SfEnd]) n_seven_then_none++;
    if (r.clamp_high && r.carry != 0) n_clamp_high++;
    if (r.clamp_low && r.carry != 0) n_clamp_low++;
    if (r.carry_in) n_carry_in++;
    if (r.carry_sat) n_carry_sat++;
    if (r.carry_drop) n_carry_drop++;
    if (r.applied) n_applied++;
    if (r.drop_epoch) n_drop_epoch++;
    if (r.drop_hold) n_drop_hold++;
    if (r.drop_idle) n_drop_idle++;
    if (r.sat_high) n_sat_high++;
    if (r.sat_low) n_sat_low++;
    if (r.start_hold_load) n_start_hold_load++;
  endtask

  // Run the plan from reset, checking every beat
  task automatic run_plan();
    loop_t  lr_prev;
    loop_t  lr_now;
    itp_ref model = new();

    beats = new[plan_len];
    recs  = new[plan_len];
    for (int c = 0; c < plan_len; c++) beats[c] = random_beat();
    make_flags();
    pre_beat = random_beat();
    lr_prev  = '{default: 0};

    // Reset
    @(negedge clk);
    rst_n = 1'b0;
    drive_beat(pre_beat);
    tl_loop_valid = 1'b0;
    repeat (3) @(negedge clk);

    for (int c = 0; c < plan_len; c++) begin
      int t;
      beat_t prior;

      // Reset in mid-traffic: the model starts over and the beat of this
      // cycle is the first one after the release
      if (c == plan_reset_at) begin
        @(posedge clk);
        #0.5 rst_n = 1'b0;
        model.reset();
        lr_prev = '{default: 0};
        n_reset++;
        repeat (2) @(negedge clk);
        if (itp_slot_cnt != '0 || itp_sf != '0 || longint'(itp_step) != StepReset || u_dut.u_nco.itp_phase != '0) begin
          mismatches++;
          $error("outputs not cleared by reset");
        end
        checks++;
        pre_beat = beats[c-1];
      end else begin
        @(negedge clk);
      end
      if (c == 0 || c == plan_reset_at) rst_n = 1'b1;

      // Outputs of beat c-4 and NCO state after beat c-1
      t = c - OutLat;
      if (plan_reset_at >= 0 && c >= plan_reset_at && t < plan_reset_at) t = -1;
      if (t >= 0) begin
        prior = (t == 0 || t == plan_reset_at) ? pre_beat : beats[t-1];
        model.interpolate(recs[t], prior, beats[t], beats[t+1]);
        check_slots(t, recs[t]);
        count_events(t);
      end else begin
        check_slots(c - OutLat, empty_rec());
      end
      if (c >= 1 && c != plan_reset_at) check_nco(c - 1, recs[c-1]);

      // Beat c and the loop result of beat c-8
      drive_beat(beats[c]);
      t = c - LoopLat;
      lr_now = '{default: 0};
      if (t >= 0 && !(plan_reset_at >= 0 && c >= plan_reset_at && t < plan_reset_at)) begin
        lr_now.valid = recs[t].track && !recs[t].hold;
        lr_now.adj   = plan_adj[t];
        lr_now.dstep = plan_dstep[t];
        lr_now.epoch = recs[t].epoch;
        if (plan_bad_epoch[t]) lr_now.epoch = (lr_now.epoch + 1 + $urandom_range(14)) % 16;
      end
      tl_loop_valid = lr_now.valid;
      tl_loop_adj   = 26'(lr_now.adj);
      tl_loop_dstep = 16'(lr_now.dstep);
      tl_loop_epoch = 4'(lr_now.epoch);

      // The zone step must be steady from the cycle prior a start beat
      if (beats[c].sf[SfStart] && c > 0 && beats[c].cfg_step != beats[c-1].cfg_step)
        $fatal(1, "plan changes the zone step on start beat %0d", c);

      recs[c] = model.nco(beats[c], lr_prev);
      lr_prev = lr_now;
    end
  endtask

  task automatic clear_counts();
    mismatches = 0;
    checks = 0;
    n_active = 0;
    n_slots = 0;
    n_track = 0;
    n_seven_then_none = 0;
    n_exact_wrap = 0;
    n_exact_end = 0;
    n_clamp_high = 0;
    n_clamp_low = 0;
    n_carry_in = 0;
    n_carry_sat = 0;
    n_carry_drop = 0;
    n_applied = 0;
    n_drop_epoch = 0;
    n_drop_hold = 0;
    n_drop_idle = 0;
    n_sat_high = 0;
    n_sat_low = 0;
    n_start_hold_load = 0;
    n_zerr = 0;
    n_reset = 0;
    test_ok = 1;
  endtask

  // A test fails when a case it is meant to reach never happened
  task automatic require(bit condition, string what);
    if (!condition) begin
      test_ok = 0;
      $error("case not reached: %s", what);
    end
  endtask

  // Tests

  // Instants on lane boundaries with zero fraction, and an instant exactly
  // at the end of the beat, which belongs to the next beat
  task automatic test_boundary();
    plan_init(200);
    add_sector(10, 40, 2 * One, 0, 0);
    add_sector(60, 40, 3 * One / 2, 0, 0);
    add_sector(110, 40, 4 * One / 3, 0, 0);
    add_sector(160, 25, 2 * One, 0, 0);
    run_plan();
    require(n_exact_wrap >= 20, "instants with zero fraction");
    require(n_exact_end >= 20, "instant exactly at the beat end");
    require(n_active >= 100, "active beats");
  endtask

  // Large positive and negative adjustments, clamped and carried
  task automatic test_adj_clamp();
    plan_init(700);
    add_sector(10, 300, 5 * One / 2, 0, 1);
    add_sector(330, 350, 3 * One / 2, 20, 1);
    for (int c = 0; c < plan_len; c++) begin
      case ($urandom_range(
          9
      ))
        0: plan_adj[c] = (longint'(1) <<< 25) - 1;
        1: plan_adj[c] = -(longint'(1) <<< 25);
        2: plan_adj[c] = signed_range(-(longint'(1) <<< 24), longint'(1) <<< 24);
        default: plan_adj[c] = 0;
      endcase
    end
    // A run of full positive and then negative adjustments saturates the carry
    for (int c = 100; c < 108; c++) plan_adj[c] = (longint'(1) <<< 25) - 1;
    for (int c = 140; c < 148; c++) plan_adj[c] = -(longint'(1) <<< 25);
    run_plan();
    require(n_clamp_high >= 5, "adjustment clamped high with carry");
    require(n_clamp_low >= 5, "adjustment clamped low with carry");
    require(n_carry_in >= 10, "carry applied on later beats");
    require(n_carry_sat >= 2, "carry saturated");
    require(n_carry_drop >= 1, "carry dropped at the end of a sector");
    require(n_applied >= 200, "loop results applied");
  endtask

  // Step driven into both limits, and zone steps at and past the limits
  task automatic test_step_sat();
    plan_init(1300);
    add_sector(10, 700, 3 * One, 0, 1);
    add_sector(720, 20, StepMin, 0, 1);
    add_sector(750, 20, StepMax, 0, 1);
    add_sector(780, 20, 24'h000100, 0, 1);
    add_sector(810, 20, 24'hFFFFFF, 0, 1);
    add_sector(840, 440, 2 * One, 0, 1);
    for (int c = 0; c < plan_len; c++) plan_dstep[c] = 0;
    for (int c = 10; c < 250; c++) plan_dstep[c] = 32767;
    for (int c = 250; c < 700; c++) plan_dstep[c] = -32768;
    for (int c = 840; c < 1000; c++) plan_dstep[c] = 32767;
    for (int c = 1000; c < 1270; c++) plan_dstep[c] = -signed_range(20000, 32768);
    run_plan();
    require(n_sat_high >= 10, "step clamped at the maximum");
    require(n_sat_low >= 10, "step clamped at the minimum");
    require(n_applied >= 500, "step increments applied");
  endtask

  // Seven bauds on a one-beat sector at the smallest step, then none
  task automatic test_seven();
    plan_init(300);
    for (int s = 0; s < 10; s++) add_sector(10 + 20 * s, 1 + (s % 3), StepMin, 0, 0);
    add_sector(220, 40, StepMin, 0, 1);
    for (int c = 0; c < plan_len; c++) plan_adj[c] = signed_range(-(One / 8), One / 8);
    run_plan();
    require(n_seven_then_none >= 3, "seven slots followed by an end beat with none");
  endtask

  // Hold in tracking: the step is frozen and loop results are ignored
  task automatic test_hold_track();
    plan_init(900);
    add_sector(10, 400, 22 * One / 10, 30, 1);
    add_sector(430, 450, 27 * One / 10, 0, 1);
    add_hold(0, 6);
    add_hold(100, 12);
    add_hold(180, 5);
    add_hold(250, 30);
    add_hold(500, 9);
    add_hold(600, 1);
    add_hold(700, 20);
    for (int c = 0; c < plan_len; c++) begin
      plan_adj[c]   = signed_range(-(One / 4), One / 4);
      plan_dstep[c] = signed_range(-2000, 2000);
    end
    run_plan();
    require(n_drop_hold >= 20, "loop results dropped under hold");
    require(n_applied >= 300, "loop results applied");
    require(n_track >= 500, "tracking beats");
  endtask

  // Loop results of an older epoch are discarded
  task automatic test_epoch();
    plan_init(800);
    for (int s = 0; s < 20; s++)
      add_sector(10 + 38 * s, 30 + (s % 5), (20 + s % 7) * One / 10, 0, 1);
    for (int c = 0; c < plan_len; c++) begin
      plan_adj[c] = signed_range(-(One / 2), One / 2);
      plan_dstep[c] = signed_range(-4000, 4000);
      plan_bad_epoch[c] = ($urandom_range(4) == 0);
    end
    run_plan();
    require(n_drop_epoch >= 100, "loop results of another epoch dropped");
    require(n_drop_idle >= 50, "loop results reaching beats after their sector dropped");
    require(n_applied >= 200, "loop results applied");
  endtask

  // A start beat under hold loads the zone step
  task automatic test_start_hold();
    plan_init(400);
    add_sector(10, 80, 2 * One, 0, 1);
    add_sector(100, 80, 31 * One / 10, 0, 1);
    add_sector(200, 80, 17 * One / 10, 0, 1);
    add_sector(300, 60, 25 * One / 10, 0, 1);
    add_hold(95, 10);
    add_hold(200, 1);
    add_hold(290, 40);
    for (int c = 0; c < plan_len; c++) plan_dstep[c] = signed_range(-3000, 3000);
    run_plan();
    require(n_start_hold_load >= 3, "start beat under hold loading the zone step");
  endtask

  // Reset in the middle of a sector. The gate stays high, so the first beat
  // after the release is a start beat.
  task automatic test_reset();
    plan_init(400);
    add_sector(10, 250, 23 * One / 10, 0, 1);
    add_sector(280, 100, 19 * One / 10, 0, 1);
    for (int c = 0; c < plan_len; c++) begin
      plan_adj[c]   = signed_range(-(One / 4), One / 4);
      plan_dstep[c] = signed_range(-2000, 2000);
    end
    plan_reset_at = 150;
    run_plan();
    require(n_reset == 1, "reset in mid-sector");
    require(recs[plan_reset_at].sf[SfStart] && recs[plan_reset_at].sf[SfActive],
            "start beat right after the reset");
    require(n_active >= 300, "active beats");
  endtask

  // Zone-error pulses between sectors: no start, epoch and indexes run on
  task automatic test_zone_err();
    plan_init(500);
    for (int s = 0; s < 8; s++) begin
      add_sector(10 + 60 * s, 40, (14 + 3 * s) * One / 10, 0, 1);
      add_sector(10 + 60 * s + 42 + (s % 3), 1 + (s % 4), StepMin, 0, 0, 1);
    end
    for (int c = 0; c < plan_len; c++) begin
      plan_adj[c]   = signed_range(-(One / 2), One / 2);
      plan_dstep[c] = signed_range(-3000, 3000);
    end
    run_plan();
    require(n_zerr >= 8, "zone-error beats");
    require(n_drop_idle >= 20, "loop results reaching beats after their sector dropped");
    require(n_applied >= 200, "loop results applied");
  endtask

  // Random sectors, steps, holds, zone errors and loop results
  task automatic test_random(int len);
    int c = 5;
    plan_init(len);
    data_mode = 1;
    while (c < len - 80) begin
      int sector_len = ($urandom_range(
          5
      ) == 0) ? int'($urandom_range(
          1, 3
      )) : int'($urandom_range(
          4, 300
      ));
      longint step;
      case ($urandom_range(
          9
      ))
        0: step = StepMin;
        1: step = StepMax;
        2: step = longint'($urandom_range(24'hFFFFFF));
        default: step = signed_range(StepMin, StepMax);
      endcase
      add_sector(c, sector_len, step, int'($urandom_range(60)), $urandom_range(4) != 0,
                 $urandom_range(9) == 0);
      if ($urandom_range(2) == 0)
        add_hold(c + int'($urandom_range(sector_len)), int'($urandom_range(1, 20)));
      c += sector_len + int'($urandom_range(1, 30));
    end
    for (int b = 0; b < len; b++) begin
      case ($urandom_range(
          9
      ))
        0: plan_adj[b] = signed_range(-(longint'(1) <<< 25), (longint'(1) <<< 25) - 1);
        1, 2: plan_adj[b] = signed_range(-One, One);
        default: plan_adj[b] = signed_range(-(One / 16), One / 16);
      endcase
      plan_dstep[b] = ($urandom_range(9) == 0) ? signed_range(-32768, 32767) :
          signed_range(-500, 500);
      plan_bad_epoch[b] = ($urandom_range(19) == 0);
    end
    run_plan();
    require(n_active >= len / 3, "active beats");
    require(n_applied >= len / 10, "loop results applied");
    require(n_zerr >= 1, "zone-error sectors");
  endtask

  task automatic run_test(string name);
    clear_counts();
    case (name)
      "boundary": test_boundary();
      "adj_clamp": test_adj_clamp();
      "step_sat": test_step_sat();
      "seven": test_seven();
      "hold_track": test_hold_track();
      "epoch": test_epoch();
      "start_hold": test_start_hold();
      "reset": test_reset();
      "zone_err": test_zone_err();
      "random": test_random(60000);
      default: begin
        test_ok = 0;
        $error("unknown test %s", name);
      end
    endcase
    if (checks == 0) begin
      test_ok = 0;
      $error("%s compared nothing", name);
    end
    if (mismatches != 0) test_ok = 0;
    $display(
        "%s: %0d checks, %0d mismatches, %0d active beats, %0d slots, %0d tracking, %0d applied",
        name, checks, mismatches, n_active, n_slots, n_track, n_applied);
    if (test_ok) tests_passed++;
    else tests_failed++;
  endtask

  initial begin
    string name;
    static
    string
    all_tests[$] = '{
        "boundary",
        "adj_clamp",
        "step_sat",
        "seven",
        "hold_track",
        "epoch",
        "start_hold",
        "reset",
        "zone_err",
        "random"
    };
    tests_passed = 0;
    tests_failed = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    if (name == "all") begin
      foreach (all_tests[i]) run_test(all_tests[i]);
    end else begin
      run_test(name);
    end
    $display("itp: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "itp unit tests failed");
    $finish;
  end

endmodule
