// Look-ahead DFE slicer over the slots of one beat.
// Stage 1 compares each slot with the four thresholds g1*a1 + g2*a2. Stage 2
// resolves the decisions with a chain of four-way selects that carries a_(k-1)
// and a_(k-2) from slot to slot and from beat to beat, so the recurrence is
// one cycle. The decisions also go straight to the detector in stage 2.
module ous_tl_slicer (
    clk,
    rst_n,
    itp_slot_data,
    tl_isi_taps,
    tl_cnt_s1,
    tl_restart_s1,
    tl_slot_sample,
    tl_slot_bit,
    tl_dec
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAND = 4;
  localparam integer HIST = 3;
  localparam integer SEQ_W = OUS_SLOTS + HIST;
  localparam integer ISI_BITS = OUS_ZF_G2_LSB + OUS_TARGET_W - OUS_ZF_G1_LSB;
  localparam integer EXT_W = OUS_IDEAL_W - OUS_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire [OUS_SLOTS*OUS_ITP_W-1:0] itp_slot_data;
  input wire [ISI_BITS-1:0] tl_isi_taps;
  input wire [OUS_CNT_W-1:0] tl_cnt_s1;
  input wire tl_restart_s1;
  output reg [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  output reg [OUS_SLOTS-1:0] tl_slot_bit;
  output reg [SEQ_W-1:0] tl_dec;

  // Thresholds, candidate index {a1, a2} with 1 standing for +1
  wire signed [OUS_TARGET_W-1:0] tl_g1 = tl_isi_taps[0+:OUS_TARGET_W];
  wire signed [OUS_TARGET_W-1:0] tl_g2 = tl_isi_taps[OUS_ZF_G2_LSB-OUS_ZF_G1_LSB+:OUS_TARGET_W];
  wire signed [OUS_IDEAL_W-1:0] tl_g1_ext = {{EXT_W{tl_g1[OUS_TARGET_W-1]}}, tl_g1};
  wire signed [OUS_IDEAL_W-1:0] tl_g2_ext = {{EXT_W{tl_g2[OUS_TARGET_W-1]}}, tl_g2};
  wire signed [OUS_IDEAL_W-1:0] tl_th_mm = -tl_g1_ext - tl_g2_ext;
  wire signed [OUS_IDEAL_W-1:0] tl_th_mp = -tl_g1_ext + tl_g2_ext;
  wire signed [OUS_IDEAL_W-1:0] tl_th_pm = tl_g1_ext - tl_g2_ext;
  wire signed [OUS_IDEAL_W-1:0] tl_th_pp = tl_g1_ext + tl_g2_ext;

  // Stage 1: compares and stream samples
  wire [OUS_SLOTS*CAND-1:0] tl_cmp;
  wire [OUS_SLOTS*OUS_STREAM_W-1:0] tl_sample;

  genvar slot;
  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_compare
      wire signed [OUS_ITP_W-1:0] z = itp_slot_data[slot*OUS_ITP_W+:OUS_ITP_W];
      wire signed [OUS_IDEAL_W-1:0] z_ext = {{(OUS_IDEAL_W - OUS_ITP_W) {z[OUS_ITP_W-1]}}, z};
      wire [OUS_ITP_W-2:0] z_quarter = {z[OUS_ITP_W-1], z[OUS_ITP_W-1:2]} +
          {{(OUS_ITP_W - 2) {1'b0}}, z[1]};

      assign tl_cmp[slot*CAND+0] = z_ext >= tl_th_mm;
      assign tl_cmp[slot*CAND+1] = z_ext >= tl_th_mp;
      assign tl_cmp[slot*CAND+2] = z_ext >= tl_th_pm;
      assign tl_cmp[slot*CAND+3] = z_ext >= tl_th_pp;

      // round_2 reaches +128 only from the top code, so one clamp is enough
      assign tl_sample[slot*OUS_STREAM_W+:OUS_STREAM_W] =
          (z_quarter[OUS_ITP_W-2] != z_quarter[OUS_ITP_W-3]) ?
          {z_quarter[OUS_ITP_W-2], {(OUS_STREAM_W - 1) {~z_quarter[OUS_ITP_W-2]}}} :
          z_quarter[OUS_STREAM_W-1:0];
    end
  endgenerate

  reg [OUS_SLOTS*CAND-1:0] tl_cmp_s1;
  reg [OUS_SLOTS*OUS_STREAM_W-1:0] tl_sample_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_cmp_s1 <= {(OUS_SLOTS * CAND) {1'b0}};
      tl_sample_s1 <= {(OUS_SLOTS * OUS_STREAM_W) {1'b0}};
    end else begin
      tl_cmp_s1 <= tl_cmp;
      tl_sample_s1 <= tl_sample;
    end
  end

  // Stage 2: decision chain
  // tl_dec[m+3] holds a_m for m = -3 .. 6, with 1 for +1.
  reg [HIST-1:0] tl_hist_q;
  reg [CAND-1:0] tl_cand;
  integer k;

  always @* begin
    tl_dec = {SEQ_W{1'b0}};
    if (!tl_restart_s1) tl_dec[HIST-1:0] = tl_hist_q;
    for (k = 0; k < OUS_SLOTS; k = k + 1) begin
      tl_cand = tl_cmp_s1[k*CAND+:CAND];
      tl_dec[k+HIST] = tl_cand[{tl_dec[k+HIST-1], tl_dec[k+HIST-2]}];
    end
  end

  // Stage 2: outputs, with unused slots cleared
  wire [OUS_SLOTS-1:0] tl_slot_mask;
  wire [OUS_SLOTS*OUS_STREAM_W-1:0] tl_sample_kept;

  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_mask
      localparam [OUS_CNT_W-1:0] SLOT_ID = slot;

      assign tl_slot_mask[slot] = tl_cnt_s1 > SLOT_ID;
      assign tl_sample_kept[slot*OUS_STREAM_W+:OUS_STREAM_W] =
          {OUS_STREAM_W{tl_slot_mask[slot]}} & tl_sample_s1[slot*OUS_STREAM_W+:OUS_STREAM_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_hist_q <= {HIST{1'b0}};
      tl_slot_sample <= {(OUS_SLOTS * OUS_STREAM_W) {1'b0}};
      tl_slot_bit <= {OUS_SLOTS{1'b0}};
    end else begin
      tl_hist_q <= tl_dec[{1'b0, tl_cnt_s1}+:HIST];
      tl_slot_sample <= tl_sample_kept;
      tl_slot_bit <= tl_dec[HIST+:OUS_SLOTS] & tl_slot_mask;
    end
  end

endmodule
