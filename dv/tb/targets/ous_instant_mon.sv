// Records every baud that ous_itp delivers on an active beat, with its
// instant as the unit reports it and the NCO step beside it

module ous_instant_mon (
    clk,
    rst_n,
    itp_slot_cnt,
    itp_slot_lane,
    itp_slot_mu,
    itp_bidx,
    itp_sidx,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold,
    itp_step
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [OUS_CNT_W-1:0] itp_slot_cnt;
  input logic [OUS_SLOTS*OUS_LANE_W-1:0] itp_slot_lane;
  input logic [OUS_SLOTS*OUS_MU_W-1:0] itp_slot_mu;
  input logic [OUS_BIDX_W-1:0] itp_bidx;
  input logic [OUS_SIDX_W-1:0] itp_sidx;
  input logic [OUS_EPOCH_W-1:0] itp_epoch;
  input logic itp_track;
  input logic [OUS_SF_W-1:0] itp_sf;
  input logic itp_hold;
  input logic [OUS_STEP_W-1:0] itp_step;

  ous_instant_pkg::instant_t entry;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && itp_sf[OUS_SF_ACTIVE] === 1'b1) begin
      for (int s = 0; s < OUS_SLOTS; s++) begin
        if (s < int'(itp_slot_cnt)) begin
          entry.baud = int'(itp_bidx) + s;
          entry.sample = int'(itp_sidx);
          entry.lane = int'(itp_slot_lane[s*OUS_LANE_W+:OUS_LANE_W]);
          entry.mu = int'(itp_slot_mu[s*OUS_MU_W+:OUS_MU_W]);
          entry.epoch = int'(itp_epoch);
          entry.track = itp_track;
          entry.hold = itp_hold;
          entry.step = int'(itp_step);
          ous_instant_pkg::log.push_back(entry);
        end
      end
    end
  end

endmodule

bind ous_itp ous_instant_mon instant_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .itp_slot_cnt (itp_slot_cnt),
    .itp_slot_lane(itp_slot_lane),
    .itp_slot_mu  (itp_slot_mu),
    .itp_bidx     (itp_bidx),
    .itp_sidx     (itp_sidx),
    .itp_epoch    (itp_epoch),
    .itp_track    (itp_track),
    .itp_sf       (itp_sf),
    .itp_hold     (itp_hold),
    .itp_step     (itp_step)
);
