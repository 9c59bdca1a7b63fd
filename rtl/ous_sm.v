// Sync-mark detector on the tentative bits of the stream bus.
// The first stage shifts the beat's bits into the 32-bit history and measures
// the Hamming distance to the pattern at every slot. The second accepts the
// first slot inside the window that is within tolerance, decides a miss when
// the window closes or the sector ends without one, and puts out the stream
// bus with the verdict, two cycles after it came in.
module ous_sm (
    clk,
    rst_n,
    tl_slot_cnt,
    tl_slot_sample,
    tl_slot_bit,
    tl_slot_lane,
    tl_slot_mu,
    tl_bidx,
    tl_sidx,
    tl_sf,
    cfg_sync_pattern,
    cfg_sync_ctrl,
    cfg_sync_window,
    sm_slot_cnt,
    sm_slot_sample,
    sm_slot_bit,
    sm_sf,
    sm_sync_found,
    sm_sync_miss,
    sm_found,
    sm_stamp_bidx,
    sm_stamp_time,
    sm_miss
);
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  // Shared include: most names are unused here and one initial value is narrower than integer
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MARK_W = 32;
  localparam integer DIST_W = 6;
  localparam integer INDEX_W = OUS_BIDX_W + 1;
  localparam integer WINDOW_W = MARK_W + OUS_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire [OUS_CNT_W-1:0] tl_slot_cnt;
  input wire [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  input wire [OUS_SLOTS-1:0] tl_slot_bit;
  input wire [OUS_SLOTS*OUS_LANE_W-1:0] tl_slot_lane;
  input wire [OUS_SLOTS*OUS_MU_W-1:0] tl_slot_mu;
  input wire [OUS_BIDX_W-1:0] tl_bidx;
  input wire [OUS_SIDX_W-1:0] tl_sidx;
  input wire [OUS_SF_W-1:0] tl_sf;
  input wire [MARK_W-1:0] cfg_sync_pattern;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the enable and the tolerance are defined in SYNC_CTRL
  input wire [31:0] cfg_sync_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] cfg_sync_window;
  output reg [OUS_CNT_W-1:0] sm_slot_cnt;
  output reg [OUS_SLOTS*OUS_STREAM_W-1:0] sm_slot_sample;
  output reg [OUS_SLOTS-1:0] sm_slot_bit;
  output reg [OUS_SF_W-1:0] sm_sf;
  output reg sm_sync_found;
  output reg sm_sync_miss;
  output reg sm_found;
  output reg [OUS_BIDX_W-1:0] sm_stamp_bidx;
  output reg [OUS_STAMP_W-1:0] sm_stamp_time;
  output reg sm_miss;

  function [DIST_W-1:0] popcount;
    input [MARK_W-1:0] value;
    reg [31:0] pairs;
    reg [23:0] nibbles;
    reg [15:0] bytes;
    reg [9:0] halves;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) pairs[2*i+:2] = {1'b0, value[2*i]} + {1'b0, value[2*i+1]};
      for (i = 0; i < 8; i = i + 1)
      nibbles[3*i+:3] = {1'b0, pairs[4*i+:2]} + {1'b0, pairs[4*i+2+:2]};
      for (i = 0; i < 4; i = i + 1)
      bytes[4*i+:4] = {1'b0, nibbles[6*i+:3]} + {1'b0, nibbles[6*i+3+:3]};
      for (i = 0; i < 2; i = i + 1)
      halves[5*i+:5] = {1'b0, bytes[8*i+:4]} + {1'b0, bytes[8*i+4+:4]};
      popcount = {1'b0, halves[4:0]} + {1'b0, halves[9:5]};
    end
  endfunction

  // Sync registers, captured on the start beat and used by that beat already
  wire sm_restart = tl_sf[OUS_SF_START] && !tl_sf[OUS_SF_ZERR];
  reg [MARK_W-1:0] sm_pattern_q;
  reg [OUS_SYNC_TOL_W-1:0] sm_tol_q;
  reg sm_enable_q;
  reg [31:0] sm_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_pattern_q <= {MARK_W{1'b0}};
      sm_tol_q <= {OUS_SYNC_TOL_W{1'b0}};
      sm_enable_q <= 1'b0;
      sm_window_q <= 32'd0;
    end else if (sm_restart) begin
      sm_pattern_q <= cfg_sync_pattern;
      sm_tol_q <= cfg_sync_ctrl[OUS_SYNC_TOL_LSB+:OUS_SYNC_TOL_W];
      sm_enable_q <= cfg_sync_ctrl[OUS_SYNC_EN];
      sm_window_q <= cfg_sync_window;
    end
  end

  wire [MARK_W-1:0] sm_pattern = sm_restart ? cfg_sync_pattern : sm_pattern_q;
  wire [OUS_SYNC_TOL_W-1:0] sm_tol =
      sm_restart ? cfg_sync_ctrl[OUS_SYNC_TOL_LSB+:OUS_SYNC_TOL_W] : sm_tol_q;
  wire sm_enable = sm_restart ? cfg_sync_ctrl[OUS_SYNC_EN] : sm_enable_q;
  wire [31:0] sm_window = sm_restart ? cfg_sync_window : sm_window_q;
  wire [OUS_BIDX_W-1:0] sm_win_first = sm_window[0+:OUS_BIDX_W];
  wire [OUS_BIDX_W-1:0] sm_win_length = sm_window[OUS_BIDX_W+:OUS_BIDX_W];

  // Bit history, cleared by the start beat
  // sm_bits holds the history above the beat's bits, slot 0 first, so the
  // register after slot k is the 32 bits that end at slot k.
  reg [MARK_W-1:0] sm_shift_q;
  reg [WINDOW_W-1:0] sm_bits;
  integer j;

  always @* begin
    sm_bits[WINDOW_W-1:OUS_SLOTS] = sm_restart ? {MARK_W{1'b0}} : sm_shift_q;
    for (j = 0; j < OUS_SLOTS; j = j + 1) sm_bits[OUS_SLOTS-1-j] = tl_slot_bit[j];
  end

  reg [MARK_W-1:0] sm_shift_next;
  integer n;

  always @* begin
    sm_shift_next = sm_bits[OUS_SLOTS+:MARK_W];
    for (n = 1; n <= OUS_SLOTS; n = n + 1) begin
      if (tl_slot_cnt == n[OUS_CNT_W-1:0]) sm_shift_next = sm_bits[OUS_SLOTS-n+:MARK_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sm_shift_q <= {MARK_W{1'b0}};
    else sm_shift_q <= sm_shift_next;
  end

  // Stage 1: distance and window position of every slot
  // The window end and the beat end are one bit wider than the baud index, so
  // a window that runs past index 65535 is never closed by the wrap.
  wire [INDEX_W-1:0] sm_window_first = {1'b0, sm_win_first};
  wire [INDEX_W-1:0] sm_window_last = {1'b0, sm_win_first} + {1'b0, sm_win_length};
  wire [INDEX_W-1:0] sm_beat_end = {1'b0, tl_bidx} + {{(INDEX_W - OUS_CNT_W) {1'b0}}, tl_slot_cnt};
  wire sm_close = tl_sf[OUS_SF_ACTIVE] && (sm_beat_end >= sm_window_last);
  wire [OUS_SLOTS-1:0] sm_match;
  wire [OUS_SLOTS-1:0] sm_inside;

  genvar slot;
  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_slot
      localparam [OUS_BIDX_W-1:0] SLOT_ID = slot;
      localparam [OUS_CNT_W-1:0] SLOT_CNT = slot;
      wire [MARK_W-1:0] history = sm_bits[OUS_SLOTS-1-slot+:MARK_W];
      wire [DIST_W-1:0] distance = popcount(history ^ sm_pattern);
      wire [OUS_BIDX_W-1:0] position = tl_bidx + SLOT_ID;

      assign sm_match[slot] = distance <= sm_tol;
      assign sm_inside[slot] = (tl_slot_cnt > SLOT_CNT) && ({1'b0, position} >= sm_window_first) &&
          ({1'b0, position} < sm_window_last);
    end
  endgenerate

  reg [OUS_SLOTS-1:0] sm_match_s1;
  reg [OUS_SLOTS-1:0] sm_inside_s1;
  reg sm_close_s1;
  reg sm_enable_s1;
  reg sm_restart_s1;
  reg [OUS_CNT_W-1:0] sm_cnt_s1;
  reg [OUS_SLOTS*OUS_STREAM_W-1:0] sm_sample_s1;
  reg [OUS_SLOTS-1:0] sm_bit_s1;
  reg [OUS_SLOTS*OUS_LANE_W-1:0] sm_lane_s1;
  reg [OUS_SLOTS*OUS_MU_W-1:0] sm_mu_s1;
  reg [OUS_BIDX_W-1:0] sm_bidx_s1;
  reg [OUS_SIDX_W-1:0] sm_sidx_s1;
  reg [OUS_SF_W-1:0] sm_sf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_match_s1 <= {OUS_SLOTS{1'b0}};
      sm_inside_s1 <= {OUS_SLOTS{1'b0}};
      sm_close_s1 <= 1'b0;
      sm_enable_s1 <= 1'b0;
      sm_restart_s1 <= 1'b0;
      sm_cnt_s1 <= {OUS_CNT_W{1'b0}};
      sm_sample_s1 <= {(OUS_SLOTS * OUS_STREAM_W) {1'b0}};
      sm_bit_s1 <= {OUS_SLOTS{1'b0}};
      sm_lane_s1 <= {(OUS_SLOTS * OUS_LANE_W) {1'b0}};
      sm_mu_s1 <= {(OUS_SLOTS * OUS_MU_W) {1'b0}};
      sm_bidx_s1 <= {OUS_BIDX_W{1'b0}};
      sm_sidx_s1 <= {OUS_SIDX_W{1'b0}};
      sm_sf_s1 <= {OUS_SF_W{1'b0}};
    end else begin
      sm_match_s1 <= sm_match;
      sm_inside_s1 <= sm_inside;
      sm_close_s1 <= sm_close;
      sm_enable_s1 <= sm_enable;
      sm_restart_s1 <= sm_restart;
      sm_cnt_s1 <= tl_slot_cnt;
      sm_sample_s1 <= tl_slot_sample;
      sm_bit_s1 <= tl_slot_bit;
      sm_lane_s1 <= tl_slot_lane;
      sm_mu_s1 <= tl_slot_mu;
      sm_bidx_s1 <= tl_bidx;
      sm_sidx_s1 <= tl_sidx;
      sm_sf_s1 <= tl_sf;
    end
  end

  // Stage 2: first match and stamps
  wire [OUS_SLOTS-1:0] sm_hit = sm_inside_s1 & sm_match_s1;
  wire [OUS_SLOTS*OUS_BIDX_W-1:0] sm_slot_bidx;
  wire [OUS_SLOTS*OUS_STAMP_W-1:0] sm_slot_time;

  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_window
      localparam [OUS_BIDX_W-1:0] SLOT_BIDX = slot;
      wire [OUS_SIDX_W-1:0] sample_index =
          sm_sidx_s1 + {{(OUS_SIDX_W - OUS_LANE_W) {1'b0}}, sm_lane_s1[slot*OUS_LANE_W+:OUS_LANE_W]};

      assign sm_slot_bidx[slot*OUS_BIDX_W+:OUS_BIDX_W] = sm_bidx_s1 + SLOT_BIDX;
      assign sm_slot_time[slot*OUS_STAMP_W+:OUS_STAMP_W] = {
        sample_index, sm_mu_s1[slot*OUS_MU_W+:OUS_MU_W]
      };
    end
  endgenerate

  reg [OUS_SLOTS-1:0] sm_first;
  reg [OUS_BIDX_W-1:0] sm_first_bidx;
  reg [OUS_STAMP_W-1:0] sm_first_time;
  reg sm_seen;
  integer k;

  always @* begin
    sm_seen = 1'b0;
    sm_first_bidx = {OUS_BIDX_W{1'b0}};
    sm_first_time = {OUS_STAMP_W{1'b0}};
    for (k = 0; k < OUS_SLOTS; k = k + 1) begin
      sm_first[k] = sm_hit[k] && !sm_seen;
      sm_seen = sm_seen || sm_hit[k];
      if (sm_first[k]) begin
        sm_first_bidx = sm_slot_bidx[k*OUS_BIDX_W+:OUS_BIDX_W];
        sm_first_time = sm_slot_time[k*OUS_STAMP_W+:OUS_STAMP_W];
      end
    end
  end

  // Sector verdict
  reg  sm_found_q;
  reg  sm_missed_q;
  wire sm_end_s1 = sm_sf_s1[OUS_SF_END] && !sm_sf_s1[OUS_SF_ZERR];
  wire sm_found_before = !sm_restart_s1 && sm_found_q;
  wire sm_missed_before = !sm_restart_s1 && sm_missed_q;
  wire sm_open = sm_enable_s1 && !sm_found_before && !sm_missed_before;
  wire sm_found_now = sm_open && (|sm_hit);
  wire sm_miss_now = sm_open && !(|sm_hit) && (sm_close_s1 || sm_end_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_found_q <= 1'b0;
      sm_missed_q <= 1'b0;
      sm_slot_cnt <= {OUS_CNT_W{1'b0}};
      sm_slot_sample <= {(OUS_SLOTS * OUS_STREAM_W) {1'b0}};
      sm_slot_bit <= {OUS_SLOTS{1'b0}};
      sm_sf <= {OUS_SF_W{1'b0}};
      sm_sync_found <= 1'b0;
      sm_sync_miss <= 1'b0;
      sm_found <= 1'b0;
      sm_stamp_bidx <= {OUS_BIDX_W{1'b0}};
      sm_stamp_time <= {OUS_STAMP_W{1'b0}};
      sm_miss <= 1'b0;
    end else begin
      sm_found_q <= sm_found_before || sm_found_now;
      sm_missed_q <= sm_missed_before || sm_miss_now;
      sm_slot_cnt <= sm_cnt_s1;
      sm_slot_sample <= sm_sample_s1;
      sm_slot_bit <= sm_bit_s1;
      sm_sf <= sm_sf_s1;
      sm_sync_found <= sm_end_s1 && sm_found_before;
      sm_sync_miss <= sm_end_s1 && (sm_missed_before || sm_miss_now);
      sm_found <= sm_found_now;
      if (sm_found_now) begin
        sm_stamp_bidx <= sm_first_bidx;
        sm_stamp_time <= sm_first_time;
      end
      sm_miss <= sm_miss_now;
    end
  end

endmodule
