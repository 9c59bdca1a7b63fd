// Detector engine: one window pipeline. The backward unit runs the window
// from its end down to baud 2 and pushes the kept betas onto the LIFO, then
// the forward unit runs from the warm-up start up the window and feeds the
// LLR unit with alpha, the branch metrics of both bauds and the beta it pops,
// two LLRs a cycle into the output buffer. Each direction has its own
// branch-metric unit on the shared sample buffer, and the sequencer starts
// the passes under the interlocks of the window queue.
module ous_det_eng (
    clk,
    rst_n,
    in_cap_data,
    cap_we,
    cap_ofs,
    win_open,
    win_first,
    win_set,
    win_zero,
    win_close,
    win_len,
    win_span,
    win_pad,
    win_last,
    win_tail,
    win_cancel,
    eng_take,
    ctl_set_data,
    ctl_set_ready,
    eng_ob_valid,
    eng_ob_rows,
    eng_ob_data,
    eng_ob_len,
    eng_ob_tail,
    eng_ob_last,
    eng_ob_sat,
    out_ob_pop,
    out_ob_release
);

  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"

  localparam integer BAUDS = 2;
  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_Z_W;
  localparam integer PAIR_W = OUS_DET_LANE_W - 1;
  localparam integer POS_W = OUS_DET_BUF_AW + OUS_DET_LANE_W;
  localparam integer COUNT_W = OUS_DET_STEP_AW + 1;
  localparam integer SM_BUS_W = OUS_DET_STATES * OUS_DET_SM_W;
  localparam integer BM_BUS_W = OUS_DET_BRANCHES * OUS_DET_BM_W;
  localparam integer SUM_BUS_W = 2 * OUS_DET_BRANCHES * (OUS_DET_BM_W + 1);
  localparam integer SET_BUS_W = OUS_DET_SETS * OUS_DET_PROF_BITS;
  localparam integer ROW_CNT_W = OUS_DET_ROW_AW + 1;
  localparam integer OB_DATA_W = OUS_DET_LANES * OUS_DET_LLR_W + OUS_DET_LANES;
  localparam integer WORD_W = 32;
  localparam integer SHIFT_LLR_LSB = WORD_W * OUS_DET_PROF_WORD_SHIFT + OUS_DET_SHIFT_LLR_LSB;

  // Step tags carried through the branch-metric units
  localparam integer BWD_TAG_W = 4;
  localparam integer BWD_TAG_FIRST = 3;
  localparam integer BWD_TAG_KEEP = 2;
  localparam integer BWD_TAG_KEEP_FIRST = 1;
  localparam integer BWD_TAG_DOWN = 0;
  localparam integer FWD_TAG_W = 4 + OUS_DET_ROW_AW + PAIR_W;
  localparam integer FWD_TAG_FIRST = FWD_TAG_W - 1;
  localparam integer FWD_TAG_LLR = FWD_TAG_W - 2;
  localparam integer FWD_TAG_ROW_END = FWD_TAG_W - 3;
  localparam integer FWD_TAG_KEEP_HI = FWD_TAG_W - 4;
  localparam integer FWD_TAG_ROW_LSB = PAIR_W;

  // LIFO read request, delayed to the cycle before its step reaches the ACS
  localparam integer READ_W = 3 + COUNT_W;

  input wire clk;
  input wire rst_n;
  input wire [BEAT_W-1:0] in_cap_data;
  input wire cap_we;
  input wire [OUS_DET_BUF_AW-1:0] cap_ofs;
  input wire win_open;
  input wire win_first;
  input wire win_set;
  input wire win_zero;
  input wire win_close;
  input wire [OUS_DET_LEN_W-1:0] win_len;
  input wire [OUS_DET_SPAN_W-1:0] win_span;
  input wire win_pad;
  input wire win_last;
  input wire [OUS_DET_KEEP_CNT_W-1:0] win_tail;
  input wire win_cancel;
  output wire eng_take;
  input wire [SET_BUS_W-1:0] ctl_set_data;
  input wire [OUS_DET_SETS-1:0] ctl_set_ready;
  output wire eng_ob_valid;
  output wire [ROW_CNT_W-1:0] eng_ob_rows;
  output wire [OB_DATA_W-1:0] eng_ob_data;
  output wire [OUS_DET_LEN_W-1:0] eng_ob_len;
  output wire [OUS_DET_KEEP_CNT_W-1:0] eng_ob_tail;
  output wire eng_ob_last;
  output wire [OUS_DET_LEN_W-1:0] eng_ob_sat;
  input wire out_ob_pop;
  input wire out_ob_release;

  // Sequencer
  wire                              seq_cap_half;
  wire                              seq_bwd_valid;
  wire                              seq_bwd_half;
  // Steps start on even bauds, so bit 0 of a position is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              POS_W-1:0] seq_bwd_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [              BAUDS-1:0] seq_bwd_zero;
  wire                              seq_bwd_set;
  wire                              seq_bwd_first;
  wire                              seq_bwd_keep;
  wire                              seq_bwd_keep_first;
  wire                              seq_fwd_start;
  wire                              seq_fwd_valid;
  wire                              seq_fwd_half;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              POS_W-1:0] seq_fwd_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [              BAUDS-1:0] seq_fwd_zero;
  wire                              seq_fwd_set;
  wire                              seq_fwd_first;
  wire                              seq_fwd_llr;
  wire                              seq_fwd_read_first;
  wire    [            COUNT_W-1:0] seq_fwd_count;
  wire    [     OUS_DET_ROW_AW-1:0] seq_fwd_row;
  wire    [             PAIR_W-1:0] seq_fwd_pair;
  wire                              seq_fwd_row_end;
  wire                              seq_fwd_keep_hi;
  wire    [      OUS_DET_LEN_W-1:0] seq_ob_len;
  wire    [ OUS_DET_KEEP_CNT_W-1:0] seq_ob_tail;
  wire                              seq_ob_last;
  wire                              seq_ob_zero;
  wire                              seq_ob_set;

  // Sample buffer reads
  wire    [      4*OUS_DET_Z_W-1:0] sbuf_bwd_z;
  wire    [      4*OUS_DET_Z_W-1:0] sbuf_fwd_z;

  // Backward branch metrics and recursion. The backward pass needs only the
  // two-baud sums, so its single-baud metrics are left to synthesis to remove.
  wire                              bwd_bm_valid_next;
  wire    [          BWD_TAG_W-1:0] bwd_bm_tag_next;
  wire                              bwd_bm_valid;
  wire    [          BWD_TAG_W-1:0] bwd_bm_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           BM_BUS_W-1:0] bwd_bm_lo;
  wire    [           BM_BUS_W-1:0] bwd_bm_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [          SUM_BUS_W-1:0] bwd_bm_sum;
  wire    [           SM_BUS_W-1:0] bwd_beta;

  // Forward branch metrics and recursion
  wire                              fwd_bm_valid_next;
  wire    [          FWD_TAG_W-1:0] fwd_bm_tag_next;
  wire                              fwd_bm_valid;
  wire    [          FWD_TAG_W-1:0] fwd_bm_tag;
  wire    [           BM_BUS_W-1:0] fwd_bm_lo;
  wire    [           BM_BUS_W-1:0] fwd_bm_hi;
  wire    [          SUM_BUS_W-1:0] fwd_bm_sum;
  wire    [           SM_BUS_W-1:0] fwd_alpha;

  // LIFO
  reg     [             READ_W-1:0] lifo_read_q        [1:OUS_DET_LAT_BM];
  wire    [             READ_W-1:0] lifo_read;
  wire                              lifo_rd_en;
  wire                              lifo_rd_first;
  wire                              lifo_rd_down;
  wire    [            COUNT_W-1:0] lifo_rd_count;
  wire    [           SM_BUS_W-1:0] lifo_rd_data;

  // LLR unit to output buffer
  wire                              llr_we;
  wire    [     OUS_DET_ROW_AW-1:0] llr_wr_row;
  wire    [             PAIR_W-1:0] llr_wr_pair;
  wire                              llr_wr_row_end;
  wire    [BAUDS*OUS_DET_LLR_W-1:0] llr_wr_data;
  wire    [              BAUDS-1:0] llr_wr_bit;
  wire    [              BAUDS-1:0] llr_wr_sat;
  wire    [OUS_DET_SHIFT_LLR_W-1:0] ob_shift;
  wire                              ob_room;
  wire    [OUS_DET_SHIFT_LLR_W-1:0] ob_load_shift;

  integer                           stage;

  // Window sequencer
  ous_det_eng_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .win_open          (win_open),
      .win_first         (win_first),
      .win_set           (win_set),
      .win_zero          (win_zero),
      .win_close         (win_close),
      .win_len           (win_len),
      .win_span          (win_span),
      .win_pad           (win_pad),
      .win_last          (win_last),
      .win_tail          (win_tail),
      .win_cancel        (win_cancel),
      .ctl_set_ready     (ctl_set_ready),
      .ob_room           (ob_room),
      .eng_take          (eng_take),
      .seq_cap_half      (seq_cap_half),
      .seq_bwd_valid     (seq_bwd_valid),
      .seq_bwd_half      (seq_bwd_half),
      .seq_bwd_pos       (seq_bwd_pos),
      .seq_bwd_zero      (seq_bwd_zero),
      .seq_bwd_set       (seq_bwd_set),
      .seq_bwd_first     (seq_bwd_first),
      .seq_bwd_keep      (seq_bwd_keep),
      .seq_bwd_keep_first(seq_bwd_keep_first),
      .seq_fwd_start     (seq_fwd_start),
      .seq_fwd_valid     (seq_fwd_valid),
      .seq_fwd_half      (seq_fwd_half),
      .seq_fwd_pos       (seq_fwd_pos),
      .seq_fwd_zero      (seq_fwd_zero),
      .seq_fwd_set       (seq_fwd_set),
      .seq_fwd_first     (seq_fwd_first),
      .seq_fwd_llr       (seq_fwd_llr),
      .seq_fwd_read_first(seq_fwd_read_first),
      .seq_fwd_count     (seq_fwd_count),
      .seq_fwd_row       (seq_fwd_row),
      .seq_fwd_pair      (seq_fwd_pair),
      .seq_fwd_row_end   (seq_fwd_row_end),
      .seq_fwd_keep_hi   (seq_fwd_keep_hi),
      .seq_ob_len        (seq_ob_len),
      .seq_ob_tail       (seq_ob_tail),
      .seq_ob_last       (seq_ob_last),
      .seq_ob_zero       (seq_ob_zero),
      .seq_ob_set        (seq_ob_set)
  );

  // Sample buffer
  ous_det_sbuf u_sbuf (
      .clk       (clk),
      .cap_we    (cap_we),
      .cap_half  (seq_cap_half),
      .cap_ofs   (cap_ofs),
      .cap_data  (in_cap_data),
      .bwd_half  (seq_bwd_half),
      .bwd_beat  (seq_bwd_pos[POS_W-1:OUS_DET_LANE_W]),
      .bwd_pair  (seq_bwd_pos[OUS_DET_LANE_W-1:1]),
      .fwd_half  (seq_fwd_half),
      .fwd_beat  (seq_fwd_pos[POS_W-1:OUS_DET_LANE_W]),
      .fwd_pair  (seq_fwd_pos[OUS_DET_LANE_W-1:1]),
      .sbuf_bwd_z(sbuf_bwd_z),
      .sbuf_fwd_z(sbuf_fwd_z)
  );

  // Backward pass
  ous_det_bmu #(
      .TAG_W(BWD_TAG_W)
  ) u_bwd_bmu (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (seq_bwd_valid),
      .step_zero     (seq_bwd_zero),
      .step_set      (seq_bwd_set),
      .step_tag      ({seq_bwd_first, seq_bwd_keep, seq_bwd_keep_first, seq_bwd_half}),
      .sbuf_z        (sbuf_bwd_z),
      .ctl_set_data  (ctl_set_data),
      .bmu_valid_next(bwd_bm_valid_next),
      .bmu_tag_next  (bwd_bm_tag_next),
      .bmu_valid     (bwd_bm_valid),
      .bmu_tag       (bwd_bm_tag),
      .bmu_bm_lo     (bwd_bm_lo),
      .bmu_bm_hi     (bwd_bm_hi),
      .bmu_sum       (bwd_bm_sum)
  );

  ous_det_acs #(
      .FORWARD(0)
  ) u_bwd_acs (
      .clk           (clk),
      .acs_valid     (bwd_bm_valid),
      .acs_first_next(bwd_bm_valid_next && bwd_bm_tag_next[BWD_TAG_FIRST]),
      .acs_sum       (bwd_bm_sum),
      .acs_prev      (bwd_beta)
  );

  // Forward pass
  ous_det_bmu #(
      .TAG_W(FWD_TAG_W)
  ) u_fwd_bmu (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(seq_fwd_valid),
      .step_zero(seq_fwd_zero),
      .step_set(seq_fwd_set),
      .step_tag({
        seq_fwd_first, seq_fwd_llr, seq_fwd_row_end, seq_fwd_keep_hi, seq_fwd_row, seq_fwd_pair
      }),
      .sbuf_z(sbuf_fwd_z),
      .ctl_set_data(ctl_set_data),
      .bmu_valid_next(fwd_bm_valid_next),
      .bmu_tag_next(fwd_bm_tag_next),
      .bmu_valid(fwd_bm_valid),
      .bmu_tag(fwd_bm_tag),
      .bmu_bm_lo(fwd_bm_lo),
      .bmu_bm_hi(fwd_bm_hi),
      .bmu_sum(fwd_bm_sum)
  );

  ous_det_acs #(
      .FORWARD(1)
  ) u_fwd_acs (
      .clk           (clk),
      .acs_valid     (fwd_bm_valid),
      .acs_first_next(fwd_bm_valid_next && fwd_bm_tag_next[FWD_TAG_FIRST]),
      .acs_sum       (fwd_bm_sum),
      .acs_prev      (fwd_alpha)
  );

  // LIFO read requests of the forward pass
  assign lifo_read = {
    seq_fwd_valid && seq_fwd_llr, seq_fwd_read_first, seq_fwd_half, seq_fwd_count
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= OUS_DET_LAT_BM; stage = stage + 1) begin
        lifo_read_q[stage] <= {READ_W{1'b0}};
      end
    end else begin
      lifo_read_q[1] <= lifo_read;
      for (stage = 2; stage <= OUS_DET_LAT_BM; stage = stage + 1) begin
        lifo_read_q[stage] <= lifo_read_q[stage-1];
      end
    end
  end

  assign {lifo_rd_en, lifo_rd_first, lifo_rd_down, lifo_rd_count} = lifo_read_q[OUS_DET_LAT_BM];

  // Beta LIFO. A backward step writes the metrics it starts from, which for
  // its first step are the all-zero start values.
  ous_det_lifo u_lifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .lifo_wr_en   (bwd_bm_valid && bwd_bm_tag[BWD_TAG_KEEP]),
      .lifo_wr_first(bwd_bm_tag[BWD_TAG_KEEP_FIRST]),
      .lifo_wr_down (bwd_bm_tag[BWD_TAG_DOWN]),
      .lifo_wr_data (bwd_beta),
      .lifo_rd_en   (lifo_rd_en),
      .lifo_rd_first(lifo_rd_first),
      .lifo_rd_down (lifo_rd_down),
      .lifo_rd_count(lifo_rd_count),
      .lifo_rd_data (lifo_rd_data)
  );

  // LLR unit
  ous_det_llr u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .llr_valid     (fwd_bm_valid && fwd_bm_tag[FWD_TAG_LLR]),
      .llr_row       (fwd_bm_tag[FWD_TAG_ROW_LSB+:OUS_DET_ROW_AW]),
      .llr_pair      (fwd_bm_tag[PAIR_W-1:0]),
      .llr_row_end   (fwd_bm_tag[FWD_TAG_ROW_END]),
      .llr_keep_hi   (fwd_bm_tag[FWD_TAG_KEEP_HI]),
      .llr_alpha     (fwd_alpha),
      .llr_bm_lo     (fwd_bm_lo),
      .llr_bm_hi     (fwd_bm_hi),
      .llr_beta      (lifo_rd_data),
      .llr_shift     (ob_shift),
      .llr_we        (llr_we),
      .llr_wr_row    (llr_wr_row),
      .llr_wr_pair   (llr_wr_pair),
      .llr_wr_row_end(llr_wr_row_end),
      .llr_wr_data   (llr_wr_data),
      .llr_wr_bit    (llr_wr_bit),
      .llr_wr_sat    (llr_wr_sat)
  );

  // Output buffer. A window on an invalid profile may find no loaded set, so
  // its LLR shift is forced to 0 rather than read from one.
  assign ob_load_shift = seq_ob_zero ? {OUS_DET_SHIFT_LLR_W{1'b0}} :
      ctl_set_data[OUS_DET_PROF_BITS*seq_ob_set+SHIFT_LLR_LSB+:OUS_DET_SHIFT_LLR_W];

  ous_det_obuf u_obuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .ob_load       (seq_fwd_start),
      .ob_load_len   (seq_ob_len),
      .ob_load_tail  (seq_ob_tail),
      .ob_load_last  (seq_ob_last),
      .ob_load_shift (ob_load_shift),
      .llr_we        (llr_we),
      .llr_wr_row    (llr_wr_row),
      .llr_wr_pair   (llr_wr_pair),
      .llr_wr_row_end(llr_wr_row_end),
      .llr_wr_data   (llr_wr_data),
      .llr_wr_bit    (llr_wr_bit),
      .llr_wr_sat    (llr_wr_sat),
      .ob_shift      (ob_shift),
      .ob_room       (ob_room),
      .eng_ob_valid  (eng_ob_valid),
      .eng_ob_rows   (eng_ob_rows),
      .eng_ob_data   (eng_ob_data),
      .eng_ob_len    (eng_ob_len),
      .eng_ob_tail   (eng_ob_tail),
      .eng_ob_last   (eng_ob_last),
      .eng_ob_sat    (eng_ob_sat),
      .out_ob_pop    (out_ob_pop),
      .out_ob_release(out_ob_release)
  );

endmodule
