// Port monitor and scoreboard

class ous_scoreboard;
  // Cycles from a model event to the first read that returns it: the
  // specified read-new cycle less the cycle in which the model makes the event
  localparam int LAT_SYNC = 36 - (OUS_LAT_NCO + OUS_LAT_ITP + OUS_LAT_TL);
  localparam int LAT_HOLD = 4 - OUS_LAT_CTL;
  localparam int LAT_STEP = 29 - OUS_LAT_NCO;
  localparam int LAT_ACQ = 27 - (OUS_LAT_FE + OUS_LAT_FSE + OUS_LAT_ACQ);
  localparam int LAT_PCK = 2;

  virtual ous_sys_if sys_vif;
  virtual ous_adc_if adc_vif;
  virtual ous_gate_if gate_vif;
  virtual ous_apb_if apb_vif;
  virtual ous_axis_if axis_vif;

  ous_ctl_model ctl;
  ous_pck_model pck;
  ous_dp_model dp;

  // Reset synchronizer as the specification describes it: rst_n sampled at
  // every rising edge, and the logic in reset while the second stage is low
  bit sync1;
  bit sync2;
  bit seen_reset;
  bit in_reset;
  longint cycle;

  // Stream bookkeeping
  bit prev_stalled;
  ous_cycle_t prev;
  int transfers;
  int tlast_seen;
  int tlast_since_reset;
  int rises_since_reset;
  int beat_in_sector;
  int tvalid_errors;
  int tdest_checked;

  // Datapath events and counts seen by the tests
  int found_events;
  int miss_events;
  int hold_events;
  int sat_events;
  int freq_lim_events;
  bit [OUS_AS_WRAP_W-1:0] acq_wrap;
  bit [OUS_AS_WRAP_W-1:0] acq_wrap_next;
  bit acq_wrap_due;
  int acq_events;
  int acq_fail_events;
  int slot_histogram[8];

  // Model sectors numbered as the sequencer counts rises, and those whose
  // mark was found
  int bus_sector;
  bit found_sector[int];

  // Channel sample of lane 0 of each model beat, and of the last start beat
  longint chan_first[64];
  longint start_chan_sample;
  longint start_beat;
  longint last_flag_cycle;

  // Latest bus, for tests that look at the datapath side
  ous_bus_t bus;

  // Sectors as received at the port, and the open-loop baud reference
  ous_rx_sector rx[$];
  ous_rx_sector rx_now;
  ous_nco_ref nco;

  // Cover points of the stream and the packer
  int cov_keep;
  bit cov_bad;
  bit cov_zone_err;
  bit cov_pending;
  int cov_slots;
  bit cov_overflow;

  covergroup cg_last;
    coverpoint cov_keep {bins lanes[] = {[0 : 8]};}
  endgroup

  covergroup cg_close;
    coverpoint cov_bad;
    coverpoint cov_zone_err;
    coverpoint cov_pending;
    coverpoint cov_overflow;
  endgroup

  covergroup cg_slots;
    coverpoint cov_slots {bins count[] = {[0 : 7]};}
  endgroup

  // Acquisition outcomes: hand-off or failure cause, with or without an estimate
  int cov_acq_outcome;
  bit cov_acq_valid;

  covergroup cg_acq;
    coverpoint cov_acq_outcome {
      bins handoff = {0};
      bins deadline = {1};
      bins magnitude = {2};
      bins sector_end = {3};
    }
    coverpoint cov_acq_valid;
  endgroup

  function new(virtual ous_sys_if sys_vif, virtual ous_adc_if adc_vif, virtual ous_gate_if gate_vif,
               virtual ous_apb_if apb_vif, virtual ous_axis_if axis_vif);
    this.sys_vif = sys_vif;
    this.adc_vif = adc_vif;
    this.gate_vif = gate_vif;
    this.apb_vif = apb_vif;
    this.axis_vif = axis_vif;
    ctl = new();
    pck = new();
    dp = new(OUS_TB_READERS);
    cg_close = new();
    cg_last = new();
    cg_slots = new();
    cg_acq = new();
    nco = new();
    rx_now = new();
    sync1 = 1'b1;
    sync2 = 1'b1;
    seen_reset = 1'b0;
    in_reset = 1'b1;
    cycle = 0;
    prev_stalled = 1'b0;
    transfers = 0;
    tlast_seen = 0;
    tlast_since_reset = 0;
    rises_since_reset = 0;
    beat_in_sector = 0;
    tvalid_errors = 0;
    tdest_checked = 0;
    found_events = 0;
    miss_events = 0;
    hold_events = 0;
    sat_events = 0;
    freq_lim_events = 0;
    acq_wrap = '0;
    acq_wrap_due = 1'b0;
    acq_events = 0;
    acq_fail_events = 0;
    foreach (slot_histogram[i]) slot_histogram[i] = 0;
    last_flag_cycle = 0;
    bus_sector = 0;
    start_chan_sample = -1;
    foreach (chan_first[i]) chan_first[i] = -1;
  endfunction

  function ous_cycle_t sample ();
    ous_cycle_t s;
    s.rst_n = (sys_vif.mon_cb.rst_n === 1'b1);
    s.irq = sys_vif.mon_cb.irq;
    s.adc = adc_vif.mon_cb.adc_data;
    s.adc1 = adc_vif.mon_cb.adc1_data;
    s.rd_gate = gate_vif.mon_cb.rd_gate;
    s.zone_sel = gate_vif.mon_cb.zone_sel;
    s.psel = apb_vif.mon_cb.psel;
    s.penable = apb_vif.mon_cb.penable;
    s.pwrite = apb_vif.mon_cb.pwrite;
    s.paddr = apb_vif.mon_cb.paddr;
    s.pwdata = apb_vif.mon_cb.pwdata;
    s.pstrb = apb_vif.mon_cb.pstrb;
    s.pready = apb_vif.mon_cb.pready;
    s.prdata = apb_vif.mon_cb.prdata;
    s.pslverr = apb_vif.mon_cb.pslverr;
    s.tvalid = axis_vif.mon_cb.tvalid;
    s.tready = axis_vif.mon_cb.tready;
    s.tdata = axis_vif.mon_cb.tdata;
    s.tuser = axis_vif.mon_cb.tuser;
    s.tkeep = axis_vif.mon_cb.tkeep;
    s.tlast = axis_vif.mon_cb.tlast;
    s.tdest = axis_vif.mon_cb.tdest;
    return s;
  endfunction

  // Framing rules that hold whatever the samples are
  function void check_framing(const ref ous_cycle_t s);
    bit [7:0] keep;
    if ($isunknown(s.tvalid)) begin
      ous_report::error("axis", "TVALID unknown");
      return;
    end
    if (prev_stalled) begin
      if (s.tvalid !== 1'b1) ous_report::error("axis", "TVALID dropped before the transfer");
      else if (s.tdata !== prev.tdata || s.tuser !== prev.tuser || s.tkeep !== prev.tkeep ||
               s.tlast !== prev.tlast || s.tdest !== prev.tdest)
        ous_report::error("axis", "beat changed while TREADY was low");
    end
    if (s.tvalid !== 1'b1) return;
    if ($isunknown({s.tdata, s.tuser, s.tkeep, s.tlast, s.tdest})) begin
      ous_report::error("axis", $sformatf(
                        "unknown bits in a valid beat: data %h user %h keep %h last %b dest %h",
                        s.tdata,
                        s.tuser,
                        s.tkeep,
                        s.tlast,
                        s.tdest
                        ));
      return;
    end
    keep = s.tkeep;
    if (!s.tlast) begin
      if (keep != 8'hFF)
        ous_report::error("axis", $sformatf("TKEEP %02h on a beat before the last", keep));
      if (s.tuser[8]) ous_report::error("axis", "bad flag on a beat before the last");
    end else if (((keep + 8'd1) & keep) != 8'h00)
      ous_report::error("axis", $sformatf("TKEEP %02h on a last beat is not lanes 0 to r-1", keep));
    for (int i = 0; i < OUS_LANES; i++)
    if (!keep[i] && (s.tdata[8*i+:8] != 8'h00 || s.tuser[i] != 1'b0))
      ous_report::error("axis", $sformatf("lane %0d outside TKEEP not zero", i));
  endfunction

  function void compare_beat(const ref ous_cycle_t s);
    ous_beat_t e;
    if (!pck.pop(e)) begin
      ous_report::error("axis", $sformatf(
                        "transfer with nothing expected: data %016h user %03h keep %02h last %b dest %h",
                        s.tdata,
                        s.tuser,
                        s.tkeep,
                        s.tlast,
                        s.tdest
                        ));
      return;
    end
    if (s.tdata !== e.tdata || s.tuser !== e.tuser || s.tkeep !== e.tkeep || s.tlast !== e.tlast ||
        s.tdest !== e.tdest)
      ous_report::error("axis", $sformatf(
                        "sector %0d beat %0d: got data %016h user %03h keep %02h last %b dest %h, model data %016h user %03h keep %02h last %b dest %h",
                        e.sector,
                        beat_in_sector,
                        s.tdata,
                        s.tuser,
                        s.tkeep,
                        s.tlast,
                        s.tdest,
                        e.tdata,
                        e.tuser,
                        e.tkeep,
                        e.tlast,
                        e.tdest
                        ));
    tdest_checked++;
  endfunction

  // Datapath model of one cycle; returns the stream bus of this cycle
  function ous_bus_t datapath(const ref ous_cycle_t s, bit [OUS_SF_W-1:0] sf);
    ous_bus_t b;
    dp.cycle(s.adc, sf, ctl.cfg_stage, ctl.cfg_sync_pattern, ctl.cfg_sync_ctrl, ctl.cfg_sync_window,
             ctl.cfg_ta_ctrl, ctl.cfg_dropout_ctrl, s.adc1);
    b.cnt = 3'(dp.out_cnt);
    for (int j = 0; j < OUS_SLOTS; j++) begin
      b.sample[j] = 8'(dp.out_sample[j]);
      b.bits[j]   = dp.out_bit[j];
    end
    b.sf = dp.out_sf;
    b.sync_found = dp.out_sync_found;
    b.sync_miss = dp.out_sync_miss;
    b.acq_fail = dp.out_acq_fail;
    if (b.sf[OUS_SF_ACTIVE]) begin
      cov_slots = b.cnt;
      cg_slots.sample();
      slot_histogram[b.cnt]++;
    end
    if (dp.out_sf[OUS_SF_START]) bus_sector++;
    // Each event reads new a fixed number of cycles after the beat's own
    // cycle (interface specification, register timing): the sync verdict of
    // beat b from b + 36, hold from b + 4, the step from b + 29, and the
    // acquisition outcome of beat t from t + 27
    if (dp.ev_found) begin
      found_events++;
      found_sector[bus_sector] = 1'b1;
      ctl.schedule(LAT_SYNC, ctl.EV_STATUS, OUS_ST_SYNC_FOUND);
      ctl.schedule(LAT_SYNC, ctl.EV_SYNC, dp.ev_bidx, dp.ev_time);
    end
    if (dp.ev_miss) begin
      miss_events++;
      ctl.schedule(LAT_SYNC, ctl.EV_STATUS, OUS_ST_SYNC_MISS);
    end
    if (dp.ev_hold) begin
      hold_events++;
      ctl.schedule(LAT_HOLD, ctl.EV_STATUS, OUS_ST_HOLD);
    end
    if (dp.ev_acq_fail) begin
      acq_fail_events++;
      ctl.schedule(LAT_ACQ, ctl.EV_STATUS, OUS_ST_ACQ_FAIL);
    end
    if (dp.ev_acq_write) begin
      acq_events++;
      ctl.schedule(LAT_ACQ, ctl.EV_ACQ, longint'({dp.ev_acq_mag, dp.ev_acq_step}), dp.ev_acq_phase);
      cov_acq_valid = dp.ev_acq_step[OUS_AS_VALID];
      if (dp.ev_acq_step[OUS_AS_FAIL_DEADLINE]) cov_acq_outcome = 1;
      else if (dp.ev_acq_step[OUS_AS_FAIL_MAG]) cov_acq_outcome = 2;
      else if (dp.ev_acq_step[OUS_AS_FAIL_END]) cov_acq_outcome = 3;
      else cov_acq_outcome = 0;
      cg_acq.sample();
    end
    // ACQ_STEP takes the hand-off's m two cycles after its other fields,
    // from the NCO's register, and keeps the last one until then
    if (dp.ev_acq_write) ctl.acq_step[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] = acq_wrap;
    if (acq_wrap_due) begin
      acq_wrap = acq_wrap_next;
      ctl.acq_step[OUS_AS_WRAP_LSB+:OUS_AS_WRAP_W] = acq_wrap;
    end
    acq_wrap_due  = dp.ev_acq_wrap_write;
    acq_wrap_next = OUS_AS_WRAP_W'(dp.ev_acq_wrap);
    if (dp.ev_step_sat) begin
      sat_events++;
      ctl.schedule(LAT_STEP, ctl.EV_STATUS, OUS_ST_STEP_SAT);
    end
    if (dp.ev_freq_lim) begin
      freq_lim_events++;
      ctl.schedule(LAT_STEP, ctl.EV_STATUS, ctl.ST_FREQ_LIM);
    end
    ctl.schedule(LAT_STEP, ctl.EV_NCO_STEP, dp.step);
    return b;
  endfunction

  // Taps the equalizer applies in this cycle, to the beat in its first
  // stage, and whether that beat carries the end flag
  function void fse_view();
    ous_beat first_stage;
    ctl.fse_taps_now[0] = dp.fse.taps_used;
    if (OUS_TB_READERS > 1) ctl.fse_taps_now[OUS_TB_READERS-1] = dp.fse_second.taps_used;
    first_stage = dp.find_beat(dp.cycle_count - 1 - longint'(OUS_LAT_FE));
    ctl.fse_end_now = (first_stage != null) && first_stage.sf[OUS_SF_END];
  endfunction

  function void active_cycle(const ref ous_cycle_t s);
    bit [OUS_SF_W-1:0] sf;
    bit zone_err_event;
    bit copy_done_event;
    int level_start;
    bit expect_valid;

    fse_view();
    sf = ctl.step(s, zone_err_event, copy_done_event);
    if (sf[OUS_SF_START]) rises_since_reset++;
    if (sf != '0 || ctl.open) last_flag_cycle = cycle;

    // Stream port
    level_start  = pck.level();
    expect_valid = (level_start > 0);
    check_framing(s);
    if (s.tvalid !== expect_valid) begin
      tvalid_errors++;
      if (tvalid_errors <= 10)
        ous_report::error("axis", $sformatf("TVALID %b, model FIFO level %0d", s.tvalid, level_start
                          ));
    end
    if (s.tvalid === 1'b1 && s.tready === 1'b1) begin
      transfers++;
      compare_beat(s);
      beat_in_sector++;
      rx_now.add(s.tdata, s.tuser, s.tkeep, s.tdest, cycle);
      if (s.tlast === 1'b1) begin
        cov_keep = $countones(s.tkeep);
        cg_last.sample();
        rx_now.bad = s.tuser[8];
        rx.push_back(rx_now);
        rx_now = new();
        tlast_seen++;
        tlast_since_reset++;
        beat_in_sector = 0;
      end
    end

    nco.beat(sf, ctl.cfg_stage[OUS_ZW_STEP][23:0]);

    // Datapath, then the packer one cycle later
    chan_first[dp.cycle_count%64] = adc_vif.chan_sample;
    if (sf[OUS_SF_START]) begin
      start_chan_sample = adc_vif.chan_sample;
      start_beat = dp.cycle_count;
    end
    bus = datapath(s, sf);
    pck.step(bus, level_start);
    // Packer events of the write cycle w read new from w + 2
    if (pck.ev_tlast) begin
      ctl.schedule(LAT_PCK, ctl.EV_STATUS, OUS_ST_SECTOR_DONE);
      ctl.schedule(LAT_PCK, ctl.EV_SECTOR_COUNT, 0);
    end
    if (pck.ev_overflow) ctl.schedule(LAT_PCK, ctl.EV_STATUS, OUS_ST_OVERFLOW);
    if (pck.ev_close_lost) ctl.schedule(LAT_PCK, ctl.EV_STATUS, OUS_ST_CLOSE_LOST);
    if (pck.ev_info) begin
      ctl.schedule(LAT_PCK, ctl.EV_SECTOR_INFO, pck.info);
      cov_bad = pck.info[OUS_SI_BAD];
      cov_zone_err = pck.info[OUS_SI_ZONE_ERR];
      cov_overflow = pck.info[OUS_SI_OVERFLOW];
      cov_pending = (pck.pending > 0);
      cg_close.sample();
    end
    ctl.end_cycle();
  endfunction

  function void reset_cycle(const ref ous_cycle_t s);
    bit check_outputs;

    check_outputs = 1'b1;
    ctl.reset_cycle(s, check_outputs);
    acq_wrap = '0;
    acq_wrap_due = 1'b0;
    bus_sector = ctl.rises;
    pck.reset();
    dp.reset();
    nco.reset();
    rx_now = new();
    tlast_since_reset = 0;
    rises_since_reset = 0;
    beat_in_sector = 0;
    if (!check_outputs) return;
    if (s.tvalid !== 1'b0) ous_report::error("axis", $sformatf("TVALID %b in reset", s.tvalid));
    if (s.tlast !== 1'b0) ous_report::error("axis", $sformatf("TLAST %b in reset", s.tlast));
    if (s.tdest !== 4'h0) ous_report::error("axis", $sformatf("TDEST %h in reset", s.tdest));
    if (s.pslverr !== 1'b0) ous_report::error("apb", $sformatf("PSLVERR %b in reset", s.pslverr));
    if ($isunknown(s.irq)) ous_report::error("irq", "irq unknown in reset");
    if ($isunknown(s.pready)) ous_report::error("apb", "PREADY unknown in reset");
  endfunction

  task run();
    ous_cycle_t s;
    forever begin
      @(sys_vif.mon_cb);
      cycle++;
      ous_report::cycle = cycle;
      s = sample ();
      // The cycle that ends at this edge is in reset when the second stage
      // was low through it. The two edges after a fall of rst_n still run,
      // and a transfer offered at them completes.
      in_reset = !sync2;
      sync2 = sync1;
      sync1 = s.rst_n;
      if (in_reset) seen_reset = 1'b1;
      if (!seen_reset) continue;
      if (in_reset) reset_cycle(s);
      else begin
        active_cycle(s);
      end
      prev = s;
      prev_stalled = !in_reset && (s.tvalid === 1'b1) && (s.tready !== 1'b1);
    end
  endtask

  // First instant of the next NCO beat, in channel samples, and the step in
  // use, while the NCO runs on idle beats. Returns 0 when that beat was not
  // a channel beat or a sector is still in the NCO's pipeline.
  function bit nco_grid(output longint beat, output real first, output real step);
    beat = dp.nco_beat + 1;
    first = 0.0;
    step = 0.0;
    if (ctl.open || cycle <= last_flag_cycle + OUS_LAT_NCO + 2) return 1'b0;
    if (beat < 0 || beat < dp.cycle_count - 63) return 1'b0;
    if (chan_first[beat%64] < 0) return 1'b0;
    first = real'(chan_first[beat%64]) + real'(dp.itp.phase) / 4194304.0;
    step = real'(dp.itp.step) / 4194304.0;
    return 1'b1;
  endfunction

  // True when nothing is in flight: no open sector, datapath drained, FIFO empty
  function bit idle();
    return !ctl.open && cycle > last_flag_cycle + OUS_LAT_NCO + 16 && pck.level() == 0 &&
        pck.pending == 0 && !pck.sector_open;
  endfunction

  function void final_check(bit check_count);
    ctl.final_check();
    if (pck.level() != 0)
      ous_report::error("axis", $sformatf("%0d beats expected but never transferred", pck.level()));
    if (pck.pending != 0)
      ous_report::error("axis", $sformatf("%0d pending closes never written", pck.pending));
    if (check_count && pck.close_lost == 0 && tlast_since_reset != rises_since_reset)
      ous_report::error("axis", $sformatf(
                        "%0d read-gate rises but %0d TLAST beats since reset",
                        rises_since_reset,
                        tlast_since_reset
                        ));
  endfunction
endclass
