// Preamble demodulator of acquisition. Each sample's position in bauds,
// kept a beat ahead from the reciprocal step, gives its block and its angle
// on the preamble's quarter turn per baud. The samples are turned by that
// angle and summed into up to three groups a beat, tagged by block, since a
// beat of at most seven bauds touches at most three blocks of four.
module ous_acq_demod #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    fse_data,
    fse_sf,
    fse_hold,
    cfg_rstep,
    cfg_acq_win,
    cfg_offset,
    dm_sf,
    dm_hold,
    dm_block,
    dm_present,
    dm_ends,
    dm_sum_i,
    dm_sum_q
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = OUS_LANES * OUS_FSE_W;
  localparam integer PW = OUS_ACQ_POS_W;
  localparam integer FRAC = OUS_RSTEP_W;
  localparam integer INT_W = PW - FRAC;
  localparam integer MW = OUS_ACQ_BLOCK_W;
  localparam integer PRW = OUS_ACQ_PROD_W;
  localparam integer GW = PRW + 3;
  localparam integer ANG_LSB = FRAC - 6;
  localparam integer ANG_W = OUS_ACQ_TRIG_W;
  localparam integer OFS_W = FRAC + 2;
  localparam integer POINTS = OUS_LANES + 1;
  localparam integer GROUPS = 3;
  localparam integer SUM_BUS_W = GROUPS * READERS * GW;

  input wire clk;
  input wire rst_n;
  input wire [READERS*BEAT_W-1:0] fse_data;
  input wire [OUS_SF_W-1:0] fse_sf;
  input wire fse_hold;
  input wire [OUS_RSTEP_W-1:0] cfg_rstep;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the settle and block fields are read here
  input wire [31:0] cfg_acq_win;
  // Offsets turn the angles of a second reader only
  input wire [READERS*OUS_ZF_OFS_W-1:0] cfg_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [OUS_SF_W-1:0] dm_sf;
  output reg dm_hold;
  output reg [MW-1:0] dm_block;
  output reg [GROUPS-1:0] dm_present;
  output reg [GROUPS-1:0] dm_ends;
  output wire [SUM_BUS_W-1:0] dm_sum_i;
  output wire [SUM_BUS_W-1:0] dm_sum_q;

  genvar lane;
  genvar reader;
  genvar group;
  integer j;

  // Multiples 0 to 8 of the reciprocal step. They follow cfg_rstep one cycle
  // behind, which the capture lock keeps steady around a start beat, and are
  // held from the start beat on.
  wire dm_start = fse_sf[OUS_SF_START] & ~fse_sf[OUS_SF_ZERR];
  reg [PW-1:0] dm_rmul_cfg[0:POINTS-1];
  reg [PW-1:0] dm_rmul_held[0:POINTS-1];

  always @(posedge clk) begin
    for (j = 0; j < POINTS; j = j + 1) begin
      dm_rmul_cfg[j] <= j * {{(PW - OUS_RSTEP_W) {1'b0}}, cfg_rstep};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < POINTS; j = j + 1) dm_rmul_held[j] <= {PW{1'b0}};
    end else if (dm_start) begin
      for (j = 0; j < POINTS; j = j + 1) dm_rmul_held[j] <= dm_rmul_cfg[j];
    end
  end

  // Positions of the lanes of the next beat and of its following sample,
  // kept ready a beat ahead. A start beat takes the multiples of R instead.
  reg [PW-1:0] dm_pos_next[0:POINTS-1];
  reg dm_past;
  wire [PW-1:0] dm_pos[0:POINTS-1];
  wire [PW-1:0] dm_beat_len = dm_start ? dm_rmul_cfg[OUS_LANES] : dm_rmul_held[OUS_LANES];

  generate
    for (lane = 0; lane < POINTS; lane = lane + 1) begin : g_pos
      assign dm_pos[lane] = dm_start ? dm_rmul_cfg[lane] : dm_pos_next[lane];

      always @(posedge clk) begin
        dm_pos_next[lane] <= dm_pos[lane] + dm_beat_len;
      end
    end
  endgenerate

  // Positions past 2^15 bauds are far beyond block 63, and the flag stops
  // the integer part from wrapping back into the window.
  wire dm_past_now = ~dm_start & dm_past;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_past <= 1'b0;
    end else begin
      dm_past <= dm_past_now | dm_pos[OUS_LANES][PW-1];
    end
  end

  // Angles, with the second reader's offset taken off its positions
  wire [ANG_W-1:0] dm_angle[0:READERS*OUS_LANES-1];

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_angle
      if (READERS == 1) begin : g_plain
        for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_lane
          assign dm_angle[lane] = dm_pos[lane][ANG_LSB+:ANG_W];
        end
      end else begin : g_offset
        // U_r = (o_r R) >>> 6, taken off the lane multiples of R, and the
        // positions modulo four bauds kept a beat ahead as for reader 0.
        // U_r is registered like the multiples, so both come from the fields
        // of cycle s + 5. The core clamps o_r to [-128, 128] in that cycle,
        // as it does for the interpolator.
        wire signed [OUS_ZF_OFS_W-1:0] offset = cfg_offset[OUS_ZF_OFS_W*reader+:OUS_ZF_OFS_W];
        /* verilator lint_off UNUSEDSIGNAL */
        // The angle needs the offset modulo four bauds only
        wire signed [OUS_RSTEP_W+OUS_ZF_OFS_W:0] offset_prod = offset * $signed({1'b0, cfg_rstep});
        /* verilator lint_on UNUSEDSIGNAL */
        reg [OFS_W-1:0] offset_pos;
        reg [OFS_W-1:0] lane_cfg[0:OUS_LANES-1];
        reg [OFS_W-1:0] lane_next[0:OUS_LANES-1];

        always @(posedge clk) begin
          offset_pos <= offset_prod[6+:OFS_W];
          for (j = 0; j < OUS_LANES; j = j + 1) begin
            lane_cfg[j] <= dm_rmul_cfg[j][OFS_W-1:0] - offset_pos;
          end
        end

        for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_lane
          /* verilator lint_off UNUSEDSIGNAL */
          wire [OFS_W-1:0] angle_pos = dm_start ? lane_cfg[lane] : lane_next[lane];
          /* verilator lint_on UNUSEDSIGNAL */

          always @(posedge clk) begin
            lane_next[lane] <= angle_pos + dm_beat_len[OFS_W-1:0];
          end

          assign dm_angle[OUS_LANES*reader+lane] = angle_pos[ANG_LSB+:ANG_W];
        end
      end
    end
  endgenerate

  // Settle and block size, captured on the start beat
  reg [OUS_ZF_SETTLE_W-1:0] dm_settle_q;
  reg [1:0] dm_lb_q;
  wire [1:0] dm_code = cfg_acq_win[OUS_ZF_BLOCK_LSB+:OUS_ZF_BLOCK_W];
  wire [1:0] dm_lb_cfg = (dm_code == 2'd3) ? 2'd2 : dm_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_settle_q <= {OUS_ZF_SETTLE_W{1'b0}};
      dm_lb_q <= 2'd0;
    end else if (dm_start) begin
      dm_settle_q <= cfg_acq_win[OUS_ZF_SETTLE_LSB+:OUS_ZF_SETTLE_W];
      dm_lb_q <= dm_lb_cfg;
    end
  end

  wire [OUS_ZF_SETTLE_W-1:0] dm_settle = dm_start ?
      cfg_acq_win[OUS_ZF_SETTLE_LSB+:OUS_ZF_SETTLE_W] : dm_settle_q;
  wire [1:0] dm_lb = dm_start ? dm_lb_cfg : dm_lb_q;

  // S1: block of every point, tags against the block of lane 0
  wire [POINTS-1:0] dm_in;
  wire [MW-1:0] dm_block_of[0:POINTS-1];

  generate
    for (lane = 0; lane < POINTS; lane = lane + 1) begin : g_block
      wire [INT_W-1:0] whole = dm_pos[lane][PW-1:FRAC];
      wire [  INT_W:0] rel = {1'b0, whole} - {{(INT_W + 1 - OUS_ZF_SETTLE_W) {1'b0}}, dm_settle};
      wire [  INT_W:0] index = rel >> ({1'b0, dm_lb} + 3'd2);
      assign dm_in[lane] = ~rel[INT_W] & ~whole[INT_W-1] & ~dm_past_now & ~(|index[INT_W:MW]);
      assign dm_block_of[lane] = index[MW-1:0];
    end
  endgenerate

  wire dm_active = fse_sf[OUS_SF_ACTIVE];
  wire [MW-1:0] dm_ref = dm_in[0] ? dm_block_of[0] : {MW{1'b0}};

  reg [MW-1:0] dm_ref_s2;
  reg [1:0] dm_tag_s2[0:OUS_LANES-1];
  reg [OUS_LANES-1:0] dm_in_s2;
  reg dm_next_same_s2;
  reg [MW-1:0] dm_next_tag_s2;
  reg [OUS_SF_W-1:0] dm_sf_s2;
  reg dm_hold_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_ref_s2 <= {MW{1'b0}};
      for (j = 0; j < OUS_LANES; j = j + 1) dm_tag_s2[j] <= 2'd0;
      dm_in_s2 <= {OUS_LANES{1'b0}};
      dm_next_same_s2 <= 1'b0;
      dm_next_tag_s2 <= {MW{1'b0}};
      dm_sf_s2 <= {OUS_SF_W{1'b0}};
      dm_hold_s2 <= 1'b0;
    end else begin
      dm_ref_s2 <= dm_ref;
      for (j = 0; j < OUS_LANES; j = j + 1) begin
        dm_tag_s2[j] <= dm_block_of[j][1:0] - dm_ref[1:0];
      end
      dm_in_s2 <= dm_in[OUS_LANES-1:0] & {OUS_LANES{dm_active}};
      dm_next_same_s2 <= dm_in[OUS_LANES];
      dm_next_tag_s2 <= dm_block_of[OUS_LANES] - dm_ref;
      dm_sf_s2 <= fse_sf;
      dm_hold_s2 <= fse_hold;
    end
  end

  // S1: turn every sample by its angle
  reg signed [PRW-1:0] dm_prod_i_s2[0:READERS*OUS_LANES-1];
  reg signed [PRW-1:0] dm_prod_q_s2[0:READERS*OUS_LANES-1];

  generate
    for (lane = 0; lane < READERS * OUS_LANES; lane = lane + 1) begin : g_turn
      wire [ANG_W-1:0] cosine;
      wire [ANG_W-1:0] nsine;
      wire signed [OUS_FSE_W-1:0] sample = fse_data[OUS_FSE_W*lane+:OUS_FSE_W];

      ous_acq_trig u_trig (
          .acq_angle(dm_angle[lane]),
          .acq_cos  (cosine),
          .acq_nsin (nsine)
      );

      // Products stay within 512 x 127, so 17 bits hold them
      wire signed [PRW-1:0] prod_i = sample * $signed(cosine);
      wire signed [PRW-1:0] prod_q = sample * $signed(nsine);

      always @(posedge clk) begin
        dm_prod_i_s2[lane] <= prod_i;
        dm_prod_q_s2[lane] <= prod_q;
      end
    end
  endgenerate

  // S2: masked sums per group, down to two halves of the beat
  reg signed [GW-1:0] dm_half_i_s3[0:2*GROUPS*READERS-1];
  reg signed [GW-1:0] dm_half_q_s3[0:2*GROUPS*READERS-1];

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_sum_reader
      for (group = 0; group < GROUPS; group = group + 1) begin : g_sum_group
        wire signed [GW-1:0] term_i[0:OUS_LANES-1];
        wire signed [GW-1:0] term_q[0:OUS_LANES-1];

        for (lane = 0; lane < OUS_LANES; lane = lane + 1) begin : g_term
          wire take = dm_in_s2[lane] & (dm_tag_s2[lane] == group);
          assign term_i[lane] = take ? {{(GW - PRW) {dm_prod_i_s2[OUS_LANES*reader+lane][PRW-1]}},
                                        dm_prod_i_s2[OUS_LANES*reader+lane]} : {GW{1'b0}};
          assign term_q[lane] = take ? {{(GW - PRW) {dm_prod_q_s2[OUS_LANES*reader+lane][PRW-1]}},
                                        dm_prod_q_s2[OUS_LANES*reader+lane]} : {GW{1'b0}};
        end

        always @(posedge clk) begin
          dm_half_i_s3[2*(GROUPS*reader+group)]   <= term_i[0] + term_i[1] + term_i[2] + term_i[3];
          dm_half_i_s3[2*(GROUPS*reader+group)+1] <= term_i[4] + term_i[5] + term_i[6] + term_i[7];
          dm_half_q_s3[2*(GROUPS*reader+group)]   <= term_q[0] + term_q[1] + term_q[2] + term_q[3];
          dm_half_q_s3[2*(GROUPS*reader+group)+1] <= term_q[4] + term_q[5] + term_q[6] + term_q[7];
        end
      end
    end
  endgenerate

  // Groups present and ending in this beat
  reg [GROUPS-1:0] dm_present_s3;
  reg [MW-1:0] dm_ref_s3;
  reg dm_next_same_s3;
  reg [MW-1:0] dm_next_tag_s3;
  reg [OUS_SF_W-1:0] dm_sf_s3;
  reg dm_hold_s3;
  reg [GROUPS-1:0] dm_present_now;

  always @(*) begin
    dm_present_now = {GROUPS{1'b0}};
    for (j = 0; j < OUS_LANES; j = j + 1) begin
      if (dm_in_s2[j] && dm_tag_s2[j] != 2'd3) dm_present_now[dm_tag_s2[j]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_present_s3 <= {GROUPS{1'b0}};
      dm_ref_s3 <= {MW{1'b0}};
      dm_next_same_s3 <= 1'b0;
      dm_next_tag_s3 <= {MW{1'b0}};
      dm_sf_s3 <= {OUS_SF_W{1'b0}};
      dm_hold_s3 <= 1'b0;
    end else begin
      dm_present_s3 <= dm_present_now;
      dm_ref_s3 <= dm_ref_s2;
      dm_next_same_s3 <= dm_next_same_s2;
      dm_next_tag_s3 <= dm_next_tag_s2;
      dm_sf_s3 <= dm_sf_s2;
      dm_hold_s3 <= dm_hold_s2;
    end
  end

  // S3: whole-beat sums. A group ends here when a later group follows it,
  // or when it is the last one and the next sample lies in another block.
  wire dm_last_open = dm_next_same_s3 && dm_next_tag_s3 == 6'd2;
  wire dm_mid_open = dm_next_same_s3 && dm_next_tag_s3 == 6'd1;
  wire dm_first_open = dm_next_same_s3 && dm_next_tag_s3 == 6'd0;
  wire [GROUPS-1:0] dm_ends_now = {
    dm_present_s3[2] & ~dm_last_open,
    dm_present_s3[1] & (dm_present_s3[2] | ~dm_mid_open),
    dm_present_s3[0] & (dm_present_s3[1] | ~dm_first_open)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_sf <= {OUS_SF_W{1'b0}};
      dm_hold <= 1'b0;
      dm_block <= {MW{1'b0}};
      dm_present <= {GROUPS{1'b0}};
      dm_ends <= {GROUPS{1'b0}};
    end else begin
      dm_sf <= dm_sf_s3;
      dm_hold <= dm_hold_s3;
      dm_block <= dm_ref_s3;
      dm_present <= dm_present_s3;
      dm_ends <= dm_ends_now;
    end
  end

  generate
    for (group = 0; group < GROUPS * READERS; group = group + 1) begin : g_whole
      reg signed [GW-1:0] sum_i;
      reg signed [GW-1:0] sum_q;

      always @(posedge clk) begin
        sum_i <= dm_half_i_s3[2*group] + dm_half_i_s3[2*group+1];
        sum_q <= dm_half_q_s3[2*group] + dm_half_q_s3[2*group+1];
      end

      assign dm_sum_i[GW*group+:GW] = sum_i;
      assign dm_sum_q[GW*group+:GW] = sum_q;
    end
  endgenerate

endmodule
