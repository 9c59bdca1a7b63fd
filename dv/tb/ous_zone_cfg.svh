// Zone set contents and the register helpers that program them

class ous_zone_cfg;
  rand bit [23:0] step;
  bit [23:0] rstep;
  bit [7:0] gain_ref;
  bit [3:0] dc_shift;
  bit [3:0] gain_shift;
  bit gain_load;
  bit dc_loop;
  bit gain_loop;
  bit [11:0] fe_gain;
  bit signed [9:0] taps[OUS_FSE_TAPS];
  bit [3:0] main_tap;
  bit lms_en;
  bit [3:0] lms_shift;
  bit signed [9:0] g0;
  bit signed [9:0] g1;
  bit signed [9:0] g2;
  bit [4:0] kp[OUS_GEARS];
  bit [4:0] ki[OUS_GEARS];
  bit [15:0] gear1;
  bit [15:0] gear2;
  bit [15:0] handoff;
  bit bypass;
  bit [7:0] acq_settle;
  bit [7:0] acq_window;
  bit [1:0] acq_block;
  bit [3:0] acq_lag;
  bit [15:0] acq_deadline;
  bit [15:0] acq_dmin;
  bit [15:0] acq_ref;
  bit [31:0] reserved[OUS_ZONE_WORDS];
  bit signed [8:0] offset[2];
  bit signed [9:0] jeq[2][OUS_JEQ_TAPS];
  bit [15:0] freq_limit;
  bit freq_limit_on;

  // Equalizer design of a readback zone, null for a transparent one
  ous_eq_design channel;

  constraint c_step {step inside {[OUS_STEP_MIN : 24'hD55555]};}

  localparam int FreqLimitWord = 26;

  function new();
    transparent(24'h800000);
    foreach (reserved[w]) reserved[w] = 32'($urandom());
  endfunction

  // Samples pass unchanged: unit gain, main tap 0.5 at m = 0, slicer on
  // the sign, and the loop never closes
  function void transparent(bit [23:0] s);
    channel = null;
    step = s;
    rstep = reciprocal(s);
    gain_ref = 8'd32;
    dc_shift = 4'd8;
    gain_shift = 4'd8;
    gain_load = 1'b1;
    dc_loop = 1'b0;
    gain_loop = 1'b0;
    fe_gain = 12'h100;
    foreach (taps[m]) taps[m] = '0;
    taps[0] = 10'sd256;
    main_tap = 4'd0;
    lms_en = 1'b0;
    lms_shift = 4'd8;
    g0 = 10'sd64;
    g1 = 10'sd0;
    g2 = 10'sd0;
    foreach (kp[g]) begin
      kp[g] = 5'd8;
      ki[g] = 5'd14;
    end
    gear1   = 16'd64;
    gear2   = 16'd256;
    handoff = 16'hFFFF;
    bypass  = 1'b1;
    acq_settle = 8'd16;
    acq_window = 8'd96;
    acq_block = 2'd2;
    acq_lag = 4'd3;
    acq_deadline = 16'd160;
    acq_dmin = 16'd0;
    acq_ref = reference_phase();
    offset  = '{9'sd0, 9'sd0};
    freq_limit = '0;
    freq_limit_on = 1'b0;
    joint_mean();
  endfunction

  // Joint taps: on ous_2r the rounded mean of both readers, so that a
  // second reader that copies the first gives the first reader's samples
  // exactly; on ous_1r reader 0 alone, which it ignores anyway
  function void joint_mean();
    foreach (jeq[r, i]) jeq[r][i] = '0;
    if (OUS_TB_READERS > 1) begin
      jeq[0][OUS_JEQ_TAPS/2] = 10'sd128;
      jeq[1][OUS_JEQ_TAPS/2] = 10'sd128;
    end else begin
      jeq[0][OUS_JEQ_TAPS/2] = 10'sd256;
    end
  endfunction

  // Acquisition mode with a window of `window` bauds in blocks of 4 << block
  function void acquisition(int settle, int window, int block, int lag, int deadline,
                            int dmin = 0);
    bypass = 1'b0;
    acq_settle = 8'(settle);
    acq_window = 8'(window);
    acq_block = 2'(block);
    acq_lag = 4'(lag);
    acq_deadline = 16'(deadline);
    acq_dmin = 16'(dmin);
    acq_ref = (channel != null) ? preamble_reference() : reference_phase();
  endfunction

  // A zone for the Lorentzian channel at the step's nominal rate, loop
  // closed after handoff bauds. Taps, main tap, target and loop shifts come
  // from the equalizer design for the channel's PW50, as in the target
  // harness; the offset loop stays on for the channel's DC offset, and the
  // gain stays at the 1.0 that the design assumes.
  static ous_eq_design designs[int];

  static function ous_eq_design design_for(int osr_milli, int pw50_centi);
    int key;
    key = osr_milli * 1000 + pw50_centi;
    if (!designs.exists(key)) designs[key] = new(osr_milli, pw50_centi);
    return designs[key];
  endfunction

  function void readback(bit [23:0] s, int unsigned pw50_centi, bit [15:0] handoff_baud);
    ous_eq_design d;
    d = design_for($rtoi(real'(s) / 4194.304 + 0.5), int'(pw50_centi));
    transparent(s);
    channel = d;
    dc_loop = 1'b1;
    gain_loop = 1'b0;
    gain_ref = 8'd38;
    dc_shift = 4'd6;
    gain_shift = 4'd10;
    foreach (taps[m]) taps[m] = 10'(d.tap_code[m]);
    main_tap = 4'(d.main_tap);
    g0 = 10'(d.target_code[0]);
    g1 = 10'(d.target_code[1]);
    g2 = 10'(d.target_code[2]);
    for (int g = 0; g < OUS_GEARS; g++) begin
      kp[g] = 5'(d.kp[g]);
      ki[g] = 5'(d.ki[g]);
    end
    gear1 = 16'(ous_eq_design::GEAR1);
    gear2 = 16'(ous_eq_design::GEAR2);
    handoff = handoff_baud;
    acquisition(16, 96, 2, 3, 160);
  endfunction

  // The same zone closing the loop at `handoff` bauds with no acquisition
  function void readback_bypass(bit [23:0] s, int unsigned pw50_centi, bit [15:0] handoff_baud);
    readback(s, pw50_centi, handoff_baud);
    bypass = 1'b1;
  endfunction

  // Phase of the preamble at a correct instant: half a quarter turn plus
  // the target's phase at the preamble frequency, in 2^-16 quarter turn
  function bit [15:0] reference_phase();
    real turns;
    turns = 0.5 + 2.0 / 3.14159265358979 * $atan2(-real'(g1), real'(g0) - real'(g2));
    turns = turns - $floor(turns);
    return 16'($rtoi($floor(turns * 65536.0 + 0.5)) % 65536);
  endfunction

  // REF of a readback zone by the datapath specification: the equalized
  // preamble's phase at a true instant, less the demodulator's mean offset,
  // plus half a step of mu, in 2^-16 quarter turn
  function bit [15:0] preamble_reference();
    real turns;
    turns = preamble_phase() - demodulator_offset() + 1.0 / (128.0 * real'(step) / 4194304.0);
    turns = turns - $floor(turns);
    return 16'($rtoi($floor(turns * 65536.0 + 0.5)) % 65536);
  endfunction

  // Phase of the preamble's fundamental, a quarter of the baud rate, at a
  // true instant: the Lorentzian bit response, the equalizer and its delay
  function real preamble_phase();
    real pi;
    real pw50;
    real f0;
    real eq_re;
    real eq_im;
    real angle;
    real dipulse_re;
    real dipulse_im;
    real re;
    real im;
    real turn_re;
    real turn_im;
    pi = 3.14159265358979;
    pw50 = channel.pw50_t * channel.osr;
    f0 = 1.0 / (4.0 * channel.osr);
    eq_re = 0.0;
    eq_im = 0.0;
    foreach (taps[m]) begin
      angle  = -2.0 * pi * f0 * real'(m);
      eq_re += real'(taps[m]) * $cos(angle);
      eq_im += real'(taps[m]) * $sin(angle);
    end
    // 1 - e^(-j 2 pi f0 T) of the dibit; the Lorentzian's spectrum is real
    angle = 2.0 * pi * f0 * channel.osr;
    dipulse_re = 1.0 - $cos(angle);
    dipulse_im = $sin(angle);
    re = dipulse_re * eq_re - dipulse_im * eq_im;
    im = dipulse_re * eq_im + dipulse_im * eq_re;
    angle = 2.0 * pi * f0 * channel.delay;
    turn_re = re * $cos(angle) - im * $sin(angle);
    turn_im = re * $sin(angle) + im * $cos(angle);
    angle = 0.5 + 2.0 / pi * $atan2(turn_im, turn_re);
    return angle - $floor(angle);
  endfunction

  // Mean angle of the demodulator's table against the exact position over
  // the window, in quarter turns
  function real demodulator_offset();
    int lb;
    longint blocks;
    longint span;
    longint count;
    longint position;
    longint v;
    real sum;
    int samples;
    lb = ((acq_block > 2) ? 2 : int'(acq_block)) + 2;
    blocks = (longint'(acq_window) >> lb) << lb;
    span = blocks + longint'(acq_settle);
    count = span * (longint'(1) << 24) / ((rstep == 0) ? 1 : longint'(rstep)) + 2;
    sum = 0.0;
    samples = 0;
    for (longint x = 0; x < count; x++) begin
      position = x * longint'(rstep);
      v = (position >>> 24) - longint'(acq_settle);
      if (v < 0 || v >= blocks) continue;
      sum += 0.5 - real'(position & ((longint'(1) << 18) - 1)) / real'(longint'(1) << 18);
      samples++;
    end
    return (samples > 0) ? sum / real'(samples) / 64.0 : 0.0;
  endfunction

  // round(2^46 / S), the baud per sample that acquisition counts with
  function bit [23:0] reciprocal(bit [23:0] s);
    longint r;
    r = ((longint'(1) <<< 46) + longint'(s) / 2) / longint'(s);
    if (r > 64'hFF_FFFF) r = 64'hFF_FFFF;
    return 24'(r);
  endfunction

  function bit [31:0] word(int w);
    bit [31:0] v;
    v = '0;
    case (w)
      OUS_ZW_STEP: v[23:0] = step;
      OUS_ZW_RSTEP: v[23:0] = rstep;
      OUS_ZW_FE_CTRL: begin
        v[OUS_ZF_GREF_LSB+:8] = gain_ref;
        v[OUS_ZF_KDC_LSB+:4] = dc_shift;
        v[OUS_ZF_KGAIN_LSB+:4] = gain_shift;
        v[OUS_ZF_GAIN_LOAD] = gain_load;
        v[OUS_ZF_DC_EN] = dc_loop;
        v[OUS_ZF_GAIN_EN] = gain_loop;
      end
      OUS_ZW_FE_GAIN: v[11:0] = fe_gain;
      OUS_ZW_FSE_CTRL: begin
        v[OUS_ZF_MAIN_LSB+:4] = main_tap;
        v[OUS_ZF_LMS_EN] = lms_en;
        v[OUS_ZF_LMS_MU_LSB+:4] = lms_shift;
      end
      OUS_ZW_TARGET: begin
        v[OUS_ZF_G0_LSB+:10] = g0;
        v[OUS_ZF_G1_LSB+:10] = g1;
        v[OUS_ZF_G2_LSB+:10] = g2;
      end
      OUS_ZW_LOOP_GAIN:
      for (int g = 0; g < OUS_GEARS; g++) begin
        v[OUS_ZF_GEAR_STRIDE*g+OUS_ZF_KP_LSB+:5] = kp[g];
        v[OUS_ZF_GEAR_STRIDE*g+OUS_ZF_KI_LSB+:5] = ki[g];
      end
      OUS_ZW_GEAR: begin
        v[OUS_ZF_GEAR1_LSB+:16] = gear1;
        v[OUS_ZF_GEAR2_LSB+:16] = gear2;
      end
      OUS_ZW_ACQ_MODE: begin
        v[OUS_ZF_HANDOFF_LSB+:16] = handoff;
        v[OUS_ZF_BYPASS] = bypass;
      end
      OUS_ZW_ACQ_WIN: begin
        v[OUS_ZF_SETTLE_LSB+:8] = acq_settle;
        v[OUS_ZF_WINDOW_LSB+:8] = acq_window;
        v[OUS_ZF_BLOCK_LSB+:2] = acq_block;
        v[OUS_ZF_LAG_LSB+:4] = acq_lag;
      end
      OUS_ZW_ACQ_LIMIT: begin
        v[OUS_ZF_DEADLINE_LSB+:16] = acq_deadline;
        v[OUS_ZF_DMIN_LSB+:16] = acq_dmin;
      end
      OUS_ZW_ACQ_REF: v[15:0] = acq_ref;
      FreqLimitWord: v[16:0] = {freq_limit_on, freq_limit};
      OUS_ZW_OFFSET: begin
        v[OUS_ZF_OFS0_LSB+:OUS_ZF_OFS_W] = offset[0];
        v[OUS_ZF_OFS1_LSB+:OUS_ZF_OFS_W] = offset[1];
      end
      default:
      if (w >= OUS_ZW_FSE_TAP0 && w < OUS_ZW_FSE_TAP0 + 8) begin
        v[9:0]   = taps[2*(w-OUS_ZW_FSE_TAP0)];
        v[25:16] = taps[2*(w-OUS_ZW_FSE_TAP0)+1];
      end else if (w >= OUS_ZW_JEQ_TAP0 && w < OUS_ZW_JEQ_TAP0 + OUS_JEQ_TAPS) begin
        v[OUS_ZF_JEQ0_LSB+:OUS_ZF_JEQ_W] = jeq[0][w-OUS_ZW_JEQ_TAP0];
        v[OUS_ZF_JEQ1_LSB+:OUS_ZF_JEQ_W] = jeq[1][w-OUS_ZW_JEQ_TAP0];
      end else v = reserved[w];
    endcase
    return v;
  endfunction
endclass

class ous_regs;
  ous_apb_master apb;
  int poll_limit;

  function new(ous_apb_master apb);
    this.apb   = apb;
    poll_limit = 400;
  endfunction

  static function bit [11:0] zone_addr(int zone, int word);
    return OUS_ZONE_BASE + 12'(128 * zone + 4 * word);
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb.write(addr, data, strb);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  // Fill the shadow bank of a zone
  task write_zone(int zone, ous_zone_cfg cfg);
    for (int w = 0; w < OUS_ZONE_WORDS; w++) apb.write(zone_addr(zone, w), cfg.word(w));
  endtask

  task commit(int zone);
    apb.write(OUS_REG_ZONE_COMMIT, 32'(zone));
  endtask

  // Wait until the staging holds a valid copy of the zone
  task wait_staged(int zone, output bit ok);
    bit [31:0] v;
    ok = 1'b0;
    for (int n = 0; n < poll_limit; n++) begin
      apb.read(OUS_REG_SEQ_STATUS, v);
      if (v[OUS_SEQ_ZONE_LSB+:4] == 4'(zone) && v[OUS_SEQ_VALID] && !v[OUS_SEQ_STALE] &&
          !v[OUS_SEQ_COPY]) begin
        ok = 1'b1;
        return;
      end
    end
    ous_report::error("regs", $sformatf("zone %0d never staged", zone));
  endtask

  // Poll STATUS until a staging copy has completed, then clear the bit
  task wait_copy_done(output bit ok);
    bit [31:0] v;
    ok = 1'b0;
    for (int n = 0; n < poll_limit; n++) begin
      apb.read(OUS_REG_STATUS, v);
      if (v[OUS_ST_COPY_DONE]) begin
        apb.write(OUS_REG_STATUS, 32'(1) << OUS_ST_COPY_DONE);
        ok = 1'b1;
        return;
      end
    end
    ous_report::error("regs", "no COPY_DONE");
  endtask

  // Write, commit and, for the selected zone, wait for its copy
  task program_zone(int zone, ous_zone_cfg cfg, bit wait_copy = 1'b1);
    bit ok;
    write_zone(zone, cfg);
    if (wait_copy) apb.write(OUS_REG_STATUS, 32'(1) << OUS_ST_COPY_DONE);
    commit(zone);
    if (wait_copy) begin
      wait_copy_done(ok);
      wait_staged(zone, ok);
    end
  endtask

  task set_sync(bit [31:0] pattern, bit enable, int tolerance, int first, int length);
    apb.write(OUS_REG_SYNC_PATTERN, pattern);
    apb.write(OUS_REG_SYNC_CTRL, {18'h0, 6'(tolerance), 7'h0, enable});
    apb.write(OUS_REG_SYNC_WINDOW, {16'(length), 16'(first)});
  endtask

  task clear_status();
    apb.write(OUS_REG_STATUS, 32'h7FF);
  endtask
endclass
