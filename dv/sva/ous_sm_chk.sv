// Sync-mark verdicts and stamp order
module ous_sm_chk (
    clk,
    rst_n,
    tl_slot_cnt,
    tl_slot_sample,
    tl_slot_bit,
    tl_slot_lane,
    tl_slot_mu,
    tl_sidx,
    tl_sf,
    sm_slot_cnt,
    sm_slot_sample,
    sm_slot_bit,
    sm_sf,
    sm_sync_found,
    sm_sync_miss,
    sm_found,
    sm_miss
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  // The reset only clears the sector flags and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_CNT_W-1:0] tl_slot_cnt;
  input logic [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  input logic [OUS_SLOTS-1:0] tl_slot_bit;
  input logic [OUS_SLOTS*OUS_LANE_W-1:0] tl_slot_lane;
  input logic [OUS_SLOTS*OUS_MU_W-1:0] tl_slot_mu;
  input logic [OUS_SIDX_W-1:0] tl_sidx;
  input logic [OUS_SF_W-1:0] tl_sf;
  input logic [OUS_CNT_W-1:0] sm_slot_cnt;
  input logic [OUS_SLOTS*OUS_STREAM_W-1:0] sm_slot_sample;
  input logic [OUS_SLOTS-1:0] sm_slot_bit;
  input logic [OUS_SF_W-1:0] sm_sf;
  input logic sm_sync_found;
  input logic sm_sync_miss;
  input logic sm_found;
  input logic sm_miss;

  logic settled;

  ous_chk_settle #(
      .DEPTH(OUS_LAT_SM)
  ) u_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(settled)
  );

  // Stream bus passes with exactly two cycles of delay
  a_delay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      settled |-> sm_slot_cnt == $past(
      tl_slot_cnt, OUS_LAT_SM
  ) && sm_slot_sample == $past(
      tl_slot_sample, OUS_LAT_SM
  ) && sm_slot_bit == $past(
      tl_slot_bit, OUS_LAT_SM
  ) && sm_sf == $past(
      tl_sf, OUS_LAT_SM
  ));

  // Verdicts per sector, seen at the output
  wire  out_restart = sm_sf[OUS_SF_START] && !sm_sf[OUS_SF_ZERR];
  wire  out_end = sm_sf[OUS_SF_END] && !sm_sf[OUS_SF_ZERR];
  logic found_seen;
  logic miss_seen;
  wire  found_before = found_seen && !out_restart;
  wire  miss_before = miss_seen && !out_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_seen <= 1'b0;
      miss_seen  <= 1'b0;
    end else begin
      found_seen <= found_before || sm_found;
      miss_seen  <= miss_before || sm_miss;
    end
  end

  a_found_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sm_found |-> !found_before && !miss_before);

  a_miss_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sm_miss |-> !found_before && !miss_before);

  a_found_xor_miss :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !(sm_found && sm_miss) && !(sm_sync_found && sm_sync_miss));

  a_verdict_on_end :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (sm_sync_found || sm_sync_miss) |-> out_end);

  a_end_verdict :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_end |-> sm_sync_found == found_before && sm_sync_miss == (miss_before || sm_miss));

  a_zone_error_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sm_sf[OUS_SF_ZERR] |-> !sm_found && !sm_miss && !sm_sync_found && !sm_sync_miss);

  // Baud timestamps strictly increase within a sector, modulo 2^22
  logic [OUS_STAMP_W-1:0] last_time;
  logic last_valid;
  logic stamps_ok;
  logic [OUS_STAMP_W-1:0] beat_last;
  logic beat_any;
  logic [OUS_STAMP_W-1:0] stamp;

  function automatic logic later(input logic [OUS_STAMP_W-1:0] previous,
                                 input logic [OUS_STAMP_W-1:0] current);
    logic [OUS_STAMP_W-1:0] gap;
    gap = current - previous;
    return gap != '0 && !gap[OUS_STAMP_W-1];
  endfunction

  always_comb begin
    stamps_ok = 1'b1;
    stamp = '0;
    beat_any = last_valid && !tl_sf[OUS_SF_START];
    beat_last = last_time;
    for (int k = 0; k < OUS_SLOTS; k++) begin
      if (k < int'(tl_slot_cnt)) begin
        stamp = {
          tl_sidx + OUS_SIDX_W'(tl_slot_lane[OUS_LANE_W*k+:OUS_LANE_W]),
          tl_slot_mu[OUS_MU_W*k+:OUS_MU_W]
        };
        if (beat_any && !later(beat_last, stamp)) stamps_ok = 1'b0;
        beat_last = stamp;
        beat_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_time  <= '0;
      last_valid <= 1'b0;
    end else begin
      last_time  <= beat_last;
      last_valid <= beat_any;
    end
  end

  a_stamp_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) stamps_ok);

  c_found :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) sm_found);

  c_miss_at_end :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) sm_miss && out_end);

  c_miss_at_close :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) sm_miss && !out_end);

endmodule

bind ous_sm ous_sm_chk u_ous_sm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tl_slot_cnt   (tl_slot_cnt),
    .tl_slot_sample(tl_slot_sample),
    .tl_slot_bit   (tl_slot_bit),
    .tl_slot_lane  (tl_slot_lane),
    .tl_slot_mu    (tl_slot_mu),
    .tl_sidx       (tl_sidx),
    .tl_sf         (tl_sf),
    .sm_slot_cnt   (sm_slot_cnt),
    .sm_slot_sample(sm_slot_sample),
    .sm_slot_bit   (sm_slot_bit),
    .sm_sf         (sm_sf),
    .sm_sync_found (sm_sync_found),
    .sm_sync_miss  (sm_sync_miss),
    .sm_found      (sm_found),
    .sm_miss       (sm_miss)
);
