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
      .irq(sys.irq)
  );

  string test_name = "regs";
  int unsigned seed = 1;

  // Reset asserted by an edge just after time 0, so asynchronous resets act
  // before the first clock edge whatever the initial state
  initial begin
    sys.rst_n = 1'b1;
    #0.2;
    sys.rst_n = 1'b0;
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
    env = new(sys, adc, gate, apb, axis, longint'(seed));
    tests = new(env);
    env.sb.strict_reset = (test_name == "reset_mid" || test_name == "random_init");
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
    $display("STATS %s: %0d marks, %0d misses, %0d hold beats, %0d step clamps, %0d zone errors",
             test_name, env.sb.found_events, env.sb.miss_events, env.sb.hold_events,
             env.sb.sat_events, env.sb.ctl.zone_errors);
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
