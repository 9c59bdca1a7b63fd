// Joint equalizer of ous_2r

`ifndef OUS_JEQ_MODEL_SVH
`define OUS_JEQ_MODEL_SVH

class ous_jeq_model;
  int taps[2][OUS_JEQ_TAPS];

  function new();
    reset();
  endfunction

  function void reset();
    for (int r = 0; r < 2; r++) for (int i = 0; i < OUS_JEQ_TAPS; i++) taps[r][i] = 0;
  endfunction

  function void capture(bit [31:0] stage[OUS_ZONE_WORDS]);
    for (int i = 0; i < OUS_JEQ_TAPS; i++) begin
      taps[0][i] = int'(ous_sext(ous_field(stage[OUS_ZW_JEQ_TAP0+i], OUS_ZF_JEQ0_LSB, OUS_ZF_JEQ_W),
                                 OUS_ZF_JEQ_W));
      taps[1][i] = int'(ous_sext(ous_field(stage[OUS_ZW_JEQ_TAP0+i], OUS_ZF_JEQ1_LSB, OUS_ZF_JEQ_W),
                                 OUS_ZF_JEQ_W));
    end
  endfunction

  // Output of one beat over its slot_z. The two bauds on either side are
  // gathered across beat boundaries, as far as the sector reaches, so the
  // model does not lean on every beat having two instants.
  function void process(ous_beat before_previous, ous_beat previous, ous_beat beat, ous_beat next,
                        ous_beat after_next);
    int half;
    int count;
    int z[2][OUS_SLOTS+4];
    int taken;
    longint acc;
    bit in_sector;

    half = OUS_JEQ_TAPS / 2;
    count = int'(beat.slot_cnt);
    foreach (z[r, n]) z[r][n] = 0;
    for (int r = 0; r < 2; r++) for (int j = 0; j < count; j++) z[r][half+j] = beat.slot_zr[r][j];

    // Earlier bauds, newest first, back to the sector's start beat
    taken = 0;
    in_sector = beat.is_active() && !beat.is_capture() && previous.is_active();
    for (int j = int'(previous.slot_cnt) - 1; in_sector && j >= 0 && taken < half; j--) begin
      for (int r = 0; r < 2; r++) z[r][half-1-taken] = previous.slot_zr[r][j];
      taken++;
    end
    in_sector = in_sector && !previous.is_capture() && before_previous.is_active();
    for (int j = int'(before_previous.slot_cnt) - 1; in_sector && j >= 0 && taken < half; j--) begin
      for (int r = 0; r < 2; r++) z[r][half-1-taken] = before_previous.slot_zr[r][j];
      taken++;
    end

    // Later bauds, up to the sector's end
    taken = 0;
    in_sector = beat.is_active() && next.is_active() && !next.is_capture();
    for (int j = 0; in_sector && j < int'(next.slot_cnt) && taken < half; j++) begin
      for (int r = 0; r < 2; r++) z[r][half+count+taken] = next.slot_zr[r][j];
      taken++;
    end
    in_sector = in_sector && after_next.is_active() && !after_next.is_capture();
    for (int j = 0; in_sector && j < int'(after_next.slot_cnt) && taken < half; j++) begin
      for (int r = 0; r < 2; r++) z[r][half+count+taken] = after_next.slot_zr[r][j];
      taken++;
    end

    // y_k = sum of w_r[m] z_r[k - m]; baud j of the beat sits at half + j
    for (int j = 0; j < OUS_SLOTS; j++) begin
      if (j >= count) begin
        beat.slot_z[j] = 0;
        continue;
      end
      acc = 0;
      for (int r = 0; r < 2; r++)
      for (int i = 0; i < OUS_JEQ_TAPS; i++)
      acc += longint'(taps[r][i]) * longint'(z[r][half+j-(i-half)]);
      beat.slot_z[j] = int'(ous_sat((acc + (longint'(1) <<< (OUS_JEQ_SHIFT - 1))) >>> OUS_JEQ_SHIFT,
                                    OUS_ITP_W));
    end
  endfunction
endclass

`endif
