// Test-plan cover points of the sequencer: a sector on every zone and a
// change of zone between sectors
module ous_ctl_cov (
    clk,
    rst_n,
    ctl_sf,
    ctl_stage_zone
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
  input logic [OUS_SF_W-1:0] ctl_sf;
  input logic [3:0] ctl_stage_zone;

  logic good_start;
  logic started;
  logic [3:0] last_zone;

  assign good_start = ctl_sf[OUS_SF_START] && !ctl_sf[OUS_SF_ZERR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      last_zone <= '0;
    end else if (good_start) begin
      started <= 1'b1;
      last_zone <= ctl_stage_zone;
    end
  end

  // One line per zone, because the coverage tool merges the cover
  // properties of a generate loop into a single point
  zone0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd0);
  zone1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd1);
  zone2 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd2);
  zone3 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd3);
  zone4 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd4);
  zone5 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd5);
  zone6 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd6);
  zone7 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd7);
  zone8 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd8);
  zone9 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd9);
  zone10 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd10);
  zone11 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd11);
  zone12 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd12);
  zone13 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd13);
  zone14 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd14);
  zone15 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) good_start && ctl_stage_zone == 4'd15);

  zone_switch :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      good_start && started && ctl_stage_zone != last_zone);

endmodule

bind ous_ctl ous_ctl_cov u_ctl_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_sf        (ctl_sf),
    .ctl_stage_zone(u_seq.ctl_stage_zone)
);
