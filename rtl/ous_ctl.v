// Control unit: register file, two-bank zone table, staging and read-gate sequencer.
// The zone table RAM has two users that never meet in one cycle. The APB side
// reaches the shadow banks, and the sequencer copies a live bank into the
// staging registers while APB waits.
module ous_ctl #(
    parameter integer READERS = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   rd_gate,
    input  wire [            3:0] zone_sel,
    input  wire                   apb_psel,
    input  wire                   apb_penable,
    input  wire                   apb_pwrite,
    input  wire [           11:0] apb_paddr,
    input  wire [           31:0] apb_pwdata,
    input  wire [            3:0] apb_pstrb,
    input  wire [            2:0] apb_pprot,
    output wire                   apb_pready,
    output wire [           31:0] apb_prdata,
    output wire                   apb_pslverr,
    output wire [            7:0] ctl_sf,
    output wire [         1023:0] ctl_zone_stage,
    output wire [           31:0] ctl_sync_pattern,
    output wire [           31:0] ctl_sync_ctrl,
    output wire [           31:0] ctl_sync_window,
    output wire [           31:0] ctl_ta_ctrl,
    output wire [           31:0] ctl_dropout_ctrl,
    output wire                   irq,
    input  wire                   fe_hold_event,
    input  wire [           23:0] itp_step,
    input  wire                   itp_step_sat,
    input  wire                   itp_freq_lim,
    input  wire [            1:0] itp_wrap,
    input  wire                   itp_wrap_valid,
    input  wire                   sm_found,
    input  wire [           15:0] sm_stamp_bidx,
    input  wire [           21:0] sm_stamp_time,
    input  wire                   sm_miss,
    input  wire                   acq_fail,
    input  wire                   acq_rb_valid,
    input  wire [           31:0] acq_rb_step,
    input  wire [           31:0] acq_rb_phase,
    input  wire [           31:0] acq_rb_mag,
    input  wire                   pck_close_valid,
    input  wire [           21:0] pck_close_info,
    input  wire                   pck_tlast_written,
    input  wire                   pck_overflow,
    input  wire                   pck_close_lost,
    input  wire [READERS*160-1:0] fse_taps,
    input  wire                   fse_end
);

  // The shared includes hold every width of the block, and one integer is
  // written as a sized literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ZRAM_DEPTH = 2 * OUS_ZONES * OUS_ZONE_WORDS;

  wire                   ctl_apb_access;
  wire [           15:0] ctl_zone_active;
  wire [           15:0] ctl_zone_valid;
  wire                   ctl_commit_valid;
  wire [            3:0] ctl_commit_zone;
  wire [           15:0] ctl_inval_mask;
  wire                   ctl_apb_ram_en;
  wire                   ctl_apb_ram_we;
  wire [OUS_ZRAM_AW-1:0] ctl_apb_ram_addr;
  wire                   ctl_copy_run;
  wire                   ctl_copy_run_next;
  wire                   ctl_copy_done;
  wire                   ctl_copy_ram_en;
  wire [OUS_ZRAM_AW-1:0] ctl_copy_ram_addr;
  wire                   ctl_zerr_rise;
  wire [            8:0] ctl_seq_status_next;
  wire [           31:0] ctl_ram_rdata;
  wire                   ctl_snap_hit;
  wire                   ctl_snap_ro;
  wire [           31:0] ctl_snap_rdata;

  // Protection attributes carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   ctl_pprot_unused = |apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register file
  ous_ctl_regs #(
      .READERS(READERS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .ctl_copy_run       (ctl_copy_run),
      .ctl_copy_run_next  (ctl_copy_run_next),
      .ctl_copy_done      (ctl_copy_done),
      .ctl_zerr_rise      (ctl_zerr_rise),
      .ctl_seq_status_next(ctl_seq_status_next),
      .ctl_apb_access     (ctl_apb_access),
      .ctl_zone_active    (ctl_zone_active),
      .ctl_zone_valid     (ctl_zone_valid),
      .ctl_commit_valid   (ctl_commit_valid),
      .ctl_commit_zone    (ctl_commit_zone),
      .ctl_inval_mask     (ctl_inval_mask),
      .ctl_apb_ram_en     (ctl_apb_ram_en),
      .ctl_apb_ram_we     (ctl_apb_ram_we),
      .ctl_apb_ram_addr   (ctl_apb_ram_addr),
      .ctl_ram_rdata      (ctl_ram_rdata),
      .ctl_sync_pattern   (ctl_sync_pattern),
      .ctl_sync_ctrl      (ctl_sync_ctrl),
      .ctl_sync_window    (ctl_sync_window),
      .ctl_ta_ctrl        (ctl_ta_ctrl),
      .ctl_dropout_ctrl   (ctl_dropout_ctrl),
      .irq                (irq),
      .fe_hold_event      (fe_hold_event),
      .itp_step           (itp_step),
      .itp_step_sat       (itp_step_sat),
      .itp_freq_lim       (itp_freq_lim),
      .itp_wrap           (itp_wrap),
      .itp_wrap_valid     (itp_wrap_valid),
      .sm_found           (sm_found),
      .sm_stamp_bidx      (sm_stamp_bidx),
      .sm_stamp_time      (sm_stamp_time),
      .sm_miss            (sm_miss),
      .acq_fail           (acq_fail),
      .acq_rb_valid       (acq_rb_valid),
      .acq_rb_step        (acq_rb_step),
      .acq_rb_phase       (acq_rb_phase),
      .acq_rb_mag         (acq_rb_mag),
      .pck_close_valid    (pck_close_valid),
      .pck_close_info     (pck_close_info),
      .pck_tlast_written  (pck_tlast_written),
      .pck_overflow       (pck_overflow),
      .pck_close_lost     (pck_close_lost),
      .ctl_snap_hit       (ctl_snap_hit),
      .ctl_snap_ro        (ctl_snap_ro),
      .ctl_snap_rdata     (ctl_snap_rdata)
  );

  // Equalizer tap snapshot
  ous_ctl_snap #(
      .READERS(READERS)
  ) u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .fse_taps      (fse_taps),
      .fse_end       (fse_end),
      .ctl_snap_hit  (ctl_snap_hit),
      .ctl_snap_ro   (ctl_snap_ro),
      .ctl_snap_rdata(ctl_snap_rdata)
  );

  // Sequencer and staging
  ous_ctl_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .rd_gate            (rd_gate),
      .zone_sel           (zone_sel),
      .ctl_apb_access     (ctl_apb_access),
      .ctl_zone_active    (ctl_zone_active),
      .ctl_zone_valid     (ctl_zone_valid),
      .ctl_commit_valid   (ctl_commit_valid),
      .ctl_commit_zone    (ctl_commit_zone),
      .ctl_inval_mask     (ctl_inval_mask),
      .ctl_ram_rdata      (ctl_ram_rdata),
      .ctl_sf             (ctl_sf),
      .ctl_zone_stage     (ctl_zone_stage),
      .ctl_copy_run       (ctl_copy_run),
      .ctl_copy_run_next  (ctl_copy_run_next),
      .ctl_copy_done      (ctl_copy_done),
      .ctl_copy_ram_en    (ctl_copy_ram_en),
      .ctl_copy_ram_addr  (ctl_copy_ram_addr),
      .ctl_zerr_rise      (ctl_zerr_rise),
      .ctl_seq_status_next(ctl_seq_status_next)
  );

  // Zone table, APB and copy never in one cycle
  wire                   ctl_ram_en = ctl_apb_ram_en || ctl_copy_ram_en;
  wire [OUS_ZRAM_AW-1:0] ctl_ram_addr = ctl_copy_ram_en ? ctl_copy_ram_addr : ctl_apb_ram_addr;

  ous_ram_1p #(
      .WIDTH (32),
      .DEPTH (ZRAM_DEPTH),
      .ADDR_W(OUS_ZRAM_AW)
  ) u_zone_ram (
      .clk  (clk),
      .en   (ctl_ram_en),
      .we   (ctl_apb_ram_we),
      .addr (ctl_ram_addr),
      .wdata(apb_pwdata),
      .rdata(ctl_ram_rdata)
  );

endmodule
