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

  // Port outputs hold from a fall of rst_n between edges to the next rising edge
  localparam realtime HOLD_MARGIN = 0.05;

  typedef struct packed {
    logic        s_axis_tready;
    logic        m_axis_tvalid;
    logic [63:0] m_axis_tdata;
    logic [8:0]  m_axis_tuser;
    logic [7:0]  m_axis_tkeep;
    logic        m_axis_tlast;
    logic        apb_pready;
    logic [31:0] apb_prdata;
    logic        apb_pslverr;
    logic        irq;
  } port_outputs_t;

  port_outputs_t outputs_now;
  port_outputs_t outputs_at_fall;
  assign outputs_now = '{
          s_axis_tready: in_axis.tready,
          m_axis_tvalid: out_axis.tvalid,
          m_axis_tdata: out_axis.tdata,
          m_axis_tuser: out_axis.tuser,
          m_axis_tkeep: out_axis.tkeep,
          m_axis_tlast: out_axis.tlast,
          apb_pready: apb.pready,
          apb_prdata: apb.prdata,
          apb_pslverr: apb.pslverr,
          irq: sys.irq
      };

  realtime last_rise = 0.0;
  realtime hold_end = 0.0;
  int hold_windows = 0;
  int hold_failures = 0;
  bit hold_failed;

  always @(posedge clk) last_rise = $realtime;

  function automatic string changed_outputs(port_outputs_t held, port_outputs_t now);
    string names;
    names = "";
    if (now.s_axis_tready !== held.s_axis_tready) names = {names, " s_axis_tready"};
    if (now.m_axis_tvalid !== held.m_axis_tvalid) names = {names, " m_axis_tvalid"};
    if (now.m_axis_tdata !== held.m_axis_tdata) names = {names, " m_axis_tdata"};
    if (now.m_axis_tuser !== held.m_axis_tuser) names = {names, " m_axis_tuser"};
    if (now.m_axis_tkeep !== held.m_axis_tkeep) names = {names, " m_axis_tkeep"};
    if (now.m_axis_tlast !== held.m_axis_tlast) names = {names, " m_axis_tlast"};
    if (now.apb_pready !== held.apb_pready) names = {names, " apb_pready"};
    if (now.apb_prdata !== held.apb_prdata) names = {names, " apb_prdata"};
    if (now.apb_pslverr !== held.apb_pslverr) names = {names, " apb_pslverr"};
    if (now.irq !== held.irq) names = {names, " irq"};
    return names;
  endfunction

  function automatic void check_hold();
    if (outputs_now === outputs_at_fall || hold_failed) return;
    hold_failed = 1'b1;
    hold_failures++;
    ous_det_report::error("reset", $sformatf(
                          "port outputs changed at %.1f ns, after rst_n fell and before the edge at %.1f ns:%s",
                          $realtime, hold_end, changed_outputs(outputs_at_fall, outputs_now)));
  endfunction

  // The window closes just before the edge, so a change made by the edge
  // itself never counts, whatever order the simulator runs the two in
  always @(negedge sys.rst_n) begin
    if ($realtime > last_rise && $realtime < last_rise + CLOCK_PERIOD - HOLD_MARGIN) begin
      outputs_at_fall = outputs_now;
      hold_end = last_rise + CLOCK_PERIOD;
      hold_failed = 1'b0;
      #(hold_end - HOLD_MARGIN - $realtime);
      check_hold();
      hold_windows++;
    end
  end

  always @(outputs_now) if ($realtime < hold_end - HOLD_MARGIN) check_hold();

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
             test_name, seed, hold_windows - hold_failures, hold_windows);
    if (hold_windows == 0)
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
