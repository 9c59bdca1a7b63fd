// Bit-true, cycle-stepped model of the datapath from ADC beat to packer input.
// Every unit runs on the beat that is at its input in the current cycle and
// captures its fields in that cycle, so the model keeps the RTL latencies
// and loop delays. Beats live in a ring of records until they leave. With
// two readers the second reader's front end and equalizer run on a second
// ring, and the joint equalizer sits between interpolator and slicer.

`ifndef OUS_DP_MODEL_SVH
`define OUS_DP_MODEL_SVH

class ous_dp_model;
  localparam longint Ring = 64;

  // Cycle in which each unit takes beat b, counted from the cycle of beat b
  localparam longint AtFe = longint'(OUS_LAT_CTL);
  localparam longint AtFse = longint'(OUS_LAT_FE);
  localparam longint AtAcq = longint'(OUS_LAT_FE) + longint'(OUS_LAT_FSE);
  localparam longint AtAcqOut = AtAcq + longint'(OUS_LAT_ACQ);
  localparam longint AtNco = longint'(OUS_LAT_NCO);
  localparam longint AtJeq = AtNco + longint'(OUS_LAT_ITP);
  longint AtTl;
  longint AtSm;
  longint AtOut;
  longint LoopDelay;
  longint LmsDelay;

  int readers;
  ous_fe_model fe;
  ous_fse_model fse;
  ous_acq_model acq;
  ous_fe_model fe_second;
  ous_fse_model fse_second;
  ous_itp_model itp;
  ous_jeq_model jeq;
  ous_tl_model tl;
  ous_sm_model sm;

  ous_beat ring[64];
  ous_beat ring_second[64];
  longint cycle_count;

  // Bus into the packer in the last cycle
  int unsigned out_cnt;
  bit [7:0] out_sample[OUS_SLOTS];
  bit out_bit[OUS_SLOTS];
  bit [OUS_SF_W-1:0] out_sf;
  bit out_sync_found;
  bit out_sync_miss;
  bit out_acq_fail;

  // Register file events of the last cycle
  bit ev_found;
  bit [15:0] ev_bidx;
  bit [21:0] ev_time;
  bit ev_miss;
  bit ev_hold;
  bit ev_step_sat;
  bit ev_freq_lim;
  bit ev_lms;
  bit [23:0] step;

  // Acquisition outcome written to the registers in the last cycle
  bit ev_acq_write;
  bit ev_acq_fail;
  bit acq_written;

  // m of the hand-off, for ACQ_STEP a cycle after the other fields
  bit ev_acq_wrap_write;
  int ev_acq_wrap;
  bit [31:0] ev_acq_step;
  bit [31:0] ev_acq_phase;
  bit [31:0] ev_acq_mag;

  // Observability of the beat on the bus
  longint out_beat;
  bit out_hold;
  int out_bidx;
  int out_sidx;
  int out_epoch;
  bit out_track;
  int out_slot_bidx[OUS_SLOTS];
  int out_lane[OUS_SLOTS];
  int out_mu[OUS_SLOTS];
  int out_z[OUS_SLOTS];
  longint out_instant[OUS_SLOTS];

  // Observability of the NCO beat of the last cycle
  longint nco_beat;
  longint nco_phase;
  longint nco_step;
  longint nco_adjust;
  longint nco_dstep;
  bit nco_loop_applied;
  bit nco_saturated;
  bit nco_extra;
  int nco_wrap;

  function new(int readers = 1);
    this.readers = readers;
    AtTl = AtJeq + ((readers > 1) ? longint'(OUS_LAT_JEQ) : 0);
    AtSm = AtTl + longint'(OUS_LAT_TL);
    AtOut = AtSm + longint'(OUS_LAT_SM);
    LoopDelay = (readers > 1) ? longint'(OUS_LAT_LOOP_2R) : longint'(OUS_LAT_LOOP);
    LmsDelay = longint'(OUS_LMS_DELAY) + ((readers > 1) ? longint'(OUS_LAT_JEQ) : 0);
    fe  = new();
    fse = new();
    acq = new(readers);
    fe_second = new();
    fse_second = new();
    itp = new();
    jeq = new();
    tl  = new();
    sm  = new();
    for (int i = 0; i < 64; i++) begin
      ring[i] = new();
      ring_second[i] = new();
    end
    reset();
  endfunction

  function void reset();
    fe.reset();
    fse.reset();
    acq.reset();
    fe_second.reset();
    fse_second.reset();
    itp.reset();
    jeq.reset();
    tl.reset();
    sm.reset();
    for (int i = 0; i < 64; i++) begin
      ring[i].clear(-1);
      ring_second[i].clear(-1);
    end
    cycle_count = 0;
    clear_outputs();
    step = OUS_STEP_RESET;
    acq_written = 0;
  endfunction

  // Record of beat b; beats before the first cycle are empty bubbles
  function ous_beat beat_at(longint b);
    return ring[int'(((b%Ring)+Ring)%Ring)];
  endfunction

  function ous_beat second_at(longint b);
    return ring_second[int'(((b%Ring)+Ring)%Ring)];
  endfunction

  // Record of beat b while it is still held, otherwise null
  function ous_beat find_beat(longint b);
    ous_beat r;
    if (b < 0 || b >= cycle_count || b < cycle_count - Ring) return null;
    r = beat_at(b);
    return (r.index == b) ? r : null;
  endfunction

  function void clear_outputs();
    out_cnt = 0;
    out_sf = '0;
    out_sync_found = 0;
    out_sync_miss = 0;
    out_acq_fail = 0;
    for (int j = 0; j < OUS_SLOTS; j++) begin
      out_sample[j] = '0;
      out_bit[j] = 0;
      out_slot_bidx[j] = 0;
      out_lane[j] = 0;
      out_mu[j] = 0;
      out_z[j] = 0;
      out_instant[j] = 0;
    end
    out_beat = -1;
    out_hold = 0;
    out_bidx = 0;
    out_sidx = 0;
    out_epoch = 0;
    out_track = 0;
    ev_found = 0;
    ev_bidx = '0;
    ev_time = '0;
    ev_miss = 0;
    ev_hold = 0;
    ev_step_sat = 0;
    ev_freq_lim = 0;
    ev_acq_write = 0;
    ev_acq_fail = 0;
    ev_acq_wrap_write = 0;
    ev_acq_wrap = 0;
    ev_acq_step = '0;
    ev_acq_phase = '0;
    ev_acq_mag = '0;
    nco_beat = -1;
    nco_phase = 0;
    nco_step = 0;
    nco_adjust = 0;
    nco_dstep = 0;
    nco_loop_applied = 0;
    nco_saturated = 0;
    nco_extra = 0;
    nco_wrap = 0;
  endfunction

  function void cycle(bit [47:0] adc, bit [OUS_SF_W-1:0] sf, bit [31:0] stage[32], bit [31:0] sync_pattern,
                      bit [31:0] sync_ctrl, bit [31:0] sync_window, bit [31:0] ta_ctrl,
                      bit [31:0] dropout_ctrl, bit [47:0] adc_second = '0);
    ous_beat beat;
    ous_beat second;
    longint  c;
    bit hold_first;

    c = cycle_count;
    clear_outputs();

    // New ADC beat
    beat = beat_at(c);
    beat.clear(c);
    beat.adc = adc;
    beat.sf = sf;
    second = second_at(c);
    second.clear(c);
    second.adc = adc_second;
    second.sf = sf;

    // Front end. Each reader's loops freeze on its own flags, and every
    // later unit sees the OR of both holds.
    beat = beat_at(c - AtFe);
    if (beat.is_capture()) fe.capture(stage, ta_ctrl, dropout_ctrl);
    ev_hold = fe.process(beat);
    if (readers > 1) begin
      second = second_at(c - AtFe);
      if (second.is_capture()) fe_second.capture(stage, ta_ctrl, dropout_ctrl);
      void'(fe_second.process(second));
      hold_first = beat.hold;
      beat.hold = hold_first || second.hold;
      ev_hold = beat.hold && beat.is_active();
    end

    // Equalizer: a start beat loads the taps, then the LMS update from the
    // NCO beat LmsDelay earlier, then the FIR with the taps of the beat.
    // Both readers of ous_2r adapt from the joint output's error.
    beat = beat_at(c - AtFse);
    second = second_at(c - AtFse);
    if (beat.index >= 0 && beat.sf[OUS_SF_START]) begin
      fse.start_seen(beat.index);
      fse_second.start_seen(beat.index);
    end
    if (beat.is_capture()) begin
      fse.capture(stage, (readers > 1) ? 0 : -1);
      if (readers > 1) fse_second.capture(stage, 1);
    end
    lms_update(c - AtFse - LmsDelay);
    fse.process(beat);
    if (readers > 1) fse_second.process(second);

    // Acquisition on the equalizer output
    beat = beat_at(c - AtAcq);
    acq.process(beat, stage, (readers > 1) ? second_at(c - AtAcq) : null);

    // NCO and interpolators
    beat = beat_at(c - AtNco);
    if (beat.is_capture()) itp.capture(stage);
    ev_step_sat = itp.process(
        beat,
        beat_at(
            c - AtNco - 1
        ),
        beat_at(
            c - AtNco + 1
        ),
        beat_at(
            c - AtNco - LoopDelay)
    );
    if (readers > 1)
      itp.second_reader(beat, beat_at(c - AtNco - 1), beat_at(c - AtNco + 1), second_at(c - AtNco),
                        second_at(c - AtNco - 1), second_at(c - AtNco + 1));
    ev_freq_lim = beat.nco_freq_lim;
    ev_acq_wrap_write = acq_written;
    ev_acq_wrap = (beat.acq_handoff && beat.is_active()) ? beat.nco_wrap : 0;
    step = itp.step[OUS_STEP_W-1:0];
    nco_beat = c - AtNco;
    nco_phase = beat.nco_phase;
    nco_step = beat.nco_step_used;
    nco_adjust = beat.nco_adjust;
    nco_dstep = beat.nco_dstep;
    nco_loop_applied = beat.loop_applied;
    nco_saturated = beat.nco_saturated;
    nco_extra = beat.nco_extra;
    nco_wrap = beat.nco_wrap;

    // Acquisition decision for the NCO beat of the next cycle
    beat = beat_at(c - AtAcqOut);
    acq.decide(beat);
    ev_acq_write = acq.ev_write;
    acq_written = acq.ev_write;
    ev_acq_fail = acq.ev_fail;
    ev_acq_step = acq.ev_step;
    ev_acq_phase = acq.ev_phase;
    ev_acq_mag = acq.ev_mag;

    // Joint equalizer, on the beat the slicer takes next
    if (readers > 1) begin
      beat = beat_at(c - AtTl);
      if (beat.is_capture()) jeq.capture(stage);
      jeq.process(beat_at(c - AtTl - 2), beat_at(c - AtTl - 1), beat, beat_at(c - AtTl + 1),
                  beat_at(c - AtTl + 2));
    end

    // Slicer, detector and loop filter
    beat = beat_at(c - AtTl);
    if (beat.is_capture()) tl.capture(stage);
    tl.process(beat);

    // Sync-mark detector
    beat = beat_at(c - AtSm);
    if (beat.is_capture()) sm.capture(sync_pattern, sync_ctrl, sync_window);
    sm.process(beat);
    ev_found = sm.ev_found;
    ev_bidx = sm.ev_bidx;
    ev_time = sm.ev_time;
    ev_miss = sm.ev_miss;

    // Bus into the packer
    beat = beat_at(c - AtOut);
    out_beat = c - AtOut;
    out_cnt = beat.slot_cnt;
    out_sf = beat.sf;
    out_sync_found = beat.sync_found;
    out_sync_miss = beat.sync_miss;
    out_acq_fail = beat.acq_fail;
    out_hold = beat.hold;
    out_bidx = beat.bidx;
    out_sidx = beat.sidx;
    out_epoch = beat.epoch;
    out_track = beat.track;
    for (int j = 0; j < OUS_SLOTS; j++) begin
      if (j < int'(beat.slot_cnt)) begin
        out_sample[j] = beat.slot_sample[j][7:0];
        out_bit[j] = beat.slot_bit[j];
        out_slot_bidx[j] = (beat.bidx + j) % (1 << OUS_BIDX_W);
        out_lane[j] = beat.slot_lane[j];
        out_mu[j] = beat.slot_mu[j];
        out_z[j] = beat.slot_z[j];
        out_instant[j] = beat.slot_instant[j];
      end
    end

    cycle_count = c + 1;
  endfunction

  function void lms_update(longint u);
    ous_beat source;
    ous_beat fe[4];
    ous_beat beats_first[5];
    ous_beat beats_second[5];
    ev_lms = 1'b0;
    source = find_beat(u);
    if (source == null) return;
    if (readers > 1) begin
      for (int k = 0; k < 5; k++) begin
        beats_first[k]  = beat_at(u - 3 + k);
        beats_second[k] = second_at(u - 3 + k);
      end
      ev_lms = fse.update_reader(source, beats_first, source.reader_lane[0], source.reader_mu[0]);
      void'(fse_second.update_reader(source, beats_second, source.reader_lane[1], source.reader_mu[1]));
      return;
    end
    for (int k = 0; k < 4; k++) fe[k] = beat_at(u - 2 + k);
    ev_lms = fse.update(source, fe);
  endfunction
endclass

`endif
