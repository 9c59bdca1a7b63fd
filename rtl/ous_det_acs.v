// Radix-4 add-compare-select over the 16 states, one step a cycle. Each state
// adds the two-baud path sums to the metrics of its four predecessors (forward)
// or successors (backward) and keeps the smallest. Metrics wrap modulo
// 2^OUS_DET_SM_W, and the four candidates are ordered by the sign of their
// pairwise differences, which is exact while their spread stays below half
// the range. The metrics are cleared in the cycle before a step marked
// first, so that step starts from all zeros with no gate in the loop.
module ous_det_acs (
    clk,
    acs_valid,
    acs_first_next,
    acs_sum,
    acs_prev
);

  `include "ous_det_defs.vh"

  parameter integer FORWARD = 1;

  localparam integer PATHS = 2 * OUS_DET_BRANCHES;
  localparam integer SUM_BM_W = OUS_DET_BM_W + 1;
  localparam integer SUM_BUS_W = PATHS * SUM_BM_W;
  localparam integer SM_BUS_W = OUS_DET_STATES * OUS_DET_SM_W;
  localparam integer WAYS = 4;

  input wire clk;
  input wire acs_valid;
  input wire acs_first_next;
  input wire [SUM_BUS_W-1:0] acs_sum;
  output wire [SM_BUS_W-1:0] acs_prev;

  reg  [SM_BUS_W-1:0] acs_metric_q;
  wire [SM_BUS_W-1:0] acs_next;

  genvar state;
  genvar way;

  assign acs_prev = acs_metric_q;

  // Candidates of each state. Path p runs from state p mod 16 to state p / 4.
  generate
    for (state = 0; state < OUS_DET_STATES; state = state + 1) begin : g_state
      wire [WAYS*OUS_DET_SM_W-1:0] cand;

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam integer PATH = (FORWARD != 0) ? WAYS * state + way : state + OUS_DET_STATES * way;
        localparam integer OTHER = (FORWARD != 0) ? PATH % OUS_DET_STATES : PATH / WAYS;
        wire [SUM_BM_W-1:0] sum = acs_sum[SUM_BM_W*PATH+:SUM_BM_W];
        assign cand[OUS_DET_SM_W*way+:OUS_DET_SM_W] = acs_prev[OUS_DET_SM_W*OTHER+:OUS_DET_SM_W] +
            {{(OUS_DET_SM_W - SUM_BM_W) {1'b0}}, sum};
      end

      // Pairwise order, ties to the lower way
      wire [OUS_DET_SM_W-1:0] c0 = cand[0+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] c1 = cand[OUS_DET_SM_W+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] c2 = cand[2*OUS_DET_SM_W+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] c3 = cand[3*OUS_DET_SM_W+:OUS_DET_SM_W];
      wire [OUS_DET_SM_W-1:0] d10 = c1 - c0;
      wire [OUS_DET_SM_W-1:0] d20 = c2 - c0;
      wire [OUS_DET_SM_W-1:0] d30 = c3 - c0;
      wire [OUS_DET_SM_W-1:0] d21 = c2 - c1;
      wire [OUS_DET_SM_W-1:0] d31 = c3 - c1;
      wire [OUS_DET_SM_W-1:0] d32 = c3 - c2;
      wire lt10 = d10[OUS_DET_SM_W-1];
      wire lt20 = d20[OUS_DET_SM_W-1];
      wire lt30 = d30[OUS_DET_SM_W-1];
      wire lt21 = d21[OUS_DET_SM_W-1];
      wire lt31 = d31[OUS_DET_SM_W-1];
      wire lt32 = d32[OUS_DET_SM_W-1];
      wire pick0 = !lt10 && !lt20 && !lt30;
      wire pick1 = lt10 && !lt21 && !lt31;
      wire pick2 = lt20 && lt21 && !lt32;
      wire pick3 = lt30 && lt31 && lt32;

      assign acs_next[OUS_DET_SM_W*state+:OUS_DET_SM_W] = (c0 & {OUS_DET_SM_W{pick0}}) |
          (c1 & {OUS_DET_SM_W{pick1}}) | (c2 & {OUS_DET_SM_W{pick2}}) | (c3 & {OUS_DET_SM_W{pick3}});
    end
  endgenerate

  always @(posedge clk) begin
    if (acs_first_next) begin
      acs_metric_q <= {SM_BUS_W{1'b0}};
    end else if (acs_valid) begin
      acs_metric_q <= acs_next;
    end
  end

endmodule
