// Chained testbench: ous_1r's stream into ous_det by wires

module ous_chain_tb_top;
  import ous_tb_pkg::*;
  import ous_det_tb_pkg::*;
  import ous_chain_pkg::*;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  ous_sys_if sys (.clk(clk));
  ous_sys_if det_sys (.clk(clk));
  ous_adc_if adc (.clk(clk));
  ous_gate_if gate (.clk(clk));
  ous_apb_if apb (.clk(clk));
  ous_apb_if det_apb (.clk(clk));
  ous_axis_if axis (.clk(clk));
  ous_det_in_if det_in (.clk(clk));
  ous_axis_if det_out (.clk(clk));
  ous_det_probe_if probe (.clk(clk));

  ous_1r fe (
      .clk(clk),
      .rst_n(sys.rst_n),
      .adc_data(adc.adc_data),
      .rd_gate(gate.rd_gate),
      .zone_sel(gate.zone_sel),
      .apb_psel(apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite(apb.pwrite),
      .apb_paddr(apb.paddr),
      .apb_pwdata(apb.pwdata),
      .apb_pstrb(apb.pstrb),
      .apb_pprot(apb.pprot),
      .apb_pready(apb.pready),
      .apb_prdata(apb.prdata),
      .apb_pslverr(apb.pslverr),
      .axis_tvalid(axis.tvalid),
      .axis_tready(axis.tready),
      .axis_tdata(axis.tdata),
      .axis_tuser(axis.tuser),
      .axis_tkeep(axis.tkeep),
      .axis_tlast(axis.tlast),
      .axis_tdest(axis.tdest),
      .irq(sys.irq)
  );

  ous_det det (
      .clk(clk),
      .rst_n(det_sys.rst_n),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(det_in.tready),
      .s_axis_tdata(axis.tdata),
      .s_axis_tuser(axis.tuser),
      .s_axis_tkeep(axis.tkeep),
      .s_axis_tlast(axis.tlast),
      .s_axis_tdest(axis.tdest),
      .m_axis_tvalid(det_out.tvalid),
      .m_axis_tready(det_out.tready),
      .m_axis_tdata(det_out.tdata),
      .m_axis_tuser(det_out.tuser),
      .m_axis_tkeep(det_out.tkeep),
      .m_axis_tlast(det_out.tlast),
      .apb_psel(det_apb.psel),
      .apb_penable(det_apb.penable),
      .apb_pwrite(det_apb.pwrite),
      .apb_paddr(det_apb.paddr),
      .apb_pwdata(det_apb.pwdata),
      .apb_pstrb(det_apb.pstrb),
      .apb_pprot(det_apb.pprot),
      .apb_pready(det_apb.pready),
      .apb_prdata(det_apb.prdata),
      .apb_pslverr(det_apb.pslverr),
      .irq(det_sys.irq)
  );

  // The detector's view of the same wires, for its scoreboard
  assign det_in.tvalid = axis.tvalid;
  assign det_in.tdata  = axis.tdata;
  assign det_in.tuser  = axis.tuser;
  assign det_in.tkeep  = axis.tkeep;
  assign det_in.tlast  = axis.tlast;
  assign det_in.tdest  = axis.tdest;

  // The front end's sink is never started, and its constructor writes
  // TREADY once, so the detector's ready is copied in procedurally
  always @(det_in.tready) axis.tready = det_in.tready;

  assign probe.sec_take  = det.in_sec_take;
  assign probe.sec_prof  = det.in_sec_prof;
  assign probe.frame_err = det.in_frame_err;
  assign probe.sec_done  = det.out_sec_done;
  assign probe.sec_info  = det.out_sec_info;
  assign probe.sec_sat   = det.out_sec_sat;

  // Port outputs hold from a fall or rise of rst_n between edges to the
  // next rising edge. Each block's bound ous_port_hold_chk follows its own
  // rst_n. The detector is also reset alone, so the front end's outputs are
  // checked on the detector's rst_n too.
  ous_port_hold_chk #(
      .WIDTH (122),
      .FIELDS("ous_1r.axis_tvalid:1 ous_1r.axis_tdata:64 ous_1r.axis_tuser:9 ous_1r.axis_tkeep:8 ous_1r.axis_tlast:1 ous_1r.axis_tdest:4 ous_1r.apb_pready:1 ous_1r.apb_prdata:32 ous_1r.apb_pslverr:1 ous_1r.irq:1")
  ) u_fe_hold (
      .clk         (clk),
      .rst_n       (det_sys.rst_n),
      .port_outputs({axis.tvalid, axis.tdata, axis.tuser, axis.tkeep, axis.tlast, axis.tdest,
                     apb.pready, apb.prdata, apb.pslverr, sys.irq})
  );

  always @(fe.u_port_hold_chk.failures)
    if (fe.u_port_hold_chk.failures > 0) ous_report::error("reset", fe.u_port_hold_chk.message);
  always @(u_fe_hold.failures)
    if (u_fe_hold.failures > 0) ous_report::error("reset", u_fe_hold.message);
  always @(det.u_port_hold_chk.failures)
    if (det.u_port_hold_chk.failures > 0) ous_det_report::error("reset", det.u_port_hold_chk.message);

  // Every fall and rise of a reset checked, so a run that checked none fails
  function automatic void expect_windows(string outputs, int falls, int rises, int resets);
    if (falls != resets || rises != resets)
      ous_report::error("tb", $sformatf(
                        "%0d resets, but %s checked across %0d falls and %0d rises of rst_n",
                        resets, outputs, falls, rises));
  endfunction

  function automatic int hold_windows();
    return fe.u_port_hold_chk.fall_windows + fe.u_port_hold_chk.rise_windows + u_fe_hold.fall_windows +
        u_fe_hold.rise_windows + det.u_port_hold_chk.fall_windows + det.u_port_hold_chk.rise_windows;
  endfunction

  string test_name = "chain";
  int unsigned seed = 1;

  // Both resets start released, and env.reset() makes their first fall.
  // The bound checkers stay off until the logic has entered reset, two
  // rising edges after that fall.
  initial begin
    $assertoff(0, fe);
    $assertoff(0, det);
    sys.rst_n = 1'b1;
    det_sys.rst_n = 1'b1;
    @(negedge sys.rst_n);
    repeat (2) @(posedge clk);
    #0.1;
    $asserton(0, fe);
    $asserton(0, det);
  end

  // Port trace of both blocks for comparing two builds, off unless
  // +PORT_TRACE=file
  initial begin
    string trace_path;
    int trace_file;
    if ($value$plusargs("PORT_TRACE=%s", trace_path)) begin
      trace_file = $fopen(trace_path, "w");
      forever begin
        $fdisplay(trace_file, "%0t %b %b %h %b %b %h %h %h %b %h %b | %b %b %b %h %h %h %b %b %h %b %b",
                  $realtime, fe.rst_n, fe.apb_pready, fe.apb_prdata, fe.apb_pslverr, fe.axis_tvalid,
                  fe.axis_tdata, fe.axis_tuser, fe.axis_tkeep, fe.axis_tlast, fe.axis_tdest, fe.irq,
                  det.rst_n, det.s_axis_tready, det.m_axis_tvalid, det.m_axis_tdata, det.m_axis_tuser,
                  det.m_axis_tkeep, det.m_axis_tlast, det.apb_pready, det.apb_prdata,
                  det.apb_pslverr, det.irq);
        @(fe.rst_n or fe.apb_pready or fe.apb_prdata or fe.apb_pslverr or fe.axis_tvalid or
          fe.axis_tdata or fe.axis_tuser or fe.axis_tkeep or fe.axis_tlast or fe.axis_tdest or
          fe.irq or det.rst_n or det.s_axis_tready or det.m_axis_tvalid or det.m_axis_tdata or
          det.m_axis_tuser or det.m_axis_tkeep or det.m_axis_tlast or det.apb_pready or
          det.apb_prdata or det.apb_pslverr or det.irq);
      end
    end
  end

  longint watchdog_cycles = 2000000;
  initial begin
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    ous_chain_env env;
    ous_chain_tests tests;
    bit known;
    int errors;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    env = new(sys, det_sys, adc, gate, apb, det_apb, axis, det_in, det_out, probe, longint'(seed));
    tests = new(env);
    env.start();
    env.reset();
    tests.run_chain(test_name, known);
    if (!known) ous_report::error("tb", {"unknown test ", test_name});
    env.drain();
    env.fe.finish_checks(1'b1);
    env.det_sb.final_check();
    env.det_sb.print_cover(test_name);
    if (tests.checks == 0) ous_report::error("tb", "the test made no check of its own");
    expect_windows("the front end's outputs", fe.u_port_hold_chk.fall_windows,
                   fe.u_port_hold_chk.rise_windows, env.resets);
    expect_windows("the front end's outputs on the detector's reset", u_fe_hold.fall_windows,
                   u_fe_hold.rise_windows, env.resets + env.det_resets);
    expect_windows("the detector's outputs", det.u_port_hold_chk.fall_windows,
                   det.u_port_hold_chk.rise_windows, env.resets + env.det_resets);
    $display("STATS %s: port outputs of both blocks held from a fall or rise of rst_n to the next edge in %0d of %0d windows",
             test_name,
             hold_windows() - fe.u_port_hold_chk.failures - u_fe_hold.failures - det.u_port_hold_chk.failures,
             hold_windows());
    if (env.det_sb.sectors_out == 0) ous_report::error("tb", "no sector came out of the detector");
    $display("STATS %s: %0d cycles, %0d front end sectors, %0d detector sectors, %0d bad",
             test_name, env.fe.sb.cycle, env.fe.sb.tlast_seen, env.det_sb.sectors_out,
             env.det_sb.bad_sectors);
    $display("STATS %s: %0d front end APB transfers, %0d detector APB transfers, %0d test checks",
             test_name, env.fe.sb.ctl.apb_transfers, env.det_sb.apb_transfers, tests.checks);
    errors = ous_report::errors + ous_det_report::errors;
    if (errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors, first: %s", test_name, seed, errors,
               ous_report::errors > 0 ? ous_report::first_error : ous_det_report::first_error);
      $fatal(1, "test failed");
    end
  end
endmodule
