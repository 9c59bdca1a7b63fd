// Timing NCO. Every cycle we take the beat on lad_* and find its instants
// P + j*T, the count n of those inside the beat and the phase and carry of
// the next beat, all in one cycle. The multiples of S and of the zone step
// are registers, so the instants for either step are plain adds and the
// candidates of an active beat are carry-save levels and one add. Of the
// beat flags only hold acts ahead of the adders, and the others pick among
// finished sums at the end. The acquisition hand-off arrives a cycle ahead
// like a loop result: its jump takes the place of A, and the step estimate
// is loaded with its multiples at the end of the beat.
module ous_nco (
    clk,
    rst_n,
    lad_sf,
    lad_hold,
    cfg_step,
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
    itp_start_phase,
    itp_step,
    itp_step_sat
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  // V and W stay within 2^26 + 2^24 in magnitude, so 28 bits hold them
  localparam integer SUM_W = OUS_PHASE_W + 3;
  localparam integer LOW_W = SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer MULT_W = OUS_STEP_W + 3;
  localparam integer INST_W = MULT_W + 1;
  localparam integer DSTEP_X_W = OUS_DSTEP_W + 3;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer MU_LSB = OUS_FRAC_W - OUS_MU_W;
  localparam integer CARRY_EXT_W = SUM_W - OUS_CARRY_W;
  localparam integer ADJ_EXT_W = SUM_W - OUS_ADJ_W;

  // Beat length and the offsets that turn R_k = P + k*T + A + C into
  // V = R_n - 8 and W = R_(n+1) - 16 + guard, W being V minus the clamp
  localparam [SUM_W-1:0] BEAT_LEN = 1 << OUS_PHASE_W;
  localparam [SUM_W-1:0] V_OFFSET = -BEAT_LEN;
  localparam [SUM_W-1:0] GUARD = {{(SUM_W - OUS_CARRY_W) {1'b0}}, OUS_PHASE_GUARD};
  localparam [SUM_W-1:0] W_OFFSET = GUARD - (BEAT_LEN << 1);
  localparam [SUM_W-1:0] CLAMP_FULL = BEAT_LEN - GUARD;
  localparam [OUS_PHASE_W-1:0] CLAMP_BASE = CLAMP_FULL[OUS_PHASE_W-1:0];
  localparam [OUS_CARRY_W-1:0] CARRY_MAX = {1'b0, {(OUS_CARRY_W - 1) {1'b1}}};
  localparam [OUS_CARRY_W-1:0] CARRY_MIN = {1'b1, {(OUS_CARRY_W - 1) {1'b0}}};
  localparam [MULT_W-1:0] TIMES_3 = 3;
  localparam [MULT_W-1:0] TIMES_5 = 5;
  localparam [MULT_W-1:0] TIMES_7 = 7;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_3 = 3;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_5 = 5;
  localparam [DSTEP_X_W-1:0] DSTEP_TIMES_7 = 7;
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
  output reg [OUS_PHASE_W-1:0] itp_start_phase;
  output reg [OUS_STEP_W-1:0] itp_step;
  output reg itp_step_sat;

  // csa returns {carry, sum} of three operands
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

  // Carry-select add. The upper half is summed for both carries beside the
  // lower half, so the sign is ready about half a ripple earlier.
  function [SUM_W-1:0] add_split;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] high_0;
    reg [HIGH_W-1:0] high_1;
    begin
      low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
      high_0 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W];
      high_1 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
      add_split = {low[LOW_W] ? high_1 : high_0, low[LOW_W-1:0]};
    end
  endfunction

  integer j;
  genvar k;

  // NCO state
  reg [OUS_PHASE_W-1:0] itp_phase;
  reg [OUS_CARRY_W-1:0] itp_carry;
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

  // Loop result, registered on arrival
  reg [OUS_ADJ_W-1:0] itp_loop_adj;
  reg [OUS_DSTEP_W-1:0] itp_loop_dstep;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x3;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x5;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x7;
  reg itp_loop_match;
  reg [SUM_W-1:0] itp_loop_below;
  reg [SUM_W-1:0] itp_loop_above;

  // Beat decode. A zone-error beat is no start, and A, dS and C act only on
  // active beats after the start beat.
  wire itp_start = lad_sf[OUS_SF_START] & ~lad_sf[OUS_SF_ZERR];
  wire itp_steer = lad_sf[OUS_SF_ACTIVE] & ~itp_start;
  wire [OUS_EPOCH_W-1:0] itp_beat_epoch = itp_epoch + {{(OUS_EPOCH_W - 1) {1'b0}}, itp_start};

  // Clamped zone step and loop result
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

  // The zone-step registers stay out of reset and follow cfg_step through
  // it, so that a start beat in the first cycle after reset finds them set.
  // The acquisition step is steady for many cycles before its hand-off, and
  // its multiples follow it the same way.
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

  // The epoch test is made on arrival against the epoch that the next beat
  // inherits, one more after a hand-off. A start beat, whose epoch moves
  // on, never applies a result, so the early compare gives the same answer.
  // An adjustment that fails it is zeroed here, which leaves only the hold
  // flag in front of the adders. A hand-off puts its jump in the same
  // register.
  reg itp_handoff_q;
  reg itp_release_q;
  wire itp_handoff = itp_handoff_q & ~lad_hold & itp_steer;
  wire [OUS_EPOCH_W-1:0] itp_next_epoch = itp_beat_epoch +
      {{(OUS_EPOCH_W - 1) {1'b0}}, itp_handoff};
  wire itp_loop_ok = tl_loop_valid & (tl_loop_epoch == itp_next_epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_loop_adj <= {OUS_ADJ_W{1'b0}};
      itp_loop_dstep <= {OUS_DSTEP_W{1'b0}};
      itp_loop_dstep_x3 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x5 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x7 <= {DSTEP_X_W{1'b0}};
      itp_loop_match <= 1'b0;
      itp_loop_below <= {SUM_W{1'b0}};
      itp_loop_above <= {SUM_W{1'b0}};
    end else begin
      itp_loop_adj <= acq_handoff ? acq_jump : itp_loop_ok ? tl_loop_adj : {OUS_ADJ_W{1'b0}};
      itp_loop_dstep <= tl_loop_dstep;
      itp_loop_dstep_x3 <= DSTEP_TIMES_3 * itp_dstep_ext;
      itp_loop_dstep_x5 <= DSTEP_TIMES_5 * itp_dstep_ext;
      itp_loop_dstep_x7 <= DSTEP_TIMES_7 * itp_dstep_ext;
      itp_loop_match <= itp_loop_ok & ~acq_handoff;
      itp_loop_below <= itp_dstep_wide - STEP_MIN_WIDE;
      itp_loop_above <= itp_dstep_wide - STEP_MAX_WIDE - {{(SUM_W - 1) {1'b0}}, 1'b1};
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

  // Multiples of S and of the zone step, T_0 to T_8
  wire [MULT_W-1:0] itp_smult[0:8];
  wire [MULT_W-1:0] itp_zmult[0:7];

  assign itp_smult[0] = {MULT_W{1'b0}};
  assign itp_smult[1] = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_step};
  assign itp_smult[2] = itp_smult[1] << 1;
  assign itp_smult[3] = itp_step_x3;
  assign itp_smult[4] = itp_smult[1] << 2;
  assign itp_smult[5] = itp_step_x5;
  assign itp_smult[6] = itp_smult[3] << 1;
  assign itp_smult[7] = itp_step_x7;
  assign itp_smult[8] = itp_smult[1] << 3;

  assign itp_zmult[0] = {MULT_W{1'b0}};
  assign itp_zmult[1] = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_zone_step};
  assign itp_zmult[2] = itp_zmult[1] << 1;
  assign itp_zmult[3] = itp_zone_step_x3;
  assign itp_zmult[4] = itp_zmult[1] << 2;
  assign itp_zmult[5] = itp_zone_step_x5;
  assign itp_zmult[6] = itp_zmult[3] << 1;
  assign itp_zmult[7] = itp_zone_step_x7;

  // Step in use, as the checker sees it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUS_STEP_W-1:0] itp_step_use = itp_start ? itp_zone_step : itp_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Instants and the count n. We compute them for both steps and select
  // afterwards, so that the start decode and its fan-out never sit in front
  // of an adder.
  wire [INST_W-1:0] itp_inst_s[0:7];
  wire [INST_W-1:0] itp_inst_z[0:7];
  wire [6:0] itp_inside_s;
  wire [6:0] itp_inside_z;
  wire [7:1] itp_last_s;
  wire [7:1] itp_last_z;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_inst_sz
      assign itp_inst_s[k] = {{(INST_W - OUS_PHASE_W) {1'b0}}, itp_phase} + {1'b0, itp_smult[k]};
      assign itp_inst_z[k] = {{(INST_W - OUS_PHASE_W) {1'b0}}, itp_phase} + {1'b0, itp_zmult[k]};
    end
    for (k = 0; k < 7; k = k + 1) begin : g_inside
      assign itp_inside_s[k] = ~(|itp_inst_s[k][INST_W-1:OUS_PHASE_W]);
      assign itp_inside_z[k] = ~(|itp_inst_z[k][INST_W-1:OUS_PHASE_W]);
    end
    for (k = 1; k < 7; k = k + 1) begin : g_last
      assign itp_last_s[k] = itp_inside_s[k-1] & ~itp_inside_s[k];
      assign itp_last_z[k] = itp_inside_z[k-1] & ~itp_inside_z[k];
    end
  endgenerate

  // T is at least 8/7 sample, so c_7 is never inside the beat
  assign itp_last_s[7] = itp_inside_s[6];
  assign itp_last_z[7] = itp_inside_z[6];

  wire [7:1] itp_last = itp_start ? itp_last_z : itp_last_s;
  wire [INST_W-1:0] itp_inst[0:6];

  generate
    for (k = 0; k < 7; k = k + 1) begin : g_inst
      assign itp_inst[k] = itp_start ? itp_inst_z[k] : itp_inst_s[k];
    end
  endgenerate

  reg [OUS_CNT_W-1:0] itp_count;
  always @(*) begin
    itp_count = {OUS_CNT_W{1'b0}};
    for (j = 1; j < 8; j = j + 1) begin
      if (itp_last[j]) itp_count = itp_count | j[OUS_CNT_W-1:0];
    end
  end

  // Adjustment and carry in use, as the checker sees them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUS_ADJ_W-1:0] itp_adj_use = (itp_apply | itp_handoff) ? itp_loop_adj : {OUS_ADJ_W{1'b0}};
  wire [OUS_CARRY_W-1:0] itp_carry_use = itp_steer ? itp_carry : {OUS_CARRY_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  // P + A + C in carry-save form for an active beat after the start, with A
  // already zero unless the epoch matched. The hold flag is the only select.
  wire [SUM_W-1:0] itp_adj_ext = {{ADJ_EXT_W{itp_loop_adj[OUS_ADJ_W-1]}}, itp_loop_adj};
  wire [SUM_W-1:0] itp_carry_ext = {{CARRY_EXT_W{itp_carry[OUS_CARRY_W-1]}}, itp_carry};
  wire [SUM_W-1:0] itp_phase_ext = {{(SUM_W - OUS_PHASE_W) {1'b0}}, itp_phase};
  wire [2*SUM_W-1:0] itp_base_all = csa(itp_phase_ext, itp_adj_ext, itp_carry_ext);
  wire [2*SUM_W-1:0] itp_base_steer = csa(itp_phase_ext, {SUM_W{1'b0}}, itp_carry_ext);
  wire [2*SUM_W-1:0] itp_base_cs = lad_hold ? itp_base_steer : itp_base_all;

  // Candidates V_j and W_j for every count j
  wire [2*SUM_W-1:0] itp_rk_cs[1:8];
  wire [SUM_W-1:0] itp_vsum[1:7];
  wire [SUM_W-1:0] itp_wsum[1:7];

  generate
    for (k = 1; k <= 8; k = k + 1) begin : g_rk
      assign itp_rk_cs[k] = csa(
          itp_base_cs[SUM_W-1:0],
          itp_base_cs[2*SUM_W-1:SUM_W],
          {
            {(SUM_W - MULT_W) {1'b0}}, itp_smult[k]
          }
      );
    end
    for (k = 1; k < 8; k = k + 1) begin : g_vw
      wire [2*SUM_W-1:0] itp_v_cs = csa(
          itp_rk_cs[k][SUM_W-1:0], itp_rk_cs[k][2*SUM_W-1:SUM_W], V_OFFSET
      );
      wire [2*SUM_W-1:0] itp_w_cs = csa(
          itp_rk_cs[k+1][SUM_W-1:0], itp_rk_cs[k+1][2*SUM_W-1:SUM_W], W_OFFSET
      );
      assign itp_vsum[k] = add_split(itp_v_cs[SUM_W-1:0], itp_v_cs[2*SUM_W-1:SUM_W]);
      assign itp_wsum[k] = add_split(itp_w_cs[SUM_W-1:0], itp_w_cs[2*SUM_W-1:SUM_W]);
    end
  endgenerate

  // Clamp outcome of every candidate. The candidates hold only on active
  // beats after the start. Every other beat has A = C = 0 and c_n - 8 below
  // the clamp, so its P_next is c_n - 8 from the instants of its own step
  // and its C_next is 0.
  wire itp_idle = ~itp_steer & ~itp_start;
  wire [7:1] itp_last_run = itp_last_s & {7{itp_steer}};
  wire [7:1] itp_pick_v;
  wire [7:1] itp_pick_clamp;
  wire [7:1] itp_pick_cv;
  wire [7:1] itp_pick_cw;
  wire [7:1] itp_pick_min;
  wire [7:1] itp_pick_max;
  wire [7:1] itp_pick_idle = itp_last_s & {7{itp_idle}};
  wire [7:1] itp_pick_zone = itp_last_z & {7{itp_start}};

  generate
    for (k = 1; k < 8; k = k + 1) begin : g_outcome
      wire [SUM_W-OUS_CARRY_W:0] v_top = itp_vsum[k][SUM_W-1:OUS_CARRY_W-1];
      wire [SUM_W-OUS_CARRY_W:0] w_top = itp_wsum[k][SUM_W-1:OUS_CARRY_W-1];
      wire v_neg = itp_vsum[k][SUM_W-1];
      wire w_pos = ~itp_wsum[k][SUM_W-1];
      wire v_ovf = ~(&v_top);
      wire w_ovf = |w_top;

      assign itp_pick_v[k] = itp_last_run[k] & ~v_neg & ~w_pos;
      assign itp_pick_clamp[k] = itp_last_run[k] & ~v_neg & w_pos;
      assign itp_pick_cv[k] = itp_last_run[k] & v_neg & ~v_ovf;
      assign itp_pick_cw[k] = itp_last_run[k] & ~v_neg & w_pos & ~w_ovf;
      assign itp_pick_min[k] = itp_last_run[k] & v_neg & v_ovf;
      assign itp_pick_max[k] = itp_last_run[k] & ~v_neg & w_pos & w_ovf;
    end
  endgenerate

  // Next phase and carry, selected by n and the clamp outcome at once.
  // P_next is 0, U or V, and C_next is sat_26(V), sat_26(W) or 0.
  wire [OUS_PHASE_W-1:0] itp_clamp = CLAMP_BASE - {{(OUS_PHASE_W - OUS_STEP_W) {1'b0}}, itp_step};
  reg  [OUS_PHASE_W-1:0] itp_phase_next;
  reg  [OUS_CARRY_W-1:0] itp_carry_next;

  always @(*) begin
    itp_phase_next = {OUS_PHASE_W{|itp_pick_clamp}} & itp_clamp;
    itp_carry_next = ({OUS_CARRY_W{|itp_pick_min}} & CARRY_MIN) |
        ({OUS_CARRY_W{|itp_pick_max}} & CARRY_MAX);
    for (j = 1; j < 8; j = j + 1) begin
      itp_phase_next = itp_phase_next |
          ({OUS_PHASE_W{itp_pick_v[j]}} & itp_vsum[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_idle[j]}} & itp_inst_s[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_zone[j]}} & itp_inst_z[j][OUS_PHASE_W-1:0]);
      itp_carry_next = itp_carry_next |
          ({OUS_CARRY_W{itp_pick_cv[j]}} & itp_vsum[j][OUS_CARRY_W-1:0]) |
          ({OUS_CARRY_W{itp_pick_cw[j]}} & itp_wsum[j][OUS_CARRY_W-1:0]);
    end
  end

  // Step update
  wire [OUS_STEP_W-1:0] itp_step_sum = itp_step +
                                       {{(OUS_STEP_W - OUS_DSTEP_W) {itp_loop_dstep[OUS_DSTEP_W-1]}},
                                        itp_loop_dstep};

  // The clamp tests are the signs of S + dS - MIN and S + dS - MAX - 1, with
  // the constants taken off dS on arrival, so no compare follows the add.
  wire [SUM_W-1:0] itp_step_wide = {{(SUM_W - OUS_STEP_W) {1'b0}}, itp_step};
  wire [SUM_W-1:0] itp_step_below = add_split(itp_step_wide, itp_loop_below);
  wire [SUM_W-1:0] itp_step_above = add_split(itp_step_wide, itp_loop_above);
  wire itp_sum_low = itp_step_below[SUM_W-1];
  wire itp_sum_high = ~itp_step_above[SUM_W-1];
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
    end else if (itp_start) begin
      itp_step <= itp_zone_step;
      itp_step_x3 <= itp_zone_step_x3;
      itp_step_x5 <= itp_zone_step_x5;
      itp_step_x7 <= itp_zone_step_x7;
      itp_step_sat <= itp_zone_sat;
    end else if (itp_handoff) begin
      itp_step <= itp_acq_step;
      itp_step_x3 <= itp_acq_step_x3;
      itp_step_x5 <= itp_acq_step_x5;
      itp_step_x7 <= itp_acq_step_x7;
      itp_step_sat <= 1'b0;
    end else if (itp_apply && itp_sum_low) begin
      itp_step <= OUS_STEP_MIN;
      itp_step_x3 <= STEP_MIN_X3;
      itp_step_x5 <= STEP_MIN_X5;
      itp_step_x7 <= STEP_MIN_X7;
      itp_step_sat <= 1'b1;
    end else if (itp_apply && itp_sum_high) begin
      itp_step <= OUS_STEP_MAX;
      itp_step_x3 <= STEP_MAX_X3;
      itp_step_x5 <= STEP_MAX_X5;
      itp_step_x7 <= STEP_MAX_X7;
      itp_step_sat <= 1'b1;
    end else if (itp_apply) begin
      itp_step <= itp_step_sum;
      itp_step_x3 <= itp_step_x3 + itp_dstep_x3;
      itp_step_x5 <= itp_step_x5 + itp_dstep_x5;
      itp_step_x7 <= itp_step_x7 + itp_dstep_x7;
      itp_step_sat <= 1'b0;
    end else begin
      itp_step_sat <= 1'b0;
    end
  end

  // Phase, carry and epoch. The beat after a hand-off is the zero-phase
  // start and carries the next epoch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_phase <= {OUS_PHASE_W{1'b0}};
      itp_carry <= {OUS_CARRY_W{1'b0}};
      itp_epoch <= {OUS_EPOCH_W{1'b0}};
      itp_start_phase <= {OUS_PHASE_W{1'b0}};
    end else begin
      itp_epoch <= itp_beat_epoch + {{(OUS_EPOCH_W - 1) {1'b0}}, itp_handoff};
      itp_phase <= itp_phase_next;
      itp_carry <= itp_carry_next;
      if (itp_start) itp_start_phase <= itp_phase;
    end
  end

  // Instants of the beat, slots past n cleared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_cnt_s1 <= {OUS_CNT_W{1'b0}};
      itp_lane_s1 <= {LANE_BUS_W{1'b0}};
      itp_mu_s1 <= {MU_BUS_W{1'b0}};
      itp_sf_s1 <= {OUS_SF_W{1'b0}};
      itp_hold_s1 <= 1'b0;
      itp_epoch_s1 <= {OUS_EPOCH_W{1'b0}};
      itp_release_s1 <= 1'b0;
    end else begin
      itp_cnt_s1 <= itp_count;
      for (j = 0; j < OUS_SLOTS; j = j + 1) begin
        if (j < itp_count) begin
          itp_lane_s1[j*OUS_LANE_W+:OUS_LANE_W] <= itp_inst[j][OUS_PHASE_W-1:OUS_FRAC_W];
          itp_mu_s1[j*OUS_MU_W+:OUS_MU_W] <= itp_inst[j][OUS_FRAC_W-1:MU_LSB];
        end else begin
          itp_lane_s1[j*OUS_LANE_W+:OUS_LANE_W] <= {OUS_LANE_W{1'b0}};
          itp_mu_s1[j*OUS_MU_W+:OUS_MU_W] <= {OUS_MU_W{1'b0}};
        end
      end
      itp_sf_s1 <= lad_sf;
      itp_hold_s1 <= lad_hold;
      itp_epoch_s1 <= itp_beat_epoch;
      itp_release_s1 <= itp_release_q;
    end
  end

endmodule
