// Detector engine: LIFO order, pass interlocks, capture halves and window queue
module ous_det_eng_chk (
    clk,
    rst_n,
    cap_we,
    win_open,
    win_close,
    win_cancel,
    eng_take,
    eng_ob_valid,
    eng_ob_rows,
    eng_ob_len,
    out_ob_pop,
    out_ob_release,
    seq_valid,
    seq_closed,
    seq_bwd,
    seq_fwd,
    seq_open,
    seq_open_half,
    seq_alloc,
    seq_cap_half,
    seq_bwd_start,
    seq_fwd_start,
    seq_ob_len,
    seq_bwd_valid,
    seq_bwd_half,
    seq_fwd_valid,
    seq_fwd_half,
    lifo_wr_en,
    lifo_wr_down,
    lifo_wr_addr,
    lifo_wr_data,
    lifo_rd_en,
    lifo_rd_down,
    lifo_rd_addr,
    lifo_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALVES = 2;
  localparam integer ENTRIES = 1 << OUS_DET_STEP_AW;
  localparam integer WORD_W = OUS_DET_STATES * OUS_DET_SM_W;
  localparam integer ROW_CNT_W = OUS_DET_ROW_AW + 1;
  localparam integer NUM_W = 16;

  input logic clk;
  // The reset only disables the assertions and clears the models
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic cap_we;
  input logic win_open;
  input logic win_close;
  input logic win_cancel;
  input logic eng_take;
  input logic eng_ob_valid;
  input logic [ROW_CNT_W-1:0] eng_ob_rows;
  input logic [OUS_DET_LEN_W-1:0] eng_ob_len;
  input logic out_ob_pop;
  input logic out_ob_release;
  input logic [HALVES-1:0] seq_valid;
  input logic [HALVES-1:0] seq_closed;
  input logic [HALVES-1:0] seq_bwd;
  input logic [HALVES-1:0] seq_fwd;
  input logic seq_open;
  input logic seq_open_half;
  input logic seq_alloc;
  input logic seq_cap_half;
  input logic seq_bwd_start;
  input logic seq_fwd_start;
  input logic [OUS_DET_LEN_W-1:0] seq_ob_len;
  input logic seq_bwd_valid;
  input logic seq_bwd_half;
  input logic seq_fwd_valid;
  input logic seq_fwd_half;
  input logic lifo_wr_en;
  input logic lifo_wr_down;
  input logic [OUS_DET_STEP_AW-1:0] lifo_wr_addr;
  input logic [WORD_W-1:0] lifo_wr_data;
  input logic lifo_rd_en;
  input logic lifo_rd_down;
  input logic [OUS_DET_STEP_AW-1:0] lifo_rd_addr;
  input logic [WORD_W-1:0] lifo_rd_data;

  // The metric bounds of the modulo recursions need four bits of headroom
  initial begin
    a_sm_width :
    assert (OUS_DET_SM_W >= OUS_DET_BM_W + 4)
    else
      $error(
          "state metrics of %0d bits are too narrow for %0d-bit branch metrics",
          OUS_DET_SM_W,
          OUS_DET_BM_W
      );
  end

  // LIFO model: an entry is unread from its write to its read, and each
  // direction is a stack of its own
  logic [ENTRIES-1:0] unread;
  logic [WORD_W-1:0] stack[HALVES][ENTRIES];
  logic [OUS_DET_STEP_AW:0] depth[HALVES];
  logic [WORD_W-1:0] expect_data;
  logic expect_valid;

  wire rd_hits_wr = lifo_rd_en && lifo_wr_en && (lifo_rd_addr == lifo_wr_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread <= '0;
      depth[0] <= '0;
      depth[1] <= '0;
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= lifo_rd_en;
      if (lifo_rd_en) begin
        unread[lifo_rd_addr] <= 1'b0;
        expect_data <= stack[lifo_rd_down][depth[lifo_rd_down]-1];
        depth[lifo_rd_down] <= depth[lifo_rd_down] - 1'b1;
      end
      if (lifo_wr_en) begin
        unread[lifo_wr_addr] <= 1'b1;
        stack[lifo_wr_down][depth[lifo_wr_down][OUS_DET_STEP_AW-1:0]] <= lifo_wr_data;
        depth[lifo_wr_down] <= depth[lifo_wr_down] + 1'b1;
      end
    end
  end

  a_lifo_write_after_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lifo_wr_en |-> !unread[lifo_wr_addr] || rd_hits_wr);

  a_lifo_read_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) lifo_rd_en |-> unread[lifo_rd_addr]);

  a_lifo_directions :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lifo_rd_en && lifo_wr_en |-> lifo_rd_down != lifo_wr_down);

  a_lifo_stack :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      expect_valid |-> lifo_rd_data == expect_data);

  // Pass interlocks

  a_fwd_after_bwd :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_fwd_start |-> seq_bwd[seq_fwd_half] && !seq_fwd[seq_fwd_half]);

  a_bwd_closed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_bwd_start |-> seq_closed[seq_bwd_half] && !seq_bwd[seq_bwd_half]);

  a_reads_valid_half :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (seq_bwd_valid |-> seq_valid[seq_bwd_half]) and (seq_fwd_valid |-> seq_valid[seq_fwd_half]));

  // Captures go only to the half of the open window, or of the one opening
  a_cap_open_half :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cap_we |-> (win_open ? !seq_valid[seq_alloc] && seq_cap_half == seq_alloc :
      seq_open && seq_cap_half == seq_open_half && !seq_closed[seq_open_half] &&
      !seq_bwd[seq_open_half]));

  a_open_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) win_open |-> $past(eng_take));

  a_close_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (win_close || win_cancel) && !win_open |-> seq_open);

  a_close_cancel :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(win_close && win_cancel));

  // Window queue: one open window at most, states in order, passes in
  // the order the windows were opened
  a_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_open |-> seq_valid[seq_open_half] && !seq_closed[seq_open_half]);

  a_states :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ((seq_fwd & ~seq_bwd) == '0) && ((seq_bwd & ~seq_closed) == '0) &&
      ((seq_closed & ~seq_valid) == '0));

  a_open_behind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seq_open |-> seq_open_half != seq_alloc);

  logic [NUM_W-1:0] opened;
  logic [NUM_W-1:0] bwd_count;
  logic [NUM_W-1:0] fwd_count;
  logic [NUM_W-1:0] number[HALVES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= '0;
      bwd_count <= '0;
      fwd_count <= '0;
    end else begin
      if (win_open && !win_cancel) begin
        number[seq_alloc] <= opened;
        opened <= opened + 1'b1;
      end else if (win_cancel && !win_open) begin
        opened <= opened - 1'b1;
      end
      if (seq_bwd_start) bwd_count <= bwd_count + 1'b1;
      if (seq_fwd_start) fwd_count <= fwd_count + 1'b1;
    end
  end

  a_bwd_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_bwd_start |-> number[seq_bwd_half] == bwd_count);

  a_fwd_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      seq_fwd_start |-> number[seq_fwd_half] == fwd_count);

  // Output buffer: two windows at most, the oldest shown, rows never run
  // ahead of the window, pops never ahead of rows
  logic [1:0] held;
  logic [OUS_DET_LEN_W-1:0] held_len[2];
  logic [ROW_CNT_W-1:0] popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= '0;
      popped <= '0;
    end else begin
      held <= held + 2'(seq_fwd_start) - 2'(out_ob_release);
      if (out_ob_release) held_len[0] <= held_len[1];
      if (seq_fwd_start) begin
        if (held == 2'd0 || (held == 2'd1 && out_ob_release)) held_len[0] <= seq_ob_len;
        else held_len[1] <= seq_ob_len;
      end
      if (out_ob_release) popped <= '0;
      else if (out_ob_pop) popped <= popped + 1'b1;
    end
  end

  a_fwd_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seq_fwd_start |-> held != 2'd2);

  a_release_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_ob_release |-> held != 2'd0);

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) eng_ob_valid == (held != 2'd0));

  a_head_oldest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      eng_ob_valid |-> eng_ob_len == held_len[0]);

  a_rows_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      eng_ob_valid |-> int'(eng_ob_rows) <= (int'(eng_ob_len) + OUS_DET_LANES - 1) / OUS_DET_LANES);

  a_pop_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_ob_pop |-> eng_ob_valid && popped < eng_ob_rows);

  c_two_held :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) held == 2'd2);

  c_two_windows :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) seq_valid == 2'b11 && seq_open);

  c_lifo_overlap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) lifo_rd_en && lifo_wr_en);

endmodule

bind ous_det_eng ous_det_eng_chk u_eng_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cap_we        (cap_we),
    .win_open      (win_open),
    .win_close     (win_close),
    .win_cancel    (win_cancel),
    .eng_take      (eng_take),
    .eng_ob_valid  (eng_ob_valid),
    .eng_ob_rows   (eng_ob_rows),
    .eng_ob_len    (eng_ob_len),
    .out_ob_pop    (out_ob_pop),
    .out_ob_release(out_ob_release),
    .seq_valid     (u_seq.seq_valid_q),
    .seq_closed    (u_seq.seq_closed_q),
    .seq_bwd       (u_seq.seq_bwd_q),
    .seq_fwd       (u_seq.seq_fwd_q),
    .seq_open      (u_seq.seq_open_q),
    .seq_open_half (u_seq.seq_open_half_q),
    .seq_alloc     (u_seq.seq_alloc_q),
    .seq_cap_half  (u_seq.seq_cap_half),
    .seq_bwd_start (u_seq.seq_bwd_start),
    .seq_fwd_start (u_seq.seq_fwd_start),
    .seq_ob_len    (u_seq.seq_ob_len),
    .seq_bwd_valid (u_seq.seq_bwd_valid),
    .seq_bwd_half  (u_seq.seq_bwd_half),
    .seq_fwd_valid (u_seq.seq_fwd_valid),
    .seq_fwd_half  (u_seq.seq_fwd_half),
    .lifo_wr_en    (u_lifo.lifo_wr_en),
    .lifo_wr_down  (u_lifo.lifo_wr_down),
    .lifo_wr_addr  (u_lifo.lifo_wr_addr),
    .lifo_wr_data  (u_lifo.lifo_wr_data),
    .lifo_rd_en    (u_lifo.lifo_rd_en),
    .lifo_rd_down  (u_lifo.lifo_rd_down),
    .lifo_rd_addr  (u_lifo.lifo_rd_addr),
    .lifo_rd_data  (u_lifo.lifo_rd_data)
);
