// ADC beats, the second reader's only wired on ous_2r
interface ous_adc_if (
    input logic clk
);
  logic [47:0] adc_data;
  logic [47:0] adc1_data;

  // Channel sample of lane 0 of the beat on adc_data, -1 for a beat not
  // taken from the channel; testbench bookkeeping only
  longint chan_sample = -1;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input adc_data;
    input adc1_data;
  endclocking
endinterface
