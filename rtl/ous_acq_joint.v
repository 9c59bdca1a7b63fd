// Stage J of acquisition with two readers. We combine the group sums of
// both readers through the joint taps' response at a quarter turn per baud,
// H_0 S(0) + H_1 S(1), one cycle behind the beat's flags. The response is
// loaded as Booth digits on every beat outside a sector and held from the
// start beat on.
module ous_acq_joint (
    clk,
    rst_n,
    dm_sf,
    dm_hold,
    dm_block,
    dm_present,
    dm_ends,
    dm_sum_i,
    dm_sum_q,
    cfg_jeq,
    jt_sf,
    jt_hold,
    jt_block,
    jt_present,
    jt_ends,
    jt_sum_i,
    jt_sum_q
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer READERS = 2;
  localparam integer MW = OUS_ACQ_BLOCK_W;
  localparam integer GW = OUS_ACQ_PROD_W + 3;
  localparam integer GROUPS = 3;
  localparam integer SUM_BUS_W = GROUPS * READERS * GW;
  localparam integer RESP_W = OUS_JEQ_TAP_W + 2;
  localparam integer CG_W = GW + RESP_W + 1;
  localparam integer TAPS = READERS * OUS_JEQ_TAPS;
  localparam integer CENTER = OUS_JEQ_TAPS / 2;
  localparam integer WORD_W = 32;
  localparam integer PARTS = 3;
  localparam integer RESPONSES = PARTS * READERS;
  localparam integer DIGITS = RESP_W / 2;
  localparam integer DIGIT_W = 3 * DIGITS;
  localparam integer TERMS = 4;
  localparam integer ROWS = TERMS * (DIGITS + 1);
  localparam integer JEQ_BITS = OUS_JEQ_TAPS * WORD_W;

  input wire clk;
  input wire rst_n;
  input wire [OUS_SF_W-1:0] dm_sf;
  input wire dm_hold;
  input wire [MW-1:0] dm_block;
  input wire [GROUPS-1:0] dm_present;
  input wire [GROUPS-1:0] dm_ends;
  input wire [SUM_BUS_W-1:0] dm_sum_i;
  input wire [SUM_BUS_W-1:0] dm_sum_q;
  input wire [JEQ_BITS-1:0] cfg_jeq;
  output reg [OUS_SF_W-1:0] jt_sf;
  output reg jt_hold;
  output reg [MW-1:0] jt_block;
  output reg [GROUPS-1:0] jt_present;
  output reg [GROUPS-1:0] jt_ends;
  output wire [GROUPS*CG_W-1:0] jt_sum_i;
  output wire [GROUPS*CG_W-1:0] jt_sum_q;

  genvar group;
  genvar tap_index;
  genvar part;
  genvar term;
  genvar digit;
  genvar response;
  integer r;

  // The capture lock keeps the staging steady from the rise, so the value
  // loaded before the start beat is the one staged at the rise.
  wire jt_start = dm_sf[OUS_SF_START] & ~dm_sf[OUS_SF_ZERR];
  wire jt_stop = dm_sf[OUS_SF_END];
  reg jt_open_q;
  wire jt_load = ~jt_start & (~jt_open_q | jt_stop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jt_open_q <= 1'b0;
    end else if (jt_start) begin
      jt_open_q <= 1'b1;
    end else if (jt_stop) begin
      jt_open_q <= 1'b0;
    end
  end

  // Taps, reader by reader
  wire signed [RESP_W-1:0] jt_tap[0:TAPS-1];
  wire [RESP_W-1:0] jt_resp_cfg[0:RESPONSES-1];
  reg [DIGIT_W-1:0] jt_resp_digits_q[0:RESPONSES-1];

  generate
    for (tap_index = 0; tap_index < TAPS; tap_index = tap_index + 1) begin : g_tap
      localparam integer LSB = WORD_W * (tap_index % OUS_JEQ_TAPS) +
          ((tap_index < OUS_JEQ_TAPS) ? OUS_ZF_JEQ0_LSB : OUS_ZF_JEQ1_LSB);
      assign jt_tap[tap_index] = {
        {(RESP_W - OUS_JEQ_TAP_W) {cfg_jeq[LSB+OUS_JEQ_TAP_W-1]}}, cfg_jeq[LSB+:OUS_JEQ_TAP_W]
      };
    end

    // Real part, imaginary part and its negation
    for (tap_index = 0; tap_index < READERS; tap_index = tap_index + 1) begin : g_resp
      localparam integer MID = OUS_JEQ_TAPS * tap_index + CENTER;
      wire signed [RESP_W-1:0] re = jt_tap[MID] - jt_tap[MID-2] - jt_tap[MID+2];
      wire signed [RESP_W-1:0] im = jt_tap[MID-1] - jt_tap[MID+1];

      assign jt_resp_cfg[PARTS*tap_index]   = re;
      assign jt_resp_cfg[PARTS*tap_index+1] = im;
      assign jt_resp_cfg[PARTS*tap_index+2] = -im;
    end
  endgenerate

  // Response digits
  wire [DIGIT_W-1:0] jt_resp_digits[0:RESPONSES-1];

  generate
    for (response = 0; response < RESPONSES; response = response + 1) begin : g_booth
      ous_booth #(
          .WIDTH(RESP_W)
      ) u_booth (
          .value (jt_resp_cfg[response]),
          .digits(jt_resp_digits[response])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < RESPONSES; r = r + 1) begin
        jt_resp_digits_q[r] <= {DIGIT_W{1'b0}};
      end
    end else if (jt_load) begin
      for (r = 0; r < RESPONSES; r = r + 1) begin
        jt_resp_digits_q[r] <= jt_resp_digits[r];
      end
    end
  end

  // Beat flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jt_sf <= {OUS_SF_W{1'b0}};
      jt_hold <= 1'b0;
      jt_block <= {MW{1'b0}};
      jt_present <= {GROUPS{1'b0}};
      jt_ends <= {GROUPS{1'b0}};
    end else begin
      jt_sf <= dm_sf;
      jt_hold <= dm_hold;
      jt_block <= dm_block;
      jt_present <= dm_present;
      jt_ends <= dm_ends;
    end
  end

  // Both parts of each group. The Booth rows of all four products of a part
  // share one carry-save tree and one prefix add, because four multipliers
  // with an add after each do not fit in the cycle.
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GW-1:0] i0 = dm_sum_i[GW*group+:GW];
      wire [GW-1:0] q0 = dm_sum_q[GW*group+:GW];
      wire [GW-1:0] i1 = dm_sum_i[GW*(GROUPS+group)+:GW];
      wire [GW-1:0] q1 = dm_sum_q[GW*(GROUPS+group)+:GW];
      wire [TERMS*GW-1:0] samples_i = {q1, i1, q0, i0};
      wire [TERMS*GW-1:0] samples_q = {i1, q1, i0, q0};

      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [ROWS*CG_W-1:0] rows;
        wire [2*CG_W-1:0] pair;
        wire [CG_W-1:0] total_next;
        reg [CG_W-1:0] total;

        // I: re0 i0 - im0 q0 + re1 i1 - im1 q1, Q: re0 q0 + im0 i0 + re1 q1 + im1 i1
        for (term = 0; term < TERMS; term = term + 1) begin : g_term
          localparam integer RESP = PARTS * (term / 2) + ((term % 2 == 0) ? 0 : (part == 0) ? 2 : 1);
          wire [  GW-1:0] sample = (part == 0) ? samples_i[term*GW+:GW] : samples_q[term*GW+:GW];
          wire [CG_W-1:0] once = {{(CG_W - GW) {sample[GW-1]}}, sample};
          wire [CG_W-1:0] twice = once << 1;
          wire [CG_W-1:0] correction;

          for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
            wire one = jt_resp_digits_q[RESP][3*digit];
            wire two = jt_resp_digits_q[RESP][3*digit+1];
            wire neg = jt_resp_digits_q[RESP][3*digit+2];
            wire [CG_W-1:0] magnitude = ({CG_W{one}} & once) | ({CG_W{two}} & twice);
            wire [CG_W-1:0] signed_row = {CG_W{neg}} ^ magnitude;

            assign rows[(term*(DIGITS+1)+digit)*CG_W+:CG_W] = signed_row << (2 * digit);
            assign correction[2*digit+:2] = {1'b0, neg};
          end

          assign correction[CG_W-1:2*DIGITS] = {(CG_W - 2 * DIGITS) {1'b0}};
          assign rows[(term*(DIGITS+1)+DIGITS)*CG_W+:CG_W] = correction;
        end

        ous_tl_csa #(
            .OPERANDS(ROWS),
            .WIDTH   (CG_W),
            .RESULTS (2)
        ) u_sum (
            .operands(rows),
            .total   (pair)
        );

        ous_prefix_add #(
            .WIDTH(CG_W)
        ) u_total_add (
            .a       (pair[0+:CG_W]),
            .b       (pair[CG_W+:CG_W]),
            .subtract(1'b0),
            .sum     (total_next),
            .carry   (),
            .sign    ()
        );

        always @(posedge clk) begin
          total <= total_next;
        end
      end

      assign jt_sum_i[CG_W*group+:CG_W] = g_part[0].total;
      assign jt_sum_q[CG_W*group+:CG_W] = g_part[1].total;
    end
  endgenerate

endmodule
