// Front end environment, detector scoreboard and the detector's output sectors

class ous_chain_env;
  localparam realtime SETTLE = 0.05;

  ous_env fe;
  ous_det_scoreboard det_sb;
  ous_det_sink det_sink;
  ous_det_apb_master det_apb;
  virtual ous_sys_if det_sys_vif;
  virtual ous_axis_if det_out_vif;
  virtual ous_det_in_if det_in_vif;
  int drain_limit;

  // Detector output sectors: LLRs in the samples, hard decisions in the bits
  ous_rx_sector det_rx[$];
  ous_rx_sector det_now;

  // Resets of both blocks, and of the detector alone with the checks around them
  int resets;
  int det_resets;
  int entering_beats;
  int first_checked;
  bit first_due;

  function new(virtual ous_sys_if sys_vif, virtual ous_sys_if det_sys_vif,
               virtual ous_adc_if adc_vif, virtual ous_gate_if gate_vif, virtual ous_apb_if apb_vif,
               virtual ous_apb_if det_apb_vif, virtual ous_axis_if axis_vif,
               virtual ous_det_in_if det_in_vif, virtual ous_axis_if det_out_vif,
               virtual ous_det_probe_if probe_vif, longint unsigned seed);
    fe = new(sys_vif, adc_vif, gate_vif, apb_vif, axis_vif, seed);
    det_sb = new(det_sys_vif, det_in_vif, det_out_vif, det_apb_vif, probe_vif);
    det_sink = new(det_out_vif);
    det_apb = new(det_apb_vif);
    this.det_sys_vif = det_sys_vif;
    this.det_out_vif = det_out_vif;
    this.det_in_vif = det_in_vif;
    drain_limit = 40000;
    det_now = new();
    resets = 0;
    det_resets = 0;
    entering_beats = 0;
    first_checked = 0;
    first_due = 1'b0;
  endfunction

  // The front end's sink stays idle: the detector is its consumer
  task start();
    fork
      fe.adc.run();
      fe.sb.run();
      det_sink.run();
      det_sb.run();
      collect();
    join_none
  endtask

  // Output sectors as a consumer sees them, with the beats of a sector cut
  // by a reset joined to the next. The first TLAST beat after each reset
  // of the detector must carry the bad flag. A cycle is in reset when the
  // edge two before its end sampled rst_n low.
  task collect();
    bit [2:0] low;
    low = '0;
    forever begin
      @(det_out_vif.mon_cb);
      low = {low[1:0], det_sys_vif.mon_cb.rst_n !== 1'b1};
      if (low[2]) begin
        first_due = 1'b1;
        continue;
      end
      if (det_out_vif.mon_cb.tvalid === 1'b1 && det_out_vif.mon_cb.tready === 1'b1) begin
        det_now.add(det_out_vif.mon_cb.tdata, det_out_vif.mon_cb.tuser, det_out_vif.mon_cb.tkeep,
                    '0, det_sb.cycle);
        if (det_out_vif.mon_cb.tlast === 1'b1) begin
          det_now.bad = det_out_vif.mon_cb.tuser[OUS_DET_BAD_BIT];
          if (first_due) begin
            first_checked++;
            if (!det_now.bad)
              ous_det_report::error("chain", $sformatf(
                                    "first output sector after reset closes good (%0d bauds)",
                                    det_now.count()
                                    ));
            first_due = 1'b0;
          end
          det_rx.push_back(det_now);
          det_now = new();
        end
      end
    end
  endtask

  // Both blocks together; returns in the cycle the logic leaves reset
  task reset(int length = 4);
    resets++;
    @(negedge fe.sys_vif.clk);
    #0.4;
    fe.sys_vif.rst_n = 1'b0;
    det_sys_vif.rst_n = 1'b0;
    fe.cycles(length);
    @(negedge fe.sys_vif.clk);
    #0.4;
    fe.sys_vif.rst_n = 1'b1;
    det_sys_vif.rst_n = 1'b1;
    @(posedge fe.sys_vif.clk);
    @(posedge fe.sys_vif.clk);
  endtask

  // Waits for a cycle in mid-sector with a beat of the front end on the
  // port and the detector ready, after at least `beats` beats of the
  // sector and with at least `level` beats in the front end's FIFO;
  // returns just after that cycle's rising edge
  task wait_traffic(int beats, int level, int limit, output bit found);
    found = 1'b0;
    for (int n = 0; n < limit; n++) begin
      @(posedge det_in_vif.clk);
      #(SETTLE);
      if (fe.sb.beat_in_sector >= beats && fe.sb.pck.level() >= level &&
          det_in_vif.tvalid === 1'b1 && det_in_vif.tready === 1'b1 &&
          det_in_vif.tlast === 1'b0) begin
        found = 1'b1;
        return;
      end
    end
  endtask

  // One level on the detector's rst_n, held to the next rising edge. The
  // checkers on that rst_n fail any output of either block that changes
  // before the edge.
  task drive_det_reset(bit level);
    det_sys_vif.rst_n = level;
    @(posedge det_in_vif.clk);
  endtask

  // The detector's reset alone, called just after a rising edge: rst_n
  // falls `fall` ns after that edge, `edges` rising edges sample it low,
  // and it rises `rise` ns after the last of them. Beats offered and taken
  // at the edge that puts the logic in reset are counted.
  task det_reset(realtime fall, int edges, realtime rise);
    #(fall - SETTLE);
    det_resets++;
    ous_report::note("chain", $sformatf(
                     "detector reset %0d: rst_n falls %0.2f ns into the cycle, low for %0d edges",
                     det_resets,
                     fall,
                     edges
                     ));
    drive_det_reset(1'b0);
    #(SETTLE);
    if (det_in_vif.tvalid === 1'b1 && det_in_vif.tready === 1'b1) entering_beats++;
    if (edges > 1) begin
      repeat (edges - 1) @(posedge det_in_vif.clk);
      #(rise);
    end else #(rise - SETTLE);
    drive_det_reset(1'b1);
  endtask

  // Profile words into the shadow bank of entry p, then the commit
  task load_profile(int p, bit [31:0] words[OUS_DET_PROF_WORDS]);
    for (int w = 0; w < OUS_DET_PROF_WORDS; w++)
      det_apb.write(OUS_DET_PROF_BASE + 12'(4 * (OUS_DET_PROF_STRIDE_WORDS * p + w)), words[w]);
    det_apb.write(OUS_DET_REG_PROF_COMMIT, 32'(p));
  endtask

  // The front end first, then every sector out of the detector
  task drain();
    int waited;
    fe.drain();
    waited = 0;
    while (!det_sb.idle()) begin
      fe.cycles(1);
      waited++;
      if (waited > drain_limit) begin
        ous_det_report::error("chain", $sformatf(
                              "detector not drained after %0d cycles: %0d sectors in flight",
                              waited,
                              det_sb.sectors.size()
                              ));
        break;
      end
    end
    fe.cycles(16);
  endtask
endclass
