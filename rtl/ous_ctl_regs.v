// APB4 slave, register file, status and interrupt.
// Completion is decided one cycle ahead, so PREADY, PSLVERR and register read
// data all leave flops. Read data is built from the next value of every
// register, so a read returns what the register holds in the cycle that
// completes it. A zone-table read issues its RAM read in the first access
// cycle and completes in the next, and every access waits while the staging
// copy holds the zone table.
module ous_ctl_regs #(
    parameter integer READERS = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    output reg         apb_pready,
    output wire [31:0] apb_prdata,
    output reg         apb_pslverr,
    input  wire        ctl_copy_run,
    input  wire        ctl_copy_run_next,
    input  wire        ctl_copy_done,
    input  wire        ctl_zerr_rise,
    input  wire [ 8:0] ctl_seq_status_next,
    output wire        ctl_apb_access,
    output reg  [15:0] ctl_zone_active,
    output reg  [15:0] ctl_zone_valid,
    output wire        ctl_commit_valid,
    output wire [ 3:0] ctl_commit_zone,
    output wire [15:0] ctl_inval_mask,
    output wire        ctl_apb_ram_en,
    output wire        ctl_apb_ram_we,
    output wire [ 9:0] ctl_apb_ram_addr,
    input  wire [31:0] ctl_ram_rdata,
    output reg  [31:0] ctl_sync_pattern,
    output reg  [31:0] ctl_sync_ctrl,
    output reg  [31:0] ctl_sync_window,
    output reg  [31:0] ctl_ta_ctrl,
    output reg  [31:0] ctl_dropout_ctrl,
    output reg         irq,
    input  wire        fe_hold_event,
    input  wire [23:0] itp_step,
    input  wire        itp_step_sat,
    input  wire        itp_freq_lim,
    input  wire [ 1:0] itp_wrap,
    input  wire        itp_wrap_valid,
    input  wire        sm_found,
    input  wire [15:0] sm_stamp_bidx,
    input  wire [21:0] sm_stamp_time,
    input  wire        sm_miss,
    input  wire        acq_fail,
    input  wire        acq_rb_valid,
    input  wire [31:0] acq_rb_step,
    input  wire [31:0] acq_rb_phase,
    input  wire [31:0] acq_rb_mag,
    input  wire        pck_close_valid,
    input  wire [21:0] pck_close_info,
    input  wire        pck_tlast_written,
    input  wire        pck_overflow,
    input  wire        pck_close_lost,
    input  wire        ctl_snap_hit,
    input  wire        ctl_snap_ro,
    input  wire [31:0] ctl_snap_rdata
);

  // The shared includes hold every width of the block, and one integer is
  // written as a sized literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ZONE_AW = $clog2(OUS_ZONES);
  localparam integer WORD_AW = $clog2(OUS_ZONE_WORDS);
  localparam integer ZONE_LSB = 2 + WORD_AW;
  localparam integer SI_W = OUS_SI_OVERFLOW + 1;
  localparam [31:0] CONFIG_VALUE = READERS;

  // Writable bits of the global registers
  localparam [31:0] MASK_SYNC_CTRL = 32'h0000_3F01;
  localparam [31:0] MASK_TA_CTRL = 32'h00FF_03FF;
  localparam [31:0] MASK_DROPOUT_CTRL = 32'h00FF_3FFF;
  localparam [31:0] WRAP_ONES = (1 << OUS_AS_WRAP_W) - 1;
  localparam [31:0] WRAP_MASK = WRAP_ONES << OUS_AS_WRAP_LSB;

  reg [OUS_ST_W-1:0] ctl_status;
  reg [OUS_ST_W-1:0] ctl_irq_en;
  reg [15:0] ctl_sync_index;
  reg [21:0] ctl_sync_time;
  reg [SI_W-1:0] ctl_sector_info;
  reg [15:0] ctl_sector_count;
  reg [31:0] ctl_acq_step;
  reg [31:0] ctl_acq_phase;
  reg [31:0] ctl_acq_mag;
  reg [31:0] ctl_rdata_q;
  reg ctl_zone_rd_q;

  // Transfer phases
  wire ctl_setup = apb_psel && !apb_penable;
  wire ctl_done = ctl_apb_access && apb_pready;
  wire ctl_next_access = ctl_setup || (ctl_apb_access && !apb_pready);

  assign ctl_apb_access = apb_psel && apb_penable;

  // Write decode, effective in the completion cycle
  wire ctl_zone_hit = apb_paddr >= OUS_ZONE_BASE;
  wire ctl_write = ctl_done && apb_pwrite && !apb_pslverr;
  wire ctl_reg_write = ctl_write && !ctl_zone_hit;
  wire ctl_zone_write = ctl_write && ctl_zone_hit;
  wire ctl_wr_status = ctl_reg_write && (apb_paddr == OUS_REG_STATUS);
  wire ctl_wr_irq_en = ctl_reg_write && (apb_paddr == OUS_REG_IRQ_EN);
  wire ctl_wr_commit = ctl_reg_write && (apb_paddr == OUS_REG_ZONE_COMMIT);
  wire ctl_wr_inval = ctl_reg_write && (apb_paddr == OUS_REG_ZONE_INVAL);
  wire ctl_wr_pattern = ctl_reg_write && (apb_paddr == OUS_REG_SYNC_PATTERN);
  wire ctl_wr_sync_ctrl = ctl_reg_write && (apb_paddr == OUS_REG_SYNC_CTRL);
  wire ctl_wr_window = ctl_reg_write && (apb_paddr == OUS_REG_SYNC_WINDOW);
  wire ctl_wr_ta = ctl_reg_write && (apb_paddr == OUS_REG_TA_CTRL);
  wire ctl_wr_dropout = ctl_reg_write && (apb_paddr == OUS_REG_DROPOUT_CTRL);

  wire [31:0] ctl_byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] ctl_wdata_masked = apb_pwdata & ctl_byte_mask;

  // Zone commit and invalidation
  assign ctl_commit_valid = ctl_wr_commit && apb_pstrb[0];
  assign ctl_commit_zone  = apb_pwdata[ZONE_AW-1:0];
  assign ctl_inval_mask   = ctl_wr_inval ? ctl_wdata_masked[15:0] : 16'h0;

  wire [15:0] ctl_commit_mask = ctl_commit_valid ? (16'h1 << ctl_commit_zone) : 16'h0;
  wire [15:0] ctl_zone_active_next = ctl_zone_active ^ ctl_commit_mask;
  wire [15:0] ctl_zone_valid_next = (ctl_zone_valid & ~ctl_inval_mask) | ctl_commit_mask;

  // Sticky status, a set wins over a clear
  wire [OUS_ST_W-1:0] ctl_status_set;
  wire [OUS_ST_W-1:0] ctl_status_clr = ctl_wr_status ? ctl_wdata_masked[OUS_ST_W-1:0] :
      {OUS_ST_W{1'b0}};
  wire [OUS_ST_W-1:0] ctl_status_next = (ctl_status & ~ctl_status_clr) | ctl_status_set;

  assign ctl_status_set[OUS_ST_SECTOR_DONE] = pck_tlast_written;
  assign ctl_status_set[OUS_ST_SYNC_FOUND]  = sm_found;
  assign ctl_status_set[OUS_ST_SYNC_MISS]   = sm_miss;
  assign ctl_status_set[OUS_ST_ACQ_FAIL]    = acq_fail;
  assign ctl_status_set[OUS_ST_ZONE_ERR]    = ctl_zerr_rise;
  assign ctl_status_set[OUS_ST_OVERFLOW]    = pck_overflow;
  assign ctl_status_set[OUS_ST_CLOSE_LOST]  = pck_close_lost;
  assign ctl_status_set[OUS_ST_STEP_SAT]    = itp_step_sat;
  assign ctl_status_set[OUS_ST_HOLD]        = fe_hold_event;
  assign ctl_status_set[OUS_ST_COPY_DONE]   = ctl_copy_done;
  assign ctl_status_set[OUS_ST_FREQ_LIM]    = itp_freq_lim;

  // Event registers
  wire [15:0] ctl_sync_index_next = sm_found ? sm_stamp_bidx : ctl_sync_index;
  wire [21:0] ctl_sync_time_next = sm_found ? sm_stamp_time : ctl_sync_time;
  wire [SI_W-1:0] ctl_sector_info_next = pck_close_valid ? pck_close_info[SI_W-1:0] :
      ctl_sector_info;
  wire [15:0] ctl_sector_count_next = ctl_sector_count + {15'h0, pck_tlast_written};
  // The hand-off's m comes from the NCO one cycle after the other fields
  wire [31:0] ctl_wrap_field = {{(32 - OUS_AS_WRAP_W) {1'b0}}, itp_wrap} << OUS_AS_WRAP_LSB;
  wire [31:0] ctl_acq_step_next = acq_rb_valid ? (acq_rb_step & ~WRAP_MASK) :
      itp_wrap_valid ? ((ctl_acq_step & ~WRAP_MASK) | ctl_wrap_field) : ctl_acq_step;
  wire [31:0] ctl_acq_phase_next = acq_rb_valid ? acq_rb_phase : ctl_acq_phase;
  wire [31:0] ctl_acq_mag_next = acq_rb_valid ? acq_rb_mag : ctl_acq_mag;

  // Read decode
  wire ctl_aligned = apb_paddr[1:0] == 2'b00;
  reg ctl_reg_hit;
  reg ctl_reg_ro;
  reg [31:0] ctl_reg_rdata;

  always @(*) begin
    ctl_reg_hit   = 1'b1;
    ctl_reg_ro    = 1'b0;
    ctl_reg_rdata = 32'h0;
    case (apb_paddr)
      OUS_REG_ID: begin
        ctl_reg_ro    = 1'b1;
        ctl_reg_rdata = OUS_ID_VALUE;
      end
      OUS_REG_CONFIG: begin
        ctl_reg_ro    = 1'b1;
        ctl_reg_rdata = CONFIG_VALUE;
      end
      OUS_REG_STATUS:       ctl_reg_rdata[OUS_ST_W-1:0] = ctl_status_next;
      OUS_REG_IRQ_EN:       ctl_reg_rdata[OUS_ST_W-1:0] = ctl_irq_en;
      OUS_REG_ZONE_COMMIT:  ctl_reg_rdata = 32'h0;
      OUS_REG_ZONE_ACTIVE: begin
        ctl_reg_ro          = 1'b1;
        ctl_reg_rdata[15:0] = ctl_zone_active_next;
      end
      OUS_REG_ZONE_VALID: begin
        ctl_reg_ro          = 1'b1;
        ctl_reg_rdata[15:0] = ctl_zone_valid_next;
      end
      OUS_REG_ZONE_INVAL:   ctl_reg_rdata = 32'h0;
      OUS_REG_SEQ_STATUS: begin
        ctl_reg_ro         = 1'b1;
        ctl_reg_rdata[8:0] = ctl_seq_status_next;
      end
      OUS_REG_SYNC_PATTERN: ctl_reg_rdata = ctl_sync_pattern;
      OUS_REG_SYNC_CTRL:    ctl_reg_rdata = ctl_sync_ctrl;
      OUS_REG_SYNC_WINDOW:  ctl_reg_rdata = ctl_sync_window;
      OUS_REG_TA_CTRL:      ctl_reg_rdata = ctl_ta_ctrl;
      OUS_REG_DROPOUT_CTRL: ctl_reg_rdata = ctl_dropout_ctrl;
      OUS_REG_SYNC_INDEX: begin
        ctl_reg_ro          = 1'b1;
        ctl_reg_rdata[15:0] = ctl_sync_index_next;
      end
      OUS_REG_SYNC_TIME: begin
        ctl_reg_ro          = 1'b1;
        ctl_reg_rdata[21:0] = ctl_sync_time_next;
      end
      OUS_REG_SECTOR_INFO: begin
        ctl_reg_ro = 1'b1;
        ctl_reg_rdata[SI_W-1:0] = ctl_sector_info_next;
      end
      OUS_REG_SECTOR_COUNT: begin
        ctl_reg_ro          = 1'b1;
        ctl_reg_rdata[15:0] = ctl_sector_count_next;
      end
      OUS_REG_NCO_STEP: begin
        ctl_reg_ro = 1'b1;
        ctl_reg_rdata[OUS_STEP_W-1:0] = itp_step;
      end
      OUS_REG_ACQ_STEP: begin
        ctl_reg_ro    = 1'b1;
        ctl_reg_rdata = ctl_acq_step_next;
      end
      OUS_REG_ACQ_PHASE: begin
        ctl_reg_ro    = 1'b1;
        ctl_reg_rdata = ctl_acq_phase_next;
      end
      OUS_REG_ACQ_MAG: begin
        ctl_reg_ro    = 1'b1;
        ctl_reg_rdata = ctl_acq_mag_next;
      end
      default: begin
        ctl_reg_hit   = ctl_snap_hit;
        ctl_reg_ro    = ctl_snap_ro;
        ctl_reg_rdata = ctl_snap_rdata;
      end
    endcase
  end

  // Error cases
  wire ctl_err_reg = !ctl_zone_hit && (!ctl_reg_hit || (apb_pwrite && ctl_reg_ro));
  wire ctl_err_zone = ctl_zone_hit && apb_pwrite && (apb_pstrb != 4'hF);
  wire ctl_err = !ctl_aligned || ctl_err_reg || ctl_err_zone;

  // Completion, one cycle ahead
  wire ctl_zone_read = ctl_zone_hit && !apb_pwrite && !ctl_err;
  wire ctl_zone_rd_issue = ctl_apb_access && !apb_pready && !ctl_copy_run && ctl_zone_read;
  wire ctl_ready_next = ctl_next_access && !ctl_copy_run_next &&
      (!ctl_zone_read || ctl_zone_rd_issue);
  wire ctl_reg_read = !ctl_zone_hit && !apb_pwrite && !ctl_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready    <= 1'b0;
      apb_pslverr   <= 1'b0;
      ctl_rdata_q   <= 32'h0;
      ctl_zone_rd_q <= 1'b0;
    end else begin
      apb_pready    <= ctl_ready_next;
      apb_pslverr   <= ctl_ready_next && ctl_err;
      ctl_rdata_q   <= (ctl_ready_next && ctl_reg_read) ? ctl_reg_rdata : 32'h0;
      ctl_zone_rd_q <= ctl_zone_rd_issue;
    end
  end

  assign apb_prdata = ctl_zone_rd_q ? ctl_ram_rdata : ctl_rdata_q;

  // Zone table port, shadow bank only
  wire [ZONE_AW-1:0] ctl_apb_zone = apb_paddr[ZONE_LSB+:ZONE_AW];

  assign ctl_apb_ram_en   = ctl_zone_rd_issue || ctl_zone_write;
  assign ctl_apb_ram_we   = ctl_zone_write;
  assign ctl_apb_ram_addr = {!ctl_zone_active[ctl_apb_zone], ctl_apb_zone, apb_paddr[2+:WORD_AW]};

  // Register updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_zone_active  <= 16'h0;
      ctl_zone_valid   <= 16'h0;
      ctl_status       <= {OUS_ST_W{1'b0}};
      irq              <= 1'b0;
      ctl_sync_index   <= 16'h0;
      ctl_sync_time    <= 22'h0;
      ctl_sector_info  <= {SI_W{1'b0}};
      ctl_sector_count <= 16'h0;
      ctl_acq_step     <= 32'h0;
      ctl_acq_phase    <= 32'h0;
      ctl_acq_mag      <= 32'h0;
    end else begin
      ctl_zone_active  <= ctl_zone_active_next;
      ctl_zone_valid   <= ctl_zone_valid_next;
      ctl_status       <= ctl_status_next;
      irq              <= |(ctl_status & ctl_irq_en);
      ctl_sync_index   <= ctl_sync_index_next;
      ctl_sync_time    <= ctl_sync_time_next;
      ctl_sector_info  <= ctl_sector_info_next;
      ctl_sector_count <= ctl_sector_count_next;
      ctl_acq_step     <= ctl_acq_step_next;
      ctl_acq_phase    <= ctl_acq_phase_next;
      ctl_acq_mag      <= ctl_acq_mag_next;
    end
  end

  // Global registers, byte by byte
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_irq_en       <= {OUS_ST_W{1'b0}};
      ctl_sync_pattern <= 32'h0;
      ctl_sync_ctrl    <= 32'h0;
      ctl_sync_window  <= 32'h0;
      ctl_ta_ctrl      <= 32'h0;
      ctl_dropout_ctrl <= 32'h0;
    end else begin
      if (ctl_wr_irq_en) begin
        ctl_irq_en <= (ctl_irq_en & ~ctl_byte_mask[OUS_ST_W-1:0]) | ctl_wdata_masked[OUS_ST_W-1:0];
      end
      if (ctl_wr_pattern) begin
        ctl_sync_pattern <= (ctl_sync_pattern & ~ctl_byte_mask) | ctl_wdata_masked;
      end
      if (ctl_wr_sync_ctrl) begin
        ctl_sync_ctrl <= ((ctl_sync_ctrl & ~ctl_byte_mask) | ctl_wdata_masked) & MASK_SYNC_CTRL;
      end
      if (ctl_wr_window) begin
        ctl_sync_window <= (ctl_sync_window & ~ctl_byte_mask) | ctl_wdata_masked;
      end
      if (ctl_wr_ta) begin
        ctl_ta_ctrl <= ((ctl_ta_ctrl & ~ctl_byte_mask) | ctl_wdata_masked) & MASK_TA_CTRL;
      end
      if (ctl_wr_dropout) begin
        ctl_dropout_ctrl <= ((ctl_dropout_ctrl & ~ctl_byte_mask) | ctl_wdata_masked) &
            MASK_DROPOUT_CTRL;
      end
    end
  end

endmodule
