// Test-plan cover points of the loop filter: every gear and each shift
module ous_tl_cov (
    clk,
    rst_n,
    tl_gear_s1,
    tl_sf_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEAR_W = 2;

  input logic clk;
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [GEAR_W-1:0] tl_gear_s1;
  input logic [OUS_SF_W-1:0] tl_sf_s1;

  logic active;
  logic active_before;
  logic [GEAR_W-1:0] gear_before;

  assign active = tl_sf_s1[OUS_SF_ACTIVE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_before <= 1'b0;
      gear_before <= '0;
    end else begin
      active_before <= active;
      gear_before <= tl_gear_s1;
    end
  end

  gear0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) active && tl_gear_s1 == 2'd0);

  gear1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) active && tl_gear_s1 == 2'd1);

  gear2 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) active && tl_gear_s1 == 2'd2);

  // Shifts between two active beats of one sector
  logic same_sector;

  assign same_sector = active && active_before && !tl_sf_s1[OUS_SF_START];

  shift_gear0_gear1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      same_sector && gear_before == 2'd0 && tl_gear_s1 == 2'd1);

  shift_gear1_gear2 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      same_sector && gear_before == 2'd1 && tl_gear_s1 == 2'd2);

endmodule

bind ous_tl ous_tl_cov u_tl_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .tl_gear_s1(tl_gear_s1),
    .tl_sf_s1  (tl_sf_s1)
);
