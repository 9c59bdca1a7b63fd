// Test-plan cover points of acquisition: each outcome, and hold on a beat
// that acquisition still examines
module ous_acq_cov (
    clk,
    rst_n,
    fse_sf,
    fse_hold,
    cfg_acq_mode,
    acq_release,
    acq_rb_valid,
    acq_rb_step
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAT = OUS_LAT_ACQ;

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] fse_sf;
  input logic fse_hold;
  input logic [31:0] cfg_acq_mode;
  input logic acq_release;
  input logic acq_rb_valid;
  input logic [31:0] acq_rb_step;

  // Outcomes as the readback reports them
  handoff :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_rb_valid && acq_rb_step[OUS_AS_HANDOFF]);

  fail_deadline :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_rb_valid && acq_rb_step[OUS_AS_FAIL_DEADLINE]);

  fail_magnitude :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_rb_valid && acq_rb_step[OUS_AS_FAIL_MAG]);

  fail_sector_end :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_rb_valid && acq_rb_step[OUS_AS_FAIL_END]);

  // Flags and bypass bit of each beat, delayed to its decision
  logic bypass_sector;
  logic bypass_in;
  logic [OUS_SF_W-1:0] sf_pipe[LAT];
  logic hold_pipe[LAT];
  logic bypass_pipe[LAT];

  assign bypass_in = (fse_sf[OUS_SF_START] && !fse_sf[OUS_SF_ZERR]) ?
      cfg_acq_mode[OUS_ZF_BYPASS] : bypass_sector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_sector <= 1'b1;
      for (int i = 0; i < LAT; i++) begin
        sf_pipe[i] <= '0;
        hold_pipe[i] <= 1'b0;
        bypass_pipe[i] <= 1'b1;
      end
    end else begin
      bypass_sector <= bypass_in;
      sf_pipe[0] <= fse_sf;
      hold_pipe[0] <= fse_hold;
      bypass_pipe[0] <= bypass_in;
      for (int i = 1; i < LAT; i++) begin
        sf_pipe[i] <= sf_pipe[i-1];
        hold_pipe[i] <= hold_pipe[i-1];
        bypass_pipe[i] <= bypass_pipe[i-1];
      end
    end
  end

  // A sector acquires from its start beat until it is released or ends
  logic [OUS_SF_W-1:0] sf_now;
  logic start_now;
  logic acquiring;

  assign sf_now = sf_pipe[LAT-1];
  assign start_now = sf_now[OUS_SF_START] && !sf_now[OUS_SF_ZERR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acquiring <= 1'b0;
    else if (start_now) acquiring <= !bypass_pipe[LAT-1] && !acq_release;
    else if (sf_now[OUS_SF_END] || acq_release) acquiring <= 1'b0;
  end

  hold_in_acquisition :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acquiring && sf_now[OUS_SF_ACTIVE] && hold_pipe[LAT-1] && !acq_release);

endmodule

bind ous_acq ous_acq_cov u_acq_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .fse_sf      (fse_sf),
    .fse_hold    (fse_hold),
    .cfg_acq_mode(cfg_acq_mode),
    .acq_release (acq_release),
    .acq_rb_valid(acq_rb_valid),
    .acq_rb_step (acq_rb_step)
);
