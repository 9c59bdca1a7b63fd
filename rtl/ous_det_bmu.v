// Branch-metric unit for one direction of an engine, two bauds a cycle. The
// first stage whitens the samples of both bauds with the taps of every class,
// the second takes each branch's mean off, rounds, shifts and saturates, and
// the third squares, adds the class bias and saturates. The last stage also
// forms the 64 two-baud sums that the radix-4 ACS adds to its metrics, and
// the step due at the output in the next cycle is shown a cycle ahead. Each
// stage takes its profile fields from the set its own step carries, so steps
// of windows on different sets can follow each other.
module ous_det_bmu (
    clk,
    rst_n,
    step_valid,
    step_zero,
    step_set,
    step_tag,
    sbuf_z,
    ctl_set_data,
    bmu_valid_next,
    bmu_tag_next,
    bmu_valid,
    bmu_tag,
    bmu_bm_lo,
    bmu_bm_hi,
    bmu_sum
);

  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"

  parameter integer TAG_W = 1;

  localparam integer BAUDS = 2;
  localparam integer PROD_W = OUS_DET_TAP_W + OUS_DET_Z_W;
  localparam integer SHIFTED_W = OUS_DET_DIFF_W + 1;
  localparam integer PATHS = 2 * OUS_DET_BRANCHES;
  localparam integer SUM_BM_W = OUS_DET_BM_W + 1;
  localparam integer LAMBDA_SUM_W = OUS_DET_SQ_W + 1;
  localparam integer MAG_W = OUS_DET_E_W - 1;
  localparam integer BM_BUS_W = OUS_DET_BRANCHES * OUS_DET_BM_W;
  localparam integer F_BUS_W = BAUDS * OUS_DET_CLASSES * OUS_DET_F_W;
  localparam integer E_BUS_W = BAUDS * OUS_DET_BRANCHES * OUS_DET_E_W;
  localparam integer SUM_BUS_W = PATHS * SUM_BM_W;

  // Profile word layout
  localparam integer WORD_W = 32;
  localparam integer BYTE_W = 8;
  localparam integer HALF_W = 16;
  localparam integer W1_LSB = BYTE_W;
  localparam integer W2_LSB = 2 * BYTE_W;
  localparam integer LAMBDA_LSB = 3 * BYTE_W;

  // Symmetric error range and metric ceiling
  localparam integer E_LIMIT = (1 << (OUS_DET_E_W - 1)) - 1;
  localparam integer E_LIMIT_NEG = -E_LIMIT;
  localparam signed [SHIFTED_W-1:0] E_HIGH = E_LIMIT[SHIFTED_W-1:0];
  localparam signed [SHIFTED_W-1:0] E_LOW = E_LIMIT_NEG[SHIFTED_W-1:0];
  localparam [LAMBDA_SUM_W-1:0] BM_HIGH = (1 << OUS_DET_BM_W) - 1;
  localparam integer UNIT = 1;
  localparam [SHIFTED_W-1:0] HALF_LSB = UNIT[SHIFTED_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire step_valid;
  input wire [BAUDS-1:0] step_zero;
  input wire step_set;
  input wire [TAG_W-1:0] step_tag;
  input wire [4*OUS_DET_Z_W-1:0] sbuf_z;
  // A profile also holds the LLR shift, which this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [OUS_DET_SETS*OUS_DET_PROF_BITS-1:0] ctl_set_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire bmu_valid_next;
  output wire [TAG_W-1:0] bmu_tag_next;
  output reg bmu_valid;
  output reg [TAG_W-1:0] bmu_tag;
  output reg [BM_BUS_W-1:0] bmu_bm_lo;
  output reg [BM_BUS_W-1:0] bmu_bm_hi;
  output reg [SUM_BUS_W-1:0] bmu_sum;

  // Step control along the stages
  reg                          bmu_valid_s1;
  reg  [            BAUDS-1:0] bmu_zero_s1;
  reg                          bmu_set_s1;
  reg  [            TAG_W-1:0] bmu_tag_s1;
  reg                          bmu_valid_s2;
  reg  [            BAUDS-1:0] bmu_zero_s2;
  reg                          bmu_set_s2;
  reg  [            TAG_W-1:0] bmu_tag_s2;
  reg                          bmu_valid_s3;
  reg  [            BAUDS-1:0] bmu_zero_s3;
  reg                          bmu_set_s3;
  reg  [            TAG_W-1:0] bmu_tag_s3;

  // Datapath registers
  reg  [          F_BUS_W-1:0] bmu_f_s2;
  reg  [          E_BUS_W-1:0] bmu_e_s3;

  // Each stage reads only its own fields of the profile
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUS_DET_PROF_BITS-1:0] bmu_prof_s1;
  wire [OUS_DET_PROF_BITS-1:0] bmu_prof_s2;
  wire [OUS_DET_PROF_BITS-1:0] bmu_prof_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          F_BUS_W-1:0] bmu_f;
  wire [          E_BUS_W-1:0] bmu_e;
  wire [   BAUDS*BM_BUS_W-1:0] bmu_bm;
  wire [        SUM_BUS_W-1:0] bmu_path_sum;
  wire [OUS_DET_SHIFT_E_W-1:0] bmu_shift_e;

  genvar baud;
  genvar class_index;
  genvar branch;
  genvar path;

  // Step control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmu_valid_s1 <= 1'b0;
      bmu_zero_s1  <= {BAUDS{1'b0}};
      bmu_set_s1   <= 1'b0;
      bmu_tag_s1   <= {TAG_W{1'b0}};
      bmu_valid_s2 <= 1'b0;
      bmu_zero_s2  <= {BAUDS{1'b0}};
      bmu_set_s2   <= 1'b0;
      bmu_tag_s2   <= {TAG_W{1'b0}};
      bmu_valid_s3 <= 1'b0;
      bmu_zero_s3  <= {BAUDS{1'b0}};
      bmu_set_s3   <= 1'b0;
      bmu_tag_s3   <= {TAG_W{1'b0}};
      bmu_valid    <= 1'b0;
      bmu_tag      <= {TAG_W{1'b0}};
    end else begin
      bmu_valid_s1 <= step_valid;
      bmu_zero_s1  <= step_zero;
      bmu_set_s1   <= step_set;
      bmu_tag_s1   <= step_tag;
      bmu_valid_s2 <= bmu_valid_s1;
      bmu_zero_s2  <= bmu_zero_s1;
      bmu_set_s2   <= bmu_set_s1;
      bmu_tag_s2   <= bmu_tag_s1;
      bmu_valid_s3 <= bmu_valid_s2;
      bmu_zero_s3  <= bmu_zero_s2;
      bmu_set_s3   <= bmu_set_s2;
      bmu_tag_s3   <= bmu_tag_s2;
      bmu_valid    <= bmu_valid_s3;
      bmu_tag      <= bmu_tag_s3;
    end
  end

  // Profile of each stage's step
  assign bmu_prof_s1 = ctl_set_data[OUS_DET_PROF_BITS*bmu_set_s1+:OUS_DET_PROF_BITS];
  assign bmu_prof_s2 = ctl_set_data[OUS_DET_PROF_BITS*bmu_set_s2+:OUS_DET_PROF_BITS];
  assign bmu_prof_s3 = ctl_set_data[OUS_DET_PROF_BITS*bmu_set_s3+:OUS_DET_PROF_BITS];

  // Stage 1: whitening of z(k-2) to z(k+1)
  generate
    for (baud = 0; baud < BAUDS; baud = baud + 1) begin : g_whiten_baud
      wire signed [OUS_DET_Z_W-1:0] z_now = sbuf_z[OUS_DET_Z_W*(baud+2)+:OUS_DET_Z_W];
      wire signed [OUS_DET_Z_W-1:0] z_one = sbuf_z[OUS_DET_Z_W*(baud+1)+:OUS_DET_Z_W];
      wire signed [OUS_DET_Z_W-1:0] z_two = sbuf_z[OUS_DET_Z_W*baud+:OUS_DET_Z_W];
      for (
          class_index = 0; class_index < OUS_DET_CLASSES; class_index = class_index + 1
      ) begin : g_class
        localparam integer WORD_LSB = WORD_W * (OUS_DET_PROF_WORD_CLASS + class_index);
        wire signed [OUS_DET_TAP_W-1:0] w0 = bmu_prof_s1[WORD_LSB+:OUS_DET_TAP_W];
        wire signed [OUS_DET_TAP_W-1:0] w1 = bmu_prof_s1[WORD_LSB+W1_LSB+:OUS_DET_TAP_W];
        wire signed [OUS_DET_TAP_W-1:0] w2 = bmu_prof_s1[WORD_LSB+W2_LSB+:OUS_DET_TAP_W];
        wire signed [PROD_W-1:0] p0 = w0 * z_now;
        wire signed [PROD_W-1:0] p1 = w1 * z_one;
        wire signed [PROD_W-1:0] p2 = w2 * z_two;
        assign bmu_f[OUS_DET_F_W*(OUS_DET_CLASSES*baud+class_index)+:OUS_DET_F_W] =
            {{(OUS_DET_F_W - PROD_W) {p0[PROD_W-1]}}, p0} +
            {{(OUS_DET_F_W - PROD_W) {p1[PROD_W-1]}}, p1} +
            {{(OUS_DET_F_W - PROD_W) {p2[PROD_W-1]}}, p2};
      end
    end
  endgenerate

  always @(posedge clk) begin
    bmu_f_s2 <= bmu_f;
  end

  // Stage 2: error of every branch. A half LSB below the shift rounds half
  // up, and with no shift that bit is 0 and the increment drops out.
  assign bmu_shift_e = bmu_prof_s2[WORD_W*OUS_DET_PROF_WORD_SHIFT+OUS_DET_SHIFT_E_LSB+:
      OUS_DET_SHIFT_E_W];

  generate
    for (baud = 0; baud < BAUDS; baud = baud + 1) begin : g_error_baud
      for (branch = 0; branch < OUS_DET_BRANCHES; branch = branch + 1) begin : g_branch
        localparam integer CLASS = branch / 4;
        localparam integer MEAN_LSB = WORD_W * (OUS_DET_PROF_WORD_MEAN + branch / 2) +
            HALF_W * (branch % 2);
        wire [OUS_DET_F_W-1:0] f = bmu_f_s2[OUS_DET_F_W*(OUS_DET_CLASSES*baud+CLASS)+:OUS_DET_F_W];
        wire [OUS_DET_MEAN_W-1:0] mean = bmu_prof_s2[MEAN_LSB+:OUS_DET_MEAN_W];
        wire [OUS_DET_DIFF_W-1:0] diff =
            {{(OUS_DET_DIFF_W - OUS_DET_F_W) {f[OUS_DET_F_W-1]}}, f} -
            {{(OUS_DET_DIFF_W - OUS_DET_MEAN_W) {mean[OUS_DET_MEAN_W-1]}}, mean};
        wire signed [SHIFTED_W-1:0] shifted = $signed({diff, 1'b0}) >>> bmu_shift_e;
        wire signed [SHIFTED_W-1:0] rounded = shifted + $signed(HALF_LSB);
        wire signed [SHIFTED_W-1:0] error = rounded >>> 1;
        wire [OUS_DET_E_W-1:0] error_sat = (error > E_HIGH) ? E_HIGH[OUS_DET_E_W-1:0] :
            (error < E_LOW) ? E_LOW[OUS_DET_E_W-1:0] : error[OUS_DET_E_W-1:0];
        assign bmu_e[OUS_DET_E_W*(OUS_DET_BRANCHES*baud+branch)+:OUS_DET_E_W] = error_sat;
      end
    end
  endgenerate

  always @(posedge clk) begin
    bmu_e_s3 <= bmu_e;
  end

  // Stage 3: metric of every branch, then the two-baud sums. Path p takes
  // branch p mod 32 at the first baud and the branch that continues it with
  // bit p / 32 at the second.
  generate
    for (baud = 0; baud < BAUDS; baud = baud + 1) begin : g_metric_baud
      for (branch = 0; branch < OUS_DET_BRANCHES; branch = branch + 1) begin : g_branch
        localparam integer CLASS = branch / 4;
        localparam integer LAMBDA_WORD = WORD_W * (OUS_DET_PROF_WORD_CLASS + CLASS) + LAMBDA_LSB;
        wire [OUS_DET_E_W-1:0] error =
            bmu_e_s3[OUS_DET_E_W*(OUS_DET_BRANCHES*baud+branch)+:OUS_DET_E_W];
        wire sign = error[OUS_DET_E_W-1];
        wire [MAG_W-1:0] mag = (error[MAG_W-1:0] ^ {MAG_W{sign}}) + {{(MAG_W - 1) {1'b0}}, sign};
        wire [OUS_DET_SQ_W-1:0] square = mag * mag;
        wire [OUS_DET_LAMBDA_W-1:0] lambda = bmu_prof_s3[LAMBDA_WORD+:OUS_DET_LAMBDA_W];
        wire [LAMBDA_SUM_W-1:0] total = {1'b0, square} +
            {{(LAMBDA_SUM_W - OUS_DET_LAMBDA_W) {1'b0}}, lambda};
        wire [OUS_DET_BM_W-1:0] metric = (total > BM_HIGH) ? BM_HIGH[OUS_DET_BM_W-1:0] :
            total[OUS_DET_BM_W-1:0];
        assign bmu_bm[BM_BUS_W*baud+OUS_DET_BM_W*branch+:OUS_DET_BM_W] =
            metric & {OUS_DET_BM_W{!bmu_zero_s3[baud]}};
      end
    end

    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam integer FIRST = path % OUS_DET_BRANCHES;
      localparam integer SECOND = OUS_DET_STATES * (path / OUS_DET_BRANCHES) + FIRST / 2;
      wire [OUS_DET_BM_W-1:0] bm_first = bmu_bm[OUS_DET_BM_W*FIRST+:OUS_DET_BM_W];
      wire [OUS_DET_BM_W-1:0] bm_second = bmu_bm[BM_BUS_W+OUS_DET_BM_W*SECOND+:OUS_DET_BM_W];
      assign bmu_path_sum[SUM_BM_W*path+:SUM_BM_W] = {1'b0, bm_first} + {1'b0, bm_second};
    end
  endgenerate

  assign bmu_valid_next = bmu_valid_s3;
  assign bmu_tag_next   = bmu_tag_s3;

  always @(posedge clk) begin
    bmu_bm_lo <= bmu_bm[BM_BUS_W-1:0];
    bmu_bm_hi <= bmu_bm[BAUDS*BM_BUS_W-1:BM_BUS_W];
    bmu_sum   <= bmu_path_sum;
  end

endmodule
