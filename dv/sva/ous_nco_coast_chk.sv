// Coast: the NCO step holds on every beat with hold except a start beat
module ous_nco_coast_chk (
    clk,
    rst_n,
    lad_sf,
    lad_hold,
    itp_step
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  // The reset only disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [OUS_SF_W-1:0] lad_sf;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic lad_hold;
  input logic [OUS_STEP_W-1:0] itp_step;

  // A zone-error beat is no start beat, so hold freezes the step on it too
  wire coast = lad_hold && !(lad_sf[OUS_SF_START] && !lad_sf[OUS_SF_ZERR]);

  a_coast_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) coast |=> itp_step == $past(
      itp_step
  ));

  c_coast :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) coast && lad_sf[OUS_SF_ACTIVE]);

endmodule

bind ous_nco ous_nco_coast_chk u_coast_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .lad_sf  (lad_sf),
    .lad_hold(lad_hold),
    .itp_step(itp_step)
);
