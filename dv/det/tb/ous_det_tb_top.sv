// Top-level testbench of ous_det

module ous_det_tb_top;
  import ous_det_tb_pkg::*;

  localparam realtime CLOCK_PERIOD = 3.0;

  logic clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  ous_sys_if sys (.clk(clk));
  ous_det_in_if in_axis (.clk(clk));
  ous_axis_if out_axis (.clk(clk));
  ous_apb_if apb (.clk(clk));
  ous_det_probe_if probe (.clk(clk));

  ous_det dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .s_axis_tvalid(in_axis.tvalid),
      .s_axis_tready(in_axis.tready),
      .s_axis_tdata(in_axis.tdata),
      .s_axis_tuser(in_axis.tuser),
      .s_axis_tkeep(in_axis.tkeep),
      .s_axis_tlast(in_axis.tlast),
      .s_axis_tdest(in_axis.tdest),
      .m_axis_tvalid(out_axis.tvalid),
      .m_axis_tready(out_axis.tready),
      .m_axis_tdata(out_axis.tdata),
      .m_axis_tuser(out_axis.tuser),
      .m_axis_tkeep(out_axis.tkeep),
      .m_axis_tlast(out_axis.tlast),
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
      .irq(sys.irq)
  );

  // Register events come from the unit-contract nets between the units
  assign probe.sec_take  = dut.in_sec_take;
  assign probe.sec_prof  = dut.in_sec_prof;
  assign probe.frame_err = dut.in_frame_err;
  assign probe.sec_done  = dut.out_sec_done;
  assign probe.sec_info  = dut.out_sec_info;
  assign probe.sec_sat   = dut.out_sec_sat;

  string test_name = "smoke";
  int unsigned seed = 1;

  // The state before the first reset is arbitrary, so the checkers stay off
  // until the logic is in reset, from the second rising edge after the fall.
  // The fall lands between edges, so the first reset is checked as any other.
  localparam realtime RESET_FALL = 4.7;
  initial begin
    $assertoff(0, dut);
    sys.rst_n = 1'b1;
    #(RESET_FALL);
    sys.rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    $asserton(0, dut);
  end

  // Port outputs hold from a fall or rise of rst_n between edges to the
  // next rising edge, in the bound ous_port_hold_chk
  always @(dut.u_port_hold_chk.failures)
    if (dut.u_port_hold_chk.failures > 0) ous_det_report::error("reset", dut.u_port_hold_chk.message);

  // Port trace for comparing two builds, off unless +PORT_TRACE=file
  initial begin
    string trace_path;
    int trace_file;
    if ($value$plusargs("PORT_TRACE=%s", trace_path)) begin
      trace_file = $fopen(trace_path, "w");
      forever begin
        $fdisplay(trace_file, "%0t %b %b %b %h %h %h %b %b %h %b %b", $realtime, dut.rst_n,
                  dut.s_axis_tready, dut.m_axis_tvalid, dut.m_axis_tdata, dut.m_axis_tuser,
                  dut.m_axis_tkeep, dut.m_axis_tlast, dut.apb_pready, dut.apb_prdata,
                  dut.apb_pslverr, dut.irq);
        @(dut.rst_n or dut.s_axis_tready or dut.m_axis_tvalid or dut.m_axis_tdata or
          dut.m_axis_tuser or dut.m_axis_tkeep or dut.m_axis_tlast or dut.apb_pready or
          dut.apb_prdata or dut.apb_pslverr or dut.irq);
      end
    end
  end

  longint watchdog_cycles = 400000;
  initial begin
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    ous_det_env env;
    ous_det_tests tests;
    bit known;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    env   = new(sys, in_axis, out_axis, apb, probe);
    tests = new(env);
    env.start();
    @(negedge sys.rst_n);
    env.reset();
    tests.run(test_name, known);
    if (!known) ous_det_report::error("tb", {"unknown test ", test_name});
    env.drain();
    env.sb.final_check();
    env.sb.print_cover(test_name);
    $display("MEASURE %s seed %0d: port outputs held from the fall of rst_n to the next edge in %0d of %0d windows",
             test_name, seed, dut.u_port_hold_chk.fall_windows - dut.u_port_hold_chk.fall_failures,
             dut.u_port_hold_chk.fall_windows);
    if (dut.u_port_hold_chk.fall_windows == 0)
      ous_det_report::error("reset", "no fall of rst_n between edges was checked");
    if (tests.checks == 0) ous_det_report::error("tb", "the test made no check of its own");
    if (env.sb.sectors_out == 0 && test_name != "regs")
      ous_det_report::error("tb", "no sector came out");
    $display("STATS %s: %0d cycles, %0d beats in, %0d beats out, %0d sectors out, %0d bad",
             test_name, env.sb.cycle, env.sb.beats_in, env.sb.beats_out, env.sb.sectors_out,
             env.sb.bad_sectors);
    $display("STATS %s: %0d APB transfers, %0d reads checked, %0d copies, %0d shares, %0d invalid",
             test_name, env.sb.apb_transfers, env.sb.apb_reads_checked, env.sb.ctl.copies,
             env.sb.ctl.shares, env.sb.ctl.zero_sectors);
    $display("STATS %s: %0d test checks, %0d resets, %0d saturated sectors", test_name,
             tests.checks, env.sb.resets, env.sb.saturated_sectors);
    if (ous_det_report::errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors, first: %s", test_name, seed, ous_det_report::errors,
               ous_det_report::first_error);
      $fatal(1, "test failed");
    end
  end
endmodule
