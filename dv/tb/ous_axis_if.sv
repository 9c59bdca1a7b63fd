// AXI4-Stream output
interface ous_axis_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 8:0] tuser;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 3:0] tdest;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid;
    input tready;
    input tdata;
    input tuser;
    input tkeep;
    input tlast;
    input tdest;
  endclocking
endinterface
