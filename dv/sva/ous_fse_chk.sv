// Equalizer tap capture and flag latency
module ous_fse_chk #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    fe_sf,
    fe_hold,
    cfg_fse_taps,
    cfg_fse_ctrl,
    fse_taps,
    fse_lms_apply,
    fse_sf,
    fse_hold
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAPS_W = OUS_FSE_TAPS * OUS_TAP_W;
  localparam integer LMS_DELAY = (READERS == 2) ? OUS_LMS_DELAY_2R : OUS_LMS_DELAY;

  input logic clk;
  // The reset only disables the assertions and restarts their guard here
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] fe_sf;
  input logic fe_hold;
  input logic [TAPS_W-1:0] cfg_fse_taps;
  input logic [31:0] cfg_fse_ctrl;
  input logic [TAPS_W-1:0] fse_taps;
  input logic fse_lms_apply;
  input logic [OUS_SF_W-1:0] fse_sf;
  input logic fse_hold;

  logic start;

  assign start = fe_sf[OUS_SF_START] && !fe_sf[OUS_SF_ZERR];

  // Taps move only on the start beat or an LMS update
  a_taps_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !start && !fse_lms_apply |=> $stable(fse_taps));

  a_taps_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |=> fse_taps == $past(cfg_fse_taps));

  // LMS. An update from beat b is written at the end of cycle b + 35 (b + 38
  // in ous_2r), so the taps it moves show a cycle later; beat b's hold is at
  // this input in cycle b + 3. A start beat in the write cycle loads the
  // zone's taps instead.
  logic lms_en;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) lms_en <= 1'b0;
    else if (start) lms_en <= cfg_fse_ctrl[OUS_ZF_LMS_EN];

  a_lms_hold_freeze :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fe_hold |-> ##(LMS_DELAY + 1) ($stable(fse_taps) || $past(start)));

  a_lms_off :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !lms_en && !start |=> $stable(fse_taps));

  c_lms_hold :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) lms_en && fe_hold);

  // Flags and hold four cycles behind the input
  logic settled;

  ous_chk_settle #(
      .DEPTH(OUS_LAT_FSE)
  ) u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  a_sf_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> fse_sf == $past(fe_sf, OUS_LAT_FSE));

  a_hold_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> fse_hold == $past(fe_hold, OUS_LAT_FSE));

  c_start :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) start);

endmodule

bind ous_fse ous_fse_chk #(
    .READERS(READERS)
) u_fse_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fe_sf       (fe_sf),
    .fe_hold     (fe_hold),
    .cfg_fse_taps(cfg_fse_taps),
    .cfg_fse_ctrl(cfg_fse_ctrl),
    .fse_taps    (fse_taps),
    .fse_lms_apply(fse_lms_apply),
    .fse_sf      (fse_sf),
    .fse_hold    (fse_hold)
);
