// Conservation and order of the packer at four lanes
//
// The packer never looks at sample values, so we let the solver pick one
// sample (A), watch it and the sample after it (B), and leave every other
// sample 0. It also picks one sector whose samples we count. Every check
// then covers any sample and any sector the solver can choose.
module pck_formal (
    input logic       clk,
    input logic [1:0] in_kind,
    input logic [3:0] in_zone,
    input logic [1:0] in_cnt,
    input logic       in_found,
    input logic       in_miss,
    input logic       in_acq_fail,
    input logic       tready,
    input logic       pick_sample,
    input logic [1:0] pick_slot,
    input logic       pick_sector
);

  localparam int LANES = 4;
  localparam int SLOTS = LANES - 1;
  localparam int FIFO_AW = 1;
  localparam int PEND_W = 1;
  localparam int SAMPLE_W = 2;
  localparam int COUNT_W = 6;
  localparam int SIZE_W = 16;
  localparam int INFLIGHT = (1 << FIFO_AW) + (1 << PEND_W) + 2;
  localparam int DRAIN = (1 << FIFO_AW) + (1 << PEND_W) + 4;
  localparam logic [1:0] MARK_A = 2'd1;
  localparam logic [1:0] MARK_B = 2'd2;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // Sector flags as the sync-mark unit gives them. A closed stream may
  // start a sector or take a zone-error beat, an open one gets active
  // beats until its end beat. Each sector keeps the zone picked at its
  // start.
  logic open_q;
  logic [3:0] zone_q;
  logic [3:0] zone;
  logic start;
  logic active;
  logic finish;
  logic zone_err;
  logic [1:0] cnt;

  always_comb begin
    start = 1'b0;
    active = 1'b0;
    finish = 1'b0;
    zone_err = 1'b0;
    if (!open_q) begin
      start = (in_kind == 2'd1) || (in_kind == 2'd2);
      active = (in_kind == 2'd1);
      finish = (in_kind == 2'd2);
      zone_err = (in_kind == 2'd2);
    end else begin
      active = !in_kind[0];
      finish = in_kind[0];
    end
    cnt  = active ? in_cnt : 2'd0;
    zone = open_q ? zone_q : in_zone;
  end

  // A is marked once, in the slot the solver picks. B is the next sample,
  // in the same cycle or in the next cycle that has samples. Only A has its
  // tentative bit set.
  logic a_marked;
  logic b_marked;
  logic ab_same;
  logic a_now;
  logic b_now;
  logic [1:0] b_slot;
  logic [SLOTS*SAMPLE_W-1:0] slot_sample;
  logic [SLOTS-1:0] slot_bit;

  always_comb begin
    a_now  = !a_marked && pick_sample && (pick_slot < cnt);
    b_now  = 1'b0;
    b_slot = 2'd0;
    if (a_now && (pick_slot + 2'd1 < cnt) && (pick_slot != 2'd3)) begin
      b_now  = 1'b1;
      b_slot = pick_slot + 2'd1;
    end else if (a_marked && !b_marked && cnt != 2'd0) begin
      b_now = 1'b1;
    end
    for (int j = 0; j < SLOTS; j++) begin
      slot_sample[j*SAMPLE_W+:SAMPLE_W] = 2'd0;
      if (a_now && pick_slot == j) slot_sample[j*SAMPLE_W+:SAMPLE_W] = MARK_A;
      if (b_now && b_slot == j) slot_sample[j*SAMPLE_W+:SAMPLE_W] = MARK_B;
      slot_bit[j] = a_now && (pick_slot == j);
    end
  end

  logic axis_tvalid;
  logic [LANES*SAMPLE_W-1:0] axis_tdata;
  logic [LANES:0] axis_tuser;
  logic [LANES-1:0] axis_tkeep;
  logic axis_tlast;
  logic [3:0] axis_tdest;
  logic pck_tlast_written;
  logic pck_overflow;
  logic pck_close_lost;
  logic pck_close_valid;
  logic [21:0] pck_close_info;

  ous_pck #(
      .LANES   (LANES),
      .SAMPLE_W(SAMPLE_W),
      .FIFO_AW (FIFO_AW),
      .PEND_W  (PEND_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sm_slot_cnt      (cnt),
      .sm_slot_sample   (slot_sample),
      .sm_slot_bit      (slot_bit),
      .sm_sf            ({zone, zone_err, active, finish, start}),
      .sm_sync_found    (finish && in_found),
      .sm_sync_miss     (finish && in_miss),
      .sec_acq_fail     (finish && in_acq_fail),
      .axis_tvalid      (axis_tvalid),
      .axis_tready      (tready),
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

  // Input side. A sector is numbered by the closes before it.
  logic [COUNT_W-1:0] closes_in;
  logic [COUNT_W-1:0] a_sector;
  logic [COUNT_W-1:0] b_sector;
  logic watch_marked;
  logic watch_out;
  logic watch_info;
  logic watch_open;
  logic watch_closed;
  logic [COUNT_W-1:0] watch_sector;
  logic [SIZE_W-1:0] watch_size;
  logic [3:0] watch_zone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      a_marked <= 1'b0;
      b_marked <= 1'b0;
      closes_in <= '0;
      watch_marked <= 1'b0;
      watch_open <= 1'b0;
      watch_closed <= 1'b0;
      watch_size <= '0;
    end else begin
      open_q <= (open_q || start) && !finish;
      zone_q <= zone;
      if (a_now) begin
        a_marked <= 1'b1;
        a_sector <= closes_in;
      end
      if (b_now) begin
        b_marked <= 1'b1;
        b_sector <= closes_in;
      end
      if (a_now) ab_same <= 1'b1;
      else if (a_marked && !b_marked && finish) ab_same <= 1'b0;
      if (start && !watch_marked && pick_sector) begin
        watch_marked <= 1'b1;
        watch_open   <= !finish;
        watch_closed <= finish;
        watch_sector <= closes_in;
        watch_size   <= SIZE_W'(cnt);
        watch_zone   <= zone;
      end else if (watch_open) begin
        watch_size <= watch_size + SIZE_W'(cnt);
        if (finish) begin
          watch_open   <= 1'b0;
          watch_closed <= 1'b1;
        end
      end
      if (finish) closes_in <= closes_in + 1'b1;
    end
  end

  // Output side
  logic [COUNT_W-1:0] tlast_out;
  logic [SIZE_W-1:0] out_count;
  logic [COUNT_W-1:0] lost_count;
  logic [COUNT_W-1:0] closes_info;
  logic lost_seen;
  logic overflow_seen;
  logic a_done;
  logic b_done;
  logic [5:0] idle_run;
  logic prev_stall;
  logic [LANES*SAMPLE_W-1:0] prev_data;
  logic [LANES:0] prev_user;
  logic [LANES-1:0] prev_keep;
  logic prev_last;
  logic [3:0] prev_dest;

  // A sector whose first drop was behind a pending close. Its later beats
  // are the ones that would open a hole if they were written.
  logic pend_drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pend_drop_q <= 1'b0;
    else if (dut.pck_due_drop && dut.pck_pend_busy && !dut.pck_sector_dropping) pend_drop_q <= 1'b1;
    else if (dut.pck_start_s1) pend_drop_q <= 1'b0;
  end

  // Lane walk of the beat on the port
  logic [SAMPLE_W-1:0] lane_sample;
  logic walk_a;
  logic walk_b;
  logic [SIZE_W-1:0] walk_count;
  logic order_ok;
  logic hole_ok;
  logic frame_ok;
  logic bit_ok;
  logic keep_ok;
  logic zero_ok;

  always_comb begin
    walk_a = a_done;
    walk_b = b_done;
    walk_count = out_count;
    order_ok = 1'b1;
    hole_ok = 1'b1;
    frame_ok = 1'b1;
    bit_ok = 1'b1;
    zero_ok = 1'b1;
    keep_ok = ((axis_tkeep + 1'b1) & axis_tkeep) == '0;
    for (int k = 0; k < LANES; k++) begin
      lane_sample = axis_tdata[k*SAMPLE_W+:SAMPLE_W];
      if (axis_tkeep[k]) begin
        walk_count = walk_count + 1'b1;
        if (lane_sample == MARK_A) begin
          if (walk_a || walk_b) order_ok = 1'b0;
          if (!lost_seen && tlast_out != a_sector) frame_ok = 1'b0;
          walk_a = 1'b1;
        end
        if (lane_sample == MARK_B) begin
          if (walk_b) order_ok = 1'b0;
          if (ab_same && !walk_a) hole_ok = 1'b0;
          if (!lost_seen && tlast_out != b_sector) frame_ok = 1'b0;
          walk_b = 1'b1;
        end
        if (lane_sample == 2'd3) order_ok = 1'b0;
        if (axis_tuser[k] != (lane_sample == MARK_A)) bit_ok = 1'b0;
      end else if (lane_sample != '0 || axis_tuser[k]) begin
        zero_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlast_out <= '0;
      out_count <= '0;
      lost_count <= '0;
      closes_info <= '0;
      lost_seen <= 1'b0;
      overflow_seen <= 1'b0;
      watch_out <= 1'b0;
      watch_info <= 1'b0;
      a_done <= 1'b0;
      b_done <= 1'b0;
      idle_run <= '0;
      prev_stall <= 1'b0;
    end else begin
      if (pck_close_lost) begin
        lost_seen  <= 1'b1;
        lost_count <= lost_count + 1'b1;
      end
      if (pck_overflow) overflow_seen <= 1'b1;
      if (pck_close_valid) closes_info <= closes_info + 1'b1;
      if (pck_close_valid && watch_marked && closes_info == watch_sector) watch_info <= 1'b1;
      if (axis_tvalid && tready && axis_tlast && watch_marked && tlast_out == watch_sector) begin
        watch_out <= 1'b1;
      end
      if (axis_tvalid && tready) begin
        a_done <= walk_a;
        b_done <= walk_b;
        if (axis_tlast) begin
          tlast_out <= tlast_out + 1'b1;
          out_count <= '0;
        end else begin
          out_count <= walk_count;
        end
      end
      if (tready && !start && !active && !finish) begin
        if (idle_run != 6'h3f) idle_run <= idle_run + 1'b1;
      end else begin
        idle_run <= '0;
      end
      prev_stall <= axis_tvalid && !tready;
      prev_data  <= axis_tdata;
      prev_user  <= axis_tuser;
      prev_keep  <= axis_tkeep;
      prev_last  <= axis_tlast;
      prev_dest  <= axis_tdest;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef PCK_ORDER
      // Handshake and beat format
      if (prev_stall) begin
        assert (axis_tvalid);
        assert (axis_tdata == prev_data && axis_tuser == prev_user);
        assert (axis_tkeep == prev_keep && axis_tlast == prev_last);
        assert (axis_tdest == prev_dest);
      end
      if (axis_tvalid) begin
        assert (keep_ok);
        assert (zero_ok);
        assert (axis_tlast || (&axis_tkeep && !axis_tuser[LANES]));
      end

      // A and B leave once each, in order, with their tentative bits
      if (axis_tvalid) begin
        assert (order_ok);
        assert (bit_ok);
      end

      // A sector that lost A keeps none of the samples after it
      if (axis_tvalid) assert (hole_ok);
`endif

`ifdef PCK_FRAME
      // A and B leave inside their own sector, and every beat of the
      // watched sector, its close included, carries that sector's zone
      if (axis_tvalid) assert (frame_ok);
      if (axis_tvalid && !lost_seen && watch_marked && tlast_out == watch_sector) begin
        assert (axis_tdest == watch_zone);
      end
`endif

`ifdef PCK_SIZE
      // The watched sector comes out whole, or short and marked bad after
      // an overflow, and its close info counts its samples
      if (axis_tvalid && axis_tlast && !lost_seen && watch_marked && !watch_out &&
          tlast_out == watch_sector) begin
        assert (watch_closed);
        if (walk_count != watch_size) begin
          assert (axis_tuser[LANES]);
          assert (overflow_seen);
        end
      end
      if (pck_close_valid && watch_marked && !watch_info && closes_info == watch_sector) begin
        assert (watch_closed && pck_close_info[15:0] == watch_size);
      end
`endif

`ifdef PCK_COVER
      // The cases the bounded tasks must reach
      cover (pck_overflow);
      cover (pck_close_lost);
      cover (axis_tvalid && tready && walk_a && !a_done && lost_seen);
      cover (axis_tvalid && tready && axis_tlast && axis_tuser[LANES] && watch_marked &&
             tlast_out == watch_sector && walk_count != watch_size);
      cover (idle_run >= DRAIN && lost_seen);
      cover (pend_drop_q && !dut.pck_start_s1 && dut.pck_due_s1 && !dut.pck_pend_busy &&
             !dut.pck_fifo_full);
`endif

`ifdef PCK_DRAIN
      // Quiet input and TREADY high drain everything. Every close is
      // delivered or counted as lost, and no TLAST is made up.
      if (axis_tvalid && axis_tlast) begin
        assert (COUNT_W'(closes_in - tlast_out - lost_count) != '0);
        assert (COUNT_W'(closes_in - tlast_out - lost_count) <= INFLIGHT);
      end
      if (idle_run >= DRAIN) begin
        assert (!axis_tvalid);
        assert (tlast_out + lost_count == closes_in);
      end
`endif
    end
  end

endmodule
