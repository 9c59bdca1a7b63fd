// Timing NCO. Every cycle we take the beat on lad_* and find its instants
// P + j*T, their count and the phase of the next beat in one cycle. The
// multiples of S and of the zone step are registers, and the adjustment
// arrives a cycle ahead with the beat length already taken off, so every
// candidate phase V_j = P + j*T - 8 + A is one carry-save level and one
// add, and the beat flags only pick among finished sums. A negative V adds
// one instant and moves the phase on by T. On the hand-off the jump comes
// with copies offset by +S_a and -S_a, and the signs pick the one in range.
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
    itp_wrap,
    itp_wrap_valid,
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
  // samples either way, so 28 bits hold it
  localparam integer SUM_W = OUS_PHASE_W + 3;
  localparam integer LOW_W = SUM_W / 2;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer MULT_W = OUS_STEP_W + 3;
  localparam integer INST_W = MULT_W + 1;
  localparam integer LIMIT_W = OUS_STEP_W + 1;
  localparam integer DSTEP_X_W = OUS_DSTEP_W + 3;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer MU_LSB = OUS_FRAC_W - OUS_MU_W;
  localparam integer ADJ_EXT_W = SUM_W - OUS_ADJ_W;
  localparam integer SAT_EXT_W = SUM_W - OUS_ADJ_SAT_W;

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
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the limit and its enable are read
  input wire [31:0] cfg_freq_lim;
  /* verilator lint_on UNUSEDSIGNAL */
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
  output reg [1:0] itp_wrap_s1;
  output wire [1:0] itp_wrap;
  output wire itp_wrap_valid;
  output reg [OUS_PHASE_W-1:0] itp_start_phase;
  output reg [OUS_STEP_W-1:0] itp_step;
  output reg itp_step_sat;
  output reg itp_freq_lim;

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

  // Carry out of a phase-wide add, as a parallel-prefix tree. The count
  // and the signs that steer the selects come from these carries, so the
  // selects are ready long before the sums that they pick.
  function carry_out;
    input [OUS_PHASE_W-1:0] a;
    input [OUS_PHASE_W-1:0] b;
    reg [OUS_PHASE_W-1:0] generate_bits;
    reg [OUS_PHASE_W-1:0] propagate_bits;
    integer level;
    integer bit_index;
    begin
      generate_bits  = a & b;
      propagate_bits = a | b;
      for (level = 1; level < OUS_PHASE_W; level = level * 2) begin
        for (bit_index = OUS_PHASE_W - 1; bit_index >= level; bit_index = bit_index - 1) begin
          generate_bits[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-level]);
          propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-level];
        end
      end
      carry_out = generate_bits[OUS_PHASE_W-1];
    end
  endfunction

  // Sign of a carry-save pair, with the carry into the top bit from the
  // same kind of tree
  function sign_of;
    input [2*SUM_W-1:0] saved;
    reg [SUM_W-2:0] generate_bits;
    reg [SUM_W-2:0] propagate_bits;
    integer level;
    integer bit_index;
    begin
      generate_bits  = saved[SUM_W-2:0] & saved[2*SUM_W-2:SUM_W];
      propagate_bits = saved[SUM_W-2:0] | saved[2*SUM_W-2:SUM_W];
      for (level = 1; level < SUM_W - 1; level = level * 2) begin
        for (bit_index = SUM_W - 2; bit_index >= level; bit_index = bit_index - 1) begin
          generate_bits[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-level]);
          propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-level];
        end
      end
      sign_of = saved[SUM_W-1] ^ saved[2*SUM_W-1] ^ generate_bits[SUM_W-2];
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

  // Loop result or jump, registered on arrival. On a hand-off the copies
  // give V + S_a, V - S_a, V + S_a - 8 and V + 1, the last two for their
  // signs only.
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

  // Tracking reference S_0 and the frequency limit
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

  // Beat decode. A zone-error beat is no start, and A and dS act only on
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
  // An adjustment that fails it is zeroed here. The registers hold A minus
  // the beat length, and on a hand-off also J + S_a and J - S_a, so that
  // the candidates of the beat need no further constant.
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
      itp_adj_up <= itp_jump_wide + itp_acq_step_wide - BEAT_LEN;
      itp_adj_down <= itp_jump_wide - itp_acq_step_wide - BEAT_LEN;
      itp_adj_late <= itp_jump_wide + itp_acq_step_wide - (BEAT_LEN << 1);
      itp_adj_fit <= itp_jump_wide - BEAT_LEN + SAMPLE;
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

  // Multiples of S and of the zone step, T_0 to T_7
  wire [MULT_W-1:0] itp_smult[0:7];
  wire [MULT_W-1:0] itp_zmult[0:7];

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

  // Step in use, as the checker sees it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUS_STEP_W-1:0] itp_step_use = itp_start ? itp_zone_step : itp_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Instants and the count n_0. We compute them for both steps and select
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
      assign itp_inside_s[k] = ~(|itp_smult[k][MULT_W-1:OUS_PHASE_W]) & ~carry_out(
          itp_phase, itp_smult[k][OUS_PHASE_W-1:0]
      );
      assign itp_inside_z[k] = ~(|itp_zmult[k][MULT_W-1:OUS_PHASE_W]) & ~carry_out(
          itp_phase, itp_zmult[k][OUS_PHASE_W-1:0]
      );
    end
    for (k = 1; k < 7; k = k + 1) begin : g_last
      assign itp_last_s[k] = itp_inside_s[k-1] & ~itp_inside_s[k];
      assign itp_last_z[k] = itp_inside_z[k-1] & ~itp_inside_z[k];
    end
  endgenerate

  // T is above 8/7 sample, so c_7 is never inside the beat
  assign itp_last_s[7] = itp_inside_s[6];
  assign itp_last_z[7] = itp_inside_z[6];

  // Candidates for every count j: V_j = c_j - 8 + A, and on the hand-off
  // V_j + S_a and V_j - S_a, with the signs of V_j, V_j + S_a - 8 and
  // V_j + 1
  wire [SUM_W-1:0] itp_phase_wide = {{(SUM_W - OUS_PHASE_W) {1'b0}}, itp_phase};
  wire [SUM_W-1:0] itp_vsum[1:7];
  wire [SUM_W-1:0] itp_vsum_up[1:7];
  wire [SUM_W-1:0] itp_vsum_down[1:7];
  wire [7:1] itp_v_neg;
  wire [7:1] itp_v_early;
  wire [6:1] itp_v_far;

  generate
    for (k = 1; k < 8; k = k + 1) begin : g_cand
      wire [  SUM_W-1:0] mult = {{(SUM_W - MULT_W) {1'b0}}, itp_smult[k]};
      wire [2*SUM_W-1:0] saved = csa(itp_phase_wide, mult, itp_adj_base);
      wire [2*SUM_W-1:0] saved_up = csa(itp_phase_wide, mult, itp_adj_up);
      wire [2*SUM_W-1:0] saved_down = csa(itp_phase_wide, mult, itp_adj_down);
      wire [2*SUM_W-1:0] saved_late = csa(itp_phase_wide, mult, itp_adj_late);

      assign itp_vsum[k] = add_split(saved[SUM_W-1:0], saved[2*SUM_W-1:SUM_W]);
      assign itp_vsum_up[k] = add_split(saved_up[SUM_W-1:0], saved_up[2*SUM_W-1:SUM_W]);
      assign itp_vsum_down[k] = add_split(saved_down[SUM_W-1:0], saved_down[2*SUM_W-1:SUM_W]);
      assign itp_v_neg[k] = sign_of(saved);
      assign itp_v_early[k] = sign_of(saved_late);

      if (k < 7) begin : g_far
        wire [2*SUM_W-1:0] saved_fit = csa(itp_phase_wide, mult, itp_adj_fit);

        assign itp_v_far[k] = sign_of(saved_fit);
      end
    end
  endgenerate

  // The moved instant of a hand-off with V < 0 lies at 8 + V, in lane 6 or
  // 7. It gets a slot if it is later than the lane of the last regular
  // instant, which for that lane at 6 means V >= -1, and the beat has room.
  wire [7:1] itp_lane_free;

  generate
    for (k = 1; k < 7; k = k + 1) begin : g_lane_free
      wire [OUS_LANE_W-1:0] lane = itp_inst_s[k-1][OUS_PHASE_W-1:OUS_FRAC_W];

      assign itp_lane_free[k] = (lane < LANE_6) | ((lane == LANE_6) & ~itp_v_far[k]);
    end
  endgenerate

  assign itp_lane_free[7] = 1'b0;

  // Outcome of the beat. A start beat, a beat that is not active and a
  // held beat have A = 0, so their next phase is c_(n_0) - 8, which is the
  // low part of the instant. On a tracking beat a negative V_(n_0) adds the
  // instant c_(n_0) + A, always in lane 7, and takes V_(n_0 + 1) = V + T.
  // The hand-off takes V, V - S_a (m = -1) or V + S_a, the last with the
  // moved instant as one more slot or with m = +1.
  wire itp_plain = itp_steer & ~lad_hold & ~itp_handoff;
  wire itp_idle = ~itp_steer | lad_hold;
  wire [7:1] itp_pick_zone = itp_last_z & {7{itp_start}};
  wire [7:1] itp_pick_idle = itp_last_s & {7{itp_idle & ~itp_start}};
  wire [7:1] itp_loop_extra = itp_last_s & itp_v_neg & {1'b0, {6{itp_plain}}};
  wire [7:1] itp_pick_v = itp_last_s & ~itp_loop_extra & {7{itp_plain}};
  wire [7:1] itp_jump_last = itp_last_s & {7{itp_handoff}};
  wire [7:1] itp_jump_keep = itp_jump_last & ~itp_v_neg & itp_v_early;
  wire [7:1] itp_jump_down = itp_jump_last & ~itp_v_neg & ~itp_v_early;
  wire [7:1] itp_jump_extra = itp_jump_last & itp_v_neg & itp_lane_free;
  wire [7:1] itp_jump_up = itp_jump_last & itp_v_neg & ~itp_lane_free;
  wire [7:1] itp_extra = itp_loop_extra | itp_jump_extra;

  reg [OUS_PHASE_W-1:0] itp_phase_next;
  reg [OUS_CNT_W-1:0] itp_count;

  always @(*) begin
    itp_phase_next = {OUS_PHASE_W{1'b0}};
    itp_count = {OUS_CNT_W{1'b0}};
    for (j = 1; j < 8; j = j + 1) begin
      itp_phase_next = itp_phase_next |
          ({OUS_PHASE_W{itp_pick_zone[j]}} & itp_inst_z[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_idle[j]}} & itp_inst_s[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_pick_v[j] | itp_jump_keep[j]}} & itp_vsum[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_jump_up[j] | itp_jump_extra[j]}} & itp_vsum_up[j][OUS_PHASE_W-1:0]) |
          ({OUS_PHASE_W{itp_jump_down[j]}} & itp_vsum_down[j][OUS_PHASE_W-1:0]);
      if (j < 7) begin
        itp_phase_next = itp_phase_next |
            ({OUS_PHASE_W{itp_loop_extra[j]}} & itp_vsum[j+1][OUS_PHASE_W-1:0]);
        if (itp_extra[j]) itp_count = itp_count | (j[OUS_CNT_W-1:0] + 1'b1);
      end
      if ((itp_start ? itp_last_z[j] : itp_last_s[j]) && !itp_extra[j]) begin
        itp_count = itp_count | j[OUS_CNT_W-1:0];
      end
    end
  end

  // m of the hand-off, for the baud index and for ACQ_STEP in this cycle
  assign itp_wrap = (|itp_jump_up) ? 2'b01 : (|itp_jump_down) ? 2'b11 : 2'b00;
  assign itp_wrap_valid = itp_handoff;

  // Adjustment in use, as the checker sees it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] itp_adj_use = (itp_apply | itp_handoff) ? itp_adj_base + BEAT_LEN :
      {SUM_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracking reference and limit. The start beat captures L with the other
  // zone fields, and S_0 follows every load of S other than a loop update.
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

  // S_0 - L and S_0 + L are registered a cycle after a load, the bounds
  // taken into the legal range a cycle later and their multiples a cycle
  // after that. The first loop result after a start or a hand-off reaches
  // the NCO nine beats later, so all of them are settled long before any
  // update reads them.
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

  // Step update. X = S + dS is tested against S_0 - L, S_0 + L and the
  // legal range as the signs of sums whose constants were taken off dS on
  // arrival, so no compare follows the add.
  wire [OUS_STEP_W-1:0] itp_step_sum = itp_step +
                                       {{(OUS_STEP_W - OUS_DSTEP_W) {itp_loop_dstep[OUS_DSTEP_W-1]}},
                                        itp_loop_dstep};
  wire [SUM_W-1:0] itp_step_wide = {{(SUM_W - OUS_STEP_W) {1'b0}}, itp_step};
  wire [SUM_W-1:0] itp_step_below_min = add_split(itp_step_wide, itp_loop_below_min);
  wire [SUM_W-1:0] itp_step_above_max = add_split(itp_step_wide, itp_loop_above_max);
  wire [SUM_W-1:0] itp_step_below_ref = add_split(itp_step_wide, itp_loop_below_ref);
  wire [SUM_W-1:0] itp_step_above_ref = add_split(itp_step_wide, itp_loop_above_ref);
  wire itp_sum_low = itp_step_below_min[SUM_W-1];
  wire itp_sum_high = ~itp_step_above_max[SUM_W-1];
  wire itp_lim_low = itp_limit_en & itp_step_below_ref[SUM_W-1];
  wire itp_lim_high = itp_limit_en & ~itp_step_above_ref[SUM_W-1];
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

  // Phase and epoch. The beat after a hand-off is the zero-phase start and
  // carries the next epoch.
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

  // Instants of the beat, the extra one in the slot after the regular
  // ones, and slots past n cleared
  wire [6:0] itp_inside = itp_start ? itp_inside_z : itp_inside_s;
  wire [INST_W-1:0] itp_inst[0:6];

  generate
    for (k = 0; k < 7; k = k + 1) begin : g_inst
      assign itp_inst[k] = itp_start ? itp_inst_z[k] : itp_inst_s[k];
    end
  endgenerate

  wire [LANE_BUS_W-1:0] itp_lane_next;
  wire [  MU_BUS_W-1:0] itp_mu_next;

  // Slot k takes the extra instant only when n_0 = k, so its lane and mu
  // come straight from V_k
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
      itp_wrap_s1 <= 2'b00;
    end else begin
      itp_cnt_s1 <= itp_count;
      itp_lane_s1 <= itp_lane_next;
      itp_mu_s1 <= itp_mu_next;
      itp_sf_s1 <= lad_sf;
      itp_hold_s1 <= lad_hold;
      itp_epoch_s1 <= itp_beat_epoch;
      itp_release_s1 <= itp_release_q;
      itp_wrap_s1 <= itp_wrap;
    end
  end

endmodule
