// Read-gate sequencer and zone staging.
// The sequencer turns the read gate into the sector flags of each beat and
// decides at every rise whether the staged zone may be used. While the gate
// is low and the staging is stale it copies the live bank of the selected
// zone out of the zone table, one word a cycle, into the staging registers.
module ous_ctl_seq (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          rd_gate,
    input  wire [   3:0] zone_sel,
    input  wire          ctl_apb_access,
    input  wire [  15:0] ctl_zone_active,
    input  wire [  15:0] ctl_zone_valid,
    input  wire          ctl_commit_valid,
    input  wire [   3:0] ctl_commit_zone,
    input  wire [  15:0] ctl_inval_mask,
    input  wire [  31:0] ctl_ram_rdata,
    output reg  [   7:0] ctl_sf,
    output reg  [1023:0] ctl_zone_stage,
    output reg           ctl_copy_run,
    output wire          ctl_copy_run_next,
    output wire          ctl_copy_done,
    output wire          ctl_copy_ram_en,
    output wire [   9:0] ctl_copy_ram_addr,
    output wire          ctl_zerr_rise,
    output wire [   8:0] ctl_seq_status_next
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
  localparam integer COPY_W = WORD_AW + 1;
  localparam integer LOCK_W = $clog2(OUS_CAPTURE_LOCK + 1);
  localparam [COPY_W-1:0] COPY_LAST = OUS_ZONE_WORDS[COPY_W-1:0];
  localparam [LOCK_W-1:0] LOCK_CYCLES = OUS_CAPTURE_LOCK[LOCK_W-1:0];

  reg                ctl_gate_q;
  reg                ctl_open;
  reg  [ LOCK_W-1:0] ctl_lock_cnt;
  reg  [ COPY_W-1:0] ctl_copy_cnt;
  reg  [ZONE_AW-1:0] ctl_stage_zone;
  reg  [ZONE_AW-1:0] ctl_sector_zone;
  reg                ctl_stage_valid;
  reg                ctl_stale;

  // Staleness seen in this cycle. The stale flag holds what the zone table
  // did to the staging, and a zone select that differs counts only while it
  // differs.
  wire               ctl_zone_moved = zone_sel != ctl_stage_zone;
  wire               ctl_commit_hit = ctl_commit_valid && (ctl_commit_zone == ctl_stage_zone);
  wire               ctl_inval_hit = ctl_inval_mask[ctl_stage_zone];
  wire               ctl_table_hit = ctl_commit_hit || ctl_inval_hit;
  wire               ctl_stale_now = ctl_stale || ctl_zone_moved || ctl_table_hit;

  // Rise check
  wire               ctl_rise = rd_gate && !ctl_gate_q;
  wire               ctl_zone_bad = ctl_stale || ctl_copy_run || !ctl_stage_valid || ctl_zone_moved;
  wire               ctl_good_rise = ctl_rise && !ctl_zone_bad;
  wire               ctl_open_next = rd_gate && (ctl_rise ? !ctl_zone_bad : ctl_open);
  wire               ctl_end = ctl_zerr_rise || (!rd_gate && ctl_open);

  assign ctl_zerr_rise = ctl_rise && ctl_zone_bad;

  // Sector flags and zone. The zone is the zone_sel of the rise, also for
  // a zone-error sector, and 0 on beats without a flag.
  wire [ZONE_AW-1:0] ctl_zone_now = ctl_rise ? zone_sel : ctl_sector_zone;
  wire               ctl_flagged = ctl_rise || ctl_open_next || ctl_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_gate_q      <= 1'b0;
      ctl_open        <= 1'b0;
      ctl_sector_zone <= {ZONE_AW{1'b0}};
      ctl_sf          <= {OUS_SF_W{1'b0}};
    end else begin
      ctl_gate_q                          <= rd_gate;
      ctl_open                            <= ctl_open_next;
      ctl_sector_zone                     <= ctl_zone_now;
      ctl_sf[OUS_SF_START]                <= ctl_rise;
      ctl_sf[OUS_SF_END]                  <= ctl_end;
      ctl_sf[OUS_SF_ACTIVE]               <= ctl_open_next;
      ctl_sf[OUS_SF_ZERR]                 <= ctl_zerr_rise;
      ctl_sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W] <= ctl_flagged ? ctl_zone_now : {OUS_ZONE_W{1'b0}};
    end
  end

  // Capture lock
  wire ctl_lock = ctl_lock_cnt != {LOCK_W{1'b0}};
  wire [LOCK_W-1:0] ctl_lock_next = ctl_good_rise ? LOCK_CYCLES :
      ctl_lock ? ctl_lock_cnt - 1'b1 : {LOCK_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_lock_cnt <= {LOCK_W{1'b0}};
    end else begin
      ctl_lock_cnt <= ctl_lock_next;
    end
  end

  // Copy control
  wire ctl_copy_start = !ctl_copy_run && ctl_stale_now && !rd_gate && !ctl_lock && !ctl_apb_access;
  wire ctl_copy_restart = ctl_copy_run && (ctl_zone_moved || ctl_table_hit);
  wire ctl_copy_last = ctl_copy_cnt == COPY_LAST;

  assign ctl_copy_done = ctl_copy_run && ctl_copy_last && !ctl_copy_restart;
  assign ctl_copy_run_next = ctl_copy_start || (ctl_copy_run && !ctl_copy_done);

  // Staging state after this cycle
  wire [ZONE_AW-1:0] ctl_stage_zone_next = (ctl_copy_start || ctl_copy_restart) ? zone_sel :
      ctl_stage_zone;
  wire ctl_stale_next = !ctl_copy_done && (ctl_stale || ctl_table_hit || ctl_copy_start);
  wire ctl_stage_valid_next = ctl_copy_done ? ctl_zone_valid[ctl_stage_zone] : ctl_stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_copy_run    <= 1'b0;
      ctl_copy_cnt    <= {COPY_W{1'b0}};
      ctl_stage_zone  <= {ZONE_AW{1'b0}};
      ctl_stage_valid <= 1'b0;
      ctl_stale       <= 1'b1;
    end else begin
      ctl_copy_run    <= ctl_copy_run_next;
      ctl_stage_zone  <= ctl_stage_zone_next;
      ctl_stage_valid <= ctl_stage_valid_next;
      ctl_stale       <= ctl_stale_next;

      if (ctl_copy_start || ctl_copy_restart || ctl_copy_done) begin
        ctl_copy_cnt <= {COPY_W{1'b0}};
      end else if (ctl_copy_run) begin
        ctl_copy_cnt <= ctl_copy_cnt + 1'b1;
      end
    end
  end

  // SEQ_STATUS as it will read in the next cycle
  assign ctl_seq_status_next[OUS_SEQ_ZONE_LSB+:ZONE_AW] = ctl_stage_zone_next;
  assign ctl_seq_status_next[OUS_SEQ_VALID] = ctl_stage_valid_next;
  assign ctl_seq_status_next[OUS_SEQ_STALE] = ctl_stale_next || (zone_sel != ctl_stage_zone_next);
  assign ctl_seq_status_next[OUS_SEQ_COPY] = ctl_copy_run_next;
  assign ctl_seq_status_next[OUS_SEQ_OPEN] = ctl_open_next;
  assign ctl_seq_status_next[OUS_SEQ_LOCK] = ctl_lock_next != {LOCK_W{1'b0}};

  // Zone table reads, bank then zone then word
  assign ctl_copy_ram_en = ctl_copy_run && !ctl_copy_cnt[WORD_AW];
  assign ctl_copy_ram_addr = {
    ctl_zone_active[ctl_stage_zone], ctl_stage_zone, ctl_copy_cnt[WORD_AW-1:0]
  };

  // Staging words, each one cycle behind its read
  wire               ctl_stage_we = ctl_copy_run && (ctl_copy_cnt != {COPY_W{1'b0}});
  wire [WORD_AW-1:0] ctl_stage_word = ctl_copy_cnt[WORD_AW-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_zone_stage <= {OUS_ZONE_BITS{1'b0}};
    end else if (ctl_stage_we) begin
      ctl_zone_stage[32*ctl_stage_word+:32] <= ctl_ram_rdata;
    end
  end

endmodule
