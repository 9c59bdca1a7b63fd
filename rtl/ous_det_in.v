// Detector input unit. Accepted beats wait in a two-entry skid buffer, and the
// head beat issues in the first cycle in which the engine it opens a window
// on, the order FIFO slot it pushes and, on a sector's first beat, the profile
// grant are all free. An issued beat is captured by the engines of the one or
// two windows that need it, opens, closes or cancels those windows, and pushes
// the order entry of a window start or a sector end. Every beat before TLAST
// carries eight bauds, so the beat count alone places a beat in its windows.
module ous_det_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    in_cap_data,
    in_cap_we,
    in_cap_ofs,
    in_win_open,
    in_win_first,
    in_win_set,
    in_win_zero,
    in_win_close,
    in_win_len,
    in_win_span,
    in_win_pad,
    in_win_last,
    in_win_tail,
    in_win_cancel,
    eng_take,
    in_sec_req,
    in_sec_prof,
    ctl_sec_grant,
    ctl_sec_set,
    ctl_sec_zero,
    in_sec_take,
    in_frame_err,
    ord_valid,
    ord_data,
    out_ord_pop
);

  // The shared includes name every width of the detector, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer BEAT_W = OUS_DET_LANES * OUS_DET_Z_W;
  localparam integer CNT_W = OUS_DET_KEEP_CNT_W;
  localparam integer DEST_W = OUS_DET_TDEST_W;
  localparam integer ENGINES = OUS_DET_ENGINES;
  localparam integer ENG_W = OUS_DET_ENG_W;
  localparam integer OFS_W = OUS_DET_BUF_AW;
  localparam integer LEN_W = OUS_DET_LEN_W;
  localparam integer SPAN_W = OUS_DET_SPAN_W;
  localparam integer PHASE_W = OUS_DET_ROW_AW;
  localparam integer BEATS_W = OUS_DET_COUNT_W - OUS_DET_LANE_W;

  // Order entry

  // Skid entry
  localparam integer SKID_DEST_LSB = 0;
  localparam integer SKID_FRAME = SKID_DEST_LSB + DEST_W;
  localparam integer SKID_BAD = SKID_FRAME + 1;
  localparam integer SKID_LAST = SKID_BAD + 1;
  localparam integer SKID_CNT_LSB = SKID_LAST + 1;
  localparam integer SKID_DATA_LSB = SKID_CNT_LSB + CNT_W;
  localparam integer SKID_W = SKID_DATA_LSB + BEAT_W;

  // Beats of a window: the own beats from offset PRE, the history of the next
  // window from phase OPEN, the warm-up of the one before below phase WARM
  localparam integer PRE = OUS_DET_PRE_BEATS;
  localparam integer OPEN = OUS_DET_WIN_BEATS - OUS_DET_PRE_BEATS;
  localparam integer WARM = OUS_DET_WARM_BEATS;
  localparam integer WIN = OUS_DET_WIN;
  localparam [PHASE_W-1:0] PHASE_OPEN = OPEN[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_WARM = WARM[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_WARM_END = PHASE_WARM - 1'b1;
  localparam [PHASE_W-1:0] PHASE_END = {PHASE_W{1'b1}};
  localparam [OFS_W-1:0] OFS_OWN = PRE[OFS_W-1:0];
  localparam [ENG_W:0] ENGINES_WIDE = ENGINES[ENG_W:0];
  localparam [ENG_W-1:0] ENG_LAST = ENGINES[ENG_W-1:0] - 1'b1;
  localparam [ENGINES-1:0] ENG_ONE = {{(ENGINES - 1) {1'b0}}, 1'b1};
  localparam [OFS_W-1:0] OFS_PREV = OFS_OWN + OUS_DET_WIN_BEATS[OFS_W-1:0];
  localparam [OFS_W-1:0] OFS_NEXT = OPEN[OFS_W-1:0];
  localparam [LEN_W-1:0] WIN_LEN = WIN[LEN_W-1:0];
  localparam [SPAN_W-1:0] WIN_SPAN = WIN[SPAN_W-1:0];
  localparam [OUS_DET_ORDER_AW:0] ORD_FULL = OUS_DET_ORDER_DEPTH[OUS_DET_ORDER_AW:0];
  localparam integer UNIT = 1;
  localparam [BEATS_W-1:0] BEATS_ONE = UNIT[BEATS_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire [OUS_DET_TUSER_W-1:0] s_axis_tuser;
  input wire [LANES-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [DEST_W-1:0] s_axis_tdest;
  output reg [BEAT_W-1:0] in_cap_data;
  output reg [ENGINES-1:0] in_cap_we;
  output reg [ENGINES*OFS_W-1:0] in_cap_ofs;
  output reg [ENGINES-1:0] in_win_open;
  output reg in_win_first;
  output reg in_win_set;
  output reg in_win_zero;
  output reg [ENGINES-1:0] in_win_close;
  output reg [ENGINES*LEN_W-1:0] in_win_len;
  output reg [ENGINES*SPAN_W-1:0] in_win_span;
  output reg [ENGINES-1:0] in_win_pad;
  output reg [ENGINES-1:0] in_win_last;
  output reg [ENGINES*CNT_W-1:0] in_win_tail;
  output reg [ENGINES-1:0] in_win_cancel;
  input wire [ENGINES-1:0] eng_take;
  output wire in_sec_req;
  output wire [DEST_W-1:0] in_sec_prof;
  input wire ctl_sec_grant;
  input wire ctl_sec_set;
  input wire ctl_sec_zero;
  output wire in_sec_take;
  output reg in_frame_err;
  output wire ord_valid;
  output wire [OUS_DET_ORD_W-1:0] ord_data;
  input wire out_ord_pop;

  // Skid buffer
  reg     [         SKID_W-1:0] skid_head_q;
  reg     [         SKID_W-1:0] skid_tail_q;
  reg     [                1:0] skid_count_q;
  reg                           skid_ready_q;

  // Sector and window state
  reg                           sec_start_q;
  reg                           sec_later_q;
  reg     [        BEATS_W-1:0] sec_beats_q;
  reg                           sec_frame_q;
  reg                           sec_set_q;
  reg                           sec_zero_q;
  reg     [         DEST_W-1:0] sec_prof_q;
  reg                           sec_first_q;
  reg     [          ENG_W-1:0] win_cur_eng_q;
  reg     [          ENG_W-1:0] win_alt_eng_q;

  reg     [          CNT_W-1:0] beat_cnt;
  reg     [          LANES-1:0] beat_taken;
  reg                           beat_run;
  wire                          beat_frame;
  wire    [         BEAT_W-1:0] beat_data;
  wire    [         SKID_W-1:0] beat_entry;

  wire                          skid_accept;
  wire                          skid_head_load;
  wire                          skid_tail_load;
  wire    [                1:0] skid_count_next;

  wire                          head_valid;
  wire    [         BEAT_W-1:0] head_data;
  wire    [          CNT_W-1:0] head_cnt;
  wire                          head_last;
  wire                          head_bad;
  wire                          head_frame;
  wire    [         DEST_W-1:0] head_dest;

  wire    [        PHASE_W-1:0] phase;
  wire                          has_bauds;
  wire                          odd;
  wire                          win_start;
  wire                          own_cancel;
  wire                          own_cap;
  wire                          own_close;
  wire                          prev_cap;
  wire                          prev_close;
  wire                          next_open;
  wire                          next_cap;
  wire                          next_cancel;
  wire                          alt_cap;
  wire                          first_open;
  wire                          need_engine;
  wire                          need_slot;
  wire                          issue;

  wire    [        ENGINES-1:0] eng_avail;
  wire    [        ENGINES-1:0] eng_alloc;
  reg     [          ENG_W-1:0] eng_alloc_idx;
  reg                           eng_found;
  reg     [            ENG_W:0] eng_probe;
  reg     [            ENG_W:0] eng_turn_q;
  wire    [            ENG_W:0] eng_turn_next;
  wire                          eng_any;
  wire    [          ENG_W-1:0] own_eng;
  wire    [          ENG_W-1:0] alt_eng;
  wire    [          OFS_W-1:0] own_ofs;
  wire    [          OFS_W-1:0] alt_ofs;
  wire    [          LEN_W-1:0] own_len;
  wire    [         SPAN_W-1:0] own_span;
  wire    [         SPAN_W-1:0] prev_span;
  wire                          sel_set;
  wire                          sel_zero;
  wire    [         DEST_W-1:0] sel_prof;

  wire                          ord_push;
  wire    [  OUS_DET_ORD_W-1:0] ord_entry;
  wire    [ OUS_DET_ORDER_AW:0] ord_count;
  wire    [OUS_DET_COUNT_W-1:0] sec_bauds;

  integer                       lane;
  integer                       eng;
  integer                       index;
  integer                       candidate;

  // Bauds taken from the offered beat. Before TLAST every lane counts, and on
  // TLAST the lanes up to the first hole in TKEEP.
  always @(*) begin
    beat_run = 1'b1;
    beat_cnt = {CNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      beat_run = beat_run && (s_axis_tkeep[lane] || !s_axis_tlast);
      beat_taken[lane] = beat_run;
      beat_cnt = beat_cnt + {{(CNT_W - 1) {1'b0}}, beat_run};
    end
  end

  assign beat_frame = (s_axis_tkeep != beat_taken);

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign beat_data[g*OUS_DET_Z_W+:OUS_DET_Z_W] =
          s_axis_tdata[g*OUS_DET_Z_W+:OUS_DET_Z_W] & {OUS_DET_Z_W{beat_taken[g]}};
    end
  endgenerate

  assign beat_entry = {
    beat_data, beat_cnt, s_axis_tlast, s_axis_tuser[OUS_DET_BAD_BIT], beat_frame, s_axis_tdest
  };

  // Skid buffer, two entries, ready from a register
  assign skid_accept = s_axis_tvalid && skid_ready_q;
  assign skid_head_load = (skid_count_q == 2'd0) ? skid_accept : issue;
  assign skid_tail_load = skid_accept && (skid_count_q == 2'd1) && !issue;
  assign skid_count_next = skid_count_q + {1'b0, skid_accept} - {1'b0, issue};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= 2'd0;
      skid_ready_q <= 1'b0;
    end else begin
      skid_count_q <= skid_count_next;
      skid_ready_q <= (skid_count_next != 2'd2);
    end
  end

  always @(posedge clk) begin
    if (skid_head_load) begin
      skid_head_q <= (skid_count_q == 2'd2) ? skid_tail_q : beat_entry;
    end
    if (skid_tail_load) begin
      skid_tail_q <= beat_entry;
    end
  end

  assign s_axis_tready = skid_ready_q;

  assign head_valid = (skid_count_q != 2'd0);
  assign head_data = skid_head_q[SKID_DATA_LSB+:BEAT_W];
  assign head_cnt = skid_head_q[SKID_CNT_LSB+:CNT_W];
  assign head_last = skid_head_q[SKID_LAST];
  assign head_bad = skid_head_q[SKID_BAD];
  assign head_frame = skid_head_q[SKID_FRAME];
  assign head_dest = skid_head_q[SKID_DEST_LSB+:DEST_W];

  // Place of the head beat in its windows
  assign phase = sec_beats_q[PHASE_W-1:0];
  assign has_bauds = (head_cnt != {CNT_W{1'b0}});
  assign odd = head_cnt[0];
  assign win_start = (phase == {PHASE_W{1'b0}}) && has_bauds;
  assign first_open = sec_start_q && has_bauds;

  // A TLAST beat without bauds on phase 0 leaves the window that its history
  // beats opened without an own beat, so that window is cancelled
  assign own_cancel = !sec_start_q && (phase == {PHASE_W{1'b0}}) && !has_bauds;
  assign own_cap = !own_cancel && (!sec_start_q || has_bauds);
  assign own_close = own_cap && head_last;

  assign prev_cap = sec_later_q && (phase < PHASE_WARM);
  assign prev_close = prev_cap && (head_last || (phase == PHASE_WARM_END));
  assign next_open = (phase == PHASE_OPEN) && !head_last;
  assign next_cap = (phase >= PHASE_OPEN) && !head_last;
  assign next_cancel = (phase > PHASE_OPEN) && head_last;
  assign alt_cap = prev_cap || next_cap;

  // Engines in turn from the one after the last window opened, skipping
  // those that cannot take one. An engine opened in the last cycle still
  // shows eng_take, because it registers the open only now.
  assign eng_avail = eng_take & ~in_win_open;
  assign eng_any = (eng_avail != {ENGINES{1'b0}});

  always @(*) begin
    eng_alloc_idx = {ENG_W{1'b0}};
    eng_found = 1'b0;
    for (index = 0; index < ENGINES; index = index + 1) begin
      eng_probe = eng_turn_q + index[ENG_W:0];
      if (eng_probe >= ENGINES_WIDE) begin
        eng_probe = eng_probe - ENGINES_WIDE;
      end
      for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
        if (!eng_found && (eng_probe == candidate[ENG_W:0]) && eng_avail[candidate]) begin
          eng_alloc_idx = candidate[ENG_W-1:0];
          eng_found = 1'b1;
        end
      end
    end
  end

  assign eng_alloc = eng_any ? ENG_ONE << eng_alloc_idx : {ENGINES{1'b0}};
  assign eng_turn_next = (eng_alloc_idx == ENG_LAST) ? {(ENG_W + 1) {1'b0}} :
      {1'b0, eng_alloc_idx} + {{ENG_W{1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_turn_q <= {(ENG_W + 1) {1'b0}};
    end else if (issue && need_engine) begin
      eng_turn_q <= eng_turn_next;
    end
  end

  assign own_eng = sec_start_q ? eng_alloc_idx : win_cur_eng_q;
  assign alt_eng = next_open ? eng_alloc_idx : win_alt_eng_q;

  // Issue: every resource the beat needs is free
  assign need_engine = first_open || next_open;
  assign need_slot = win_start || head_last;
  assign issue = head_valid && (!need_engine || eng_any) && (!need_slot || (ord_count != ORD_FULL)) &&
      (!sec_start_q || ctl_sec_grant);

  // Profile request of a sector's first beat
  assign in_sec_req = head_valid && sec_start_q;
  assign in_sec_prof = head_dest;
  assign in_sec_take = issue && sec_start_q;

  assign sel_set = sec_start_q ? ctl_sec_set : sec_set_q;
  assign sel_zero = sec_start_q ? ctl_sec_zero : sec_zero_q;
  assign sel_prof = sec_start_q ? head_dest : sec_prof_q;

  // Offsets and descriptors. The window before closes with its warm-up cut
  // at the sector's end, which is 128 bauds past its start plus the own bauds.
  assign own_ofs = OFS_OWN + {{(OFS_W - PHASE_W) {1'b0}}, phase};
  assign alt_ofs = prev_cap ? OFS_PREV + {{(OFS_W - PHASE_W) {1'b0}}, phase} :
      {{(OFS_W - PHASE_W) {1'b0}}, phase} - OFS_NEXT;
  assign own_len = {phase, {OUS_DET_LANE_W{1'b0}}} + {{(LEN_W - CNT_W) {1'b0}}, head_cnt};
  assign own_span = own_len + {{(SPAN_W - 1) {1'b0}}, odd};
  assign prev_span = WIN_SPAN + own_span;

  // Capture, open, close and cancel strobes with their fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cap_we     <= {ENGINES{1'b0}};
      in_cap_ofs    <= {(ENGINES * OFS_W) {1'b0}};
      in_win_open   <= {ENGINES{1'b0}};
      in_win_first  <= 1'b0;
      in_win_set    <= 1'b0;
      in_win_zero   <= 1'b0;
      in_win_close  <= {ENGINES{1'b0}};
      in_win_len    <= {(ENGINES * LEN_W) {1'b0}};
      in_win_span   <= {(ENGINES * SPAN_W) {1'b0}};
      in_win_pad    <= {ENGINES{1'b0}};
      in_win_last   <= {ENGINES{1'b0}};
      in_win_tail   <= {(ENGINES * CNT_W) {1'b0}};
      in_win_cancel <= {ENGINES{1'b0}};
      in_frame_err  <= 1'b0;
    end else begin
      in_frame_err <= issue && head_frame;
      for (eng = 0; eng < ENGINES; eng = eng + 1) begin
        in_cap_we[eng] <= issue && ((own_cap && (own_eng == eng[ENG_W-1:0])) || (alt_cap && (alt_eng == eng[ENG_W-1:0])));
        in_win_open[eng] <= issue && need_engine && eng_alloc[eng];
        in_win_close[eng] <= issue && ((own_close && (own_eng == eng[ENG_W-1:0])) ||
                                       (prev_close && (alt_eng == eng[ENG_W-1:0])));
        in_win_cancel[eng] <= issue && ((own_cancel && (own_eng == eng[ENG_W-1:0])) ||
                                        (next_cancel && (alt_eng == eng[ENG_W-1:0])));
      end
      if (issue) begin
        in_win_first <= first_open;
        in_win_set   <= sel_set;
        in_win_zero  <= sel_zero;
        for (eng = 0; eng < ENGINES; eng = eng + 1) begin
          if (own_cap && (own_eng == eng[ENG_W-1:0])) begin
            in_cap_ofs[eng*OFS_W+:OFS_W] <= own_ofs;
          end else begin
            in_cap_ofs[eng*OFS_W+:OFS_W] <= alt_ofs;
          end
          if (prev_close && (alt_eng == eng[ENG_W-1:0])) begin
            in_win_len[eng*LEN_W+:LEN_W]    <= WIN_LEN;
            in_win_span[eng*SPAN_W+:SPAN_W] <= prev_span;
            in_win_last[eng]                <= own_cancel;
          end else begin
            in_win_len[eng*LEN_W+:LEN_W]    <= own_len;
            in_win_span[eng*SPAN_W+:SPAN_W] <= own_span;
            in_win_last[eng]                <= 1'b1;
          end
          in_win_pad[eng] <= odd && head_last;
          in_win_tail[eng*CNT_W+:CNT_W] <= head_cnt;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      in_cap_data <= head_data;
    end
  end

  // Sector and window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_start_q   <= 1'b1;
      sec_later_q   <= 1'b0;
      sec_beats_q   <= {BEATS_W{1'b0}};
      sec_frame_q   <= 1'b0;
      sec_set_q     <= 1'b0;
      sec_zero_q    <= 1'b0;
      sec_prof_q    <= {DEST_W{1'b0}};
      sec_first_q   <= 1'b1;
      win_cur_eng_q <= {ENG_W{1'b0}};
      win_alt_eng_q <= {ENG_W{1'b0}};
    end else if (issue) begin
      if (sec_start_q) begin
        sec_set_q  <= ctl_sec_set;
        sec_zero_q <= ctl_sec_zero;
        sec_prof_q <= head_dest;
      end
      if (head_last) begin
        sec_start_q <= 1'b1;
        sec_later_q <= 1'b0;
        sec_beats_q <= {BEATS_W{1'b0}};
        sec_frame_q <= 1'b0;
        sec_first_q <= 1'b0;
      end else begin
        sec_start_q <= 1'b0;
        sec_beats_q <= sec_beats_q + BEATS_ONE;
        sec_frame_q <= sec_frame_q || head_frame;
      end

      // The next window becomes the own one after the last own beat
      if (!head_last && (phase == PHASE_END)) begin
        sec_later_q   <= 1'b1;
        win_cur_eng_q <= win_alt_eng_q;
        win_alt_eng_q <= win_cur_eng_q;
      end else begin
        if (first_open) begin
          win_cur_eng_q <= eng_alloc_idx;
        end
        if (next_open) begin
          win_alt_eng_q <= eng_alloc_idx;
        end
      end
    end
  end

  // Order FIFO
  assign sec_bauds = {sec_beats_q, {OUS_DET_LANE_W{1'b0}}} +
      {{(OUS_DET_COUNT_W - CNT_W) {1'b0}}, head_cnt};
  assign ord_push = issue && need_slot;

  assign ord_entry[OUS_DET_ORD_WIN] = win_start;
  assign ord_entry[OUS_DET_ORD_ENG_LSB+:ENG_W] = own_eng;
  assign ord_entry[OUS_DET_ORD_END] = head_last;
  assign ord_entry[OUS_DET_ORD_TAIL_LSB+:CNT_W] = head_cnt;
  assign ord_entry[OUS_DET_ORD_IN_BAD] = head_bad && head_last;
  assign ord_entry[OUS_DET_ORD_FRAME] = sec_frame_q || head_frame;
  assign ord_entry[OUS_DET_ORD_ZERO] = sel_zero;
  assign ord_entry[OUS_DET_ORD_FIRST] = sec_first_q;
  assign ord_entry[OUS_DET_ORD_PROF_LSB+:DEST_W] = sel_prof;
  assign ord_entry[OUS_DET_ORD_SET] = sel_set;
  assign ord_entry[OUS_DET_ORD_COUNT_LSB+:OUS_DET_COUNT_W] = sec_bauds;
  assign ord_entry[OUS_DET_ORD_SET_USE] = !sel_zero;
  assign ord_entry[OUS_DET_ORD_W-1] = 1'b0;

  ous_det_fifo #(
      .WIDTH (OUS_DET_ORD_W),
      .ADDR_W(OUS_DET_ORDER_AW)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .fifo_wr_en   (ord_push),
      .fifo_wr_data (ord_entry),
      .fifo_count   (ord_count),
      .fifo_rd_valid(ord_valid),
      .fifo_rd_ready(out_ord_pop),
      .fifo_rd_data (ord_data)
  );

endmodule
