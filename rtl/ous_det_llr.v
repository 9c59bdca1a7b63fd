// LLR unit of an engine, two LLRs a cycle in baud order. For the pair (k, k+1)
// the first stage forms alpha(k+1) and beta(k+1) by one radix-2 step each and
// takes the four metric sets relative to their state 0. The second stage adds
// up the branch sums T' of both bauds and starts the minimum over the branches
// of each bit value, the third ends it and takes the difference, and the last
// one shifts the magnitude, saturates it symmetrically and takes the hard
// decision.
module ous_det_llr (
    clk,
    rst_n,
    llr_valid,
    llr_row,
    llr_pair,
    llr_row_end,
    llr_keep_hi,
    llr_alpha,
    llr_bm_lo,
    llr_bm_hi,
    llr_beta,
    llr_shift,
    llr_we,
    llr_wr_row,
    llr_wr_pair,
    llr_wr_row_end,
    llr_wr_data,
    llr_wr_bit,
    llr_wr_sat
);

  `include "ous_det_defs.vh"

  localparam integer BAUDS = 2;
  localparam integer PAIR_W = OUS_DET_LANE_W - 1;
  localparam integer SM_BUS_W = OUS_DET_STATES * OUS_DET_SM_W;
  localparam integer BM_BUS_W = OUS_DET_BRANCHES * OUS_DET_BM_W;
  localparam integer T_BUS_W = BAUDS * OUS_DET_BRANCHES * OUS_DET_SUM_W;
  localparam integer GROUPS = 2 * BAUDS;
  localparam integer GROUP_BRANCHES = OUS_DET_BRANCHES / 2;
  localparam integer PARTS = 4;
  localparam integer PART_BUS_W = GROUPS * PARTS * OUS_DET_SUM_W;
  localparam integer HALF_STATES = OUS_DET_STATES / 2;
  localparam integer LLR_LIMIT = (1 << (OUS_DET_LLR_W - 1)) - 1;
  localparam [OUS_DET_RAW_W-1:0] LLR_HIGH = LLR_LIMIT[OUS_DET_RAW_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire llr_valid;
  input wire [OUS_DET_ROW_AW-1:0] llr_row;
  input wire [PAIR_W-1:0] llr_pair;
  input wire llr_row_end;
  input wire llr_keep_hi;
  input wire [SM_BUS_W-1:0] llr_alpha;
  input wire [BM_BUS_W-1:0] llr_bm_lo;
  input wire [BM_BUS_W-1:0] llr_bm_hi;
  input wire [SM_BUS_W-1:0] llr_beta;
  input wire [OUS_DET_SHIFT_LLR_W-1:0] llr_shift;
  output wire llr_we;
  output wire [OUS_DET_ROW_AW-1:0] llr_wr_row;
  output wire [PAIR_W-1:0] llr_wr_pair;
  output wire llr_wr_row_end;
  output wire [BAUDS*OUS_DET_LLR_W-1:0] llr_wr_data;
  output wire [BAUDS-1:0] llr_wr_bit;
  output wire [BAUDS-1:0] llr_wr_sat;

  // Pair control along the stages
  reg  [                    3:1] llr_valid_q;
  reg  [     OUS_DET_ROW_AW-1:0] llr_row_s1;
  reg  [     OUS_DET_ROW_AW-1:0] llr_row_s2;
  reg  [     OUS_DET_ROW_AW-1:0] llr_row_s3;
  reg  [             PAIR_W-1:0] llr_pair_s1;
  reg  [             PAIR_W-1:0] llr_pair_s2;
  reg  [             PAIR_W-1:0] llr_pair_s3;
  reg  [                    3:1] llr_row_end_q;
  reg  [                    3:1] llr_keep_hi_q;

  // Datapath registers
  reg  [           SM_BUS_W-1:0] llr_alpha_rel_s1;
  reg  [           SM_BUS_W-1:0] llr_alpha_next_rel_s1;
  reg  [           SM_BUS_W-1:0] llr_beta_next_rel_s1;
  reg  [           SM_BUS_W-1:0] llr_beta_rel_s1;
  reg  [           BM_BUS_W-1:0] llr_bm_lo_s1;
  reg  [           BM_BUS_W-1:0] llr_bm_hi_s1;
  reg  [         PART_BUS_W-1:0] llr_part_s2;
  reg  [BAUDS*OUS_DET_RAW_W-1:0] llr_raw_s3;

  wire [           SM_BUS_W-1:0] llr_alpha_next;
  wire [           SM_BUS_W-1:0] llr_beta_next;
  wire [           SM_BUS_W-1:0] llr_alpha_rel;
  wire [           SM_BUS_W-1:0] llr_alpha_next_rel;
  wire [           SM_BUS_W-1:0] llr_beta_next_rel;
  wire [           SM_BUS_W-1:0] llr_beta_rel;
  wire [            T_BUS_W-1:0] llr_t;
  wire [         PART_BUS_W-1:0] llr_part;
  wire [BAUDS*OUS_DET_RAW_W-1:0] llr_raw;

  genvar state;
  genvar branch;
  genvar group;
  genvar part;
  genvar baud;

  // Pair control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_q   <= 3'b000;
      llr_row_s1    <= {OUS_DET_ROW_AW{1'b0}};
      llr_row_s2    <= {OUS_DET_ROW_AW{1'b0}};
      llr_row_s3    <= {OUS_DET_ROW_AW{1'b0}};
      llr_pair_s1   <= {PAIR_W{1'b0}};
      llr_pair_s2   <= {PAIR_W{1'b0}};
      llr_pair_s3   <= {PAIR_W{1'b0}};
      llr_row_end_q <= 3'b000;
      llr_keep_hi_q <= 3'b000;
    end else begin
      llr_valid_q   <= {llr_valid_q[2:1], llr_valid};
      llr_row_s1    <= llr_row;
      llr_row_s2    <= llr_row_s1;
      llr_row_s3    <= llr_row_s2;
      llr_pair_s1   <= llr_pair;
      llr_pair_s2   <= llr_pair_s1;
      llr_pair_s3   <= llr_pair_s2;
      llr_row_end_q <= {llr_row_end_q[2:1], llr_row_end};
      llr_keep_hi_q <= {llr_keep_hi_q[2:1], llr_keep_hi};
    end
  end

  // Stage 1: radix-2 intermediates. Branch b leaves state b mod 16 and
  // enters state b / 2, and the two candidates are ordered modulo 2^SM.
  generate
    for (state = 0; state < OUS_DET_STATES; state = state + 1) begin : g_radix2
      localparam integer LEAVE_A = 2 * (state % HALF_STATES);
      localparam integer BRANCH_A = OUS_DET_STATES * (state / HALF_STATES) + LEAVE_A;
      localparam integer BRANCH_B = state + OUS_DET_STATES;
      wire [OUS_DET_SM_W-1:0] alpha_0 = llr_alpha[OUS_DET_SM_W*LEAVE_A+:OUS_DET_SM_W] +
          {{(OUS_DET_SM_W - OUS_DET_BM_W) {1'b0}}, llr_bm_lo[OUS_DET_BM_W*BRANCH_A+:OUS_DET_BM_W]};
      wire [OUS_DET_SM_W-1:0] alpha_1 = llr_alpha[OUS_DET_SM_W*(LEAVE_A+1)+:OUS_DET_SM_W] +
          {{(OUS_DET_SM_W - OUS_DET_BM_W) {1'b0}},
           llr_bm_lo[OUS_DET_BM_W*(BRANCH_A+1)+:OUS_DET_BM_W]};
      wire [OUS_DET_SM_W-1:0] alpha_diff = alpha_1 - alpha_0;
      wire [OUS_DET_SM_W-1:0] beta_0 = llr_beta[OUS_DET_SM_W*(state/2)+:OUS_DET_SM_W] +
          {{(OUS_DET_SM_W - OUS_DET_BM_W) {1'b0}}, llr_bm_hi[OUS_DET_BM_W*state+:OUS_DET_BM_W]};
      wire [OUS_DET_SM_W-1:0] beta_1 = llr_beta[OUS_DET_SM_W*(BRANCH_B/2)+:OUS_DET_SM_W] +
          {{(OUS_DET_SM_W - OUS_DET_BM_W) {1'b0}}, llr_bm_hi[OUS_DET_BM_W*BRANCH_B+:OUS_DET_BM_W]};
      wire [OUS_DET_SM_W-1:0] beta_diff = beta_1 - beta_0;
      assign llr_alpha_next[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          alpha_diff[OUS_DET_SM_W-1] ? alpha_1 : alpha_0;
      assign llr_beta_next[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          beta_diff[OUS_DET_SM_W-1] ? beta_1 : beta_0;
    end

    // Metrics relative to state 0
    for (state = 0; state < OUS_DET_STATES; state = state + 1) begin : g_relative
      assign llr_alpha_rel[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          llr_alpha[OUS_DET_SM_W*state+:OUS_DET_SM_W] - llr_alpha[OUS_DET_SM_W-1:0];
      assign llr_alpha_next_rel[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          llr_alpha_next[OUS_DET_SM_W*state+:OUS_DET_SM_W] - llr_alpha_next[OUS_DET_SM_W-1:0];
      assign llr_beta_next_rel[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          llr_beta_next[OUS_DET_SM_W*state+:OUS_DET_SM_W] - llr_beta_next[OUS_DET_SM_W-1:0];
      assign llr_beta_rel[OUS_DET_SM_W*state+:OUS_DET_SM_W] =
          llr_beta[OUS_DET_SM_W*state+:OUS_DET_SM_W] - llr_beta[OUS_DET_SM_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    llr_alpha_rel_s1      <= llr_alpha_rel;
    llr_alpha_next_rel_s1 <= llr_alpha_next_rel;
    llr_beta_next_rel_s1  <= llr_beta_next_rel;
    llr_beta_rel_s1       <= llr_beta_rel;
    llr_bm_lo_s1          <= llr_bm_lo;
    llr_bm_hi_s1          <= llr_bm_hi;
  end

  // Stage 2: branch sums T' of baud k (alpha k, beta k+1) and k+1 (alpha k+1,
  // beta k+2), then each group of 16 branches (one bit value of one baud)
  // down to four partial minimums
  generate
    for (branch = 0; branch < OUS_DET_BRANCHES; branch = branch + 1) begin : g_branch
      localparam integer LEAVE = branch % OUS_DET_STATES;
      localparam integer ENTER = branch / 2;
      wire [OUS_DET_SM_W-1:0] a_lo = llr_alpha_rel_s1[OUS_DET_SM_W*LEAVE+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] b_lo = llr_beta_next_rel_s1[OUS_DET_SM_W*ENTER+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] a_hi = llr_alpha_next_rel_s1[OUS_DET_SM_W*LEAVE+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] b_hi = llr_beta_rel_s1[OUS_DET_SM_W*ENTER+:OUS_DET_SM_W];
      wire [OUS_DET_BM_W-1:0] m_lo = llr_bm_lo_s1[OUS_DET_BM_W*branch+:OUS_DET_BM_W];
      wire [OUS_DET_BM_W-1:0] m_hi = llr_bm_hi_s1[OUS_DET_BM_W*branch+:OUS_DET_BM_W];
      assign llr_t[OUS_DET_SUM_W*branch+:OUS_DET_SUM_W] =
          {a_lo[OUS_DET_SM_W-1], a_lo} + {b_lo[OUS_DET_SM_W-1], b_lo} +
          {{(OUS_DET_SUM_W - OUS_DET_BM_W) {1'b0}}, m_lo};
      assign llr_t[OUS_DET_SUM_W*(OUS_DET_BRANCHES+branch)+:OUS_DET_SUM_W] =
          {a_hi[OUS_DET_SM_W-1], a_hi} + {b_hi[OUS_DET_SM_W-1], b_hi} +
          {{(OUS_DET_SUM_W - OUS_DET_BM_W) {1'b0}}, m_hi};
    end

    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam integer BASE = GROUP_BRANCHES * group + (GROUP_BRANCHES / PARTS) * part;
        wire signed [OUS_DET_SUM_W-1:0] t0 = llr_t[OUS_DET_SUM_W*BASE+:OUS_DET_SUM_W];
        wire signed [OUS_DET_SUM_W-1:0] t1 = llr_t[OUS_DET_SUM_W*(BASE+1)+:OUS_DET_SUM_W];
        wire signed [OUS_DET_SUM_W-1:0] t2 = llr_t[OUS_DET_SUM_W*(BASE+2)+:OUS_DET_SUM_W];
        wire signed [OUS_DET_SUM_W-1:0] t3 = llr_t[OUS_DET_SUM_W*(BASE+3)+:OUS_DET_SUM_W];
        wire signed [OUS_DET_SUM_W-1:0] m01 = (t1 < t0) ? t1 : t0;
        wire signed [OUS_DET_SUM_W-1:0] m23 = (t3 < t2) ? t3 : t2;
        assign llr_part[OUS_DET_SUM_W*(PARTS*group+part)+:OUS_DET_SUM_W] = (m23 < m01) ? m23 : m01;
      end
    end
  endgenerate

  always @(posedge clk) begin
    llr_part_s2 <= llr_part;
  end

  // Stage 3: minimum of each group and the raw LLR of each baud. Groups 0
  // and 2 hold bit 0 of bauds k and k+1, groups 1 and 3 bit 1.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_min
      wire signed [OUS_DET_SUM_W-1:0] p0 = llr_part_s2[OUS_DET_SUM_W*(PARTS*group)+:OUS_DET_SUM_W];
      wire signed [OUS_DET_SUM_W-1:0] p1 =
          llr_part_s2[OUS_DET_SUM_W*(PARTS*group+1)+:OUS_DET_SUM_W];
      wire signed [OUS_DET_SUM_W-1:0] p2 =
          llr_part_s2[OUS_DET_SUM_W*(PARTS*group+2)+:OUS_DET_SUM_W];
      wire signed [OUS_DET_SUM_W-1:0] p3 =
          llr_part_s2[OUS_DET_SUM_W*(PARTS*group+3)+:OUS_DET_SUM_W];
      wire signed [OUS_DET_SUM_W-1:0] m01 = (p1 < p0) ? p1 : p0;
      wire signed [OUS_DET_SUM_W-1:0] m23 = (p3 < p2) ? p3 : p2;
      wire signed [OUS_DET_SUM_W-1:0] best = (m23 < m01) ? m23 : m01;
    end

    for (baud = 0; baud < BAUDS; baud = baud + 1) begin : g_raw
      assign llr_raw[OUS_DET_RAW_W*baud+:OUS_DET_RAW_W] = g_min[2*baud].best - g_min[2*baud+1].best;
    end
  endgenerate

  always @(posedge clk) begin
    llr_raw_s3 <= llr_raw;
  end

  // Stage 4: delivered LLR, hard decision and saturation, written into the
  // output buffer at the end of this cycle
  generate
    for (baud = 0; baud < BAUDS; baud = baud + 1) begin : g_out
      wire [OUS_DET_RAW_W-1:0] raw = llr_raw_s3[OUS_DET_RAW_W*baud+:OUS_DET_RAW_W];
      wire sign = raw[OUS_DET_RAW_W-1];
      wire [OUS_DET_RAW_W-1:0] mag = (raw ^ {OUS_DET_RAW_W{sign}}) +
          {{(OUS_DET_RAW_W - 1) {1'b0}}, sign};
      wire [OUS_DET_RAW_W-1:0] shifted = mag >> llr_shift;
      wire saturated = (shifted > LLR_HIGH);
      wire [OUS_DET_LLR_W-1:0] level = saturated ? LLR_HIGH[OUS_DET_LLR_W-1:0] :
          shifted[OUS_DET_LLR_W-1:0];
      wire [OUS_DET_LLR_W-1:0] level_neg = -level;
      assign llr_wr_data[OUS_DET_LLR_W*baud+:OUS_DET_LLR_W] = sign ? level_neg : level;
      assign llr_wr_bit[baud] = !sign && (raw != {OUS_DET_RAW_W{1'b0}});
    end
  endgenerate

  assign llr_we = llr_valid_q[3];
  assign llr_wr_row = llr_row_s3;
  assign llr_wr_pair = llr_pair_s3;
  assign llr_wr_row_end = llr_row_end_q[3];
  assign llr_wr_sat = {g_out[1].saturated && llr_keep_hi_q[3], g_out[0].saturated};

endmodule
