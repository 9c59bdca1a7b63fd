// Sum of products of joint taps and baud samples, reduced to PARTS
// carry-save words, with the rounding half when ROUND is set. The taps come
// as registered radix-4 Booth digits, so each product is five selected rows
// of the sample and a correction word, and every row of every product goes
// into one carry-save tree.
module ous_jeq_mac (
    jeq_digits,
    jeq_samples,
    jeq_part
);

  parameter integer TERMS = 10;
  parameter integer ROUND = 0;
  parameter integer PARTS = 2;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROWS = OUS_JEQ_TAP_W / 2;
  localparam integer DIGIT_W = 3 * ROWS;
  localparam integer OPERANDS = TERMS * (ROWS + 1) + 1;
  localparam [OUS_JEQ_SUM_W-1:0] ROUND_HALF = (ROUND != 0) ? (1 << (OUS_JEQ_SHIFT - 1)) : 0;

  // Digit j of a term is {neg, two, one} in bits [3j+2:3j]
  input wire [TERMS*DIGIT_W-1:0] jeq_digits;
  input wire [TERMS*OUS_ITP_W-1:0] jeq_samples;
  output wire [PARTS*OUS_JEQ_SUM_W-1:0] jeq_part;

  wire [OPERANDS*OUS_JEQ_SUM_W-1:0] jeq_rows;

  genvar term;
  genvar row;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [OUS_ITP_W-1:0] sample = jeq_samples[term*OUS_ITP_W+:OUS_ITP_W];
      wire [OUS_JEQ_SUM_W-1:0] once = {{(OUS_JEQ_SUM_W - OUS_ITP_W) {sample[OUS_ITP_W-1]}}, sample};
      wire [OUS_JEQ_SUM_W-1:0] twice = once << 1;
      wire [OUS_JEQ_SUM_W-1:0] correction;

      // Row j is the sample times digit j at weight 4^j. A negative digit
      // inverts the row, and its plus one goes into the correction word.
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire one = jeq_digits[term*DIGIT_W+3*row];
        wire two = jeq_digits[term*DIGIT_W+3*row+1];
        wire neg = jeq_digits[term*DIGIT_W+3*row+2];
        wire [OUS_JEQ_SUM_W-1:0] magnitude = ({OUS_JEQ_SUM_W{one}} & once) |
            ({OUS_JEQ_SUM_W{two}} & twice);
        wire [OUS_JEQ_SUM_W-1:0] signed_row = {OUS_JEQ_SUM_W{neg}} ^ magnitude;

        assign jeq_rows[(term*(ROWS+1)+row)*OUS_JEQ_SUM_W+:OUS_JEQ_SUM_W] = signed_row << (2 * row);
        assign correction[2*row+:2] = {1'b0, neg};
      end

      assign correction[OUS_JEQ_SUM_W-1:2*ROWS] = {(OUS_JEQ_SUM_W - 2 * ROWS) {1'b0}};
      assign jeq_rows[(term*(ROWS+1)+ROWS)*OUS_JEQ_SUM_W+:OUS_JEQ_SUM_W] = correction;
    end
  endgenerate

  assign jeq_rows[(OPERANDS-1)*OUS_JEQ_SUM_W+:OUS_JEQ_SUM_W] = ROUND_HALF;

  ous_tl_csa #(
      .OPERANDS(OPERANDS),
      .WIDTH   (OUS_JEQ_SUM_W),
      .RESULTS (PARTS)
  ) u_sum (
      .operands(jeq_rows),
      .total   (jeq_part)
  );

endmodule
