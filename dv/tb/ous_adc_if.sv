// ADC beat
interface ous_adc_if (
    input logic clk
);
  logic [47:0] adc_data;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input adc_data;
  endclocking
endinterface
