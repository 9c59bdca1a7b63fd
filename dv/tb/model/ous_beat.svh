// One beat as it travels down the model pipeline

`ifndef OUS_BEAT_SVH
`define OUS_BEAT_SVH

typedef class ous_acq_sector;

class ous_beat;
  longint index;

  // Input
  bit [47:0] adc;
  bit [OUS_SF_W-1:0] sf;

  // Front end
  int fe_v[OUS_LANES];
  bit asperity;
  bit defect;
  bit hold;

  // Equalizer
  int fse_y[OUS_LANES];

  // NCO, per beat
  longint nco_phase;
  longint nco_step_used;
  longint nco_adjust;
  longint nco_dstep;
  longint nco_step_next;
  bit loop_applied;
  bit nco_saturated;
  bit nco_extra;
  int nco_wrap;
  bit nco_freq_lim;
  bit nco_step_sat;
  int instants;

  // Interpolator slots
  int unsigned slot_cnt;
  longint slot_instant[OUS_SLOTS];
  int slot_lane[OUS_SLOTS];
  int slot_mu[OUS_SLOTS];
  int slot_z[OUS_SLOTS];
  int bidx;
  int sidx;
  int epoch;
  bit track;

  // Each reader's interpolated slots in ous_2r. The joint equalizer then
  // writes its output over slot_z, which the slicer takes.
  int slot_zr[2][OUS_SLOTS];

  // Where each reader's bank read slot 0: window lane (-2 .. 9) and mu,
  // for that reader's LMS regressor
  int reader_lane[2];
  int reader_mu[2];

  // Slicer, detector and loop filter
  int slot_sample[OUS_SLOTS];
  bit slot_bit[OUS_SLOTS];
  int slot_ideal[OUS_SLOTS];
  int ted_sum;
  int gear;
  longint loop_adjust;
  longint loop_dstep;

  // Acquisition: its sector, and the decision made for this NCO beat
  ous_acq_sector acq;
  bit acq_release;
  bit acq_handoff;
  longint acq_jump;
  longint acq_step;
  bit acq_fail;

  // Sync verdict, set on the end beat
  bit sync_found;
  bit sync_miss;

  function new();
    clear(-1);
  endfunction

  function void clear(longint beat_index);
    index = beat_index;
    adc = '0;
    sf = '0;
    asperity = 0;
    defect = 0;
    hold = 0;
    for (int i = 0; i < OUS_LANES; i++) begin
      fe_v[i]  = 0;
      fse_y[i] = 0;
    end
    nco_phase = 0;
    nco_step_used = 0;
    nco_adjust = 0;
    nco_dstep = 0;
    nco_step_next = 0;
    loop_applied = 0;
    nco_saturated = 0;
    nco_extra = 0;
    nco_wrap = 0;
    nco_freq_lim = 0;
    nco_step_sat = 0;
    instants = 0;
    slot_cnt = 0;
    for (int j = 0; j < OUS_SLOTS; j++) begin
      slot_instant[j] = 0;
      slot_lane[j] = 0;
      slot_mu[j] = 0;
      slot_z[j] = 0;
      slot_zr[0][j] = 0;
      slot_zr[1][j] = 0;
      slot_sample[j] = 0;
      slot_bit[j] = 0;
      slot_ideal[j] = 0;
    end
    for (int r = 0; r < 2; r++) begin
      reader_lane[r] = 0;
      reader_mu[r] = 0;
    end
    bidx = 0;
    sidx = 0;
    epoch = 0;
    track = 0;
    ted_sum = 0;
    gear = 0;
    loop_adjust = 0;
    loop_dstep = 0;
    acq = null;
    acq_release = 0;
    acq_handoff = 0;
    acq_jump = 0;
    acq_step = 0;
    acq_fail = 0;
    sync_found = 0;
    sync_miss = 0;
  endfunction

  function bit is_start();
    return sf[OUS_SF_START];
  endfunction

  function bit is_end();
    return sf[OUS_SF_END];
  endfunction

  function bit is_active();
    return sf[OUS_SF_ACTIVE];
  endfunction

  function bit is_zone_err();
    return sf[OUS_SF_ZERR];
  endfunction

  // Start beat without zone error, the only start any unit acts on
  function bit is_capture();
    return sf[OUS_SF_START] && !sf[OUS_SF_ZERR];
  endfunction
endclass

`endif
