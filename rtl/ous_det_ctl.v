// Control unit of the detector: register file, profile RAM and active sets.
// The profile RAM has two users that never meet in one cycle. APB reaches the
// shadow banks, and the loader copies a live bank into an active set while
// every APB access waits.
module ous_det_ctl (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq,
    in_sec_req,
    in_sec_prof,
    ctl_sec_grant,
    ctl_sec_set,
    ctl_sec_zero,
    in_sec_take,
    in_frame_err,
    ctl_set_data,
    ctl_set_ready,
    out_sec_done,
    out_sec_info,
    out_sec_sat,
    out_sec_set_use,
    out_sec_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = $clog2(OUS_DET_PROF_STRIDE_WORDS);
  localparam integer TABLE_AW = OUS_DET_PROF_W + WORD_AW;
  localparam integer SET_W = $clog2(OUS_DET_SETS);

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [OUS_DET_APB_AW-1:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes carry no meaning here
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire apb_pready;
  output wire [31:0] apb_prdata;
  output wire apb_pslverr;
  output wire irq;
  input wire in_sec_req;
  input wire [OUS_DET_PROF_W-1:0] in_sec_prof;
  output wire ctl_sec_grant;
  output wire [SET_W-1:0] ctl_sec_set;
  output wire ctl_sec_zero;
  input wire in_sec_take;
  input wire in_frame_err;
  output wire [OUS_DET_SETS*OUS_DET_PROF_BITS-1:0] ctl_set_data;
  output wire [OUS_DET_SETS-1:0] ctl_set_ready;
  input wire out_sec_done;
  input wire [31:0] out_sec_info;
  input wire [OUS_DET_SAT_CNT_W-1:0] out_sec_sat;
  input wire out_sec_set_use;
  input wire [SET_W-1:0] out_sec_set;

  wire ctl_commit_valid;
  wire [OUS_DET_PROF_W-1:0] ctl_commit_prof;
  wire [OUS_DET_PROFILES-1:0] ctl_inval_mask;
  wire ctl_table_rd;
  wire ctl_table_we;
  wire [TABLE_AW-1:0] ctl_table_addr;
  wire [31:0] ctl_table_rdata;
  wire [OUS_DET_PROFILES-1:0] ctl_prof_active_next;
  wire [OUS_DET_PROFILES-1:0] ctl_prof_valid_next;
  wire ctl_copy_run_next;
  wire ctl_load_reading;
  wire ctl_load_done;
  wire [31:0] ctl_set_status;

  // Register file
  ous_det_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .ctl_commit_valid    (ctl_commit_valid),
      .ctl_commit_prof     (ctl_commit_prof),
      .ctl_inval_mask      (ctl_inval_mask),
      .ctl_table_rd        (ctl_table_rd),
      .ctl_table_we        (ctl_table_we),
      .ctl_table_addr      (ctl_table_addr),
      .ctl_table_rdata     (ctl_table_rdata),
      .ctl_prof_active_next(ctl_prof_active_next),
      .ctl_prof_valid_next (ctl_prof_valid_next),
      .ctl_copy_run_next   (ctl_copy_run_next),
      .ctl_load_reading    (ctl_load_reading),
      .ctl_load_done       (ctl_load_done),
      .ctl_set_status      (ctl_set_status),
      .in_sec_take         (in_sec_take),
      .ctl_sec_zero        (ctl_sec_zero),
      .in_frame_err        (in_frame_err),
      .out_sec_done        (out_sec_done),
      .out_sec_info        (out_sec_info),
      .out_sec_sat         (out_sec_sat)
  );

  // Profile RAM, active sets and loader
  ous_det_prof u_prof (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_commit_valid    (ctl_commit_valid),
      .ctl_commit_prof     (ctl_commit_prof),
      .ctl_inval_mask      (ctl_inval_mask),
      .ctl_table_rd        (ctl_table_rd),
      .ctl_table_we        (ctl_table_we),
      .ctl_table_addr      (ctl_table_addr),
      .ctl_table_wdata     (apb_pwdata),
      .ctl_table_rdata     (ctl_table_rdata),
      .ctl_prof_active_next(ctl_prof_active_next),
      .ctl_prof_valid_next (ctl_prof_valid_next),
      .ctl_copy_run_next   (ctl_copy_run_next),
      .ctl_load_reading    (ctl_load_reading),
      .ctl_load_done       (ctl_load_done),
      .ctl_set_status      (ctl_set_status),
      .in_sec_req          (in_sec_req),
      .in_sec_prof         (in_sec_prof),
      .ctl_sec_grant       (ctl_sec_grant),
      .ctl_sec_set         (ctl_sec_set),
      .ctl_sec_zero        (ctl_sec_zero),
      .in_sec_take         (in_sec_take),
      .ctl_set_data        (ctl_set_data),
      .ctl_set_ready       (ctl_set_ready),
      .out_sec_done        (out_sec_done),
      .out_sec_set_use     (out_sec_set_use),
      .out_sec_set         (out_sec_set)
  );

endmodule
