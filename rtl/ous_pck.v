// Packer and stream output. The first stage merges each cycle's slots behind
// the residue and registers a beat once it holds LANES samples, or the residue
// as a close on the end beat. The second stage writes that beat into the FIFO,
// drops it, or turns the close into a pending close, by the rules of the
// sector's drop state, the pending-close counter and the FIFO count at the
// start of the cycle. A drop for any reason drops the rest of the sector.
// Pending closes are written one a cycle as room returns, each with the zone
// its sector had, from a queue beside the pending count.
module ous_pck (
    clk,
    rst_n,
    sm_slot_cnt,
    sm_slot_sample,
    sm_slot_bit,
    sm_sf,
    sm_sync_found,
    sm_sync_miss,
    sec_acq_fail,
    axis_tvalid,
    axis_tready,
    axis_tdata,
    axis_tuser,
    axis_tkeep,
    axis_tlast,
    axis_tdest,
    pck_tlast_written,
    pck_overflow,
    pck_close_lost,
    pck_close_valid,
    pck_close_info
);

  // The shared includes name every width of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = OUS_LANES;
  parameter integer SAMPLE_W = OUS_STREAM_W;
  parameter integer FIFO_AW = OUS_FIFO_AW;
  parameter integer PEND_W = OUS_PEND_W;

  localparam integer CNT_W = $clog2(LANES);
  localparam integer SLOTS = LANES - 1;
  localparam integer SLOT_BUS_W = SLOTS * SAMPLE_W;
  localparam integer BEAT_W = LANES * SAMPLE_W;
  localparam integer MERGE_LANES = LANES + SLOTS;
  localparam integer MERGE_W = MERGE_LANES * SAMPLE_W;
  localparam integer SIDE_W = 2 * LANES + OUS_ZONE_W + 2;
  localparam integer PEND_DEPTH = 1 << PEND_W;
  localparam integer INFO_W = OUS_SI_OVERFLOW + 1;
  localparam integer BAUD_W = OUS_SI_BAD - OUS_SI_BAUDS_LSB;
  localparam [CNT_W:0] LANES_CNT = LANES[CNT_W:0];
  localparam [FIFO_AW:0] FIFO_FULL = 1 << FIFO_AW;
  localparam [PEND_W-1:0] PEND_MAX = {PEND_W{1'b1}};
  localparam integer UNIT = 1;
  localparam [PEND_W-1:0] PEND_ONE = UNIT[PEND_W-1:0];
  localparam integer ZONE_LSB = 2 * LANES;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] sm_slot_cnt;
  input wire [SLOT_BUS_W-1:0] sm_slot_sample;
  input wire [SLOTS-1:0] sm_slot_bit;
  input wire [OUS_SF_W-1:0] sm_sf;
  input wire sm_sync_found;
  input wire sm_sync_miss;
  input wire sec_acq_fail;
  output wire axis_tvalid;
  input wire axis_tready;
  output wire [BEAT_W-1:0] axis_tdata;
  output wire [LANES:0] axis_tuser;
  output wire [LANES-1:0] axis_tkeep;
  output wire axis_tlast;
  output wire [OUS_ZONE_W-1:0] axis_tdest;
  output reg pck_tlast_written;
  output reg pck_overflow;
  output reg pck_close_lost;
  output reg pck_close_valid;
  output reg [INFO_W-1:0] pck_close_info;

  // Stage 1 state
  reg  [      CNT_W-1:0] pck_residue_cnt_q;
  reg  [ SLOT_BUS_W-1:0] pck_residue_sample_q;
  reg  [      SLOTS-1:0] pck_residue_bit_q;
  reg  [     BAUD_W-1:0] pck_bauds_q;

  // Stage 1 to 2
  reg                    pck_due_s1;
  reg                    pck_close_s1;
  reg                    pck_start_s1;
  reg  [     BEAT_W-1:0] pck_data_s1;
  reg  [      LANES-1:0] pck_bit_s1;
  reg  [      LANES-1:0] pck_keep_s1;
  reg  [     BAUD_W-1:0] pck_bauds_s1;
  reg                    pck_found_s1;
  reg                    pck_miss_s1;
  reg                    pck_acq_fail_s1;
  reg                    pck_zone_err_s1;
  reg  [ OUS_ZONE_W-1:0] pck_zone_s1;

  // Stage 2 state
  reg                    pck_dropping_q;
  reg  [     PEND_W-1:0] pck_pend_q;

  wire                   pck_start;
  wire                   pck_end;
  wire [      CNT_W-1:0] pck_in_cnt;
  wire [      SLOTS-1:0] pck_slot_mask;
  wire [ SLOT_BUS_W-1:0] pck_slot_sample;
  wire [      SLOTS-1:0] pck_slot_bit;
  wire [        CNT_W:0] pck_total;
  wire                   pck_due;
  wire [      CNT_W-1:0] pck_left;
  wire [    MERGE_W-1:0] pck_merge_sample;
  wire [MERGE_LANES-1:0] pck_merge_bit;
  wire [      LANES-1:0] pck_residue_keep;
  wire [     BAUD_W-1:0] pck_bauds_sum;

  wire                   pck_sector_dropping;
  wire                   pck_pend_busy;
  wire                   pck_fifo_full;
  wire                   pck_hold;
  wire                   pck_due_write;
  wire                   pck_due_drop;
  wire                   pck_close_write;
  wire                   pck_close_defer;
  wire                   pck_overflow_event;
  wire                   pck_pend_write;
  wire                   pck_pend_room;
  wire                   pck_pend_add;
  wire                   pck_lost;
  wire                   pck_close_bad;
  wire                   pck_close_drop;

  wire                   pck_fifo_wr;
  wire [     BEAT_W-1:0] pck_fifo_data;
  wire [     SIDE_W-1:0] pck_fifo_side;
  wire [      FIFO_AW:0] pck_fifo_count;
  wire [     SIDE_W-1:0] pck_out_side;

  genvar lane;

  // Slots of this cycle, active beats only
  assign pck_start = sm_sf[OUS_SF_START];
  assign pck_end = sm_sf[OUS_SF_END];
  assign pck_in_cnt = sm_sf[OUS_SF_ACTIVE] ? sm_slot_cnt : {CNT_W{1'b0}};
  assign pck_slot_mask = ~({SLOTS{1'b1}} << pck_in_cnt);

  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_slot
      assign pck_slot_sample[lane*SAMPLE_W+:SAMPLE_W] =
          sm_slot_sample[lane*SAMPLE_W+:SAMPLE_W] & {SAMPLE_W{pck_slot_mask[lane]}};
    end
  endgenerate

  assign pck_slot_bit = sm_slot_bit & pck_slot_mask;

  // Merge behind the residue. The residue lanes above its count are kept at
  // zero, so an OR completes the merge.
  assign pck_merge_sample = ({{BEAT_W{1'b0}}, pck_slot_sample} << (pck_residue_cnt_q * SAMPLE_W)) |
      {{BEAT_W{1'b0}}, pck_residue_sample_q};
  assign pck_merge_bit = ({{LANES{1'b0}}, pck_slot_bit} << pck_residue_cnt_q) |
      {{LANES{1'b0}}, pck_residue_bit_q};

  assign pck_total = {1'b0, pck_residue_cnt_q} + {1'b0, pck_in_cnt};
  assign pck_due = (pck_total >= LANES_CNT);
  assign pck_left = pck_total[CNT_W-1:0] - LANES_CNT[CNT_W-1:0];
  assign pck_residue_keep = ~({LANES{1'b1}} << pck_residue_cnt_q);
  assign pck_bauds_sum = (pck_start ? {BAUD_W{1'b0}} : pck_bauds_q) +
      {{(BAUD_W - CNT_W) {1'b0}}, pck_in_cnt};

  // Residue and baud count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_residue_cnt_q    <= {CNT_W{1'b0}};
      pck_residue_sample_q <= {SLOT_BUS_W{1'b0}};
      pck_residue_bit_q    <= {SLOTS{1'b0}};
      pck_bauds_q          <= {BAUD_W{1'b0}};
    end else begin
      pck_bauds_q <= pck_bauds_sum;
      if (pck_end) begin
        pck_residue_cnt_q    <= {CNT_W{1'b0}};
        pck_residue_sample_q <= {SLOT_BUS_W{1'b0}};
        pck_residue_bit_q    <= {SLOTS{1'b0}};
      end else begin
        if (pck_due) begin
          pck_residue_cnt_q    <= pck_left;
          pck_residue_sample_q <= pck_merge_sample[MERGE_W-1:BEAT_W];
          pck_residue_bit_q    <= pck_merge_bit[MERGE_LANES-1:LANES];
        end else begin
          pck_residue_cnt_q    <= pck_total[CNT_W-1:0];
          pck_residue_sample_q <= pck_merge_sample[SLOT_BUS_W-1:0];
          pck_residue_bit_q    <= pck_merge_bit[SLOTS-1:0];
        end
      end
    end
  end

  // Stage 1 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_due_s1      <= 1'b0;
      pck_close_s1    <= 1'b0;
      pck_start_s1    <= 1'b0;
      pck_keep_s1     <= {LANES{1'b0}};
      pck_bauds_s1    <= {BAUD_W{1'b0}};
      pck_found_s1    <= 1'b0;
      pck_miss_s1     <= 1'b0;
      pck_acq_fail_s1 <= 1'b0;
      pck_zone_err_s1 <= 1'b0;
      pck_zone_s1     <= {OUS_ZONE_W{1'b0}};
    end else begin
      pck_due_s1      <= pck_due && !pck_end;
      pck_close_s1    <= pck_end;
      pck_start_s1    <= pck_start;
      pck_keep_s1     <= pck_end ? pck_residue_keep : {LANES{1'b1}};
      pck_bauds_s1    <= pck_bauds_sum;
      pck_found_s1    <= sm_sync_found;
      pck_miss_s1     <= sm_sync_miss;
      pck_acq_fail_s1 <= sec_acq_fail;
      pck_zone_err_s1 <= sm_sf[OUS_SF_ZERR];
      pck_zone_s1     <= sm_sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W];
    end
  end

  // Stage 1 payload, a close carries the residue
  always @(posedge clk) begin
    if (pck_end) begin
      pck_data_s1 <= {{SAMPLE_W{1'b0}}, pck_residue_sample_q};
      pck_bit_s1  <= {1'b0, pck_residue_bit_q};
    end else if (pck_due) begin
      pck_data_s1 <= pck_merge_sample[BEAT_W-1:0];
      pck_bit_s1  <= pck_merge_bit[LANES-1:0];
    end
  end

  // Stage 2 decision. A start beat clears the sector's drop state before
  // its own decision.
  assign pck_sector_dropping = pck_dropping_q && !pck_start_s1;
  assign pck_pend_busy = (pck_pend_q != {PEND_W{1'b0}});
  assign pck_fifo_full = (pck_fifo_count == FIFO_FULL);
  assign pck_hold = pck_pend_busy || pck_sector_dropping;

  assign pck_due_write = pck_due_s1 && !pck_hold && !pck_fifo_full;
  assign pck_due_drop = pck_due_s1 && (pck_hold || pck_fifo_full);
  assign pck_close_write = pck_close_s1 && !pck_hold && !pck_fifo_full;
  assign pck_close_defer = pck_close_s1 && (pck_hold || pck_fifo_full);
  assign pck_overflow_event = (pck_due_s1 || pck_close_s1) && !pck_hold && pck_fifo_full;

  assign pck_pend_write = pck_pend_busy && !pck_fifo_full;
  assign pck_pend_room = (pck_pend_q != PEND_MAX) || pck_pend_write;
  assign pck_pend_add = pck_close_defer && pck_pend_room;
  assign pck_lost = pck_close_defer && !pck_pend_room;

  assign pck_close_drop = pck_sector_dropping || pck_close_defer;
  assign pck_close_bad = pck_close_drop || pck_zone_err_s1 || pck_miss_s1 || pck_acq_fail_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_dropping_q <= 1'b0;
      pck_pend_q     <= {PEND_W{1'b0}};
    end else begin
      pck_dropping_q <= pck_sector_dropping || pck_due_drop;
      if (pck_pend_add && !pck_pend_write) begin
        pck_pend_q <= pck_pend_q + PEND_ONE;
      end else if (pck_pend_write && !pck_pend_add) begin
        pck_pend_q <= pck_pend_q - PEND_ONE;
      end
    end
  end

  // Zones of the pending closes. The queue head is read a cycle ahead, as
  // in the FIFO, and a zone written to the address being read is caught by
  // a bypass register.
  reg [PEND_W-1:0] pck_queue_wr_ptr_q;
  reg [PEND_W-1:0] pck_queue_rd_ptr_q;
  reg pck_queue_bypass_q;
  reg [OUS_ZONE_W-1:0] pck_queue_bypass_zone_q;
  wire [OUS_ZONE_W-1:0] pck_queue_ram_zone;
  wire [PEND_W-1:0] pck_queue_rd_addr = pck_pend_write ? pck_queue_rd_ptr_q + PEND_ONE : pck_queue_rd_ptr_q;
  wire pck_queue_bypass_hit = pck_pend_add && (pck_queue_wr_ptr_q == pck_queue_rd_addr);
  wire [OUS_ZONE_W-1:0] pck_pend_zone = pck_queue_bypass_q ? pck_queue_bypass_zone_q : pck_queue_ram_zone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_queue_wr_ptr_q <= {PEND_W{1'b0}};
      pck_queue_rd_ptr_q <= {PEND_W{1'b0}};
      pck_queue_bypass_q <= 1'b0;
    end else begin
      pck_queue_bypass_q <= pck_queue_bypass_hit;
      if (pck_pend_add) begin
        pck_queue_wr_ptr_q <= pck_queue_wr_ptr_q + PEND_ONE;
      end
      if (pck_pend_write) begin
        pck_queue_rd_ptr_q <= pck_queue_rd_ptr_q + PEND_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (pck_queue_bypass_hit) begin
      pck_queue_bypass_zone_q <= pck_zone_s1;
    end
  end

  ous_ram_1r1w #(
      .WIDTH (OUS_ZONE_W),
      .DEPTH (PEND_DEPTH),
      .ADDR_W(PEND_W)
  ) u_zone_ram (
      .clk    (clk),
      .wr_en  (pck_pend_add),
      .wr_addr(pck_queue_wr_ptr_q),
      .wr_data(pck_zone_s1),
      .rd_en  (1'b1),
      .rd_addr(pck_queue_rd_addr),
      .rd_data(pck_queue_ram_zone)
  );

  // FIFO write: a pending close, a due beat or a close. The side field
  // holds TLAST, the bad flag, the zone, TKEEP and the tentative bits.
  assign pck_fifo_wr = pck_pend_write || pck_due_write || pck_close_write;
  assign pck_fifo_data = pck_pend_write ? {BEAT_W{1'b0}} : pck_data_s1;
  assign pck_fifo_side = pck_pend_write ?
      {1'b1, 1'b1, pck_pend_zone, {LANES{1'b0}}, {LANES{1'b0}}} :
      {pck_close_s1, pck_close_s1 && pck_close_bad, pck_zone_s1, pck_keep_s1, pck_bit_s1};

  ous_pck_fifo #(
      .DATA_W(BEAT_W),
      .SIDE_W(SIDE_W),
      .ADDR_W(FIFO_AW)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .pck_wr_en   (pck_fifo_wr),
      .pck_wr_data (pck_fifo_data),
      .pck_wr_side (pck_fifo_side),
      .pck_count   (pck_fifo_count),
      .pck_rd_valid(axis_tvalid),
      .pck_rd_ready(axis_tready),
      .pck_rd_data (axis_tdata),
      .pck_rd_side (pck_out_side)
  );

  // The side bits come from RAM rows that reset does not clear, so they are
  // gated with TVALID to keep TLAST, TKEEP, TUSER and TDEST low in and out
  // of reset.
  assign axis_tlast = axis_tvalid & pck_out_side[SIDE_W-1];
  assign axis_tuser = {LANES + 1{axis_tvalid}} & {pck_out_side[SIDE_W-2], pck_out_side[LANES-1:0]};
  assign axis_tkeep = {LANES{axis_tvalid}} & pck_out_side[2*LANES-1:LANES];
  assign axis_tdest = {OUS_ZONE_W{axis_tvalid}} & pck_out_side[ZONE_LSB+:OUS_ZONE_W];

  // Events and close info to the register file
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_tlast_written <= 1'b0;
      pck_overflow      <= 1'b0;
      pck_close_lost    <= 1'b0;
      pck_close_valid   <= 1'b0;
      pck_close_info    <= {INFO_W{1'b0}};
    end else begin
      pck_tlast_written <= pck_pend_write || pck_close_write;
      pck_overflow      <= pck_overflow_event;
      pck_close_lost    <= pck_lost;
      pck_close_valid   <= pck_close_s1;
      if (pck_close_s1) begin
        pck_close_info[OUS_SI_BAUDS_LSB+:BAUD_W] <= pck_bauds_s1;
        pck_close_info[OUS_SI_BAD]               <= pck_close_bad;
        pck_close_info[OUS_SI_SYNC_FOUND]        <= pck_found_s1;
        pck_close_info[OUS_SI_SYNC_MISS]         <= pck_miss_s1;
        pck_close_info[OUS_SI_ACQ_FAIL]          <= pck_acq_fail_s1;
        pck_close_info[OUS_SI_ZONE_ERR]          <= pck_zone_err_s1;
        pck_close_info[OUS_SI_OVERFLOW]          <= pck_close_drop;
      end
    end
  end

endmodule
