// Acquisition outputs: one release per sector, a hand-off only on a beat
// that may take it, and no failure together with a hand-off
module ous_acq_chk (
    clk,
    rst_n,
    fse_sf,
    fse_hold,
    cfg_acq_mode,
    acq_handoff,
    acq_release,
    acq_fail,
    acq_rb_valid
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_SF_W-1:0] fse_sf;
  input logic fse_hold;
  input logic [31:0] cfg_acq_mode;
  input logic acq_handoff;
  input logic acq_release;
  input logic acq_fail;
  input logic acq_rb_valid;

  localparam int Lat = OUS_LAT_ACQ;

  // Flags of each beat and the bypass bit of its sector, delayed to its decision
  logic [OUS_SF_W-1:0] sf_pipe[Lat];
  logic hold_pipe[Lat];
  logic bypass_pipe[Lat];
  logic [Lat-1:0] known;
  logic bypass_sector;
  logic bypass_in;

  assign bypass_in = (fse_sf[OUS_SF_START] && !fse_sf[OUS_SF_ZERR]) ? cfg_acq_mode[OUS_ZF_BYPASS] :
      bypass_sector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass_sector <= 1'b1;
    else bypass_sector <= bypass_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Lat; i++) begin
        sf_pipe[i] <= '0;
        hold_pipe[i] <= 1'b0;
        bypass_pipe[i] <= 1'b1;
      end
      known <= '0;
    end else begin
      sf_pipe[0] <= fse_sf;
      hold_pipe[0] <= fse_hold;
      bypass_pipe[0] <= bypass_in;
      for (int i = 1; i < Lat; i++) begin
        sf_pipe[i] <= sf_pipe[i-1];
        hold_pipe[i] <= hold_pipe[i-1];
        bypass_pipe[i] <= bypass_pipe[i-1];
      end
      known <= {known[Lat-2:0], 1'b1};
    end
  end

  logic [OUS_SF_W-1:0] sf_now;
  logic hold_now;
  logic start_now;
  logic bypass_now;
  assign sf_now = sf_pipe[Lat-1];
  assign hold_now = hold_pipe[Lat-1];
  assign start_now = sf_now[OUS_SF_START] && !sf_now[OUS_SF_ZERR];
  assign bypass_now = bypass_pipe[Lat-1];

  // Sector state at the decision: open from its start beat, released once
  logic open;
  logic released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      released <= 1'b0;
    end else begin
      if (start_now) begin
        open <= 1'b1;
        released <= acq_release;
      end else if (sf_now[OUS_SF_END]) begin
        open <= 1'b0;
        released <= 1'b0;
      end else if (acq_release) begin
        released <= 1'b1;
      end
    end
  end

  a_handoff_is_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) acq_handoff |-> acq_release);

  a_handoff_not_fail :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(acq_handoff && acq_fail));

  // A failure on the end beat only marks the sector and reaches no NCO beat
  a_fail_is_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_fail && known[Lat-1] |-> acq_release || sf_now[OUS_SF_END]);

  a_readback_with_release :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      known[Lat-1] |-> acq_rb_valid == (acq_release || acq_fail));

  a_release_not_end :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_release && known[Lat-1] |-> !sf_now[OUS_SF_END]);

  // A hand-off only on an active beat without hold, never the start beat
  a_handoff_beat :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_handoff && known[Lat-1] |-> sf_now[OUS_SF_ACTIVE] && !hold_now && !start_now && !bypass_now);

  a_bypass_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      known[Lat-1] && bypass_now && (open || start_now) |-> !acq_release);

  // A release only inside a sector, at most once, and the end beat always
  // fails a sector that is still open
  a_release_in_sector :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acq_release && known[Lat-1] |-> (open || start_now) && !(released && !start_now));

  a_end_releases :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      known[Lat-1] && open && !released && !bypass_now && sf_now[OUS_SF_END] |-> acq_fail);

  c_handoff :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) acq_handoff);
  c_fail_end :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) acq_fail && sf_now[OUS_SF_END]);
endmodule

bind ous_acq ous_acq_chk u_acq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fse_sf      (fse_sf),
    .fse_hold    (fse_hold),
    .cfg_acq_mode(cfg_acq_mode),
    .acq_handoff (acq_handoff),
    .acq_release (acq_release),
    .acq_fail    (acq_fail),
    .acq_rb_valid(acq_rb_valid)
);
