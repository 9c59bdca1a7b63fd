// APB4 register bus
interface ous_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input psel;
    input penable;
    input pwrite;
    input paddr;
    input pwdata;
    input pstrb;
    input pready;
    input prdata;
    input pslverr;
  endclocking
endinterface
