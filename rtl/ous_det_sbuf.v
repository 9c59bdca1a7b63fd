// Sample buffer of one engine: two halves of OUS_DET_BUF_BEATS beats in
// flops. The input unit writes one beat a cycle into the half of the open
// window. Each branch-metric unit reads the four samples z(k-2) to z(k+1) of
// its step a cycle, registered, from one beat and the top lanes of the beat
// before it.
module ous_det_sbuf (
    clk,
    cap_we,
    cap_half,
    cap_ofs,
    cap_data,
    bwd_half,
    bwd_beat,
    bwd_pair,
    fwd_half,
    fwd_beat,
    fwd_pair,
    sbuf_bwd_z,
    sbuf_fwd_z
);

  `include "ous_det_defs.vh"

  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_Z_W;
  localparam integer PREV_W = OUS_DET_HIST * OUS_DET_Z_W;
  localparam integer PAIR_W = OUS_DET_LANE_W - 1;
  localparam integer Z4_W = 4 * OUS_DET_Z_W;
  localparam integer UNIT = 1;
  localparam [OUS_DET_BUF_AW-1:0] BEAT_ONE = UNIT[OUS_DET_BUF_AW-1:0];

  input wire clk;
  input wire cap_we;
  input wire cap_half;
  input wire [OUS_DET_BUF_AW-1:0] cap_ofs;
  input wire [BEAT_W-1:0] cap_data;
  input wire bwd_half;
  input wire [OUS_DET_BUF_AW-1:0] bwd_beat;
  input wire [PAIR_W-1:0] bwd_pair;
  input wire fwd_half;
  input wire [OUS_DET_BUF_AW-1:0] fwd_beat;
  input wire [PAIR_W-1:0] fwd_pair;
  output reg [Z4_W-1:0] sbuf_bwd_z;
  output reg [Z4_W-1:0] sbuf_fwd_z;

  reg [BEAT_W-1:0] sbuf_lo_q[0:OUS_DET_BUF_BEATS-1];
  reg [BEAT_W-1:0] sbuf_hi_q[0:OUS_DET_BUF_BEATS-1];

  reg [OUS_DET_BUF_AW-1:0] sbuf_bwd_before;
  reg [OUS_DET_BUF_AW-1:0] sbuf_fwd_before;
  reg [BEAT_W-1:0] sbuf_bwd_beat;
  reg [PREV_W-1:0] sbuf_bwd_top;
  reg [BEAT_W-1:0] sbuf_fwd_beat;
  reg [PREV_W-1:0] sbuf_fwd_top;

  wire [BEAT_W+PREV_W-1:0] sbuf_bwd_window;
  wire [BEAT_W+PREV_W-1:0] sbuf_fwd_window;

  integer beat;

  // Capture
  always @(posedge clk) begin
    if (cap_we && !cap_half) begin
      sbuf_lo_q[cap_ofs] <= cap_data;
    end
    if (cap_we && cap_half) begin
      sbuf_hi_q[cap_ofs] <= cap_data;
    end
  end

  // Reads as AND-OR over the beats, so an address past the last beat reads 0.
  // Beat 0 has no beat before it, and no step asks for one there.
  always @(*) begin
    sbuf_bwd_before = bwd_beat - BEAT_ONE;
    sbuf_fwd_before = fwd_beat - BEAT_ONE;
    sbuf_bwd_beat = {BEAT_W{1'b0}};
    sbuf_bwd_top = {PREV_W{1'b0}};
    sbuf_fwd_beat = {BEAT_W{1'b0}};
    sbuf_fwd_top = {PREV_W{1'b0}};
    for (beat = 0; beat < OUS_DET_BUF_BEATS; beat = beat + 1) begin
      sbuf_bwd_beat = sbuf_bwd_beat |
          ((bwd_half ? sbuf_hi_q[beat] : sbuf_lo_q[beat]) &
           {BEAT_W{bwd_beat == beat[OUS_DET_BUF_AW-1:0]}});
      sbuf_bwd_top = sbuf_bwd_top |
          ((bwd_half ? sbuf_hi_q[beat][BEAT_W-1-:PREV_W] : sbuf_lo_q[beat][BEAT_W-1-:PREV_W]) &
           {PREV_W{sbuf_bwd_before == beat[OUS_DET_BUF_AW-1:0]}});
      sbuf_fwd_beat = sbuf_fwd_beat |
          ((fwd_half ? sbuf_hi_q[beat] : sbuf_lo_q[beat]) &
           {BEAT_W{fwd_beat == beat[OUS_DET_BUF_AW-1:0]}});
      sbuf_fwd_top = sbuf_fwd_top |
          ((fwd_half ? sbuf_hi_q[beat][BEAT_W-1-:PREV_W] : sbuf_lo_q[beat][BEAT_W-1-:PREV_W]) &
           {PREV_W{sbuf_fwd_before == beat[OUS_DET_BUF_AW-1:0]}});
    end
  end

  // Samples of the step, lane pair p giving z(8b+2p-2) to z(8b+2p+1)
  assign sbuf_bwd_window = {sbuf_bwd_beat, sbuf_bwd_top};
  assign sbuf_fwd_window = {sbuf_fwd_beat, sbuf_fwd_top};

  always @(posedge clk) begin
    sbuf_bwd_z <= sbuf_bwd_window[2*OUS_DET_Z_W*bwd_pair+:Z4_W];
    sbuf_fwd_z <= sbuf_fwd_window[2*OUS_DET_Z_W*fwd_pair+:Z4_W];
  end

endmodule
