// Front-end loop freeze and hold invariants
module ous_fe_chk (
    clk,
    rst_n,
    ctl_sf,
    cfg_fe_ctrl,
    cfg_fe_gain,
    fe_sf,
    fe_hold,
    fe_hold_event,
    fe_asp,
    fe_defect,
    fe_dc_acc,
    fe_gain_acc
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GAIN_FRAC_SHIFT = OUS_GAIN_ACC_W - OUS_GAIN_W;

  input logic clk;
  // The reset only disables the assertions and restarts their guards here
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] ctl_sf;
  input logic [31:0] cfg_fe_ctrl;
  input logic [OUS_GAIN_W-1:0] cfg_fe_gain;
  input logic [OUS_SF_W-1:0] fe_sf;
  input logic fe_hold;
  input logic fe_hold_event;
  input logic fe_asp;
  input logic fe_defect;
  input logic [OUS_DC_ACC_W-1:0] fe_dc_acc;
  input logic [OUS_GAIN_ACC_W-1:0] fe_gain_acc;

  // Beat b is on the output in cycle b+3. Its offset update lands at the end
  // of that cycle and its gain update one cycle later. We take the active
  // flag from ctl_sf, so the checker does not lean on the unit's own flag
  // pipeline.
  logic gain_load;

  assign gain_load = ctl_sf[OUS_SF_START] && !ctl_sf[OUS_SF_ZERR] && cfg_fe_ctrl[OUS_ZF_GAIN_LOAD];

  // Guards of the properties that look two and three cycles back
  logic flag_settled;
  logic gain_settled;

  ous_chk_settle #(
      .DEPTH(2)
  ) u_flag_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(flag_settled)
  );

  ous_chk_settle #(
      .DEPTH(3)
  ) u_gain_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(gain_settled)
  );

  // Loops frozen on inactive and held beats
  a_dc_frozen :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) flag_settled && !($past(
      ctl_sf[OUS_SF_ACTIVE], 2
  ) && !fe_hold) |=> $stable(
      fe_dc_acc
  ));

  a_gain_frozen :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) gain_settled && !($past(
      ctl_sf[OUS_SF_ACTIVE], 3
  ) && !$past(
      fe_hold
  )) && !gain_load |=> $stable(
      fe_gain_acc
  ));

  a_gain_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) gain_load |=> fe_gain_acc == {$past(
      cfg_fe_gain
  ), {GAIN_FRAC_SHIFT{1'b0}}});

  // Hold and its event
  a_hold_or :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fe_hold == (fe_asp || fe_defect));

  a_hold_event :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fe_hold_event == (fe_hold && fe_sf[OUS_SF_ACTIVE]));

  // Flags follow the beat
  a_sf_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) flag_settled |-> fe_sf == $past(ctl_sf, 2));

  c_hold_active :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) fe_hold_event);
  c_gain_load :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) gain_load);

endmodule

bind ous_fe ous_fe_chk u_fe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_sf       (ctl_sf),
    .cfg_fe_ctrl  (cfg_fe_ctrl),
    .cfg_fe_gain  (cfg_fe_gain),
    .fe_sf        (fe_sf),
    .fe_hold      (fe_hold),
    .fe_hold_event(fe_hold_event),
    .fe_asp       (fe_asp),
    .fe_defect    (fe_defect),
    .fe_dc_acc    (fe_dc_acc),
    .fe_gain_acc  (fe_gain_acc)
);
