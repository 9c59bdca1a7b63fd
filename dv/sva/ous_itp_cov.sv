// Test-plan cover points of the NCO and the interpolator banks
module ous_itp_cov #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    lad_sf,
    cfg_offset,
    nco_phase,
    itp_slot_cnt,
    itp_slot_mu,
    itp_sf,
    itp_step_sat
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OFFSET_BUS_W = READERS * OUS_ZF_OFS_W;

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] lad_sf;
  input logic [OFFSET_BUS_W-1:0] cfg_offset;
  input logic [OUS_PHASE_W-1:0] nco_phase;
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  input logic [OUS_SF_W-1:0] itp_sf;
  input logic itp_step_sat;

  // First instant of an active beat exactly on lane 0, phase zero
  phase_zero :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lad_sf[OUS_SF_ACTIVE] && nco_phase == '0);

  step_sat :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) itp_step_sat);

  // Offsets of the sector, captured as the banks take them and carried to
  // the slot outputs
  logic [OFFSET_BUS_W-1:0] offset_in;
  logic [OFFSET_BUS_W-1:0] offset_pipe[OUS_LAT_ITP];

  assign offset_in = (lad_sf[OUS_SF_START] && !lad_sf[OUS_SF_ZERR]) ? cfg_offset : offset_pipe[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < OUS_LAT_ITP; i++) offset_pipe[i] <= '0;
    end else begin
      offset_pipe[0] <= offset_in;
      for (int i = 1; i < OUS_LAT_ITP; i++) offset_pipe[i] <= offset_pipe[i-1];
    end
  end

  // A slot whose mu plus the offset fraction carries into the next sample
  function automatic logic carries(input logic [OUS_ZF_OFS_W-1:0] offset,
                                   input logic [OUS_CNT_W-1:0] count,
                                   input logic [OUS_SLOTS*OUS_MU_W-1:0] mu);
    int value;
    int fraction;
    value = int'($signed(offset));
    if (value > OUS_OFS_MAX) value = OUS_OFS_MAX;
    if (value < -OUS_OFS_MAX) value = -OUS_OFS_MAX;
    fraction = value & 63;
    carries = 1'b0;
    for (int s = 0; s < OUS_SLOTS; s++)
      if (s < int'(count) && int'(mu[s*OUS_MU_W+:OUS_MU_W]) + fraction >= 64) carries = 1'b1;
  endfunction

  // Reader offsets take effect in ous_2r alone
  logic [OUS_ZF_OFS_W-1:0] offset_reader0;
  logic [OUS_ZF_OFS_W-1:0] offset_reader1;

  assign offset_reader0 = offset_pipe[OUS_LAT_ITP-1][0+:OUS_ZF_OFS_W];
  assign offset_reader1 = (READERS > 1) ?
      offset_pipe[OUS_LAT_ITP-1][(READERS-1)*OUS_ZF_OFS_W+:OUS_ZF_OFS_W] : '0;

  offset_wrap_reader0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      READERS > 1 && itp_sf[OUS_SF_ACTIVE] && carries(offset_reader0, itp_slot_cnt, itp_slot_mu));

  offset_wrap_reader1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      READERS > 1 && itp_sf[OUS_SF_ACTIVE] && carries(offset_reader1, itp_slot_cnt, itp_slot_mu));

endmodule

bind ous_itp ous_itp_cov #(
    .READERS(READERS)
) u_itp_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .lad_sf      (lad_sf),
    .cfg_offset  (cfg_offset),
    .nco_phase   (u_nco.itp_phase),
    .itp_slot_cnt(itp_slot_cnt),
    .itp_slot_mu (itp_slot_mu),
    .itp_sf      (itp_sf),
    .itp_step_sat(itp_step_sat)
);
