// NCO and interpolators. The NCO finds the baud instants of the beat that is
// on lad_* in the same cycle, and the Farrow banks interpolate that beat one
// cycle later, once the first samples of the next beat have arrived. With two
// readers each bank shifts the instants by its reader's offset, which the
// core has clamped.
// Slots of NCO beat t leave in cycle t+4, and a loop result on tl_loop_* or
// an acquisition hand-off on acq_* is registered and steers the NCO in the
// following cycle.
module ous_itp #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    lad_data,
    lad_sf,
    lad_hold,
    cfg_step,
    cfg_freq_lim,
    cfg_acq_mode,
    cfg_offset,
    tl_loop_valid,
    tl_loop_adj,
    tl_loop_dstep,
    tl_loop_epoch,
    acq_handoff,
    acq_release,
    acq_jump,
    acq_step,
    itp_slot_cnt,
    itp_slot_data,
    itp_slot_lane,
    itp_slot_mu,
    itp_slot_pos,
    itp_bidx,
    itp_sidx,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold,
    itp_start_phase,
    itp_step,
    itp_step_sat,
    itp_freq_lim,
    itp_wrap,
    itp_wrap_valid
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = OUS_LANES * OUS_FSE_W;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer LANE_MU_W = OUS_LANES * OUS_MU_W;
  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer POS_W = OUS_LANE_W + 1;
  localparam integer SLOT_POS_W = POS_W + OUS_MU_W;
  localparam integer POS_STAGES = 3;
  localparam [POS_W-1:0] POS_SHIFT = 2;

  input wire clk;
  input wire rst_n;
  input wire [READERS*BEAT_W-1:0] lad_data;
  input wire [OUS_SF_W-1:0] lad_sf;
  input wire lad_hold;
  input wire [OUS_STEP_W-1:0] cfg_step;
  input wire [OUS_ZF_FLIM_FIELD_W-1:0] cfg_freq_lim;
  input wire [31:0] cfg_acq_mode;
  /* verilator lint_off UNUSEDSIGNAL */
  // A single reader has no offset. Each offset is within [-128, 128].
  input wire [READERS*OUS_ZF_OFS_W-1:0] cfg_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tl_loop_valid;
  input wire [OUS_ADJ_W-1:0] tl_loop_adj;
  input wire [OUS_DSTEP_W-1:0] tl_loop_dstep;
  input wire [OUS_EPOCH_W-1:0] tl_loop_epoch;
  input wire acq_handoff;
  input wire acq_release;
  input wire [OUS_ADJ_W-1:0] acq_jump;
  input wire [OUS_STEP_W-1:0] acq_step;
  output wire [OUS_CNT_W-1:0] itp_slot_cnt;
  output wire [READERS*SLOT_BUS_W-1:0] itp_slot_data;
  output wire [LANE_BUS_W-1:0] itp_slot_lane;
  output wire [MU_BUS_W-1:0] itp_slot_mu;
  output wire [READERS*SLOT_POS_W-1:0] itp_slot_pos;
  output wire [OUS_BIDX_W-1:0] itp_bidx;
  output wire [OUS_SIDX_W-1:0] itp_sidx;
  output wire [OUS_EPOCH_W-1:0] itp_epoch;
  output wire itp_track;
  output wire [OUS_SF_W-1:0] itp_sf;
  output wire itp_hold;
  output wire [OUS_PHASE_W-1:0] itp_start_phase;
  output wire [OUS_STEP_W-1:0] itp_step;
  output wire itp_step_sat;
  output wire itp_freq_lim;
  output wire [OUS_AS_WRAP_W-1:0] itp_wrap;
  output wire itp_wrap_valid;

  genvar reader;

  // NCO
  wire [OUS_CNT_W-1:0] itp_cnt_s1;
  wire [LANE_BUS_W-1:0] itp_lane_s1;
  wire [MU_BUS_W-1:0] itp_mu_s1;
  wire [OUS_SF_W-1:0] itp_sf_s1;
  wire itp_hold_s1;
  wire [OUS_EPOCH_W-1:0] itp_epoch_s1;
  wire itp_release_s1;
  wire [OUS_AS_WRAP_W-1:0] itp_wrap_s1;

  ous_nco u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .lad_sf           (lad_sf),
      .lad_hold         (lad_hold),
      .cfg_step         (cfg_step),
      .cfg_freq_lim     (cfg_freq_lim),
      .tl_loop_valid    (tl_loop_valid),
      .tl_loop_adj      (tl_loop_adj),
      .tl_loop_dstep    (tl_loop_dstep),
      .tl_loop_epoch    (tl_loop_epoch),
      .acq_handoff      (acq_handoff),
      .acq_release      (acq_release),
      .acq_jump         (acq_jump),
      .acq_step         (acq_step),
      .itp_cnt_s1       (itp_cnt_s1),
      .itp_lane_s1      (itp_lane_s1),
      .itp_mu_s1        (itp_mu_s1),
      .itp_sf_s1        (itp_sf_s1),
      .itp_hold_s1      (itp_hold_s1),
      .itp_epoch_s1     (itp_epoch_s1),
      .itp_release_s1   (itp_release_s1),
      .itp_wrap_s1      (itp_wrap_s1),
      .itp_wrap_valid_s1(itp_wrap_valid),
      .itp_start_phase  (itp_start_phase),
      .itp_step         (itp_step),
      .itp_step_sat     (itp_step_sat),
      .itp_freq_lim     (itp_freq_lim)
  );

  // The hand-off's m leaves for ACQ_STEP from a register
  assign itp_wrap = itp_wrap_s1;

  // Indexes, tracking and slot pipeline
  wire [ OUS_CNT_W-1:0] itp_cnt_s3;
  wire [LANE_BUS_W-1:0] itp_lane_s3;

  ous_itp_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .lad_sf        (lad_sf),
      .cfg_acq_mode  (cfg_acq_mode),
      .itp_cnt_s1    (itp_cnt_s1),
      .itp_lane_s1   (itp_lane_s1),
      .itp_mu_s1     (itp_mu_s1),
      .itp_sf_s1     (itp_sf_s1),
      .itp_hold_s1   (itp_hold_s1),
      .itp_epoch_s1  (itp_epoch_s1),
      .itp_release_s1(itp_release_s1),
      .itp_wrap_s1   (itp_wrap_s1),
      .itp_cnt_s3    (itp_cnt_s3),
      .itp_lane_s3   (itp_lane_s3),
      .itp_slot_cnt  (itp_slot_cnt),
      .itp_slot_lane (itp_slot_lane),
      .itp_slot_mu   (itp_slot_mu),
      .itp_bidx      (itp_bidx),
      .itp_sidx      (itp_sidx),
      .itp_epoch     (itp_epoch),
      .itp_track     (itp_track),
      .itp_sf        (itp_sf),
      .itp_hold      (itp_hold)
  );

  // Phase of every lane
  wire [LANE_MU_W-1:0] itp_lane_mu;

  ous_itp_lane_dec u_lane_dec (
      .itp_lane_s1(itp_lane_s1),
      .itp_mu_s1  (itp_mu_s1),
      .itp_lane_mu(itp_lane_mu)
  );

  // One interpolator bank per reader, with its offset when there are two
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      wire [OUS_ZF_OFS_W-1:0] offset;

      if (READERS > 1) begin : g_offset
        wire start = lad_sf[OUS_SF_START] & ~lad_sf[OUS_SF_ZERR];
        reg [OUS_ZF_OFS_W-1:0] offset_q;

        // Taken with the start beat on lad_*, which the banks reach a cycle later
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            offset_q <= {OUS_ZF_OFS_W{1'b0}};
          end else if (start) begin
            offset_q <= cfg_offset[reader*OUS_ZF_OFS_W+:OUS_ZF_OFS_W];
          end
        end

        assign offset = offset_q;
      end else begin : g_single
        assign offset = {OUS_ZF_OFS_W{1'b0}};
      end

      // Where this bank interpolates slot 0, as lane plus 2 and mu, for the
      // regressor of the reader's LMS; it rides beside the slots
      wire signed [2:0] offset_int = offset[OUS_ZF_OFS_W-1:OUS_MU_W];
      wire [OUS_MU_W:0] slot0_mu = {1'b0, itp_mu_s1[OUS_MU_W-1:0]} + {1'b0, offset[OUS_MU_W-1:0]};
      wire [POS_W-1:0] slot0_pos = {1'b0, itp_lane_s1[OUS_LANE_W-1:0]} +
          {offset_int[2], offset_int} + {{(POS_W - 1) {1'b0}}, slot0_mu[OUS_MU_W]} + POS_SHIFT;
      reg [POS_STAGES*SLOT_POS_W-1:0] slot0_line;

      always @(posedge clk) begin
        slot0_line <= {
          slot0_line[(POS_STAGES-1)*SLOT_POS_W-1:0], slot0_pos, slot0_mu[OUS_MU_W-1:0]
        };
      end

      assign itp_slot_pos[reader*SLOT_POS_W+:SLOT_POS_W] = slot0_line[POS_STAGES*SLOT_POS_W-1-:SLOT_POS_W];

      ous_itp_bank #(
          .OFFSET((READERS > 1) ? 1 : 0)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .lad_data     (lad_data[reader*BEAT_W+:BEAT_W]),
          .itp_offset   (offset),
          .itp_lane_mu  (itp_lane_mu),
          .itp_cnt_s3   (itp_cnt_s3),
          .itp_lane_s3  (itp_lane_s3),
          .itp_slot_data(itp_slot_data[reader*SLOT_BUS_W+:SLOT_BUS_W])
      );
    end
  endgenerate

endmodule
