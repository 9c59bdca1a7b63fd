// Equalizer: 16-tap FIR at the ADC rate

`ifndef OUS_FSE_MODEL_SVH
`define OUS_FSE_MODEL_SVH

class ous_fse_model;
  int taps[OUS_FSE_TAPS];
  bit [31:0] fse_ctrl;

  // FE output history, index 0 the newest sample
  int history[OUS_FSE_TAPS-1];

  function new();
    reset();
  endfunction

  function void reset();
    for (int m = 0; m < OUS_FSE_TAPS; m++) taps[m] = 0;
    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) history[m] = 0;
    fse_ctrl = '0;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS]);
    bit [31:0] word;
    for (int i = 0; i < OUS_FSE_TAPS / 2; i++) begin
      word = stage[OUS_ZW_FSE_TAP0+i];
      taps[2*i] = int'(ous_sext(longint'(word[9:0]), OUS_TAP_W));
      taps[2*i+1] = int'(ous_sext(longint'(word[25:16]), OUS_TAP_W));
    end
    fse_ctrl = stage[OUS_ZW_FSE_CTRL];
  endfunction

  function void process(ous_beat beat);
    int line[OUS_FSE_TAPS-1+OUS_LANES];
    longint acc;

    // Oldest sample first
    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) line[m] = history[OUS_FSE_TAPS-2-m];
    for (int i = 0; i < OUS_LANES; i++) line[OUS_FSE_TAPS-1+i] = beat.fe_v[i];

    for (int i = 0; i < OUS_LANES; i++) begin
      acc = 0;
      for (int m = 0; m < OUS_FSE_TAPS; m++) begin
        acc += longint'(taps[m]) * longint'(line[OUS_FSE_TAPS-1+i-m]);
      end
      beat.fse_y[i] = int'(ous_sat(ous_round(acc, OUS_FSE_SHIFT), OUS_FSE_W));
    end

    for (int m = 0; m < OUS_FSE_TAPS - 1; m++) history[m] = line[OUS_FSE_TAPS-1+OUS_LANES-1-m];
  endfunction
endclass

`endif
