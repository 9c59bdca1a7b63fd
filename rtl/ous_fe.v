// Front end of one reader. We register the ADC beat, take off the DC offset
// in the first stage and apply the gain in the second, so beat b leaves in
// cycle b+3 together with its hold flag. The offset and gain loops form their
// errors from the beat's own samples and write the accumulators three beats
// later, and only active beats without hold move them.
module ous_fe (
    clk,
    rst_n,
    adc_data,
    ctl_sf,
    cfg_fe_ctrl,
    cfg_fe_gain,
    cfg_ta_ctrl,
    cfg_dropout_ctrl,
    fe_data,
    fe_sf,
    fe_hold,
    fe_hold_event
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADC_BUS_W = OUS_LANES * OUS_ADC_W;
  localparam integer FE_BUS_W = OUS_LANES * OUS_FE_W;
  localparam integer UMAG_W = OUS_FE_U_W - 1;
  localparam integer UMAG_BUS_W = OUS_LANES * UMAG_W;
  localparam integer U_BUS_W = OUS_LANES * OUS_FE_U_W;
  localparam integer RAW_SUM_W = OUS_TA_SUM_W - 1;
  localparam integer DC_ERR_W = OUS_DC_ACC_W;
  localparam integer DCQ_SHIFT = OUS_DC_ACC_W - OUS_DCQ_W;
  localparam integer U_SCALE_SHIFT = 4;
  localparam integer GAIN_FRAC_SHIFT = OUS_GAIN_ACC_W - OUS_GAIN_W;
  localparam integer PROD_W = OUS_FE_U_W + OUS_GAIN_W;
  localparam integer ROUND_SHIFT = 10;
  localparam integer RND_W = PROD_W - ROUND_SHIFT;
  localparam integer MAG_W = 11;
  localparam integer GAIN_ERR_W = 13;
  localparam integer GREF_SHIFT = 3;
  localparam integer GAIN_STEP_W = GAIN_ERR_W + GAIN_FRAC_SHIFT;
  localparam integer GAIN_SUM_W = OUS_GAIN_ACC_W + 2;
  localparam [PROD_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer DIGITS = OUS_GAIN_W / 2 + 1;
  localparam [OUS_GAIN_ACC_W-1:0] GAIN_ACC_MAX = {OUS_GAIN_ACC_W{1'b1}};
  localparam [OUS_DC_ACC_W-1:0] DC_ACC_MAX = {1'b0, {(OUS_DC_ACC_W - 1) {1'b1}}};
  localparam [OUS_DC_ACC_W-1:0] DC_ACC_MIN = {1'b1, {(OUS_DC_ACC_W - 1) {1'b0}}};
  localparam [OUS_FE_W-1:0] FE_MAX = {1'b0, {(OUS_FE_W - 1) {1'b1}}};
  localparam [OUS_FE_W-1:0] FE_MIN = {1'b1, {(OUS_FE_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS_W-1:0] adc_data;
  input wire [OUS_SF_W-1:0] ctl_sf;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the FE_CTRL fields of the front end are read
  input wire [31:0] cfg_fe_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OUS_GAIN_W-1:0] cfg_fe_gain;
  input wire [31:0] cfg_ta_ctrl;
  input wire [31:0] cfg_dropout_ctrl;
  output reg [FE_BUS_W-1:0] fe_data;
  output reg [OUS_SF_W-1:0] fe_sf;
  output wire fe_hold;
  output wire fe_hold_event;

  // Radix-4 Booth digits of the unsigned gain, as {neg, two, one}
  function [3*DIGITS-1:0] booth_encode;
    input [OUS_GAIN_W-1:0] gain;
    reg [2*DIGITS:0] bits;
    reg [DIGITS-1:0] one;
    reg [DIGITS-1:0] two;
    reg [DIGITS-1:0] neg;
    integer d;
    begin
      bits = {{(2 * DIGITS - OUS_GAIN_W) {1'b0}}, gain, 1'b0};
      for (d = 0; d < DIGITS; d = d + 1) begin
        one[d] = bits[2*d+1] ^ bits[2*d];
        two[d] = (bits[2*d+2] & ~bits[2*d+1] & ~bits[2*d]) |
            (~bits[2*d+2] & bits[2*d+1] & bits[2*d]);
        neg[d] = bits[2*d+2];
      end
      booth_encode = {neg, two, one};
    end
  endfunction

  // u times the gain, one partial product per digit. A negative digit adds
  // the complement and a one at its weight.
  function [PROD_W-1:0] booth_product;
    input [OUS_FE_U_W-1:0] u;
    input [3*DIGITS-1:0] digits;
    reg [PROD_W-1:0] u_ext;
    reg [PROD_W-1:0] part;
    reg [PROD_W-1:0] sum;
    integer d;
    begin
      u_ext = {{(PROD_W - OUS_FE_U_W) {u[OUS_FE_U_W-1]}}, u};
      sum   = {PROD_W{1'b0}};
      for (d = 0; d < DIGITS; d = d + 1) begin
        part = ({PROD_W{digits[d]}} & u_ext) | ({PROD_W{digits[DIGITS+d]}} & (u_ext << 1));
        part = part ^ {PROD_W{digits[2*DIGITS+d]}};
        sum  = sum + (part << (2 * d)) + ({{(PROD_W - 1) {1'b0}}, digits[2*DIGITS+d]} << (2 * d));
      end
      booth_product = sum;
    end
  endfunction

  integer i;
  genvar lane;

  // Capture on the start beat
  wire fe_start_s1;
  wire fe_gain_load_s1;
  reg [OUS_ZF_GREF_W-1:0] fe_gref;
  reg [OUS_ZF_KSH_W-1:0] fe_kdc;
  reg [OUS_ZF_KSH_W-1:0] fe_kgain;
  reg fe_dc_en;
  reg fe_gain_en;

  assign fe_start_s1 = ctl_sf[OUS_SF_START] & ~ctl_sf[OUS_SF_ZERR];
  assign fe_gain_load_s1 = fe_start_s1 & cfg_fe_ctrl[OUS_ZF_GAIN_LOAD];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gref <= {OUS_ZF_GREF_W{1'b0}};
      fe_kdc <= {OUS_ZF_KSH_W{1'b0}};
      fe_kgain <= {OUS_ZF_KSH_W{1'b0}};
      fe_dc_en <= 1'b0;
      fe_gain_en <= 1'b0;
    end else if (fe_start_s1) begin
      fe_gref <= cfg_fe_ctrl[OUS_ZF_GREF_LSB+:OUS_ZF_GREF_W];
      fe_kdc <= cfg_fe_ctrl[OUS_ZF_KDC_LSB+:OUS_ZF_KSH_W];
      fe_kgain <= cfg_fe_ctrl[OUS_ZF_KGAIN_LSB+:OUS_ZF_KSH_W];
      fe_dc_en <= cfg_fe_ctrl[OUS_ZF_DC_EN];
      fe_gain_en <= cfg_fe_ctrl[OUS_ZF_GAIN_EN];
    end
  end

  // ADC register
  reg [ADC_BUS_W-1:0] fe_adc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_adc_s1 <= {ADC_BUS_W{1'b0}};
    end else begin
      fe_adc_s1 <= adc_data;
    end
  end

  // Offset removal
  reg [OUS_DC_ACC_W-1:0] fe_dc_acc;
  wire [OUS_DCQ_W-1:0] fe_dcq;
  wire [U_BUS_W-1:0] fe_u;
  wire [UMAG_BUS_W-1:0] fe_umag;
  wire [RAW_SUM_W*OUS_LANES-1:0] fe_adc_ext;
  reg [RAW_SUM_W-1:0] fe_raw_sum;

  assign fe_dcq = fe_dc_acc[OUS_DC_ACC_W-1:DCQ_SHIFT];

  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_offset
      wire [OUS_ADC_W-1:0] adc;
      wire [OUS_FE_U_W-1:0] scaled;
      wire [OUS_FE_U_W-1:0] dcq_ext;
      wire [OUS_FE_U_W-1:0] diff;
      wire [UMAG_W-1:0] negated;

      assign adc = fe_adc_s1[lane*OUS_ADC_W+:OUS_ADC_W];
      assign scaled = {adc[OUS_ADC_W-1], adc, {U_SCALE_SHIFT{1'b0}}};
      assign dcq_ext = {fe_dcq[OUS_DCQ_W-1], fe_dcq};
      assign diff = scaled - dcq_ext;
      assign negated = {UMAG_W{1'b0}} - diff[UMAG_W-1:0];
      assign fe_u[lane*OUS_FE_U_W+:OUS_FE_U_W] = diff;
      assign fe_umag[lane*UMAG_W+:UMAG_W] = diff[OUS_FE_U_W-1] ? negated : diff[UMAG_W-1:0];
      assign fe_adc_ext[lane*RAW_SUM_W+:RAW_SUM_W] = {
        {(RAW_SUM_W - OUS_ADC_W) {adc[OUS_ADC_W-1]}}, adc
      };
    end
  endgenerate

  // Raw beat sum for the asperity detector
  always @(*) begin
    fe_raw_sum = {RAW_SUM_W{1'b0}};
    for (i = 0; i < OUS_LANES; i = i + 1) begin
      fe_raw_sum = fe_raw_sum + fe_adc_ext[i*RAW_SUM_W+:RAW_SUM_W];
    end
  end

  // Stage 2 registers
  reg [U_BUS_W-1:0] fe_u_s2;
  reg [UMAG_BUS_W-1:0] fe_umag_s2;
  reg [RAW_SUM_W-1:0] fe_raw_sum_s2;
  reg [OUS_SF_W-1:0] fe_sf_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_u_s2 <= {U_BUS_W{1'b0}};
      fe_umag_s2 <= {UMAG_BUS_W{1'b0}};
      fe_raw_sum_s2 <= {RAW_SUM_W{1'b0}};
      fe_sf_s2 <= {OUS_SF_W{1'b0}};
    end else begin
      fe_u_s2 <= fe_u;
      fe_umag_s2 <= fe_umag;
      fe_raw_sum_s2 <= fe_raw_sum;
      fe_sf_s2 <= ctl_sf;
    end
  end

  // Gain
  reg [OUS_GAIN_ACC_W-1:0] fe_gain_acc;
  reg [3*DIGITS-1:0] fe_gain_digits;
  wire [FE_BUS_W-1:0] fe_v;
  wire [DC_ERR_W*OUS_LANES-1:0] fe_u_ext;
  reg [DC_ERR_W-1:0] fe_dc_err;

  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_gain
      wire [OUS_FE_U_W-1:0] u;
      wire [PROD_W-1:0] product;
      /* verilator lint_off UNUSEDSIGNAL */
      // Bits below the rounding point are dropped
      wire [PROD_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [RND_W-1:0] scaled;
      wire over;
      wire under;

      assign u = fe_u_s2[lane*OUS_FE_U_W+:OUS_FE_U_W];
      assign product = booth_product(u, fe_gain_digits);
      assign rounded = product + ROUND_HALF;
      assign scaled = rounded[PROD_W-1:ROUND_SHIFT];

      // Saturate to the FE sample range
      assign over = ~scaled[RND_W-1] & (|scaled[RND_W-2:OUS_FE_W-1]);
      assign under = scaled[RND_W-1] & ~(&scaled[RND_W-2:OUS_FE_W-1]);
      assign fe_v[lane*OUS_FE_W+:OUS_FE_W] = over ? FE_MAX : under ? FE_MIN : scaled[OUS_FE_W-1:0];

      assign fe_u_ext[lane*DC_ERR_W+:DC_ERR_W] = {{(DC_ERR_W - OUS_FE_U_W) {u[OUS_FE_U_W-1]}}, u};
    end
  endgenerate

  // Offset error of the beat
  always @(*) begin
    fe_dc_err = {DC_ERR_W{1'b0}};
    for (i = 0; i < OUS_LANES; i = i + 1) begin
      fe_dc_err = fe_dc_err + fe_u_ext[i*DC_ERR_W+:DC_ERR_W];
    end
  end

  // Hold detectors
  /* verilator lint_off UNUSEDSIGNAL */
  // The detector flags are watched by the bound checker only
  wire fe_asp;
  wire fe_defect;
  /* verilator lint_on UNUSEDSIGNAL */

  ous_fe_det u_det (
      .clk             (clk),
      .rst_n           (rst_n),
      .fe_start_s1     (fe_start_s1),
      .cfg_ta_ctrl     (cfg_ta_ctrl),
      .cfg_dropout_ctrl(cfg_dropout_ctrl),
      .fe_raw_sum_s2   (fe_raw_sum_s2),
      .fe_umag_s2      (fe_umag_s2),
      .fe_active_s2    (fe_sf_s2[OUS_SF_ACTIVE]),
      .fe_asp          (fe_asp),
      .fe_defect       (fe_defect),
      .fe_hold         (fe_hold),
      .fe_hold_event   (fe_hold_event)
  );

  // Output registers
  reg [DC_ERR_W-1:0] fe_dc_err_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_data <= {FE_BUS_W{1'b0}};
      fe_sf <= {OUS_SF_W{1'b0}};
      fe_dc_err_s3 <= {DC_ERR_W{1'b0}};
    end else begin
      fe_data <= fe_v;
      fe_sf <= fe_sf_s2;
      fe_dc_err_s3 <= fe_dc_err;
    end
  end

  // Loop update gate, from the beat on the output
  wire fe_upd_s3;

  assign fe_upd_s3 = fe_sf[OUS_SF_ACTIVE] & ~fe_hold;

  // Offset loop
  wire [OUS_DC_ACC_W-1:0] fe_dc_step;
  wire [  OUS_DC_ACC_W:0] fe_dc_sum;
  wire [OUS_DC_ACC_W-1:0] fe_dc_next;

  assign fe_dc_step = $signed(fe_dc_err_s3) >>> fe_kdc;
  assign fe_dc_sum = {fe_dc_acc[OUS_DC_ACC_W-1], fe_dc_acc} +
      {fe_dc_step[OUS_DC_ACC_W-1], fe_dc_step};
  assign fe_dc_next = (fe_dc_sum[OUS_DC_ACC_W] == fe_dc_sum[OUS_DC_ACC_W-1]) ?
      fe_dc_sum[OUS_DC_ACC_W-1:0] : fe_dc_sum[OUS_DC_ACC_W] ? DC_ACC_MIN : DC_ACC_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_acc <= {OUS_DC_ACC_W{1'b0}};
    end else if (fe_upd_s3 & fe_dc_en) begin
      fe_dc_acc <= fe_dc_next;
    end
  end

  // Gain error of the beat
  wire [MAG_W*OUS_LANES-1:0] fe_vmag;
  reg [GAIN_ERR_W-1:0] fe_gain_err;

  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_vmag
      wire [OUS_FE_W-1:0] v;
      wire [OUS_FE_W-1:0] negated;
      wire [  OUS_FE_W:0] mag;

      assign v = fe_data[lane*OUS_FE_W+:OUS_FE_W];
      assign negated = {OUS_FE_W{1'b0}} - v;
      assign mag = v[OUS_FE_W-1] ? {1'b0, negated} : {1'b0, v};
      assign fe_vmag[lane*MAG_W+:MAG_W] = {{(MAG_W - OUS_FE_W - 1) {1'b0}}, mag};
    end
  endgenerate

  always @(*) begin
    fe_gain_err = {{(GAIN_ERR_W - OUS_ZF_GREF_W - GREF_SHIFT) {1'b0}}, fe_gref, {GREF_SHIFT{1'b0}}};
    for (i = 0; i < OUS_LANES; i = i + 1) begin
      fe_gain_err = fe_gain_err - {{(GAIN_ERR_W - MAG_W) {1'b0}}, fe_vmag[i*MAG_W+:MAG_W]};
    end
  end

  // Stage 4 gain error
  reg [GAIN_ERR_W-1:0] fe_gain_err_s4;
  reg [OUS_ZF_KSH_W-1:0] fe_kgain_s4;
  reg fe_gain_upd_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gain_err_s4 <= {GAIN_ERR_W{1'b0}};
      fe_kgain_s4 <= {OUS_ZF_KSH_W{1'b0}};
      fe_gain_upd_s4 <= 1'b0;
    end else begin
      fe_gain_err_s4 <= fe_gain_err;
      fe_kgain_s4 <= fe_kgain;
      fe_gain_upd_s4 <= fe_upd_s3 & fe_gain_en;
    end
  end

  // Gain loop
  wire [GAIN_STEP_W-1:0] fe_gain_step;
  wire [GAIN_SUM_W-1:0] fe_gain_sum;
  wire [OUS_GAIN_ACC_W-1:0] fe_gain_next;

  assign fe_gain_step = $signed({fe_gain_err_s4, {GAIN_FRAC_SHIFT{1'b0}}}) >>> fe_kgain_s4;
  assign fe_gain_sum = {2'b00, fe_gain_acc} +
      {{(GAIN_SUM_W - GAIN_STEP_W) {fe_gain_step[GAIN_STEP_W-1]}}, fe_gain_step};
  assign fe_gain_next = fe_gain_sum[GAIN_SUM_W-1] ? {OUS_GAIN_ACC_W{1'b0}} :
      fe_gain_sum[GAIN_SUM_W-2] ? GAIN_ACC_MAX : fe_gain_sum[OUS_GAIN_ACC_W-1:0];

  // A start beat with GAIN_LOAD overrides the update landing in the same
  // cycle, because that start beat is the one that must see the loaded gain.
  // The Booth digits of the gain are registered beside it, so the multiply
  // starts from flops rather than from a recoding of the accumulator.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gain_acc <= OUS_GAIN_RESET[OUS_GAIN_ACC_W-1:0];
      fe_gain_digits <= booth_encode(OUS_GAIN_RESET[OUS_GAIN_ACC_W-1:GAIN_FRAC_SHIFT]);
    end else if (fe_gain_load_s1) begin
      fe_gain_acc <= {cfg_fe_gain, {GAIN_FRAC_SHIFT{1'b0}}};
      fe_gain_digits <= booth_encode(cfg_fe_gain);
    end else if (fe_gain_upd_s4) begin
      fe_gain_acc <= fe_gain_next;
      fe_gain_digits <= booth_encode(fe_gain_next[OUS_GAIN_ACC_W-1:GAIN_FRAC_SHIFT]);
    end
  end

endmodule
