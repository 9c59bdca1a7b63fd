// Drivers, scoreboard and the sector-level helpers that tests share

class ous_env;
  virtual ous_sys_if sys_vif;
  virtual ous_gate_if gate_vif;

  ous_channel channel;
  ous_adc_driver adc;
  ous_gate_driver gate;
  ous_apb_master apb;
  ous_axis_sink sink;
  ous_scoreboard sb;
  ous_regs regs;
  int drain_limit;
  int readback_rises[$];

  // Equalizer delay of each readback zone, for placing bit 0 on the NCO
  real zone_delay[int];
  bit place_on_nco;
  int placed_sectors;

  // Replays a sector exactly when set, and the baud of bit 0 once placed
  longint unsigned sector_seed;
  int bit0_baud;

  function new(virtual ous_sys_if sys_vif, virtual ous_adc_if adc_vif, virtual ous_gate_if gate_vif,
               virtual ous_apb_if apb_vif, virtual ous_axis_if axis_vif, longint unsigned seed);
    this.sys_vif = sys_vif;
    this.gate_vif = gate_vif;
    channel = new(seed);
    adc = new(adc_vif, channel);
    gate = new(gate_vif);
    apb = new(apb_vif);
    sink = new(axis_vif);
    sb = new(sys_vif, adc_vif, gate_vif, apb_vif, axis_vif);
    regs = new(apb);
    drain_limit = 20000;
    place_on_nco = 1'b1;
    placed_sectors = 0;
    sector_seed = 0;
    bit0_baud = -1;
  endfunction

  task start();
    fork
      adc.run();
      sink.run();
      sb.run();
    join_none
  endtask

  function bit axis_high();
    return sb.axis_vif.tvalid === 1'b1;
  endfunction

  task cycles(int n);
    repeat (n) @(negedge sys_vif.clk);
  endtask

  // rst_n falls just after a falling edge, in the middle of a cycle. The
  // logic runs on through the next two rising edges and enters reset at the
  // second, so a beat or an access can still complete at either.
  task reset_assert();
    @(negedge sys_vif.clk);
    #0.4;
    sys_vif.rst_n = 1'b0;
  endtask

  // rst_n rises in the middle of a cycle. Returns at the second rising edge
  // after it, at which the logic leaves reset, so the next step of every
  // driver falls in the first cycle out of reset.
  task reset_release();
    @(negedge sys_vif.clk);
    #0.4;
    sys_vif.rst_n = 1'b1;
    @(posedge sys_vif.clk);
    @(posedge sys_vif.clk);
  endtask

  // Full reset; returns in the first cycle the logic runs again
  task reset(int length = 4);
    reset_assert();
    cycles(length);
    reset_release();
  endtask

  // One-cycle reset from now, which must lie between two rising edges. Only
  // the next edge samples rst_n low, so the logic is in reset for exactly one
  // cycle. Returns as reset_release does.
  task reset_pulse();
    sys_vif.rst_n = 1'b0;
    @(posedge sys_vif.clk);
    @(negedge sys_vif.clk);
    #0.4;
    sys_vif.rst_n = 1'b1;
    @(posedge sys_vif.clk);
    @(posedge sys_vif.clk);
  endtask

  // Zone select, then wait until the staging holds it
  task select_zone(int zone);
    bit ok;
    gate.set_zone(4'(zone));
    regs.wait_staged(zone, ok);
  endtask

  // Wait until nothing is in flight and the FIFO has drained
  task drain();
    int waited;
    int saved_pct;
    saved_pct = sink.ready_pct;
    waited = 0;
    while (!sb.idle()) begin
      @(negedge sys_vif.clk);
      waited++;
      if (waited == drain_limit / 2) sink.set_random(100);
      if (waited > drain_limit) begin
        ous_report::error("env", $sformatf(
                          "not drained after %0d cycles: level %0d pending %0d",
                          waited,
                          sb.pck.level(),
                          sb.pck.pending
                          ));
        break;
      end
    end
    cycles(8);
    sink.ready_pct = saved_pct;
  endtask

  // Falling edge of copy cycle `k` (1 to 33) of the model's staging copy
  task wait_copy_cycle(int k, int limit = 400);
    for (int n = 0; n < limit; n++) begin
      @(negedge sys_vif.clk);
      if (sb.ctl.copying && sb.ctl.copy_count == k - 1) return;
    end
    ous_report::error("env", $sformatf("model copy never reached cycle %0d", k));
  endtask

  // Wait until just after a falling edge, when the ADC driver has taken its
  // beat, so a queue filled now starts with the next beat
  task align();
    @(negedge sys_vif.clk);
    #0.2;
  endtask

  // Beats of a flat NRZ signal: each bit holds its level for `step` samples.
  // Cell k is centred on centre + k * step (2^-22 sample units) from lane 0
  // of the first beat after the lead.
  function void queue_nrz(bit bits[$], bit [23:0] step, int amplitude, int lead_beats,
                          int tail_beats, output int sector_beats, input longint centre = -1);
    longint n;
    longint offset;
    longint samples;
    longint bit_index;
    bit [47:0] b;

    int value;
    for (int k = 0; k < lead_beats; k++) adc.queue.push_back('0);
    samples = (longint'(bits.size()) * longint'(step) + (longint'(1) << OUS_FRAC_W) - 1) >>
        OUS_FRAC_W;
    sector_beats = int'((samples + OUS_LANES - 1) / OUS_LANES);
    offset = (centre < 0) ? 0 : centre - longint'(step) / 2;
    n = 0;
    for (int m = 0; m < sector_beats; m++) begin
      for (int i = 0; i < OUS_LANES; i++) begin
        if ((n << OUS_FRAC_W) < offset) bit_index = -1;
        else bit_index = ((n << OUS_FRAC_W) - offset) / longint'(step);
        if (bit_index < 0 || bit_index >= bits.size()) value = 0;
        else value = bits[bit_index] ? amplitude : -amplitude;
        b[6*i+:6] = 6'(value);
        n++;
      end
      adc.queue.push_back(b);
    end
    for (int k = 0; k < tail_beats; k++) adc.queue.push_back('0);
  endfunction

  // A gate of `length` cycles starting with the next queued beat after `lead` beats
  task gate_after(int lead, int length);
    @(negedge sys_vif.clk);
    repeat (lead) @(negedge sys_vif.clk);
    gate_vif.rd_gate = 1'b1;
    repeat (length) @(negedge sys_vif.clk);
    gate_vif.rd_gate = 1'b0;
  endtask

  // One Lorentzian sector from the channel, gate around it. As in the target
  // harness, bit 0 is placed so that its ideal instant (cell boundary plus
  // the zone's equalizer delay) falls on an NCO instant, which stands in for
  // the zero-phase start. This needs the NCO on idle channel beats; when it
  // is not, the sector starts at a random fraction of a sample.
  task channel_sector(int extra_beats = 4);
    int beats;
    real span;
    real grid_first;
    real grid_step;
    real zone_step;
    real start_instant;
    real first_instant;
    longint grid_beat;
    longint grid_sample;
    bit grid_ok;
    int zone;
    if (!adc.use_channel) begin
      adc.use_channel = 1'b1;
      cycles(OUS_LAT_NCO + 4);
    end
    @(negedge sys_vif.clk);
    zone = gate_vif.zone_sel;
    grid_ok = place_on_nco && zone_delay.exists(zone) && sb.nco_grid(grid_beat, grid_first, grid_step);
    grid_sample = grid_ok ? sb.chan_first[grid_beat%64] : -1;
    gate_vif.rd_gate = 1'b1;
    @(negedge sys_vif.clk);
    readback_rises.push_back(sb.ctl.rises);

    // The start beat must continue the grid's run of channel beats
    if (grid_ok && sb.start_chan_sample != grid_sample + 8 * (sb.start_beat - grid_beat)) grid_ok = 1'b0;
    if (sector_seed != 0) begin
      channel.reseed(sector_seed);
      channel.settle();
    end
    bit0_baud = -1;
    if (grid_ok) begin
      start_instant = grid_first + grid_step * $ceil((real'(sb.start_chan_sample) - grid_first) / grid_step);
      zone_step = real'(sb.ctl.staging[OUS_ZW_STEP][23:0]) / 4194304.0;
      first_instant = start_instant + zone_step *
          $ceil((real'(sb.start_chan_sample) + 40.0 + zone_delay[zone] - start_instant) / zone_step);
      channel.start_sector_at(first_instant - zone_delay[zone]);
      bit0_baud = $rtoi((first_instant - start_instant) / zone_step + 0.5);
      placed_sectors++;
    end else channel.start_sector(sb.start_chan_sample + 40);
    span  = real'(channel.num_bits()) * channel.samples_per_bit();
    beats = $rtoi((span + 40.0 + 16.0) / OUS_LANES) + extra_beats;
    repeat (beats - 1) @(negedge sys_vif.clk);
    gate_vif.rd_gate = 1'b0;
  endtask

  // Readback sectors of the channel whose sync mark the model found
  function int readback_found();
    int found;
    found = 0;
    foreach (readback_rises[k]) if (sb.found_sector.exists(readback_rises[k])) found++;
    return found;
  endfunction

  function void finish_checks(bit check_count);
    sb.final_check(check_count);
  endfunction
endclass
