// Top-level testbench of ous_1r, or of ous_2r with OUS_TB_2R defined

module ous_tb_top;
  import ous_tb_pkg::*;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  ous_sys_if sys (.clk(clk));
  ous_adc_if adc (.clk(clk));
  ous_gate_if gate (.clk(clk));
  ous_apb_if apb (.clk(clk));
  ous_axis_if axis (.clk(clk));

`ifdef OUS_TB_2R
  ous_2r dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .adc0_data(adc.adc_data),
      .adc1_data(adc.adc1_data),
`else
  ous_1r dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .adc_data(adc.adc_data),
`endif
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

  string test_name = "regs";
  int unsigned seed = 1;

  // Reset starts released, and env.reset() makes its first fall after one
  // rising edge. That edge takes the synchronizer high from any random
  // state, so the logic enters reset at a fall of the synchronized reset,
  // two rising edges after the fall of rst_n. The bound checkers stay off
  // until then, as the state before the first reset is arbitrary.
  initial begin
    $assertoff(0, dut);
    sys.rst_n = 1'b1;
    @(negedge sys.rst_n);
    @(posedge clk);
    @(posedge clk);
    #0.1;
    $asserton(0, dut);
  end

  // Reset synchronizer as the specification gives it
  // Released at start, as rst_n is, so that a random start state of the
  // testbench under Verilator is not taken for a reset
  logic reset_first = 1'b1;
  logic reset_second = 1'b1;
  always @(posedge clk) begin
    reset_second <= reset_first;
    reset_first  <= sys.rst_n;
  end

  // Control outputs from just after every edge at which the logic enters
  // reset until the edge at which it leaves, every 0.1 ns, so that a flop
  // that waits for a later edge to reset is caught. PREADY is checked for
  // one cycle more, as it comes from a register.
  int reset_entries = 0;
  int reset_samples = 0;
  initial begin
    bit held;
    bit resetting;
    held = 1'b0;
    forever begin
      @(posedge clk);
      #0.1;
      resetting = (reset_second === 1'b0);
      if (resetting && !held) reset_entries++;
      if (resetting || held)
        for (int i = 0; i < 29; i++) begin
          check_reset_outputs(!resetting);
          if (i < 28) #0.1;
        end
      held = resetting;
    end
  end

  function automatic void check_reset_outputs(bit pready_only);
    string bad;
    bad = "";
    reset_samples++;
    if (apb.pready !== 1'b0) bad = {bad, $sformatf(" PREADY %b", apb.pready)};
    if (!pready_only) begin
      if (axis.tvalid !== 1'b0) bad = {bad, $sformatf(" TVALID %b", axis.tvalid)};
      if (axis.tlast !== 1'b0) bad = {bad, $sformatf(" TLAST %b", axis.tlast)};
      if (axis.tdest !== 4'h0) bad = {bad, $sformatf(" TDEST %h", axis.tdest)};
      if (apb.pslverr !== 1'b0) bad = {bad, $sformatf(" PSLVERR %b", apb.pslverr)};
      if (sys.irq !== 1'b0) bad = {bad, $sformatf(" irq %b", sys.irq)};
    end
    if (bad != "")
      ous_report::error("reset", $sformatf("at %0.1f ns %s:%s", $realtime,
                        pready_only ? "in the first cycle after reset" : "in reset", bad));
  endfunction

  // Port outputs hold from a fall or rise of rst_n between edges to the
  // next rising edge, in the bound ous_port_hold_chk
  always @(dut.u_port_hold_chk.failures)
    if (dut.u_port_hold_chk.failures > 0) ous_report::error("reset", dut.u_port_hold_chk.message);

  // Port trace for comparing two builds, off unless +PORT_TRACE=file. Each
  // change of an output or of rst_n is written with its time. Without the
  // plusarg the block ends at time 0, so it costs nothing.
  initial begin
    string trace_path;
    int trace_file;
    if ($value$plusargs("PORT_TRACE=%s", trace_path)) begin
      trace_file = $fopen(trace_path, "w");
      forever begin
        $fdisplay(trace_file, "%0t %b %b %h %b %b %h %h %h %b %h %b", $realtime, dut.rst_n,
                  dut.apb_pready, dut.apb_prdata, dut.apb_pslverr, dut.axis_tvalid, dut.axis_tdata,
                  dut.axis_tuser, dut.axis_tkeep, dut.axis_tlast, dut.axis_tdest, dut.irq);
        @(dut.rst_n or dut.apb_pready or dut.apb_prdata or dut.apb_pslverr or dut.axis_tvalid or
          dut.axis_tdata or dut.axis_tuser or dut.axis_tkeep or dut.axis_tlast or dut.axis_tdest or
          dut.irq);
      end
    end
  end

  // Cycle watchdog
  longint watchdog_cycles = 200000;
  initial begin
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    ous_env env;
    ous_tests tests;
    bit known;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PRINT_LIMIT=%d", ous_report::print_limit));
    env = new(sys, adc, gate, apb, axis, longint'(seed));
    tests = new(env);
    env.start();
    env.reset();
    tests.run(test_name, known);
    if (!known) ous_report::error("tb", {"unknown test ", test_name});
    env.drain();
    env.finish_checks(tests.count_check);
    if (tests.checks == 0) ous_report::error("tb", "the test made no check of its own");
    $display("STATS %s: %0d cycles, %0d transfers, %0d sectors, %0d APB transfers, %0d test checks",
             test_name, env.sb.cycle, env.sb.transfers, env.sb.tlast_seen,
             env.sb.ctl.apb_transfers, tests.checks);
    if (reset_entries == 0 || reset_samples == 0)
      ous_report::error("tb", "the logic never entered reset");
    if (dut.u_port_hold_chk.fall_windows == 0)
      ous_report::error("tb", "no fall of rst_n between clock edges was checked");
    $display("STATS %s: %0d entries into reset, outputs checked at %0d points in reset, %0d accesses under way in reset completed after %0d wait cycles in all",
             test_name, reset_entries, reset_samples, env.sb.ctl.apb_crossed, env.sb.ctl.apb_crossed_waits);
    $display("STATS %s: %0d falls of rst_n between edges, outputs held until the next edge in %0d; %0d rises, held in %0d",
             test_name, dut.u_port_hold_chk.fall_windows,
             dut.u_port_hold_chk.fall_windows - dut.u_port_hold_chk.fall_failures,
             dut.u_port_hold_chk.rise_windows,
             dut.u_port_hold_chk.rise_windows - dut.u_port_hold_chk.rise_failures);
    $display("STATS %s: %0d marks, %0d misses, %0d hold beats, %0d step clamps, %0d zone errors",
             test_name, env.sb.found_events, env.sb.miss_events, env.sb.hold_events,
             env.sb.sat_events, env.sb.ctl.zone_errors);
    if (env.readback_rises.size() > 0)
      $display("MEASURE sync %s seed %0d: %0d of %0d readback sectors found the mark, %0d placed on the NCO",
               test_name, seed, env.readback_found(), env.readback_rises.size(), env.placed_sectors);
    $display("STATS %s: %0d acquisitions decided, %0d failed", test_name, env.sb.acq_events,
             env.sb.acq_fail_events);
    if (ous_report::errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors, first: %s", test_name, seed, ous_report::errors,
               ous_report::first_error);
      $fatal(1, "test failed");
    end
  end
endmodule
