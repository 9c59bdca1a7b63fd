// Timing loop back end: DFE slicer, Mueller-Muller detector and PI loop filter.
// The slicer takes two stages and puts decisions and stream samples out two
// cycles after the interpolator. The detector runs beside the slicer and
// finishes in the loop-filter stage, so a beat's loop result leaves four
// cycles after its slots came in and the NCO can use it in the cycle after.
// The sign of the error of each beat's first baud leaves with the decisions,
// for the equalizer's LMS.
module ous_tl (
    clk,
    rst_n,
    itp_slot_cnt,
    itp_slot_data,
    itp_slot_lane,
    itp_slot_mu,
    itp_bidx,
    itp_sidx,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold,
    cfg_target,
    cfg_loop_gain,
    cfg_gear,
    tl_slot_cnt,
    tl_slot_sample,
    tl_slot_bit,
    tl_slot_lane,
    tl_slot_mu,
    tl_bidx,
    tl_sidx,
    tl_sf,
    tl_loop_valid,
    tl_loop_adj,
    tl_loop_dstep,
    tl_loop_epoch,
    tl_lms_valid,
    tl_lms_err_neg
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST = 3;
  localparam integer SUM_W = 26;
  localparam integer SEQ_W = OUS_SLOTS + HIST;
  localparam integer TARGET_BITS = OUS_ZF_G2_LSB + OUS_TARGET_W;
  localparam integer GAIN_BITS = OUS_GEARS * OUS_ZF_GEAR_STRIDE;
  localparam integer GEAR_W = 2;
  localparam [GEAR_W-1:0] GEAR_0 = 2'd0;
  localparam [GEAR_W-1:0] GEAR_1 = 2'd1;
  localparam [GEAR_W-1:0] GEAR_2 = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [OUS_CNT_W-1:0] itp_slot_cnt;
  input wire [OUS_SLOTS*OUS_ITP_W-1:0] itp_slot_data;
  input wire [OUS_SLOTS*OUS_LANE_W-1:0] itp_slot_lane;
  input wire [OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  input wire [OUS_BIDX_W-1:0] itp_bidx;
  input wire [OUS_SIDX_W-1:0] itp_sidx;
  input wire [OUS_EPOCH_W-1:0] itp_epoch;
  input wire itp_track;
  input wire [OUS_SF_W-1:0] itp_sf;
  input wire itp_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits of TARGET and LOOP_GAIN are reserved
  input wire [31:0] cfg_target;
  input wire [31:0] cfg_loop_gain;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] cfg_gear;
  output reg [OUS_CNT_W-1:0] tl_slot_cnt;
  output wire [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  output wire [OUS_SLOTS-1:0] tl_slot_bit;
  output reg [OUS_SLOTS*OUS_LANE_W-1:0] tl_slot_lane;
  output reg [OUS_SLOTS*OUS_MU_W-1:0] tl_slot_mu;
  output reg [OUS_BIDX_W-1:0] tl_bidx;
  output reg [OUS_SIDX_W-1:0] tl_sidx;
  output reg [OUS_SF_W-1:0] tl_sf;
  output wire tl_loop_valid;
  output wire [OUS_ADJ_W-1:0] tl_loop_adj;
  output wire [OUS_DSTEP_W-1:0] tl_loop_dstep;
  output wire [OUS_EPOCH_W-1:0] tl_loop_epoch;
  output reg tl_lms_valid;
  output wire tl_lms_err_neg;

  // Zone fields, captured on the start beat and used by that beat already
  wire tl_restart = itp_sf[OUS_SF_START] && !itp_sf[OUS_SF_ZERR];
  reg [TARGET_BITS-1:0] tl_target_q;
  reg [31:0] tl_gear_q;
  reg [GAIN_BITS-1:0] tl_loop_gain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_target_q <= {TARGET_BITS{1'b0}};
      tl_gear_q <= 32'd0;
      tl_loop_gain_q <= {GAIN_BITS{1'b0}};
    end else if (tl_restart) begin
      tl_target_q <= cfg_target[TARGET_BITS-1:0];
      tl_gear_q <= cfg_gear;
      tl_loop_gain_q <= cfg_loop_gain[GAIN_BITS-1:0];
    end
  end

  wire [TARGET_BITS-1:0] tl_target = tl_restart ? cfg_target[TARGET_BITS-1:0] : tl_target_q;
  wire [31:0] tl_gear_word = tl_restart ? cfg_gear : tl_gear_q;

  // Gear of the beat from its first baud index
  wire [OUS_BIDX_W-1:0] tl_gear1_bidx = tl_gear_word[OUS_ZF_GEAR1_LSB+:OUS_BIDX_W];
  wire [OUS_BIDX_W-1:0] tl_gear2_bidx = tl_gear_word[OUS_ZF_GEAR2_LSB+:OUS_BIDX_W];
  wire [GEAR_W-1:0] tl_gear = (itp_bidx < tl_gear1_bidx) ? GEAR_0 :
      (itp_bidx < tl_gear2_bidx) ? GEAR_1 : GEAR_2;

  // Stage 1 beat fields
  reg [OUS_CNT_W-1:0] tl_cnt_s1;
  reg [OUS_SF_W-1:0] tl_sf_s1;
  reg tl_restart_s1;
  reg [OUS_EPOCH_W-1:0] tl_epoch_s1;
  reg tl_valid_s1;
  reg [GEAR_W-1:0] tl_gear_s1;
  reg [OUS_SLOTS*OUS_LANE_W-1:0] tl_lane_s1;
  reg [OUS_SLOTS*OUS_MU_W-1:0] tl_mu_s1;
  reg [OUS_BIDX_W-1:0] tl_bidx_s1;
  reg [OUS_SIDX_W-1:0] tl_sidx_s1;
  reg tl_lms_valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_cnt_s1 <= {OUS_CNT_W{1'b0}};
      tl_sf_s1 <= {OUS_SF_W{1'b0}};
      tl_restart_s1 <= 1'b0;
      tl_epoch_s1 <= {OUS_EPOCH_W{1'b0}};
      tl_valid_s1 <= 1'b0;
      tl_gear_s1 <= GEAR_0;
      tl_lane_s1 <= {(OUS_SLOTS * OUS_LANE_W) {1'b0}};
      tl_mu_s1 <= {(OUS_SLOTS * OUS_MU_W) {1'b0}};
      tl_bidx_s1 <= {OUS_BIDX_W{1'b0}};
      tl_sidx_s1 <= {OUS_SIDX_W{1'b0}};
      tl_lms_valid_s1 <= 1'b0;
    end else begin
      tl_cnt_s1 <= itp_slot_cnt;
      tl_sf_s1 <= itp_sf;
      tl_restart_s1 <= tl_restart;
      tl_epoch_s1 <= itp_epoch;
      tl_valid_s1 <= itp_track && !itp_hold;
      tl_gear_s1 <= tl_gear;
      tl_lane_s1 <= itp_slot_lane;
      tl_mu_s1 <= itp_slot_mu;
      tl_bidx_s1 <= itp_bidx;
      tl_sidx_s1 <= itp_sidx;
      tl_lms_valid_s1 <= itp_track && !itp_hold && (tl_gear != GEAR_0);
    end
  end

  // Slicer, stages 1 and 2
  wire [SEQ_W-1:0] tl_dec;

  ous_tl_slicer u_slicer (
      .clk           (clk),
      .rst_n         (rst_n),
      .itp_slot_data (itp_slot_data),
      .tl_isi_taps   (tl_target[TARGET_BITS-1:OUS_ZF_G1_LSB]),
      .tl_cnt_s1     (tl_cnt_s1),
      .tl_restart_s1 (tl_restart_s1),
      .tl_slot_sample(tl_slot_sample),
      .tl_slot_bit   (tl_slot_bit),
      .tl_dec        (tl_dec)
  );

  // Stage 2 beat fields and the gear's shifts
  // The shifts travel with the beat, because a start beat one cycle behind
  // overwrites the capture register before this beat reaches the filter.
  reg [OUS_EPOCH_W-1:0] tl_epoch_s2;
  reg tl_valid_s2;
  reg [OUS_SHIFT_W-1:0] tl_kp_s2;
  reg [OUS_SHIFT_W-1:0] tl_ki_s2;
  wire [OUS_ZF_GEAR_STRIDE-1:0] tl_gain_s1 =
      (tl_gear_s1 == GEAR_2) ? tl_loop_gain_q[2*OUS_ZF_GEAR_STRIDE+:OUS_ZF_GEAR_STRIDE] :
      (tl_gear_s1 == GEAR_1) ? tl_loop_gain_q[OUS_ZF_GEAR_STRIDE+:OUS_ZF_GEAR_STRIDE] :
      tl_loop_gain_q[0+:OUS_ZF_GEAR_STRIDE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_slot_cnt <= {OUS_CNT_W{1'b0}};
      tl_slot_lane <= {(OUS_SLOTS * OUS_LANE_W) {1'b0}};
      tl_slot_mu <= {(OUS_SLOTS * OUS_MU_W) {1'b0}};
      tl_bidx <= {OUS_BIDX_W{1'b0}};
      tl_sidx <= {OUS_SIDX_W{1'b0}};
      tl_sf <= {OUS_SF_W{1'b0}};
      tl_epoch_s2 <= {OUS_EPOCH_W{1'b0}};
      tl_valid_s2 <= 1'b0;
      tl_kp_s2 <= {OUS_SHIFT_W{1'b0}};
      tl_ki_s2 <= {OUS_SHIFT_W{1'b0}};
      tl_lms_valid <= 1'b0;
    end else begin
      tl_slot_cnt <= tl_cnt_s1;
      tl_slot_lane <= tl_lane_s1;
      tl_slot_mu <= tl_mu_s1;
      tl_bidx <= tl_bidx_s1;
      tl_sidx <= tl_sidx_s1;
      tl_sf <= tl_sf_s1;
      tl_epoch_s2 <= tl_epoch_s1;
      tl_valid_s2 <= tl_valid_s1;
      tl_kp_s2 <= tl_gain_s1[OUS_ZF_KP_LSB+:OUS_SHIFT_W];
      tl_ki_s2 <= tl_gain_s1[OUS_ZF_KI_LSB+:OUS_SHIFT_W];
      tl_lms_valid <= tl_lms_valid_s1;
    end
  end

  // Error sign of slot 0 for the equalizer
  ous_tl_lms u_lms (
      .clk           (clk),
      .rst_n         (rst_n),
      .itp_slot_data (itp_slot_data[OUS_ITP_W-1:0]),
      .tl_target     (tl_target),
      .tl_dec_prev   (tl_dec[HIST-1:HIST-2]),
      .tl_lms_err_neg(tl_lms_err_neg)
  );

  // Detector, stages 1 to 3
  wire [2*SUM_W-1:0] tl_sum_s3;
  reg tl_valid_s3;
  reg [OUS_EPOCH_W-1:0] tl_epoch_s3;
  reg [OUS_SHIFT_W-1:0] tl_kp_s3;
  reg [OUS_SHIFT_W-1:0] tl_ki_s3;

  ous_tl_ted u_ted (
      .clk          (clk),
      .rst_n        (rst_n),
      .itp_slot_cnt (itp_slot_cnt),
      .itp_slot_data(itp_slot_data),
      .itp_epoch    (itp_epoch),
      .tl_restart   (tl_restart),
      .tl_target    (tl_target),
      .tl_dec       (tl_dec),
      .tl_sum_s3    (tl_sum_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_valid_s3 <= 1'b0;
      tl_epoch_s3 <= {OUS_EPOCH_W{1'b0}};
      tl_kp_s3 <= {OUS_SHIFT_W{1'b0}};
      tl_ki_s3 <= {OUS_SHIFT_W{1'b0}};
    end else begin
      tl_valid_s3 <= tl_valid_s2;
      tl_epoch_s3 <= tl_epoch_s2;
      tl_kp_s3 <= tl_kp_s2;
      tl_ki_s3 <= tl_ki_s2;
    end
  end

  // Loop filter, stage 4
  ous_tl_filter u_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_sum_s3    (tl_sum_s3),
      .tl_valid_s3  (tl_valid_s3),
      .tl_kp_s3     (tl_kp_s3),
      .tl_ki_s3     (tl_ki_s3),
      .tl_epoch_s3  (tl_epoch_s3),
      .tl_loop_valid(tl_loop_valid),
      .tl_loop_adj  (tl_loop_adj),
      .tl_loop_dstep(tl_loop_dstep),
      .tl_loop_epoch(tl_loop_epoch)
  );

endmodule
