// Front end environment, detector scoreboard and the detector's output sectors

class ous_chain_env;
  ous_env fe;
  ous_det_scoreboard det_sb;
  ous_det_sink det_sink;
  ous_det_apb_master det_apb;
  virtual ous_axis_if det_out_vif;
  int drain_limit;

  // Detector output sectors: LLRs in the samples, hard decisions in the bits
  ous_rx_sector det_rx[$];
  ous_rx_sector det_now;

  function new(virtual ous_sys_if sys_vif, virtual ous_sys_if det_sys_vif,
               virtual ous_adc_if adc_vif, virtual ous_gate_if gate_vif, virtual ous_apb_if apb_vif,
               virtual ous_apb_if det_apb_vif, virtual ous_axis_if axis_vif,
               virtual ous_det_in_if det_in_vif, virtual ous_axis_if det_out_vif,
               virtual ous_det_probe_if probe_vif, longint unsigned seed);
    fe = new(sys_vif, adc_vif, gate_vif, apb_vif, axis_vif, seed);
    det_sb = new(det_sys_vif, det_in_vif, det_out_vif, det_apb_vif, probe_vif);
    det_sink = new(det_out_vif);
    det_apb = new(det_apb_vif);
    this.det_out_vif = det_out_vif;
    drain_limit = 40000;
    det_now = new();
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

  task collect();
    forever begin
      @(det_out_vif.mon_cb);
      if (det_out_vif.mon_cb.tvalid === 1'b1 && det_out_vif.mon_cb.tready === 1'b1) begin
        det_now.add(det_out_vif.mon_cb.tdata, det_out_vif.mon_cb.tuser, det_out_vif.mon_cb.tkeep,
                    '0, det_sb.cycle);
        if (det_out_vif.mon_cb.tlast === 1'b1) begin
          det_now.bad = det_out_vif.mon_cb.tuser[OUS_DET_BAD_BIT];
          det_rx.push_back(det_now);
          det_now = new();
        end
      end
    end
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
