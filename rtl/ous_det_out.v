// Detector output unit. It takes the order entries into a two-entry queue and
// drains the engines' output buffers in that order, one row a cycle as rows are
// written: every row of a window that is not its sector's last, the full rows
// of a last window, and on the sector's end entry the tail row or an empty beat
// with TLAST and the bad flag. Row pops and releases leave registers, so a row
// is read in the cycle its pop reaches the engine, and an engine released in
// the cycle before is not looked at until its outputs show the next window.
// The order FIFO is popped in the cycle we take its head, so an entry a cycle
// can be taken.
module ous_det_out (
    clk,
    rst_n,
    ord_valid,
    ord_data,
    out_ord_pop,
    eng_ob_valid,
    eng_ob_rows,
    eng_ob_data,
    eng_ob_len,
    eng_ob_tail,
    eng_ob_last,
    eng_ob_sat,
    out_ob_pop,
    out_ob_release,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tkeep,
    m_axis_tlast,
    out_sec_done,
    out_sec_info,
    out_sec_sat,
    out_sec_set_use,
    out_sec_set
);

  // The shared includes name every width of the detector, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_LLR_W;
  localparam integer ROW_W = OUS_DET_LANES * (OUS_DET_LLR_W + 1);
  localparam integer CNT_W = OUS_DET_KEEP_CNT_W;
  localparam integer DEST_W = OUS_DET_TDEST_W;
  localparam integer ENGINES = OUS_DET_ENGINES;
  localparam integer ENG_W = OUS_DET_ENG_W;
  localparam integer LEN_W = OUS_DET_LEN_W;
  localparam integer ROWS_W = OUS_DET_ROW_AW + 1;
  localparam integer WSAT_W = OUS_DET_LEN_W;
  localparam integer SAT_W = OUS_DET_SAT_CNT_W;
  localparam integer INFO_W = 32;

  // Order entry

  // Output FIFO word
  localparam integer OUT_DATA_LSB = 0;
  localparam integer OUT_USER_LSB = OUT_DATA_LSB + BEAT_W;
  localparam integer OUT_KEEP_LSB = OUT_USER_LSB + OUS_DET_TUSER_W;
  localparam integer OUT_LAST = OUT_KEEP_LSB + LANES;
  localparam integer OUT_W = OUT_LAST + 1;

  localparam integer ROWS = OUS_DET_ROWS;
  localparam [ROWS_W-1:0] ROWS_FULL = ROWS[ROWS_W-1:0];
  localparam integer UNIT = 1;
  localparam [ROWS_W-1:0] ROWS_ONE = UNIT[ROWS_W-1:0];
  localparam [OUS_DET_OUT_AW+1:0] OUT_FULL = OUS_DET_OUT_DEPTH[OUS_DET_OUT_AW+1:0];
  localparam [SAT_W:0] SAT_MAX = {1'b0, {SAT_W{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire ord_valid;
  input wire [OUS_DET_ORD_W-1:0] ord_data;
  output wire out_ord_pop;
  input wire [ENGINES-1:0] eng_ob_valid;
  input wire [ENGINES*ROWS_W-1:0] eng_ob_rows;
  input wire [ENGINES*ROW_W-1:0] eng_ob_data;
  input wire [ENGINES*LEN_W-1:0] eng_ob_len;
  input wire [ENGINES*CNT_W-1:0] eng_ob_tail;
  input wire [ENGINES-1:0] eng_ob_last;
  input wire [ENGINES*WSAT_W-1:0] eng_ob_sat;
  output reg [ENGINES-1:0] out_ob_pop;
  output reg [ENGINES-1:0] out_ob_release;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BEAT_W-1:0] m_axis_tdata;
  output wire [OUS_DET_TUSER_W-1:0] m_axis_tuser;
  output wire [LANES-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output reg out_sec_done;
  output reg [INFO_W-1:0] out_sec_info;
  output reg [SAT_W-1:0] out_sec_sat;
  output reg out_sec_set_use;
  output reg out_sec_set;

  // Entry queue
  reg     [ OUS_DET_ORD_W-1:0] queue_head_q;
  reg     [ OUS_DET_ORD_W-1:0] queue_next_q;
  reg     [               1:0] queue_count_q;

  // Window being drained
  reg     [        ROWS_W-1:0] drain_rows_q;
  reg     [         ENG_W-1:0] drain_last_eng_q;
  reg                          drain_held_q;
  reg     [         SAT_W-1:0] drain_sat_q;

  // Stage A: pop seen by the engine, row read
  reg                          beat_valid_a;
  reg     [         LANES-1:0] beat_keep_a;
  reg                          beat_last_a;
  reg                          beat_bad_a;
  reg                          sec_done_a;
  reg     [        INFO_W-1:0] sec_info_a;
  reg     [         SAT_W-1:0] sec_sat_a;
  reg                          sec_set_use_a;
  reg                          sec_set_a;

  // Stage B: beat written into the output FIFO
  reg                          beat_valid_b;
  reg     [         OUT_W-1:0] beat_word_b;

  wire                         head_valid;
  wire                         head_win;
  wire                         head_end;
  wire    [         ENG_W-1:0] head_eng;
  wire    [         CNT_W-1:0] head_tail;
  wire                         head_bad;
  wire    [         ENG_W-1:0] sel_eng;
  reg                          sel_valid;
  reg     [        ROWS_W-1:0] sel_rows;
  reg     [         LEN_W-1:0] sel_len;
  reg     [         CNT_W-1:0] sel_tail;
  reg                          sel_last;
  reg     [        WSAT_W-1:0] sel_sat;
  // The full rows of a last window end on a row, so the low bits are 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         LEN_W-1:0] sel_full_bauds;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [        ROWS_W-1:0] win_need;
  wire                         row_ready;
  wire                         fifo_room;
  wire                         win_step;
  wire                         win_done;
  wire                         sec_held;
  wire                         end_row;
  wire                         end_ready;
  wire                         end_step;
  wire                         pop_row;
  wire                         consume;
  wire                         release_win;
  wire                         fetch;
  wire    [         SAT_W-1:0] sat_sum;
  wire    [         SAT_W-1:0] sat_total;
  wire    [        INFO_W-1:0] sec_info;
  wire    [         LANES-1:0] tail_keep;

  reg     [         ROW_W-1:0] row_data;
  wire    [         LANES-1:0] row_hard;
  wire    [        BEAT_W-1:0] row_llr_kept;
  wire    [         OUT_W-1:0] out_word;
  wire    [         OUT_W-1:0] fifo_word;
  wire    [  OUS_DET_OUT_AW:0] out_count;
  wire    [OUS_DET_OUT_AW+1:0] out_pending;

  integer                      eng;
  integer                      index;
  integer                      source;
  genvar lane;

  function automatic [SAT_W-1:0] sat_add;
    input [SAT_W-1:0] total;
    input [WSAT_W-1:0] count;
    reg [SAT_W:0] sum;
    begin
      sum = {1'b0, total} + {{(SAT_W + 1 - WSAT_W) {1'b0}}, count};
      sat_add = (sum > SAT_MAX) ? SAT_MAX[SAT_W-1:0] : sum[SAT_W-1:0];
    end
  endfunction

  // Current entry and the engine it reads
  assign head_valid = (queue_count_q != 2'd0);
  assign head_win = queue_head_q[OUS_DET_ORD_WIN];
  assign head_end = queue_head_q[OUS_DET_ORD_END];
  assign head_eng = queue_head_q[OUS_DET_ORD_ENG_LSB+:ENG_W];
  assign head_tail = queue_head_q[OUS_DET_ORD_TAIL_LSB+:CNT_W];
  assign head_bad = queue_head_q[OUS_DET_ORD_IN_BAD] || queue_head_q[OUS_DET_ORD_FRAME] ||
      queue_head_q[OUS_DET_ORD_ZERO] || queue_head_q[OUS_DET_ORD_FIRST];

  assign sel_eng = head_win ? head_eng : drain_last_eng_q;
  always @(*) begin
    sel_valid = 1'b0;
    sel_rows  = {ROWS_W{1'b0}};
    sel_len   = {LEN_W{1'b0}};
    sel_tail  = {CNT_W{1'b0}};
    sel_last  = 1'b0;
    sel_sat   = {WSAT_W{1'b0}};
    for (index = 0; index < ENGINES; index = index + 1) begin
      if (sel_eng == index[ENG_W-1:0]) begin
        sel_valid = eng_ob_valid[index] && !out_ob_release[index];
        sel_rows  = eng_ob_rows[index*ROWS_W+:ROWS_W];
        sel_len   = eng_ob_len[index*LEN_W+:LEN_W];
        sel_tail  = eng_ob_tail[index*CNT_W+:CNT_W];
        sel_last  = eng_ob_last[index];
        sel_sat   = eng_ob_sat[index*WSAT_W+:WSAT_W];
      end
    end
  end

  // Rows the window entry takes: all of them, or the full rows of a last
  // window, whose tail row goes out on the end entry
  assign sel_full_bauds = sel_len - {{(LEN_W - CNT_W) {1'b0}}, sel_tail};
  assign win_need = sel_last ? sel_full_bauds[LEN_W-1:OUS_DET_LANE_W] : ROWS_FULL;
  assign row_ready = sel_valid && (sel_rows > drain_rows_q);

  // Room for the beat behind the two in flight
  assign out_pending = {1'b0, out_count} + {{(OUS_DET_OUT_AW + 1) {1'b0}}, beat_valid_a} +
      {{(OUS_DET_OUT_AW + 1) {1'b0}}, beat_valid_b};
  assign fifo_room = (out_pending < OUT_FULL);

  // Window entry
  assign win_step = head_valid && head_win && !head_end && row_ready && fifo_room;
  assign win_done = win_step && (drain_rows_q + ROWS_ONE == win_need);

  // End entry, after the window of the same entry when it carries one
  assign sec_held = head_win || drain_held_q;
  assign end_row = sec_held && (head_tail != {CNT_W{1'b0}});
  assign end_ready = end_row ? row_ready : (!sec_held || sel_valid);
  assign end_step = head_valid && head_end && fifo_room && end_ready;

  assign pop_row = win_step || (end_step && end_row);
  assign consume = win_done || end_step;
  assign release_win = (win_done && !sel_last) || (end_step && sec_held);

  // Sector report
  assign sat_sum = sat_add(drain_sat_q, sel_sat);
  assign sat_total = sec_held ? sat_sum : drain_sat_q;
  assign tail_keep = ~({LANES{1'b1}} << head_tail);

  assign sec_info[OUS_DET_SI_COUNT_LSB+:OUS_DET_COUNT_W] =
      queue_head_q[OUS_DET_ORD_COUNT_LSB+:OUS_DET_COUNT_W];
  assign sec_info[OUS_DET_SI_BAD] = head_bad;
  assign sec_info[OUS_DET_SI_PROF_ERR] = queue_head_q[OUS_DET_ORD_ZERO];
  assign sec_info[OUS_DET_SI_FRAME_ERR] = queue_head_q[OUS_DET_ORD_FRAME];
  assign sec_info[OUS_DET_SI_FIRST] = queue_head_q[OUS_DET_ORD_FIRST];
  assign sec_info[OUS_DET_SI_PROF_LSB+:DEST_W] = queue_head_q[OUS_DET_ORD_PROF_LSB+:DEST_W];
  assign sec_info[OUS_DET_SI_IN_BAD] = queue_head_q[OUS_DET_ORD_IN_BAD];
  assign sec_info[INFO_W-1:OUS_DET_SI_IN_BAD+1] = {(INFO_W - 1 - OUS_DET_SI_IN_BAD) {1'b0}};

  // Entry queue
  assign fetch = ord_valid && ((queue_count_q != 2'd2) || consume);
  assign out_ord_pop = fetch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= 2'd0;
    end else begin
      queue_count_q <= queue_count_q + {1'b0, fetch} - {1'b0, consume};
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      queue_head_q <= (queue_count_q == 2'd2) ? queue_next_q : ord_data;
    end else if (fetch && (queue_count_q == 2'd0)) begin
      queue_head_q <= ord_data;
    end
    if (fetch && (queue_count_q == (consume ? 2'd2 : 2'd1))) begin
      queue_next_q <= ord_data;
    end
  end

  // Drain state of the sector
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_rows_q     <= {ROWS_W{1'b0}};
      drain_last_eng_q <= {ENG_W{1'b0}};
      drain_held_q     <= 1'b0;
      drain_sat_q      <= {SAT_W{1'b0}};
    end else if (end_step) begin
      drain_rows_q <= {ROWS_W{1'b0}};
      drain_held_q <= 1'b0;
      drain_sat_q  <= {SAT_W{1'b0}};
    end else if (win_step) begin
      if (win_done && !sel_last) begin
        drain_rows_q <= {ROWS_W{1'b0}};
        drain_sat_q  <= sat_sum;
      end else begin
        drain_rows_q <= drain_rows_q + ROWS_ONE;
      end
      if (win_done && sel_last) begin
        drain_last_eng_q <= head_eng;
        drain_held_q     <= 1'b1;
      end
    end
  end

  // Stage A
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ob_pop     <= {ENGINES{1'b0}};
      out_ob_release <= {ENGINES{1'b0}};
      beat_valid_a   <= 1'b0;
      beat_keep_a    <= {LANES{1'b0}};
      beat_last_a    <= 1'b0;
      beat_bad_a     <= 1'b0;
      sec_done_a     <= 1'b0;
      sec_info_a     <= {INFO_W{1'b0}};
      sec_sat_a      <= {SAT_W{1'b0}};
      sec_set_use_a  <= 1'b0;
      sec_set_a      <= 1'b0;
    end else begin
      for (eng = 0; eng < ENGINES; eng = eng + 1) begin
        out_ob_pop[eng]     <= pop_row && (sel_eng == eng[ENG_W-1:0]);
        out_ob_release[eng] <= release_win && (sel_eng == eng[ENG_W-1:0]);
      end
      beat_valid_a <= pop_row || end_step;
      beat_keep_a  <= end_step ? (end_row ? tail_keep : {LANES{1'b0}}) : {LANES{1'b1}};
      beat_last_a  <= end_step;
      beat_bad_a   <= end_step && head_bad;
      sec_done_a   <= end_step;
      if (end_step) begin
        sec_info_a    <= sec_info;
        sec_sat_a     <= sat_total;
        sec_set_use_a <= queue_head_q[OUS_DET_ORD_SET_USE];
        sec_set_a     <= queue_head_q[OUS_DET_ORD_SET];
      end
    end
  end

  // Row read in the cycle the pop reaches the engine, lanes past TKEEP 0.
  // The pop strobes select the engine, so a beat without a row reads 0.
  always @(*) begin
    row_data = {ROW_W{1'b0}};
    for (source = 0; source < ENGINES; source = source + 1) begin
      row_data = row_data | (eng_ob_data[source*ROW_W+:ROW_W] & {ROW_W{out_ob_pop[source]}});
    end
  end

  assign row_hard = row_data[BEAT_W+:LANES] & beat_keep_a;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign row_llr_kept[lane*OUS_DET_LLR_W+:OUS_DET_LLR_W] =
          row_data[lane*OUS_DET_LLR_W+:OUS_DET_LLR_W] &
          {OUS_DET_LLR_W{beat_keep_a[lane]}};
    end
  endgenerate

  // Stage B and the sector report in the cycle of the FIFO write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_b    <= 1'b0;
      out_sec_done    <= 1'b0;
      out_sec_info    <= {INFO_W{1'b0}};
      out_sec_sat     <= {SAT_W{1'b0}};
      out_sec_set_use <= 1'b0;
      out_sec_set     <= 1'b0;
    end else begin
      beat_valid_b <= beat_valid_a;
      out_sec_done <= sec_done_a;
      if (sec_done_a) begin
        out_sec_info    <= sec_info_a;
        out_sec_sat     <= sec_sat_a;
        out_sec_set_use <= sec_set_use_a;
        out_sec_set     <= sec_set_a;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid_a) begin
      beat_word_b <= {beat_last_a, beat_keep_a, beat_bad_a, row_hard, row_llr_kept};
    end
  end

  // Output FIFO
  assign out_word = beat_word_b;

  ous_det_fifo #(
      .WIDTH (OUT_W),
      .ADDR_W(OUS_DET_OUT_AW)
  ) u_out_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .fifo_wr_en   (beat_valid_b),
      .fifo_wr_data (out_word),
      .fifo_count   (out_count),
      .fifo_rd_valid(m_axis_tvalid),
      .fifo_rd_ready(m_axis_tready),
      .fifo_rd_data (fifo_word)
  );

  assign m_axis_tdata = fifo_word[OUT_DATA_LSB+:BEAT_W];
  assign m_axis_tuser = fifo_word[OUT_USER_LSB+:OUS_DET_TUSER_W];
  assign m_axis_tkeep = fifo_word[OUT_KEEP_LSB+:LANES];
  assign m_axis_tlast = m_axis_tvalid && fifo_word[OUT_LAST];

endmodule
