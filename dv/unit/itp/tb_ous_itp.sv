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
  logic [7:0] lad_sf = '0;
  logic lad_hold = 1'b0;
  logic [23:0] cfg_step = '0;
  logic [31:0] cfg_acq_mode = '0;
  logic [16:0] cfg_freq_lim = '0;
  logic [READERS*9-1:0] cfg_offset = '0;
  logic tl_loop_valid = 1'b0;
  logic [25:0] tl_loop_adj = '0;
  logic [15:0] tl_loop_dstep = '0;
  logic [3:0] tl_loop_epoch = '0;
  logic acq_handoff = 1'b0;
  logic acq_release = 1'b0;
  logic [25:0] acq_jump = '0;
  logic [23:0] acq_step = '0;
  logic [2:0] itp_slot_cnt;
  logic [READERS*70-1:0] itp_slot_data;
  logic [20:0] itp_slot_lane;
  logic [41:0] itp_slot_mu;
  logic [15:0] itp_bidx;
  logic [15:0] itp_sidx;
  logic [3:0] itp_epoch;
  logic itp_track;
  logic [7:0] itp_sf;
  logic itp_hold;
  logic [23:0] itp_step;
  logic itp_step_sat;
  logic itp_freq_lim;

  always #1.5 clk = ~clk;

  ous_itp #(
      .READERS(READERS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lad_data       (lad_data),
      .lad_sf         (lad_sf),
      .lad_hold       (lad_hold),
      .cfg_step       (cfg_step),
      .cfg_freq_lim   (cfg_freq_lim),
      .cfg_acq_mode   (cfg_acq_mode),
      .cfg_offset     (cfg_offset),
      .tl_loop_valid  (tl_loop_valid),
      .tl_loop_adj    (tl_loop_adj),
      .tl_loop_dstep  (tl_loop_dstep),
      .tl_loop_epoch  (tl_loop_epoch),
      .acq_handoff    (acq_handoff),
      .acq_release    (acq_release),
      .acq_jump       (acq_jump),
      .acq_step       (acq_step),
      .itp_slot_cnt   (itp_slot_cnt),
      .itp_slot_data  (itp_slot_data),
      .itp_slot_lane  (itp_slot_lane),
      .itp_slot_mu    (itp_slot_mu),
      .itp_bidx       (itp_bidx),
      .itp_sidx       (itp_sidx),
      .itp_epoch      (itp_epoch),
      .itp_track      (itp_track),
      .itp_sf         (itp_sf),
      .itp_hold       (itp_hold),
      .itp_step       (itp_step),
      .itp_start_phase(),
      .itp_step_sat   (itp_step_sat),
      .itp_freq_lim   (itp_freq_lim)
  );

  // Stimulus plan, one entry per beat
  int plan_len;
  bit plan_gate[];
  bit plan_zerr[];
  bit plan_hold[];
  longint plan_step[];
  bit [31:0] plan_acq[];
  bit [31:0] plan_limit[];
  acq_t plan_outcome[];
  int plan_row[];
  longint plan_estimate[];
  int plan_tag[];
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

  // Counts of what the run went through, some of them per tag of the plan
  localparam int Tags = 16;
  int n_active;
  int n_slots;
  int n_track;
  int n_seven_then_none;
  int n_exact_wrap;
  int n_exact_end;
  int n_extra[Tags];
  int n_kept_neg[Tags];
  int n_adj_pos[Tags];
  int n_seven_extra;
  int n_adj_sat_pos;
  int n_adj_sat_neg;
  int n_edge_pos;
  int n_edge_neg;
  int run_pos;
  int run_neg;
  int run_pos_max;
  int run_neg_max;
  int n_handoff;
  int n_wrap_up;
  int n_wrap_down;
  int n_wrap_none;
  int n_wrap_extra;
  int n_jump_max;
  int n_jump_min;
  int n_fail_release;
  int n_lim_low[Tags];
  int n_lim_high[Tags];
  int n_lim_sat_low;
  int n_lim_sat_high;
  int n_hold_at_limit;
  int n_lim_off_ref;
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
    plan_limit = new[len];
    plan_outcome = new[len];
    plan_row = new[len];
    plan_estimate = new[len];
    plan_tag = new[len];
    plan_adj = new[len];
    plan_dstep = new[len];
    plan_bad_epoch = new[len];
    for (int c = 0; c < len; c++) begin
      plan_gate[c] = 0;
      plan_zerr[c] = 0;
      plan_hold[c] = 0;
      plan_step[c] = 2 * One;
      plan_acq[c] = '0;
      plan_limit[c] = '0;
      plan_outcome[c] = '{default: 0};
      plan_row[c] = 0;
      plan_estimate[c] = 2 * One;
      plan_tag[c] = 0;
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
                                     bit zerr = 0, bit [31:0] limit = 0, int tag = 0);
    int setup = (first - 2 > plan_last_start + 1) ? first - 2 : plan_last_start + 1;
    plan_last_start = first;
    for (int c = first; c < first + len && c < plan_len; c++) begin
      plan_gate[c] = 1;
      plan_tag[c]  = tag;
    end
    plan_zerr[first] = zerr;
    for (int c = (setup > 0 ? setup : 0); c < plan_len; c++) begin
      plan_step[c]  = step;
      plan_acq[c]   = {15'd0, bypass, 16'(handoff)};
      plan_limit[c] = limit;
    end
  endfunction

  // Hand-off on beat at with jump and estimate, which acquisition puts out
  // one cycle ahead of the beat. The estimate is steady from 20 beats ahead.
  // The beat must be active, and hold is taken off it.
  function automatic void add_handoff(int at, longint jump, longint estimate);
    plan_outcome[at] = '{handoff: 1, closes: 1, jump: jump, step: estimate};
    plan_hold[at] = 0;
    for (int c = (at > 20 ? at - 20 : 0); c < plan_len; c++) plan_estimate[c] = estimate;
  endfunction

  // Acquisition failure on beat at: the loop closes with no jump
  function automatic void add_failure(int at);
    plan_outcome[at] = '{handoff: 0, closes: 1, jump: 0, step: 0};
  endfunction

  // A jump within [-S_a/2, S_a/2] that takes row 1 to 4 of the hand-off
  // rule (V kept, m = -1, one more instant, m = +1), for the beat with
  // phase p at step t. The jump is left alone when the row cannot be had.
  function automatic bit aim_jump(int row, longint p, longint t, longint estimate,
                                  ref longint jump);
    longint half = estimate / 2;
    longint low;
    longint high;
    longint prev;
    int n0 = 0;
    for (int j = 0; j <= 7; j++) if (p + j * t < BeatLen) n0 = j + 1;
    prev = (p + (n0 - 1) * t) / One;
    low  = -half;
    high = half;
    case (row)
      1: begin
        low  = -(p + n0 * t - BeatLen);
        high = BeatLen - estimate - (p + n0 * t - BeatLen) - 1;
      end
      2: low = BeatLen - estimate - (p + n0 * t - BeatLen);
      3: begin
        if (n0 >= Slots) return 0;
        low  = (prev + 1) * One - (p + n0 * t);
        high = -(p + n0 * t - BeatLen) - 1;
      end
      default: begin
        longint bound = (prev + 1) * One - BeatLen;
        if (n0 >= Slots || bound > 0) bound = 0;
        high = bound - (p + n0 * t - BeatLen) - 1;
      end
    endcase
    if (low < -half) low = -half;
    if (high > half) high = half;
    if (low > high) return 0;
    jump = signed_range(low, high);
    return 1;
  endfunction

  // Jump for a preamble phase e of the new step, as acquisition forms it
  function automatic longint jump_of(longint phase_error, longint estimate);
    return ((-phase_error) * estimate + (longint'(1) <<< 15)) >>> 16;
  endfunction

  function automatic void add_hold(int first, int len);
    for (int c = first; c < first + len && c < plan_len; c++) plan_hold[c] = 1;
  endfunction

  // Sector flags from the read gate, as the sequencer sets them
  function automatic void make_flags();
    bit open = 0;
    bit last_gate = 0;
    bit [3:0] zone = '0;
    for (int c = 0; c < plan_len; c++) begin
      bit [7:0] sf = '0;
      if (c == plan_reset_at) begin
        open = 0;
        last_gate = 0;
      end
      if (plan_gate[c] && !last_gate) begin
        zone = zone + 4'd5;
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
      if (sf != '0) sf[SfZoneLsb+:4] = zone;
      beats[c].sf = sf;
      beats[c].hold = plan_hold[c];
      beats[c].cfg_step = plan_step[c];
      beats[c].cfg_acq = plan_acq[c];
      beats[c].cfg_limit = plan_limit[c];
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
    cfg_freq_lim = b.cfg_limit[16:0];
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
    longint ref_step = longint'(u_dut.u_nco.itp_ref_step);
    checks++;
    if (phase != e.phase || longint'(itp_step) != e.step || ref_step != e.ref_step ||
        itp_step_sat != e.step_sat || itp_freq_lim != e.freq_lim ||
        int'(u_dut.u_nco.itp_epoch_s1) != e.epoch) begin
      mismatches++;
      if (mismatches <= ShowMax)
        $error(
            "beat %0d: P %h/%h S %h/%h S_0 %h/%h sat %0d/%0d lim %0d/%0d epoch %0d/%0d",
            t,
            phase,
            e.phase,
            itp_step,
            e.step,
            ref_step,
            e.ref_step,
            itp_step_sat,
            e.step_sat,
            itp_freq_lim,
            e.freq_lim,
            u_dut.u_nco.itp_epoch_s1,
            e.epoch
        );
    end
  endtask

  task automatic count_events(int t);
    rec_t r = recs[t];
    int   tag = plan_tag[t];
    if (r.sf[SfActive]) begin
      n_active++;
      n_slots += r.cnt;
      if (r.track) n_track++;
      if (r.exact_wrap) n_exact_wrap++;
      if (r.exact_end) n_exact_end++;
    end
    if (r.sf[SfZerr]) n_zerr++;
    if (t > 0 && recs[t-1].cnt == 7 && r.cnt == 0 && r.sf[SfEnd]) n_seven_then_none++;

    // The adjustment rule
    if (r.extra && !r.handoff) n_extra[tag]++;
    if (r.extra && !r.handoff && r.cnt == 7) n_seven_extra++;
    if (r.applied && r.adj_neg && !r.extra) n_kept_neg[tag]++;
    if (r.applied && r.adj_pos) n_adj_pos[tag]++;
    if (r.adj_sat && r.adj_pos) n_adj_sat_pos++;
    if (r.adj_sat && r.adj_neg) n_adj_sat_neg++;
    if (r.adj_edge && r.adj_pos) n_edge_pos++;
    if (r.adj_edge && r.adj_neg) n_edge_neg++;
    run_pos = (r.applied && r.adj_edge && r.adj_pos) ? run_pos + 1 : (r.applied ? 0 : run_pos);
    run_neg = (r.applied && r.adj_edge && r.adj_neg) ? run_neg + 1 : (r.applied ? 0 : run_neg);
    if (run_pos > run_pos_max) run_pos_max = run_pos;
    if (run_neg > run_neg_max) run_neg_max = run_neg;

    // Hand-off
    if (r.handoff) begin
      n_handoff++;
      if (r.wrap == 1) n_wrap_up++;
      if (r.wrap == -1) n_wrap_down++;
      if (r.wrap == 0 && !r.extra) n_wrap_none++;
      if (r.extra) n_wrap_extra++;
      if (2 * plan_outcome[t].jump >= plan_outcome[t].step - 1) n_jump_max++;
      if (2 * plan_outcome[t].jump <= -(plan_outcome[t].step - 1)) n_jump_min++;
    end
    if (plan_outcome[t].closes && !plan_outcome[t].handoff && r.sf[SfActive]) n_fail_release++;

    // Frequency limit
    if (r.lim_low) n_lim_low[tag]++;
    if (r.lim_high) n_lim_high[tag]++;
    if (r.lim_low && r.sat_low) n_lim_sat_low++;
    if (r.lim_high && r.sat_high) n_lim_sat_high++;
    if (r.hold_at_limit) n_hold_at_limit++;
    if (r.freq_lim && r.ref_step != beats[t].cfg_step) n_lim_off_ref++;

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
    acq_t   acq_prev;
    acq_t   acq_now;
    itp_ref model = new();

    beats = new[plan_len];
    recs  = new[plan_len];
    for (int c = 0; c < plan_len; c++) beats[c] = random_beat();
    make_flags();
    pre_beat = random_beat();
    lr_prev  = '{default: 0};
    acq_prev = '{default: 0};

    // Reset
    @(negedge clk);
    rst_n = 1'b0;
    drive_beat(pre_beat);
    tl_loop_valid = 1'b0;
    acq_handoff   = 1'b0;
    acq_release   = 1'b0;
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
        lr_prev  = '{default: 0};
        acq_prev = '{default: 0};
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
      tl_loop_adj = 26'(lr_now.adj);
      tl_loop_dstep = 16'(lr_now.dstep);
      tl_loop_epoch = 4'(lr_now.epoch);

      // Acquisition outcome of beat c+1, one cycle ahead of it. A hand-off
      // aimed at one row of the rule gets its jump from the model's phase
      // and step for that beat.
      recs[c] = model.nco(beats[c], lr_prev, acq_prev);
      acq_now = (c + 1 < plan_len) ? plan_outcome[c+1] : '{default: 0};
      if (acq_now.handoff && plan_row[c+1] != 0)
        void'(aim_jump(plan_row[c+1], model.phase, model.step, acq_now.step, acq_now.jump));
      acq_handoff = acq_now.handoff;
      acq_release = acq_now.closes;
      acq_jump = 26'(acq_now.jump);
      acq_step = 24'(plan_estimate[c]);
      if (acq_now.handoff && plan_estimate[c] != acq_now.step)
        $fatal(1, "plan changes the estimate on hand-off beat %0d", c + 1);

      // The zone step must be steady from the cycle prior a start beat
      if (beats[c].sf[SfStart] && c > 0 && beats[c].cfg_step != beats[c-1].cfg_step)
        $fatal(1, "plan changes the zone step on start beat %0d", c);

      lr_prev  = lr_now;
      acq_prev = acq_now;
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
    for (int i = 0; i < Tags; i++) begin
      n_extra[i] = 0;
      n_kept_neg[i] = 0;
      n_adj_pos[i] = 0;
      n_lim_low[i] = 0;
      n_lim_high[i] = 0;
    end
    n_seven_extra = 0;
    n_adj_sat_pos = 0;
    n_adj_sat_neg = 0;
    n_edge_pos = 0;
    n_edge_neg = 0;
    run_pos = 0;
    run_neg = 0;
    run_pos_max = 0;
    run_neg_max = 0;
    n_handoff = 0;
    n_wrap_up = 0;
    n_wrap_down = 0;
    n_wrap_none = 0;
    n_wrap_extra = 0;
    n_jump_max = 0;
    n_jump_min = 0;
    n_fail_release = 0;
    n_lim_sat_low = 0;
    n_lim_sat_high = 0;
    n_hold_at_limit = 0;
    n_lim_off_ref = 0;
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

  // The adjustment rule at every step of interest: adjustments of both
  // signs up to the eighth-sample limit and past it, and runs of them at the
  // limit. A negative V adds an instant, seven slots at the smallest step.
  task automatic test_adj_rule();
    longint steps[7] = '{
        8 * One / 7,
        8 * One / 6,
        8 * One / 5,
        2 * One,
        8 * One / 3,
        StepMin,
        StepMax
    };
    int len = 520;
    plan_init(20 + 7 * (len + 10));
    for (int s = 0; s < 7; s++) add_sector(10 + s * (len + 10), len, steps[s], 0, 1, 0, 0, s + 1);
    for (int c = 0; c < plan_len; c++) begin
      case ($urandom_range(
          9
      ))
        0: plan_adj[c] = AdjLimit - 1;
        1: plan_adj[c] = -AdjLimit;
        2: plan_adj[c] = signed_range(-(longint'(1) <<< 25), (longint'(1) <<< 25) - 1);
        3: plan_adj[c] = 0;
        default: plan_adj[c] = signed_range(-AdjLimit, AdjLimit - 1);
      endcase
    end
    // In every sector runs at the limit both ways, and a long stretch that
    // pulls the instants earlier, so that V turns negative again and again
    for (int s = 0; s < 7; s++) begin
      int first = 10 + s * (len + 10);
      for (int c = first + 40; c < first + 52; c++) plan_adj[c] = AdjLimit - 1;
      for (int c = first + 60; c < first + 72; c++) plan_adj[c] = -AdjLimit;
      for (int c = first + 72; c < first + 80; c++) plan_adj[c] = -(longint'(1) <<< 25);
      for (int c = first + 100; c < first + 500; c++)
      if ($urandom_range(7) != 0) plan_adj[c] = signed_range(-AdjLimit, -AdjLimit / 2);
    end
    run_plan();
    for (int s = 1; s <= 7; s++) begin
      require(n_extra[s] >= 5, $sformatf("extra instants at step %0d of the list", s));
      require(n_kept_neg[s] >= 5, $sformatf("negative adjustments within Q at step %0d", s));
      require(n_adj_pos[s] >= 20, $sformatf("positive adjustments at step %0d", s));
    end
    require(n_seven_extra >= 3, "extra instant as the seventh slot");
    require(n_adj_sat_pos >= 10 && n_adj_sat_neg >= 10, "adjustments saturated both ways");
    require(run_pos_max >= 8 && run_neg_max >= 8, "runs of adjustments at the limit");
  endtask

  // Hand-off jumps over the whole range at the steps of interest, so that
  // every row of the hand-off rule is taken, with acquisition failures
  // between them. Above about 3.2 samples a late jump gives m = -1, and
  // below 2 an early one gives m = +1, so those steps get more sectors and
  // mostly jumps of that sign.
  task automatic test_handoff();
    longint steps[11] = '{
        8 * One / 7,
        8 * One / 6,
        8 * One / 5,
        2 * One,
        8 * One / 3,
        33 * One / 10,
        36 * One / 10,
        StepMax,
        StepMax,
        8 * One / 7,
        StepMin
    };
    int sectors = 165;
    int len = 70;
    plan_init(20 + sectors * (len + 6));
    for (int s = 0; s < sectors; s++) begin
      int first = 10 + s * (len + 6);
      longint zone = steps[s%11];
      longint clamped = clamp(zone, StepMin, StepMax);
      longint estimate = clamp(
          clamped + signed_range(-clamped / 128, clamped / 128), StepMin, StepMax
      );
      int at = first + 8 + int'($urandom_range(20));
      longint jump;
      add_sector(first, len, zone, 0, 0);
      case ($urandom_range(
          9
      ))
        0: jump = estimate / 2;
        1: jump = -(estimate / 2);
        2: jump = jump_of(-32768, estimate);
        3: jump = jump_of(32767, estimate);
        default:
        if (zone > 32 * One / 10 && $urandom_range(3) != 0)
          jump = jump_of(signed_range(-32768, 0), estimate);
        else if (zone < 2 * One) jump = jump_of(signed_range(0, 32767), estimate);
        else jump = jump_of(signed_range(-32768, 32767), estimate);
      endcase
      if (s % 10 == 9) add_failure(at);
      else add_handoff(at, jump, estimate);
      if (s % 3 != 0) plan_row[at] = 1 + int'($urandom_range(3));
      if (s % 3 == 1 && zone > 32 * One / 10) plan_row[at] = 2;
      if (s % 3 == 1 && zone < 2 * One) plan_row[at] = 4;
      for (int c = at + 1; c < first + len; c++) begin
        plan_adj[c]   = signed_range(-AdjLimit / 2, AdjLimit / 2);
        plan_dstep[c] = signed_range(-300, 300);
      end
    end
    run_plan();
    $display("handoff: m = 0 %0d, extra %0d, m = +1 %0d, m = -1 %0d", n_wrap_none, n_wrap_extra,
             n_wrap_up, n_wrap_down);
    require(n_handoff >= 120, "hand-off beats");
    require(n_wrap_none >= 5, "hand-off with m = 0 and no extra instant");
    require(n_wrap_extra >= 5, "hand-off with the moved instant as an extra slot");
    require(n_wrap_up >= 5, "hand-off with m = +1");
    require(n_wrap_down >= 4, "hand-off with m = -1");
    require(n_jump_max >= 3 && n_jump_min >= 3, "jumps at both ends of the range");
    require(n_fail_release >= 5, "acquisition failures");
    require(n_applied >= 2000, "loop results applied after the hand-off");
  endtask

  // Frequency limit both ways, also where it meets the legal range, under
  // hold, across a change of increment size as at a gear shift, and around
  // a step that came from a hand-off
  task automatic test_freq_lim();
    plan_init(3000);
    // Tag 1: limit of 3000 around 2.0, driven into both bounds
    add_sector(10, 400, 2 * One, 0, 1, 0, {15'd0, 1'b1, 16'd3000}, 1);
    for (int c = 10; c < 110; c++) plan_dstep[c] = signed_range(50, 400);
    for (int c = 110; c < 300; c++) plan_dstep[c] = -signed_range(50, 400);
    for (int c = 300; c < 400; c++) plan_dstep[c] = signed_range(-200, 600);
    add_hold(150, 20);
    add_hold(330, 15);
    // Tag 2: gear shift at beat 560, large increments before and small after
    add_sector(420, 400, 5 * One / 2, 0, 1, 0, {15'd0, 1'b1, 16'd12000}, 2);
    for (int c = 420; c < 560; c++) plan_dstep[c] = signed_range(-1500, 3000);
    for (int c = 560; c < 820; c++)
      plan_dstep[c] = (c < 700) ? -signed_range(200, 600) : signed_range(200, 600);
    for (int c = 560; c < 820; c++) plan_tag[c] = 3;
    add_hold(640, 25);
    // Tag 4: near the smallest step, with S_0 - L below it
    add_sector(840, 300, StepMin + 1000, 0, 1, 0, {15'd0, 1'b1, 16'd3000}, 4);
    for (int c = 840; c < 1000; c++) plan_dstep[c] = -signed_range(500, 3000);
    for (int c = 1000; c < 1140; c++) plan_dstep[c] = signed_range(500, 3000);
    // Tag 5: near the largest step, with S_0 + L above it
    add_sector(1160, 300, StepMax - 2000, 0, 1, 0, {15'd0, 1'b1, 16'd3000}, 5);
    for (int c = 1160; c < 1300; c++) plan_dstep[c] = signed_range(500, 3000);
    for (int c = 1300; c < 1460; c++) plan_dstep[c] = -signed_range(500, 3000);
    // Tag 6: the limit disabled, same excursions, and a zero limit
    add_sector(1480, 300, 2 * One, 0, 1, 0, {15'd0, 1'b0, 16'd100}, 6);
    for (int c = 1480; c < 1630; c++) plan_dstep[c] = signed_range(0, 800);
    for (int c = 1630; c < 1780; c++) plan_dstep[c] = -signed_range(0, 800);
    add_sector(1800, 150, 3 * One, 0, 1, 0, {15'd0, 1'b1, 16'd0}, 7);
    for (int c = 1800; c < 1950; c++) plan_dstep[c] = signed_range(-800, 800);
    // Tag 8: around the estimate of a hand-off rather than the zone step
    for (int s = 0; s < 4; s++) begin
      int first = 1970 + s * 250;
      longint zone = (18 + 4 * s) * One / 10;
      longint estimate = zone + ((s % 2 == 0) ? zone / 200 : -zone / 200);
      add_sector(first, 240, zone, 0, 0, 0, {15'd0, 1'b1, 16'd5000}, 8);
      add_handoff(first + 12, jump_of(signed_range(-32768, 32767), estimate), estimate);
      for (int c = first + 13; c < first + 240; c++)
      plan_dstep[c] = (c < first + 120) ? signed_range(0, 500) : -signed_range(0, 500);
      add_hold(first + 150, 10);
    end
    for (int c = 0; c < plan_len; c++) plan_adj[c] = signed_range(-AdjLimit / 4, AdjLimit / 4);
    run_plan();
    require(n_lim_low[1] >= 10 && n_lim_high[1] >= 10, "limit reached both ways");
    require(n_hold_at_limit >= 10, "hold while the step sits at the limit");
    require(n_lim_low[3] >= 5 && n_lim_high[3] >= 5, "limit reached after the gear shift");
    require(n_lim_sat_low >= 3, "limit and minimum step in one update");
    require(n_lim_sat_high >= 3, "limit and maximum step in one update");
    require(n_sat_low >= 3 && n_sat_high >= 3, "legal range reached with the limit enabled");
    require(n_lim_low[6] == 0 && n_lim_high[6] == 0, "no limit when disabled");
    require(n_lim_low[7] + n_lim_high[7] >= 20, "zero limit holding the step");
    require(n_lim_off_ref >= 10, "limit around the hand-off estimate");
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
      bit bypass;
      bit zone_err;
      bit [31:0] limit;
      case ($urandom_range(
          9
      ))
        0: step = StepMin;
        1: step = StepMax;
        2: step = longint'($urandom_range(24'hFFFFFF));
        default: step = signed_range(StepMin, StepMax);
      endcase
      bypass = $urandom_range(4) != 0;
      limit = {15'd0, 1'($urandom_range(2) == 0), 16'($urandom_range(65535) >> $urandom_range(12))};
      zone_err = $urandom_range(9) == 0;
      add_sector(c, sector_len, step, int'($urandom_range(60)), bypass, zone_err, limit);
      if ($urandom_range(2) == 0)
        add_hold(c + int'($urandom_range(sector_len)), int'($urandom_range(1, 20)));
      if (!bypass && !zone_err && sector_len >= 12 && $urandom_range(9) != 0) begin
        int at = c + 8 + int'($urandom_range(sector_len - 10));
        longint clamped = clamp(step, StepMin, StepMax);
        longint estimate = clamp(
            clamped + signed_range(-clamped / 128, clamped / 128), StepMin, StepMax
        );
        if ($urandom_range(4) == 0) add_failure(at);
        else add_handoff(at, jump_of(signed_range(-32768, 32767), estimate), estimate);
      end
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
    require(n_handoff >= 5, "hand-offs");
  endtask

  task automatic run_test(string name);
    clear_counts();
    case (name)
      "boundary": test_boundary();
      "adj_rule": test_adj_rule();
      "handoff": test_handoff();
      "freq_lim": test_freq_lim();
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
        "adj_rule",
        "handoff",
        "freq_lim",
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
