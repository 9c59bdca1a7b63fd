// Timing NCO. Each cycle we find the instants P + j*T of the beat on lad_*,
// their count and the next phase. The multiples of the steps are registers
// and the adjustment arrives with the beat length taken off, so each
// candidate V_j = P + j*T - 8 + A is one carry-save level and one add, and
// the flags only pick among finished sums. On a hand-off the jump also
// comes offset by +S_a and -S_a, and the signs pick the one in range.
module ous_nco (
    clk,
    rst_n,
    lad_sf,
    lad_hold,
    cfg_step,
    cfg_freq_lim,
    tl_loop_valid,
    tl_loop_adj,
    tl_loop_dstep,
    tl_loop_epoch,
    acq_handoff,
    acq_release,
    acq_jump,
    acq_step,
    itp_cnt_s1,
    itp_lane_s1,
    itp_mu_s1,
    itp_sf_s1,
    itp_hold_s1,
    itp_epoch_s1,
    itp_release_s1,
    itp_wrap_s1,
    itp_wrap_valid_s1,
    itp_start_phase,
    itp_step,
    itp_step_sat,
    itp_freq_lim
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  // Only the selected candidate must be right, and it lies within 16
  // samples either way, so 28 bits hold it.
  localparam integer SUM_W = OUS_PHASE_W + 3;
  localparam integer MULT_W = OUS_STEP_W + 3;
  localparam integer LIMIT_W = OUS_STEP_W + 1;
  localparam integer DSTEP_X_W = OUS_DSTEP_W + 3;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer MU_LSB = OUS_FRAC_W - OUS_MU_W;
  localparam integer ADJ_EXT_W = SUM_W - OUS_ADJ_W;
  localparam integer SAT_EXT_W = SUM_W - OUS_ADJ_SAT_W;
  localparam integer WRAP_W = OUS_AS_WRAP_W;
  localparam integer STEPS = OUS_SLOTS + 1;
  localparam [WRAP_W-1:0] WRAP_UP = 1;
  localparam [WRAP_W-1:0] WRAP_DOWN = -1;
  localparam [WRAP_W-1:0] WRAP_NONE = 0;

  localparam [SUM_W-1:0] BEAT_LEN = 1 << OUS_PHASE_W;
  localparam [SUM_W-1:0] SAMPLE = 1 << OUS_FRAC_W;
  localparam [31:0] LANE_6_FULL = OUS_LANES - 2;
  localparam [OUS_LANE_W-1:0] LANE_6 = LANE_6_FULL[OUS_LANE_W-1:0];
  localparam [31:0] ADJ_SAT_MAX_FULL = (1 << (OUS_ADJ_SAT_W - 1)) - 1;
  localparam [31:0] ADJ_SAT_MIN_FULL = -(1 << (OUS_ADJ_SAT_W - 1));
  localparam [OUS_ADJ_W-1:0] ADJ_SAT_MAX = ADJ_SAT_MAX_FULL[OUS_ADJ_W-1:0];
  localparam [OUS_ADJ_W-1:0] ADJ_SAT_MIN = ADJ_SAT_MIN_FULL[OUS_ADJ_W-1:0];
  localparam [MULT_W-1:0] TIMES_3 = 3;
  localparam [MULT_W-1:0] TIMES_5 = 5;
  localparam [MULT_W-1:0] TIMES_7 = 7;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_3 = 3;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_5 = 5;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_7 = 7;
  localparam [LIMIT_W-1:0] LIMIT_MIN = {1'b0, OUS_STEP_MIN};
  localparam [LIMIT_W-1:0] LIMIT_MAX = {1'b0, OUS_STEP_MAX};
  localparam [SUM_W-1:0] STEP_MIN_WIDE = {{(SUM_W - OUS_STEP_W) {1'b0}}, OUS_STEP_MIN};
  localparam [SUM_W-1:0] STEP_MAX_WIDE = {{(SUM_W - OUS_STEP_W) {1'b0}}, OUS_STEP_MAX};
  localparam [MULT_W-1:0] STEP_MIN_X3 = TIMES_3 * OUS_STEP_MIN;
  localparam [MULT_W-1:0] STEP_MIN_X5 = TIMES_5 * OUS_STEP_MIN;
  localparam [MULT_W-1:0] STEP_MIN_X7 = TIMES_7 * OUS_STEP_MIN;
  localparam [MULT_W-1:0] STEP_MAX_X3 = TIMES_3 * OUS_STEP_MAX;
  localparam [MULT_W-1:0] STEP_MAX_X5 = TIMES_5 * OUS_STEP_MAX;
  localparam [MULT_W-1:0] STEP_MAX_X7 = TIMES_7 * OUS_STEP_MAX;
  localparam [MULT_W-1:0] STEP_RESET_X3 = TIMES_3 * OUS_STEP_RESET;
  localparam [MULT_W-1:0] STEP_RESET_X5 = TIMES_5 * OUS_STEP_RESET;
  localparam [MULT_W-1:0] STEP_RESET_X7 = TIMES_7 * OUS_STEP_RESET;

  input wire clk;
  input wire rst_n;
  input wire [OUS_SF_W-1:0] lad_sf;
  input wire lad_hold;
  input wire [OUS_STEP_W-1:0] cfg_step;
  input wire [OUS_ZF_FLIM_FIELD_W-1:0] cfg_freq_lim;
  input wire tl_loop_valid;
  input wire [OUS_ADJ_W-1:0] tl_loop_adj;
  input wire [OUS_DSTEP_W-1:0] tl_loop_dstep;
  input wire [OUS_EPOCH_W-1:0] tl_loop_epoch;
  input wire acq_handoff;
  input wire acq_release;
  input wire [OUS_ADJ_W-1:0] acq_jump;
  input wire [OUS_STEP_W-1:0] acq_step;
  output reg [OUS_CNT_W-1:0] itp_cnt_s1;
  output reg [LANE_BUS_W-1:0] itp_lane_s1;
  output reg [MU_BUS_W-1:0] itp_mu_s1;
  output reg [OUS_SF_W-1:0] itp_sf_s1;
  output reg itp_hold_s1;
  output reg [OUS_EPOCH_W-1:0] itp_epoch_s1;
  output reg itp_release_s1;
  output reg [WRAP_W-1:0] itp_wrap_s1;
  output reg itp_wrap_valid_s1;
  output reg [OUS_PHASE_W-1:0] itp_start_phase;
  output reg [OUS_STEP_W-1:0] itp_step;
  output reg itp_step_sat;
  output reg itp_freq_lim;

  // Carry-save add, {carry, sum}
  function [2*SUM_W-1:0] csa;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-2:0] majority;
    begin
      majority = (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) |
          (b[SUM_W-2:0] & c[SUM_W-2:0]);
      csa = {majority, 1'b0, a ^ b ^ c};
    end
  endfunction

  integer j;
  genvar k;

  // NCO state
  reg [OUS_PHASE_W-1:0] itp_phase;
  reg [OUS_EPOCH_W-1:0] itp_epoch;
  reg [MULT_W-1:0] itp_step_x3;
  reg [MULT_W-1:0] itp_step_x5;
  reg [MULT_W-1:0] itp_step_x7;

  // Zone step, clamped, with its multiples
  reg [OUS_STEP_W-1:0] itp_zone_step;
  reg [MULT_W-1:0] itp_zone_step_x3;
  reg [MULT_W-1:0] itp_zone_step_x5;
  reg [MULT_W-1:0] itp_zone_step_x7;
  reg itp_zone_sat;

  // Adjustment and hand-off candidates
  reg [SUM_W-1:0] itp_adj_base;
  reg [SUM_W-1:0] itp_adj_up;
  reg [SUM_W-1:0] itp_adj_down;
  reg [SUM_W-1:0] itp_adj_late;
  reg [SUM_W-1:0] itp_adj_fit;
  reg [OUS_DSTEP_W-1:0] itp_loop_dstep;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x3;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x5;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x7;
  reg itp_loop_match;
  reg [SUM_W-1:0] itp_loop_below_min;
  reg [SUM_W-1:0] itp_loop_above_max;
  reg [SUM_W-1:0] itp_loop_below_ref;
  reg [SUM_W-1:0] itp_loop_above_ref;

  // Tracking reference and limit
  reg [OUS_STEP_W-1:0] itp_ref_step;
  reg [OUS_ZF_FLIM_W-1:0] itp_limit;
  reg itp_limit_en;
  reg [LIMIT_W-1:0] itp_ref_low;
  reg [LIMIT_W-1:0] itp_ref_high;
  reg itp_ref_low_sat;
  reg itp_ref_high_sat;
  reg [OUS_STEP_W-1:0] itp_bound_low;
  reg [OUS_STEP_W-1:0] itp_bound_high;
  reg [MULT_W-1:0] itp_bound_low_x3;
  reg [MULT_W-1:0] itp_bound_low_x5;
  reg [MULT_W-1:0] itp_bound_low_x7;
  reg [MULT_W-1:0] itp_bound_high_x3;
  reg [MULT_W-1:0] itp_bound_high_x5;
  reg [MULT_W-1:0] itp_bound_high_x7;

  // Beat decode
  wire itp_start = lad_sf[OUS_SF_START] & ~lad_sf[OUS_SF_ZERR];
  wire itp_steer = lad_sf[OUS_SF_ACTIVE] & ~itp_start;
  wire [OUS_EPOCH_W-1:0] itp_beat_epoch = itp_epoch + {{(OUS_EPOCH_W - 1) {1'b0}}, itp_start};

  // Clamped zone step
  wire itp_cfg_low = cfg_step < OUS_STEP_MIN;
  wire itp_cfg_high = cfg_step > OUS_STEP_MAX;
  wire [OUS_STEP_W-1:0] itp_cfg_step = itp_cfg_low ? OUS_STEP_MIN :
                                        itp_cfg_high ? OUS_STEP_MAX : cfg_step;
  wire [MULT_W-1:0] itp_cfg_step_ext = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_cfg_step};
  wire [DSTEP_X_W-1:0] itp_dstep_ext = {
    {(DSTEP_X_W - OUS_DSTEP_W) {tl_loop_dstep[OUS_DSTEP_W-1]}}, tl_loop_dstep
  };
  wire [SUM_W-1:0] itp_dstep_wide = {
    {(SUM_W - OUS_DSTEP_W) {tl_loop_dstep[OUS_DSTEP_W-1]}}, tl_loop_dstep
  };

  // The zone-step registers have no reset and follow cfg_step through it,
  // so that a start beat in the first cycle after reset finds them set.
  wire [MULT_W-1:0] itp_acq_step_ext = {{(MULT_W - OUS_STEP_W) {1'b0}}, acq_step};
  reg [OUS_STEP_W-1:0] itp_acq_step;
  reg [MULT_W-1:0] itp_acq_step_x3;
  reg [MULT_W-1:0] itp_acq_step_x5;
  reg [MULT_W-1:0] itp_acq_step_x7;

  always @(posedge clk) begin
    itp_zone_step <= itp_cfg_step;
    itp_zone_step_x3 <= TIMES_3 * itp_cfg_step_ext;
    itp_zone_step_x5 <= TIMES_5 * itp_cfg_step_ext;
    itp_zone_step_x7 <= TIMES_7 * itp_cfg_step_ext;
    itp_zone_sat <= itp_cfg_low | itp_cfg_high;
    itp_acq_step <= acq_step;
    itp_acq_step_x3 <= TIMES_3 * itp_acq_step_ext;
    itp_acq_step_x5 <= TIMES_5 * itp_acq_step_ext;
    itp_acq_step_x7 <= TIMES_7 * itp_acq_step_ext;
  end

  // The epoch is compared on arrival, against the epoch the next beat
  // inherits. A start beat never applies a result, so the early compare
  // gives the same answer. The candidates are held less the beat length.
  reg itp_handoff_q;
  reg itp_release_q;
  wire itp_handoff = itp_handoff_q & ~lad_hold & itp_steer;
  wire [OUS_EPOCH_W-1:0] itp_next_epoch = itp_beat_epoch +
      {{(OUS_EPOCH_W - 1) {1'b0}}, itp_handoff};
  wire itp_loop_ok = tl_loop_valid & (tl_loop_epoch == itp_next_epoch);

  wire itp_adj_high = ~tl_loop_adj[OUS_ADJ_W-1] & (tl_loop_adj > ADJ_SAT_MAX);
  wire itp_adj_low = tl_loop_adj[OUS_ADJ_W-1] & (tl_loop_adj < ADJ_SAT_MIN);
  wire [OUS_ADJ_W-1:0] itp_adj_sat = itp_adj_high ? ADJ_SAT_MAX :
                                     itp_adj_low ? ADJ_SAT_MIN : tl_loop_adj;
  wire [SUM_W-1:0] itp_adj_wide = {
    {SAT_EXT_W{itp_adj_sat[OUS_ADJ_SAT_W-1]}}, itp_adj_sat[OUS_ADJ_SAT_W-1:0]
  };
  wire [SUM_W-1:0] itp_jump_wide = {{ADJ_EXT_W{acq_jump[OUS_ADJ_W-1]}}, acq_jump};
  wire [SUM_W-1:0] itp_acq_step_wide = {{(SUM_W - OUS_STEP_W) {1'b0}}, acq_step};
  wire [SUM_W-1:0] itp_adj_pick = acq_handoff ? itp_jump_wide :
                                  itp_loop_ok ? itp_adj_wide : {SUM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_adj_base <= -BEAT_LEN;
      itp_adj_up <= -BEAT_LEN;
      itp_adj_down <= -BEAT_LEN;
      itp_adj_late <= -BEAT_LEN;
      itp_adj_fit <= -BEAT_LEN;
      itp_loop_dstep <= {OUS_DSTEP_W{1'b0}};
      itp_loop_dstep_x3 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x5 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x7 <= {DSTEP_X_W{1'b0}};
      itp_loop_match <= 1'b0;
      itp_loop_below_min <= {SUM_W{1'b0}};
      itp_loop_above_max <= {SUM_W{1'b0}};
      itp_loop_below_ref <= {SUM_W{1'b0}};
      itp_loop_above_ref <= {SUM_W{1'b0}};
    end else begin
      itp_adj_base <= itp_adj_pick - BEAT_LEN;
      if (acq_handoff) begin
        itp_adj_up   <= itp_jump_wide + itp_acq_step_wide - BEAT_LEN;
        itp_adj_down <= itp_jump_wide - itp_acq_step_wide - BEAT_LEN;
        itp_adj_late <= itp_jump_wide + itp_acq_step_wide - (BEAT_LEN << 1);
        itp_adj_fit  <= itp_jump_wide - BEAT_LEN + SAMPLE;
      end
      itp_loop_dstep <= tl_loop_dstep;
      itp_loop_dstep_x3 <= DSTEP_TIMES_3 * itp_dstep_ext;
      itp_loop_dstep_x5 <= DSTEP_TIMES_5 * itp_dstep_ext;
      itp_loop_dstep_x7 <= DSTEP_TIMES_7 * itp_dstep_ext;
      itp_loop_match <= itp_loop_ok & ~acq_handoff;
      itp_loop_below_min <= itp_dstep_wide - STEP_MIN_WIDE;
      itp_loop_above_max <= itp_dstep_wide - STEP_MAX_WIDE - {{(SUM_W - 1) {1'b0}}, 1'b1};
      itp_loop_below_ref <= itp_dstep_wide - {{(SUM_W - LIMIT_W) {1'b0}}, itp_ref_low};
      itp_loop_above_ref <= itp_dstep_wide - {{(SUM_W - LIMIT_W) {1'b0}}, itp_ref_high} -
          {{(SUM_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire itp_apply = itp_loop_match & ~lad_hold & itp_steer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_handoff_q <= 1'b0;
      itp_release_q <= 1'b0;
    end else begin
      itp_handoff_q <= acq_handoff;
      itp_release_q <= acq_release;
    end
  end

  // Step multiples
  wire [MULT_W-1:0] itp_smult[0:OUS_SLOTS];
  wire [MULT_W-1:0] itp_zmult[0:OUS_SLOTS];

  assign itp_smult[0] = {MULT_W{1'b0}};
  assign itp_smult[1] = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_step};
  assign itp_smult[2] = itp_smult[1] << 1;
  assign itp_smult[3] = itp_step_x3;
  assign itp_smult[4] = itp_smult[1] << 2;
  assign itp_smult[5] = itp_step_x5;
  assign itp_smult[6] = itp_smult[3] << 1;
  assign itp_smult[7] = itp_step_x7;

  assign itp_zmult[0] = {MULT_W{1'b0}};
  assign itp_zmult[1] = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_zone_step};
  assign itp_zmult[2] = itp_zmult[1] << 1;
  assign itp_zmult[3] = itp_zone_step_x3;
  assign itp_zmult[4] = itp_zmult[1] << 2;
  assign itp_zmult[5] = itp_zone_step_x5;
  assign itp_zmult[6] = itp_zmult[3] << 1;
  assign itp_zmult[7] = itp_zone_step_x7;

  // Instants of both steps. The start beat selects afterwards, so its
  // fan-out never sits in front of an adder.
  wire [OUS_PHASE_W-1:0] itp_inst_s[0:OUS_SLOTS];
  wire [OUS_PHASE_W-1:0] itp_inst_z[0:OUS_SLOTS];
  wire [OUS_SLOTS-1:0] itp_carry_s;
  wire [OUS_SLOTS-1:0] itp_carry_z;
  wire [OUS_SLOTS-1:0] itp_inside_s;
  wire [OUS_SLOTS-1:0] itp_inside_z;
  wire [OUS_SLOTS:1] itp_last_s;
  wire [OUS_SLOTS:1] itp_last_z;

  generate
    for (k = 0; k < STEPS; k = k + 1) begin : g_inst_sz
      if (k < OUS_SLOTS) begin : g_inside
        ous_prefix_add #(
            .WIDTH(OUS_PHASE_W)
        ) u_inst_s (
            .a       (itp_phase),
            .b       (itp_smult[k][OUS_PHASE_W-1:0]),
            .subtract(1'b0),
            .sum     (itp_inst_s[k]),
            .carry   (itp_carry_s[k]),
            .sign    ()
        );

        ous_prefix_add #(
            .WIDTH(OUS_PHASE_W)
        ) u_inst_z (
            .a       (itp_phase),
            .b       (itp_zmult[k][OUS_PHASE_W-1:0]),
            .subtract(1'b0),
            .sum     (itp_inst_z[k]),
            .carry   (itp_carry_z[k]),
            .sign    ()
        );

        assign itp_inside_s[k] = ~(|itp_smult[k][MULT_W-1:OUS_PHASE_W]) & ~itp_carry_s[k];
        assign itp_inside_z[k] = ~(|itp_zmult[k][MULT_W-1:OUS_PHASE_W]) & ~itp_carry_z[k];
      end else begin : g_last
        ous_prefix_add #(
            .WIDTH(OUS_PHASE_W)
        ) u_inst_s (
            .a       (itp_phase),
            .b       (itp_smult[k][OUS_PHASE_W-1:0]),
            .subtract(1'b0),
            .sum     (itp_inst_s[k]),
            .carry   (),
            .sign    ()
        );

        ous_prefix_add #(
            .WIDTH(OUS_PHASE_W)
        ) u_inst_z (
            .a       (itp_phase),
            .b       (itp_zmult[k][OUS_PHASE_W-1:0]),
            .subtract(1'b0),
            .sum     (itp_inst_z[k]),
            .carry   (),
            .sign    ()
        );
      end
    end
    for (k = 1; k < OUS_SLOTS; k = k + 1) begin : g_last
      assign itp_last_s[k] = itp_inside_s[k-1] & ~itp_inside_s[k];
      assign itp_last_z[k] = itp_inside_z[k-1] & ~itp_inside_z[k];
    end
  endgenerate

  // T is above 8/7 sample, so c_7 is never inside the beat.
  assign itp_last_s[OUS_SLOTS] = itp_inside_s[OUS_SLOTS-1];
  assign itp_last_z[OUS_SLOTS] = itp_inside_z[OUS_SLOTS-1];

  // Candidate phases and their signs
  wire [SUM_W-1:0] itp_phase_wide = {{(SUM_W - OUS_PHASE_W) {1'b0}}, itp_phase};
  wire [SUM_W-1:0] itp_vsum[1:OUS_SLOTS];
  wire [SUM_W-1:0] itp_vsum_up[1:OUS_SLOTS];
  wire [SUM_W-1:0] itp_vsum_down[1:OUS_SLOTS];
  wire [OUS_SLOTS:1] itp_v_neg;
  wire [OUS_SLOTS:1] itp_v_early;
  wire [OUS_SLOTS-1:1] itp_v_far;

  generate
    for (k = 1; k < STEPS; k = k + 1) begin : g_cand
      wire [  SUM_W-1:0] mult = {{(SUM_W - MULT_W) {1'b0}}, itp_smult[k]};
      wire [2*SUM_W-1:0] saved = csa(itp_phase_wide, mult, itp_adj_base);
      wire [2*SUM_W-1:0] saved_up = csa(itp_phase_wide, mult, itp_adj_up);
      wire [2*SUM_W-1:0] saved_down = csa(itp_phase_wide, mult, itp_adj_down);
      wire [2*SUM_W-1:0] saved_late = csa(itp_phase_wide, mult, itp_adj_late);

      ous_prefix_add #(
          .WIDTH(SUM_W)
      ) u_vsum (
          .a       (saved[SUM_W-1:0]),
          .b       (saved[2*SUM_W-1:SUM_W]),
          .subtract(1'b0),
          .sum     (itp_vsum[k]),
          .sign    (itp_v_neg[k]),
          .carry   ()
      );

      ous_prefix_add #(
          .WIDTH(SUM_W)
      ) u_vsum_up (
          .a       (saved_up[SUM_W-1:0]),
          .b       (saved_up[2*SUM_W-1:SUM_W]),
          .subtract(1'b0),
          .sum     (itp_vsum_up[k]),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(SUM_W)
      ) u_vsum_down (
          .a       (saved_down[SUM_W-1:0]),
          .b       (saved_down[2*SUM_W-1:SUM_W]),
          .subtract(1'b0),
          .sum     (itp_vsum_down[k]),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(SUM_W)
      ) u_late (
          .a       (saved_late[SUM_W-1:0]),
          .b       (saved_late[2*SUM_W-1:SUM_W]),
          .subtract(1'b0),
          .sign    (itp_v_early[k]),
          .sum     (),
          .carry   ()
      );

      if (k < OUS_SLOTS) begin : g_far
        wire [2*SUM_W-1:0] saved_fit = csa(itp_phase_wide, mult, itp_adj_fit);

        ous_prefix_add #(
            .WIDTH(SUM_W)
        ) u_fit (
            .a       (saved_fit[SUM_W-1:0]),
            .b       (saved_fit[2*SUM_W-1:SUM_W]),
            .subtract(1'b0),
            .sign    (itp_v_far[k]),
            .sum     (),
            .carry   ()
        );
      end
    end
  endgenerate

  // The moved instant of a hand-off with V < 0 lies in lane 6 or 7. It
  // gets a slot only behind the last regular instant, which in lane 6 means
  // V >= -1.
  wire [OUS_SLOTS:1] itp_lane_free;

  generate
    for (k = 1; k < OUS_SLOTS; k = k + 1) begin : g_lane_free
      wire [OUS_LANE_W-1:0] lane = itp_inst_s[k-1][OUS_PHASE_W-1:OUS_FRAC_W];

      assign itp_lane_free[k] = (lane < LANE_6) | ((lane == LANE_6) & ~itp_v_far[k]);
    end
  endgenerate

  assign itp_lane_free[OUS_SLOTS] = 1'b0;

  // Outcome of the beat
  wire itp_plain = itp_steer & ~lad_hold & ~itp_handoff;
  wire itp_idle = ~itp_steer | lad_hold;
  wire [OUS_SLOTS:1] itp_pick_zone = itp_last_z & {OUS_SLOTS{itp_start}};
  wire [OUS_SLOTS:1] itp_pick_idle = itp_last_s & {OUS_SLOTS{itp_idle & ~itp_start}};
  wire [OUS_SLOTS:1] itp_loop_extra = itp_last_s & itp_v_neg & {1'b0, {(OUS_SLOTS - 1) {itp_plain}}};
  wire [OUS_SLOTS:1] itp_pick_v = itp_last_s & ~itp_loop_extra & {OUS_SLOTS{itp_plain}};
  wire [OUS_SLOTS:1] itp_jump_last = itp_last_s & {OUS_SLOTS{itp_handoff}};
  wire [OUS_SLOTS:1] itp_jump_keep = itp_jump_last & ~itp_v_neg & itp_v_early;
  wire [OUS_SLOTS:1] itp_jump_down = itp_jump_last & ~itp_v_neg & ~itp_v_early;
  wire [OUS_SLOTS:1] itp_jump_extra = itp_jump_last & itp_v_neg & itp_lane_free;
  wire [OUS_SLOTS:1] itp_jump_up = itp_jump_last & itp_v_neg & ~itp_lane_free;
  wire [OUS_SLOTS:1] itp_extra = itp_loop_extra | itp_jump_extra;

  reg [OUS_PHASE_W-1:0] itp_phase_next;
  reg [OUS_CNT_W-1:0] itp_count;

  always @(*) begin
    itp_phase_next = {OUS_PHASE_W{1'b0}};
    itp_count = {OUS_CNT_W{1'b0}};
    for (j = 1; j < STEPS; j = j + 1) begin
      itp_phase_next = itp_phase_next |
          ({OUS_PHASE_W{itp_pick_zone[j]}} & itp_inst_z[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_idle[j]}} & itp_inst_s[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_v[j] | itp_jump_keep[j]}} & itp_vsum[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_jump_up[j] | itp_jump_extra[j]}} & itp_vsum_up[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_jump_down[j]}} & itp_vsum_down[j][OUS_PHASE_W-1:0]);
      if (j < OUS_SLOTS) begin
        itp_phase_next = itp_phase_next |
            ({OUS_PHASE_W{itp_loop_extra[j]}} & itp_vsum[j+1][OUS_PHASE_W-1:0]);
        if (itp_extra[j]) itp_count = itp_count | (j[OUS_CNT_W-1:0] + 1'b1);
      end
      if ((itp_start ? itp_last_z[j] : itp_last_s[j]) && !itp_extra[j]) begin
        itp_count = itp_count | j[OUS_CNT_W-1:0];
      end
    end
  end

  // m of the hand-off
  wire [WRAP_W-1:0] itp_wrap = (|itp_jump_up) ? WRAP_UP : (|itp_jump_down) ? WRAP_DOWN : WRAP_NONE;

  // Reference step and limit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_ref_step <= OUS_STEP_RESET;
      itp_limit <= {OUS_ZF_FLIM_W{1'b0}};
      itp_limit_en <= 1'b0;
    end else if (itp_start) begin
      itp_ref_step <= itp_zone_step;
      itp_limit <= cfg_freq_lim[OUS_ZF_FLIM_LSB+:OUS_ZF_FLIM_W];
      itp_limit_en <= cfg_freq_lim[OUS_ZF_FLIM_EN];
    end else if (itp_handoff) begin
      itp_ref_step <= itp_acq_step;
    end
  end

  // The bounds settle three cycles after a load. The first loop result
  // after a start or a hand-off comes nine beats later, so no update reads
  // them early.
  wire [LIMIT_W-1:0] itp_ref_wide = {1'b0, itp_ref_step};
  wire [LIMIT_W-1:0] itp_limit_wide = {{(LIMIT_W - OUS_ZF_FLIM_W) {1'b0}}, itp_limit};
  wire itp_ref_low_under = itp_ref_low < LIMIT_MIN;
  wire itp_ref_high_over = itp_ref_high > LIMIT_MAX;
  wire [MULT_W-1:0] itp_bound_low_ext = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_bound_low};
  wire [MULT_W-1:0] itp_bound_high_ext = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_bound_high};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_ref_low <= LIMIT_MIN;
      itp_ref_high <= LIMIT_MAX;
      itp_ref_low_sat <= 1'b0;
      itp_ref_high_sat <= 1'b0;
      itp_bound_low <= OUS_STEP_MIN;
      itp_bound_high <= OUS_STEP_MAX;
      itp_bound_low_x3 <= STEP_MIN_X3;
      itp_bound_low_x5 <= STEP_MIN_X5;
      itp_bound_low_x7 <= STEP_MIN_X7;
      itp_bound_high_x3 <= STEP_MAX_X3;
      itp_bound_high_x5 <= STEP_MAX_X5;
      itp_bound_high_x7 <= STEP_MAX_X7;
    end else begin
      itp_ref_low <= itp_ref_wide - itp_limit_wide;
      itp_ref_high <= itp_ref_wide + itp_limit_wide;
      itp_ref_low_sat <= itp_limit_en & itp_ref_low_under;
      itp_ref_high_sat <= itp_limit_en & itp_ref_high_over;
      itp_bound_low <= (itp_limit_en & ~itp_ref_low_under) ? itp_ref_low[OUS_STEP_W-1:0] :
          OUS_STEP_MIN;
      itp_bound_high <= (itp_limit_en & ~itp_ref_high_over) ? itp_ref_high[OUS_STEP_W-1:0] :
          OUS_STEP_MAX;
      itp_bound_low_x3 <= TIMES_3 * itp_bound_low_ext;
      itp_bound_low_x5 <= TIMES_5 * itp_bound_low_ext;
      itp_bound_low_x7 <= TIMES_7 * itp_bound_low_ext;
      itp_bound_high_x3 <= TIMES_3 * itp_bound_high_ext;
      itp_bound_high_x5 <= TIMES_5 * itp_bound_high_ext;
      itp_bound_high_x7 <= TIMES_7 * itp_bound_high_ext;
    end
  end

  // Step update and its bound checks
  wire [OUS_STEP_W-1:0] itp_step_sum = itp_step +
                                       {{(OUS_STEP_W - OUS_DSTEP_W) {itp_loop_dstep[OUS_DSTEP_W-1]}},
                                        itp_loop_dstep};
  wire [SUM_W-1:0] itp_step_wide = {{(SUM_W - OUS_STEP_W) {1'b0}}, itp_step};
  wire itp_below_min;
  wire itp_below_max;
  wire itp_below_ref_low;
  wire itp_below_ref_high;

  ous_prefix_add #(
      .WIDTH(SUM_W)
  ) u_below_min (
      .a       (itp_step_wide),
      .b       (itp_loop_below_min),
      .subtract(1'b0),
      .sign    (itp_below_min),
      .sum     (),
      .carry   ()
  );

  ous_prefix_add #(
      .WIDTH(SUM_W)
  ) u_above_max (
      .a       (itp_step_wide),
      .b       (itp_loop_above_max),
      .subtract(1'b0),
      .sign    (itp_below_max),
      .sum     (),
      .carry   ()
  );

  ous_prefix_add #(
      .WIDTH(SUM_W)
  ) u_below_ref (
      .a       (itp_step_wide),
      .b       (itp_loop_below_ref),
      .subtract(1'b0),
      .sign    (itp_below_ref_low),
      .sum     (),
      .carry   ()
  );

  ous_prefix_add #(
      .WIDTH(SUM_W)
  ) u_above_ref (
      .a       (itp_step_wide),
      .b       (itp_loop_above_ref),
      .subtract(1'b0),
      .sign    (itp_below_ref_high),
      .sum     (),
      .carry   ()
  );

  wire itp_sum_low = itp_below_min;
  wire itp_sum_high = ~itp_below_max;
  wire itp_lim_low = itp_limit_en & itp_below_ref_low;
  wire itp_lim_high = itp_limit_en & ~itp_below_ref_high;
  wire itp_take_low = itp_lim_low | itp_sum_low;
  wire itp_take_high = itp_lim_high | itp_sum_high;
  wire itp_sat_low = itp_lim_low ? itp_ref_low_sat : itp_sum_low;
  wire itp_sat_high = itp_lim_high ? itp_ref_high_sat : itp_sum_high;
  wire [MULT_W-1:0] itp_dstep_x3 = {
    {(MULT_W - DSTEP_X_W) {itp_loop_dstep_x3[DSTEP_X_W-1]}}, itp_loop_dstep_x3
  };
  wire [MULT_W-1:0] itp_dstep_x5 = {
    {(MULT_W - DSTEP_X_W) {itp_loop_dstep_x5[DSTEP_X_W-1]}}, itp_loop_dstep_x5
  };
  wire [MULT_W-1:0] itp_dstep_x7 = {
    {(MULT_W - DSTEP_X_W) {itp_loop_dstep_x7[DSTEP_X_W-1]}}, itp_loop_dstep_x7
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_step <= OUS_STEP_RESET;
      itp_step_x3 <= STEP_RESET_X3;
      itp_step_x5 <= STEP_RESET_X5;
      itp_step_x7 <= STEP_RESET_X7;
      itp_step_sat <= 1'b0;
      itp_freq_lim <= 1'b0;
    end else if (itp_start) begin
      itp_step <= itp_zone_step;
      itp_step_x3 <= itp_zone_step_x3;
      itp_step_x5 <= itp_zone_step_x5;
      itp_step_x7 <= itp_zone_step_x7;
      itp_step_sat <= itp_zone_sat;
      itp_freq_lim <= 1'b0;
    end else if (itp_handoff) begin
      itp_step <= itp_acq_step;
      itp_step_x3 <= itp_acq_step_x3;
      itp_step_x5 <= itp_acq_step_x5;
      itp_step_x7 <= itp_acq_step_x7;
      itp_step_sat <= 1'b0;
      itp_freq_lim <= 1'b0;
    end else if (itp_apply && itp_take_low) begin
      itp_step <= itp_bound_low;
      itp_step_x3 <= itp_bound_low_x3;
      itp_step_x5 <= itp_bound_low_x5;
      itp_step_x7 <= itp_bound_low_x7;
      itp_step_sat <= itp_sat_low;
      itp_freq_lim <= itp_lim_low;
    end else if (itp_apply && itp_take_high) begin
      itp_step <= itp_bound_high;
      itp_step_x3 <= itp_bound_high_x3;
      itp_step_x5 <= itp_bound_high_x5;
      itp_step_x7 <= itp_bound_high_x7;
      itp_step_sat <= itp_sat_high;
      itp_freq_lim <= itp_lim_high;
    end else if (itp_apply) begin
      itp_step <= itp_step_sum;
      itp_step_x3 <= itp_step_x3 + itp_dstep_x3;
      itp_step_x5 <= itp_step_x5 + itp_dstep_x5;
      itp_step_x7 <= itp_step_x7 + itp_dstep_x7;
      itp_step_sat <= 1'b0;
      itp_freq_lim <= 1'b0;
    end else begin
      itp_step_sat <= 1'b0;
      itp_freq_lim <= 1'b0;
    end
  end

  // Phase and epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_phase <= {OUS_PHASE_W{1'b0}};
      itp_epoch <= {OUS_EPOCH_W{1'b0}};
      itp_start_phase <= {OUS_PHASE_W{1'b0}};
    end else begin
      itp_epoch <= itp_beat_epoch + {{(OUS_EPOCH_W - 1) {1'b0}}, itp_handoff};
      itp_phase <= itp_phase_next;
      if (itp_start) itp_start_phase <= itp_phase;
    end
  end

  // Slot lanes and mu
  wire [OUS_SLOTS-1:0] itp_inside = itp_start ? itp_inside_z : itp_inside_s;
  wire [OUS_PHASE_W-1:0] itp_inst[0:OUS_SLOTS-1];

  generate
    for (k = 0; k < OUS_SLOTS; k = k + 1) begin : g_inst
      assign itp_inst[k] = itp_start ? itp_inst_z[k] : itp_inst_s[k];
    end
  endgenerate

  wire [LANE_BUS_W-1:0] itp_lane_next;
  wire [  MU_BUS_W-1:0] itp_mu_next;

  generate
    for (k = 0; k < OUS_SLOTS; k = k + 1) begin : g_slot
      wire [OUS_LANE_W-1:0] extra_lane;
      wire [  OUS_MU_W-1:0] extra_mu;

      if (k > 0) begin : g_extra
        assign extra_lane = {OUS_LANE_W{itp_extra[k]}} & itp_vsum[k][OUS_PHASE_W-1:OUS_FRAC_W];
        assign extra_mu   = {OUS_MU_W{itp_extra[k]}} & itp_vsum[k][OUS_FRAC_W-1:MU_LSB];
      end else begin : g_first
        assign extra_lane = {OUS_LANE_W{1'b0}};
        assign extra_mu   = {OUS_MU_W{1'b0}};
      end

      assign itp_lane_next[k*OUS_LANE_W+:OUS_LANE_W] =
          ({OUS_LANE_W{itp_inside[k]}} & itp_inst[k][OUS_PHASE_W-1:OUS_FRAC_W]) | extra_lane;
      assign itp_mu_next[k*OUS_MU_W+:OUS_MU_W] =
          ({OUS_MU_W{itp_inside[k]}} & itp_inst[k][OUS_FRAC_W-1:MU_LSB]) | extra_mu;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_cnt_s1 <= {OUS_CNT_W{1'b0}};
      itp_lane_s1 <= {LANE_BUS_W{1'b0}};
      itp_mu_s1 <= {MU_BUS_W{1'b0}};
      itp_sf_s1 <= {OUS_SF_W{1'b0}};
      itp_hold_s1 <= 1'b0;
      itp_epoch_s1 <= {OUS_EPOCH_W{1'b0}};
      itp_release_s1 <= 1'b0;
      itp_wrap_s1 <= WRAP_NONE;
      itp_wrap_valid_s1 <= 1'b0;
    end else begin
      itp_cnt_s1 <= itp_count;
      itp_lane_s1 <= itp_lane_next;
      itp_mu_s1 <= itp_mu_next;
      itp_sf_s1 <= lad_sf;
      itp_hold_s1 <= lad_hold;
      itp_epoch_s1 <= itp_beat_epoch;
      itp_release_s1 <= itp_release_q;
      itp_wrap_s1 <= itp_wrap;
      itp_wrap_valid_s1 <= itp_handoff;
    end
  end

endmodule
