// Acquisition unit. It works on the equalizer output ahead of the
// look-ahead delay: the demodulator and block stages measure the preamble,
// the CORDICs and the estimate stage turn that into a step and a phase, and
// a beat line carries every beat's flags and nominal baud count down to
// the NCO's cycle. There the hand-off stages pick the hand-off or failure
// beat, project the jump to the first baud after it, and hand both to the
// NCO one cycle ahead of that beat. The loop is open until then, so the
// NCO's instants are known exactly from its start phase.
module ous_acq #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    fse_data,
    fse_sf,
    fse_hold,
    cfg_step,
    cfg_rstep,
    cfg_acq_mode,
    cfg_acq_win,
    cfg_acq_limit,
    cfg_acq_ref,
    cfg_offset,
    cfg_jeq,
    itp_start_phase,
    acq_handoff,
    acq_release,
    acq_jump,
    acq_step,
    acq_fail,
    acq_bad,
    acq_rb_valid,
    acq_rb_step,
    acq_rb_phase,
    acq_rb_mag
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = OUS_LANES * OUS_FSE_W;
  localparam integer MW = OUS_ACQ_BLOCK_W;
  localparam integer GW = OUS_ACQ_PROD_W + 3;
  localparam integer SUM_BUS_W = 3 * READERS * GW;
  localparam integer MULT_W = OUS_STEP_W + 3;
  localparam integer INST_W = MULT_W + 1;
  localparam integer B0_W = OUS_BIDX_W + 1;
  localparam integer LINE = 15;
  localparam integer DONE_POS = (READERS == 2) ? 6 : 5;
  localparam integer EST_POS = 10;
  localparam integer FLAG_W = 8;
  localparam integer COUNT_W = OUS_ACQ_MAG_W + 7 + 6;
  localparam integer JEQ_DELAY = (READERS == 2) ? OUS_LAT_JEQ : 0;
  localparam integer BAD_DELAY = OUS_LAT_NCO + OUS_LAT_ITP + JEQ_DELAY + OUS_LAT_TL + OUS_LAT_SM -
      OUS_LAT_FE - OUS_LAT_FSE - OUS_LAT_ACQ + 1;
  localparam integer TERM_W = 32;
  localparam integer MSUM_W = 11;
  localparam integer CNT_W = 7;
  localparam integer PAIR_W = 6;
  localparam integer JEQ_BITS = 5 * 32;
  localparam integer ITEM_W = OUS_SF_W + 1 + B0_W + OUS_STEP_W + 1;
  localparam [INST_W-1:0] BEAT_LEN = 1 << OUS_PHASE_W;
  localparam [B0_W-1:0] B0_MAX = 1 << OUS_BIDX_W;
  localparam [31:0] MIN_BEATS = OUS_ACQ_MIN_BEATS;
  localparam [3:0] SINCE_MIN = MIN_BEATS[3:0];
  localparam [TERM_W-1:0] JUMP_ROUND = 1 << 15;

  input wire clk;
  input wire rst_n;
  input wire [READERS*BEAT_W-1:0] fse_data;
  input wire [OUS_SF_W-1:0] fse_sf;
  input wire fse_hold;
  input wire [OUS_STEP_W-1:0] cfg_step;
  input wire [OUS_RSTEP_W-1:0] cfg_rstep;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only BYPASS of ACQ_MODE and the low half of ACQ_REF are read
  input wire [31:0] cfg_acq_mode;
  input wire [31:0] cfg_acq_win;
  input wire [31:0] cfg_acq_limit;
  input wire [31:0] cfg_acq_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [READERS*OUS_ZF_OFS_W-1:0] cfg_offset;
  input wire [JEQ_BITS-1:0] cfg_jeq;
  input wire [OUS_PHASE_W-1:0] itp_start_phase;
  output reg acq_handoff;
  output reg acq_release;
  output reg [OUS_ADJ_W-1:0] acq_jump;
  output wire [OUS_STEP_W-1:0] acq_step;
  output reg acq_fail;
  output wire acq_bad;
  output reg acq_rb_valid;
  output reg [31:0] acq_rb_step;
  output reg [31:0] acq_rb_phase;
  output reg [31:0] acq_rb_mag;

  integer j;
  genvar k;

  // Demodulator and blocks
  wire [OUS_SF_W-1:0] dm_sf;
  wire dm_hold;
  wire [MW-1:0] dm_block;
  wire [2:0] dm_present;
  wire [2:0] dm_ends;
  wire [SUM_BUS_W-1:0] dm_sum_i;
  wire [SUM_BUS_W-1:0] dm_sum_q;

  ous_acq_demod #(
      .READERS(READERS)
  ) u_demod (
      .clk        (clk),
      .rst_n      (rst_n),
      .fse_data   (fse_data),
      .fse_sf     (fse_sf),
      .fse_hold   (fse_hold),
      .cfg_rstep  (cfg_rstep),
      .cfg_acq_win(cfg_acq_win),
      .cfg_offset (cfg_offset),
      .dm_sf      (dm_sf),
      .dm_hold    (dm_hold),
      .dm_block   (dm_block),
      .dm_present (dm_present),
      .dm_ends    (dm_ends),
      .dm_sum_i   (dm_sum_i),
      .dm_sum_q   (dm_sum_q)
  );

  wire bk_done_now;
  wire bk_sp_valid;
  wire [OUS_ACQ_SP_W-1:0] bk_sp_i;
  wire [OUS_ACQ_SP_W-1:0] bk_sp_q;
  wire [MSUM_W-1:0] bk_block_sum;
  wire [CNT_W-1:0] bk_blocks;
  wire [PAIR_W-1:0] bk_pairs;
  wire bk_d_valid;
  wire [OUS_ACQ_D_W-1:0] bk_d_re;
  wire [OUS_ACQ_D_W-1:0] bk_d_im;

  ous_acq_block #(
      .READERS(READERS)
  ) u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .dm_sf       (dm_sf),
      .dm_hold     (dm_hold),
      .dm_block    (dm_block),
      .dm_present  (dm_present),
      .dm_ends     (dm_ends),
      .dm_sum_i    (dm_sum_i),
      .dm_sum_q    (dm_sum_q),
      .cfg_acq_win (cfg_acq_win),
      .cfg_jeq     (cfg_jeq),
      .bk_done_now (bk_done_now),
      .bk_sp_valid (bk_sp_valid),
      .bk_sp_i     (bk_sp_i),
      .bk_sp_q     (bk_sp_q),
      .bk_block_sum(bk_block_sum),
      .bk_blocks   (bk_blocks),
      .bk_pairs    (bk_pairs),
      .bk_d_valid  (bk_d_valid),
      .bk_d_re     (bk_d_re),
      .bk_d_im     (bk_d_im)
  );

  // Angles of the phasor sum and of D
  wire cd_sp_valid;
  wire [OUS_ACQ_ANGLE_W-1:0] cd_sp_angle;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the angle of the phasor sum is used
  wire [OUS_ACQ_CORDIC_W-1:0] cd_sp_mag;
  wire [4:0] cd_sp_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cd_d_valid;
  wire [OUS_ACQ_ANGLE_W-1:0] cd_d_angle;
  wire [OUS_ACQ_CORDIC_W-1:0] cd_d_mag;
  wire [4:0] cd_d_shift;

  ous_acq_cordic #(
      .IN_W(OUS_ACQ_SP_W)
  ) u_cordic_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_in_valid (bk_sp_valid),
      .acq_in_x     (bk_sp_i),
      .acq_in_y     (bk_sp_q),
      .acq_out_valid(cd_sp_valid),
      .acq_out_angle(cd_sp_angle),
      .acq_out_mag  (cd_sp_mag),
      .acq_out_shift(cd_sp_shift)
  );

  ous_acq_cordic #(
      .IN_W(OUS_ACQ_D_W)
  ) u_cordic_lag (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_in_valid (bk_d_valid),
      .acq_in_x     (bk_d_re),
      .acq_in_y     (bk_d_im),
      .acq_out_valid(cd_d_valid),
      .acq_out_angle(cd_d_angle),
      .acq_out_mag  (cd_d_mag),
      .acq_out_shift(cd_d_shift)
  );

  // Beat line from the equalizer output to the hand-off stages
  reg [ITEM_W-1:0] acq_line[1:LINE];
  wire [OUS_SF_W-1:0] acq_line_sf[1:LINE];

  generate
    for (k = 1; k <= LINE; k = k + 1) begin : g_line_sf
      assign acq_line_sf[k] = acq_line[k][ITEM_W-1-:OUS_SF_W];
    end
  endgenerate

  wire acq_start_est = acq_line_sf[EST_POS][OUS_SF_START] & ~acq_line_sf[EST_POS][OUS_SF_ZERR];

  wire [OUS_ACQ_RATE_W-1:0] est_rate;
  wire [4*TERM_W-1:0] est_rate_x;
  wire [TERM_W-1:0] est_base;
  wire [15:0] est_us16;
  wire [TERM_W-1:0] est_rate_us;
  wire [OUS_STEP_W-1:0] est_step;
  wire [OUS_ACQ_MAG_W-1:0] est_mag;
  wire [CNT_W-1:0] est_blocks;
  wire [PAIR_W-1:0] est_pairs;

  ous_acq_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .acq_start_est  (acq_start_est),
      .cfg_step       (cfg_step),
      .cfg_rstep      (cfg_rstep),
      .cfg_acq_win    (cfg_acq_win),
      .cfg_acq_ref    (cfg_acq_ref),
      .acq_start_phase(itp_start_phase),
      .bk_sp_valid    (bk_sp_valid),
      .bk_block_sum   (bk_block_sum),
      .bk_blocks      (bk_blocks),
      .bk_pairs       (bk_pairs),
      .cd_sp_valid    (cd_sp_valid),
      .cd_sp_angle    (cd_sp_angle),
      .cd_d_valid     (cd_d_valid),
      .cd_d_angle     (cd_d_angle),
      .cd_d_mag       (cd_d_mag),
      .cd_d_shift     (cd_d_shift),
      .est_rate       (est_rate),
      .est_rate_x     (est_rate_x),
      .est_base       (est_base),
      .est_us16       (est_us16),
      .est_rate_us    (est_rate_us),
      .est_step       (est_step),
      .est_mag        (est_mag),
      .est_blocks     (est_blocks),
      .est_pairs      (est_pairs)
  );

  assign acq_step = est_step;

  // Zone step multiples. They follow cfg_step a cycle behind, which the
  // capture lock keeps steady around a start beat.
  wire acq_cfg_low = cfg_step < OUS_STEP_MIN;
  wire acq_cfg_high = cfg_step > OUS_STEP_MAX;
  wire [OUS_STEP_W-1:0] acq_cfg_step = acq_cfg_low ? OUS_STEP_MIN :
                                       acq_cfg_high ? OUS_STEP_MAX : cfg_step;
  wire [MULT_W-1:0] acq_cfg_x1 = {{(MULT_W - OUS_STEP_W) {1'b0}}, acq_cfg_step};
  reg [MULT_W-1:0] acq_zmult_cfg[0:7];

  always @(posedge clk) begin
    acq_zmult_cfg[0] <= {MULT_W{1'b0}};
    acq_zmult_cfg[1] <= acq_cfg_x1;
    acq_zmult_cfg[2] <= acq_cfg_x1 << 1;
    acq_zmult_cfg[3] <= acq_cfg_x1 + (acq_cfg_x1 << 1);
    acq_zmult_cfg[4] <= acq_cfg_x1 << 2;
    acq_zmult_cfg[5] <= acq_cfg_x1 + (acq_cfg_x1 << 2);
    acq_zmult_cfg[6] <= (acq_cfg_x1 << 1) + (acq_cfg_x1 << 2);
    acq_zmult_cfg[7] <= (acq_cfg_x1 << 3) - acq_cfg_x1;
  end

  // S1: nominal baud count, the NCO's recurrence with P_s = 0
  wire acq_start = fse_sf[OUS_SF_START] & ~fse_sf[OUS_SF_ZERR];
  reg [MULT_W-1:0] acq_zmult_held[0:7];
  reg [OUS_STEP_W-1:0] acq_p0;
  reg [B0_W-1:0] acq_b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < 8; j = j + 1) acq_zmult_held[j] <= {MULT_W{1'b0}};
    end else if (acq_start) begin
      for (j = 0; j < 8; j = j + 1) acq_zmult_held[j] <= acq_zmult_cfg[j];
    end
  end

  wire [OUS_STEP_W-1:0] acq_p0_use = acq_start ? {OUS_STEP_W{1'b0}} : acq_p0;
  wire [B0_W-1:0] acq_b0_use = acq_start ? {B0_W{1'b0}} : acq_b0;
  wire [INST_W-1:0] acq_inst[0:7];
  wire [7:0] acq_inside;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_inst
      assign acq_inst[k] = {{(INST_W - OUS_STEP_W) {1'b0}}, acq_p0_use} +
          {1'b0, acq_start ? acq_zmult_cfg[k] : acq_zmult_held[k]};
      assign acq_inside[k] = acq_inst[k] < BEAT_LEN;
    end
  endgenerate

  reg [2:0] acq_n0;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [INST_W-1:0] acq_inst_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    acq_n0 = 3'd0;
    acq_inst_next = acq_inst[7];
    for (j = 7; j >= 1; j = j - 1) begin
      if (!acq_inside[j]) begin
        acq_n0 = j[2:0];
        acq_inst_next = acq_inst[j];
      end
    end
  end

  wire [B0_W-1:0] acq_b0_sum = acq_b0_use + {{(B0_W - 3) {1'b0}}, acq_n0};
  wire [B0_W-1:0] acq_b0_next = (acq_b0_sum > B0_MAX) ? B0_MAX : acq_b0_sum;
  // The next phase is below the step, so it is the low bits of c_n - 8
  wire [OUS_STEP_W-1:0] acq_p0_next = acq_inst_next[OUS_STEP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_p0 <= {OUS_STEP_W{1'b0}};
      acq_b0 <= {B0_W{1'b0}};
    end else begin
      acq_p0 <= acq_p0_next;
      acq_b0 <= acq_b0_next;
    end
  end

  // The window's end joins the line at the block stage's position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 1; j <= LINE; j = j + 1) acq_line[j] <= {ITEM_W{1'b0}};
    end else begin
      acq_line[1] <= {fse_sf, fse_hold, acq_b0_next, acq_p0_next, 1'b0};
      for (j = 2; j <= LINE; j = j + 1) begin
        if (j == DONE_POS + 1) acq_line[j] <= {acq_line[j-1][ITEM_W-1:1], bk_done_now};
        else acq_line[j] <= acq_line[j-1];
      end
    end
  end

  // H1 fields, captured when the start beat reaches this stage
  wire [ITEM_W-1:0] h_item = acq_line[LINE];
  wire [OUS_SF_W-1:0] h_sf = h_item[ITEM_W-1-:OUS_SF_W];
  wire h_hold = h_item[ITEM_W-1-OUS_SF_W];
  wire [B0_W-1:0] h_b0 = h_item[1+OUS_STEP_W+:B0_W];
  wire [OUS_STEP_W-1:0] h_p0 = h_item[1+:OUS_STEP_W];
  wire h_done = h_item[0];
  wire h_start = h_sf[OUS_SF_START] & ~h_sf[OUS_SF_ZERR];
  wire h_active = h_sf[OUS_SF_ACTIVE];
  wire h_end = h_sf[OUS_SF_END] & ~h_sf[OUS_SF_ZERR];

  reg [MULT_W-1:0] h_zmult_q[1:4];
  reg [OUS_ZF_DEADLINE_W-1:0] h_deadline_q;
  reg [OUS_ZF_DMIN_W-1:0] h_dmin_q;
  reg h_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 1; j <= 4; j = j + 1) h_zmult_q[j] <= {MULT_W{1'b0}};
      h_deadline_q <= {OUS_ZF_DEADLINE_W{1'b0}};
      h_dmin_q <= {OUS_ZF_DMIN_W{1'b0}};
    end else if (h_start) begin
      for (j = 1; j <= 4; j = j + 1) h_zmult_q[j] <= acq_zmult_cfg[j];
      h_deadline_q <= cfg_acq_limit[OUS_ZF_DEADLINE_LSB+:OUS_ZF_DEADLINE_W];
      h_dmin_q <= cfg_acq_limit[OUS_ZF_DMIN_LSB+:OUS_ZF_DMIN_W];
    end
  end

  wire [OUS_ZF_DEADLINE_W-1:0] h_deadline = h_start ?
      cfg_acq_limit[OUS_ZF_DEADLINE_LSB+:OUS_ZF_DEADLINE_W] : h_deadline_q;
  wire [OUS_ZF_DMIN_W-1:0] h_dmin = h_start ? cfg_acq_limit[OUS_ZF_DMIN_LSB+:OUS_ZF_DMIN_W] :
      h_dmin_q;

  // Sector state of the hand-off stages
  reg [3:0] h_since;
  reg h_done_seen;
  reg h_released;
  reg h_failed;

  wire h_on = h_start ? ~cfg_acq_mode[OUS_ZF_BYPASS] : h_on_q;
  wire h_live = h_on & ~(h_released & ~h_start);
  wire h_window = (h_done_seen & ~h_start) | ((READERS == 1) & h_done);
  wire h_in_time = (h_b0 <= {1'b0, h_deadline});
  wire h_ready = ~h_start & (h_since >= SINCE_MIN);
  wire h_eligible = h_live & h_active & ~h_hold & h_ready & h_window & h_in_time;
  wire h_strong = (est_mag >= h_dmin);
  wire h_handoff = h_eligible & h_strong;
  wire h_fail_mag = h_eligible & ~h_strong;
  wire h_fail_dl = h_live & h_active & ~h_eligible & ~h_in_time;
  wire h_fail_end = h_live & h_end;
  wire h_fail_any = h_fail_mag | h_fail_dl | h_fail_end;
  wire h_bad = h_end & h_on & ((h_failed & ~h_start) | h_fail_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_on_q <= 1'b0;
      h_since <= 4'd0;
      h_done_seen <= 1'b0;
      h_released <= 1'b0;
      h_failed <= 1'b0;
    end else begin
      h_on_q <= h_on & ~h_end;
      if (h_start) h_since <= 4'd1;
      else if (h_since < SINCE_MIN) h_since <= h_since + 4'd1;
      h_done_seen <= (h_done_seen & ~h_start) | h_done;
      h_released <= (h_released & ~h_start) | h_handoff | h_fail_mag | h_fail_dl;
      h_failed <= (h_failed & ~h_start) | h_fail_any;
    end
  end

  // Baud count correction c from the NCO's start phase
  wire [INST_W-1:0] h_shifted = {{(INST_W - OUS_STEP_W) {1'b0}}, h_p0} +
      {{(INST_W - OUS_PHASE_W) {1'b0}}, itp_start_phase};
  reg [2:0] h_corr;
  always @(*) begin
    h_corr = 3'd0;
    for (j = 1; j <= 4; j = j + 1) begin
      if (h_shifted >= {1'b0, h_zmult_q[j]}) h_corr = j[2:0];
    end
  end

  // H1: the jump's term of the nominal count
  wire signed [OUS_ACQ_RATE_W-1:0] h_rate = est_rate;
  wire [TERM_W-9:0] h_count_term = h_rate * $signed({1'b0, h_b0});
  wire [FLAG_W-1:0] h_flags = {
    h_ready, h_bad, h_window, h_fail_any, h_fail_end, h_fail_dl, h_fail_mag, h_handoff
  };

  reg [FLAG_W-1:0] h2_flags;
  reg [2:0] h2_corr;
  reg [TERM_W-9:0] h2_count_term;
  reg [COUNT_W-1:0] h2_counts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_flags <= {FLAG_W{1'b0}};
      h2_corr <= 3'd0;
      h2_count_term <= {(TERM_W - 8) {1'b0}};
      h2_counts <= {COUNT_W{1'b0}};
    end else begin
      h2_flags <= h_flags;
      h2_corr <= h_corr;
      h2_count_term <= h_count_term;
      h2_counts <= {est_pairs, est_blocks, est_mag};
    end
  end

  // H2: phase error of the preamble at the first baud after the beat
  reg [TERM_W-1:0] h2_corr_term;
  always @(*) begin
    case (h2_corr)
      3'd1: h2_corr_term = est_rate_x[0+:TERM_W];
      3'd2: h2_corr_term = est_rate_x[TERM_W+:TERM_W];
      3'd3: h2_corr_term = est_rate_x[2*TERM_W+:TERM_W];
      3'd4: h2_corr_term = est_rate_x[3*TERM_W+:TERM_W];
      default: h2_corr_term = {TERM_W{1'b0}};
    endcase
  end

  // Only the top half is the phase error, the rest is its rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] h2_total = {h2_count_term, 8'd0} + est_base + {est_us16, 16'd0} +
      est_rate_us - h2_corr_term;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [FLAG_W-1:0] h3_flags;
  reg [15:0] h3_error;
  reg [COUNT_W-1:0] h3_counts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h3_flags  <= {FLAG_W{1'b0}};
      h3_error  <= 16'd0;
      h3_counts <= {COUNT_W{1'b0}};
    end else begin
      h3_flags  <= h2_flags;
      h3_error  <= h2_total[31:16];
      h3_counts <= h2_counts;
    end
  end

  // H3: partial products of e S_a, the step split at bit 12
  localparam integer HALF_S = OUS_STEP_W / 2;
  wire signed [15:0] h3_error_s = h3_error;
  wire signed [15+HALF_S+1:0] h3_low_now = h3_error_s * $signed({1'b0, est_step[HALF_S-1:0]});
  wire signed [15+HALF_S+1:0] h3_high_now = h3_error_s * $signed(
      {1'b0, est_step[OUS_STEP_W-1:HALF_S]}
  );

  reg [FLAG_W-1:0] h4_flags;
  reg [COUNT_W-1:0] h4_counts;
  reg signed [15+HALF_S+1:0] h4_low;
  reg signed [15+HALF_S+1:0] h4_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h4_flags <= {FLAG_W{1'b0}};
      h4_counts <= {COUNT_W{1'b0}};
      h4_low <= {(HALF_S + 17) {1'b0}};
      h4_high <= {(HALF_S + 17) {1'b0}};
    end else begin
      h4_flags <= h3_flags;
      h4_counts <= h3_counts;
      h4_low <= h3_low_now;
      h4_high <= h3_high_now;
    end
  end

  // H4: the jump, (2^15 - e S_a) >>> 16, and the outputs
  wire signed [OUS_STEP_W+16:0] h4_prod = {h4_high, {HALF_S{1'b0}}} +
      {{(OUS_STEP_W - HALF_S) {h4_low[HALF_S+16]}}, h4_low};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [OUS_STEP_W+16:0] h4_jump_wide = $signed(
      {{(OUS_STEP_W + 1) {1'b0}}, JUMP_ROUND[15:0]}
  ) - h4_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUS_ADJ_W-1:0] h4_jump = {h4_jump_wide[OUS_STEP_W+16], h4_jump_wide[OUS_STEP_W+16:16]};
  wire h4_handoff = h4_flags[0];
  wire h4_fail_mag = h4_flags[1];
  wire h4_fail_dl = h4_flags[2];
  wire h4_fail_end = h4_flags[3];
  wire h4_fail_any = h4_flags[4];
  wire h4_valid = h4_flags[5];
  wire h4_bad = h4_flags[6];
  wire h4_ready = h4_flags[7];
  wire h4_outcome = h4_handoff | h4_fail_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_handoff <= 1'b0;
      acq_release <= 1'b0;
      acq_jump <= {OUS_ADJ_W{1'b0}};
      acq_fail <= 1'b0;
      acq_rb_valid <= 1'b0;
      acq_rb_step <= 32'd0;
      acq_rb_phase <= 32'd0;
      acq_rb_mag <= 32'd0;
    end else begin
      acq_handoff <= h4_handoff;
      acq_release <= h4_handoff | h4_fail_mag | h4_fail_dl;
      acq_jump <= h4_handoff ? h4_jump : {OUS_ADJ_W{1'b0}};
      acq_fail <= h4_fail_any;
      acq_rb_valid <= h4_outcome;
      if (h4_outcome) begin
        acq_rb_step <= {
          3'd0,
          h4_fail_end,
          h4_fail_mag,
          h4_fail_dl,
          h4_handoff,
          h4_valid,
          h4_valid ? est_step : {OUS_STEP_W{1'b0}}
        };
        // Before s + 8 the start phase is not in, so there is no jump to show
        acq_rb_phase <= (h4_valid && h4_ready) ?
            {{(32 - OUS_ADJ_W) {h4_jump[OUS_ADJ_W-1]}}, h4_jump} : 32'd0;
        acq_rb_mag <= h4_valid ? {3'd0, h4_counts} : 32'd0;
      end
    end
  end

  // Bad flag of a failed sector, on its end beat when it reaches ous_pck
  reg [BAD_DELAY-1:0] acq_bad_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_bad_line <= {BAD_DELAY{1'b0}};
    end else begin
      acq_bad_line <= {acq_bad_line[BAD_DELAY-2:0], h4_bad};
    end
  end

  assign acq_bad = acq_bad_line[BAD_DELAY-1];

endmodule
