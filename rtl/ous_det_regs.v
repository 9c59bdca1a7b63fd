// APB4 slave, register file, status and interrupt of the detector.
// Completion is decided one cycle ahead, so PREADY, PSLVERR and register read
// data leave flops, and a read returns the register as it stands in its
// completion cycle. A profile-table read issues its RAM read in the first
// access cycle that finds the RAM free and completes in the next. No access
// completes while the loader copies a profile into an active set.
module ous_det_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq,
    ctl_commit_valid,
    ctl_commit_prof,
    ctl_inval_mask,
    ctl_table_rd,
    ctl_table_we,
    ctl_table_addr,
    ctl_table_rdata,
    ctl_prof_active_next,
    ctl_prof_valid_next,
    ctl_copy_run_next,
    ctl_load_reading,
    ctl_load_done,
    ctl_set_status,
    in_sec_take,
    ctl_sec_zero,
    in_frame_err,
    out_sec_done,
    out_sec_info,
    out_sec_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = $clog2(OUS_DET_PROF_STRIDE_WORDS);
  localparam integer TABLE_AW = OUS_DET_PROF_W + WORD_AW;
  localparam integer SI_W = OUS_DET_SI_IN_BAD + 1;
  localparam integer UNIT = 1;
  localparam [WORD_AW-1:0] WORDS = OUS_DET_PROF_WORDS[WORD_AW-1:0];
  localparam [OUS_DET_COUNT_W-1:0] COUNT_ONE = UNIT[OUS_DET_COUNT_W-1:0];
  localparam [31:0] CONFIG_ENGINES = OUS_DET_ENGINES;
  localparam [31:0] CONFIG_WIN = OUS_DET_WIN_BEATS;
  localparam [31:0] CONFIG_WARM = OUS_DET_WARM;
  localparam [31:0] CONFIG_VALUE = (CONFIG_ENGINES << OUS_DET_CFG_ENGINES_LSB) |
      (CONFIG_WIN << OUS_DET_CFG_WIN_LSB) | (CONFIG_WARM << OUS_DET_CFG_WARM_LSB);

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [OUS_DET_APB_AW-1:0] apb_paddr;
  /* verilator lint_off UNUSEDSIGNAL */
  // No register is wider than 16 bits
  input wire [31:0] apb_pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] apb_pstrb;
  output reg apb_pready;
  output wire [31:0] apb_prdata;
  output reg apb_pslverr;
  output reg irq;
  output wire ctl_commit_valid;
  output wire [OUS_DET_PROF_W-1:0] ctl_commit_prof;
  output wire [OUS_DET_PROFILES-1:0] ctl_inval_mask;
  output wire ctl_table_rd;
  output wire ctl_table_we;
  output wire [TABLE_AW-1:0] ctl_table_addr;
  input wire [31:0] ctl_table_rdata;
  input wire [OUS_DET_PROFILES-1:0] ctl_prof_active_next;
  input wire [OUS_DET_PROFILES-1:0] ctl_prof_valid_next;
  input wire ctl_copy_run_next;
  input wire ctl_load_reading;
  input wire ctl_load_done;
  input wire [31:0] ctl_set_status;
  input wire in_sec_take;
  input wire ctl_sec_zero;
  input wire in_frame_err;
  input wire out_sec_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // SECTOR_INFO defines bits 24 to 0 only
  input wire [31:0] out_sec_info;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OUS_DET_SAT_CNT_W-1:0] out_sec_sat;

  integer b;

  reg [OUS_DET_ST_W-1:0] ctl_status;
  reg [OUS_DET_ST_W-1:0] ctl_irq_en;
  reg [SI_W-1:0] ctl_sector_info;
  reg [OUS_DET_SAT_CNT_W-1:0] ctl_sat_count;
  reg [OUS_DET_COUNT_W-1:0] ctl_sector_count;
  reg [31:0] ctl_rdata_q;
  reg ctl_table_rd_q;

  // Events one cycle late, so that each register changes in the cycle
  // after its event and reads new one cycle after that
  reg ctl_prof_err_q;
  reg ctl_sec_done_q;
  reg [SI_W-1:0] ctl_sec_info_q;
  reg [OUS_DET_SAT_CNT_W-1:0] ctl_sec_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_prof_err_q <= 1'b0;
      ctl_sec_done_q <= 1'b0;
      ctl_sec_info_q <= {SI_W{1'b0}};
      ctl_sec_sat_q  <= {OUS_DET_SAT_CNT_W{1'b0}};
    end else begin
      ctl_prof_err_q <= in_sec_take && ctl_sec_zero;
      ctl_sec_done_q <= out_sec_done;
      if (out_sec_done) begin
        ctl_sec_info_q <= out_sec_info[SI_W-1:0];
        ctl_sec_sat_q  <= out_sec_sat;
      end
    end
  end

  // Transfer phases
  wire ctl_access = apb_psel && apb_penable;
  wire ctl_setup = apb_psel && !apb_penable;
  wire ctl_done = ctl_access && apb_pready;
  wire ctl_next_access = ctl_setup || (ctl_access && !apb_pready);

  // Write decode, effective in the completion cycle
  wire ctl_table_hit = apb_paddr >= OUS_DET_PROF_BASE;
  wire ctl_write = ctl_done && apb_pwrite && !apb_pslverr;
  wire ctl_reg_write = ctl_write && !ctl_table_hit;
  wire ctl_wr_status = ctl_reg_write && (apb_paddr == OUS_DET_REG_STATUS);
  wire ctl_wr_irq_en = ctl_reg_write && (apb_paddr == OUS_DET_REG_IRQ_EN);
  wire ctl_wr_commit = ctl_reg_write && (apb_paddr == OUS_DET_REG_PROF_COMMIT);
  wire ctl_wr_inval = ctl_reg_write && (apb_paddr == OUS_DET_REG_PROF_INVAL);

  reg [OUS_DET_PROFILES-1:0] ctl_byte_mask;

  always @(*) begin
    for (b = 0; b < OUS_DET_PROFILES; b = b + 1) begin
      ctl_byte_mask[b] = apb_pstrb[b/8];
    end
  end

  wire [OUS_DET_PROFILES-1:0] ctl_wdata_masked = apb_pwdata[OUS_DET_PROFILES-1:0] & ctl_byte_mask;

  // Profile commit and invalidation
  assign ctl_commit_valid = ctl_wr_commit && apb_pstrb[0];
  assign ctl_commit_prof  = apb_pwdata[OUS_DET_PROF_W-1:0];
  assign ctl_inval_mask   = ctl_wr_inval ? ctl_wdata_masked : {OUS_DET_PROFILES{1'b0}};

  // Sticky status, a set wins over a clear
  wire [OUS_DET_ST_W-1:0] ctl_status_set;
  wire [OUS_DET_ST_W-1:0] ctl_status_clr = ctl_wr_status ? ctl_wdata_masked[OUS_DET_ST_W-1:0] :
      {OUS_DET_ST_W{1'b0}};
  wire [OUS_DET_ST_W-1:0] ctl_status_next = (ctl_status & ~ctl_status_clr) | ctl_status_set;

  assign ctl_status_set[OUS_DET_ST_SECTOR_DONE] = ctl_sec_done_q;
  assign ctl_status_set[OUS_DET_ST_PROF_ERR] = ctl_prof_err_q;
  assign ctl_status_set[OUS_DET_ST_FRAME_ERR] = in_frame_err;
  assign ctl_status_set[OUS_DET_ST_LLR_SAT] = ctl_sec_done_q &&
      (ctl_sec_sat_q != {OUS_DET_SAT_CNT_W{1'b0}});
  assign ctl_status_set[OUS_DET_ST_LOAD_DONE] = ctl_load_done;

  // Sector registers
  wire [SI_W-1:0] ctl_sector_info_next = ctl_sec_done_q ? ctl_sec_info_q : ctl_sector_info;
  wire [OUS_DET_SAT_CNT_W-1:0] ctl_sat_count_next = ctl_sec_done_q ? ctl_sec_sat_q : ctl_sat_count;
  wire [OUS_DET_COUNT_W-1:0] ctl_sector_count_next = ctl_sec_done_q ?
      ctl_sector_count + COUNT_ONE : ctl_sector_count;

  // Read decode
  wire ctl_aligned = apb_paddr[1:0] == 2'b00;
  reg ctl_reg_hit;
  reg ctl_reg_ro;
  reg [31:0] ctl_reg_rdata;

  // SET_STATUS follows the sets one cycle late, as its timing asks, so it
  // reads their state of the cycle before completion.
  always @(*) begin
    ctl_reg_hit   = 1'b1;
    ctl_reg_ro    = 1'b1;
    ctl_reg_rdata = 32'h0;
    case (apb_paddr)
      OUS_DET_REG_ID: ctl_reg_rdata = OUS_DET_ID_VALUE;
      OUS_DET_REG_CONFIG: ctl_reg_rdata = CONFIG_VALUE;
      OUS_DET_REG_STATUS: begin
        ctl_reg_ro = 1'b0;
        ctl_reg_rdata[OUS_DET_ST_W-1:0] = ctl_status_next;
      end
      OUS_DET_REG_IRQ_EN: begin
        ctl_reg_ro = 1'b0;
        ctl_reg_rdata[OUS_DET_ST_W-1:0] = ctl_irq_en;
      end
      OUS_DET_REG_PROF_COMMIT: ctl_reg_ro = 1'b0;
      OUS_DET_REG_PROF_ACTIVE: ctl_reg_rdata[OUS_DET_PROFILES-1:0] = ctl_prof_active_next;
      OUS_DET_REG_PROF_VALID: ctl_reg_rdata[OUS_DET_PROFILES-1:0] = ctl_prof_valid_next;
      OUS_DET_REG_PROF_INVAL: ctl_reg_ro = 1'b0;
      OUS_DET_REG_SET_STATUS: ctl_reg_rdata = ctl_set_status;
      OUS_DET_REG_SECTOR_INFO: ctl_reg_rdata[SI_W-1:0] = ctl_sector_info_next;
      OUS_DET_REG_SAT_COUNT: ctl_reg_rdata[OUS_DET_SAT_CNT_W-1:0] = ctl_sat_count_next;
      OUS_DET_REG_SECTOR_COUNT: ctl_reg_rdata[OUS_DET_COUNT_W-1:0] = ctl_sector_count_next;
      default: ctl_reg_hit = 1'b0;
    endcase
  end

  // Error cases
  wire [WORD_AW-1:0] ctl_table_word = apb_paddr[2+:WORD_AW];
  wire ctl_err_reg = !ctl_table_hit && (!ctl_reg_hit || (apb_pwrite && ctl_reg_ro));
  wire ctl_err_table = ctl_table_hit &&
      ((ctl_table_word >= WORDS) || (apb_pwrite && (apb_pstrb != 4'hF)));
  wire ctl_err = !ctl_aligned || ctl_err_reg || ctl_err_table;

  // Completion, one cycle ahead
  wire ctl_table_read = ctl_table_hit && !apb_pwrite && !ctl_err;
  wire ctl_table_rd_issue = ctl_access && !apb_pready && !ctl_load_reading && ctl_table_read;
  wire ctl_ready_next = ctl_next_access && !ctl_copy_run_next &&
      (!ctl_table_read || ctl_table_rd_issue);
  wire ctl_reg_read = !ctl_table_hit && !apb_pwrite && !ctl_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready     <= 1'b0;
      apb_pslverr    <= 1'b0;
      ctl_rdata_q    <= 32'h0;
      ctl_table_rd_q <= 1'b0;
    end else begin
      apb_pready     <= ctl_ready_next;
      apb_pslverr    <= ctl_ready_next && ctl_err;
      ctl_rdata_q    <= (ctl_ready_next && ctl_reg_read) ? ctl_reg_rdata : 32'h0;
      ctl_table_rd_q <= ctl_ready_next && ctl_table_rd_issue;
    end
  end

  assign apb_prdata = ctl_table_rd_q ? ctl_table_rdata : ctl_rdata_q;

  // Profile table port, shadow bank only
  assign ctl_table_rd = ctl_table_rd_issue;
  assign ctl_table_we = ctl_write && ctl_table_hit;
  assign ctl_table_addr = apb_paddr[2+:TABLE_AW];

  // Register updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_status       <= {OUS_DET_ST_W{1'b0}};
      ctl_irq_en       <= {OUS_DET_ST_W{1'b0}};
      irq              <= 1'b0;
      ctl_sector_info  <= {SI_W{1'b0}};
      ctl_sat_count    <= {OUS_DET_SAT_CNT_W{1'b0}};
      ctl_sector_count <= {OUS_DET_COUNT_W{1'b0}};
    end else begin
      ctl_status       <= ctl_status_next;
      irq              <= |(ctl_status & ctl_irq_en);
      ctl_sector_info  <= ctl_sector_info_next;
      ctl_sat_count    <= ctl_sat_count_next;
      ctl_sector_count <= ctl_sector_count_next;
      if (ctl_wr_irq_en) begin
        ctl_irq_en <= (ctl_irq_en & ~ctl_byte_mask[OUS_DET_ST_W-1:0]) |
            ctl_wdata_masked[OUS_DET_ST_W-1:0];
      end
    end
  end

endmodule
