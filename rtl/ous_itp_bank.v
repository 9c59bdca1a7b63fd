// Interpolator bank of one reader. We keep the beat whose instants the NCO
// found in the previous cycle, together with the last sample of the beat
// before it, and take the first two samples of the next beat straight from
// the input, so that every lane sees its four-sample window. The compactor
// then moves the lanes that fired into the slots in time order.
module ous_itp_bank (
    clk,
    rst_n,
    lad_data,
    itp_lane_mu,
    itp_cnt_s3,
    itp_lane_s3,
    itp_slot_data
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = OUS_LANES * OUS_FSE_W;
  localparam integer LANE_MU_W = OUS_LANES * OUS_MU_W;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer WINDOW = OUS_LANES + 3;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only samples 8 and 9 are taken from the next beat
  input wire [BEAT_W-1:0] lad_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANE_MU_W-1:0] itp_lane_mu;
  input wire [OUS_CNT_W-1:0] itp_cnt_s3;
  input wire [LANE_BUS_W-1:0] itp_lane_s3;
  output reg [SLOT_BUS_W-1:0] itp_slot_data;

  integer slot;
  genvar lane;

  // Beat under interpolation and the sample before it
  reg [BEAT_W-1:0] itp_beat_s1;
  reg [OUS_FSE_W-1:0] itp_edge_s1;

  always @(posedge clk) begin
    itp_beat_s1 <= lad_data;
    itp_edge_s1 <= itp_beat_s1[BEAT_W-1-:OUS_FSE_W];
  end

  // Window of samples -1 to 9
  wire [WINDOW*OUS_FSE_W-1:0] itp_window = {lad_data[2*OUS_FSE_W-1:0], itp_beat_s1, itp_edge_s1};

  // Farrow interpolators
  wire [OUS_LANES*OUS_ITP_W-1:0] itp_lane_z;

  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_lane
      ous_farrow u_farrow (
          .clk    (clk),
          .x_prev (itp_window[lane*OUS_FSE_W+:OUS_FSE_W]),
          .x_this (itp_window[(lane+1)*OUS_FSE_W+:OUS_FSE_W]),
          .x_next (itp_window[(lane+2)*OUS_FSE_W+:OUS_FSE_W]),
          .x_after(itp_window[(lane+3)*OUS_FSE_W+:OUS_FSE_W]),
          .mu     (itp_lane_mu[lane*OUS_MU_W+:OUS_MU_W]),
          .z      (itp_lane_z[lane*OUS_ITP_W+:OUS_ITP_W])
      );
    end
  endgenerate

  // Compactor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_slot_data <= {SLOT_BUS_W{1'b0}};
    end else begin
      for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin
        if (slot < itp_cnt_s3) begin
          itp_slot_data[slot*OUS_ITP_W+:OUS_ITP_W] <=
              itp_lane_z[itp_lane_s3[slot*OUS_LANE_W+:OUS_LANE_W]*OUS_ITP_W+:OUS_ITP_W];
        end else begin
          itp_slot_data[slot*OUS_ITP_W+:OUS_ITP_W] <= {OUS_ITP_W{1'b0}};
        end
      end
    end
  end

endmodule
