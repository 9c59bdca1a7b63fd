// Ouessant-RC core, shared by the single- and dual-reader tops.
//
// The core chains the fixed-latency units from the ADC to the packer and
// closes the timing loop from the slicer back to the NCO and the LMS loop
// from the slicer back to the equalizer. Acquisition taps the equalizer
// output ahead of the look-ahead delay and hands its result to the NCO with
// the delayed beats. The zone fields reach every unit from the staging
// registers of ous_ctl, and each unit captures them on its own sector-start
// beat. The reader offsets are clamped here, once for the interpolator and
// acquisition.
module ous_core #(
    parameter integer READERS = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [READERS*48-1:0] adc_data,
    input  wire                  rd_gate,
    input  wire [           3:0] zone_sel,
    input  wire                  apb_psel,
    input  wire                  apb_penable,
    input  wire                  apb_pwrite,
    input  wire [          11:0] apb_paddr,
    input  wire [          31:0] apb_pwdata,
    input  wire [           3:0] apb_pstrb,
    input  wire [           2:0] apb_pprot,
    output wire                  apb_pready,
    output wire [          31:0] apb_prdata,
    output wire                  apb_pslverr,
    output wire                  axis_tvalid,
    input  wire                  axis_tready,
    output wire [          63:0] axis_tdata,
    output wire [           8:0] axis_tuser,
    output wire [           7:0] axis_tkeep,
    output wire                  axis_tlast,
    output wire [           3:0] axis_tdest,
    output wire                  irq
);

  `include "ous_defs.vh"
  `include "ous_regs.vh"

  localparam integer BEAT_FSE_W = OUS_LANES * OUS_FSE_W;
  localparam integer LAD_W = READERS * BEAT_FSE_W + OUS_SF_W + 1;
  localparam integer LMS_POS_W = (READERS == 2) ? OUS_LANE_W + 1 : OUS_LANE_W;
  localparam integer SLOT_POS_W = OUS_LANE_W + 1 + OUS_MU_W;
  localparam integer POS_DELAY = OUS_LAT_JEQ + OUS_LAT_TL;
  localparam [31:0] OFS_FULL = OUS_OFS_MAX;
  localparam [OUS_ZF_OFS_W-1:0] OFS_HIGH = OFS_FULL[OUS_ZF_OFS_W-1:0];
  localparam [OUS_ZF_OFS_W-1:0] OFS_LOW = ~OFS_HIGH + 1'b1;

  // Reset release
  wire core_rst_n;

  ous_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(core_rst_n)
  );

  // Register file and sequencer
  wire [                      OUS_SF_W-1:0] ctl_sf;
  // The reserved bits of the staging copy have no reader, nor has any
  // two-reader word with one reader.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 OUS_ZONE_BITS-1:0] ctl_zone_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                              31:0] ctl_sync_pattern;
  wire [                              31:0] ctl_sync_ctrl;
  wire [                              31:0] ctl_sync_window;
  wire [                              31:0] ctl_ta_ctrl;
  wire [                              31:0] ctl_dropout_ctrl;

  wire [                       READERS-1:0] fe_hold_event;
  wire [                    OUS_STEP_W-1:0] itp_step;
  wire                                      itp_step_sat;
  wire                                      itp_freq_lim;
  wire [                               1:0] itp_wrap;
  wire                                      itp_wrap_valid;
  wire                                      sm_found;
  wire [                    OUS_BIDX_W-1:0] sm_stamp_bidx;
  wire [                   OUS_STAMP_W-1:0] sm_stamp_time;
  wire                                      sm_miss;
  wire                                      pck_close_valid;
  wire [                              21:0] pck_close_info;
  wire                                      pck_tlast_written;
  wire                                      pck_overflow;
  wire                                      pck_close_lost;
  wire                                      acq_fail;
  wire                                      acq_rb_valid;
  wire [                              31:0] acq_rb_step;
  wire [                              31:0] acq_rb_phase;
  wire [                              31:0] acq_rb_mag;
  wire [READERS*OUS_FSE_TAPS*OUS_TAP_W-1:0] fse_taps;
  // The readers share the sequencer, so the end flag of reader 0 stands for both
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       READERS-1:0] fse_end;
  /* verilator lint_on UNUSEDSIGNAL */

  ous_ctl #(
      .READERS(READERS)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .rd_gate          (rd_gate),
      .zone_sel         (zone_sel),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .ctl_sf           (ctl_sf),
      .ctl_zone_stage   (ctl_zone_stage),
      .ctl_sync_pattern (ctl_sync_pattern),
      .ctl_sync_ctrl    (ctl_sync_ctrl),
      .ctl_sync_window  (ctl_sync_window),
      .ctl_ta_ctrl      (ctl_ta_ctrl),
      .ctl_dropout_ctrl (ctl_dropout_ctrl),
      .irq              (irq),
      .fe_hold_event    (|fe_hold_event),
      .itp_step         (itp_step),
      .itp_step_sat     (itp_step_sat),
      .itp_freq_lim     (itp_freq_lim),
      .itp_wrap         (itp_wrap),
      .itp_wrap_valid   (itp_wrap_valid),
      .sm_found         (sm_found),
      .sm_stamp_bidx    (sm_stamp_bidx),
      .sm_stamp_time    (sm_stamp_time),
      .sm_miss          (sm_miss),
      .acq_fail         (acq_fail),
      .acq_rb_valid     (acq_rb_valid),
      .acq_rb_step      (acq_rb_step),
      .acq_rb_phase     (acq_rb_phase),
      .acq_rb_mag       (acq_rb_mag),
      .pck_close_valid  (pck_close_valid),
      .pck_close_info   (pck_close_info),
      .pck_tlast_written(pck_tlast_written),
      .pck_overflow     (pck_overflow),
      .pck_close_lost   (pck_close_lost),
      .fse_taps         (fse_taps),
      .fse_end          (fse_end[0])
  );

  // Zone fields, upper bits reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] zone_step = ctl_zone_stage[32*OUS_ZW_STEP+:32];
  wire [31:0] zone_fe_ctrl = ctl_zone_stage[32*OUS_ZW_FE_CTRL+:32];
  wire [31:0] zone_fe_gain = ctl_zone_stage[32*OUS_ZW_FE_GAIN+:32];
  wire [31:0] zone_fse_ctrl = ctl_zone_stage[32*OUS_ZW_FSE_CTRL+:32];
  wire [31:0] zone_target = ctl_zone_stage[32*OUS_ZW_TARGET+:32];
  wire [31:0] zone_loop_gain = ctl_zone_stage[32*OUS_ZW_LOOP_GAIN+:32];
  wire [31:0] zone_gear = ctl_zone_stage[32*OUS_ZW_GEAR+:32];
  wire [31:0] zone_rstep = ctl_zone_stage[32*OUS_ZW_RSTEP+:32];
  wire [31:0] zone_acq_mode = ctl_zone_stage[32*OUS_ZW_ACQ_MODE+:32];
  wire [31:0] zone_acq_win = ctl_zone_stage[32*OUS_ZW_ACQ_WIN+:32];
  wire [31:0] zone_acq_limit = ctl_zone_stage[32*OUS_ZW_ACQ_LIMIT+:32];
  wire [31:0] zone_acq_ref = ctl_zone_stage[32*OUS_ZW_ACQ_REF+:32];
  wire [159:0] zone_jeq = ctl_zone_stage[32*OUS_ZW_JEQ_TAP0+:160];
  wire [31:0] zone_offset = ctl_zone_stage[32*OUS_ZW_OFFSET+:32];
  wire [31:0] zone_freq_lim = ctl_zone_stage[32*OUS_ZW_FREQ_LIM+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  // Joint taps, reader r at [50r+10i+9:50r+10i] for tap m = i-2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*OUS_JEQ_TAPS*OUS_JEQ_TAP_W-1:0] zone_jeq_taps;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar joint_tap;
  generate
    for (joint_tap = 0; joint_tap < OUS_JEQ_TAPS; joint_tap = joint_tap + 1) begin : g_joint_tap
      assign zone_jeq_taps[OUS_JEQ_TAP_W*joint_tap+:OUS_JEQ_TAP_W] =
          ctl_zone_stage[32*(OUS_ZW_JEQ_TAP0+joint_tap)+OUS_ZF_JEQ0_LSB+:OUS_ZF_JEQ_W];
      assign zone_jeq_taps[OUS_JEQ_TAP_W*(OUS_JEQ_TAPS+joint_tap)+:OUS_JEQ_TAP_W] =
          ctl_zone_stage[32*(OUS_ZW_JEQ_TAP0+joint_tap)+OUS_ZF_JEQ1_LSB+:OUS_ZF_JEQ_W];
    end
  endgenerate

  // Equalizer taps, two per zone word
  wire [OUS_FSE_TAPS*OUS_TAP_W-1:0] zone_fse_taps;

  genvar tap;
  generate
    for (tap = 0; tap < OUS_FSE_TAPS; tap = tap + 1) begin : g_tap
      assign zone_fse_taps[OUS_TAP_W*tap+:OUS_TAP_W] =
          ctl_zone_stage[32*(OUS_ZW_FSE_TAP0+tap/2)+16*(tap%2)+:OUS_TAP_W];
    end
  endgenerate

  // Error sign of each beat's first baud, and where each reader took it
  wire                            tl_lms_valid;
  wire                            tl_lms_err_neg;
  wire [OUS_SLOTS*OUS_LANE_W-1:0] tl_slot_lane;
  wire [  OUS_SLOTS*OUS_MU_W-1:0] tl_slot_mu;
  wire [   READERS*LMS_POS_W-1:0] lms_pos;
  wire [    READERS*OUS_MU_W-1:0] lms_mu;
  wire [             READERS-1:0] lms_flip;

  // Front end and equalizer per reader
  wire [  READERS*BEAT_FSE_W-1:0] fse_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The readers share the sequencer, so the flags of reader 0 stand for all
  wire [    READERS*OUS_SF_W-1:0] fse_sf;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             READERS-1:0] fse_hold;
  wire [READERS*OUS_ZF_OFS_W-1:0] zone_offsets;

  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      wire [OUS_LANES*OUS_FE_W-1:0] fe_data;
      wire [          OUS_SF_W-1:0] fe_sf;
      wire                          fe_hold;

      ous_fe u_fe (
          .clk             (clk),
          .rst_n           (core_rst_n),
          .adc_data        (adc_data[48*reader+:48]),
          .ctl_sf          (ctl_sf),
          .cfg_fe_ctrl     (zone_fe_ctrl),
          .cfg_fe_gain     (zone_fe_gain[OUS_GAIN_W-1:0]),
          .cfg_ta_ctrl     (ctl_ta_ctrl),
          .cfg_dropout_ctrl(ctl_dropout_ctrl),
          .fe_data         (fe_data),
          .fe_sf           (fe_sf),
          .fe_hold         (fe_hold),
          .fe_hold_event   (fe_hold_event[reader])
      );

      ous_fse #(
          .READERS(READERS)
      ) u_fse (
          .clk           (clk),
          .rst_n         (core_rst_n),
          .fe_data       (fe_data),
          .fe_sf         (fe_sf),
          .fe_hold       (fe_hold),
          .cfg_fse_taps  (zone_fse_taps),
          .cfg_fse_ctrl  (zone_fse_ctrl),
          .cfg_fse_flip  (lms_flip[reader]),
          .tl_lms_valid  (tl_lms_valid),
          .tl_lms_err_neg(tl_lms_err_neg),
          .tl_lms_lane   (lms_pos[LMS_POS_W*reader+:LMS_POS_W]),
          .tl_lms_mu     (lms_mu[OUS_MU_W*reader+:OUS_MU_W]),
          .fse_data      (fse_data[BEAT_FSE_W*reader+:BEAT_FSE_W]),
          .fse_sf        (fse_sf[OUS_SF_W*reader+:OUS_SF_W]),
          .fse_hold      (fse_hold[reader]),
          .fse_taps      (fse_taps[OUS_FSE_TAPS*OUS_TAP_W*reader+:OUS_FSE_TAPS*OUS_TAP_W]),
          .fse_end       (fse_end[reader])
      );

      // Reader offset clamped to [-128, 128], in the cycle of the field
      wire [OUS_ZF_OFS_W-1:0] ofs_field = zone_offset[16*reader+:OUS_ZF_OFS_W];
      wire ofs_below = ofs_field[OUS_ZF_OFS_W-1] && (ofs_field < OFS_LOW);
      wire ofs_above = !ofs_field[OUS_ZF_OFS_W-1] && (ofs_field > OFS_HIGH);

      assign zone_offsets[OUS_ZF_OFS_W*reader+:OUS_ZF_OFS_W] = ofs_below ? OFS_LOW :
          ofs_above ? OFS_HIGH : ofs_field;
    end
  endgenerate

  // Acquisition on the equalizer output
  wire                   acq_handoff;
  wire                   acq_release;
  wire [  OUS_ADJ_W-1:0] acq_jump;
  wire [ OUS_STEP_W-1:0] acq_step;
  wire                   acq_bad;
  wire [OUS_PHASE_W-1:0] itp_start_phase;

  ous_acq #(
      .READERS(READERS)
  ) u_acq (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .fse_data       (fse_data),
      .fse_sf         (fse_sf[OUS_SF_W-1:0]),
      .fse_hold       (|fse_hold),
      .cfg_step       (zone_step[OUS_STEP_W-1:0]),
      .cfg_rstep      (zone_rstep[OUS_RSTEP_W-1:0]),
      .cfg_acq_mode   (zone_acq_mode),
      .cfg_acq_win    (zone_acq_win),
      .cfg_acq_limit  (zone_acq_limit),
      .cfg_acq_ref    (zone_acq_ref),
      .cfg_offset     (zone_offsets),
      .cfg_jeq        (zone_jeq),
      .itp_start_phase(itp_start_phase),
      .acq_handoff    (acq_handoff),
      .acq_release    (acq_release),
      .acq_jump       (acq_jump),
      .acq_step       (acq_step),
      .acq_fail       (acq_fail),
      .acq_bad        (acq_bad),
      .acq_rb_valid   (acq_rb_valid),
      .acq_rb_step    (acq_rb_step),
      .acq_rb_phase   (acq_rb_phase),
      .acq_rb_mag     (acq_rb_mag)
  );

  // Look-ahead delay; the readers share one clock, so reader 0 carries the flags
  wire [LAD_W-1:0] lad_out;
  wire [READERS*BEAT_FSE_W-1:0] lad_data = lad_out[READERS*BEAT_FSE_W-1:0];
  wire [OUS_SF_W-1:0] lad_sf = lad_out[READERS*BEAT_FSE_W+:OUS_SF_W];
  wire lad_hold = lad_out[LAD_W-1];

  ous_lad #(
      .WIDTH (LAD_W),
      .DEPTH (OUS_LAD_DEPTH),
      .CTRL_W(OUS_SF_W + 1)
  ) u_lad (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .lad_in ({|fse_hold, fse_sf[OUS_SF_W-1:0], fse_data}),
      .lad_out(lad_out)
  );

  // Interpolator
  wire                                   tl_loop_valid;
  wire [                  OUS_ADJ_W-1:0] tl_loop_adj;
  wire [                OUS_DSTEP_W-1:0] tl_loop_dstep;
  wire [                OUS_EPOCH_W-1:0] tl_loop_epoch;

  wire [                  OUS_CNT_W-1:0] itp_slot_cnt;
  wire [READERS*OUS_SLOTS*OUS_ITP_W-1:0] itp_slot_data;
  wire [       OUS_SLOTS*OUS_LANE_W-1:0] itp_slot_lane;
  wire [         OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  // One reader takes its LMS position from the slicer's slot lanes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         READERS*SLOT_POS_W-1:0] itp_slot_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 OUS_BIDX_W-1:0] itp_bidx;
  wire [                 OUS_SIDX_W-1:0] itp_sidx;
  wire [                OUS_EPOCH_W-1:0] itp_epoch;
  wire                                   itp_track;
  wire [                   OUS_SF_W-1:0] itp_sf;
  wire                                   itp_hold;

  ous_itp #(
      .READERS(READERS)
  ) u_itp (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .lad_data       (lad_data),
      .lad_sf         (lad_sf),
      .lad_hold       (lad_hold),
      .cfg_step       (zone_step[OUS_STEP_W-1:0]),
      .cfg_freq_lim   (zone_freq_lim[OUS_ZF_FLIM_FIELD_W-1:0]),
      .cfg_acq_mode   (zone_acq_mode),
      .cfg_offset     (zone_offsets),
      .tl_loop_valid  (tl_loop_valid),
      .tl_loop_adj    (tl_loop_adj),
      .tl_loop_dstep  (tl_loop_dstep),
      .tl_loop_epoch  (tl_loop_epoch),
      .acq_handoff    (acq_handoff),
      .acq_release    (acq_release),
      .acq_jump       (acq_jump),
      .acq_step       (acq_step),
      .itp_slot_cnt   (itp_slot_cnt),
      .itp_slot_data  (itp_slot_data),
      .itp_slot_lane  (itp_slot_lane),
      .itp_slot_mu    (itp_slot_mu),
      .itp_slot_pos   (itp_slot_pos),
      .itp_bidx       (itp_bidx),
      .itp_sidx       (itp_sidx),
      .itp_epoch      (itp_epoch),
      .itp_track      (itp_track),
      .itp_sf         (itp_sf),
      .itp_hold       (itp_hold),
      .itp_start_phase(itp_start_phase),
      .itp_step       (itp_step),
      .itp_step_sat   (itp_step_sat),
      .itp_freq_lim   (itp_freq_lim),
      .itp_wrap       (itp_wrap),
      .itp_wrap_valid (itp_wrap_valid)
  );

  // Joint stream: the joint equalizer with two readers, reader 0 with one
  wire [           OUS_CNT_W-1:0] jeq_slot_cnt;
  wire [ OUS_SLOTS*OUS_ITP_W-1:0] jeq_slot_data;
  wire [OUS_SLOTS*OUS_LANE_W-1:0] jeq_slot_lane;
  wire [  OUS_SLOTS*OUS_MU_W-1:0] jeq_slot_mu;
  wire [          OUS_BIDX_W-1:0] jeq_bidx;
  wire [          OUS_SIDX_W-1:0] jeq_sidx;
  wire [         OUS_EPOCH_W-1:0] jeq_epoch;
  wire                            jeq_track;
  wire [            OUS_SF_W-1:0] jeq_sf;
  wire                            jeq_hold;

  generate
    if (READERS == 2) begin : g_joint
      ous_jeq u_jeq (
          .clk          (clk),
          .rst_n        (core_rst_n),
          .itp_slot_cnt (itp_slot_cnt),
          .itp_slot_data(itp_slot_data),
          .itp_slot_lane(itp_slot_lane),
          .itp_slot_mu  (itp_slot_mu),
          .itp_bidx     (itp_bidx),
          .itp_sidx     (itp_sidx),
          .itp_epoch    (itp_epoch),
          .itp_track    (itp_track),
          .itp_sf       (itp_sf),
          .itp_hold     (itp_hold),
          .lad_sf       (lad_sf),
          .cfg_jeq_taps (zone_jeq_taps),
          .jeq_slot_cnt (jeq_slot_cnt),
          .jeq_slot_data(jeq_slot_data),
          .jeq_slot_lane(jeq_slot_lane),
          .jeq_slot_mu  (jeq_slot_mu),
          .jeq_bidx     (jeq_bidx),
          .jeq_sidx     (jeq_sidx),
          .jeq_epoch    (jeq_epoch),
          .jeq_track    (jeq_track),
          .jeq_sf       (jeq_sf),
          .jeq_hold     (jeq_hold)
      );

      // Each reader's slot 0 position follows its baud through the joint
      // equalizer and the slicer, to meet the joint error sign
      reg [POS_DELAY*READERS*SLOT_POS_W-1:0] lms_pos_line;

      always @(posedge clk) begin
        lms_pos_line <= {lms_pos_line[(POS_DELAY-1)*READERS*SLOT_POS_W-1:0], itp_slot_pos};
      end

      for (reader = 0; reader < READERS; reader = reader + 1) begin : g_lms
        wire [SLOT_POS_W-1:0] pos = lms_pos_line[(POS_DELAY-1)*READERS*SLOT_POS_W+reader*SLOT_POS_W+:SLOT_POS_W];

        assign lms_pos[LMS_POS_W*reader+:LMS_POS_W] = pos[SLOT_POS_W-1:OUS_MU_W];
        assign lms_mu[OUS_MU_W*reader+:OUS_MU_W] = pos[OUS_MU_W-1:0];
        assign lms_flip[reader] = zone_jeq_taps[OUS_JEQ_TAP_W*(OUS_JEQ_TAPS*reader+2)+OUS_JEQ_TAP_W-1];
      end
    end else begin : g_single
      assign jeq_slot_cnt  = itp_slot_cnt;
      assign jeq_slot_data = itp_slot_data[OUS_SLOTS*OUS_ITP_W-1:0];
      assign jeq_slot_lane = itp_slot_lane;
      assign jeq_slot_mu   = itp_slot_mu;
      assign jeq_bidx      = itp_bidx;
      assign jeq_sidx      = itp_sidx;
      assign jeq_epoch     = itp_epoch;
      assign jeq_track     = itp_track;
      assign jeq_sf        = itp_sf;
      assign jeq_hold      = itp_hold;
      assign lms_pos       = tl_slot_lane[OUS_LANE_W-1:0];
      assign lms_mu        = tl_slot_mu[OUS_MU_W-1:0];
      assign lms_flip      = 1'b0;
    end
  endgenerate

  // Slicer and timing loop
  wire [             OUS_CNT_W-1:0] tl_slot_cnt;
  wire [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  wire [             OUS_SLOTS-1:0] tl_slot_bit;
  wire [            OUS_BIDX_W-1:0] tl_bidx;
  wire [            OUS_SIDX_W-1:0] tl_sidx;
  wire [              OUS_SF_W-1:0] tl_sf;

  ous_tl u_tl (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .itp_slot_cnt  (jeq_slot_cnt),
      .itp_slot_data (jeq_slot_data),
      .itp_slot_lane (jeq_slot_lane),
      .itp_slot_mu   (jeq_slot_mu),
      .itp_bidx      (jeq_bidx),
      .itp_sidx      (jeq_sidx),
      .itp_epoch     (jeq_epoch),
      .itp_track     (jeq_track),
      .itp_sf        (jeq_sf),
      .itp_hold      (jeq_hold),
      .cfg_target    (zone_target),
      .cfg_loop_gain (zone_loop_gain),
      .cfg_gear      (zone_gear),
      .tl_loop_valid (tl_loop_valid),
      .tl_loop_adj   (tl_loop_adj),
      .tl_loop_dstep (tl_loop_dstep),
      .tl_loop_epoch (tl_loop_epoch),
      .tl_slot_cnt   (tl_slot_cnt),
      .tl_slot_sample(tl_slot_sample),
      .tl_slot_bit   (tl_slot_bit),
      .tl_slot_lane  (tl_slot_lane),
      .tl_slot_mu    (tl_slot_mu),
      .tl_bidx       (tl_bidx),
      .tl_sidx       (tl_sidx),
      .tl_sf         (tl_sf),
      .tl_lms_valid  (tl_lms_valid),
      .tl_lms_err_neg(tl_lms_err_neg)
  );

  // Sync mark
  wire [             OUS_CNT_W-1:0] sm_slot_cnt;
  wire [OUS_SLOTS*OUS_STREAM_W-1:0] sm_slot_sample;
  wire [             OUS_SLOTS-1:0] sm_slot_bit;
  wire [              OUS_SF_W-1:0] sm_sf;
  wire                              sm_sync_found;
  wire                              sm_sync_miss;

  ous_sm u_sm (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .tl_slot_cnt     (tl_slot_cnt),
      .tl_slot_sample  (tl_slot_sample),
      .tl_slot_bit     (tl_slot_bit),
      .tl_slot_lane    (tl_slot_lane),
      .tl_slot_mu      (tl_slot_mu),
      .tl_bidx         (tl_bidx),
      .tl_sidx         (tl_sidx),
      .tl_sf           (tl_sf),
      .cfg_sync_pattern(ctl_sync_pattern),
      .cfg_sync_ctrl   (ctl_sync_ctrl),
      .cfg_sync_window (ctl_sync_window),
      .sm_slot_cnt     (sm_slot_cnt),
      .sm_slot_sample  (sm_slot_sample),
      .sm_slot_bit     (sm_slot_bit),
      .sm_sf           (sm_sf),
      .sm_sync_found   (sm_sync_found),
      .sm_sync_miss    (sm_sync_miss),
      .sm_found        (sm_found),
      .sm_stamp_bidx   (sm_stamp_bidx),
      .sm_stamp_time   (sm_stamp_time),
      .sm_miss         (sm_miss)
  );

  // Packer and stream
  ous_pck #(
      .LANES   (OUS_LANES),
      .SAMPLE_W(OUS_STREAM_W)
  ) u_pck (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .sm_slot_cnt      (sm_slot_cnt),
      .sm_slot_sample   (sm_slot_sample),
      .sm_slot_bit      (sm_slot_bit),
      .sm_sf            (sm_sf),
      .sm_sync_found    (sm_sync_found),
      .sm_sync_miss     (sm_sync_miss),
      .sec_acq_fail     (acq_bad),
      .axis_tvalid      (axis_tvalid),
      .axis_tready      (axis_tready),
      .axis_tdata       (axis_tdata),
      .axis_tuser       (axis_tuser),
      .axis_tkeep       (axis_tkeep),
      .axis_tlast       (axis_tlast),
      .axis_tdest       (axis_tdest),
      .pck_tlast_written(pck_tlast_written),
      .pck_overflow     (pck_overflow),
      .pck_close_lost   (pck_close_lost),
      .pck_close_valid  (pck_close_valid),
      .pck_close_info   (pck_close_info)
  );

endmodule
