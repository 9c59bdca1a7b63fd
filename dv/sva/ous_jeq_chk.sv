// Joint equalizer bus, delay and joint samples
module ous_jeq_chk (
    clk,
    rst_n,
    itp_slot_cnt,
    itp_slot_data,
    itp_slot_lane,
    itp_slot_mu,
    itp_bidx,
    itp_sidx,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold,
    lad_sf,
    cfg_jeq_taps,
    jeq_slot_cnt,
    jeq_slot_data,
    jeq_slot_lane,
    jeq_slot_mu,
    jeq_bidx,
    jeq_sidx,
    jeq_epoch,
    jeq_track,
    jeq_sf,
    jeq_hold
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer READERS = 2;
  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer READER_TAPS_W = OUS_JEQ_TAPS * OUS_JEQ_TAP_W;
  localparam integer TAPS_W = READERS * READER_TAPS_W;
  localparam integer LAT = OUS_LAT_JEQ;
  localparam integer REACH = OUS_JEQ_TAPS / 2;
  localparam integer SEQ_LEN = OUS_SLOTS + 2 * REACH;
  localparam integer ROUND_HALF = 1 << (OUS_JEQ_SHIFT - 1);
  localparam integer Y_MAX = (1 << (OUS_ITP_W - 1)) - 1;
  localparam integer Y_MIN = -(1 << (OUS_ITP_W - 1));

  input logic clk;
  // The reset only clears the history and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [READERS*SLOT_BUS_W-1:0] itp_slot_data;
  input logic [LANE_BUS_W-1:0] itp_slot_lane;
  input logic [MU_BUS_W-1:0] itp_slot_mu;
  input logic [OUS_BIDX_W-1:0] itp_bidx;
  input logic [OUS_SIDX_W-1:0] itp_sidx;
  input logic [OUS_EPOCH_W-1:0] itp_epoch;
  input logic itp_track;
  input logic [OUS_SF_W-1:0] itp_sf;
  input logic itp_hold;
  input logic [OUS_SF_W-1:0] lad_sf;
  input logic [TAPS_W-1:0] cfg_jeq_taps;
  input logic [OUS_CNT_W-1:0] jeq_slot_cnt;
  input logic [SLOT_BUS_W-1:0] jeq_slot_data;
  input logic [LANE_BUS_W-1:0] jeq_slot_lane;
  input logic [MU_BUS_W-1:0] jeq_slot_mu;
  input logic [OUS_BIDX_W-1:0] jeq_bidx;
  input logic [OUS_SIDX_W-1:0] jeq_sidx;
  input logic [OUS_EPOCH_W-1:0] jeq_epoch;
  input logic jeq_track;
  input logic [OUS_SF_W-1:0] jeq_sf;
  input logic jeq_hold;

  // Guards, so that $past never reaches back past the reset
  logic settled;
  logic ahead_settled;

  ous_chk_settle #(
      .DEPTH(LAT)
  ) u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  ous_chk_settle #(
      .DEPTH(OUS_LAT_ITP)
  ) u_ahead_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(ahead_settled)
  );

  // Bus fields three cycles behind the slots
  a_count_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_slot_cnt == $past(itp_slot_cnt, LAT));

  a_slot_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_slot_lane == $past(itp_slot_lane, LAT) &&
      jeq_slot_mu == $past(itp_slot_mu, LAT));

  a_index_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_bidx == $past(itp_bidx, LAT) && jeq_sidx == $past(itp_sidx, LAT));

  a_flag_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_sf == $past(itp_sf, LAT) && jeq_epoch == $past(itp_epoch, LAT) &&
      jeq_track == $past(itp_track, LAT));

  a_hold_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_hold == $past(itp_hold, LAT));

  // The taps are loaded one cycle ahead of the start beat from lad_sf, which
  // is only right while lad_sf leads the slots by the interpolator latency.
  a_lookahead :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ahead_settled |-> itp_sf == $past(lad_sf, OUS_LAT_ITP));

  // Counts and empty slots
  logic empty_ok;

  always_comb begin
    empty_ok = 1'b1;
    for (int s = 0; s < OUS_SLOTS; s++) begin
      if (s >= int'(jeq_slot_cnt)) begin
        if (jeq_slot_data[s*OUS_ITP_W+:OUS_ITP_W] != '0) empty_ok = 1'b0;
        if (jeq_slot_lane[s*OUS_LANE_W+:OUS_LANE_W] != '0) empty_ok = 1'b0;
        if (jeq_slot_mu[s*OUS_MU_W+:OUS_MU_W] != '0) empty_ok = 1'b0;
      end
    end
  end

  a_empty_slots :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) empty_ok);

  a_idle_beat :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !jeq_sf[OUS_SF_ACTIVE] |-> jeq_slot_cnt == '0 && jeq_slot_data == '0);

  a_two_bauds :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      jeq_sf[OUS_SF_ACTIVE] |-> jeq_slot_cnt >= 3'd2);

  // Sector history and taps, as seen by the beat on the input
  logic in_start;
  logic [TAPS_W-1:0] taps;
  int history[READERS][2];
  int beat_history[READERS][2];
  logic [OUS_CNT_W-1:0] beat_cnt;
  logic beat_active;
  logic [READERS*SLOT_BUS_W-1:0] beat_data;

  assign in_start = itp_sf[OUS_SF_START] && !itp_sf[OUS_SF_ZERR];

  function automatic int slot_sample(input logic [READERS*SLOT_BUS_W-1:0] bus, input int reader,
                                     input int slot);
    return int'($signed(bus[reader*SLOT_BUS_W+slot*OUS_ITP_W+:OUS_ITP_W]));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps <= '0;
      beat_cnt <= '0;
      beat_active <= 1'b0;
      beat_data <= '0;
      for (int r = 0; r < READERS; r++) begin
        history[r] <= '{0, 0};
        beat_history[r] <= '{0, 0};
      end
    end else begin
      if (in_start) taps <= cfg_jeq_taps;
      beat_cnt <= itp_slot_cnt;
      beat_active <= itp_sf[OUS_SF_ACTIVE];
      beat_data <= itp_slot_data;
      for (int r = 0; r < READERS; r++) begin
        int run[OUS_SLOTS+2];
        run[0] = in_start ? 0 : history[r][0];
        run[1] = in_start ? 0 : history[r][1];
        for (int s = 0; s < OUS_SLOTS; s++) run[s+2] = slot_sample(itp_slot_data, r, s);
        beat_history[r] <= '{run[0], run[1]};
        history[r] <= '{run[int'(itp_slot_cnt)], run[int'(itp_slot_cnt)+1]};
      end
    end
  end

  // Joint samples of the held beat, once the next beat is on the input. The
  // next beat lends its first two bauds only when it is in the same sector.
  logic [SLOT_BUS_W-1:0] joint;
  logic next_in_sector;
  logic clamped;

  assign next_in_sector = itp_sf[OUS_SF_ACTIVE] && !in_start;

  always_comb begin
    int seq[READERS][SEQ_LEN];
    int acc;
    int y;
    acc     = 0;
    y       = 0;
    joint   = '0;
    clamped = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      for (int i = 0; i < SEQ_LEN; i++) seq[r][i] = 0;
      seq[r][0] = beat_history[r][0];
      seq[r][1] = beat_history[r][1];
      for (int s = 0; s < OUS_SLOTS; s++) begin
        if (s < int'(beat_cnt)) seq[r][s+REACH] = slot_sample(beat_data, r, s);
      end
      for (int j = 0; j < REACH; j++) begin
        if (next_in_sector && j < int'(itp_slot_cnt))
          seq[r][int'(beat_cnt)+REACH+j] = slot_sample(itp_slot_data, r, j);
      end
    end
    for (int s = 0; s < OUS_SLOTS; s++) begin
      if (beat_active && s < int'(beat_cnt)) begin
        acc = 0;
        for (int r = 0; r < READERS; r++) begin
          for (int m = -REACH; m <= REACH; m++) begin
            acc += int'($signed(taps[r*READER_TAPS_W+(m+REACH)*OUS_JEQ_TAP_W+:OUS_JEQ_TAP_W])) *
                seq[r][s+REACH-m];
          end
        end
        y = (acc + ROUND_HALF) >>> OUS_JEQ_SHIFT;
        if (y > Y_MAX || y < Y_MIN) clamped = 1'b1;
        if (y > Y_MAX) y = Y_MAX;
        if (y < Y_MIN) y = Y_MIN;
        joint[s*OUS_ITP_W+:OUS_ITP_W] = OUS_ITP_W'(y);
      end
    end
  end

  a_joint_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> jeq_slot_data == $past(joint, LAT - 1));

  c_seven_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) jeq_slot_cnt == 3'd7);
  c_two_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      jeq_sf[OUS_SF_ACTIVE] && jeq_slot_cnt == 3'd2);
  c_clamp :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) clamped);

endmodule

// ous_jeq is built only into ous_2r, and the ous_1r file list leaves it out,
// so the bind is made only in the two-reader testbench.
`ifdef OUS_TB_2R
bind ous_jeq ous_jeq_chk u_jeq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .itp_slot_cnt (itp_slot_cnt),
    .itp_slot_data(itp_slot_data),
    .itp_slot_lane(itp_slot_lane),
    .itp_slot_mu  (itp_slot_mu),
    .itp_bidx     (itp_bidx),
    .itp_sidx     (itp_sidx),
    .itp_epoch    (itp_epoch),
    .itp_track    (itp_track),
    .itp_sf       (itp_sf),
    .itp_hold     (itp_hold),
    .lad_sf       (lad_sf),
    .cfg_jeq_taps (cfg_jeq_taps),
    .jeq_slot_cnt (jeq_slot_cnt),
    .jeq_slot_data(jeq_slot_data),
    .jeq_slot_lane(jeq_slot_lane),
    .jeq_slot_mu  (jeq_slot_mu),
    .jeq_bidx     (jeq_bidx),
    .jeq_sidx     (jeq_sidx),
    .jeq_epoch    (jeq_epoch),
    .jeq_track    (jeq_track),
    .jeq_sf       (jeq_sf),
    .jeq_hold     (jeq_hold)
);
`endif
