// Window sequencer of an engine. The engine holds at most two windows, one in
// each half of its sample buffer, and they pass through the backward unit,
// the forward unit and the output buffer in the order they were opened. A
// half is taken in turn at each open, and a cancel gives the open half back,
// so successive windows alternate halves and the half also sets the window's
// LIFO direction. Each pass issues one step a cycle from its start cycle, and
// this unit drives the step's sample position, zero-metric flags and LIFO or
// LLR controls.
module ous_det_eng_seq (
    clk,
    rst_n,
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
    ctl_set_ready,
    ob_room,
    eng_take,
    seq_cap_half,
    seq_bwd_valid,
    seq_bwd_half,
    seq_bwd_pos,
    seq_bwd_zero,
    seq_bwd_set,
    seq_bwd_first,
    seq_bwd_keep,
    seq_bwd_keep_first,
    seq_fwd_start,
    seq_fwd_valid,
    seq_fwd_half,
    seq_fwd_pos,
    seq_fwd_zero,
    seq_fwd_set,
    seq_fwd_first,
    seq_fwd_llr,
    seq_fwd_read_first,
    seq_fwd_count,
    seq_fwd_row,
    seq_fwd_pair,
    seq_fwd_row_end,
    seq_fwd_keep_hi,
    seq_ob_len,
    seq_ob_tail,
    seq_ob_last,
    seq_ob_zero,
    seq_ob_set
);

  `include "ous_det_defs.vh"

  localparam integer BAUDS = 2;
  localparam integer HALVES = 2;
  localparam integer PAIR_W = OUS_DET_LANE_W - 1;
  localparam integer POS_W = OUS_DET_BUF_AW + OUS_DET_LANE_W;
  localparam integer SLOT_W = OUS_DET_SPAN_W;
  localparam integer COUNT_W = OUS_DET_STEP_AW + 1;
  localparam integer WAIT_W = OUS_DET_SPAN_W;
  localparam integer WARM_STEPS = OUS_DET_WARM / 2;
  localparam integer POS_BASE = OUS_DET_PRE_BEATS * OUS_DET_LANES;
  localparam integer UNIT = 1;
  localparam [POS_W-1:0] POS_STEP = 2;
  localparam [POS_W-1:0] POS_ORIGIN = POS_BASE[POS_W-1:0];
  localparam integer POS_WARM_INT = POS_BASE - 2 * WARM_STEPS;
  localparam [POS_W-1:0] POS_WARM = POS_WARM_INT[POS_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE = UNIT[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_WARM = WARM_STEPS[SLOT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = UNIT[COUNT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_ONE = UNIT[WAIT_W-1:0];
  // The first LIFO read of a forward pass comes OUS_DET_LAT_BM cycles after
  // its first LLR step is issued
  localparam integer READ_WAIT_INT = OUS_DET_LAT_BM - 1;
  localparam [WAIT_W-1:0] READ_WAIT = READ_WAIT_INT[WAIT_W-1:0];
  localparam [PAIR_W-1:0] PAIR_LAST = {PAIR_W{1'b1}};

  input wire clk;
  input wire rst_n;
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
  input wire [OUS_DET_SETS-1:0] ctl_set_ready;
  input wire ob_room;
  output wire eng_take;
  output wire seq_cap_half;
  output wire seq_bwd_valid;
  output wire seq_bwd_half;
  output wire [POS_W-1:0] seq_bwd_pos;
  output wire [BAUDS-1:0] seq_bwd_zero;
  output wire seq_bwd_set;
  output wire seq_bwd_first;
  output wire seq_bwd_keep;
  output wire seq_bwd_keep_first;
  output wire seq_fwd_start;
  output wire seq_fwd_valid;
  output wire seq_fwd_half;
  output wire [POS_W-1:0] seq_fwd_pos;
  output wire [BAUDS-1:0] seq_fwd_zero;
  output wire seq_fwd_set;
  output wire seq_fwd_first;
  output wire seq_fwd_llr;
  output wire seq_fwd_read_first;
  output wire [COUNT_W-1:0] seq_fwd_count;
  output wire [OUS_DET_ROW_AW-1:0] seq_fwd_row;
  output wire [PAIR_W-1:0] seq_fwd_pair;
  output wire seq_fwd_row_end;
  output wire seq_fwd_keep_hi;
  output wire [OUS_DET_LEN_W-1:0] seq_ob_len;
  output wire [OUS_DET_KEEP_CNT_W-1:0] seq_ob_tail;
  output wire seq_ob_last;
  output wire seq_ob_zero;
  output wire seq_ob_set;

  // Window queue, one entry a half
  reg     [            HALVES-1:0] seq_valid_q;
  reg     [            HALVES-1:0] seq_closed_q;
  reg     [            HALVES-1:0] seq_bwd_q;
  reg     [            HALVES-1:0] seq_fwd_q;
  reg                              seq_open_q;
  reg                              seq_open_half_q;
  reg                              seq_alloc_q;
  reg                              seq_bwd_next_q;
  reg                              seq_fwd_next_q;

  // Descriptors
  reg     [            HALVES-1:0] seq_first_q;
  reg     [            HALVES-1:0] seq_set_q;
  reg     [            HALVES-1:0] seq_zero_q;
  reg     [            HALVES-1:0] seq_pad_q;
  reg     [            HALVES-1:0] seq_last_q;
  reg     [     OUS_DET_LEN_W-1:0] seq_len_q         [0:HALVES-1];
  reg     [    OUS_DET_SPAN_W-1:0] seq_span_q        [0:HALVES-1];
  reg     [OUS_DET_KEEP_CNT_W-1:0] seq_tail_q        [0:HALVES-1];

  // Backward pass
  reg     [            SLOT_W-1:0] seq_bwd_left_q;
  reg                              seq_bwd_half_q;
  reg     [             POS_W-1:0] seq_bwd_pos_q;
  reg     [           COUNT_W-1:0] seq_bwd_count_q;
  reg                              seq_bwd_edge_q;
  reg                              seq_bwd_blank_q;
  reg                              seq_bwd_set_q;

  // Forward pass
  reg     [            SLOT_W-1:0] seq_fwd_left_q;
  reg                              seq_fwd_half_q;
  reg     [             POS_W-1:0] seq_fwd_pos_q;
  reg     [           COUNT_W-1:0] seq_fwd_count_q;
  reg                              seq_fwd_edge_q;
  reg                              seq_fwd_blank_q;
  reg                              seq_fwd_pad_q;
  reg                              seq_fwd_set_q;

  // Interlocks
  reg     [            WAIT_W-1:0] seq_hand_q;
  reg     [            WAIT_W-1:0] seq_read_wait_q;

  wire                             seq_close_half;
  wire                             seq_bwd_start;
  wire                             seq_fwd_free;
  wire                             bh;
  wire                             fh;
  // Lp is even, so only its upper bits give the pair count
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       OUS_DET_LEN_W:0] seq_bwd_lp;
  wire    [       OUS_DET_LEN_W:0] seq_fwd_lp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [           COUNT_W-1:0] seq_bwd_new_count;
  wire    [           COUNT_W-1:0] seq_fwd_new_count;
  wire    [            SLOT_W-1:0] seq_bwd_slots;
  wire    [            SLOT_W-1:0] seq_fwd_slots;
  wire    [            SLOT_W-1:0] seq_fwd_new_warm;
  wire                             seq_set_ok;
  wire                             seq_lifo_clear;
  wire    [            SLOT_W-1:0] seq_bwd_after;
  wire    [            SLOT_W-1:0] seq_fwd_after;
  wire    [           COUNT_W-1:0] seq_bwd_cnt;
  wire    [           COUNT_W-1:0] seq_fwd_cnt;
  wire                             seq_bwd_edge;
  wire                             seq_bwd_blank;
  wire                             seq_bwd_last_slot;
  wire                             seq_fwd_edge;
  wire                             seq_fwd_blank;
  wire                             seq_fwd_pad;
  wire                             seq_fwd_last_slot;
  wire    [   OUS_DET_STEP_AW-1:0] seq_fwd_index;
  wire    [            SLOT_W-1:0] seq_hand_new;
  wire    [            SLOT_W-1:0] seq_bwd_warm;
  wire    [            WAIT_W-1:0] seq_read_wait_new;

  integer                          h;

  // Capture and take. The open half is taken in the cycle its open is seen,
  // so a second open in the next cycle must find the engine busy.
  assign seq_close_half = win_open ? seq_alloc_q : seq_open_half_q;
  assign seq_cap_half = seq_close_half;
  assign eng_take = !seq_valid_q[seq_alloc_q] && !seq_open_q && !win_open;

  // Backward start: closed, set loaded, unit free, and the forward pass of the
  // window before it has made its first LIFO read
  assign bh = seq_bwd_next_q;
  assign seq_set_ok = seq_zero_q[bh] || ctl_set_ready[seq_set_q[bh]];
  assign seq_lifo_clear = !(seq_valid_q[!bh] && seq_bwd_q[!bh] && !seq_fwd_q[!bh]) &&
      (seq_read_wait_q == {WAIT_W{1'b0}});
  assign seq_bwd_start = seq_valid_q[bh] && seq_closed_q[bh] && !seq_bwd_q[bh] && seq_set_ok &&
      (seq_bwd_left_q == {SLOT_W{1'b0}}) && seq_lifo_clear;

  // Forward start: backward far enough, unit free, an output buffer slot free
  assign fh = seq_fwd_next_q;
  assign seq_fwd_start = seq_valid_q[fh] && seq_bwd_q[fh] && !seq_fwd_q[fh] &&
      (seq_hand_q == {WAIT_W{1'b0}}) && (seq_fwd_left_q == {SLOT_W{1'b0}}) && ob_room;

  // Step counts of a starting window: Lp / 2 kept betas and LLR pairs,
  // span / 2 backward steps, Lp / 2 plus the warm-up forward steps. The pad
  // baud ends the backward pass of the window before the last one too when
  // the last is short, but only the last window delivers up to it.
  assign seq_bwd_lp = {1'b0, seq_len_q[bh]} + {{OUS_DET_LEN_W{1'b0}}, seq_pad_q[bh] && seq_last_q[bh]};
  assign seq_fwd_lp = {1'b0, seq_len_q[fh]} + {{OUS_DET_LEN_W{1'b0}}, seq_pad_q[fh] && seq_last_q[fh]};
  assign seq_bwd_new_count = seq_bwd_lp[COUNT_W:1];
  assign seq_fwd_new_count = seq_fwd_lp[COUNT_W:1];
  assign seq_bwd_slots = {1'b0, seq_span_q[bh][OUS_DET_SPAN_W-1:1]};
  assign seq_fwd_new_warm = seq_first_q[fh] ? {SLOT_W{1'b0}} : SLOT_WARM;
  assign seq_fwd_slots = {{(SLOT_W - COUNT_W) {1'b0}}, seq_fwd_new_count} + seq_fwd_new_warm;

  // Backward step of this cycle
  assign seq_bwd_valid = seq_bwd_start || (seq_bwd_left_q != {SLOT_W{1'b0}});
  assign seq_bwd_after = seq_bwd_start ? seq_bwd_slots - SLOT_ONE : seq_bwd_left_q - SLOT_ONE;
  assign seq_bwd_cnt = seq_bwd_start ? seq_bwd_new_count : seq_bwd_count_q;
  assign seq_bwd_edge = seq_bwd_start ? seq_first_q[bh] : seq_bwd_edge_q;
  assign seq_bwd_blank = seq_bwd_start ? seq_zero_q[bh] : seq_bwd_blank_q;
  assign seq_bwd_last_slot = (seq_bwd_after == {SLOT_W{1'b0}});

  assign seq_bwd_half = seq_bwd_start ? bh : seq_bwd_half_q;
  assign seq_bwd_set = seq_bwd_start ? seq_set_q[bh] : seq_bwd_set_q;
  assign seq_bwd_pos = seq_bwd_start ? seq_span_q[bh] - POS_STEP + POS_ORIGIN : seq_bwd_pos_q;
  assign seq_bwd_first = seq_bwd_start;
  assign seq_bwd_keep = (seq_bwd_after < {1'b0, seq_bwd_cnt});
  assign seq_bwd_keep_first = (seq_bwd_after == {1'b0, seq_bwd_cnt - COUNT_ONE});

  // Bauds 0 and 1 of a sector fall in the last backward step of its first
  // window, and the pad baud in the second baud of the first step.
  assign seq_bwd_zero[0] = seq_bwd_blank || (seq_bwd_edge && seq_bwd_last_slot);
  assign seq_bwd_zero[1] = seq_bwd_blank || (seq_bwd_edge && seq_bwd_last_slot) ||
      (seq_bwd_start && seq_pad_q[bh]);

  // Forward step of this cycle
  assign seq_fwd_valid = seq_fwd_start || (seq_fwd_left_q != {SLOT_W{1'b0}});
  assign seq_fwd_after = seq_fwd_start ? seq_fwd_slots - SLOT_ONE : seq_fwd_left_q - SLOT_ONE;
  assign seq_fwd_cnt = seq_fwd_start ? seq_fwd_new_count : seq_fwd_count_q;
  assign seq_fwd_edge = seq_fwd_start ? seq_first_q[fh] : seq_fwd_edge_q;
  assign seq_fwd_blank = seq_fwd_start ? seq_zero_q[fh] : seq_fwd_blank_q;
  assign seq_fwd_pad = seq_fwd_start ? seq_pad_q[fh] && seq_last_q[fh] : seq_fwd_pad_q;
  assign seq_fwd_last_slot = (seq_fwd_after == {SLOT_W{1'b0}});

  assign seq_fwd_half = seq_fwd_start ? fh : seq_fwd_half_q;
  assign seq_fwd_set = seq_fwd_start ? seq_set_q[fh] : seq_fwd_set_q;
  assign seq_fwd_pos = seq_fwd_start ? (seq_first_q[fh] ? POS_ORIGIN : POS_WARM) : seq_fwd_pos_q;
  assign seq_fwd_first = seq_fwd_start;
  assign seq_fwd_llr = (seq_fwd_after < {1'b0, seq_fwd_cnt});
  assign seq_fwd_read_first = (seq_fwd_after == {1'b0, seq_fwd_cnt - COUNT_ONE});
  assign seq_fwd_count = seq_fwd_cnt;
  assign seq_fwd_index = seq_fwd_cnt[OUS_DET_STEP_AW-1:0] - COUNT_ONE[OUS_DET_STEP_AW-1:0] -
      seq_fwd_after[OUS_DET_STEP_AW-1:0];
  assign seq_fwd_row = seq_fwd_index[OUS_DET_STEP_AW-1:PAIR_W];
  assign seq_fwd_pair = seq_fwd_index[PAIR_W-1:0];
  assign seq_fwd_row_end = (seq_fwd_pair == PAIR_LAST) || seq_fwd_last_slot;
  assign seq_fwd_keep_hi = !(seq_fwd_pad && seq_fwd_last_slot);
  assign seq_fwd_free = seq_fwd_valid && seq_fwd_last_slot;

  assign seq_fwd_zero[0] = seq_fwd_blank || (seq_fwd_edge && seq_fwd_start);
  assign seq_fwd_zero[1] = seq_fwd_blank || (seq_fwd_edge && seq_fwd_start) ||
      (seq_fwd_pad && seq_fwd_last_slot);

  // Output buffer entry of a starting forward pass
  assign seq_ob_len = seq_len_q[fh];
  assign seq_ob_tail = seq_tail_q[fh];
  assign seq_ob_last = seq_last_q[fh];
  assign seq_ob_zero = seq_zero_q[fh];
  assign seq_ob_set = seq_set_q[fh];

  // The forward pass may start once span / 2 + 1 - warm-up cycles have passed
  // since the backward start, so that its first LIFO read comes after the last
  // write. The counter starts one lower because it is first seen a cycle on.
  assign seq_bwd_warm = seq_first_q[bh] ? {SLOT_W{1'b0}} : SLOT_WARM;
  assign seq_hand_new = (seq_bwd_slots > seq_bwd_warm) ? seq_bwd_slots - seq_bwd_warm :
      {SLOT_W{1'b0}};
  assign seq_read_wait_new = seq_fwd_new_warm + READ_WAIT;

  // Window queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q     <= {HALVES{1'b0}};
      seq_closed_q    <= {HALVES{1'b0}};
      seq_bwd_q       <= {HALVES{1'b0}};
      seq_fwd_q       <= {HALVES{1'b0}};
      seq_open_q      <= 1'b0;
      seq_open_half_q <= 1'b0;
      seq_alloc_q     <= 1'b0;
      seq_bwd_next_q  <= 1'b0;
      seq_fwd_next_q  <= 1'b0;
      seq_first_q     <= {HALVES{1'b0}};
      seq_set_q       <= {HALVES{1'b0}};
      seq_zero_q      <= {HALVES{1'b0}};
      seq_pad_q       <= {HALVES{1'b0}};
      seq_last_q      <= {HALVES{1'b0}};
      for (h = 0; h < HALVES; h = h + 1) begin
        seq_len_q[h]  <= {OUS_DET_LEN_W{1'b0}};
        seq_span_q[h] <= {OUS_DET_SPAN_W{1'b0}};
        seq_tail_q[h] <= {OUS_DET_KEEP_CNT_W{1'b0}};
      end
    end else begin
      // Open takes the next half, cancel gives the open half back
      if (win_open) begin
        seq_open_q      <= !win_close && !win_cancel;
        seq_open_half_q <= seq_alloc_q;
        seq_alloc_q     <= win_cancel ? seq_alloc_q : !seq_alloc_q;
      end else if (win_close) begin
        seq_open_q <= 1'b0;
      end else if (win_cancel) begin
        seq_open_q  <= 1'b0;
        seq_alloc_q <= seq_open_half_q;
      end

      if (seq_bwd_start) begin
        seq_bwd_next_q <= !bh;
      end
      if (seq_fwd_start) begin
        seq_fwd_next_q <= !fh;
      end

      for (h = 0; h < HALVES; h = h + 1) begin
        if (win_open && (seq_alloc_q == h[0])) begin
          seq_valid_q[h]  <= !win_cancel;
          seq_closed_q[h] <= 1'b0;
          seq_first_q[h]  <= win_first;
          seq_set_q[h]    <= win_set;
          seq_zero_q[h]   <= win_zero;
        end
        if (win_close && (seq_close_half == h[0])) begin
          seq_closed_q[h] <= 1'b1;
          seq_len_q[h]    <= win_len;
          seq_span_q[h]   <= win_span;
          seq_pad_q[h]    <= win_pad;
          seq_last_q[h]   <= win_last;
          seq_tail_q[h]   <= win_tail;
        end
        if (win_cancel && !win_open && (seq_open_half_q == h[0])) begin
          seq_valid_q[h] <= 1'b0;
        end
        if (seq_bwd_start && (bh == h[0])) begin
          seq_bwd_q[h] <= 1'b1;
        end
        if (seq_fwd_start && (fh == h[0])) begin
          seq_fwd_q[h] <= 1'b1;
        end
        if (seq_fwd_free && (seq_fwd_half == h[0])) begin
          seq_valid_q[h]  <= 1'b0;
          seq_closed_q[h] <= 1'b0;
          seq_bwd_q[h]    <= 1'b0;
          seq_fwd_q[h]    <= 1'b0;
        end
      end
    end
  end

  // Passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bwd_left_q  <= {SLOT_W{1'b0}};
      seq_bwd_half_q  <= 1'b0;
      seq_bwd_pos_q   <= {POS_W{1'b0}};
      seq_bwd_count_q <= {COUNT_W{1'b0}};
      seq_bwd_edge_q  <= 1'b0;
      seq_bwd_blank_q <= 1'b0;
      seq_bwd_set_q   <= 1'b0;
      seq_fwd_left_q  <= {SLOT_W{1'b0}};
      seq_fwd_half_q  <= 1'b0;
      seq_fwd_pos_q   <= {POS_W{1'b0}};
      seq_fwd_count_q <= {COUNT_W{1'b0}};
      seq_fwd_edge_q  <= 1'b0;
      seq_fwd_blank_q <= 1'b0;
      seq_fwd_pad_q   <= 1'b0;
      seq_fwd_set_q   <= 1'b0;
      seq_hand_q      <= {WAIT_W{1'b0}};
      seq_read_wait_q <= {WAIT_W{1'b0}};
    end else begin
      if (seq_bwd_valid) begin
        seq_bwd_left_q  <= seq_bwd_after;
        seq_bwd_half_q  <= seq_bwd_half;
        seq_bwd_pos_q   <= seq_bwd_pos - POS_STEP;
        seq_bwd_count_q <= seq_bwd_cnt;
        seq_bwd_edge_q  <= seq_bwd_edge;
        seq_bwd_blank_q <= seq_bwd_blank;
        seq_bwd_set_q   <= seq_bwd_set;
      end

      if (seq_fwd_valid) begin
        seq_fwd_left_q  <= seq_fwd_after;
        seq_fwd_half_q  <= seq_fwd_half;
        seq_fwd_pos_q   <= seq_fwd_pos + POS_STEP;
        seq_fwd_count_q <= seq_fwd_cnt;
        seq_fwd_edge_q  <= seq_fwd_edge;
        seq_fwd_blank_q <= seq_fwd_blank;
        seq_fwd_pad_q   <= seq_fwd_pad;
        seq_fwd_set_q   <= seq_fwd_set;
      end

      if (seq_bwd_start) begin
        seq_hand_q <= seq_hand_new;
      end else if (seq_hand_q != {WAIT_W{1'b0}}) begin
        seq_hand_q <= seq_hand_q - WAIT_ONE;
      end

      if (seq_fwd_start) begin
        seq_read_wait_q <= seq_read_wait_new;
      end else if (seq_read_wait_q != {WAIT_W{1'b0}}) begin
        seq_read_wait_q <= seq_read_wait_q - WAIT_ONE;
      end
    end
  end

endmodule
