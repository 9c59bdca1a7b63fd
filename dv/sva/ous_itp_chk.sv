// NCO and interpolator invariants: one slot per instant, every adjustment
// placed within a beat, the hand-off jump taken modulo the step, the step
// frozen under hold and kept within its limits, and timestamps rising within
// a sector
module ous_itp_chk #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    lad_sf,
    lad_hold,
    cfg_freq_lim,
    tl_loop_valid,
    tl_loop_adj,
    acq_handoff,
    acq_jump,
    acq_step,
    nco_epoch,
    nco_start_phase,
    nco_phase,
    nco_zone_step,
    nco_adj_base,
    nco_apply,
    nco_dstep,
    nco_ref_step,
    nco_limit,
    nco_limit_en,
    itp_step,
    itp_step_sat,
    itp_freq_lim,
    itp_wrap,
    itp_wrap_valid,
    itp_slot_cnt,
    itp_slot_data,
    itp_slot_lane,
    itp_slot_mu,
    itp_sidx,
    itp_sf
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer SUM_W = OUS_PHASE_W + 3;
  localparam integer LAT = OUS_LAT_ITP;
  localparam longint BEAT_LEN = longint'(OUS_LANES) <<< OUS_FRAC_W;
  localparam longint STAMP_MOD = longint'(1) <<< OUS_STAMP_W;
  localparam longint ADJ_LIMIT = longint'(1) <<< (OUS_ADJ_SAT_W - 1);
  localparam longint STEP_LOW = longint'(OUS_STEP_MIN);
  localparam longint STEP_HIGH = longint'(OUS_STEP_MAX);

  input logic clk;
  // The reset only disables the assertions and clears the history here
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] lad_sf;
  input logic lad_hold;
  input logic [OUS_ZF_FLIM_FIELD_W-1:0] cfg_freq_lim;
  input logic tl_loop_valid;
  input logic [OUS_ADJ_W-1:0] tl_loop_adj;
  input logic acq_handoff;
  input logic [OUS_ADJ_W-1:0] acq_jump;
  input logic [OUS_STEP_W-1:0] acq_step;
  input logic [OUS_EPOCH_W-1:0] nco_epoch;
  input logic [OUS_PHASE_W-1:0] nco_start_phase;
  input logic [OUS_PHASE_W-1:0] nco_phase;
  input logic [OUS_STEP_W-1:0] nco_zone_step;
  input logic [SUM_W-1:0] nco_adj_base;
  input logic nco_apply;
  input logic [OUS_DSTEP_W-1:0] nco_dstep;
  input logic [OUS_STEP_W-1:0] nco_ref_step;
  input logic [OUS_ZF_FLIM_W-1:0] nco_limit;
  input logic nco_limit_en;
  input logic [OUS_STEP_W-1:0] itp_step;
  input logic itp_step_sat;
  input logic itp_freq_lim;
  input logic [OUS_AS_WRAP_W-1:0] itp_wrap;
  input logic itp_wrap_valid;
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [READERS*SLOT_BUS_W-1:0] itp_slot_data;
  input logic [OUS_SLOTS*OUS_LANE_W-1:0] itp_slot_lane;
  input logic [OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  input logic [OUS_SIDX_W-1:0] itp_sidx;
  input logic [OUS_SF_W-1:0] itp_sf;

  // Acquisition and loop inputs as the NCO registers them for the beat on lad_*
  logic handoff_now;
  logic handoff_prev;
  logic loop_now;
  logic [OUS_ADJ_W-1:0] loop_adj_now;
  logic [OUS_ADJ_W-1:0] jump_now;
  logic [OUS_STEP_W-1:0] estimate_now;
  logic inputs_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_now <= 1'b0;
      handoff_prev <= 1'b0;
      loop_now <= 1'b0;
      loop_adj_now <= '0;
      jump_now <= '0;
      estimate_now <= '0;
      inputs_known <= 1'b0;
    end else begin
      handoff_now <= acq_handoff;
      handoff_prev <= handoff_now;
      loop_now <= tl_loop_valid;
      loop_adj_now <= tl_loop_adj;
      jump_now <= acq_jump;
      estimate_now <= acq_step;
      inputs_known <= 1'b1;
    end
  end

  // Instants of the beat on lad_*, counted here from phase and step, and
  // the outcome the specification gives for them
  logic start;
  logic steer;
  logic handoff_beat;
  int wraps;
  int count;
  longint phase_value;
  longint step_value;
  longint adj_value;
  longint estimate_value;
  longint q_value;
  longint v_value;
  longint next_value;
  int wrap_value;

  assign start = lad_sf[OUS_SF_START] && !lad_sf[OUS_SF_ZERR];
  assign steer = lad_sf[OUS_SF_ACTIVE] && !start;
  assign handoff_beat = handoff_now && steer && !lad_hold;

  // Step and adjustment in use: the zone step on a start beat, and the
  // registered adjustment, held less the beat length, on a beat that applies it
  logic [SUM_W-1:0] adj_use;

  assign adj_use = (nco_apply || handoff_beat) ? nco_adj_base + SUM_W'(BEAT_LEN) : '0;

  always_comb begin
    phase_value = longint'(nco_phase);
    step_value = longint'(start ? nco_zone_step : itp_step);
    adj_value = longint'($signed(adj_use));
    estimate_value = longint'(estimate_now);
    wraps = 0;
    for (int j = 0; j <= OUS_SLOTS; j++) begin
      if (phase_value + j * step_value < BEAT_LEN) wraps++;
    end
    q_value = phase_value + wraps * step_value - BEAT_LEN;
    v_value = q_value + adj_value;
    count = wraps;
    wrap_value = 0;
    if (handoff_beat) begin
      // The rows of the hand-off rule, first match wins
      if (v_value >= 0 && v_value < BEAT_LEN - estimate_value) begin
        next_value = v_value;
      end else if (v_value >= BEAT_LEN - estimate_value) begin
        next_value = v_value - estimate_value;
        wrap_value = -1;
      end else begin
        next_value = v_value + estimate_value;
        if (wraps < OUS_SLOTS && (BEAT_LEN + v_value) >>> OUS_FRAC_W >
            (phase_value + (wraps - 1) * step_value) >>> OUS_FRAC_W)
          count = wraps + 1;
        else wrap_value = 1;
      end
    end else if (v_value >= 0) begin
      next_value = v_value;
    end else begin
      next_value = v_value + step_value;
      count = wraps + 1;
    end
  end

  // Count and active flag of the beat, delayed to the slot outputs
  int   count_pipe [LAT];
  logic active_pipe[LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) begin
        count_pipe[i]  <= 0;
        active_pipe[i] <= 1'b0;
      end
    end else begin
      count_pipe[0]  <= count;
      active_pipe[0] <= lad_sf[OUS_SF_ACTIVE];
      for (int i = 1; i < LAT; i++) begin
        count_pipe[i]  <= count_pipe[i-1];
        active_pipe[i] <= active_pipe[i-1];
      end
    end
  end

  // One slot per instant, and empty slots past the count
  logic empty_ok;

  always_comb begin
    empty_ok = 1'b1;
    for (int s = 0; s < OUS_SLOTS; s++) begin
      if (s >= int'(itp_slot_cnt)) begin
        if (itp_slot_lane[s*OUS_LANE_W+:OUS_LANE_W] != '0) empty_ok = 1'b0;
        if (itp_slot_mu[s*OUS_MU_W+:OUS_MU_W] != '0) empty_ok = 1'b0;
        for (int r = 0; r < READERS; r++) begin
          if (itp_slot_data[r*SLOT_BUS_W+s*OUS_ITP_W+:OUS_ITP_W] != '0) empty_ok = 1'b0;
        end
      end
    end
  end

  a_slot_per_instant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      int'(itp_slot_cnt) == (active_pipe[LAT-1] ? count_pipe[LAT-1] : 0));

  a_count_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wraps >= 1 && count >= wraps && count <= wraps + 1 && count <= OUS_SLOTS);

  a_active_two :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lad_sf[OUS_SF_ACTIVE] |-> wraps >= 2);

  a_empty_slots :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) empty_ok);

  // Every adjustment takes full effect within the beat after the one it was
  // meant for: the next phase is V when V >= 0 and V + T otherwise, and
  // nothing is left over for a later beat. The hand-off takes V, V - S_a or
  // V + S_a by its own rows.
  a_phase_rule :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) 1'b1 |=> longint'(nco_phase) == $past(
      next_value
  ));

  // After the hand-off the next beat still holds two instants of S_a
  a_handoff_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_beat |=> longint'(nco_phase) + $past(
      estimate_value
  ) < BEAT_LEN);

  // m of the hand-off for ACQ_STEP, registered, so a cycle after the
  // hand-off beat only
  a_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ##1 itp_wrap_valid == $past(
      handoff_beat
  ) && (!$past(
      handoff_beat
  ) || int'($signed(
      itp_wrap
  )) == $past(
      wrap_value
  )));

  // The adjustment: none on an idle, start or held beat, the jump on the
  // hand-off, and otherwise the loop result saturated to an eighth sample
  longint loop_sat;

  always_comb begin
    loop_sat = longint'($signed(loop_adj_now));
    if (loop_sat > ADJ_LIMIT - 1) loop_sat = ADJ_LIMIT - 1;
    if (loop_sat < -ADJ_LIMIT) loop_sat = -ADJ_LIMIT;
  end

  a_adj_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !steer || lad_hold |-> adj_use == '0);

  a_adjust_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && adj_use != '0 |-> handoff_now || loop_now);

  a_jump_used :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_beat |-> adj_value == longint'($signed(
      jump_now
  )));

  a_loop_adj :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && nco_apply |-> adj_value == loop_sat);

  a_handoff_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) handoff_now |-> steer && !lad_hold);

  // Step loaded on a start, frozen under hold (coast) and on beats that are
  // not active, and always in range
  a_step_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |=> longint'(itp_step) == $past(
      step_value
  ));

  a_step_frozen :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !start && (lad_hold || !lad_sf[OUS_SF_ACTIVE]) |=> $stable(
      itp_step
  ));

  a_step_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      longint'(itp_step) >= STEP_LOW && longint'(itp_step) <= STEP_HIGH);

  // The step changes only on a start beat, the hand-off beat and a loop
  // update, and takes the estimate on the hand-off
  a_step_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && !start && !handoff_now && !loop_now |=> $stable(
      itp_step
  ));

  a_step_handoff :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) handoff_beat |=> itp_step == $past(
      estimate_now
  ));

  // Tracking reference and limit: S_0 follows the loads of S, and the limit
  // is captured with the start beat
  a_ref_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |=> longint'(nco_ref_step) == $past(
      step_value
  ));

  a_ref_handoff :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_beat |=> nco_ref_step == $past(
      estimate_now
  ));

  a_ref_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && !start && !handoff_beat |=> $stable(
      nco_ref_step
  ) && $stable(
      nco_limit
  ) && $stable(
      nco_limit_en
  ));

  a_limit_capture :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |=> nco_limit == $past(
      cfg_freq_lim[OUS_ZF_FLIM_LSB+:OUS_ZF_FLIM_W]
  ) && nco_limit_en == $past(
      cfg_freq_lim[OUS_ZF_FLIM_EN]
  ));

  // Loop update of the step: the limit around S_0, then the legal range
  longint x_value;
  longint y_value;
  longint s_value;
  longint ref_low;
  longint ref_high;

  always_comb begin
    x_value  = longint'(itp_step) + longint'($signed(nco_dstep));
    ref_low  = longint'(nco_ref_step) - longint'(nco_limit);
    ref_high = longint'(nco_ref_step) + longint'(nco_limit);
    y_value  = x_value;
    if (nco_limit_en && y_value < ref_low) y_value = ref_low;
    if (nco_limit_en && y_value > ref_high) y_value = ref_high;
    s_value = y_value;
    if (s_value < STEP_LOW) s_value = STEP_LOW;
    if (s_value > STEP_HIGH) s_value = STEP_HIGH;
  end

  a_loop_update :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) nco_apply |=> longint'(itp_step) == $past(
      s_value
  ));

  a_loop_flags :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) nco_apply |=> itp_freq_lim == $past(
      y_value != x_value
  ) && itp_step_sat == $past(
      s_value != y_value
  ));

  a_within_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      nco_apply && nco_limit_en |=> longint'(itp_step) >= $past(
      ref_low
  ) && longint'(itp_step) <= $past(
      ref_high
  ));

  a_limit_flag_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && !nco_apply |=> !itp_freq_lim);

  // Epoch: one step on a start beat and on the beat after the hand-off
  a_epoch_steps :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known |=> nco_epoch == OUS_EPOCH_W'($past(
      nco_epoch
  ) + $past(
      start
  ) + $past(
      handoff_prev
  )));

  // Start phase for acquisition: the phase of the start beat, held
  a_start_phase :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |=> nco_start_phase == $past(
      nco_phase
  ));

  a_start_phase_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) inputs_known && !start |=> $stable(
      nco_start_phase
  ));

  c_extra_instant :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) count > wraps);
  c_extra_seventh :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) count > wraps && count == OUS_SLOTS);
  c_handoff_extra :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) handoff_beat && count > wraps);
  c_handoff_up :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_beat && v_value < 0 && count == wraps);
  c_handoff_down :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_beat && v_value >= BEAT_LEN - estimate_value);
  c_freq_limit :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) nco_apply && y_value != x_value);

  // Timestamps strictly rising within a sector, modulo 2^22
  logic   out_start;
  logic   have_stamp;
  longint last_stamp;
  longint beat_last;
  logic   stamps_ok;

  assign out_start = itp_sf[OUS_SF_START] && !itp_sf[OUS_SF_ZERR];

  always_comb begin
    longint stamp;
    longint previous;
    logic   have;
    stamps_ok = 1'b1;
    have = have_stamp && !out_start;
    previous = last_stamp;
    for (int s = 0; s < OUS_SLOTS; s++) begin
      if (s < int'(itp_slot_cnt)) begin
        stamp = ((longint'(itp_sidx) + longint'(itp_slot_lane[s*OUS_LANE_W+:OUS_LANE_W])) *
                 (longint'(1) <<< OUS_MU_W) + longint'(itp_slot_mu[s*OUS_MU_W+:OUS_MU_W])) %
            STAMP_MOD;
        if (have && !(((stamp - previous + STAMP_MOD) % STAMP_MOD) inside {[1 : STAMP_MOD / 2 - 1]}))
          stamps_ok = 1'b0;
        previous = stamp;
        have = 1'b1;
      end
    end
    beat_last = previous;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_stamp <= 1'b0;
      last_stamp <= 0;
    end else if (out_start || itp_slot_cnt != '0) begin
      have_stamp <= out_start ? (itp_slot_cnt != '0) : 1'b1;
      last_stamp <= beat_last;
    end
  end

  a_stamps_rising :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) stamps_ok);

  c_seven_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) itp_slot_cnt == 3'd7);
  c_hold_frozen :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) lad_hold && steer);

endmodule

bind ous_itp ous_itp_chk #(
    .READERS(READERS)
) u_itp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lad_sf         (lad_sf),
    .lad_hold       (lad_hold),
    .cfg_freq_lim   (cfg_freq_lim),
    .tl_loop_valid  (tl_loop_valid),
    .tl_loop_adj    (tl_loop_adj),
    .acq_handoff    (acq_handoff),
    .acq_jump       (acq_jump),
    .acq_step       (acq_step),
    .nco_epoch      (u_nco.itp_epoch_s1),
    .nco_start_phase(itp_start_phase),
    .nco_phase      (u_nco.itp_phase),
    .nco_zone_step  (u_nco.itp_zone_step),
    .nco_adj_base   (u_nco.itp_adj_base),
    .nco_apply      (u_nco.itp_apply),
    .nco_dstep      (u_nco.itp_loop_dstep),
    .nco_ref_step   (u_nco.itp_ref_step),
    .nco_limit      (u_nco.itp_limit),
    .nco_limit_en   (u_nco.itp_limit_en),
    .itp_step       (itp_step),
    .itp_step_sat   (itp_step_sat),
    .itp_freq_lim   (itp_freq_lim),
    .itp_wrap       (itp_wrap),
    .itp_wrap_valid (itp_wrap_valid),
    .itp_slot_cnt   (itp_slot_cnt),
    .itp_slot_data  (itp_slot_data),
    .itp_slot_lane  (itp_slot_lane),
    .itp_slot_mu    (itp_slot_mu),
    .itp_sidx       (itp_sidx),
    .itp_sf         (itp_sf)
);
