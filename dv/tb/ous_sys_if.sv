// Clock, reset and interrupt
interface ous_sys_if (
    input logic clk
);
  logic rst_n;
  logic irq;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n;
    input irq;
  endclocking
endinterface
