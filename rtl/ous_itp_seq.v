// Sector bookkeeping of the interpolator: baud and sample indexes, the
// tracking flag, and the pipeline that carries the slot lanes, phases and
// flags alongside the Farrow stages. In bypass mode tracking starts at the
// HANDOFF baud, otherwise on the beat after acquisition releases the loop.
// The hand-off beat adds its m to the baud index, so the index keeps
// counting the written grid across a skipped or repeated preamble baud.
module ous_itp_seq (
    clk,
    rst_n,
    lad_sf,
    cfg_acq_mode,
    itp_cnt_s1,
    itp_lane_s1,
    itp_mu_s1,
    itp_sf_s1,
    itp_hold_s1,
    itp_epoch_s1,
    itp_release_s1,
    itp_wrap_s1,
    itp_cnt_s3,
    itp_lane_s3,
    itp_slot_cnt,
    itp_slot_lane,
    itp_slot_mu,
    itp_bidx,
    itp_sidx,
    itp_epoch,
    itp_track,
    itp_sf,
    itp_hold
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer MU_BUS_W = OUS_SLOTS * OUS_MU_W;
  localparam integer HANDOFF_W = 16;
  localparam [31:0] LANES_FULL = OUS_LANES;
  localparam [OUS_SIDX_W-1:0] BEAT_SAMPLES = LANES_FULL[OUS_SIDX_W-1:0];

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the start and zone-error flags matter for the capture
  input wire [OUS_SF_W-1:0] lad_sf;
  // Only HANDOFF and BYPASS are read here
  input wire [31:0] cfg_acq_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OUS_CNT_W-1:0] itp_cnt_s1;
  input wire [LANE_BUS_W-1:0] itp_lane_s1;
  input wire [MU_BUS_W-1:0] itp_mu_s1;
  input wire [OUS_SF_W-1:0] itp_sf_s1;
  input wire itp_hold_s1;
  input wire [OUS_EPOCH_W-1:0] itp_epoch_s1;
  input wire itp_release_s1;
  input wire [1:0] itp_wrap_s1;
  output reg [OUS_CNT_W-1:0] itp_cnt_s3;
  output reg [LANE_BUS_W-1:0] itp_lane_s3;
  output reg [OUS_CNT_W-1:0] itp_slot_cnt;
  output reg [LANE_BUS_W-1:0] itp_slot_lane;
  output reg [MU_BUS_W-1:0] itp_slot_mu;
  output reg [OUS_BIDX_W-1:0] itp_bidx;
  output reg [OUS_SIDX_W-1:0] itp_sidx;
  output reg [OUS_EPOCH_W-1:0] itp_epoch;
  output reg itp_track;
  output reg [OUS_SF_W-1:0] itp_sf;
  output reg itp_hold;

  // Mode fields, captured when the start beat is on lad_*
  reg [HANDOFF_W-1:0] itp_handoff;
  reg itp_bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_handoff <= {HANDOFF_W{1'b0}};
      itp_bypass  <= 1'b0;
    end else if (lad_sf[OUS_SF_START] && !lad_sf[OUS_SF_ZERR]) begin
      itp_handoff <= cfg_acq_mode[OUS_ZF_HANDOFF_LSB+:HANDOFF_W];
      itp_bypass  <= cfg_acq_mode[OUS_ZF_BYPASS];
    end
  end

  // Indexes and tracking
  // A zone-error beat is no start, so it leaves the indexes running
  wire itp_start_s1 = itp_sf_s1[OUS_SF_START] & ~itp_sf_s1[OUS_SF_ZERR];
  wire itp_active_s1 = itp_sf_s1[OUS_SF_ACTIVE];
  wire [OUS_CNT_W-1:0] itp_bauds_s1 = itp_active_s1 ? itp_cnt_s1 : {OUS_CNT_W{1'b0}};

  reg [OUS_BIDX_W-1:0] itp_bidx_next;
  reg [OUS_SIDX_W-1:0] itp_sidx_last;
  reg itp_track_hold;

  wire [OUS_BIDX_W-1:0] itp_bidx_s1 = itp_start_s1 ? {OUS_BIDX_W{1'b0}} : itp_bidx_next;
  wire [OUS_SIDX_W-1:0] itp_sidx_s1 = itp_start_s1 ? {OUS_SIDX_W{1'b0}} : itp_sidx_last + BEAT_SAMPLES;
  wire itp_track_s1 = itp_active_s1 & ((itp_track_hold & ~itp_start_s1) |
      (itp_bypass & (itp_bidx_s1 >= itp_handoff)));
  wire itp_released_s1 = itp_release_s1 & ~itp_bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_bidx_next  <= {OUS_BIDX_W{1'b0}};
      itp_sidx_last  <= {OUS_SIDX_W{1'b0}};
      itp_track_hold <= 1'b0;
    end else begin
      itp_bidx_next  <= itp_bidx_s1 + {{(OUS_BIDX_W - OUS_CNT_W) {1'b0}}, itp_bauds_s1} +
          {{(OUS_BIDX_W - 2) {itp_wrap_s1[1]}}, itp_wrap_s1};
      itp_sidx_last <= itp_sidx_s1;
      itp_track_hold <= itp_track_s1 | (itp_track_hold & ~itp_start_s1) | itp_released_s1;
    end
  end

  // Slots of beats that are not active are cleared
  reg [LANE_BUS_W-1:0] itp_lane_s2;
  reg [MU_BUS_W-1:0] itp_mu_s2;
  reg [OUS_CNT_W-1:0] itp_cnt_s2;
  reg [OUS_BIDX_W-1:0] itp_bidx_s2;
  reg [OUS_SIDX_W-1:0] itp_sidx_s2;
  reg [OUS_EPOCH_W-1:0] itp_epoch_s2;
  reg itp_track_s2;
  reg [OUS_SF_W-1:0] itp_sf_s2;
  reg itp_hold_s2;
  reg [MU_BUS_W-1:0] itp_mu_s3;
  reg [OUS_BIDX_W-1:0] itp_bidx_s3;
  reg [OUS_SIDX_W-1:0] itp_sidx_s3;
  reg [OUS_EPOCH_W-1:0] itp_epoch_s3;
  reg itp_track_s3;
  reg [OUS_SF_W-1:0] itp_sf_s3;
  reg itp_hold_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_cnt_s2 <= {OUS_CNT_W{1'b0}};
      itp_lane_s2 <= {LANE_BUS_W{1'b0}};
      itp_mu_s2 <= {MU_BUS_W{1'b0}};
      itp_bidx_s2 <= {OUS_BIDX_W{1'b0}};
      itp_sidx_s2 <= {OUS_SIDX_W{1'b0}};
      itp_epoch_s2 <= {OUS_EPOCH_W{1'b0}};
      itp_track_s2 <= 1'b0;
      itp_sf_s2 <= {OUS_SF_W{1'b0}};
      itp_hold_s2 <= 1'b0;
      itp_cnt_s3 <= {OUS_CNT_W{1'b0}};
      itp_lane_s3 <= {LANE_BUS_W{1'b0}};
      itp_mu_s3 <= {MU_BUS_W{1'b0}};
      itp_bidx_s3 <= {OUS_BIDX_W{1'b0}};
      itp_sidx_s3 <= {OUS_SIDX_W{1'b0}};
      itp_epoch_s3 <= {OUS_EPOCH_W{1'b0}};
      itp_track_s3 <= 1'b0;
      itp_sf_s3 <= {OUS_SF_W{1'b0}};
      itp_hold_s3 <= 1'b0;
      itp_slot_cnt <= {OUS_CNT_W{1'b0}};
      itp_slot_lane <= {LANE_BUS_W{1'b0}};
      itp_slot_mu <= {MU_BUS_W{1'b0}};
      itp_bidx <= {OUS_BIDX_W{1'b0}};
      itp_sidx <= {OUS_SIDX_W{1'b0}};
      itp_epoch <= {OUS_EPOCH_W{1'b0}};
      itp_track <= 1'b0;
      itp_sf <= {OUS_SF_W{1'b0}};
      itp_hold <= 1'b0;
    end else begin
      itp_cnt_s2 <= itp_bauds_s1;
      itp_lane_s2 <= itp_active_s1 ? itp_lane_s1 : {LANE_BUS_W{1'b0}};
      itp_mu_s2 <= itp_active_s1 ? itp_mu_s1 : {MU_BUS_W{1'b0}};
      itp_bidx_s2 <= itp_bidx_s1;
      itp_sidx_s2 <= itp_sidx_s1;
      itp_epoch_s2 <= itp_epoch_s1;
      itp_track_s2 <= itp_track_s1;
      itp_sf_s2 <= itp_sf_s1;
      itp_hold_s2 <= itp_hold_s1;

      itp_cnt_s3 <= itp_cnt_s2;
      itp_lane_s3 <= itp_lane_s2;
      itp_mu_s3 <= itp_mu_s2;
      itp_bidx_s3 <= itp_bidx_s2;
      itp_sidx_s3 <= itp_sidx_s2;
      itp_epoch_s3 <= itp_epoch_s2;
      itp_track_s3 <= itp_track_s2;
      itp_sf_s3 <= itp_sf_s2;
      itp_hold_s3 <= itp_hold_s2;

      itp_slot_cnt <= itp_cnt_s3;
      itp_slot_lane <= itp_lane_s3;
      itp_slot_mu <= itp_mu_s3;
      itp_bidx <= itp_bidx_s3;
      itp_sidx <= itp_sidx_s3;
      itp_epoch <= itp_epoch_s3;
      itp_track <= itp_track_s3;
      itp_sf <= itp_sf_s3;
      itp_hold <= itp_hold_s3;
    end
  end

endmodule
