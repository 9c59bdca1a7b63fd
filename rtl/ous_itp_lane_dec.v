// Per-lane phase from the instants of a beat
module ous_itp_lane_dec (
    itp_lane_s1,
    itp_mu_s1,
    itp_lane_mu
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer SLOT_MU_W = OUS_SLOTS * OUS_MU_W;
  localparam integer LANE_MU_W = OUS_LANES * OUS_MU_W;

  input wire [LANE_BUS_W-1:0] itp_lane_s1;
  input wire [SLOT_MU_W-1:0] itp_mu_s1;
  output reg [LANE_MU_W-1:0] itp_lane_mu;

  integer lane;
  integer slot;

  // A lane holds at most one instant, so an OR of the matches is enough.
  // Slots past the count carry lane 0 and mu 0 and add nothing.
  always @(*) begin
    itp_lane_mu = {LANE_MU_W{1'b0}};
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin
      for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin
        if (itp_lane_s1[slot*OUS_LANE_W+:OUS_LANE_W] == lane[OUS_LANE_W-1:0]) begin
          itp_lane_mu[lane*OUS_MU_W+:OUS_MU_W] = itp_lane_mu[lane*OUS_MU_W+:OUS_MU_W] |
              itp_mu_s1[slot*OUS_MU_W+:OUS_MU_W];
        end
      end
    end
  end

endmodule
