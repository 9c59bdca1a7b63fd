// Slicer, Mueller-Muller detector and PI loop filter

`ifndef OUS_TL_MODEL_SVH
`define OUS_TL_MODEL_SVH

class ous_tl_model;
  // Captured fields
  int g0;
  int g1;
  int g2;
  bit [31:0] loop_gain;
  bit [31:0] gear_word;

  // Decision history
  int a1;
  int a2;
  bit have_previous;
  int z_previous;
  int d_previous;
  int epoch_previous;

  function new();
    reset();
  endfunction

  function void reset();
    g0 = 0;
    g1 = 0;
    g2 = 0;
    loop_gain = '0;
    gear_word = '0;
    a1 = -1;
    a2 = -1;
    have_previous = 0;
    z_previous = 0;
    d_previous = 0;
    epoch_previous = 0;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS]);
    bit [31:0] target;
    target = stage[OUS_ZW_TARGET];
    g0 = int'(ous_sext(ous_field(target, OUS_ZF_G0_LSB, OUS_TARGET_W), OUS_TARGET_W));
    g1 = int'(ous_sext(ous_field(target, OUS_ZF_G1_LSB, OUS_TARGET_W), OUS_TARGET_W));
    g2 = int'(ous_sext(ous_field(target, OUS_ZF_G2_LSB, OUS_TARGET_W), OUS_TARGET_W));
    loop_gain = stage[OUS_ZW_LOOP_GAIN];
    gear_word = stage[OUS_ZW_GEAR];
  endfunction

  function void process(ous_beat beat);
    longint error_sum;
    longint threshold;
    longint kp;
    longint ki;
    longint sum;
    int a;
    int d;
    int z;

    if (beat.is_capture()) begin
      a1 = -1;
      a2 = -1;
      have_previous = 0;
    end

    // Slicer and detector, baud by baud
    error_sum = 0;
    for (int j = 0; j < int'(beat.slot_cnt); j++) begin
      z = beat.slot_z[j];
      threshold = longint'(g1) * a1 + longint'(g2) * a2;
      a = (longint'(z) - threshold >= 0) ? 1 : -1;
      d = g0 * a + g1 * a1 + g2 * a2;
      beat.slot_bit[j] = (a > 0);
      beat.slot_ideal[j] = d;
      beat.slot_sample[j] = int'(ous_sat(ous_round(longint'(z), 2), OUS_STREAM_W));
      if (have_previous && epoch_previous == beat.epoch) begin
        error_sum += longint'(z) * d_previous - longint'(z_previous) * d;
      end else if (have_previous && beat.acq != null) begin
        beat.acq.straddle_pairs++;
      end
      a2 = a1;
      a1 = a;
      z_previous = z;
      d_previous = d;
      epoch_previous = beat.epoch;
      have_previous = 1;
    end
    sum = ous_sat(error_sum >>> OUS_TED_SHIFT, OUS_TED_W);
    beat.ted_sum = int'(sum);

    // Loop filter
    if (longint'(beat.bidx) < ous_field(gear_word, OUS_ZF_GEAR1_LSB, OUS_BIDX_W)) begin
      beat.gear = 0;
    end else if (longint'(beat.bidx) < ous_field(gear_word, OUS_ZF_GEAR2_LSB, OUS_BIDX_W)) begin
      beat.gear = 1;
    end else begin
      beat.gear = 2;
    end
    kp = ous_field(loop_gain, OUS_ZF_GEAR_STRIDE * beat.gear + OUS_ZF_KP_LSB, OUS_SHIFT_W);
    ki = ous_field(loop_gain, OUS_ZF_GEAR_STRIDE * beat.gear + OUS_ZF_KI_LSB, OUS_SHIFT_W);
    beat.loop_adjust = ous_sat((sum * (longint'(1) <<< 16)) >>> kp, OUS_ADJ_W);
    beat.loop_dstep = ous_sat((sum * (longint'(1) <<< 6)) >>> ki, OUS_DSTEP_W);
  endfunction
endclass

`endif
