// Joint equalizer of the dual-reader core. Each baud of the joint stream is
// the sum of five taps on each reader's interpolated stream, two bauds either
// side of it. We form the products of a beat's own bauds and of the last two
// bauds before it as the beat comes in, and add the products of the next
// beat's first two bauds, which only the last two slots need, in the cycle
// after. The final add, rounding and clamp take the third cycle.
module ous_jeq (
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
  localparam integer TERMS = READERS * OUS_JEQ_TAPS;
  localparam integer TAPS_W = TERMS * OUS_JEQ_TAP_W;
  localparam integer PART_W = 2 * OUS_JEQ_SUM_W;
  localparam integer OWN_PARTS = 2;
  localparam integer OWN_W = OWN_PARTS * OUS_JEQ_SUM_W;
  localparam integer SEQ = OUS_SLOTS + 2;
  localparam integer OUT_W = OUS_JEQ_SUM_W - OUS_JEQ_SHIFT;
  localparam signed [OUT_W-1:0] Y_MAX = (1 << (OUS_ITP_W - 1)) - 1;
  localparam signed [OUT_W-1:0] Y_MIN = -(1 << (OUS_ITP_W - 1));

  input wire clk;
  input wire rst_n;
  input wire [OUS_CNT_W-1:0] itp_slot_cnt;
  input wire [READERS*SLOT_BUS_W-1:0] itp_slot_data;
  input wire [LANE_BUS_W-1:0] itp_slot_lane;
  input wire [MU_BUS_W-1:0] itp_slot_mu;
  input wire [OUS_BIDX_W-1:0] itp_bidx;
  input wire [OUS_SIDX_W-1:0] itp_sidx;
  input wire [OUS_EPOCH_W-1:0] itp_epoch;
  input wire itp_track;
  input wire [OUS_SF_W-1:0] itp_sf;
  input wire itp_hold;
  input wire [OUS_SF_W-1:0] lad_sf;
  input wire [TAPS_W-1:0] cfg_jeq_taps;
  output reg [OUS_CNT_W-1:0] jeq_slot_cnt;
  output reg [SLOT_BUS_W-1:0] jeq_slot_data;
  output reg [LANE_BUS_W-1:0] jeq_slot_lane;
  output reg [MU_BUS_W-1:0] jeq_slot_mu;
  output reg [OUS_BIDX_W-1:0] jeq_bidx;
  output reg [OUS_SIDX_W-1:0] jeq_sidx;
  output reg [OUS_EPOCH_W-1:0] jeq_epoch;
  output reg jeq_track;
  output reg [OUS_SF_W-1:0] jeq_sf;
  output reg jeq_hold;

  genvar reader;
  genvar slot;
  genvar term;

  // Taps and history are set up in the cycle before a start beat arrives,
  // from its flags on lad_sf, so that no select sits in front of the
  // multipliers. The beat before a start beat never has bauds, and the
  // capture lock of the sequencer holds the staging from the rise on, so
  // this equals a capture with the start beat itself.
  localparam integer AHEAD = OUS_LAT_ITP - 1;

  reg [AHEAD-1:0] jeq_start_ahead;
  wire jeq_load = jeq_start_ahead[AHEAD-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_start_ahead <= {AHEAD{1'b0}};
    end else begin
      jeq_start_ahead <= {jeq_start_ahead[AHEAD-2:0], lad_sf[OUS_SF_START] & ~lad_sf[OUS_SF_ZERR]};
    end
  end

  // Taps as radix-4 Booth digits {neg, two, one}, so that the rows of the
  // products are selected straight from registers
  localparam integer DIGITS = OUS_JEQ_TAP_W / 2;
  localparam integer DIGIT_W = 3 * DIGITS;

  wire [TERMS*DIGIT_W-1:0] jeq_digits;
  reg  [TERMS*DIGIT_W-1:0] jeq_digits_q;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_booth
      ous_booth #(
          .WIDTH(OUS_JEQ_TAP_W)
      ) u_booth (
          .value (cfg_jeq_taps[term*OUS_JEQ_TAP_W+:OUS_JEQ_TAP_W]),
          .digits(jeq_digits[term*DIGIT_W+:DIGIT_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_digits_q <= {(TERMS * DIGIT_W) {1'b0}};
    end else if (jeq_load) begin
      jeq_digits_q <= jeq_digits;
    end
  end

  // Stage 1: bauds -2 to 6 of the beat. The history moves on by the count,
  // and it is cleared for a start beat, so no baud of another sector is used.
  wire [READERS*SEQ*OUS_ITP_W-1:0] jeq_seq;
  wire [  READERS*2*OUS_ITP_W-1:0] jeq_prev_next;
  reg  [  READERS*2*OUS_ITP_W-1:0] jeq_prev_q;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_seq
      wire [2*OUS_ITP_W-1:0] history = jeq_prev_q[reader*2*OUS_ITP_W+:2*OUS_ITP_W];
      // The interpolator clears its slots past the count, so the products
      // take the slots unmasked, which keeps the count off their path.
      wire [SLOT_BUS_W-1:0] own = itp_slot_data[reader*SLOT_BUS_W+:SLOT_BUS_W];
      wire [SEQ*OUS_ITP_W-1:0] bauds = {own, history};

      assign jeq_seq[reader*SEQ*OUS_ITP_W+:SEQ*OUS_ITP_W] = bauds;
      assign jeq_prev_next[reader*2*OUS_ITP_W+:2*OUS_ITP_W] =
          bauds[itp_slot_cnt*OUS_ITP_W+:2*OUS_ITP_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_prev_q <= {(READERS * 2 * OUS_ITP_W) {1'b0}};
    end else if (jeq_load) begin
      jeq_prev_q <= {(READERS * 2 * OUS_ITP_W) {1'b0}};
    end else begin
      jeq_prev_q <= jeq_prev_next;
    end
  end

  // Stage 1: products of the beat's own bauds and the history. Tap m of slot
  // s weighs baud s - m, and bauds 7 and 8 can only come from the next beat.
  wire [OUS_SLOTS*OWN_W-1:0] jeq_own_part;

  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_slot
      wire [TERMS*OUS_ITP_W-1:0] samples;

      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam integer READER = term / OUS_JEQ_TAPS;
        localparam integer TAP = term % OUS_JEQ_TAPS;

        if (slot + 2 - TAP < OUS_SLOTS) begin : g_used
          assign samples[term*OUS_ITP_W+:OUS_ITP_W] =
              jeq_seq[(READER*SEQ+slot+4-TAP)*OUS_ITP_W+:OUS_ITP_W];
        end else begin : g_ahead
          assign samples[term*OUS_ITP_W+:OUS_ITP_W] = {OUS_ITP_W{1'b0}};
        end
      end

      ous_jeq_mac #(
          .TERMS(TERMS),
          .ROUND(1),
          .PARTS(OWN_PARTS)
      ) u_mac (
          .jeq_digits (jeq_digits_q),
          .jeq_samples(samples),
          .jeq_part   (jeq_own_part[slot*OWN_W+:OWN_W])
      );
    end
  endgenerate

  reg [OUS_SLOTS*OWN_W-1:0] jeq_part_s1;
  reg [OUS_CNT_W-1:0] jeq_cnt_s1;
  reg [LANE_BUS_W-1:0] jeq_lane_s1;
  reg [MU_BUS_W-1:0] jeq_mu_s1;
  reg [OUS_BIDX_W-1:0] jeq_bidx_s1;
  reg [OUS_SIDX_W-1:0] jeq_sidx_s1;
  reg [OUS_EPOCH_W-1:0] jeq_epoch_s1;
  reg jeq_track_s1;
  reg [OUS_SF_W-1:0] jeq_sf_s1;
  reg jeq_hold_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_part_s1 <= {(OUS_SLOTS * OWN_W) {1'b0}};
      jeq_cnt_s1 <= {OUS_CNT_W{1'b0}};
      jeq_lane_s1 <= {LANE_BUS_W{1'b0}};
      jeq_mu_s1 <= {MU_BUS_W{1'b0}};
      jeq_bidx_s1 <= {OUS_BIDX_W{1'b0}};
      jeq_sidx_s1 <= {OUS_SIDX_W{1'b0}};
      jeq_epoch_s1 <= {OUS_EPOCH_W{1'b0}};
      jeq_track_s1 <= 1'b0;
      jeq_sf_s1 <= {OUS_SF_W{1'b0}};
      jeq_hold_s1 <= 1'b0;
    end else begin
      jeq_part_s1 <= jeq_own_part;
      jeq_cnt_s1 <= itp_slot_cnt;
      jeq_lane_s1 <= itp_slot_lane;
      jeq_mu_s1 <= itp_slot_mu;
      jeq_bidx_s1 <= itp_bidx;
      jeq_sidx_s1 <= itp_sidx;
      jeq_epoch_s1 <= itp_epoch;
      jeq_track_s1 <= itp_track;
      jeq_sf_s1 <= itp_sf;
      jeq_hold_s1 <= itp_hold;
    end
  end

  // Stage 2: the next beat's first two bauds. Slot n-1 takes w[-1] on the
  // first and w[-2] on the second, and slot n-2 takes w[-2] on the first. A
  // beat holds at least two bauds, so no other slot reaches past the beat.
  // When the next beat starts a sector this beat is its end beat, whose
  // slots are all cleared, so the bauds need no mask.
  localparam integer LAST_TERMS = 2 * READERS;

  wire [LAST_TERMS*DIGIT_W-1:0] jeq_last_digits;
  wire [LAST_TERMS*OUS_ITP_W-1:0] jeq_last_samples;
  wire [READERS*DIGIT_W-1:0] jeq_near_digits;
  wire [READERS*OUS_ITP_W-1:0] jeq_near_samples;

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_ahead
      wire [DIGIT_W-1:0] tap_m2 = jeq_digits_q[(reader*OUS_JEQ_TAPS)*DIGIT_W+:DIGIT_W];
      wire [DIGIT_W-1:0] tap_m1 = jeq_digits_q[(reader*OUS_JEQ_TAPS+1)*DIGIT_W+:DIGIT_W];
      wire [2*OUS_ITP_W-1:0] next = itp_slot_data[reader*SLOT_BUS_W+:2*OUS_ITP_W];

      assign jeq_last_digits[2*reader*DIGIT_W+:2*DIGIT_W] = {tap_m2, tap_m1};
      assign jeq_last_samples[2*reader*OUS_ITP_W+:2*OUS_ITP_W] = next;
      assign jeq_near_digits[reader*DIGIT_W+:DIGIT_W] = tap_m2;
      assign jeq_near_samples[reader*OUS_ITP_W+:OUS_ITP_W] = next[OUS_ITP_W-1:0];
    end
  endgenerate

  wire [PART_W-1:0] jeq_last_part;
  wire [PART_W-1:0] jeq_near_part;

  ous_jeq_mac #(
      .TERMS(LAST_TERMS)
  ) u_last (
      .jeq_digits (jeq_last_digits),
      .jeq_samples(jeq_last_samples),
      .jeq_part   (jeq_last_part)
  );

  ous_jeq_mac #(
      .TERMS(READERS)
  ) u_near (
      .jeq_digits (jeq_near_digits),
      .jeq_samples(jeq_near_samples),
      .jeq_part   (jeq_near_part)
  );

  wire [OUS_SLOTS*PART_W-1:0] jeq_part;

  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_add
      localparam [OUS_CNT_W:0] LAST_ID = slot + 1;
      localparam [OUS_CNT_W:0] NEAR_ID = slot + 2;

      wire [OUS_CNT_W:0] count = {1'b0, jeq_cnt_s1};
      wire [PART_W-1:0] extra = (count == LAST_ID) ? jeq_last_part :
          (count == NEAR_ID) ? jeq_near_part : {PART_W{1'b0}};

      ous_tl_csa #(
          .OPERANDS(OWN_PARTS + 2),
          .WIDTH   (OUS_JEQ_SUM_W),
          .RESULTS (2)
      ) u_add (
          .operands({extra, jeq_part_s1[slot*OWN_W+:OWN_W]}),
          .total   (jeq_part[slot*PART_W+:PART_W])
      );
    end
  endgenerate

  reg [OUS_SLOTS*PART_W-1:0] jeq_part_s2;
  reg [OUS_CNT_W-1:0] jeq_cnt_s2;
  reg [LANE_BUS_W-1:0] jeq_lane_s2;
  reg [MU_BUS_W-1:0] jeq_mu_s2;
  reg [OUS_BIDX_W-1:0] jeq_bidx_s2;
  reg [OUS_SIDX_W-1:0] jeq_sidx_s2;
  reg [OUS_EPOCH_W-1:0] jeq_epoch_s2;
  reg jeq_track_s2;
  reg [OUS_SF_W-1:0] jeq_sf_s2;
  reg jeq_hold_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_part_s2 <= {(OUS_SLOTS * PART_W) {1'b0}};
      jeq_cnt_s2 <= {OUS_CNT_W{1'b0}};
      jeq_lane_s2 <= {LANE_BUS_W{1'b0}};
      jeq_mu_s2 <= {MU_BUS_W{1'b0}};
      jeq_bidx_s2 <= {OUS_BIDX_W{1'b0}};
      jeq_sidx_s2 <= {OUS_SIDX_W{1'b0}};
      jeq_epoch_s2 <= {OUS_EPOCH_W{1'b0}};
      jeq_track_s2 <= 1'b0;
      jeq_sf_s2 <= {OUS_SF_W{1'b0}};
      jeq_hold_s2 <= 1'b0;
    end else begin
      jeq_part_s2 <= jeq_part;
      jeq_cnt_s2 <= jeq_cnt_s1;
      jeq_lane_s2 <= jeq_lane_s1;
      jeq_mu_s2 <= jeq_mu_s1;
      jeq_bidx_s2 <= jeq_bidx_s1;
      jeq_sidx_s2 <= jeq_sidx_s1;
      jeq_epoch_s2 <= jeq_epoch_s1;
      jeq_track_s2 <= jeq_track_s1;
      jeq_sf_s2 <= jeq_sf_s1;
      jeq_hold_s2 <= jeq_hold_s1;
    end
  end

  // Stage 3: final add, rounding shift and clamp, empty slots cleared
  wire [SLOT_BUS_W-1:0] jeq_y;

  generate
    for (slot = 0; slot < OUS_SLOTS; slot = slot + 1) begin : g_out
      localparam [OUS_CNT_W-1:0] SLOT_ID = slot;

      wire [PART_W-1:0] part = jeq_part_s2[slot*PART_W+:PART_W];
      /* verilator lint_off UNUSEDSIGNAL */
      // The bits below the tap scale are dropped by the rounding shift
      wire [OUS_JEQ_SUM_W-1:0] total = part[0+:OUS_JEQ_SUM_W] + part[OUS_JEQ_SUM_W+:OUS_JEQ_SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [OUT_W-1:0] scaled = total[OUS_JEQ_SUM_W-1:OUS_JEQ_SHIFT];
      wire [OUS_ITP_W-1:0] clamped = (scaled > Y_MAX) ? Y_MAX[OUS_ITP_W-1:0] :
          (scaled < Y_MIN) ? Y_MIN[OUS_ITP_W-1:0] : scaled[OUS_ITP_W-1:0];

      assign jeq_y[slot*OUS_ITP_W+:OUS_ITP_W] = (jeq_cnt_s2 > SLOT_ID) ? clamped :
          {OUS_ITP_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jeq_slot_cnt <= {OUS_CNT_W{1'b0}};
      jeq_slot_data <= {SLOT_BUS_W{1'b0}};
      jeq_slot_lane <= {LANE_BUS_W{1'b0}};
      jeq_slot_mu <= {MU_BUS_W{1'b0}};
      jeq_bidx <= {OUS_BIDX_W{1'b0}};
      jeq_sidx <= {OUS_SIDX_W{1'b0}};
      jeq_epoch <= {OUS_EPOCH_W{1'b0}};
      jeq_track <= 1'b0;
      jeq_sf <= {OUS_SF_W{1'b0}};
      jeq_hold <= 1'b0;
    end else begin
      jeq_slot_cnt <= jeq_cnt_s2;
      jeq_slot_data <= jeq_y;
      jeq_slot_lane <= jeq_lane_s2;
      jeq_slot_mu <= jeq_mu_s2;
      jeq_bidx <= jeq_bidx_s2;
      jeq_sidx <= jeq_sidx_s2;
      jeq_epoch <= jeq_epoch_s2;
      jeq_track <= jeq_track_s2;
      jeq_sf <= jeq_sf_s2;
      jeq_hold <= jeq_hold_s2;
    end
  end

endmodule
