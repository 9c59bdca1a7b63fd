// Slicer, detector and loop filter invariants
module ous_tl_chk (
    clk,
    rst_n,
    itp_slot_cnt,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold,
    tl_slot_cnt,
    tl_slot_bit,
    tl_slot_sample,
    tl_sf,
    tl_gear_s1,
    tl_sf_s1,
    tl_bidx_s1,
    tl_loop_valid,
    tl_loop_adj,
    tl_loop_dstep,
    tl_loop_epoch
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOOP_LAT = OUS_LAT_TL + 2;
  localparam integer GEAR_W = 2;

  input logic clk;
  // The reset only disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [OUS_EPOCH_W-1:0] itp_epoch;
  input logic itp_track;
  input logic [OUS_SF_W-1:0] itp_sf;
  input logic itp_hold;
  input logic [OUS_CNT_W-1:0] tl_slot_cnt;
  input logic [OUS_SLOTS-1:0] tl_slot_bit;
  input logic [OUS_SLOTS*OUS_STREAM_W-1:0] tl_slot_sample;
  input logic [OUS_SF_W-1:0] tl_sf;
  input logic [GEAR_W-1:0] tl_gear_s1;
  input logic [OUS_SF_W-1:0] tl_sf_s1;
  input logic [OUS_BIDX_W-1:0] tl_bidx_s1;
  input logic tl_loop_valid;
  input logic [OUS_ADJ_W-1:0] tl_loop_adj;
  input logic [OUS_DSTEP_W-1:0] tl_loop_dstep;
  input logic [OUS_EPOCH_W-1:0] tl_loop_epoch;

  // Guards, so that $past never reaches back past the reset
  logic loop_settled;
  logic slice_settled;

  ous_chk_settle #(
      .DEPTH(LOOP_LAT)
  ) u_loop_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(loop_settled)
  );

  ous_chk_settle #(
      .DEPTH(OUS_LAT_TL)
  ) u_slice_settled (
      .clk    (clk),
      .rst_n  (rst_n),
      .settled(slice_settled)
  );

  // Loop result only for tracking beats without hold, and zero otherwise
  a_loop_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) loop_settled |-> tl_loop_valid == $past(
      itp_track && !itp_hold, LOOP_LAT
  ));

  a_loop_coast :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !tl_loop_valid |-> tl_loop_adj == '0 && tl_loop_dstep == '0);

  a_loop_epoch :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) loop_settled |-> tl_loop_epoch == $past(
      itp_epoch, LOOP_LAT
  ));

  // Decisions two cycles after the slots, nothing in unused slots
  a_slice_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) slice_settled |-> tl_slot_cnt == $past(
      itp_slot_cnt, OUS_LAT_TL
  ) && tl_sf == $past(
      itp_sf, OUS_LAT_TL
  ));

  a_slot_unused :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (tl_slot_bit >> tl_slot_cnt) == '0 &&
      (tl_slot_sample >> (OUS_STREAM_W * tl_slot_cnt)) == '0);

  // Gear only moves up within a sector while the baud index has not wrapped
  a_gear_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tl_gear_s1 <= GEAR_W'(OUS_GEARS - 1));

  a_gear_up :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      loop_settled && tl_sf_s1[OUS_SF_ACTIVE] && !tl_sf_s1[OUS_SF_START] &&
      $past(
      tl_sf_s1[OUS_SF_ACTIVE]
  ) && tl_bidx_s1 >= $past(
      tl_bidx_s1
  ) |-> tl_gear_s1 >= $past(
      tl_gear_s1
  ));

  c_gear_change :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      tl_sf_s1[OUS_SF_ACTIVE] && !tl_sf_s1[OUS_SF_START] && $past(
      tl_sf_s1[OUS_SF_ACTIVE]
  ) && tl_gear_s1 != $past(
      tl_gear_s1
  ));

  c_coast :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) itp_track && itp_hold);

  c_zone_error :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) itp_sf[OUS_SF_START] && itp_sf[OUS_SF_ZERR]);

endmodule

bind ous_tl ous_tl_chk u_ous_tl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .itp_slot_cnt  (itp_slot_cnt),
    .itp_epoch     (itp_epoch),
    .itp_track     (itp_track),
    .itp_sf        (itp_sf),
    .itp_hold      (itp_hold),
    .tl_slot_cnt   (tl_slot_cnt),
    .tl_slot_bit   (tl_slot_bit),
    .tl_slot_sample(tl_slot_sample),
    .tl_sf         (tl_sf),
    .tl_gear_s1    (tl_gear_s1),
    .tl_sf_s1      (tl_sf_s1),
    .tl_bidx_s1    (tl_bidx_s1),
    .tl_loop_valid (tl_loop_valid),
    .tl_loop_adj   (tl_loop_adj),
    .tl_loop_dstep (tl_loop_dstep),
    .tl_loop_epoch (tl_loop_epoch)
);
