// PI loop filter: power-of-two gains of the beat's gear, saturated to the NCO inputs.
// The detector's final add, shift and clamp come first, because the detector
// stage hands over its sum in carry-save form.
module ous_tl_filter (
    clk,
    rst_n,
    tl_sum_s3,
    tl_valid_s3,
    tl_kp_s3,
    tl_ki_s3,
    tl_epoch_s3,
    tl_loop_valid,
    tl_loop_adj,
    tl_loop_dstep,
    tl_loop_epoch
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = 26;
  localparam integer ADJ_SCALE = 16;
  localparam integer DSTEP_SCALE = 6;
  localparam integer ADJ_FULL_W = OUS_TED_W + ADJ_SCALE;
  localparam integer DSTEP_FULL_W = OUS_TED_W + DSTEP_SCALE;

  input wire clk;
  input wire rst_n;
  input wire [2*SUM_W-1:0] tl_sum_s3;
  input wire tl_valid_s3;
  input wire [OUS_SHIFT_W-1:0] tl_kp_s3;
  input wire [OUS_SHIFT_W-1:0] tl_ki_s3;
  input wire [OUS_EPOCH_W-1:0] tl_epoch_s3;
  output reg tl_loop_valid;
  output reg [OUS_ADJ_W-1:0] tl_loop_adj;
  output reg [OUS_DSTEP_W-1:0] tl_loop_dstep;
  output reg [OUS_EPOCH_W-1:0] tl_loop_epoch;

  // Detector sum, scaled and clamped. The two halves meet in a prefix add,
  // because a plain + becomes a ripple chain in front of the clamps.
  /* verilator lint_off UNUSEDSIGNAL */
  // The low bits are dropped by the detector shift
  wire [SUM_W-1:0] tl_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  ous_prefix_add #(
      .WIDTH(SUM_W)
  ) u_sum_add (
      .a       (tl_sum_s3[SUM_W-1:0]),
      .b       (tl_sum_s3[SUM_W+:SUM_W]),
      .subtract(1'b0),
      .sum     (tl_sum),
      .carry   (),
      .sign    ()
  );

  wire [SUM_W-OUS_TED_SHIFT-1:0] tl_scaled = tl_sum[SUM_W-1:OUS_TED_SHIFT];
  wire tl_ted_over = tl_scaled[SUM_W-OUS_TED_SHIFT-1:OUS_TED_W-1] !=
      {(SUM_W - OUS_TED_SHIFT - OUS_TED_W + 1) {tl_scaled[SUM_W-OUS_TED_SHIFT-1]}};
  wire [OUS_TED_W-1:0] tl_ted = !tl_ted_over ? tl_scaled[OUS_TED_W-1:0] :
      {tl_scaled[SUM_W-OUS_TED_SHIFT-1], {(OUS_TED_W - 1) {~tl_scaled[SUM_W-OUS_TED_SHIFT-1]}}};

  // Proportional path
  wire signed [ADJ_FULL_W-1:0] tl_adj_full = $signed({tl_ted, {ADJ_SCALE{1'b0}}}) >>> tl_kp_s3;
  wire tl_adj_over = tl_adj_full[ADJ_FULL_W-1:OUS_ADJ_W-1] !=
      {(ADJ_FULL_W - OUS_ADJ_W + 1) {tl_adj_full[ADJ_FULL_W-1]}};
  wire [OUS_ADJ_W-1:0] tl_adj = !tl_adj_over ? tl_adj_full[OUS_ADJ_W-1:0] :
      {tl_adj_full[ADJ_FULL_W-1], {(OUS_ADJ_W - 1) {~tl_adj_full[ADJ_FULL_W-1]}}};

  // Integral path
  wire signed [DSTEP_FULL_W-1:0] tl_dstep_full = $signed(
      {tl_ted, {DSTEP_SCALE{1'b0}}}
  ) >>> tl_ki_s3;
  wire tl_dstep_over = tl_dstep_full[DSTEP_FULL_W-1:OUS_DSTEP_W-1] !=
      {(DSTEP_FULL_W - OUS_DSTEP_W + 1) {tl_dstep_full[DSTEP_FULL_W-1]}};
  wire [OUS_DSTEP_W-1:0] tl_dstep = !tl_dstep_over ? tl_dstep_full[OUS_DSTEP_W-1:0] :
      {tl_dstep_full[DSTEP_FULL_W-1], {(OUS_DSTEP_W - 1) {~tl_dstep_full[DSTEP_FULL_W-1]}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_loop_valid <= 1'b0;
      tl_loop_adj   <= {OUS_ADJ_W{1'b0}};
      tl_loop_dstep <= {OUS_DSTEP_W{1'b0}};
      tl_loop_epoch <= {OUS_EPOCH_W{1'b0}};
    end else begin
      tl_loop_valid <= tl_valid_s3;
      tl_loop_adj   <= tl_valid_s3 ? tl_adj : {OUS_ADJ_W{1'b0}};
      tl_loop_dstep <= tl_valid_s3 ? tl_dstep : {OUS_DSTEP_W{1'b0}};
      tl_loop_epoch <= tl_epoch_s3;
    end
  end

endmodule
