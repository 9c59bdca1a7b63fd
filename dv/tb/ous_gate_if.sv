// Read gate and zone select
interface ous_gate_if (
    input logic clk
);
  logic       rd_gate;
  logic [3:0] zone_sel;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rd_gate;
    input zone_sel;
  endclocking
endinterface
