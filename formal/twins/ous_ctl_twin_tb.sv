// Random pins on ous_ctl under its bound zone-bank and staging checker

module ous_ctl_twin_tb;
  `include "ous_regs.vh"

  localparam int CYCLES = 40000;
  localparam int ZONES_USED = 2;
  localparam int ZONE_STRIDE = 4 * OUS_ZONE_WORDS;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         rd_gate = 1'b0;
  logic [  3:0] zone_sel = '0;
  logic         apb_psel = 1'b0;
  logic         apb_penable = 1'b0;
  logic         apb_pwrite = 1'b0;
  logic [ 11:0] apb_paddr = '0;
  logic [ 31:0] apb_pwdata = '0;
  logic [  3:0] apb_pstrb = '0;
  logic [  2:0] apb_pprot = '0;
  wire          apb_pready;
  wire  [ 31:0] apb_prdata;
  wire          apb_pslverr;
  wire          irq;
  logic [ 31:0] events = '0;
  logic [159:0] taps = '0;

  always #1.5 clk = ~clk;

  // Sector flags and staging are read by the bound checker inside
  ous_ctl dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_gate          (rd_gate),
      .zone_sel         (zone_sel),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .fe_hold_event    (events[0]),
      .itp_step         (events[23:0]),
      .itp_step_sat     (events[1]),
      .itp_freq_lim     (events[2]),
      .itp_wrap         (events[4:3]),
      .itp_wrap_valid   (events[5]),
      .sm_found         (events[6]),
      .sm_stamp_bidx    (events[31:16]),
      .sm_stamp_time    (events[21:0]),
      .sm_miss          (events[7]),
      .acq_fail         (events[8]),
      .acq_rb_valid     (events[9]),
      .acq_rb_step      (events),
      .acq_rb_phase     (~events),
      .acq_rb_mag       (events),
      .pck_close_valid  (events[10]),
      .pck_close_info   (events[31:10]),
      .pck_tlast_written(events[11]),
      .pck_overflow     (events[12]),
      .pck_close_lost   (events[13]),
      .fse_taps         (taps),
      .fse_end          (events[14])
  );

  // Cases that the faults of the proofs need, counted from the checker's
  // own trackers
  int   starts = 0;
  int   copies = 0;
  int   sector_writes = 0;
  int   copy_accesses = 0;
  int   lock_after_end = 0;
  logic copy_run_q = 1'b0;

  always @(posedge clk) begin
    copy_run_q <= dut.ctl_copy_run;
    if (rst_n) begin
      if (dut.u_stage_chk.good_start) starts++;
      if (dut.ctl_copy_run && !copy_run_q) copies++;
      if (dut.u_stage_chk.in_sector && dut.u_stage_chk.ram_write &&
          dut.u_stage_chk.address_zone == dut.u_stage_chk.sector_zone)
        sector_writes++;
      if (dut.ctl_copy_run && apb_psel && apb_penable) copy_accesses++;
      if (dut.u_stage_chk.window && !dut.u_stage_chk.in_sector) lock_after_end++;
    end
  end

  // A zone-table address of the zones in use, a commit, an invalidation or
  // any register
  function automatic logic [11:0] pick_address();
    int unsigned choice = $urandom_range(99);
    if (choice < 60)
      return OUS_ZONE_BASE + 12'($urandom_range(
          ZONES_USED - 1
      ) * ZONE_STRIDE) + 12'(4 * $urandom_range(
          OUS_ZONE_WORDS - 1
      ));
    if (choice < 80) return OUS_REG_ZONE_COMMIT;
    if (choice < 85) return OUS_REG_ZONE_INVAL;
    return 12'(4 * $urandom_range(63));
  endfunction

  // One APB transfer by the protocol
  task automatic apb_write(logic [11:0] address, logic [31:0] data);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = address;
    apb_pwdata = data;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!apb_pready) @(negedge clk);
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  int unsigned seed = 1;
  int gate_left = 0;

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Both banks of the zones in use written, so the staging holds no
    // unknown word
    for (int bank = 0; bank < 2; bank++) begin
      for (int zone = 0; zone < ZONES_USED; zone++) begin
        for (int word = 0; word < OUS_ZONE_WORDS; word++)
        apb_write(OUS_ZONE_BASE + 12'(zone * ZONE_STRIDE + 4 * word), $urandom);
        apb_write(OUS_REG_ZONE_COMMIT, 32'(zone));
      end
    end

    // Every pin is free, as in the proof, with the read gate in runs
    repeat (CYCLES) begin
      @(negedge clk);
      if (gate_left == 0) begin
        rd_gate   = !rd_gate;
        gate_left = rd_gate ? $urandom_range(1, 90) : $urandom_range(0, 60);
      end else begin
        gate_left--;
      end
      if ($urandom_range(49) == 0) zone_sel = 4'($urandom_range(ZONES_USED - 1));
      apb_psel = $urandom_range(9) < 7;
      apb_penable = $urandom_range(1);
      apb_pwrite = $urandom_range(9) < 6;
      apb_paddr = pick_address();
      apb_pwdata = apb_paddr == OUS_REG_ZONE_COMMIT ? 32'($urandom_range(ZONES_USED - 1)) :
          $urandom;
      apb_pstrb = $urandom_range(9) == 0 ? 4'($urandom) : 4'hF;
      apb_pprot = 3'($urandom);
      events = $urandom;
      taps = {5{$urandom}};
    end

    $display("STATS ctl_twin: %0d starts, %0d copies, %0d writes to a running sector's zone",
             starts, copies, sector_writes);
    $display("STATS ctl_twin: %0d accesses under a copy, %0d locked cycles after an end",
             copy_accesses, lock_after_end);
    if (starts > 10 && copies > 10 && sector_writes > 0 && copy_accesses > 0 && lock_after_end > 0)
    begin
      $display("PASS ctl_twin seed %0d", seed);
      $finish;
    end else begin
      $display("FAIL ctl_twin seed %0d: a case of the proof was never reached", seed);
      $fatal(1, "ctl_twin failed");
    end
  end
endmodule
