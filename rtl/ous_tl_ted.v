// Mueller-Muller detector as a select-and-add over stages 1 to 3.
// The beat's sum of z_k*d_(k-1) - z_(k-1)*d_k regroups by target tap as
// g0*S0 + g1*S1 + g2*S2, where S_i adds every z with the sign of one decision.
// Stage 1 registers each sample with its negation and the pair enables, so
// stage 2 only selects once the slicer chain settles and starts a carry-save
// tree for each S_i. Stage 3 finishes the S_i and multiplies them by the taps
// in one carry-save tree of partial products, and the final add is left to
// the loop filter. The first pair of a beat reaches back to the last baud of the
// previous beat, which is tracked here.
module ous_tl_ted (
    clk,
    rst_n,
    itp_slot_cnt,
    itp_slot_data,
    itp_epoch,
    tl_restart,
    tl_target,
    tl_dec,
    tl_sum_s3
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAPS = 3;
  localparam integer HIST = 3;
  localparam integer SEQ_W = OUS_SLOTS + HIST;
  localparam integer TARGET_BITS = OUS_ZF_G2_LSB + OUS_TARGET_W;
  localparam integer NEG_W = OUS_ITP_W + 1;
  localparam integer TERMS = 2 * OUS_SLOTS;
  localparam integer TAP_SUM_W = 15;
  localparam integer TAP_PARTS = 5;
  localparam integer TAP_CS_W = TAP_PARTS * TAP_SUM_W;
  localparam integer ROWS = TAPS * OUS_TARGET_W;
  localparam integer SUM_W = 26;

  input wire clk;
  input wire rst_n;
  input wire [OUS_CNT_W-1:0] itp_slot_cnt;
  input wire [OUS_SLOTS*OUS_ITP_W-1:0] itp_slot_data;
  input wire [OUS_EPOCH_W-1:0] itp_epoch;
  input wire tl_restart;
  input wire [TARGET_BITS-1:0] tl_target;
  input wire [SEQ_W-1:0] tl_dec;
  output reg [2*SUM_W-1:0] tl_sum_s3;

  // Stage 1: last baud of the previous beat
  reg tl_last_valid_q;
  reg [OUS_EPOCH_W-1:0] tl_last_epoch_q;
  reg [OUS_ITP_W-1:0] tl_last_z_q;
  reg [OUS_ITP_W-1:0] tl_last_z;
  wire tl_any = itp_slot_cnt != {OUS_CNT_W{1'b0}};
  integer last;

  always @* begin
    tl_last_z = itp_slot_data[OUS_ITP_W-1:0];
    for (last = 1; last < OUS_SLOTS; last = last + 1) begin
      if (itp_slot_cnt > last[OUS_CNT_W-1:0]) tl_last_z = itp_slot_data[last*OUS_ITP_W+:OUS_ITP_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_last_valid_q <= 1'b0;
      tl_last_epoch_q <= {OUS_EPOCH_W{1'b0}};
      tl_last_z_q <= {OUS_ITP_W{1'b0}};
    end else if (tl_any) begin
      tl_last_valid_q <= 1'b1;
      tl_last_epoch_q <= itp_epoch;
      tl_last_z_q <= tl_last_z;
    end else if (tl_restart) begin
      tl_last_valid_q <= 1'b0;
    end
  end

  // Stage 1: pair enables, and each sample with its negation
  // Sample 0 of the register is the last baud of the previous beat, so pair k
  // takes samples k and k+1.
  wire [OUS_SLOTS-1:0] tl_pair_en;
  wire [(OUS_SLOTS+1)*OUS_ITP_W-1:0] tl_z = {itp_slot_data, tl_last_z_q};
  wire [(OUS_SLOTS+1)*NEG_W-1:0] tl_z_neg;

  assign tl_pair_en[0] = tl_last_valid_q && !tl_restart && (tl_last_epoch_q == itp_epoch) && tl_any;

  genvar slot;
  generate
    for (slot = 1; slot < OUS_SLOTS; slot = slot + 1) begin : g_enable
      localparam [OUS_CNT_W-1:0] SLOT_ID = slot;

      assign tl_pair_en[slot] = itp_slot_cnt > SLOT_ID;
    end

    for (slot = 0; slot <= OUS_SLOTS; slot = slot + 1) begin : g_negate
      wire [OUS_ITP_W-1:0] z = tl_z[slot*OUS_ITP_W+:OUS_ITP_W];

      assign tl_z_neg[slot*NEG_W+:NEG_W] = {NEG_W{1'b0}} - {z[OUS_ITP_W-1], z};
    end
  endgenerate

  reg [OUS_SLOTS-1:0] tl_pair_en_s1;
  reg [(OUS_SLOTS+1)*OUS_ITP_W-1:0] tl_z_s1;
  reg [(OUS_SLOTS+1)*NEG_W-1:0] tl_z_neg_s1;
  reg [TARGET_BITS-1:0] tl_target_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_pair_en_s1 <= {OUS_SLOTS{1'b0}};
      tl_z_s1 <= {((OUS_SLOTS + 1) * OUS_ITP_W) {1'b0}};
      tl_z_neg_s1 <= {((OUS_SLOTS + 1) * NEG_W) {1'b0}};
      tl_target_s1 <= {TARGET_BITS{1'b0}};
    end else begin
      tl_pair_en_s1 <= tl_pair_en;
      tl_z_s1 <= tl_z;
      tl_z_neg_s1 <= tl_z_neg;
      tl_target_s1 <= tl_target;
    end
  end

  // Stage 2: signed sums of samples, one per tap
  // Pair k adds z_k with the sign of a_(k-1-i) and subtracts z_(k-1) with the
  // sign of a_(k-i).
  wire [TAPS*TAP_CS_W-1:0] tl_tap_sum;

  genvar tap;
  genvar pair;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire [TERMS*TAP_SUM_W-1:0] terms;

      for (pair = 0; pair < OUS_SLOTS; pair = pair + 1) begin : g_pair
        wire enable = tl_pair_en_s1[pair];
        wire left_negate = !tl_dec[pair+HIST-1-tap];
        wire right_negate = tl_dec[pair+HIST-tap];
        wire [OUS_ITP_W-1:0] left_z = tl_z_s1[(pair+1)*OUS_ITP_W+:OUS_ITP_W];
        wire [NEG_W-1:0] left_z_neg = tl_z_neg_s1[(pair+1)*NEG_W+:NEG_W];
        wire [OUS_ITP_W-1:0] right_z = tl_z_s1[pair*OUS_ITP_W+:OUS_ITP_W];
        wire [NEG_W-1:0] right_z_neg = tl_z_neg_s1[pair*NEG_W+:NEG_W];
        wire [TAP_SUM_W-1:0] left = left_negate ?
            {{(TAP_SUM_W - NEG_W) {left_z_neg[NEG_W-1]}}, left_z_neg} :
            {{(TAP_SUM_W - OUS_ITP_W) {left_z[OUS_ITP_W-1]}}, left_z};
        wire [TAP_SUM_W-1:0] right = right_negate ?
            {{(TAP_SUM_W - NEG_W) {right_z_neg[NEG_W-1]}}, right_z_neg} :
            {{(TAP_SUM_W - OUS_ITP_W) {right_z[OUS_ITP_W-1]}}, right_z};

        assign terms[2*pair*TAP_SUM_W+:TAP_SUM_W] = {TAP_SUM_W{enable}} & left;
        assign terms[(2*pair+1)*TAP_SUM_W+:TAP_SUM_W] = {TAP_SUM_W{enable}} & right;
      end

      ous_tl_csa #(
          .OPERANDS(TERMS),
          .WIDTH   (TAP_SUM_W),
          .RESULTS (TAP_PARTS)
      ) u_tap_sum (
          .operands(terms),
          .total   (tl_tap_sum[tap*TAP_CS_W+:TAP_CS_W])
      );
    end
  endgenerate

  reg [TAPS*TAP_CS_W-1:0] tl_tap_sum_s2;
  reg [  TARGET_BITS-1:0] tl_target_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_tap_sum_s2 <= {(TAPS * TAP_CS_W) {1'b0}};
      tl_target_s2  <= {TARGET_BITS{1'b0}};
    end else begin
      tl_tap_sum_s2 <= tl_tap_sum;
      tl_target_s2  <= tl_target_s1;
    end
  end

  // Stage 3: partial products g_i[b] * S_i * 2^b, the sign bit of g_i negative
  wire [TAPS*OUS_TARGET_W-1:0] tl_taps = {
    tl_target_s2[OUS_ZF_G2_LSB+:OUS_TARGET_W],
    tl_target_s2[OUS_ZF_G1_LSB+:OUS_TARGET_W],
    tl_target_s2[OUS_ZF_G0_LSB+:OUS_TARGET_W]
  };
  wire [ROWS*SUM_W-1:0] tl_rows;
  wire [TAPS-1:0] tl_tap_sign;

  genvar bit_index;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_rows
      wire [TAP_SUM_W-1:0] tap_sum;
      wire [SUM_W-1:0] tap_ext = {{(SUM_W - TAP_SUM_W) {tap_sum[TAP_SUM_W-1]}}, tap_sum};

      ous_tl_csa #(
          .OPERANDS(TAP_PARTS),
          .WIDTH   (TAP_SUM_W)
      ) u_tap_add (
          .operands(tl_tap_sum_s2[tap*TAP_CS_W+:TAP_CS_W]),
          .total   (tap_sum)
      );

      assign tl_tap_sign[tap] = tl_taps[(tap+1)*OUS_TARGET_W-1];

      for (bit_index = 0; bit_index < OUS_TARGET_W; bit_index = bit_index + 1) begin : g_bit
        wire [SUM_W-1:0] shifted = tap_ext << bit_index;
        wire take = tl_taps[tap*OUS_TARGET_W+bit_index];

        if (bit_index == OUS_TARGET_W - 1) begin : g_sign
          assign tl_rows[(tap*OUS_TARGET_W+bit_index)*SUM_W+:SUM_W] = {SUM_W{take}} & ~shifted;
        end else begin : g_magnitude
          assign tl_rows[(tap*OUS_TARGET_W+bit_index)*SUM_W+:SUM_W] = {SUM_W{take}} & shifted;
        end
      end
    end
  endgenerate

  // Stage 3: one tree for the three products and the plus-one corrections
  wire [1:0] tl_sign_count = {1'b0, tl_tap_sign[0]} + {1'b0, tl_tap_sign[1]} +
      {1'b0, tl_tap_sign[2]};
  wire [2*SUM_W-1:0] tl_sum;

  ous_tl_csa #(
      .OPERANDS(ROWS + 1),
      .WIDTH   (SUM_W),
      .RESULTS (2)
  ) u_sum (
      .operands({{(SUM_W - 2) {1'b0}}, tl_sign_count, tl_rows}),
      .total   (tl_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tl_sum_s3 <= {(2 * SUM_W) {1'b0}};
    else tl_sum_s3 <= tl_sum;
  end

endmodule
