// Front end: DC offset and gain loops, asperity and dropout detectors

`ifndef OUS_FE_MODEL_SVH
`define OUS_FE_MODEL_SVH

class ous_fe_model;
  // Captured fields
  bit [31:0] fe_ctrl;
  bit [31:0] fe_gain;
  bit [31:0] ta_ctrl;
  bit [31:0] dropout_ctrl;

  // Accumulators in use, and the updates of beats b-1, b-2 and b-3 still to
  // be added (index 0 newest)
  longint dc_acc;
  longint gain_acc;
  longint dc_step[3];
  longint gain_step[3];

  // Detector state
  longint previous_sum;
  int hang_left;
  int low_run;

  function new();
    reset();
  endfunction

  function void reset();
    fe_ctrl = '0;
    fe_gain = '0;
    ta_ctrl = '0;
    dropout_ctrl = '0;
    dc_acc = 0;
    gain_acc = longint'(OUS_GAIN_RESET);
    for (int i = 0; i < 3; i++) begin
      dc_step[i]   = 0;
      gain_step[i] = 0;
    end
    previous_sum = 0;
    hang_left = 0;
    low_run = 0;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS], bit [31:0] ta, bit [31:0] dropout);
    fe_ctrl = stage[OUS_ZW_FE_CTRL];
    fe_gain = stage[OUS_ZW_FE_GAIN];
    ta_ctrl = ta;
    dropout_ctrl = dropout;
  endfunction

  // Process one beat; returns 1 for a hold on an active beat
  function bit process(ous_beat beat);
    longint sample[OUS_LANES];
    longint u[OUS_LANES];
    longint dcq;
    longint gain;
    longint raw_sum;
    longint short_avg;
    longint ta_thresh;
    int ta_hang;
    longint do_thresh;
    int do_count;
    longint u_mag;
    bit low;
    longint e_dc;
    longint mag;
    longint e_g;
    bit update;

    // Update of beat b-3. A gain load replaces it, and the updates of beats
    // b-2 and b-1 are still added to the loaded value on the next two beats.
    dc_acc = ous_sat(dc_acc + dc_step[2], OUS_DC_ACC_W);
    gain_acc = ous_usat(gain_acc + gain_step[2], OUS_GAIN_ACC_W);
    if (beat.is_capture() && fe_ctrl[OUS_ZF_GAIN_LOAD]) begin
      gain_acc = ous_field(fe_gain, 0, OUS_GAIN_W) <<< 8;
    end
    dcq = dc_acc >>> 4;
    gain = gain_acc >>> 8;

    // Offset and gain
    raw_sum = 0;
    u_mag = 0;
    mag = 0;
    e_dc = 0;
    for (int i = 0; i < OUS_LANES; i++) begin
      sample[i] = ous_sext(longint'(beat.adc[OUS_ADC_W*i+:OUS_ADC_W]), OUS_ADC_W);
      u[i] = 16 * sample[i] - dcq;
      beat.fe_v[i] = int'(ous_sat(ous_round(u[i] * gain, 10), OUS_FE_W));
      raw_sum += sample[i];
      u_mag += ous_abs(u[i]);
      e_dc += u[i];
      mag += ous_abs(longint'(beat.fe_v[i]));
    end

    // Asperity detector
    short_avg = raw_sum + previous_sum;
    previous_sum = raw_sum;
    ta_thresh = ous_field(ta_ctrl, OUS_TA_THRESH_LSB, OUS_TA_THRESH_W);
    ta_hang = int'(ous_field(ta_ctrl, OUS_TA_HANG_LSB, OUS_TA_HANG_W));
    if (ta_thresh != 0 && ous_abs(short_avg) > ta_thresh) begin
      beat.asperity = 1;
      hang_left = ta_hang;
    end else if (hang_left > 0) begin
      beat.asperity = 1;
      hang_left--;
    end else begin
      beat.asperity = 0;
    end

    // Dropout detector
    do_thresh = ous_field(dropout_ctrl, OUS_DO_THRESH_LSB, OUS_DO_THRESH_W);
    do_count  = int'(ous_field(dropout_ctrl, OUS_DO_COUNT_LSB, OUS_DO_COUNT_W));
    if (do_count == 0) do_count = 1;
    low = (do_thresh != 0) && (u_mag < do_thresh);
    if (low) begin
      if (low_run < 255) low_run++;
    end else begin
      low_run = 0;
    end
    beat.defect = low && (low_run >= do_count);

    beat.hold = beat.asperity || beat.defect;

    // Loop updates
    update = beat.is_active() && !beat.hold;
    dc_step[2] = dc_step[1];
    dc_step[1] = dc_step[0];
    dc_step[0] = 0;
    gain_step[2] = gain_step[1];
    gain_step[1] = gain_step[0];
    gain_step[0] = 0;
    if (update && fe_ctrl[OUS_ZF_DC_EN]) begin
      dc_step[0] = e_dc >>> ous_field(fe_ctrl, OUS_ZF_KDC_LSB, OUS_ZF_KSH_W);
    end
    if (update && fe_ctrl[OUS_ZF_GAIN_EN]) begin
      e_g = 8 * ous_field(fe_ctrl, OUS_ZF_GREF_LSB, OUS_ZF_GREF_W) - mag;
      gain_step[0] = (e_g * 256) >>> ous_field(fe_ctrl, OUS_ZF_KGAIN_LSB, OUS_ZF_KSH_W);
    end

    return beat.hold && beat.is_active();
  endfunction
endclass

`endif
