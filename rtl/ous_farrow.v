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
  localparam integer LOW_W = OUS_FAR_SHIFT;
  localparam integer HIGH_W = SCALED_W - LOW_W;
  localparam signed [OUT_W-1:0] Z_MAX = (1 << (OUS_ITP_W - 1)) - 1;
  localparam signed [OUT_W-1:0] Z_MIN = -(1 << (OUS_ITP_W - 1));

  input wire clk;
  input wire [OUS_FSE_W-1:0] x_prev;
  input wire [OUS_FSE_W-1:0] x_this;
  input wire [OUS_FSE_W-1:0] x_next;
  input wire [OUS_FSE_W-1:0] x_after;
  input wire [OUS_MU_W-1:0] mu;
  output wire [OUS_ITP_W-1:0] z;

  // csa returns {carry, sum} of three operands
  function [2*SCALED_W-1:0] csa;
    input [SCALED_W-1:0] a;
    input [SCALED_W-1:0] b;
    input [SCALED_W-1:0] c;
    reg [SCALED_W-2:0] majority;
    begin
      majority = (a[SCALED_W-2:0] & b[SCALED_W-2:0]) | (a[SCALED_W-2:0] & c[SCALED_W-2:0]) |
          (b[SCALED_W-2:0] & c[SCALED_W-2:0]);
      csa = {majority, 1'b0, a ^ b ^ c};
    end
  endfunction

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
  // the shift gives the same result as adding it after. The product is
  // written as 683 T = (T << 9) + (T << 7) + (T << 5) + (T << 3) + (T << 1) + T,
  // and these six terms, the rounding half and x are reduced in carry-save
  // form before one carry-select add, to leave time for the compactor.
  wire [SCALED_W-1:0] itp_term_ext = {{(SCALED_W - TERM_W) {itp_term_s3[TERM_W-1]}}, itp_term_s3};
  wire [SCALED_W-1:0] itp_x_ext = {
    {(SCALED_W - OUS_FSE_W - OUS_FAR_SHIFT) {itp_x_s3[OUS_FSE_W-1]}},
    itp_x_s3,
    {OUS_FAR_SHIFT{1'b0}}
  };

  wire [2*SCALED_W-1:0] itp_cs_a = csa(itp_term_ext << 9, itp_term_ext << 7, itp_term_ext << 5);
  wire [2*SCALED_W-1:0] itp_cs_b = csa(itp_term_ext << 3, itp_term_ext << 1, itp_term_ext);
  wire [2*SCALED_W-1:0] itp_cs_c = csa(
      itp_cs_a[SCALED_W-1:0], itp_cs_a[2*SCALED_W-1:SCALED_W], itp_cs_b[SCALED_W-1:0]
  );
  wire [2*SCALED_W-1:0] itp_cs_d = csa(itp_cs_b[2*SCALED_W-1:SCALED_W], ROUND_HALF, itp_x_ext);
  wire [2*SCALED_W-1:0] itp_cs_e = csa(
      itp_cs_c[SCALED_W-1:0], itp_cs_c[2*SCALED_W-1:SCALED_W], itp_cs_d[SCALED_W-1:0]
  );
  wire [2*SCALED_W-1:0] itp_cs_f = csa(
      itp_cs_e[SCALED_W-1:0], itp_cs_e[2*SCALED_W-1:SCALED_W], itp_cs_d[2*SCALED_W-1:SCALED_W]
  );

  // Carry-select add. The bits below 2^22 only give the carry into the
  // result, and the upper part is added for both carries beside it.
  wire [SCALED_W-1:0] itp_sum_a = itp_cs_f[SCALED_W-1:0];
  wire [SCALED_W-1:0] itp_sum_b = itp_cs_f[2*SCALED_W-1:SCALED_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction below 2^22 is dropped by the rounding shift
  wire [LOW_W:0] itp_low = {1'b0, itp_sum_a[LOW_W-1:0]} + {1'b0, itp_sum_b[LOW_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HIGH_W-1:0] itp_high_0 = itp_sum_a[SCALED_W-1:LOW_W] + itp_sum_b[SCALED_W-1:LOW_W];
  wire [HIGH_W-1:0] itp_high_1 = itp_sum_a[SCALED_W-1:LOW_W] + itp_sum_b[SCALED_W-1:LOW_W] +
      {{(HIGH_W - 1) {1'b0}}, 1'b1};
  wire [HIGH_W-1:0] itp_scaled = itp_low[LOW_W] ? itp_high_1 : itp_high_0;
  wire signed [OUT_W-1:0] itp_out = itp_scaled;

  assign z = (itp_out > Z_MAX) ? Z_MAX[OUS_ITP_W-1:0] :
             (itp_out < Z_MIN) ? Z_MIN[OUS_ITP_W-1:0] : itp_out[OUS_ITP_W-1:0];

endmodule
