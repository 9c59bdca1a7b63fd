// One output lane of the equalizer, a 16-tap dot product in three stages
module ous_fse_lane (
    clk,
    fse_window_s1,
    fse_taps,
    fse_y
);

  // The shared includes declare every width of the block, and the gain
  // reset value is an integer written as a 20-bit literal.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WINDOW_W = OUS_FSE_TAPS * OUS_FE_W;
  localparam integer TAPS_W = OUS_FSE_TAPS * OUS_TAP_W;
  localparam integer PAIRS = OUS_FSE_TAPS / 2;
  localparam integer HALVES = 2;
  localparam integer PAIRS_PER_HALF = PAIRS / HALVES;
  localparam integer PROD_W = OUS_FE_W + OUS_TAP_W;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer HALF_W = PAIR_W + 2;
  localparam integer SUM_W = HALF_W + 1;
  localparam integer RND_W = SUM_W - OUS_FSE_SHIFT;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (OUS_FSE_SHIFT - 1);
  localparam [OUS_FSE_W-1:0] Y_MAX = {1'b0, {(OUS_FSE_W - 1) {1'b1}}};
  localparam [OUS_FSE_W-1:0] Y_MIN = {1'b1, {(OUS_FSE_W - 1) {1'b0}}};

  input wire clk;
  input wire [WINDOW_W-1:0] fse_window_s1;
  input wire [TAPS_W-1:0] fse_taps;
  output reg [OUS_FSE_W-1:0] fse_y;

  integer i;
  genvar pair;

  // Products, added in pairs
  wire [PAIRS*PAIR_W-1:0] fse_pair;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire signed [OUS_FE_W-1:0] sample_even;
      wire signed [OUS_FE_W-1:0] sample_odd;
      wire signed [OUS_TAP_W-1:0] tap_even;
      wire signed [OUS_TAP_W-1:0] tap_odd;
      wire signed [PROD_W-1:0] prod_even;
      wire signed [PROD_W-1:0] prod_odd;

      // Tap m weighs window sample 15 - m, the newest sample is on top
      assign sample_even = fse_window_s1[(OUS_FSE_TAPS-1-2*pair)*OUS_FE_W+:OUS_FE_W];
      assign sample_odd = fse_window_s1[(OUS_FSE_TAPS-2-2*pair)*OUS_FE_W+:OUS_FE_W];
      assign tap_even = fse_taps[(2*pair)*OUS_TAP_W+:OUS_TAP_W];
      assign tap_odd = fse_taps[(2*pair+1)*OUS_TAP_W+:OUS_TAP_W];
      assign prod_even = sample_even * tap_even;
      assign prod_odd = sample_odd * tap_odd;
      assign fse_pair[pair*PAIR_W+:PAIR_W] = {prod_even[PROD_W-1], prod_even} +
          {prod_odd[PROD_W-1], prod_odd};
    end
  endgenerate

  reg [PAIRS*PAIR_W-1:0] fse_pair_s2;

  always @(posedge clk) begin
    fse_pair_s2 <= fse_pair;
  end

  // Two halves of four pairs
  reg [HALF_W-1:0] fse_half_lo;
  reg [HALF_W-1:0] fse_half_hi;
  reg [HALF_W-1:0] fse_half_lo_s3;
  reg [HALF_W-1:0] fse_half_hi_s3;

  always @(*) begin
    fse_half_lo = {HALF_W{1'b0}};
    fse_half_hi = {HALF_W{1'b0}};
    for (i = 0; i < PAIRS_PER_HALF; i = i + 1) begin
      fse_half_lo = fse_half_lo + {{(HALF_W - PAIR_W) {fse_pair_s2[(i+1)*PAIR_W-1]}},
                                   fse_pair_s2[i*PAIR_W+:PAIR_W]};
      fse_half_hi = fse_half_hi + {{(HALF_W - PAIR_W) {fse_pair_s2[(i+PAIRS_PER_HALF+1)*PAIR_W-1]}},
                                   fse_pair_s2[(i+PAIRS_PER_HALF)*PAIR_W+:PAIR_W]};
    end
  end

  always @(posedge clk) begin
    fse_half_lo_s3 <= fse_half_lo;
    fse_half_hi_s3 <= fse_half_hi;
  end

  // Final add, round and saturate
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the rounding point are dropped
  wire [SUM_W-1:0] fse_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RND_W-1:0] fse_scaled;
  wire fse_over;
  wire fse_under;

  assign fse_sum = {fse_half_lo_s3[HALF_W-1], fse_half_lo_s3} +
      {fse_half_hi_s3[HALF_W-1], fse_half_hi_s3} + ROUND_HALF;
  assign fse_scaled = fse_sum[SUM_W-1:OUS_FSE_SHIFT];
  assign fse_over = ~fse_scaled[RND_W-1] & (|fse_scaled[RND_W-2:OUS_FSE_W-1]);
  assign fse_under = fse_scaled[RND_W-1] & ~(&fse_scaled[RND_W-2:OUS_FSE_W-1]);

  always @(posedge clk) begin
    fse_y <= fse_over ? Y_MAX : fse_under ? Y_MIN : fse_scaled[OUS_FSE_W-1:0];
  end

endmodule
