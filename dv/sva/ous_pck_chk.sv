// Packer stream, FIFO, close accounting and sample conservation
module ous_pck_chk (
    clk,
    rst_n,
    sm_slot_cnt,
    sm_slot_sample,
    sm_slot_bit,
    sm_sf,
    axis_tvalid,
    axis_tready,
    axis_tdata,
    axis_tuser,
    axis_tkeep,
    axis_tlast,
    axis_tdest,
    pck_start_s1,
    pck_due_s1,
    pck_close_s1,
    pck_keep_s1,
    pck_dropping_q,
    pck_pend_q,
    pck_fifo_count,
    pck_fifo_wr,
    pck_fifo_side,
    pck_due_write,
    pck_due_drop,
    pck_close_write,
    pck_close_defer,
    pck_pend_write,
    pck_pend_add,
    pck_lost,
    pck_close_valid,
    pck_close_info
);

  // The shared includes name every width of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = OUS_LANES;
  parameter integer SAMPLE_W = OUS_STREAM_W;
  parameter integer FIFO_AW = OUS_FIFO_AW;
  parameter integer PEND_W = OUS_PEND_W;

  localparam integer CNT_W = $clog2(LANES);
  localparam integer SLOTS = LANES - 1;
  localparam integer BEAT_W = LANES * SAMPLE_W;
  localparam integer SIDE_W = 2 * LANES + OUS_ZONE_W + 2;
  localparam [FIFO_AW:0] FULL = 1 << FIFO_AW;
  localparam [PEND_W-1:0] PEND_MAX = {PEND_W{1'b1}};
  localparam [PEND_W-1:0] PEND_BELOW_MAX = PEND_MAX - 1'b1;
  localparam integer UNIT = 1;
  localparam [PEND_W-1:0] PEND_ONE = UNIT[PEND_W-1:0];
  localparam integer DRAIN = (1 << FIFO_AW) + (1 << PEND_W) + 4;
  localparam integer BAUD_W = 16;

  input logic clk;
  // The reset only clears the scoreboard and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [CNT_W-1:0] sm_slot_cnt;
  input logic [SLOTS*SAMPLE_W-1:0] sm_slot_sample;
  input logic [SLOTS-1:0] sm_slot_bit;
  input logic [OUS_SF_W-1:0] sm_sf;
  input logic axis_tvalid;
  input logic axis_tready;
  input logic [BEAT_W-1:0] axis_tdata;
  input logic [LANES:0] axis_tuser;
  input logic [LANES-1:0] axis_tkeep;
  input logic axis_tlast;
  input logic [OUS_ZONE_W-1:0] axis_tdest;
  input logic pck_start_s1;
  input logic pck_due_s1;
  input logic pck_close_s1;
  input logic [LANES-1:0] pck_keep_s1;
  input logic pck_dropping_q;
  input logic [PEND_W-1:0] pck_pend_q;
  input logic [FIFO_AW:0] pck_fifo_count;
  input logic pck_fifo_wr;
  input logic [SIDE_W-1:0] pck_fifo_side;
  input logic pck_due_write;
  input logic pck_due_drop;
  input logic pck_close_write;
  input logic pck_close_defer;
  input logic pck_pend_write;
  input logic pck_pend_add;
  input logic pck_lost;
  input logic pck_close_valid;
  // Only the baud count of the close info is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [21:0] pck_close_info;
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [LANES:0]        user;
    logic [LANES-1:0]      keep;
    logic                  last;
    logic [OUS_ZONE_W-1:0] dest;
  } beat_t;

  // Samples that entered and are not yet packed, each with its zone, and
  // the beats the FIFO must deliver, built from those samples. Closes keep
  // the zone of their end beat until they are written.
  logic [OUS_ZONE_W+SAMPLE_W:0] in_q[$];
  beat_t out_q[$];
  logic [BAUD_W-1:0] size_q[$];
  logic [OUS_ZONE_W-1:0] close_zone_q[$];
  logic [OUS_ZONE_W-1:0] pend_zone_q[$];
  logic zone_bad;

  logic [31:0] closes_in;
  logic [31:0] tlast_written;
  logic [31:0] closes_lost;
  logic [31:0] tlast_out;
  logic [31:0] idle_run;
  logic [BAUD_W-1:0] sector_size;
  logic bauds_bad;
  logic sector_dropped;
  logic pack_bad;
  logic out_bad;
  logic bad_flag_missing;

  logic [CNT_W-1:0] active_cnt;
  logic [LANES-1:0] keep_mask_bits;
  logic [BEAT_W-1:0] keep_mask_data;

  assign active_cnt = sm_sf[OUS_SF_ACTIVE] ? sm_slot_cnt : '0;

  always_comb begin
    keep_mask_bits = axis_tkeep;
    for (int k = 0; k < LANES; k++) begin
      keep_mask_data[k*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{axis_tkeep[k]}};
    end
  end

  function automatic beat_t take_beat(int lanes_taken, logic last);
    beat_t b;
    b = '0;
    b.last = last;
    if (lanes_taken > 0) b.dest = in_q[0][SAMPLE_W+1+:OUS_ZONE_W];
    for (int k = 0; k < lanes_taken; k++) begin
      b.data[k*SAMPLE_W+:SAMPLE_W] = in_q[k][SAMPLE_W-1:0];
      b.user[k] = in_q[k][SAMPLE_W];
      b.keep[k] = 1'b1;
    end
    return b;
  endfunction

  // Every sample of a beat comes from the sector of its first one
  function automatic logic zone_mixed(int lanes_taken, logic [OUS_ZONE_W-1:0] zone);
    for (int k = 0; k < lanes_taken; k++) begin
      if (in_q[k][SAMPLE_W+1+:OUS_ZONE_W] != zone) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Scoreboard, in the order of one edge: deliver, decide, then take in
  always @(posedge clk or negedge rst_n) begin
    beat_t expected;
    beat_t got;
    int r;
    logic [OUS_ZONE_W-1:0] close_zone;
    logic pend_push;
    if (!rst_n) begin
      in_q.delete();
      out_q.delete();
      size_q.delete();
      close_zone_q.delete();
      pend_zone_q.delete();
      zone_bad <= 1'b0;
      tlast_out <= '0;
      idle_run <= '0;
      sector_size <= '0;
      bauds_bad <= 1'b0;
      closes_in <= '0;
      tlast_written <= '0;
      closes_lost <= '0;
      sector_dropped <= 1'b0;
      pack_bad <= 1'b0;
      out_bad <= 1'b0;
      bad_flag_missing <= 1'b0;
    end else begin
      pack_bad <= 1'b0;
      out_bad <= 1'b0;
      bad_flag_missing <= 1'b0;
      bauds_bad <= 1'b0;
      zone_bad <= 1'b0;
      pend_push  = 1'b0;
      close_zone = '0;

      // Close info against the sample count of its sector
      if (pck_close_valid) begin
        if (size_q.size() == 0 || pck_close_info[BAUD_W-1:0] != size_q.pop_front()) begin
          bauds_bad <= 1'b1;
        end
      end
      if (sm_sf[OUS_SF_END]) begin
        size_q.push_back(sm_sf[OUS_SF_START] ? '0 : sector_size);
      end
      if (sm_sf[OUS_SF_START]) sector_size <= BAUD_W'(active_cnt);
      else sector_size <= sector_size + BAUD_W'(active_cnt);

      // Quiet input with TREADY high
      if (axis_tready && sm_sf == '0) idle_run <= idle_run + 1;
      else idle_run <= '0;
      if (axis_tvalid && axis_tready && axis_tlast) tlast_out <= tlast_out + 1;

      // Delivery in write order
      if (axis_tvalid && axis_tready) begin
        got = '{
            data: axis_tdata,
            user: axis_tuser,
            keep: axis_tkeep,
            last: axis_tlast,
            dest: axis_tdest
        };
        if (out_q.size() == 0) begin
          out_bad <= 1'b1;
        end else begin
          expected = out_q.pop_front();
          if (got !== expected) out_bad <= 1'b1;
        end
      end

      // Every due beat takes the next LANES samples, every close the rest
      if (pck_due_s1) begin
        if (in_q.size() < LANES) begin
          pack_bad <= 1'b1;
        end else begin
          expected = take_beat(LANES, 1'b0);
          if (zone_mixed(LANES, expected.dest)) zone_bad <= 1'b1;
          for (int k = 0; k < LANES; k++) void'(in_q.pop_front());
          if (pck_due_write) out_q.push_back(expected);
        end
      end
      if (pck_close_s1) begin
        r = $countones(pck_keep_s1);
        if (close_zone_q.size() == 0) zone_bad <= 1'b1;
        else close_zone = close_zone_q.pop_front();
        pend_push = pck_pend_add;
        if (in_q.size() != r) begin
          pack_bad <= 1'b1;
        end else begin
          expected = take_beat(r, 1'b1);
          if (zone_mixed(r, close_zone)) zone_bad <= 1'b1;
          expected.dest = close_zone;
          in_q.delete();
          if (pck_close_write) begin
            expected.user[LANES] = pck_fifo_side[SIDE_W-2];
            if ((sector_dropped && !pck_start_s1) && !pck_fifo_side[SIDE_W-2]) begin
              bad_flag_missing <= 1'b1;
            end
            out_q.push_back(expected);
          end
        end
      end
      if (pck_pend_write) begin
        expected = '0;
        expected.last = 1'b1;
        expected.user[LANES] = 1'b1;
        if (pend_zone_q.size() == 0) zone_bad <= 1'b1;
        else expected.dest = pend_zone_q.pop_front();
        out_q.push_back(expected);
      end
      if (pend_push) pend_zone_q.push_back(close_zone);

      // Drop state of the sector at the write decision
      if (pck_due_drop || pck_close_defer) sector_dropped <= 1'b1;
      else if (pck_start_s1) sector_dropped <= 1'b0;

      // Samples of this cycle, active beats only
      if (sm_sf[OUS_SF_ACTIVE]) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (j < sm_slot_cnt)
            in_q.push_back({
                           sm_sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W],
                           sm_slot_bit[j],
                           sm_slot_sample[j*SAMPLE_W+:SAMPLE_W]
                           });
        end
      end

      // Close accounting
      if (sm_sf[OUS_SF_END]) closes_in <= closes_in + 1;
      if (sm_sf[OUS_SF_END]) close_zone_q.push_back(sm_sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W]);
      if (pck_fifo_wr && pck_fifo_side[SIDE_W-1]) tlast_written <= tlast_written + 1;
      if (pck_lost) closes_lost <= closes_lost + 1;
    end
  end

  // Stream handshake
  a_tvalid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(axis_tvalid));

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid && !axis_tready |=> axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid && !axis_tready |=> $stable(
      axis_tdata
  ) && $stable(
      axis_tuser
  ) && $stable(
      axis_tkeep
  ) && $stable(
      axis_tlast
  ) && $stable(
      axis_tdest
  ));

  // Beat format
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axis_tvalid |-> ((axis_tkeep + 1'b1) & axis_tkeep) == '0);

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid && !axis_tlast |-> &axis_tkeep);

  a_lanes_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axis_tvalid |-> (axis_tdata & ~keep_mask_data) == '0 &&
      (axis_tuser[LANES-1:0] & ~keep_mask_bits) == '0);

  a_bad_on_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid && !axis_tlast |-> !axis_tuser[LANES]);

  // FIFO
  a_fifo_not_written_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_fifo_wr |-> pck_fifo_count < FULL);

  a_fifo_not_read_empty :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axis_tvalid |-> pck_fifo_count != 0);

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_fifo_count <= FULL);

  a_one_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(
      {pck_due_write, pck_close_write, pck_pend_write}
  ));

  // Drops only under the overflow and pending rules
  a_drop_rule :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pck_due_drop || pck_close_defer |->
      pck_pend_q != '0 || (pck_dropping_q && !pck_start_s1) || pck_fifo_count == FULL);

  // Pending closes saturate and never wrap
  a_pend_top :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pck_pend_q == PEND_MAX |=> pck_pend_q >= PEND_BELOW_MAX);

  a_pend_bottom :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_pend_q == '0 |=> pck_pend_q <= PEND_ONE);

  a_pend_lost_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_lost |-> pck_pend_q == PEND_MAX);

  // Every close seen is written, pending or lost
  a_close_account :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      closes_in == tlast_written + 32'(pck_pend_q) + closes_lost + 32'(pck_close_s1));

  a_close_bauds :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !bauds_bad);

  // No TLAST without a close, and a quiet input drains everything
  a_tlast_from_close :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axis_tvalid && axis_tlast |-> tlast_out + closes_lost < closes_in);

  a_drain :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      idle_run >= DRAIN |-> !axis_tvalid && tlast_out + closes_lost == closes_in);

  // Conservation and order of samples
  a_pack_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !pack_bad);

  a_stream_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !out_bad);

  // Each beat carries the zone of its sector, pending closes included
  a_zone :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !zone_bad);

  a_drop_marked_bad :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !bad_flag_missing);

  // A drop for any reason drops the rest of its sector
  a_drop_rest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sector_dropped && !pck_start_s1 |-> !pck_due_write && !pck_close_write);

  c_overflow :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_due_drop && pck_pend_q == '0);
  c_pending :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_pend_add && pck_pend_q != '0);
  c_lost :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) pck_lost);

endmodule

bind ous_pck ous_pck_chk #(
    .LANES   (LANES),
    .SAMPLE_W(SAMPLE_W),
    .FIFO_AW (FIFO_AW),
    .PEND_W  (PEND_W)
) u_pck_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sm_slot_cnt    (sm_slot_cnt),
    .sm_slot_sample (sm_slot_sample),
    .sm_slot_bit    (sm_slot_bit),
    .sm_sf          (sm_sf),
    .axis_tvalid    (axis_tvalid),
    .axis_tready    (axis_tready),
    .axis_tdata     (axis_tdata),
    .axis_tuser     (axis_tuser),
    .axis_tkeep     (axis_tkeep),
    .axis_tlast     (axis_tlast),
    .axis_tdest     (axis_tdest),
    .pck_start_s1   (pck_start_s1),
    .pck_due_s1     (pck_due_s1),
    .pck_close_s1   (pck_close_s1),
    .pck_keep_s1    (pck_keep_s1),
    .pck_dropping_q (pck_dropping_q),
    .pck_pend_q     (pck_pend_q),
    .pck_fifo_count (pck_fifo_count),
    .pck_fifo_wr    (pck_fifo_wr),
    .pck_fifo_side  (pck_fifo_side),
    .pck_due_write  (pck_due_write),
    .pck_due_drop   (pck_due_drop),
    .pck_close_write(pck_close_write),
    .pck_close_defer(pck_close_defer),
    .pck_pend_write (pck_pend_write),
    .pck_pend_add   (pck_pend_add),
    .pck_lost       (pck_lost),
    .pck_close_valid(pck_close_valid),
    .pck_close_info (pck_close_info)
);
