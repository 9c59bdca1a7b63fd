// Error sign of slot 0 for the equalizer's sign-sign LMS.
// The sign of z - d depends on a(-1) and a(-2), which the decision chain
// only settles in stage 2, so we decide it for all four histories in stage 1
// and select with the chain's history in stage 2, like the slicer does.
module ous_tl_lms (
    clk,
    rst_n,
    itp_slot_data,
    tl_target,
    tl_dec_prev,
    tl_lms_err_neg
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAND = 4;
  localparam integer TARGET_BITS = OUS_ZF_G2_LSB + OUS_TARGET_W;
  localparam integer EXT_W = OUS_IDEAL_W - OUS_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire [OUS_ITP_W-1:0] itp_slot_data;
  input wire [TARGET_BITS-1:0] tl_target;
  input wire [1:0] tl_dec_prev;
  output reg tl_lms_err_neg;

  // Target taps and the four thresholds, candidate index {a1, a2}
  wire signed [OUS_TARGET_W-1:0] tl_g0 = tl_target[OUS_ZF_G0_LSB+:OUS_TARGET_W];
  wire signed [OUS_TARGET_W-1:0] tl_g1 = tl_target[OUS_ZF_G1_LSB+:OUS_TARGET_W];
  wire signed [OUS_TARGET_W-1:0] tl_g2 = tl_target[OUS_ZF_G2_LSB+:OUS_TARGET_W];
  wire signed [OUS_IDEAL_W-1:0] tl_g0_ext = {{EXT_W{tl_g0[OUS_TARGET_W-1]}}, tl_g0};
  wire signed [OUS_IDEAL_W-1:0] tl_g1_ext = {{EXT_W{tl_g1[OUS_TARGET_W-1]}}, tl_g1};
  wire signed [OUS_IDEAL_W-1:0] tl_g2_ext = {{EXT_W{tl_g2[OUS_TARGET_W-1]}}, tl_g2};
  wire signed [OUS_IDEAL_W-1:0] tl_z_ext = {
    {(OUS_IDEAL_W - OUS_ITP_W) {itp_slot_data[OUS_ITP_W-1]}}, itp_slot_data
  };

  wire [CAND*OUS_IDEAL_W-1:0] tl_th = {
    tl_g1_ext + tl_g2_ext, tl_g1_ext - tl_g2_ext, -tl_g1_ext + tl_g2_ext, -tl_g1_ext - tl_g2_ext
  };

  // Stage 1: sign of z - d for each history
  wire [CAND-1:0] tl_err_neg;

  genvar cand;
  generate
    for (cand = 0; cand < CAND; cand = cand + 1) begin : g_cand
      wire signed [OUS_IDEAL_W-1:0] th = tl_th[cand*OUS_IDEAL_W+:OUS_IDEAL_W];
      wire signed [OUS_IDEAL_W-1:0] ideal_plus = th + tl_g0_ext;
      wire signed [OUS_IDEAL_W-1:0] ideal_minus = th - tl_g0_ext;
      wire decision = tl_z_ext >= th;

      assign tl_err_neg[cand] = decision ? (tl_z_ext < ideal_plus) : (tl_z_ext < ideal_minus);
    end
  endgenerate

  reg [CAND-1:0] tl_err_neg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_err_neg_s1  <= {CAND{1'b0}};
      tl_lms_err_neg <= 1'b0;
    end else begin
      tl_err_neg_s1  <= tl_err_neg;
      tl_lms_err_neg <= tl_err_neg_s1[tl_dec_prev];
    end
  end

endmodule
