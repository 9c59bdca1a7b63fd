// ADC beats, the second reader's only wired on ous_2r
interface ous_adc_if (
    input logic clk
);
  logic [47:0] adc_data;
  logic [47:0] adc1_data;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input adc_data;
    input adc1_data;
  endclocking
endinterface
