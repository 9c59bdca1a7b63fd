// Interpolator bank of one reader. We keep the beat whose instants the NCO
// found in the previous cycle, together with the end of the beat before it,
// and take the start of the next beat straight from the input, so that every
// lane sees its four-sample window. With OFFSET set the reader's offset
// shifts that window by its integer part and adds its fraction to mu, the
// carry moving the lane one sample later. The compactor then moves the lanes
// that fired into the slots in time order.
module ous_itp_bank (
    clk,
    rst_n,
    lad_data,
    itp_offset,
    itp_lane_mu,
    itp_cnt_s3,
    itp_lane_s3,
    itp_slot_data
);

  parameter integer OFFSET = 0;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = OUS_LANES * OUS_FSE_W;
  localparam integer LANE_MU_W = OUS_LANES * OUS_MU_W;
  localparam integer LANE_BUS_W = OUS_SLOTS * OUS_LANE_W;
  localparam integer SLOT_BUS_W = OUS_SLOTS * OUS_ITP_W;
  localparam integer BEFORE = (OFFSET != 0) ? OUS_OFS_BEFORE : 1;
  localparam integer AFTER = (OFFSET != 0) ? OUS_OFS_AFTER : 2;
  localparam integer RAW = BEFORE + OUS_LANES + AFTER;
  localparam integer WINDOW = OUS_LANES + 4;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the first samples of the next beat are read, and the offset only
  // with OFFSET set
  input wire [BEAT_W-1:0] lad_data;
  input wire [OUS_ZF_OFS_W-1:0] itp_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANE_MU_W-1:0] itp_lane_mu;
  input wire [OUS_CNT_W-1:0] itp_cnt_s3;
  input wire [LANE_BUS_W-1:0] itp_lane_s3;
  output reg [SLOT_BUS_W-1:0] itp_slot_data;

  integer slot;
  genvar lane;

  // Beat under interpolation and the end of the beat before it
  reg [BEAT_W-1:0] itp_beat_s1;
  reg [BEFORE*OUS_FSE_W-1:0] itp_edge_s1;

  always @(posedge clk) begin
    itp_beat_s1 <= lad_data;
    itp_edge_s1 <= itp_beat_s1[BEAT_W-1-:BEFORE*OUS_FSE_W];
  end

  // Samples -BEFORE to 7+AFTER of the beat, with a zero on top that no lane
  // reads. Only a carry at the largest shift would reach it, and neither the
  // offset of +2 samples, which has no fraction, nor a bank without offsets
  // makes one.
  wire [(RAW+1)*OUS_FSE_W-1:0] itp_raw = {
    {OUS_FSE_W{1'b0}}, lad_data[AFTER*OUS_FSE_W-1:0], itp_beat_s1, itp_edge_s1
  };

  // Window of samples -1 to 10 of the shifted stream, and the phase of each
  // lane
  wire [WINDOW*OUS_FSE_W-1:0] itp_window;
  wire [OUS_LANES-1:0] itp_carry;
  wire [LANE_MU_W-1:0] itp_mu;

  generate
    if (OFFSET != 0) begin : g_offset
      wire [2:0] ofs_int = itp_offset[OUS_ZF_OFS_W-1:OUS_MU_W];
      wire [OUS_MU_W-1:0] ofs_frac = itp_offset[OUS_MU_W-1:0];
      reg [WINDOW*OUS_FSE_W-1:0] shifted;

      // The integer part changes only at a start beat, so this select is static
      always @(*) begin
        case (ofs_int)
          3'b110:  shifted = itp_raw[0+:WINDOW*OUS_FSE_W];
          3'b111:  shifted = itp_raw[OUS_FSE_W+:WINDOW*OUS_FSE_W];
          3'b001:  shifted = itp_raw[3*OUS_FSE_W+:WINDOW*OUS_FSE_W];
          3'b010:  shifted = itp_raw[4*OUS_FSE_W+:WINDOW*OUS_FSE_W];
          default: shifted = itp_raw[2*OUS_FSE_W+:WINDOW*OUS_FSE_W];
        endcase
      end

      assign itp_window = shifted;

      for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_phase
        wire [OUS_MU_W:0] sum = {1'b0, itp_lane_mu[lane*OUS_MU_W+:OUS_MU_W]} + {1'b0, ofs_frac};

        assign itp_carry[lane] = sum[OUS_MU_W];
        assign itp_mu[lane*OUS_MU_W+:OUS_MU_W] = sum[OUS_MU_W-1:0];
      end
    end else begin : g_plain
      assign itp_window = itp_raw;
      assign itp_carry = {OUS_LANES{1'b0}};
      assign itp_mu = itp_lane_mu;
    end
  endgenerate

  // Farrow interpolators
  wire [OUS_LANES*OUS_ITP_W-1:0] itp_lane_z;

  generate
    for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_lane
      wire [4*OUS_FSE_W-1:0] taps = itp_carry[lane] ?
          itp_window[(lane+1)*OUS_FSE_W+:4*OUS_FSE_W] : itp_window[lane*OUS_FSE_W+:4*OUS_FSE_W];

      ous_farrow u_farrow (
          .clk    (clk),
          .x_prev (taps[0+:OUS_FSE_W]),
          .x_this (taps[OUS_FSE_W+:OUS_FSE_W]),
          .x_next (taps[2*OUS_FSE_W+:OUS_FSE_W]),
          .x_after(taps[3*OUS_FSE_W+:OUS_FSE_W]),
          .mu     (itp_mu[lane*OUS_MU_W+:OUS_MU_W]),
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
