// Unit testbench of the packer
`timescale 1ns / 1ps

module tb_ous_pck;

  `include "pck_model.svh"

  localparam int Lanes = 8;

  logic        clk;
  logic        rst_n;
  logic [ 2:0] sm_slot_cnt;
  logic [55:0] sm_slot_sample;
  logic [ 6:0] sm_slot_bit;
  logic [ 7:0] sm_sf;
  logic        sm_sync_found;
  logic        sm_sync_miss;
  logic        sec_acq_fail;
  logic        axis_tvalid;
  logic        axis_tready;
  logic [63:0] axis_tdata;
  logic [ 8:0] axis_tuser;
  logic [ 7:0] axis_tkeep;
  logic        axis_tlast;
  logic [ 3:0] axis_tdest;
  logic        pck_tlast_written;
  logic        pck_overflow;
  logic        pck_close_lost;
  logic        pck_close_valid;
  logic [21:0] pck_close_info;

  ous_pck dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sm_slot_cnt      (sm_slot_cnt),
      .sm_slot_sample   (sm_slot_sample),
      .sm_slot_bit      (sm_slot_bit),
      .sm_sf            (sm_sf),
      .sm_sync_found    (sm_sync_found),
      .sm_sync_miss     (sm_sync_miss),
      .sec_acq_fail     (sec_acq_fail),
      .axis_tvalid      (axis_tvalid),
      .axis_tready      (axis_tready),
      .axis_tdata       (axis_tdata),
      .axis_tuser       (axis_tuser),
      .axis_tkeep       (axis_tkeep),
      .axis_tlast       (axis_tlast),
      .axis_tdest       (axis_tdest),
      .pck_tlast_written(pck_tlast_written),
      .pck_overflow     (pck_overflow),
      .pck_close_lost   (pck_close_lost),
      .pck_close_valid  (pck_close_valid),
      .pck_close_info   (pck_close_info)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  pck_model model;
  string test_name;
  int errors;
  int beats_out;
  int tlast_out;
  int cycle_count;
  int resets_done;
  int resets_loaded;
  int resets_pending;
  int seven_then_none;
  int last_cnt;

  // Stimulus knobs
  int len_min;
  int len_max;
  int gap_min;
  int gap_max;
  int zerr_pct;
  int slot_mode;
  int ready_pct;
  int stall_pct;
  int stall_min;
  int stall_max;
  int stall_at;
  int stall_len;
  int reset_pct;
  int long_from;
  int long_len;

  // Stimulus state
  bit in_sector;
  bit [3:0] sector_zone;
  bit closing;
  int beats_left;
  int gap_left;
  int stall_left;
  int beat_index;
  bit start_now;

  // Mismatch report
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic int pick_count();
    int cnt;
    case (slot_mode)
      1: cnt = $urandom_range(7, 5);
      default: begin
        if ($urandom_range(99) < 10) cnt = (beat_index % 2 == 0) ? 7 : 0;
        else cnt = $urandom_range(7, 0);
      end
    endcase
    return cnt;
  endfunction

  // Sector flags as the sync-mark unit delivers them: a start beat that is
  // also active, further active beats, then an end beat without samples, or
  // a lone zone-error beat
  function automatic pck_in_t next_input(bit allow_new);
    pck_in_t in;
    in = '{default: 0};
    // Slots past the count carry junk, as they may on the real bus
    for (int j = 0; j < 7; j++) begin
      in.sample[j] = 8'($urandom);
      in.tbit[j]   = 1'($urandom);
    end
    in.cnt = 0;
    if (in_sector) begin
      if (beats_left == 0 || closing) begin
        in.finish = 1;
        in.sync_found = ($urandom_range(99) < 30);
        in.sync_miss = !in.sync_found && ($urandom_range(99) < 10);
        in.acq_fail = ($urandom_range(99) < 5);
        in_sector = 0;
        gap_left = $urandom_range(gap_max, gap_min);
      end else begin
        in.active = 1;
        in.cnt = pick_count();
        beats_left--;
      end
    end else if (allow_new && (start_now || gap_left == 0)) begin
      start_now   = 0;
      sector_zone = 4'($urandom);
      if ($urandom_range(99) < zerr_pct) begin
        in.start = 1;
        in.finish = 1;
        in.zone_err = 1;
        gap_left = $urandom_range(gap_max, gap_min);
      end else begin
        in.start = 1;
        in.active = 1;
        in.cnt = pick_count();
        in_sector = 1;
        beats_left = $urandom_range(len_max, len_min) - 1;
        if (long_from >= 0 && cycle_count >= long_from) beats_left = long_len - 1;
      end
    end else if (gap_left > 0) begin
      gap_left--;
    end
    if (in.start || in.active || in.finish) in.zone = sector_zone;
    beat_index++;
    return in;
  endfunction

  function automatic bit next_ready();
    if (stall_at >= 0 && cycle_count >= stall_at && cycle_count < stall_at + stall_len) return 0;
    if (stall_left > 0) begin
      stall_left--;
      return 0;
    end
    if (stall_pct > 0 && $urandom_range(9999) < stall_pct) begin
      stall_left = $urandom_range(stall_max, stall_min);
      return 0;
    end
    return ($urandom_range(99) < ready_pct);
  endfunction

  // Outputs of the current cycle against the model
  function automatic void check_outputs();
    pck_beat_t exp;
    if ($isunknown(axis_tvalid)) fail("TVALID unknown");
    if (axis_tvalid !== model.out_valid()) begin
      fail($sformatf("TVALID %b, model %b", axis_tvalid, model.out_valid()));
    end else if (model.out_valid()) begin
      exp = model.out_beat();
      if (axis_tdata !== exp.data || axis_tuser !== exp.user || axis_tkeep !== exp.keep ||
          axis_tlast !== exp.last || axis_tdest !== exp.dest) begin
        fail($sformatf(
             "beat %0d: data %h user %h keep %h last %b dest %h, model %h %h %h %b %h",
             beats_out,
             axis_tdata,
             axis_tuser,
             axis_tkeep,
             axis_tlast,
             axis_tdest,
             exp.data,
             exp.user,
             exp.keep,
             exp.last,
             exp.dest
             ));
      end
    end
    if (pck_tlast_written !== model.exp_tlast_written) fail("pck_tlast_written");
    if (pck_overflow !== model.exp_overflow) fail("pck_overflow");
    if (pck_close_lost !== model.exp_close_lost) fail("pck_close_lost");
    if (pck_close_valid !== model.exp_close_valid) begin
      fail("pck_close_valid");
    end else if (model.exp_close_valid && pck_close_info !== model.exp_close_info) begin
      fail($sformatf("close info %h, model %h", pck_close_info, model.exp_close_info));
    end
  endfunction

  task automatic drive(pck_in_t in, bit ready);
    sm_slot_cnt = 3'(in.cnt);
    for (int j = 0; j < 7; j++) begin
      sm_slot_sample[8*j+:8] = in.sample[j];
      sm_slot_bit[j] = in.tbit[j];
    end
    sm_sf = {in.zone, in.zone_err, in.active, in.finish, in.start};
    sm_sync_found = in.sync_found;
    sm_sync_miss = in.sync_miss;
    sec_acq_fail = in.acq_fail;
    axis_tready = ready;
  endtask

  // One cycle: check, then drive the inputs of this cycle at the falling
  // edge and step the model with them
  task automatic run_cycle(bit allow_new, bit force_ready);
    pck_in_t in;
    bit ready;
    bit entering_reset;
    @(negedge clk);
    check_outputs();
    entering_reset = 1'b0;
    if (rst_n && reset_pct > 0 && $urandom_range(9999) < reset_pct) begin
      rst_n = 1'b0;
      entering_reset = 1'b1;
      resets_done++;
      if (model.fifo.size() > 0 || model.pend > 0) resets_loaded++;
      if (model.pend > 0) resets_pending++;
    end
    // A released reset is followed by a sector start in the same cycle
    if (!rst_n) begin
      model.reset();
      in_sector = 0;
      gap_left  = 0;
      if (!entering_reset && $urandom_range(3) == 0) begin
        rst_n = 1'b1;
        start_now = 1;
      end else begin
        in = '{default: 0};
        drive(in, 1'($urandom));
        cycle_count++;
        return;
      end
    end
    in = next_input(allow_new);
    if (in.active && in.cnt == 0 && last_cnt == 7) seven_then_none++;
    last_cnt = in.active ? in.cnt : -1;
    ready = force_ready ? 1'b1 : next_ready();
    drive(in, ready);
    if (model.out_valid() && ready) begin
      beats_out++;
      if (model.out_beat().last) tlast_out++;
    end
    model.step(in, ready);
    cycle_count++;
  endtask

  task automatic configure(string name);
    len_min   = 1;
    len_max   = 40;
    gap_min   = 0;
    gap_max   = 6;
    zerr_pct  = 5;
    slot_mode = 0;
    ready_pct = 70;
    stall_pct = 20;
    stall_min = 20;
    stall_max = 120;
    stall_at  = -1;
    stall_len = 0;
    reset_pct = 0;
    long_from = -1;
    long_len  = 0;
    case (name)
      "random": ;
      "backpressure": begin
        len_min   = 20;
        len_max   = 200;
        gap_max   = 3;
        zerr_pct  = 2;
        slot_mode = 1;
        ready_pct = 90;
        stall_pct = 50;
        stall_min = 100;
        stall_max = 400;
      end
      "overflow": begin
        len_min   = 1500;
        len_max   = 1500;
        zerr_pct  = 0;
        slot_mode = 1;
        ready_pct = 100;
        stall_pct = 0;
        stall_at  = 200;
        stall_len = 150;
      end
      "pending": begin
        len_min   = 3;
        len_max   = 12;
        gap_max   = 2;
        zerr_pct  = 5;
        slot_mode = 1;
        ready_pct = 95;
        stall_pct = 0;
        stall_at  = 300;
        stall_len = 250;
      end
      // One-cycle sectors pile up closes behind a stall; the sector that
      // starts near its end outlives the pending closes
      "hole": begin
        len_min   = 1;
        len_max   = 1;
        gap_min   = 0;
        gap_max   = 0;
        zerr_pct  = 0;
        slot_mode = 1;
        ready_pct = 100;
        stall_pct = 0;
        stall_at  = 100;
        stall_len = 300;
        long_from = 380;
        long_len  = 300;
      end
      "dr6": begin
        len_min   = 1;
        len_max   = 1;
        gap_min   = 0;
        gap_max   = 0;
        zerr_pct  = 0;
        slot_mode = 1;
        ready_pct = 100;
        stall_pct = 0;
        stall_at  = 100;
        stall_len = 300;
      end
      "zone": begin
        len_min   = 1;
        len_max   = 20;
        gap_max   = 4;
        zerr_pct  = 40;
        ready_pct = 60;
      end
      "reset": begin
        len_max   = 30;
        gap_max   = 2;
        slot_mode = 1;
        ready_pct = 60;
        stall_pct = 40;
        stall_min = 100;
        stall_max = 300;
        reset_pct = 15;
      end
      "saturate": begin
        len_min   = 1;
        len_max   = 1;
        gap_min   = 0;
        gap_max   = 0;
        zerr_pct  = 10;
        slot_mode = 1;
        ready_pct = 40;
        stall_pct = 0;
        stall_at  = 100;
        stall_len = 900;
      end
      default:  $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // What each test must have reached to count
  function automatic void check_scenario(string name);
    case (name)
      "random": begin
        if (model.n_closes < 300) fail("too few sectors");
        if (seven_then_none < 100) fail("too few runs of 7 slots then none");
      end
      "backpressure": if (model.n_overflow == 0 || model.n_pend_written == 0) fail("no overflow");
      "overflow": begin
        if (model.n_overflow == 0) fail("no overflow");
        if (model.n_drop_dropping == 0) fail("sector never dropping");
        if (model.n_pend_written == 0) fail("close of the dropped sector not deferred");
      end
      "pending": begin
        if (model.pend_peak < 3) fail("fewer than 3 closes pending");
        if (model.n_drop_pending == 0) fail("no beat dropped behind a pending close");
      end
      // One-cycle sectors pile up closes behind a stall; the sector that
      // starts near its end outlives the pending closes
      "hole": begin
        len_min   = 1;
        len_max   = 1;
        gap_min   = 0;
        gap_max   = 0;
        zerr_pct  = 0;
        slot_mode = 1;
        ready_pct = 100;
        stall_pct = 0;
        stall_at  = 100;
        stall_len = 300;
        long_from = 380;
        long_len  = 300;
      end
      "hole": begin
        if (model.pend_peak < 20) fail("fewer than 20 closes pending");
        if (model.n_drop_after_pending == 0)
          fail("no beat due after the pending closes of a sector that dropped behind them");
      end
      "dr6": begin
        if (model.pend_peak < 50) fail("fewer than 50 closes pending");
        if (model.n_lost != 0) fail("close lost below saturation");
      end
      "zone": if (model.n_zone_err < 100) fail("too few zone-error sectors");
      "reset": begin
        if (resets_loaded < 3) fail("fewer than 3 resets under traffic");
        if (resets_pending == 0) fail("no reset with a close pending");
      end
      "saturate": begin
        if (model.pend_peak != 255) fail("pending counter never at 255");
        if (model.n_lost == 0) fail("no close lost");
        if (model.n_pend_swap == 0) fail("no close added at 255 while one was written");
      end
      default: ;
    endcase
    if (beats_out == 0) fail("no beat delivered");
  endfunction

  initial begin
    int cycles;
    model = new();
    errors = 0;
    beats_out = 0;
    tlast_out = 0;
    cycle_count = 0;
    resets_done = 0;
    resets_loaded = 0;
    resets_pending = 0;
    seven_then_none = 0;
    last_cnt = -1;
    in_sector = 0;
    closing = 0;
    gap_left = 0;
    stall_left = 0;
    beat_index = 0;
    start_now = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    configure(test_name);

    rst_n = 1'b0;
    drive('{default: 0}, 1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_now = 1;

    // Traffic
    repeat (cycles) run_cycle(1'b1, 1'b0);

    // Close the open sector and drain with TREADY high
    reset_pct = 0;
    closing = 1;
    stall_at = -1;
    stall_left = 0;
    repeat (2) run_cycle(1'b0, 1'b1);
    repeat (Lanes + 4 * model.FifoDepth + model.PendMax) run_cycle(1'b0, 1'b1);
    @(negedge clk);
    check_outputs();
    if (model.fifo.size() != 0 || model.pend != 0) fail("model not drained");
    if (axis_tvalid !== 1'b0) fail("TVALID still high after the drain");

    check_scenario(test_name);
    $display("%s: %0d cycles, %0d beats and %0d TLAST out, %0d closes, %0d bad, %0d overflow,",
             test_name, cycle_count, beats_out, tlast_out, model.n_closes, model.n_bad,
             model.n_overflow);
    $display(
        "%s: pending peak %0d, %0d lost, %0d zone errors, %0d resets (%0d loaded, %0d pending)",
        test_name, model.pend_peak, model.n_lost, model.n_zone_err, resets_done, resets_loaded,
        resets_pending);
    $display("%s: %0d runs of 7 slots then none, %0d beats due after the pending closes cleared",
             test_name, seven_then_none, model.n_drop_after_pending);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
