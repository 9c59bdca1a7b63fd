// Input unit: skid buffer, issue resources, order entries and window strobes
module ous_det_in_chk (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    in_cap_we,
    in_cap_ofs,
    in_win_open,
    in_win_close,
    in_win_len,
    in_win_span,
    in_win_pad,
    in_win_last,
    in_win_tail,
    in_win_cancel,
    eng_take,
    ctl_sec_grant,
    ord_valid,
    out_ord_pop,
    skid_count_q,
    skid_ready_q,
    sec_start_q,
    issue,
    need_engine,
    need_slot,
    eng_alloc,
    ord_push,
    ord_entry,
    ord_count
);

  // The shared includes name every width of the detector, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = OUS_DET_LANES;
  localparam integer ENGINES = OUS_DET_ENGINES;
  localparam integer OFS_W = OUS_DET_BUF_AW;
  localparam integer LEN_W = OUS_DET_LEN_W;
  localparam integer SPAN_W = OUS_DET_SPAN_W;
  localparam integer CNT_W = OUS_DET_KEEP_CNT_W;
  localparam integer PHASE_W = OUS_DET_ROW_AW;
  localparam integer TALLY_W = 32;
  localparam [OUS_DET_ORDER_AW:0] ORD_FULL = OUS_DET_ORDER_DEPTH[OUS_DET_ORDER_AW:0];

  input logic clk;
  // The reset only clears the models and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic [ENGINES-1:0] in_cap_we;
  input logic [ENGINES*OFS_W-1:0] in_cap_ofs;
  input logic [ENGINES-1:0] in_win_open;
  input logic [ENGINES-1:0] in_win_close;
  input logic [ENGINES*LEN_W-1:0] in_win_len;
  input logic [ENGINES*SPAN_W-1:0] in_win_span;
  input logic [ENGINES-1:0] in_win_pad;
  input logic [ENGINES-1:0] in_win_last;
  input logic [ENGINES*CNT_W-1:0] in_win_tail;
  input logic [ENGINES-1:0] in_win_cancel;
  input logic [ENGINES-1:0] eng_take;
  input logic ctl_sec_grant;
  input logic ord_valid;
  input logic out_ord_pop;
  input logic [1:0] skid_count_q;
  input logic skid_ready_q;
  input logic sec_start_q;
  input logic issue;
  input logic need_engine;
  input logic need_slot;
  input logic [ENGINES-1:0] eng_alloc;
  input logic ord_push;
  input logic [OUS_DET_ORD_W-1:0] ord_entry;
  input logic [OUS_DET_ORDER_AW:0] ord_count;

  wire  accept = s_axis_tvalid && s_axis_tready;

  // First cycle after reset
  logic after_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b1;
    else after_reset <= 1'b0;
  end

  // Entries expected from the beats at the port: every TLAST beat and every
  // beat on a 16-beat boundary of its sector, which starts a window
  logic [PHASE_W-1:0] port_phase;
  logic [TALLY_W-1:0] expect_entries;
  logic [TALLY_W-1:0] expect_ends;
  logic [TALLY_W-1:0] pushed_entries;
  logic [TALLY_W-1:0] pushed_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_phase     <= '0;
      expect_entries <= '0;
      expect_ends    <= '0;
      pushed_entries <= '0;
      pushed_ends    <= '0;
    end else begin
      if (accept) begin
        port_phase <= s_axis_tlast ? '0 : port_phase + 1'b1;
        expect_entries <= expect_entries + TALLY_W'(s_axis_tlast || (port_phase == '0));
        expect_ends <= expect_ends + TALLY_W'(s_axis_tlast);
      end
      if (ord_push) begin
        pushed_entries <= pushed_entries + 1'b1;
        pushed_ends    <= pushed_ends + TALLY_W'(ord_entry[OUS_DET_ORD_END]);
      end
    end
  end

  // Windows opened, closed and cancelled per engine. A window entry is
  // pushed in the cycle its strobes are decided, so it is counted a cycle
  // later to line up with them.
  logic [ENGINES-1:0] open_model;
  logic win_push_q;
  logic [TALLY_W-1:0] opened;
  logic [TALLY_W-1:0] cancelled;
  logic [TALLY_W-1:0] started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_model <= '0;
      win_push_q <= 1'b0;
      opened     <= '0;
      cancelled  <= '0;
      started    <= '0;
    end else begin
      open_model <= (open_model | in_win_open) & ~in_win_close & ~in_win_cancel;
      win_push_q <= ord_push && ord_entry[0];
      opened     <= opened + TALLY_W'($countones(in_win_open));
      cancelled  <= cancelled + TALLY_W'($countones(in_win_cancel));
      started    <= started + TALLY_W'(win_push_q);
    end
  end

  // Skid buffer and TREADY
  a_ready_reset :
  assert property (@(posedge clk) rst_n === 1'b1 && after_reset |-> !s_axis_tready);

  a_ready_register :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axis_tready == skid_ready_q && (after_reset || skid_ready_q == (skid_count_q != 2'd2)));

  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      skid_count_q <= 2'd2 && !(accept && skid_count_q == 2'd2));

  a_issue_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) issue |-> skid_count_q != 2'd0);

  // No issue without its resources
  a_issue_engine :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) issue && need_engine |-> $onehot(
      eng_alloc
  ) && (eng_alloc & eng_take & ~in_win_open) == eng_alloc);

  a_issue_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      issue && need_slot |-> ord_count != ORD_FULL);

  a_issue_grant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      issue && sec_start_q |-> ctl_sec_grant);

  // Order FIFO
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ord_push |-> ord_count != ORD_FULL);

  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_ord_pop |-> ord_valid);

  a_order_entries :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pushed_entries <= expect_entries && expect_entries - pushed_entries <= TALLY_W'(skid_count_q));

  a_order_ends :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pushed_ends <= expect_ends && expect_ends - pushed_ends <= TALLY_W'(skid_count_q));

  // A window opened for its history is either started or cancelled
  a_window_balance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      opened >= cancelled + started && opened - cancelled - started <= 1);

  a_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(in_win_open));

  a_two_closes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $countones(
      in_win_close | in_win_cancel
  ) <= 2);

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_eng
      wire [ LEN_W-1:0] len = in_win_len[e*LEN_W+:LEN_W];
      wire [SPAN_W-1:0] span = in_win_span[e*SPAN_W+:SPAN_W];
      wire [  SPAN_W:0] used = {1'b0, len} + {{SPAN_W{1'b0}}, in_win_pad[e]};

      a_open_free :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          in_win_open[e] |-> !open_model[e] && $past(
          eng_take[e]
      ) && !$past(
          in_win_open[e]
      ));

      a_close_open :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          in_win_close[e] |-> (open_model[e] || in_win_open[e]) && !in_win_cancel[e]);

      a_cancel_open :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          in_win_cancel[e] |-> open_model[e] && !in_win_open[e] && !in_cap_we[e]);

      a_capture_open :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          in_cap_we[e] |-> (open_model[e] || in_win_open[e]) &&
          in_cap_ofs[e*OFS_W+:OFS_W] < OFS_W'(OUS_DET_BUF_BEATS));

      a_open_captures :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_win_open[e] |-> in_cap_we[e]);

      a_descriptor :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          in_win_close[e] |-> int'(len) >= 1 && int'(len) <= OUS_DET_WIN && !span[0] &&
          {1'b0, span} >= used && int'(span) <= OUS_DET_WIN + OUS_DET_WARM &&
          (in_win_last[e] ? {1'b0, span} == used : int'(len) == OUS_DET_WIN) &&
          int'(in_win_tail[e*CNT_W+:CNT_W]) <= LANES);
    end
  endgenerate

endmodule

bind ous_det_in ous_det_in_chk u_in_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .in_cap_we    (in_cap_we),
    .in_cap_ofs   (in_cap_ofs),
    .in_win_open  (in_win_open),
    .in_win_close (in_win_close),
    .in_win_len   (in_win_len),
    .in_win_span  (in_win_span),
    .in_win_pad   (in_win_pad),
    .in_win_last  (in_win_last),
    .in_win_tail  (in_win_tail),
    .in_win_cancel(in_win_cancel),
    .eng_take     (eng_take),
    .ctl_sec_grant(ctl_sec_grant),
    .ord_valid    (ord_valid),
    .out_ord_pop  (out_ord_pop),
    .skid_count_q (skid_count_q),
    .skid_ready_q (skid_ready_q),
    .sec_start_q  (sec_start_q),
    .issue        (issue),
    .need_engine  (need_engine),
    .need_slot    (need_slot),
    .eng_alloc    (eng_alloc),
    .ord_push     (ord_push),
    .ord_entry    (ord_entry),
    .ord_count    (ord_count)
);
