// Tap register and sign-sign LMS of one equalizer. The error sign of a beat's
// first baud comes back from the slicer 29 cycles after that beat left the
// first FIR stage (32 with two readers, behind the joint equalizer), so we
// keep the FE beats in a history line of that length and pick the 17
// samples around the baud's position when the error arrives. The next cycle
// interpolates them linearly at the baud's mu and keeps the signs, and the
// cycle after that steps every tap but the main one.
module ous_fse_lms #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    fe_sf,
    fse_cur_s1,
    cfg_fse_taps,
    cfg_fse_ctrl,
    cfg_fse_flip,
    tl_lms_valid,
    tl_lms_err_neg,
    tl_lms_lane,
    tl_lms_mu,
    fse_taps,
    fse_lms_apply
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FE_BUS_W = OUS_LANES * OUS_FE_W;
  localparam integer TAPS_W = OUS_FSE_TAPS * OUS_TAP_W;
  localparam integer ACC_BUS_W = OUS_FSE_TAPS * OUS_LMS_ACC_W;
  localparam integer HIST_W = ((READERS == 2) ? OUS_LMS_HIST_2R : OUS_LMS_HIST) * FE_BUS_W;
  localparam integer SPAN_BEATS = (READERS == 2) ? 5 : 4;
  localparam integer SPAN_W = SPAN_BEATS * FE_BUS_W;
  localparam integer POINTS = OUS_FSE_TAPS + 1;
  localparam integer POINTS_W = POINTS * OUS_FE_W;
  localparam integer DIFF_W = OUS_FE_W + 1;
  localparam integer STEP_W = OUS_LMS_ACC_W + 1;
  localparam integer POS_W = (READERS == 2) ? OUS_LANE_W + 1 : OUS_LANE_W;
  localparam integer POS_BASE = (READERS == 2) ? 7 : 1;
  localparam integer REACH_W = SPAN_BEATS * FE_BUS_W - POS_BASE * OUS_FE_W;
  localparam integer AGE_W = (READERS == 2) ? 6 : 5;
  localparam [31:0] AGE_LAST = ((READERS == 2) ? OUS_LMS_DELAY_2R : OUS_LMS_DELAY) - 1;
  localparam [AGE_W-1:0] AGE_MAX = AGE_LAST[AGE_W-1:0];
  localparam [OUS_LMS_ACC_W-1:0] ACC_MAX = {1'b0, {(OUS_LMS_ACC_W - 1) {1'b1}}};
  localparam [OUS_LMS_ACC_W-1:0] ACC_MIN = {1'b1, {(OUS_LMS_ACC_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [OUS_SF_W-1:0] fe_sf;
  input wire [FE_BUS_W-1:0] fse_cur_s1;
  input wire [TAPS_W-1:0] cfg_fse_taps;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the main tap, LMS_EN and the step shift are fields of FSE_CTRL
  input wire [31:0] cfg_fse_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_fse_flip;
  input wire tl_lms_valid;
  input wire tl_lms_err_neg;
  input wire [POS_W-1:0] tl_lms_lane;
  input wire [OUS_MU_W-1:0] tl_lms_mu;
  output wire [TAPS_W-1:0] fse_taps;
  output wire fse_lms_apply;

  genvar tap;

  // Zone fields, captured on the start beat
  wire fse_start_any = fe_sf[OUS_SF_START];
  wire fse_start = fse_start_any & ~fe_sf[OUS_SF_ZERR];
  wire [OUS_ZF_MAIN_W-1:0] fse_cfg_main = cfg_fse_ctrl[OUS_ZF_MAIN_LSB+:OUS_ZF_MAIN_W];
  wire [OUS_ZF_LMS_MU_W-1:0] fse_cfg_shift = cfg_fse_ctrl[OUS_ZF_LMS_MU_LSB+:OUS_ZF_LMS_MU_W];
  wire [STEP_W-1:0] fse_cfg_step = {{(STEP_W - 1) {1'b0}}, 1'b1} << fse_cfg_shift;

  reg fse_lms_en;
  reg [OUS_FSE_TAPS-1:0] fse_lms_main;
  reg [STEP_W-1:0] fse_lms_step_up;
  reg [STEP_W-1:0] fse_lms_step_down;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_lms_en <= 1'b0;
      fse_lms_main <= {OUS_FSE_TAPS{1'b0}};
      fse_lms_step_up <= {STEP_W{1'b0}};
      fse_lms_step_down <= {STEP_W{1'b0}};
    end else if (fse_start) begin
      fse_lms_en <= cfg_fse_ctrl[OUS_ZF_LMS_EN];
      fse_lms_main <= {{(OUS_FSE_TAPS - 1) {1'b0}}, 1'b1} << fse_cfg_main;
      fse_lms_step_up <= fse_cfg_step;
      fse_lms_step_down <= ~(fse_cfg_step -{{(STEP_W - 1) {1'b0}}, 1'b1});
    end
  end

  // Cycles since a start beat, zone error or not, entered
  // An update written while this is below AGE_MAX comes from a beat before
  // that start, so it belongs to a sector whose taps are gone.
  reg [AGE_W-1:0] fse_lms_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_lms_age <= {AGE_W{1'b0}};
    end else if (fse_start_any) begin
      fse_lms_age <= {AGE_W{1'b0}};
    end else if (fse_lms_age != AGE_MAX) begin
      fse_lms_age <= fse_lms_age + {{(AGE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Regressor history, oldest beat in the low bits. The oldest beat is read
  // only from lane POS_BASE on.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HIST_W-1:0] fse_lms_hist;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    fse_lms_hist <= {fse_cur_s1, fse_lms_hist[HIST_W-1:FE_BUS_W]};
  end

  // Stage 1: samples n-15 to n+1 of the baud's position. With two readers
  // the position is the bank's lane plus 2, from -2 to 9, and the span
  // starts a beat earlier.
  wire [REACH_W-1:0] fse_lms_span = fse_lms_hist[SPAN_W-1:POS_BASE*OUS_FE_W];
  wire [POINTS_W-1:0] fse_lms_points = fse_lms_span[tl_lms_lane*OUS_FE_W+:POINTS_W];

  reg [POINTS_W-1:0] fse_lms_points_s1;
  reg [OUS_MU_W-1:0] fse_lms_mu_s1;
  reg fse_lms_err_s1;
  reg fse_lms_valid_s1;

  always @(posedge clk) begin
    fse_lms_points_s1 <= fse_lms_points;
    fse_lms_mu_s1 <= tl_lms_mu;
    fse_lms_err_s1 <= tl_lms_err_neg;
  end

  // Stage 2: sign of 64 v(n-m) + mu (v(n-m+1) - v(n-m))
  wire [OUS_FSE_TAPS-1:0] fse_lms_x_neg;

  generate
    for (tap = 0; tap < OUS_FSE_TAPS; tap = tap + 1) begin : g_regressor
      wire signed [OUS_FE_W-1:0] here = fse_lms_points_s1[(OUS_FSE_TAPS-1-tap)*OUS_FE_W+:OUS_FE_W];
      wire signed [OUS_FE_W-1:0] later = fse_lms_points_s1[(OUS_FSE_TAPS-tap)*OUS_FE_W+:OUS_FE_W];
      wire signed [DIFF_W-1:0] diff = {later[OUS_FE_W-1], later} - {here[OUS_FE_W-1], here};
      wire signed [OUS_MU_W:0] mu = {1'b0, fse_lms_mu_s1};
      wire signed [OUS_LMS_ACC_W-1:0] slope = diff * mu;
      wire signed [OUS_LMS_ACC_W-1:0] base = {
        {(OUS_LMS_ACC_W - OUS_FE_W - OUS_MU_W) {here[OUS_FE_W-1]}}, here, {OUS_MU_W{1'b0}}
      };
      wire signed [OUS_LMS_ACC_W-1:0] point = base + slope;

      assign fse_lms_x_neg[tap] = point[OUS_LMS_ACC_W-1];
    end
  endgenerate

  reg [OUS_FSE_TAPS-1:0] fse_lms_x_neg_s2;
  reg fse_lms_err_s2;
  reg fse_lms_valid_s2;

  always @(posedge clk) begin
    fse_lms_x_neg_s2 <= fse_lms_x_neg;
    fse_lms_err_s2   <= fse_lms_err_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_lms_valid_s1 <= 1'b0;
      fse_lms_valid_s2 <= 1'b0;
    end else begin
      fse_lms_valid_s1 <= tl_lms_valid;
      fse_lms_valid_s2 <= fse_lms_valid_s1;
    end
  end

  // Sign of the centre joint tap, taken on the start beat
  reg fse_lms_flip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_lms_flip <= 1'b0;
    end else if (fse_start) begin
      fse_lms_flip <= cfg_fse_flip;
    end
  end

  // Stage 3: step, saturate, or load on the start beat
  assign fse_lms_apply = fse_lms_valid_s2 && fse_lms_en && (fse_lms_age == AGE_MAX) &&
      !fse_start_any;

  reg  [ACC_BUS_W-1:0] fse_lms_acc;
  wire [ACC_BUS_W-1:0] fse_lms_acc_next;

  generate
    for (tap = 0; tap < OUS_FSE_TAPS; tap = tap + 1) begin : g_tap
      wire [OUS_LMS_ACC_W-1:0] acc = fse_lms_acc[tap*OUS_LMS_ACC_W+:OUS_LMS_ACC_W];
      wire up = fse_lms_x_neg_s2[tap] ^ fse_lms_err_s2 ^ fse_lms_flip;
      wire [STEP_W-1:0] sum = {acc[OUS_LMS_ACC_W-1], acc} +
          (up ? fse_lms_step_up : fse_lms_step_down);
      wire over = sum[STEP_W-1] != sum[STEP_W-2];
      wire [OUS_LMS_ACC_W-1:0] stepped = over ? (sum[STEP_W-1] ? ACC_MIN : ACC_MAX) :
          sum[OUS_LMS_ACC_W-1:0];
      wire [OUS_LMS_ACC_W-1:0] loaded = {
        cfg_fse_taps[tap*OUS_TAP_W+:OUS_TAP_W], {OUS_LMS_FRAC_W{1'b0}}
      };

      assign fse_lms_acc_next[tap*OUS_LMS_ACC_W+:OUS_LMS_ACC_W] = fse_start ? loaded :
          (fse_lms_apply && !fse_lms_main[tap]) ? stepped : acc;
      assign fse_taps[tap*OUS_TAP_W+:OUS_TAP_W] = acc[OUS_LMS_ACC_W-1-:OUS_TAP_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fse_lms_acc <= {ACC_BUS_W{1'b0}};
    end else begin
      fse_lms_acc <= fse_lms_acc_next;
    end
  end

endmodule
