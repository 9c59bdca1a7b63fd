// Block phasors, lag pairs and the window of acquisition. The group sums of
// each beat close up to two blocks, which are scaled to 16 bits and paired
// with the block L earlier from a history of the last 16 blocks. Pairs add
// into D until the window holds its number of pairs, and the accepted
// blocks add into the phasor sum, the block-number sum and the count. With
// two readers, ous_acq_joint first combines the readers' group sums through
// the joint equalizer's response at the preamble frequency, one stage ahead.
module ous_acq_block #(
    parameter integer READERS = 1
) (
    clk,
    rst_n,
    dm_sf,
    dm_hold,
    dm_block,
    dm_present,
    dm_ends,
    dm_sum_i,
    dm_sum_q,
    cfg_acq_win,
    cfg_jeq,
    bk_done_now,
    bk_sp_valid,
    bk_sp_i,
    bk_sp_q,
    bk_block_sum,
    bk_blocks,
    bk_pairs,
    bk_d_valid,
    bk_d_re,
    bk_d_im
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MW = OUS_ACQ_BLOCK_W;
  localparam integer GW = OUS_ACQ_PROD_W + 3;
  localparam integer GROUPS = 3;
  localparam integer SUM_BUS_W = GROUPS * READERS * GW;
  localparam integer PH = OUS_ACQ_PH_W;
  localparam integer RESP_W = OUS_TAP_W + 2;
  localparam integer CG_W = GW + RESP_W + 1;
  localparam integer IN_W = (READERS == 2) ? CG_W : GW;
  localparam integer ACC_W = (READERS == 2) ? CG_W + 7 : OUS_ACQ_SUM_W;
  localparam integer SHIFT_BASE = (READERS == 2) ? 12 : 4;
  localparam integer HIST = 16;
  localparam integer PROD_W = 2 * PH + 1;
  localparam integer DW = OUS_ACQ_D_W;
  localparam integer SPW = OUS_ACQ_SP_W;
  localparam integer MSUM_W = 11;
  localparam integer CNT_W = 7;
  localparam integer PAIR_W = 6;
  localparam integer JEQ_BITS = 5 * 32;
  localparam [PH-1:0] PH_MAX = {1'b0, {(PH - 1) {1'b1}}};
  localparam [PH-1:0] PH_MIN = {1'b1, {(PH - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [OUS_SF_W-1:0] dm_sf;
  input wire dm_hold;
  input wire [MW-1:0] dm_block;
  input wire [GROUPS-1:0] dm_present;
  input wire [GROUPS-1:0] dm_ends;
  input wire [SUM_BUS_W-1:0] dm_sum_i;
  input wire [SUM_BUS_W-1:0] dm_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Window, block and lag fields only; taps with two readers only
  input wire [31:0] cfg_acq_win;
  input wire [JEQ_BITS-1:0] cfg_jeq;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg bk_done_now;
  output reg bk_sp_valid;
  output reg [SPW-1:0] bk_sp_i;
  output reg [SPW-1:0] bk_sp_q;
  output reg [MSUM_W-1:0] bk_block_sum;
  output reg [CNT_W-1:0] bk_blocks;
  output reg [PAIR_W-1:0] bk_pairs;
  output reg bk_d_valid;
  output reg [DW-1:0] bk_d_re;
  output reg [DW-1:0] bk_d_im;

  genvar group;

  // Saturate a block sum shifted by lb + SHIFT_BASE to 16 bits
  function [PH-1:0] scale;
    input [ACC_W-1:0] sum;
    input [1:0] lb;
    reg signed [ACC_W-1:0] shifted;
    reg [31:0] amount;
    begin
      amount  = {30'd0, lb} + SHIFT_BASE + 2;
      shifted = $signed(sum) >>> amount;
      if (shifted > $signed({{(ACC_W - PH) {1'b0}}, PH_MAX})) scale = PH_MAX;
      else if (shifted < $signed({{(ACC_W - PH) {1'b1}}, PH_MIN})) scale = PH_MIN;
      else scale = shifted[PH-1:0];
    end
  endfunction

  // One carry-save level, sum in the low half and carry in the high half
  function [2*DW-1:0] csa;
    input [DW-1:0] a;
    input [DW-1:0] b;
    input [DW-1:0] c;
    reg [DW-2:0] carry;
    begin
      carry = (a[DW-2:0] & b[DW-2:0]) | (a[DW-2:0] & c[DW-2:0]) | (b[DW-2:0] & c[DW-2:0]);
      csa   = {carry, 1'b0, a ^ b ^ c};
    end
  endfunction

  // Group sums of the block stage, combined across readers where needed
  wire [OUS_SF_W-1:0] bk_sf_in;
  wire bk_hold_in;
  wire [MW-1:0] bk_block_in;
  wire [GROUPS-1:0] bk_present_in;
  // The last group of a beat never ends in it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS-1:0] bk_ends_in;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IN_W-1:0] bk_group_i[0:GROUPS-1];
  wire [IN_W-1:0] bk_group_q[0:GROUPS-1];

  generate
    if (READERS == 2) begin : g_joint
      wire [GROUPS*IN_W-1:0] sum_i;
      wire [GROUPS*IN_W-1:0] sum_q;

      ous_acq_joint u_joint (
          .clk       (clk),
          .rst_n     (rst_n),
          .dm_sf     (dm_sf),
          .dm_hold   (dm_hold),
          .dm_block  (dm_block),
          .dm_present(dm_present),
          .dm_ends   (dm_ends),
          .dm_sum_i  (dm_sum_i),
          .dm_sum_q  (dm_sum_q),
          .cfg_jeq   (cfg_jeq),
          .jt_sf     (bk_sf_in),
          .jt_hold   (bk_hold_in),
          .jt_block  (bk_block_in),
          .jt_present(bk_present_in),
          .jt_ends   (bk_ends_in),
          .jt_sum_i  (sum_i),
          .jt_sum_q  (sum_q)
      );

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign bk_group_i[group] = sum_i[IN_W*group+:IN_W];
        assign bk_group_q[group] = sum_q[IN_W*group+:IN_W];
      end
    end else begin : g_single
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign bk_group_i[group] = dm_sum_i[GW*group+:GW];
        assign bk_group_q[group] = dm_sum_q[GW*group+:GW];
      end

      assign bk_sf_in = dm_sf;
      assign bk_hold_in = dm_hold;
      assign bk_block_in = dm_block;
      assign bk_present_in = dm_present;
      assign bk_ends_in = dm_ends;
    end
  endgenerate

  // Block and lag fields, captured when the start beat reaches this stage
  wire bk_start = bk_sf_in[OUS_SF_START] & ~bk_sf_in[OUS_SF_ZERR];
  wire [1:0] bk_code = cfg_acq_win[OUS_ZF_BLOCK_LSB+:OUS_ZF_BLOCK_W];
  wire [1:0] bk_lb_cfg = (bk_code == 2'd3) ? 2'd2 : bk_code;
  wire [OUS_ZF_LAG_W-1:0] bk_lag_field = cfg_acq_win[OUS_ZF_LAG_LSB+:OUS_ZF_LAG_W];
  wire [OUS_ZF_LAG_W-1:0] bk_lag_cfg = (bk_lag_field == 4'd0) ? 4'd1 : bk_lag_field;
  wire [OUS_ZF_WINDOW_W-1:0] bk_window = cfg_acq_win[OUS_ZF_WINDOW_LSB+:OUS_ZF_WINDOW_W];
  wire [OUS_ZF_WINDOW_W-1:0] bk_nb_cfg = bk_window >> ({1'b0, bk_lb_cfg} + 3'd2);
  wire [OUS_ZF_WINDOW_W-1:0] bk_lag_wide = {{(OUS_ZF_WINDOW_W - OUS_ZF_LAG_W) {1'b0}}, bk_lag_cfg};
  wire [PAIR_W-1:0] bk_np_cfg = (bk_nb_cfg > bk_lag_wide + 8'd1) ?
      bk_nb_cfg[PAIR_W-1:0] - {2'b00, bk_lag_cfg} : {{(PAIR_W - 1) {1'b0}}, 1'b1};

  reg [1:0] bk_lb_q;
  reg [OUS_ZF_LAG_W-1:0] bk_lag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_lb_q  <= 2'd0;
      bk_lag_q <= 4'd1;
    end else if (bk_start) begin
      bk_lb_q  <= bk_lb_cfg;
      bk_lag_q <= bk_lag_cfg;
    end
  end

  wire [1:0] bk_lb = bk_start ? bk_lb_cfg : bk_lb_q;
  wire [OUS_ZF_LAG_W-1:0] bk_lag = bk_start ? bk_lag_cfg : bk_lag_q;

  // S4: close the blocks of this beat
  reg [ACC_W-1:0] bk_acc_i;
  reg [ACC_W-1:0] bk_acc_q;
  reg bk_acc_hold;
  reg bk_acc_open;

  wire bk_open = bk_acc_open & ~bk_start;
  wire bk_cont = bk_open & bk_present_in[0];
  wire [ACC_W-1:0] bk_g0_i = {{(ACC_W - IN_W) {bk_group_i[0][IN_W-1]}}, bk_group_i[0]};
  wire [ACC_W-1:0] bk_g0_q = {{(ACC_W - IN_W) {bk_group_q[0][IN_W-1]}}, bk_group_q[0]};
  wire [ACC_W-1:0] bk_g1_i = {{(ACC_W - IN_W) {bk_group_i[1][IN_W-1]}}, bk_group_i[1]};
  wire [ACC_W-1:0] bk_g1_q = {{(ACC_W - IN_W) {bk_group_q[1][IN_W-1]}}, bk_group_q[1]};
  wire [ACC_W-1:0] bk_g2_i = {{(ACC_W - IN_W) {bk_group_i[2][IN_W-1]}}, bk_group_i[2]};
  wire [ACC_W-1:0] bk_g2_q = {{(ACC_W - IN_W) {bk_group_q[2][IN_W-1]}}, bk_group_q[2]};
  wire [ACC_W-1:0] bk_sum0_i;
  wire [ACC_W-1:0] bk_sum0_q;
  wire bk_hold0 = bk_hold_in | (bk_cont & bk_acc_hold);

  // Block sum of group 0 with a prefix add. It is 40 bits wide with two
  // readers, and as a ripple chain it left no time for the scaling.
  ous_prefix_add #(
      .WIDTH(ACC_W)
  ) u_sum0_i_add (
      .a       (bk_cont ? bk_acc_i : {ACC_W{1'b0}}),
      .b       (bk_g0_i),
      .subtract(1'b0),
      .sum     (bk_sum0_i),
      .carry   (),
      .sign    ()
  );

  ous_prefix_add #(
      .WIDTH(ACC_W)
  ) u_sum0_q_add (
      .a       (bk_cont ? bk_acc_q : {ACC_W{1'b0}}),
      .b       (bk_g0_q),
      .subtract(1'b0),
      .sum     (bk_sum0_q),
      .carry   (),
      .sign    ()
  );

  wire bk_emit_a = bk_present_in[0] & bk_ends_in[0];
  wire bk_emit_b = bk_present_in[1] & bk_ends_in[1];
  wire [MW-1:0] bk_block_a = bk_block_in;
  wire [MW-1:0] bk_block_b = bk_block_in + {{(MW - 1) {1'b0}}, 1'b1};
  wire bk_valid_a = ~bk_hold0;
  wire bk_valid_b = ~bk_hold_in;
  wire [PH-1:0] bk_pa_i = scale(bk_sum0_i, bk_lb);
  wire [PH-1:0] bk_pa_q = scale(bk_sum0_q, bk_lb);
  wire [PH-1:0] bk_pb_i = scale(bk_g1_i, bk_lb);
  wire [PH-1:0] bk_pb_q = scale(bk_g1_q, bk_lb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_acc_i <= {ACC_W{1'b0}};
      bk_acc_q <= {ACC_W{1'b0}};
      bk_acc_hold <= 1'b0;
      bk_acc_open <= 1'b0;
    end else if (bk_present_in[2]) begin
      bk_acc_i <= bk_g2_i;
      bk_acc_q <= bk_g2_q;
      bk_acc_hold <= bk_hold_in;
      bk_acc_open <= 1'b1;
    end else if (bk_present_in[1] && !bk_ends_in[1]) begin
      bk_acc_i <= bk_g1_i;
      bk_acc_q <= bk_g1_q;
      bk_acc_hold <= bk_hold_in;
      bk_acc_open <= 1'b1;
    end else if (bk_present_in[0] && !bk_ends_in[0]) begin
      bk_acc_i <= bk_sum0_i;
      bk_acc_q <= bk_sum0_q;
      bk_acc_hold <= bk_hold0;
      bk_acc_open <= 1'b1;
    end else if (bk_present_in[0] || bk_start) begin
      bk_acc_open <= 1'b0;
    end
  end

  // History of the last 16 blocks by block number, cleared at a start
  reg [PH-1:0] bk_hist_i[0:HIST-1];
  reg [PH-1:0] bk_hist_q[0:HIST-1];
  reg [HIST-1:0] bk_hist_v;

  wire [MW-1:0] bk_lag_m = {{(MW - OUS_ZF_LAG_W) {1'b0}}, bk_lag};
  wire [3:0] bk_slot_a = bk_block_a[3:0] - bk_lag;
  wire [3:0] bk_slot_b = bk_block_b[3:0] - bk_lag;
  wire bk_lag_one = (bk_lag == 4'd1);
  wire bk_hist_va = bk_hist_v[bk_slot_a] & ~bk_start;
  wire bk_hist_vb = bk_hist_v[bk_slot_b] & ~bk_start;
  wire bk_pair_a = bk_emit_a & bk_valid_a & (bk_block_a >= bk_lag_m) & bk_hist_va;
  wire bk_pair_b = bk_emit_b & bk_valid_b & (bk_block_b >= bk_lag_m) &
      (bk_lag_one ? (bk_emit_a & bk_valid_a) : bk_hist_vb);
  wire [PH-1:0] bk_mate_b_i = bk_lag_one ? bk_pa_i : bk_hist_i[bk_slot_b];
  wire [PH-1:0] bk_mate_b_q = bk_lag_one ? bk_pa_q : bk_hist_q[bk_slot_b];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_hist_v <= {HIST{1'b0}};
    end else begin
      if (bk_start) bk_hist_v <= {HIST{1'b0}};
      if (bk_emit_a) bk_hist_v[bk_block_a[3:0]] <= bk_valid_a;
      if (bk_emit_b) bk_hist_v[bk_block_b[3:0]] <= bk_valid_b;
    end
  end

  always @(posedge clk) begin
    if (bk_emit_a) begin
      bk_hist_i[bk_block_a[3:0]] <= bk_pa_i;
      bk_hist_q[bk_block_a[3:0]] <= bk_pa_q;
    end
    if (bk_emit_b) begin
      bk_hist_i[bk_block_b[3:0]] <= bk_pb_i;
      bk_hist_q[bk_block_b[3:0]] <= bk_pb_q;
    end
  end

  // S4 registers
  reg bk_start_s5;
  reg bk_emit_a_s5;
  reg bk_emit_b_s5;
  reg bk_valid_a_s5;
  reg bk_valid_b_s5;
  reg bk_pair_a_s5;
  reg bk_pair_b_s5;
  reg [MW-1:0] bk_block_a_s5;
  reg [PH-1:0] bk_pa_i_s5;
  reg [PH-1:0] bk_pa_q_s5;
  reg [PH-1:0] bk_pb_i_s5;
  reg [PH-1:0] bk_pb_q_s5;
  reg [PH-1:0] bk_ma_i_s5;
  reg [PH-1:0] bk_ma_q_s5;
  reg [PH-1:0] bk_mb_i_s5;
  reg [PH-1:0] bk_mb_q_s5;
  reg [PAIR_W-1:0] bk_np_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_start_s5 <= 1'b0;
      bk_emit_a_s5 <= 1'b0;
      bk_emit_b_s5 <= 1'b0;
      bk_valid_a_s5 <= 1'b0;
      bk_valid_b_s5 <= 1'b0;
      bk_pair_a_s5 <= 1'b0;
      bk_pair_b_s5 <= 1'b0;
      bk_block_a_s5 <= {MW{1'b0}};
      bk_np_s5 <= {{(PAIR_W - 1) {1'b0}}, 1'b1};
    end else begin
      bk_start_s5   <= bk_start;
      bk_emit_a_s5  <= bk_emit_a;
      bk_emit_b_s5  <= bk_emit_b;
      bk_valid_a_s5 <= bk_valid_a;
      bk_valid_b_s5 <= bk_valid_b;
      bk_pair_a_s5  <= bk_pair_a;
      bk_pair_b_s5  <= bk_pair_b;
      bk_block_a_s5 <= bk_block_a;
      if (bk_start) bk_np_s5 <= bk_np_cfg;
    end
  end

  always @(posedge clk) begin
    bk_pa_i_s5 <= bk_pa_i;
    bk_pa_q_s5 <= bk_pa_q;
    bk_pb_i_s5 <= bk_pb_i;
    bk_pb_q_s5 <= bk_pb_q;
    bk_ma_i_s5 <= bk_hist_i[bk_slot_a];
    bk_ma_q_s5 <= bk_hist_q[bk_slot_a];
    bk_mb_i_s5 <= bk_mate_b_i;
    bk_mb_q_s5 <= bk_mate_b_q;
  end

  // S5: lag products, pair count and the accepted blocks
  wire signed [PH-1:0] s_ai = bk_pa_i_s5;
  wire signed [PH-1:0] s_aq = bk_pa_q_s5;
  wire signed [PH-1:0] s_bi = bk_pb_i_s5;
  wire signed [PH-1:0] s_bq = bk_pb_q_s5;
  wire signed [PH-1:0] s_mai = bk_ma_i_s5;
  wire signed [PH-1:0] s_maq = bk_ma_q_s5;
  wire signed [PH-1:0] s_mbi = bk_mb_i_s5;
  wire signed [PH-1:0] s_mbq = bk_mb_q_s5;
  wire signed [PROD_W-1:0] bk_ai_mai = s_ai * s_mai;
  wire signed [PROD_W-1:0] bk_aq_maq = s_aq * s_maq;
  wire signed [PROD_W-1:0] bk_aq_mai = s_aq * s_mai;
  wire signed [PROD_W-1:0] bk_ai_maq = s_ai * s_maq;
  wire signed [PROD_W-1:0] bk_bi_mbi = s_bi * s_mbi;
  wire signed [PROD_W-1:0] bk_bq_mbq = s_bq * s_mbq;
  wire signed [PROD_W-1:0] bk_bq_mbi = s_bq * s_mbi;
  wire signed [PROD_W-1:0] bk_bi_mbq = s_bi * s_mbq;

  reg bk_done;
  reg [PAIR_W-1:0] bk_count;

  wire bk_done_live = bk_done & ~bk_start_s5;
  wire [PAIR_W-1:0] bk_count_live = bk_start_s5 ? {PAIR_W{1'b0}} : bk_count;
  wire [PAIR_W-1:0] bk_last = bk_np_s5 - {{(PAIR_W - 1) {1'b0}}, 1'b1};
  wire bk_use_a = ~bk_done_live & bk_pair_a_s5;
  wire bk_hit_a = bk_use_a & (bk_count_live == bk_last);
  wire bk_use_b = ~bk_done_live & ~bk_hit_a & bk_pair_b_s5;
  wire [PAIR_W-1:0] bk_count_a = bk_count_live + {{(PAIR_W - 1) {1'b0}}, bk_use_a};
  wire bk_hit_b = bk_use_b & (bk_count_a == bk_last);
  wire bk_take_a = ~bk_done_live & bk_emit_a_s5 & bk_valid_a_s5;
  wire bk_take_b = ~bk_done_live & ~bk_hit_a & bk_emit_b_s5 & bk_valid_b_s5;
  wire [MW-1:0] bk_block_b_s5 = bk_block_a_s5 + {{(MW - 1) {1'b0}}, 1'b1};

  wire [SPW-1:0] bk_add_ai = bk_take_a ? {{(SPW - PH) {s_ai[PH-1]}}, s_ai} : {SPW{1'b0}};
  wire [SPW-1:0] bk_add_aq = bk_take_a ? {{(SPW - PH) {s_aq[PH-1]}}, s_aq} : {SPW{1'b0}};
  wire [SPW-1:0] bk_add_bi = bk_take_b ? {{(SPW - PH) {s_bi[PH-1]}}, s_bi} : {SPW{1'b0}};
  wire [SPW-1:0] bk_add_bq = bk_take_b ? {{(SPW - PH) {s_bq[PH-1]}}, s_bq} : {SPW{1'b0}};
  wire [SPW-1:0] bk_sp_i_live = bk_start_s5 ? {SPW{1'b0}} : bk_sp_i;
  wire [SPW-1:0] bk_sp_q_live = bk_start_s5 ? {SPW{1'b0}} : bk_sp_q;
  wire [MSUM_W-1:0] bk_msum_live = bk_start_s5 ? {MSUM_W{1'b0}} : bk_block_sum;
  wire [CNT_W-1:0] bk_blocks_live = bk_start_s5 ? {CNT_W{1'b0}} : bk_blocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_done <= 1'b0;
      bk_count <= {PAIR_W{1'b0}};
      bk_done_now <= 1'b0;
      bk_sp_valid <= 1'b0;
      bk_sp_i <= {SPW{1'b0}};
      bk_sp_q <= {SPW{1'b0}};
      bk_block_sum <= {MSUM_W{1'b0}};
      bk_blocks <= {CNT_W{1'b0}};
      bk_pairs <= {PAIR_W{1'b0}};
    end else begin
      bk_done <= bk_done_live | bk_hit_a | bk_hit_b;
      bk_count <= bk_count_a + {{(PAIR_W - 1) {1'b0}}, bk_use_b};
      bk_done_now <= bk_hit_a | bk_hit_b;
      bk_sp_valid <= bk_hit_a | bk_hit_b;
      bk_sp_i <= bk_sp_i_live + bk_add_ai + bk_add_bi;
      bk_sp_q <= bk_sp_q_live + bk_add_aq + bk_add_bq;
      bk_block_sum <= bk_msum_live +
          (bk_take_a ? {{(MSUM_W - MW) {1'b0}}, bk_block_a_s5} : {MSUM_W{1'b0}}) +
          (bk_take_b ? {{(MSUM_W - MW) {1'b0}}, bk_block_b_s5} : {MSUM_W{1'b0}});
      bk_blocks <= bk_blocks_live + {{(CNT_W - 1) {1'b0}}, bk_take_a} +
          {{(CNT_W - 1) {1'b0}}, bk_take_b};
      bk_pairs <= bk_count_a + {{(PAIR_W - 1) {1'b0}}, bk_use_b};
    end
  end

  // S5 registers of the lag products. The sums of their pairs wait for S6,
  // because a multiplier and an add after it did not fit in the cycle.
  reg [PROD_W-1:0] bk_prod_s6[0:7];
  reg bk_use_a_s6;
  reg bk_use_b_s6;
  reg bk_start_s6;
  reg bk_done_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_use_a_s6 <= 1'b0;
      bk_use_b_s6 <= 1'b0;
      bk_start_s6 <= 1'b0;
      bk_done_s6  <= 1'b0;
    end else begin
      bk_use_a_s6 <= bk_use_a;
      bk_use_b_s6 <= bk_use_b;
      bk_start_s6 <= bk_start_s5;
      bk_done_s6  <= bk_hit_a | bk_hit_b;
    end
  end

  always @(posedge clk) begin
    bk_prod_s6[0] <= bk_ai_mai;
    bk_prod_s6[1] <= bk_aq_maq;
    bk_prod_s6[2] <= bk_aq_mai;
    bk_prod_s6[3] <= bk_ai_maq;
    bk_prod_s6[4] <= bk_bi_mbi;
    bk_prod_s6[5] <= bk_bq_mbq;
    bk_prod_s6[6] <= bk_bq_mbi;
    bk_prod_s6[7] <= bk_bi_mbq;
  end

  // S6: accumulate D. Each part is D and four products, the subtracted ones
  // inverted with their plus ones in a small word, in carry-save form ahead
  // of one parallel-prefix add.
  wire [DW-1:0] bk_d_re_live = bk_start_s6 ? {DW{1'b0}} : bk_d_re;
  wire [DW-1:0] bk_d_im_live = bk_start_s6 ? {DW{1'b0}} : bk_d_im;
  wire [DW-1:0] bk_term[0:7];
  wire [DW-1:0] bk_ones = {{(DW - 2) {1'b0}}, bk_use_a_s6 & bk_use_b_s6, bk_use_a_s6 ^ bk_use_b_s6};

  generate
    for (group = 0; group < 8; group = group + 1) begin : g_term
      wire use_pair = (group < 4) ? bk_use_a_s6 : bk_use_b_s6;
      wire invert = (group % 4) == 3;
      wire [DW-1:0] wide = {{(DW - PROD_W) {bk_prod_s6[group][PROD_W-1]}}, bk_prod_s6[group]};

      assign bk_term[group] = use_pair ? (invert ? ~wide : wide) : {DW{1'b0}};
    end
  endgenerate

  wire [2*DW-1:0] bk_re_cs1 = csa(bk_d_re_live, bk_term[0], bk_term[1]);
  wire [2*DW-1:0] bk_re_cs2 = csa(bk_re_cs1[0+:DW], bk_re_cs1[DW+:DW], bk_term[4]);
  wire [2*DW-1:0] bk_re_cs3 = csa(bk_re_cs2[0+:DW], bk_re_cs2[DW+:DW], bk_term[5]);
  wire [2*DW-1:0] bk_im_cs1 = csa(bk_d_im_live, bk_term[2], bk_term[3]);
  wire [2*DW-1:0] bk_im_cs2 = csa(bk_term[6], bk_term[7], bk_ones);
  wire [2*DW-1:0] bk_im_cs3 = csa(bk_im_cs1[0+:DW], bk_im_cs1[DW+:DW], bk_im_cs2[0+:DW]);
  wire [2*DW-1:0] bk_im_cs4 = csa(bk_im_cs3[0+:DW], bk_im_cs3[DW+:DW], bk_im_cs2[DW+:DW]);

  wire [  DW-1:0] bk_d_re_next;
  wire [  DW-1:0] bk_d_im_next;

  ous_prefix_add #(
      .WIDTH(DW)
  ) u_d_re_add (
      .a       (bk_re_cs3[0+:DW]),
      .b       (bk_re_cs3[DW+:DW]),
      .subtract(1'b0),
      .sum     (bk_d_re_next),
      .carry   (),
      .sign    ()
  );

  ous_prefix_add #(
      .WIDTH(DW)
  ) u_d_im_add (
      .a       (bk_im_cs4[0+:DW]),
      .b       (bk_im_cs4[DW+:DW]),
      .subtract(1'b0),
      .sum     (bk_d_im_next),
      .carry   (),
      .sign    ()
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_d_valid <= 1'b0;
      bk_d_re <= {DW{1'b0}};
      bk_d_im <= {DW{1'b0}};
    end else begin
      bk_d_valid <= bk_done_s6;
      bk_d_re <= bk_d_re_next;
      bk_d_im <= bk_d_im_next;
    end
  end

endmodule
