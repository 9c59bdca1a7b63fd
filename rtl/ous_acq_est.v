// Estimates of acquisition: the phase rate r and the step estimate from the
// angle of D, the preamble phase from the angle of the phasor sum, and the
// mean position of the accepted blocks. The values the hand-off needs end
// in registers that a window loads and that hold until the next window
// ends, and each stage takes its zone fields when the start beat passes
// the matching point of the beat line, so two sectors close together never
// mix.
module ous_acq_est (
    clk,
    rst_n,
    acq_start_est,
    cfg_step,
    cfg_rstep,
    cfg_acq_win,
    cfg_acq_ref,
    acq_start_phase,
    bk_sp_valid,
    bk_block_sum,
    bk_blocks,
    bk_pairs,
    cd_sp_valid,
    cd_sp_angle,
    cd_d_valid,
    cd_d_angle,
    cd_d_mag,
    cd_d_shift,
    est_rate,
    est_rate_x,
    est_base,
    est_us16,
    est_rate_us,
    est_step,
    est_mag,
    est_blocks,
    est_pairs
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = OUS_ACQ_ANGLE_W;
  localparam integer CW = OUS_ACQ_CORDIC_W;
  localparam integer RW = OUS_ACQ_RATE_W;
  localparam integer MSUM_W = 11;
  localparam integer CNT_W = 7;
  localparam integer PAIR_W = 6;
  localparam integer CARRY = 6;
  localparam integer RN_W = 17;
  localparam integer PROD_W = MSUM_W + RN_W;
  localparam integer UBAR_W = 20;
  localparam integer TERM_W = 32;
  localparam integer SHIFT_W = 5;
  localparam integer LOW_W = 10;
  localparam integer STEP_PROD_W = OUS_STEP_W + RW + 1;
  localparam integer US_PROD_W = OUS_PHASE_W + OUS_RSTEP_W;
  localparam integer US_PART_W = OUS_PHASE_W + OUS_RSTEP_W / 3;
  localparam [STEP_PROD_W-1:0] STEP_ROUND = 1 << 23;
  localparam [TERM_W-1:0] PHASE_ROUND = 1 << 15;
  localparam [UBAR_W-1:0] UBAR_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire acq_start_est;
  input wire [OUS_STEP_W-1:0] cfg_step;
  input wire [OUS_RSTEP_W-1:0] cfg_rstep;
  /* verilator lint_off UNUSEDSIGNAL */
  // Settle, block and lag fields only
  input wire [31:0] cfg_acq_win;
  input wire [31:0] cfg_acq_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OUS_PHASE_W-1:0] acq_start_phase;
  input wire bk_sp_valid;
  input wire [MSUM_W-1:0] bk_block_sum;
  input wire [CNT_W-1:0] bk_blocks;
  input wire [PAIR_W-1:0] bk_pairs;
  input wire cd_sp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Four times the angle, modulo a turn
  input wire [AW-1:0] cd_sp_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cd_d_valid;
  input wire [AW-1:0] cd_d_angle;
  input wire [CW-1:0] cd_d_mag;
  input wire [SHIFT_W-1:0] cd_d_shift;
  output reg [RW-1:0] est_rate;
  output wire [4*TERM_W-1:0] est_rate_x;
  output reg [TERM_W-1:0] est_base;
  output wire [15:0] est_us16;
  output reg [TERM_W-1:0] est_rate_us;
  output reg [OUS_STEP_W-1:0] est_step;
  output reg [OUS_ACQ_MAG_W-1:0] est_mag;
  output reg [CNT_W-1:0] est_blocks;
  output reg [PAIR_W-1:0] est_pairs;

  integer j;

  // round(2^16 / L), L = 1 .. 15
  function [RN_W-1:0] lag_recip;
    input [3:0] lag;
    begin
      case (lag)
        4'd1: lag_recip = 17'd65536;
        4'd2: lag_recip = 17'd32768;
        4'd3: lag_recip = 17'd21845;
        4'd4: lag_recip = 17'd16384;
        4'd5: lag_recip = 17'd13107;
        4'd6: lag_recip = 17'd10923;
        4'd7: lag_recip = 17'd9362;
        4'd8: lag_recip = 17'd8192;
        4'd9: lag_recip = 17'd7282;
        4'd10: lag_recip = 17'd6554;
        4'd11: lag_recip = 17'd5958;
        4'd12: lag_recip = 17'd5461;
        4'd13: lag_recip = 17'd5041;
        4'd14: lag_recip = 17'd4681;
        4'd15: lag_recip = 17'd4369;
        default: lag_recip = 17'd65536;
      endcase
    end
  endfunction

  // round(2^16 / N), N = 1 .. 64
  function [RN_W-1:0] count_recip;
    input [CNT_W-1:0] count;
    begin
      case (count)
        7'd2: count_recip = 17'd32768;
        7'd3: count_recip = 17'd21845;
        7'd4: count_recip = 17'd16384;
        7'd5: count_recip = 17'd13107;
        7'd6: count_recip = 17'd10923;
        7'd7: count_recip = 17'd9362;
        7'd8: count_recip = 17'd8192;
        7'd9: count_recip = 17'd7282;
        7'd10: count_recip = 17'd6554;
        7'd11: count_recip = 17'd5958;
        7'd12: count_recip = 17'd5461;
        7'd13: count_recip = 17'd5041;
        7'd14: count_recip = 17'd4681;
        7'd15: count_recip = 17'd4369;
        7'd16: count_recip = 17'd4096;
        7'd17: count_recip = 17'd3855;
        7'd18: count_recip = 17'd3641;
        7'd19: count_recip = 17'd3449;
        7'd20: count_recip = 17'd3277;
        7'd21: count_recip = 17'd3121;
        7'd22: count_recip = 17'd2979;
        7'd23: count_recip = 17'd2849;
        7'd24: count_recip = 17'd2731;
        7'd25: count_recip = 17'd2621;
        7'd26: count_recip = 17'd2521;
        7'd27: count_recip = 17'd2427;
        7'd28: count_recip = 17'd2341;
        7'd29: count_recip = 17'd2260;
        7'd30: count_recip = 17'd2185;
        7'd31: count_recip = 17'd2114;
        7'd32: count_recip = 17'd2048;
        7'd33: count_recip = 17'd1986;
        7'd34: count_recip = 17'd1928;
        7'd35: count_recip = 17'd1872;
        7'd36: count_recip = 17'd1820;
        7'd37: count_recip = 17'd1771;
        7'd38: count_recip = 17'd1725;
        7'd39: count_recip = 17'd1680;
        7'd40: count_recip = 17'd1638;
        7'd41: count_recip = 17'd1598;
        7'd42: count_recip = 17'd1560;
        7'd43: count_recip = 17'd1524;
        7'd44: count_recip = 17'd1489;
        7'd45: count_recip = 17'd1456;
        7'd46: count_recip = 17'd1425;
        7'd47: count_recip = 17'd1394;
        7'd48: count_recip = 17'd1365;
        7'd49: count_recip = 17'd1337;
        7'd50: count_recip = 17'd1311;
        7'd51: count_recip = 17'd1285;
        7'd52: count_recip = 17'd1260;
        7'd53: count_recip = 17'd1237;
        7'd54: count_recip = 17'd1214;
        7'd55: count_recip = 17'd1192;
        7'd56: count_recip = 17'd1170;
        7'd57: count_recip = 17'd1150;
        7'd58: count_recip = 17'd1130;
        7'd59: count_recip = 17'd1111;
        7'd60: count_recip = 17'd1092;
        7'd61: count_recip = 17'd1074;
        7'd62: count_recip = 17'd1057;
        7'd63: count_recip = 17'd1040;
        7'd64: count_recip = 17'd1024;
        default: count_recip = 17'd65536;
      endcase
    end
  endfunction

  // Start beat at the points of the line that match stages E1 to E5
  reg [3:0] est_start_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_start_line <= 4'd0;
    end else begin
      est_start_line <= {est_start_line[2:0], acq_start_est};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Stage E4 takes no field of its own
  wire [4:0] est_start_at = {est_start_line, acq_start_est};
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields as they are decoded from the zone words
  wire [1:0] est_code = cfg_acq_win[OUS_ZF_BLOCK_LSB+:OUS_ZF_BLOCK_W];
  wire [1:0] est_lb_cfg = (est_code == 2'd3) ? 2'd2 : est_code;
  wire [OUS_ZF_LAG_W-1:0] est_lag_field = cfg_acq_win[OUS_ZF_LAG_LSB+:OUS_ZF_LAG_W];
  wire [OUS_ZF_LAG_W-1:0] est_lag_cfg = (est_lag_field == 4'd0) ? 4'd1 : est_lag_field;
  wire [AW-1:0] est_alpha_max = {{(AW - OUS_ZF_LAG_W) {1'b0}}, est_lag_cfg} <<
      ({2'b00, est_lb_cfg} + 4'd9);
  wire est_low = cfg_step < OUS_STEP_MIN;
  wire est_high = cfg_step > OUS_STEP_MAX;
  wire [OUS_STEP_W-1:0] est_zone_cfg = est_low ? OUS_STEP_MIN : est_high ? OUS_STEP_MAX : cfg_step;

  // Rate at the clamp. The angle limit L 2^(lb+9) times the reciprocal,
  // shifted down by lb+8, is exactly 2 L round(2^16 / L), below 2^18.
  wire [RW-2:0] est_lag_prod = lag_recip(est_lag_cfg) * est_lag_cfg;
  wire signed [RW-1:0] est_rate_max = {est_lag_prod[RW-2:0], 1'b0};

  reg [OUS_ZF_SETTLE_W-1:0] est_settle_e1;
  reg [1:0] est_lb_e1;
  reg [1:0] est_lb_e2;
  reg signed [AW-1:0] est_alpha_high;
  reg signed [AW-1:0] est_alpha_low;
  reg [RN_W-1:0] est_lag_recip;
  reg signed [RW-1:0] est_rate_top;
  reg signed [RW-1:0] est_rate_bottom;
  reg [OUS_STEP_W-1:0] est_zone_e3;
  reg [OUS_RSTEP_W-1:0] est_rstep;
  reg [OUS_ZF_REF_W-1:0] est_ref_e4;
  reg [OUS_STEP_W-1:0] est_zone_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_settle_e1 <= {OUS_ZF_SETTLE_W{1'b0}};
      est_lb_e1 <= 2'd0;
      est_lb_e2 <= 2'd0;
      est_alpha_high <= {AW{1'b0}};
      est_alpha_low <= {AW{1'b0}};
      est_lag_recip <= {RN_W{1'b0}};
      est_rate_top <= {RW{1'b0}};
      est_rate_bottom <= {RW{1'b0}};
      est_zone_e3 <= OUS_STEP_RESET;
      est_rstep <= {OUS_RSTEP_W{1'b0}};
      est_ref_e4 <= {OUS_ZF_REF_W{1'b0}};
      est_zone_e5 <= OUS_STEP_RESET;
    end else begin
      if (est_start_at[0]) begin
        est_settle_e1 <= cfg_acq_win[OUS_ZF_SETTLE_LSB+:OUS_ZF_SETTLE_W];
        est_lb_e1 <= est_lb_cfg;
      end
      if (est_start_at[1]) begin
        est_lb_e2 <= est_lb_cfg;
        est_alpha_high <= est_alpha_max;
        est_alpha_low <= -est_alpha_max;
        est_lag_recip <= lag_recip(est_lag_cfg);
        est_rate_top <= est_rate_max;
        est_rate_bottom <= -est_rate_max;
      end
      if (est_start_at[2]) begin
        est_zone_e3 <= est_zone_cfg;
        est_rstep   <= cfg_rstep;
        est_ref_e4  <= cfg_acq_ref[OUS_ZF_REF_W-1:0];
      end
      if (est_start_at[4]) est_zone_e5 <= est_zone_cfg;
    end
  end

  // Window counts travel beside the two angles
  reg [ CARRY-1:0] est_valid_line;
  reg [MSUM_W-1:0] est_msum_line  [0:CARRY-1];
  reg [ CNT_W-1:0] est_blocks_line[0:CARRY-1];
  reg [PAIR_W-1:0] est_pairs_line [0:CARRY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_line <= {CARRY{1'b0}};
      for (j = 0; j < CARRY; j = j + 1) begin
        est_msum_line[j]   <= {MSUM_W{1'b0}};
        est_blocks_line[j] <= {CNT_W{1'b0}};
        est_pairs_line[j]  <= {PAIR_W{1'b0}};
      end
    end else begin
      est_valid_line <= {est_valid_line[CARRY-2:0], bk_sp_valid};
      est_msum_line[0] <= bk_block_sum;
      est_blocks_line[0] <= bk_blocks;
      est_pairs_line[0] <= bk_pairs;
      for (j = 1; j < CARRY; j = j + 1) begin
        est_msum_line[j]   <= est_msum_line[j-1];
        est_blocks_line[j] <= est_blocks_line[j-1];
        est_pairs_line[j]  <= est_pairs_line[j-1];
      end
    end
  end

  // E0: product M RN[N] of the mean block number
  reg est_valid_m;
  reg [PROD_W-1:0] est_mean_prod;
  reg [CNT_W-1:0] est_blocks_d;
  reg [PAIR_W-1:0] est_pairs_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_m   <= 1'b0;
      est_mean_prod <= {PROD_W{1'b0}};
      est_blocks_d  <= {CNT_W{1'b0}};
      est_pairs_d   <= {PAIR_W{1'b0}};
    end else begin
      est_valid_m   <= est_valid_line[CARRY-1];
      est_mean_prod <= est_msum_line[CARRY-1] * count_recip(est_blocks_line[CARRY-1]);
      est_blocks_d  <= est_blocks_line[CARRY-1];
      est_pairs_d   <= est_pairs_line[CARRY-1];
    end
  end

  // E1: mean position in 2^-8 baud, and the preamble phase
  /* verilator lint_off UNUSEDSIGNAL */
  // The shifted mean stays below 2^19
  wire [PROD_W-1:0] est_mean_shift = est_mean_prod >> (3'd6 - {1'b0, est_lb_e1});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UBAR_W-1:0] est_ubar_now = {{(UBAR_W - 16) {1'b0}}, est_settle_e1, 8'd0} +
      (UBAR_ONE << ({2'b00, est_lb_e1} + 4'd9)) + est_mean_shift[UBAR_W-1:0];

  reg [UBAR_W-1:0] est_ubar;
  reg [AW-1:0] est_phase;
  reg [CNT_W-1:0] est_blocks_e;
  reg [PAIR_W-1:0] est_pairs_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_ubar <= {UBAR_W{1'b0}};
      est_phase <= {AW{1'b0}};
      est_blocks_e <= {CNT_W{1'b0}};
      est_pairs_e <= {PAIR_W{1'b0}};
    end else begin
      if (est_valid_m) est_ubar <= est_ubar_now;
      if (cd_sp_valid) est_phase <= {cd_sp_angle[AW-3:0], 2'b00};
      est_blocks_e <= est_blocks_d;
      est_pairs_e  <= est_pairs_d;
    end
  end

  // E2: rate from the clamped angle of D, and the magnitude
  // The clamp selects among finished rates rather than feeding the product,
  // because the compare behind the CORDIC left no time for the multiply.
  wire signed [AW-1:0] est_alpha = cd_d_angle;
  wire signed [AW+RN_W:0] est_rate_full = est_alpha * $signed({1'b0, est_lag_recip});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AW+RN_W:0] est_rate_shift = est_rate_full >>> ({2'b00, est_lb_e2} + 4'd8);
  wire [CW+31:0] est_mag_wide = {{32{1'b0}}, cd_d_mag} << cd_d_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW+15:0] est_mag_scaled = est_mag_wide[CW+31:16];
  wire [OUS_ACQ_MAG_W-1:0] est_mag_now = (|est_mag_scaled[CW+15:OUS_ACQ_MAG_W]) ?
      {OUS_ACQ_MAG_W{1'b1}} : est_mag_scaled[OUS_ACQ_MAG_W-1:0];

  reg est_valid_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_r <= 1'b0;
      est_rate <= {RW{1'b0}};
      est_mag <= {OUS_ACQ_MAG_W{1'b0}};
      est_blocks <= {CNT_W{1'b0}};
      est_pairs <= {PAIR_W{1'b0}};
    end else begin
      est_valid_r <= cd_d_valid;
      if (cd_d_valid) begin
        est_rate <= (est_alpha > est_alpha_high) ? est_rate_top :
            (est_alpha < est_alpha_low) ? est_rate_bottom : est_rate_shift[RW-1:0];
        est_mag <= est_mag_now;
        est_blocks <= est_blocks_e;
        est_pairs <= est_pairs_e;
      end
    end
  end

  // E3: partial products of S_z r and of r ubar, with r split at bit 10
  // and the other factor at its middle, and the phase term of F
  localparam integer HALF_Z = OUS_STEP_W / 2;
  localparam integer HALF_U = UBAR_W / 2;
  localparam integer PART_W = HALF_Z + LOW_W + 2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RW-1:0] est_rate_s = est_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RW-LOW_W-1:0] est_rate_high = est_rate_s[RW-1:LOW_W];
  wire [LOW_W-1:0] est_rate_low = est_rate[LOW_W-1:0];
  wire [HALF_Z-1:0] est_zone_high = est_zone_e3[OUS_STEP_W-1:HALF_Z];
  wire [HALF_Z-1:0] est_zone_low = est_zone_e3[HALF_Z-1:0];
  wire [HALF_U-1:0] est_ubar_high = est_ubar[UBAR_W-1:HALF_U];
  wire [HALF_U-1:0] est_ubar_low = est_ubar[HALF_U-1:0];

  reg est_valid_s;
  /* verilator lint_off UNUSEDSIGNAL */
  // The top partial product is needed modulo 2^22 only
  reg signed [PART_W-1:0] est_step_hh;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PART_W-1:0] est_step_lh;
  reg [PART_W-1:0] est_step_hl;
  reg [PART_W-1:0] est_step_ll;
  reg signed [PART_W-1:0] est_ubar_hh;
  reg signed [PART_W-1:0] est_ubar_lh;
  reg [PART_W-1:0] est_ubar_hl;
  reg [PART_W-1:0] est_ubar_ll;
  reg [TERM_W-1:0] est_phase_term;
  reg [RW-1:0] est_rate_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s <= 1'b0;
      est_step_hh <= {PART_W{1'b0}};
      est_step_lh <= {PART_W{1'b0}};
      est_step_hl <= {PART_W{1'b0}};
      est_step_ll <= {PART_W{1'b0}};
      est_ubar_hh <= {PART_W{1'b0}};
      est_ubar_lh <= {PART_W{1'b0}};
      est_ubar_hl <= {PART_W{1'b0}};
      est_ubar_ll <= {PART_W{1'b0}};
      est_phase_term <= {TERM_W{1'b0}};
    end else begin
      est_valid_s <= est_valid_r;
      if (est_valid_r) begin
        est_step_hh <= $signed({1'b0, est_zone_high}) * est_rate_high;
        est_step_lh <= $signed({1'b0, est_zone_low}) * est_rate_high;
        est_step_hl <= est_zone_high * est_rate_low;
        est_step_ll <= est_zone_low * est_rate_low;
        est_ubar_hh <= $signed({1'b0, est_ubar_high}) * est_rate_high;
        est_ubar_lh <= $signed({1'b0, est_ubar_low}) * est_rate_high;
        est_ubar_hl <= est_ubar_high * est_rate_low;
        est_ubar_ll <= est_ubar_low * est_rate_low;
        est_phase_term <= {est_phase - est_ref_e4, 16'd0} + PHASE_ROUND;
      end
    end
  end

  // A copy of r for r us8 keeps the load on the rate register down
  always @(posedge clk) begin
    est_rate_copy <= est_rate;
  end

  // E4: the sums, the step correction and the constant F of the jump
  wire [STEP_PROD_W-1:0] est_step_sum =
      {est_step_hh[STEP_PROD_W-HALF_Z-LOW_W-1:0], {(HALF_Z + LOW_W) {1'b0}}} +
      {{(STEP_PROD_W - PART_W - LOW_W) {est_step_lh[PART_W-1]}}, est_step_lh, {LOW_W{1'b0}}} +
      {{(STEP_PROD_W - PART_W - HALF_Z) {1'b0}}, est_step_hl, {HALF_Z{1'b0}}} +
      {{(STEP_PROD_W - PART_W) {1'b0}}, est_step_ll} + STEP_ROUND;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_PROD_W-1:0] est_corr_s = est_step_sum;
  wire [TERM_W+PART_W-1:0] est_rate_ubar =
      {{(TERM_W - HALF_U - LOW_W) {est_ubar_hh[PART_W-1]}}, est_ubar_hh, {(HALF_U + LOW_W) {1'b0}}} +
      {{(TERM_W - LOW_W) {est_ubar_lh[PART_W-1]}}, est_ubar_lh, {LOW_W{1'b0}}} +
      {{(TERM_W - HALF_U) {1'b0}}, est_ubar_hl, {HALF_U{1'b0}}} +
      {{TERM_W{1'b0}}, est_ubar_ll};
  /* verilator lint_on UNUSEDSIGNAL */

  reg est_valid_t;
  reg signed [STEP_PROD_W-25:0] est_delta;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_t <= 1'b0;
      est_delta <= {(STEP_PROD_W - 24) {1'b0}};
      est_base <= {TERM_W{1'b0}};
    end else begin
      est_valid_t <= est_valid_s;
      if (est_valid_s) begin
        est_delta <= est_corr_s[STEP_PROD_W-1:24];
        est_base  <= est_phase_term - est_rate_ubar[TERM_W-1:0];
      end
    end
  end

  // E5: step estimate S_z - dS, clamped to the legal range
  wire signed [OUS_STEP_W+1:0] est_step_raw = $signed(
      {2'b00, est_zone_e5}
  ) - {{(OUS_STEP_W + 26 - STEP_PROD_W) {est_delta[STEP_PROD_W-25]}}, est_delta};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_step <= OUS_STEP_RESET;
    end else if (est_valid_t) begin
      if (est_step_raw < $signed({2'b00, OUS_STEP_MIN})) est_step <= OUS_STEP_MIN;
      else if (est_step_raw > $signed({2'b00, OUS_STEP_MAX})) est_step <= OUS_STEP_MAX;
      else est_step <= est_step_raw[OUS_STEP_W-1:0];
    end
  end

  // Multiples 256 k r, k = 1 .. 4, for the correction of the hand-off baud
  reg [TERM_W-1:0] est_rate_mul[1:4];
  wire [TERM_W-1:0] est_rate_256 = {{(TERM_W - RW - 8) {est_rate[RW-1]}}, est_rate, 8'd0};

  always @(posedge clk) begin
    est_rate_mul[1] <= est_rate_256;
    est_rate_mul[2] <= est_rate_256 << 1;
    est_rate_mul[3] <= est_rate_256 + (est_rate_256 << 1);
    est_rate_mul[4] <= est_rate_256 << 2;
  end

  assign est_rate_x = {est_rate_mul[4], est_rate_mul[3], est_rate_mul[2], est_rate_mul[1]};

  // Start-phase terms us16 and r us8, with us = P_s R from three partial
  // products. P_s is steady from cycle s + 28. R is steady long before, so
  // we keep its multiples 0 to 7 in registers, and each partial product
  // takes three of them, selected by 3-bit slices of P_s, with no multiplier
  // in front of its add. The NCO register of P_s has a large fan-out, and a
  // 25 x 8 multiply behind it missed the cycle.
  localparam integer MULT_W = OUS_RSTEP_W + 3;
  localparam integer SLICES = 9;
  localparam integer PS_W = 3 * SLICES;

  reg [MULT_W-1:0] est_r_mult[0:7];
  wire [MULT_W-1:0] est_r_one = {3'b000, est_rstep};

  always @(posedge clk) begin
    est_r_mult[0] <= {MULT_W{1'b0}};
    est_r_mult[1] <= est_r_one;
    est_r_mult[2] <= est_r_one << 1;
    est_r_mult[3] <= est_r_one + (est_r_one << 1);
    est_r_mult[4] <= est_r_one << 2;
    est_r_mult[5] <= est_r_one + (est_r_one << 2);
    est_r_mult[6] <= (est_r_one << 1) + (est_r_one << 2);
    est_r_mult[7] <= (est_r_one << 3) - est_r_one;
  end

  // Part j is R times bits 9j + 8 to 9j of P_s; part 2 has only 31 bits
  wire [PS_W-1:0] est_ps = {{(PS_W - OUS_PHASE_W) {1'b0}}, acq_start_phase};
  wire [US_PART_W-1:0] est_part_next[0:2];

  genvar part;
  generate
    for (part = 0; part < 3; part = part + 1) begin : g_us_part
      wire [US_PART_W-1:0] low = {6'd0, est_r_mult[est_ps[9*part+:3]]};
      wire [US_PART_W-1:0] mid = {3'd0, est_r_mult[est_ps[9*part+3+:3]], 3'd0};
      wire [US_PART_W-1:0] high = {est_r_mult[est_ps[9*part+6+:3]], 6'd0};


      // One carry-save level and a prefix add, because a plain + here
      // becomes a ripple chain
      wire [US_PART_W-1:0] save_sum = low ^ mid ^ high;
      wire [US_PART_W-2:0] save_carry = (low[US_PART_W-2:0] & mid[US_PART_W-2:0]) |
          (low[US_PART_W-2:0] & high[US_PART_W-2:0]) | (mid[US_PART_W-2:0] & high[US_PART_W-2:0]);

      ous_prefix_add #(
          .WIDTH(US_PART_W)
      ) u_part_add (
          .a       (save_sum),
          .b       ({save_carry, 1'b0}),
          .subtract(1'b0),
          .sum     (est_part_next[part]),
          .carry   (),
          .sign    ()
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  reg [US_PART_W-1:0] est_us_part[0:2];
  reg [US_PROD_W-1:0] est_us_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [US_PROD_W-39:0] est_us8 = est_us_prod[US_PROD_W-1:38];
  wire signed [RW-1:0] est_rate_copy_s = est_rate_copy;
  wire [TERM_W-1:0] est_rate_us_now = est_rate_copy_s * $signed({1'b0, est_us8});

  assign est_us16 = est_us_prod[30+:16];

  always @(posedge clk) begin
    for (j = 0; j < 3; j = j + 1) begin
      est_us_part[j] <= est_part_next[j];
    end
    est_us_prod <= {{(US_PROD_W - US_PART_W) {1'b0}}, est_us_part[0]} +
        {{(US_PROD_W - US_PART_W - 9) {1'b0}}, est_us_part[1], 9'd0} +
        {est_us_part[2][US_PROD_W-19:0], 18'd0};
    est_rate_us <= est_rate_us_now;
  end

endmodule
