// Drivers, scoreboard and the helpers that tests share

class ous_det_env;
  virtual ous_sys_if sys_vif;
  ous_det_source source;
  ous_det_sink sink;
  ous_det_apb_master apb;
  ous_det_scoreboard sb;
  int drain_limit;

  function new(virtual ous_sys_if sys_vif, virtual ous_det_in_if in_vif,
               virtual ous_axis_if out_vif, virtual ous_apb_if apb_vif,
               virtual ous_det_probe_if probe_vif);
    this.sys_vif = sys_vif;
    source = new(in_vif);
    sink = new(out_vif);
    apb = new(apb_vif);
    sb = new(sys_vif, in_vif, out_vif, apb_vif, probe_vif);
    drain_limit = 40000;
  endfunction

  task start();
    fork
      source.run();
      sink.run();
      sb.run();
    join_none
  endtask

  task cycles(int n);
    repeat (n) @(negedge sys_vif.clk);
  endtask

  // rst_n falls and rises just after a falling edge, in the middle of a
  // cycle. The logic enters reset at the second rising edge after the fall,
  // and the ports keep running until then.
  task reset_assert();
    @(negedge sys_vif.clk);
    #0.4;
    sys_vif.rst_n = 1'b0;
  endtask

  task reset_release();
    @(negedge sys_vif.clk);
    #0.4;
    sys_vif.rst_n = 1'b1;
  endtask

  // rst_n low across `edges_low` rising edges. Returns just after the
  // falling edge that starts the first cycle after the logic leaves reset,
  // at the second rising edge after rst_n rises.
  task reset(int edges_low = 5);
    reset_assert();
    cycles(edges_low - 1);
    reset_release();
    @(posedge sys_vif.clk);
    @(posedge sys_vif.clk);
    @(negedge sys_vif.clk);
  endtask

  // Profile words into the shadow bank, then the commit
  task load_profile(int p, ous_det_profile profile, bit commit = 1'b1);
    for (int w = 0; w < OUS_DET_PROF_WORDS; w++)
      apb.write(OUS_DET_PROF_BASE + 12'(4 * (OUS_DET_PROF_STRIDE_WORDS * p + w)), profile.words[w]);
    if (commit) apb.write(OUS_DET_REG_PROF_COMMIT, 32'(p));
  endtask

  task load_random_profile(int p, int matched_pct = 80);
    ous_det_profile_item item;
    item = new();
    item.matched_pct = matched_pct;
    if (!item.randomize()) ous_det_report::error("env", "profile randomization failed");
    load_profile(p, item.profile);
  endtask

  function void send(ous_det_sector_item sector);
    source.push_sector(sector);
  endfunction

  // Until the source is empty and every sector has come out, with no
  // cycle after, so a test can time the idle gap that follows
  task wait_idle();
    int waited;
    waited = 0;
    while (source.busy() || !sb.idle()) begin
      @(negedge sys_vif.clk);
      waited++;
      if (waited == drain_limit / 2) sink.set_random(100);
      if (waited > drain_limit) begin
        ous_det_report::error("env", $sformatf(
                              "not drained after %0d cycles: %0d sectors in flight, source %s",
                              waited,
                              sb.sectors.size(),
                              source.busy() ? "busy" : "empty"
                              ));
        break;
      end
    end
  endtask

  task drain();
    wait_idle();
    cycles(16);
  endtask
endclass
