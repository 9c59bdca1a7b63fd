// Cubic Lagrange interpolator of one lane in Farrow form. The first stage
// forms the three coefficients from the window and looks up the powers of
// mu, the second sums the three products, and the scaled result leaves
// unregistered so that the compactor can share the last cycle.
module ous_farrow (
    clk,
    x_prev,
    x_this,
    x_next,
    x_after,
    mu,
    z
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POW1_SHIFT = OUS_FAR_POW_W - OUS_MU_W;
  localparam integer PROD_W = OUS_FAR_COEF_W + OUS_FAR_POW_W + 1;
  localparam integer TERM_W = PROD_W + 2;
  localparam integer RECIP_W = 11;
  localparam integer SCALED_W = TERM_W + RECIP_W + 1;
  localparam integer OUT_W = SCALED_W - OUS_FAR_SHIFT;
  localparam [SCALED_W-1:0] ROUND_HALF = 1 << (OUS_FAR_SHIFT - 1);
  localparam [31:0] RECIP_FULL = OUS_FAR_RECIP;
  localparam signed [RECIP_W-1:0] RECIP = RECIP_FULL[RECIP_W-1:0];
  localparam signed [OUT_W-1:0] Z_MAX = (1 << (OUS_ITP_W - 1)) - 1;
  localparam signed [OUT_W-1:0] Z_MIN = -(1 << (OUS_ITP_W - 1));

  input wire clk;
  input wire [OUS_FSE_W-1:0] x_prev;
  input wire [OUS_FSE_W-1:0] x_this;
  input wire [OUS_FSE_W-1:0] x_next;
  input wire [OUS_FSE_W-1:0] x_after;
  input wire [OUS_MU_W-1:0] mu;
  output wire [OUS_ITP_W-1:0] z;

  // Coefficients
  wire signed [OUS_FAR_COEF_W-1:0] xa = {
    {(OUS_FAR_COEF_W - OUS_FSE_W) {x_prev[OUS_FSE_W-1]}}, x_prev
  };
  wire signed [OUS_FAR_COEF_W-1:0] xb = {
    {(OUS_FAR_COEF_W - OUS_FSE_W) {x_this[OUS_FSE_W-1]}}, x_this
  };
  wire signed [OUS_FAR_COEF_W-1:0] xc = {
    {(OUS_FAR_COEF_W - OUS_FSE_W) {x_next[OUS_FSE_W-1]}}, x_next
  };
  wire signed [OUS_FAR_COEF_W-1:0] xd = {
    {(OUS_FAR_COEF_W - OUS_FSE_W) {x_after[OUS_FSE_W-1]}}, x_after
  };

  wire signed [OUS_FAR_COEF_W-1:0] itp_c1 = (xc <<< 2) + (xc <<< 1) - (xa <<< 1) - (xb <<< 1) - xb - xd;
  wire signed [OUS_FAR_COEF_W-1:0] itp_c2 = (xa <<< 1) + xa + (xc <<< 1) + xc - (xb <<< 2) - (xb <<< 1);
  wire signed [OUS_FAR_COEF_W-1:0] itp_c3 = (xb <<< 1) + xb + xd - (xc <<< 1) - xc - xa;

  // Powers of mu
  wire [OUS_FAR_POW_W-1:0] itp_pow2;
  wire [OUS_FAR_POW_W-1:0] itp_pow3;

  ous_itp_mu_table u_mu_table (
      .mu  (mu),
      .pow2(itp_pow2),
      .pow3(itp_pow3)
  );

  reg signed [OUS_FAR_COEF_W-1:0] itp_c1_s2;
  reg signed [OUS_FAR_COEF_W-1:0] itp_c2_s2;
  reg signed [OUS_FAR_COEF_W-1:0] itp_c3_s2;
  reg [OUS_FAR_POW_W-1:0] itp_pow1_s2;
  reg [OUS_FAR_POW_W-1:0] itp_pow2_s2;
  reg [OUS_FAR_POW_W-1:0] itp_pow3_s2;
  reg [OUS_FSE_W-1:0] itp_x_s2;

  always @(posedge clk) begin
    itp_c1_s2 <= itp_c1;
    itp_c2_s2 <= itp_c2;
    itp_c3_s2 <= itp_c3;
    itp_pow1_s2 <= {mu, {POW1_SHIFT{1'b0}}};
    itp_pow2_s2 <= itp_pow2;
    itp_pow3_s2 <= itp_pow3;
    itp_x_s2 <= x_this;
  end

  // Sum of products
  wire signed [PROD_W-1:0] itp_p1 = itp_c1_s2 * $signed({1'b0, itp_pow1_s2});
  wire signed [PROD_W-1:0] itp_p2 = itp_c2_s2 * $signed({1'b0, itp_pow2_s2});
  wire signed [PROD_W-1:0] itp_p3 = itp_c3_s2 * $signed({1'b0, itp_pow3_s2});
  wire signed [TERM_W-1:0] itp_term = {{2{itp_p1[PROD_W-1]}}, itp_p1} +
                                      {{2{itp_p2[PROD_W-1]}}, itp_p2} +
                                      {{2{itp_p3[PROD_W-1]}}, itp_p3};

  reg signed [TERM_W-1:0] itp_term_s3;
  reg [OUS_FSE_W-1:0] itp_x_s3;

  always @(posedge clk) begin
    itp_term_s3 <= itp_term;
    itp_x_s3 <= itp_x_s2;
  end

  // Scale by 683 / 2^22, round, add x and saturate. Adding x at 2^22 before
  // the shift gives the same result as adding it after.
  wire signed [SCALED_W-1:0] itp_term_ext = {
    {(SCALED_W - TERM_W) {itp_term_s3[TERM_W-1]}}, itp_term_s3
  };
  wire signed [SCALED_W-1:0] itp_x_ext = {
    {(SCALED_W - OUS_FSE_W - OUS_FAR_SHIFT) {itp_x_s3[OUS_FSE_W-1]}},
    itp_x_s3,
    {OUS_FAR_SHIFT{1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction below 2^22 is dropped by the rounding shift
  wire signed [SCALED_W-1:0] itp_scaled = itp_term_ext * RECIP + $signed(ROUND_HALF) + itp_x_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [OUT_W-1:0] itp_out = itp_scaled[SCALED_W-1:OUS_FAR_SHIFT];

  assign z = (itp_out > Z_MAX) ? Z_MAX[OUS_ITP_W-1:0] :
             (itp_out < Z_MIN) ? Z_MIN[OUS_ITP_W-1:0] : itp_out[OUS_ITP_W-1:0];

endmodule
