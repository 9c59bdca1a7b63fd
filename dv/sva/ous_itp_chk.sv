// NCO and interpolator invariants: one slot per wrap, no phase lost, step
// frozen under hold and kept in range, timestamps rising within a sector,
// and the acquisition hand-off as the only jump and step load
module ous_itp_chk #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    lad_sf,
    lad_hold,
    tl_loop_valid,
    acq_handoff,
    acq_jump,
    acq_step,
    nco_epoch,
    nco_start_phase,
    nco_phase,
    nco_carry,
    nco_step_use,
    nco_adj_use,
    nco_carry_use,
    itp_step,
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
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer LAT = OUS_LAT_ITP;
  localparam longint BEAT_LEN = longint'(OUS_LANES) <<< OUS_FRAC_W;
  localparam longint STAMP_MOD = longint'(1) <<< OUS_STAMP_W;
  localparam longint CARRY_LIMIT = longint'(1) <<< (OUS_CARRY_W - 1);
  localparam longint STEP_LOW = longint'(OUS_STEP_MIN);
  // Same reading of OUS_STEP_MAX as the design: 3.75 samples while the
  // include file gives a value below the minimum
  localparam longint STEP_HIGH = (longint'(OUS_STEP_MAX) > STEP_LOW) ? longint'(OUS_STEP_MAX) :
      longint'(24'hF00000);

  input logic clk;
  // The reset only disables the assertions and clears the history here
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] lad_sf;
  input logic lad_hold;
  input logic tl_loop_valid;
  input logic acq_handoff;
  input logic [OUS_ADJ_W-1:0] acq_jump;
  input logic [OUS_STEP_W-1:0] acq_step;
  input logic [OUS_EPOCH_W-1:0] nco_epoch;
  input logic [OUS_PHASE_W-1:0] nco_start_phase;
  input logic [OUS_PHASE_W-1:0] nco_phase;
  input logic [OUS_CARRY_W-1:0] nco_carry;
  input logic [OUS_STEP_W-1:0] nco_step_use;
  input logic [OUS_ADJ_W-1:0] nco_adj_use;
  input logic [OUS_CARRY_W-1:0] nco_carry_use;
  input logic [OUS_STEP_W-1:0] itp_step;
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [READERS*SLOT_BUS_W-1:0] itp_slot_data;
  input logic [OUS_SLOTS*OUS_LANE_W-1:0] itp_slot_lane;
  input logic [OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  input logic [OUS_SIDX_W-1:0] itp_sidx;
  input logic [OUS_SF_W-1:0] itp_sf;

  // Instants of the beat on lad_*, counted here from phase and step
  logic start;
  logic steer;
  int wraps;
  longint phase_value;
  longint step_value;
  longint q_value;
  longint v_value;
  longint clamp_value;

  assign start = lad_sf[OUS_SF_START] && !lad_sf[OUS_SF_ZERR];
  assign steer = lad_sf[OUS_SF_ACTIVE] && !start;

  always_comb begin
    phase_value = longint'(nco_phase);
    step_value = longint'(nco_step_use);
    wraps = 0;
    for (int j = 0; j <= OUS_SLOTS; j++) begin
      if (phase_value + j * step_value < BEAT_LEN) wraps++;
    end
    q_value = phase_value + wraps * step_value - BEAT_LEN;
    v_value = q_value + longint'($signed(nco_adj_use)) + longint'($signed(nco_carry_use));
    clamp_value = BEAT_LEN - step_value - longint'(OUS_PHASE_GUARD);
  end

  // Count and active flag of the beat, delayed to the slot outputs
  int   wraps_pipe [LAT];
  logic active_pipe[LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) begin
        wraps_pipe[i]  <= 0;
        active_pipe[i] <= 1'b0;
      end
    end else begin
      wraps_pipe[0]  <= wraps;
      active_pipe[0] <= lad_sf[OUS_SF_ACTIVE];
      for (int i = 1; i < LAT; i++) begin
        wraps_pipe[i]  <= wraps_pipe[i-1];
        active_pipe[i] <= active_pipe[i-1];
      end
    end
  end

  // One slot per wrap, and empty slots past the count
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

  a_slot_per_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      int'(itp_slot_cnt) == (active_pipe[LAT-1] ? wraps_pipe[LAT-1] : 0));

  a_wraps_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wraps >= 1 && wraps <= OUS_SLOTS);

  a_empty_slots :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) empty_ok);

  // Phase continuity. The carry is used on every active beat after the start
  // beat and holds what the clamp keeps back, as far as it fits in 26 bits.
  logic fits;

  assign fits = v_value >= -CARRY_LIMIT && v_value < CARRY_LIMIT;

  a_carry_used :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) steer |-> nco_carry_use == nco_carry);

  a_carry_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !steer |-> nco_carry_use == '0 && nco_adj_use == '0);

  a_phase_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fits |=> longint'(nco_phase) + longint'($signed(
      nco_carry
  )) == $past(
      v_value
  ));

  a_phase_clamped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) 1'b1 |=> longint'(nco_phase) <= $past(
      clamp_value
  ));

  // Step loaded on a start, frozen under hold and on beats that are not
  // active, and always in range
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

  // Acquisition and loop inputs as the NCO registers them for the beat on lad_*
  logic handoff_now;
  logic handoff_prev;
  logic loop_now;
  logic [OUS_ADJ_W-1:0] jump_now;
  logic [OUS_STEP_W-1:0] estimate_now;
  logic inputs_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_now <= 1'b0;
      handoff_prev <= 1'b0;
      loop_now <= 1'b0;
      jump_now <= '0;
      estimate_now <= '0;
      inputs_known <= 1'b0;
    end else begin
      handoff_now <= acq_handoff;
      handoff_prev <= handoff_now;
      loop_now <= tl_loop_valid;
      jump_now <= acq_jump;
      estimate_now <= acq_step;
      inputs_known <= 1'b1;
    end
  end

  // The phase moves only by a loop result or, on the zero-phase beat, the jump
  a_adjust_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && nco_adj_use != '0 |-> handoff_now || loop_now);

  a_jump_used :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_now && steer |-> nco_adj_use == jump_now);

  a_handoff_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_now |-> steer && !lad_hold);

  // The step changes only on a start beat, the hand-off beat and a loop
  // update, and takes the estimate on the hand-off
  a_step_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && !start && !handoff_now && !loop_now |=> $stable(itp_step));

  a_step_handoff :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handoff_now && !start |=> itp_step == $past(estimate_now));

  // Epoch: one step on a start beat and on the beat after the hand-off
  a_epoch_steps :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known |=> nco_epoch == OUS_EPOCH_W'($past(nco_epoch) + $past(start) + $past(handoff_prev)));

  // Start phase for acquisition: the phase of the start beat, held
  a_start_phase :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      start |=> nco_start_phase == $past(nco_phase));

  a_start_phase_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inputs_known && !start |=> $stable(nco_start_phase));

  c_handoff_jump :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) handoff_now && jump_now != '0);
  c_handoff_clamped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) handoff_now && v_value > clamp_value);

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
  c_carry_held :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) steer && v_value > clamp_value);
  c_hold_frozen :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) lad_hold && steer);

endmodule

bind ous_itp ous_itp_chk #(
    .READERS(READERS)
) u_itp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lad_sf       (lad_sf),
    .lad_hold     (lad_hold),
    .tl_loop_valid(tl_loop_valid),
    .acq_handoff  (acq_handoff),
    .acq_jump     (acq_jump),
    .acq_step     (acq_step),
    .nco_epoch    (u_nco.itp_epoch_s1),
    .nco_start_phase(itp_start_phase),
    .nco_phase    (u_nco.itp_phase),
    .nco_carry    (u_nco.itp_carry),
    .nco_step_use (u_nco.itp_step_use),
    .nco_adj_use  (u_nco.itp_adj_use),
    .nco_carry_use(u_nco.itp_carry_use),
    .itp_step     (itp_step),
    .itp_slot_cnt (itp_slot_cnt),
    .itp_slot_data(itp_slot_data),
    .itp_slot_lane(itp_slot_lane),
    .itp_slot_mu  (itp_slot_mu),
    .itp_sidx     (itp_sidx),
    .itp_sf       (itp_sf)
);
