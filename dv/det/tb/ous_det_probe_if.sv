// Unit-contract signals inside ous_det that place the register events in time
interface ous_det_probe_if (
    input logic clk
);
  logic        sec_take;
  logic [ 3:0] sec_prof;
  logic        frame_err;
  logic        sec_done;
  logic [31:0] sec_info;
  logic [15:0] sec_sat;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input sec_take;
    input sec_prof;
    input frame_err;
    input sec_done;
    input sec_info;
    input sec_sat;
  endclocking
endinterface
