// Timing NCO. Every cycle we take the beat on lad_* and find its instants
// P + j*T, the count n of those inside the beat and the phase of the next
// beat, all in one cycle. The multiples of the step are registered from the
// previous step, and the adjustment and carry are folded into carry-save
// form first, so the loop is one carry-save level, one carry-propagate add
// and a select.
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
    itp_cnt_s1,
    itp_lane_s1,
    itp_mu_s1,
    itp_sf_s1,
    itp_hold_s1,
    itp_epoch_s1,
    itp_step,
    itp_step_sat
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = OUS_PHASE_W + 5;
  localparam integer MULT_W = OUS_STEP_W + 3;
  localparam integer INST_W = MULT_W + 1;
  localparam integer STEP_SUM_W = OUS_STEP_W + 2;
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
  output reg [OUS_CNT_W-1:0] itp_cnt_s1;
  output reg [LANE_BUS_W-1:0] itp_lane_s1;
  output reg [MU_BUS_W-1:0] itp_mu_s1;
  output reg [OUS_SF_W-1:0] itp_sf_s1;
  output reg itp_hold_s1;
  output reg [OUS_EPOCH_W-1:0] itp_epoch_s1;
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
  reg itp_loop_valid;
  reg [OUS_ADJ_W-1:0] itp_loop_adj;
  reg [OUS_DSTEP_W-1:0] itp_loop_dstep;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x3;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x5;
  reg [DSTEP_X_W-1:0] itp_loop_dstep_x7;
  reg [OUS_EPOCH_W-1:0] itp_loop_epoch;

  // Clamped zone step and loop result
  wire itp_cfg_low = cfg_step < OUS_STEP_MIN;
  wire itp_cfg_high = cfg_step > OUS_STEP_MAX;
  wire [OUS_STEP_W-1:0] itp_cfg_step = itp_cfg_low ? OUS_STEP_MIN :
                                        itp_cfg_high ? OUS_STEP_MAX : cfg_step;
  wire [MULT_W-1:0] itp_cfg_step_ext = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_cfg_step};
  wire [DSTEP_X_W-1:0] itp_dstep_ext = {
    {(DSTEP_X_W - OUS_DSTEP_W) {tl_loop_dstep[OUS_DSTEP_W-1]}}, tl_loop_dstep
  };

  // The zone-step registers stay out of reset and follow cfg_step through
  // it, so that a start beat in the first cycle after reset finds them set.
  always @(posedge clk) begin
    itp_zone_step <= itp_cfg_step;
    itp_zone_step_x3 <= TIMES_3 * itp_cfg_step_ext;
    itp_zone_step_x5 <= TIMES_5 * itp_cfg_step_ext;
    itp_zone_step_x7 <= TIMES_7 * itp_cfg_step_ext;
    itp_zone_sat <= itp_cfg_low | itp_cfg_high;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_loop_valid <= 1'b0;
      itp_loop_adj <= {OUS_ADJ_W{1'b0}};
      itp_loop_dstep <= {OUS_DSTEP_W{1'b0}};
      itp_loop_dstep_x3 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x5 <= {DSTEP_X_W{1'b0}};
      itp_loop_dstep_x7 <= {DSTEP_X_W{1'b0}};
      itp_loop_epoch <= {OUS_EPOCH_W{1'b0}};
    end else begin
      itp_loop_valid <= tl_loop_valid;
      itp_loop_adj <= tl_loop_adj;
      itp_loop_dstep <= tl_loop_dstep;
      itp_loop_dstep_x3 <= DSTEP_TIMES_3 * itp_dstep_ext;
      itp_loop_dstep_x5 <= DSTEP_TIMES_5 * itp_dstep_ext;
      itp_loop_dstep_x7 <= DSTEP_TIMES_7 * itp_dstep_ext;
      itp_loop_epoch <= tl_loop_epoch;
    end
  end

  // Beat decode. A zone-error beat is no start, and A, dS and C act only on
  // active beats after the start beat.
  wire itp_start = lad_sf[OUS_SF_START] & ~lad_sf[OUS_SF_ZERR];
  wire itp_steer = lad_sf[OUS_SF_ACTIVE] & ~itp_start;
  wire [OUS_EPOCH_W-1:0] itp_beat_epoch = itp_epoch + {{(OUS_EPOCH_W - 1) {1'b0}}, itp_start};
  wire itp_apply = itp_loop_valid & (itp_loop_epoch == itp_beat_epoch) & ~lad_hold & itp_steer;

  // Step multiples in use, T_0 to T_8
  wire [MULT_W-1:0] itp_mult[0:8];
  wire [OUS_STEP_W-1:0] itp_step_use = itp_start ? itp_zone_step : itp_step;

  assign itp_mult[0] = {MULT_W{1'b0}};
  assign itp_mult[1] = {{(MULT_W - OUS_STEP_W) {1'b0}}, itp_step_use};
  assign itp_mult[2] = itp_mult[1] << 1;
  assign itp_mult[3] = itp_start ? itp_zone_step_x3 : itp_step_x3;
  assign itp_mult[4] = itp_mult[1] << 2;
  assign itp_mult[5] = itp_start ? itp_zone_step_x5 : itp_step_x5;
  assign itp_mult[6] = itp_mult[3] << 1;
  assign itp_mult[7] = itp_start ? itp_zone_step_x7 : itp_step_x7;
  assign itp_mult[8] = itp_mult[1] << 3;

  // Instants and the count n
  wire [INST_W-1:0] itp_inst[0:6];
  wire [6:0] itp_inside;
  wire [7:1] itp_last;

  generate
    for (k = 0; k < 7; k = k + 1) begin : g_inst
      assign itp_inst[k]   = {{(INST_W - OUS_PHASE_W) {1'b0}}, itp_phase} + {1'b0, itp_mult[k]};
      assign itp_inside[k] = ~(|itp_inst[k][INST_W-1:OUS_PHASE_W]);
    end
    for (k = 1; k < 7; k = k + 1) begin : g_last
      assign itp_last[k] = itp_inside[k-1] & ~itp_inside[k];
    end
  endgenerate

  // T is at least 8/7 sample, so c_7 is never inside the beat
  assign itp_last[7] = itp_inside[6];

  reg [OUS_CNT_W-1:0] itp_count;
  always @(*) begin
    itp_count = {OUS_CNT_W{1'b0}};
    for (j = 1; j < 8; j = j + 1) begin
      if (itp_last[j]) itp_count = itp_count | j[OUS_CNT_W-1:0];
    end
  end

  // Adjustment and carry in use
  wire [OUS_ADJ_W-1:0] itp_adj_use = itp_apply ? itp_loop_adj : {OUS_ADJ_W{1'b0}};
  wire [OUS_CARRY_W-1:0] itp_carry_use = itp_steer ? itp_carry : {OUS_CARRY_W{1'b0}};
  wire [SUM_W-1:0] itp_adj_ext = {{ADJ_EXT_W{itp_adj_use[OUS_ADJ_W-1]}}, itp_adj_use};
  wire [SUM_W-1:0] itp_carry_ext = {{CARRY_EXT_W{itp_carry_use[OUS_CARRY_W-1]}}, itp_carry_use};
  wire [SUM_W-1:0] itp_phase_ext = {{(SUM_W - OUS_PHASE_W) {1'b0}}, itp_phase};

  // Candidates V_j and W_j for every count j
  wire [2*SUM_W-1:0] itp_base_cs = csa(itp_phase_ext, itp_adj_ext, itp_carry_ext);
  wire [2*SUM_W-1:0] itp_rk_cs[1:8];
  wire [SUM_W-1:0] itp_vsum[1:7];
  wire [SUM_W-1:0] itp_wsum[1:7];

  generate
    for (k = 1; k <= 8; k = k + 1) begin : g_rk
      assign itp_rk_cs[k] = csa(
          itp_base_cs[SUM_W-1:0],
          itp_base_cs[2*SUM_W-1:SUM_W],
          {
            {(SUM_W - MULT_W) {1'b0}}, itp_mult[k]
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
      assign itp_vsum[k] = itp_v_cs[SUM_W-1:0] + itp_v_cs[2*SUM_W-1:SUM_W];
      assign itp_wsum[k] = itp_w_cs[SUM_W-1:0] + itp_w_cs[2*SUM_W-1:SUM_W];
    end
  endgenerate

  // Select by n, then clamp
  reg [SUM_W-1:0] itp_v;
  reg [SUM_W-1:0] itp_w;
  always @(*) begin
    itp_v = {SUM_W{1'b0}};
    itp_w = {SUM_W{1'b0}};
    for (j = 1; j < 8; j = j + 1) begin
      itp_v = itp_v | ({SUM_W{itp_last[j]}} & itp_vsum[j]);
      itp_w = itp_w | ({SUM_W{itp_last[j]}} & itp_wsum[j]);
    end
  end

  wire itp_v_neg = itp_v[SUM_W-1];
  wire itp_w_pos = ~itp_w[SUM_W-1];
  wire [OUS_PHASE_W-1:0] itp_clamp = CLAMP_BASE - {{(OUS_PHASE_W - OUS_STEP_W) {1'b0}}, itp_step_use};
  wire [SUM_W-1:0] itp_excess = itp_v_neg ? itp_v : itp_w;
  wire itp_excess_ovf = ~(&itp_excess[SUM_W-1:OUS_CARRY_W-1]) & (|itp_excess[SUM_W-1:OUS_CARRY_W-1]);
  wire [OUS_CARRY_W-1:0] itp_excess_sat = !itp_excess_ovf ? itp_excess[OUS_CARRY_W-1:0] :
                                          itp_excess[SUM_W-1] ? CARRY_MIN : CARRY_MAX;

  wire [OUS_PHASE_W-1:0] itp_phase_next = itp_v_neg ? {OUS_PHASE_W{1'b0}} :
                                          itp_w_pos ? itp_clamp : itp_v[OUS_PHASE_W-1:0];
  wire [OUS_CARRY_W-1:0] itp_carry_next = (itp_v_neg | itp_w_pos) ? itp_excess_sat :
                                          {OUS_CARRY_W{1'b0}};

  // Step update
  wire [STEP_SUM_W-1:0] itp_step_sum = {2'b00, itp_step} +
                                       {{(STEP_SUM_W - OUS_DSTEP_W) {itp_loop_dstep[OUS_DSTEP_W-1]}},
                                        itp_loop_dstep};
  wire itp_sum_low = $signed(itp_step_sum) < $signed({2'b00, OUS_STEP_MIN});
  wire itp_sum_high = $signed(itp_step_sum) > $signed({2'b00, OUS_STEP_MAX});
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
      itp_step <= itp_step_sum[OUS_STEP_W-1:0];
      itp_step_x3 <= itp_step_x3 + itp_dstep_x3;
      itp_step_x5 <= itp_step_x5 + itp_dstep_x5;
      itp_step_x7 <= itp_step_x7 + itp_dstep_x7;
      itp_step_sat <= 1'b0;
    end else begin
      itp_step_sat <= 1'b0;
    end
  end

  // Phase, carry and epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_phase <= {OUS_PHASE_W{1'b0}};
      itp_carry <= {OUS_CARRY_W{1'b0}};
      itp_epoch <= {OUS_EPOCH_W{1'b0}};
    end else begin
      itp_epoch <= itp_beat_epoch;
      itp_phase <= itp_phase_next;
      itp_carry <= itp_carry_next;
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
    end
  end

endmodule
