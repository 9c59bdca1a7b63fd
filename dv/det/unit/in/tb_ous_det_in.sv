// Unit testbench of the detector's input unit
`timescale 1ns / 1ps

module tb_ous_det_in;

  /* verilator lint_off UNUSEDPARAM */
  `include "ous_det_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Engines = OUS_DET_ENGINES;
  localparam int BeatW = OUS_DET_LANES * OUS_DET_Z_W;
  localparam int KeepW = OUS_DET_LANES;
  localparam int FullKeep = 2 ** OUS_DET_LANES - 1;
  localparam int Span = OUS_DET_WIN + OUS_DET_WARM;
  localparam int LastNeeded = OUS_DET_WIN_BEATS + OUS_DET_WARM_BEATS - 1;
  localparam int SkidBeats = 2;

  // An engine frees a full window's half 146 cycles after it sees the
  // close, from the engine schedule at full rate
  localparam int FreeAfterClose = 145;

  // Order FIFO entry, from the unit contracts
  localparam int OrdW = 36;
  localparam int OrdWin = 0;
  localparam int OrdEngine = 1;
  localparam int OrdEnd = 4;
  localparam int OrdTail = 5;
  localparam int OrdInBad = 9;
  localparam int OrdFrame = 10;
  localparam int OrdZero = 11;
  localparam int OrdFirst = 12;
  localparam int OrdProf = 13;
  localparam int OrdSet = 17;
  localparam int OrdCount = 18;
  localparam int OrdSetUse = 34;

  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BeatW-1:0] s_axis_tdata;
  logic [OUS_DET_TUSER_W-1:0] s_axis_tuser;
  logic [KeepW-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [OUS_DET_TDEST_W-1:0] s_axis_tdest;
  logic [BeatW-1:0] in_cap_data;
  logic [Engines-1:0] in_cap_we;
  logic [Engines*OUS_DET_BUF_AW-1:0] in_cap_ofs;
  logic [Engines-1:0] in_win_open;
  logic in_win_first;
  logic in_win_set;
  logic in_win_zero;
  logic [Engines-1:0] in_win_close;
  logic [Engines*OUS_DET_LEN_W-1:0] in_win_len;
  logic [Engines*OUS_DET_SPAN_W-1:0] in_win_span;
  logic [Engines-1:0] in_win_pad;
  logic [Engines-1:0] in_win_last;
  logic [Engines*OUS_DET_KEEP_CNT_W-1:0] in_win_tail;
  logic [Engines-1:0] in_win_cancel;
  logic [Engines-1:0] eng_take;
  logic in_sec_req;
  logic [OUS_DET_TDEST_W-1:0] in_sec_prof;
  logic ctl_sec_grant;
  logic ctl_sec_set;
  logic ctl_sec_zero;
  logic in_sec_take;
  logic in_frame_err;
  logic ord_valid;
  logic [OrdW-1:0] ord_data;
  logic out_ord_pop;

  ous_det_in dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .in_cap_data  (in_cap_data),
      .in_cap_we    (in_cap_we),
      .in_cap_ofs   (in_cap_ofs),
      .in_win_open  (in_win_open),
      .in_win_first (in_win_first),
      .in_win_set   (in_win_set),
      .in_win_zero  (in_win_zero),
      .in_win_close (in_win_close),
      .in_win_len   (in_win_len),
      .in_win_span  (in_win_span),
      .in_win_pad   (in_win_pad),
      .in_win_last  (in_win_last),
      .in_win_tail  (in_win_tail),
      .in_win_cancel(in_win_cancel),
      .eng_take     (eng_take),
      .in_sec_req   (in_sec_req),
      .in_sec_prof  (in_sec_prof),
      .ctl_sec_grant(ctl_sec_grant),
      .ctl_sec_set  (ctl_sec_set),
      .ctl_sec_zero (ctl_sec_zero),
      .in_sec_take  (in_sec_take),
      .in_frame_err (in_frame_err),
      .ord_valid    (ord_valid),
      .ord_data     (ord_data),
      .out_ord_pop  (out_ord_pop)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  string test_name;
  int errors;
  longint cycle;
  bit running;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Knobs
  int valid_pct;
  int take_pct;
  int hold_min;
  int hold_max;
  int grant_pct;
  int invalid_pct;
  int pop_pct;
  int pop_stall_pct;
  int pop_stall_max;
  int malformed_pct;

  // Counts for the closing lines
  int n_sectors;
  int n_beats;
  int n_windows;
  int n_cancels;
  int n_entries;
  int n_frame;
  int n_full_waits;
  int n_engine_waits;
  int n_grant_waits;
  int n_resets;
  int n_double_close;
  int n_ready_low;
  int n_no_open;

  // Stream source
  typedef struct {
    logic [BeatW-1:0] data;
    logic [KeepW-1:0] keep;
    bit last;
    bit bad;
    logic [OUS_DET_TDEST_W-1:0] dest;
    longint taken;
  } beat_t;

  beat_t source[$];
  beat_t skid  [$];

  function automatic int sector_beats(int n, bit tail_full);
    if (n % OUS_DET_LANES != 0) return n / OUS_DET_LANES + 1;
    if (n > 0 && tail_full) return n / OUS_DET_LANES;
    return n / OUS_DET_LANES + 1;
  endfunction

  // One sector of n bauds, optionally with a malformed beat
  task automatic add_sector(int n, bit tail_full = 1'b0, int bad_beat = -1,
                            logic [KeepW-1:0] bad_keep = '0);
    int beats = sector_beats(n, tail_full);
    logic [OUS_DET_TDEST_W-1:0] dest = OUS_DET_TDEST_W'($urandom);
    for (int b = 0; b < beats; b++) begin
      beat_t x;
      int r = n - OUS_DET_LANES * b;
      x.data = {$urandom, $urandom};
      x.last = (b == beats - 1);
      x.keep = x.last ? KeepW'((1 << r) - 1) : KeepW'(FullKeep);
      if (b == bad_beat) x.keep = bad_keep;
      x.bad   = 1'($urandom);
      x.dest  = (b == 0) ? dest : OUS_DET_TDEST_W'($urandom);
      x.taken = -1;
      source.push_back(x);
    end
  endtask

  // Every sector shape of the contract, and the frame errors
  task automatic add_shapes();
    int lengths[] = '{0, 1, 7, 8, 9, 127, 128, 129, 136, 255, 256, 4384, 4096, 4095};
    foreach (lengths[i]) begin
      add_sector(lengths[i], 1'b0);
      add_sector(lengths[i], 1'b1);
    end
    for (int j = 1; j <= 3; j++) begin
      for (int b = -OUS_DET_PRE_BEATS; b < 4; b++) begin
        for (int r = 0; r <= OUS_DET_LANES; r++) begin
          int n = OUS_DET_WIN * j + OUS_DET_LANES * b + r;
          add_sector(n, r == OUS_DET_LANES);
        end
      end
    end
    add_sector(300, 1'b0, 3, '0);
    add_sector(300, 1'b0, 16, 8'h7F);
    add_sector(300, 1'b0, 37, 8'b0000_1011);
    add_sector(300, 1'b0, 37, 8'b1111_1110);
    add_sector(5, 1'b0, 0, 8'b1000_0001);
    add_sector(0, 1'b0, 0, 8'b0100_0000);
    add_sector(136, 1'b0, 16, 8'hFF);
  endtask

  function automatic logic [KeepW-1:0] keep_with_hole();
    logic [KeepW-1:0] k;
    do k = KeepW'($urandom); while ((k & (k + 1'b1)) == '0);
    return k;
  endfunction

  task automatic add_random_sector();
    int roll = $urandom_range(99);
    int n;
    bit tail_full = 1'($urandom);
    if (roll < 10) n = $urandom_range(OUS_DET_LANES * 4);
    else if (roll < 35) n = $urandom_range(Span + OUS_DET_WIN);
    else if (roll < 60) begin
      int j = 1 + $urandom_range(6);
      n = OUS_DET_WIN * j - OUS_DET_LANES * OUS_DET_PRE_BEATS + $urandom_range(OUS_DET_LANES * 9);
    end else if (roll < 80) n = $urandom_range(8 * OUS_DET_WIN);
    else n = $urandom_range(40 * OUS_DET_WIN);
    if ($urandom_range(99) < malformed_pct && n > 0) begin
      int beats = sector_beats(n, tail_full);
      if (beats > 1 && $urandom_range(1))
        add_sector(n, tail_full, $urandom_range(beats - 2), KeepW'($urandom));
      else add_sector(n, tail_full, beats - 1, keep_with_hole());
    end else add_sector(n, tail_full);
  endtask

  // Engines as the input unit sees them: a half is held from the open to
  // some cycles after the close, and freed at once by a cancel
  logic [Engines-1:0] take_q;
  bit take_mask;
  int halves[Engines];
  bit opened[Engines];
  longint free_at[Engines][$];

  assign eng_take = take_mask ? take_q & ~in_win_open : take_q;

  // Control unit: grant, set and zero follow the request combinationally
  logic grant_q;
  logic set_q;
  logic [OUS_DET_PROFILES-1:0] invalid_q;

  assign ctl_sec_zero  = invalid_q[in_sec_prof];
  assign ctl_sec_set   = set_q;
  assign ctl_sec_grant = in_sec_req && (ctl_sec_zero || grant_q);

  // Reference of the unit: the sector of the skid head
  int sec_beat;
  bit sec_first;
  bit sec_set;
  bit sec_zero;
  bit sec_frame;
  logic [OUS_DET_TDEST_W-1:0] sec_prof;
  bit after_reset;
  int engine_of[int];
  int last_engine;
  int open_list[$];

  // Order FIFO as pushed and popped
  typedef struct {
    logic [OrdW-1:0] data;
    bit full_check;
    bit no_engine;
    longint pushed;
  } ord_t;
  ord_t ord_expect[$];
  int ord_count;

  // Values of the cycle before, for the checks at the next edge
  logic [Engines-1:0] take_prev;
  logic [Engines-1:0] open_prev;
  bit set_prev;
  bit zero_prev;
  bit sec_take_prev;
  bit may_issue;
  bit must_issue;
  bit pop_prev;
  int n_pop_pairs;
  longint reset_cycle;
  bit in_reset;

  function automatic int taken_bauds(beat_t x);
    int k = 0;
    if (!x.last) return OUS_DET_LANES;
    while (k < OUS_DET_LANES && x.keep[k]) k++;
    return k;
  endfunction

  function automatic bit malformed(beat_t x);
    if (!x.last) return x.keep != KeepW'(FullKeep);
    return (x.keep & (x.keep + 1'b1)) != '0;
  endfunction

  function automatic int window_start(int j);
    return (j == 0) ? 0 : OUS_DET_WIN_BEATS * j - OUS_DET_PRE_BEATS;
  endfunction

  // Window that the head beat opens, -1 for none
  function automatic int opens(beat_t x);
    if (sec_beat == 0) return (!x.last || taken_bauds(x) > 0) ? 0 : -1;
    if ((sec_beat + OUS_DET_PRE_BEATS) % OUS_DET_WIN_BEATS == 0)
      return (sec_beat + OUS_DET_PRE_BEATS) / OUS_DET_WIN_BEATS;
    return -1;
  endfunction

  function automatic bit pushes(beat_t x);
    return x.last || (sec_beat % OUS_DET_WIN_BEATS == 0 && taken_bauds(x) > 0);
  endfunction

  // Engines are searched in turn from the one after the last opened
  function automatic int next_engine(logic [Engines-1:0] take);
    for (int i = 1; i <= Engines; i++) begin
      int e = (last_engine + i) % Engines;
      if (take[e]) return e;
    end
    return -1;
  endfunction

  // Issue rule for the head in this cycle. A TLAST beat on a window's
  // opening beat needs no engine. A slot freed by a pop in the same cycle
  // may or may not count.
  task automatic issue_rule();
    beat_t x;
    int j;
    bit engine_ok;
    may_issue  = 1'b0;
    must_issue = 1'b0;
    if (skid.size() == 0 || skid[0].taken >= cycle) return;
    x = skid[0];
    j = opens(x);
    engine_ok = (j < 0) || (x.last && j > 0) || ((eng_take & ~in_win_open) != '0);
    if (sec_beat == 0 && ctl_sec_grant !== 1'b1) begin
      n_grant_waits++;
      return;
    end
    if (!engine_ok) begin
      n_engine_waits++;
      return;
    end
    if (pushes(x) && ord_count >= OUS_DET_ORDER_DEPTH) begin
      n_full_waits++;
      may_issue = (ord_count - int'(out_ord_pop === 1'b1)) < OUS_DET_ORDER_DEPTH;
      return;
    end
    may_issue  = 1'b1;
    must_issue = 1'b1;
  endtask

  function automatic logic [OrdW-1:0] entry(beat_t x, bit win, int engine, int count);
    logic [OrdW-1:0] e = '0;
    e[OrdWin] = win;
    e[OrdEngine+:OUS_DET_ENG_W] = OUS_DET_ENG_W'(engine);
    e[OrdEnd] = x.last;
    if (x.last) begin
      e[OrdTail+:OUS_DET_KEEP_CNT_W] = OUS_DET_KEEP_CNT_W'(taken_bauds(x));
      e[OrdInBad] = x.bad;
      e[OrdFrame] = sec_frame;
      e[OrdZero] = sec_zero;
      e[OrdFirst] = sec_first;
      e[OrdProf+:OUS_DET_TDEST_W] = sec_prof;
      e[OrdSet] = sec_set;
      e[OrdCount+:OUS_DET_COUNT_W] = OUS_DET_COUNT_W'(count);
      e[OrdSetUse] = !sec_zero;
    end
    return e;
  endfunction

  // A window entry carries no sector fields, as its sector is not done,
  // and an entry without a window names no engine
  function automatic logic [OrdW-1:0] ord_mask(ord_t o);
    logic [OrdW-1:0] m = o.full_check ? '1 : '0;
    m[OrdWin] = 1'b1;
    m[OrdEngine+:OUS_DET_ENG_W] = o.no_engine ? '0 : '1;
    m[OrdEnd] = 1'b1;
    m[OrdW-1] = 1'b1;
    return m;
  endfunction

  function automatic string flags(int j, int e);
    return $sformatf("sector %0d beat %0d window %0d engine %0d", n_sectors, sec_beat, j, e);
  endfunction

  // The head beat issued in the cycle before: compare every strobe of
  // this cycle with the specification, then move the reference on
  task automatic check_issue(bit issued);
    beat_t x;
    int k;
    int n;
    int j_new;
    int e_new;
    logic [Engines-1:0] we = '0;
    logic [Engines-1:0] open = '0;
    logic [Engines-1:0] close = '0;
    logic [Engines-1:0] cancel = '0;
    logic [BeatW-1:0] data = '0;
    int still_open[$];

    if (!issued) begin
      if (in_cap_we !== '0 || in_win_open !== '0 || in_win_close !== '0 || in_win_cancel !== '0 ||
          in_frame_err !== 1'b0)
        fail($sformatf(
             "strobes %b %b %b %b frame %b with no beat issued",
             in_cap_we,
             in_win_open,
             in_win_close,
             in_win_cancel,
             in_frame_err
             ));
      return;
    end

    x = skid.pop_front();
    n_beats++;
    k = taken_bauds(x);
    n = OUS_DET_LANES * sec_beat + k;
    for (int i = 0; i < k; i++)
      data[OUS_DET_Z_W*i+:OUS_DET_Z_W] = x.data[OUS_DET_Z_W*i+:OUS_DET_Z_W];

    if (sec_beat == 0) begin
      sec_set   = set_prev;
      sec_zero  = zero_prev;
      sec_prof  = x.dest;
      sec_frame = 1'b0;
      sec_first = after_reset;
      engine_of.delete();
      open_list.delete();
      n_sectors++;
    end
    if (malformed(x)) begin
      sec_frame = 1'b1;
      n_frame++;
    end

    // New window
    j_new = opens(x);
    e_new = -1;
    if (j_new >= 0) begin
      open_check(x, j_new, e_new);
      if (e_new >= 0) begin
        engine_of[j_new] = e_new;
        open_list.push_back(j_new);
        open[e_new] = 1'b1;
        n_windows++;
      end
    end

    // Captures, closes and cancels of the open windows
    foreach (open_list[i]) begin
      int j = open_list[i];
      int e = engine_of[j];
      int s = OUS_DET_WIN * j;
      int ofs = sec_beat - (OUS_DET_WIN_BEATS * j - OUS_DET_PRE_BEATS);
      if (x.last && n <= s) begin
        cancel[e] = 1'b1;
        n_cancels++;
      end else if (x.last || sec_beat == OUS_DET_WIN_BEATS * j + LastNeeded) begin
        int len = x.last ? ((n - s < OUS_DET_WIN) ? n - s : OUS_DET_WIN) : OUS_DET_WIN;
        bit last = x.last && n <= s + OUS_DET_WIN;
        int np = n + n % 2;
        int eb = x.last ? ((np < s + Span) ? np : s + Span) : s + Span;
        bit pad = x.last && (n % 2 == 1) && eb == np;
        close[e] = 1'b1;
        if (in_win_len[OUS_DET_LEN_W*e+:OUS_DET_LEN_W] !== OUS_DET_LEN_W'(len) ||
            in_win_span[OUS_DET_SPAN_W*e+:OUS_DET_SPAN_W] !== OUS_DET_SPAN_W'(eb - s) ||
            in_win_pad[e] !== pad || in_win_last[e] !== last ||
            (last && in_win_tail[OUS_DET_KEEP_CNT_W*e+:OUS_DET_KEEP_CNT_W] !==
             OUS_DET_KEEP_CNT_W'(k)))
          fail($sformatf(
               "%s close: len %0d span %0d pad %0d last %0d tail %0d, expected %0d %0d %0d %0d %0d",
               flags(
                   j, e
               ),
               in_win_len[OUS_DET_LEN_W*e+:OUS_DET_LEN_W],
               in_win_span[OUS_DET_SPAN_W*e+:OUS_DET_SPAN_W],
               in_win_pad[e],
               in_win_last[e],
               in_win_tail[OUS_DET_KEEP_CNT_W*e+:OUS_DET_KEEP_CNT_W],
               len,
               eb - s,
               pad,
               last,
               k
               ));
      end else still_open.push_back(j);
      if (!cancel[e]) begin
        we[e] = 1'b1;
        if (in_cap_ofs[OUS_DET_BUF_AW*e+:OUS_DET_BUF_AW] !== OUS_DET_BUF_AW'(ofs))
          fail($sformatf(
               "%s: offset %0d, expected %0d",
               flags(
                   j, e
               ),
               in_cap_ofs[OUS_DET_BUF_AW*e+:OUS_DET_BUF_AW],
               ofs
               ));
      end
    end
    if ($countones(close) == 2) n_double_close++;
    open_list = still_open;

    if (in_cap_we !== we || in_win_open !== open || in_win_close !== close ||
        in_win_cancel !== cancel)
      fail($sformatf(
           "sector %0d beat %0d: we %b open %b close %b cancel %b, expected %b %b %b %b",
           n_sectors,
           sec_beat,
           in_cap_we,
           in_win_open,
           in_win_close,
           in_win_cancel,
           we,
           open,
           close,
           cancel
           ));
    if (we != '0 && in_cap_data !== data)
      fail($sformatf(
           "sector %0d beat %0d: data %h, expected %h", n_sectors, sec_beat, in_cap_data, data));
    if (open != '0 && (in_win_first !== (j_new == 0) || in_win_set !== sec_set ||
                       in_win_zero !== sec_zero))
      fail($sformatf(
           "sector %0d beat %0d open: first %b set %b zero %b, expected %b %b %b",
           n_sectors,
           sec_beat,
           in_win_first,
           in_win_set,
           in_win_zero,
           j_new == 0,
           sec_set,
           sec_zero
           ));
    if (in_frame_err !== malformed(x))
      fail($sformatf("sector %0d beat %0d: in_frame_err %b", n_sectors, sec_beat, in_frame_err));
    if (sec_take_prev !== (sec_beat == 0))
      fail($sformatf("sector %0d beat %0d: in_sec_take %b", n_sectors, sec_beat, sec_take_prev));

    if (pushes(x)) begin
      ord_t o;
      bit   win = (sec_beat % OUS_DET_WIN_BEATS == 0) && k > 0;
      int   e = win ? engine_of[sec_beat/OUS_DET_WIN_BEATS] : 0;
      o.data = entry(x, win, e, n);
      o.full_check = x.last;
      o.no_engine = !win;
      o.pushed = cycle - 1;
      ord_expect.push_back(o);
      ord_count++;
    end

    if (x.last) begin
      sec_beat = 0;
      after_reset = 1'b0;
      if (open_list.size() != 0) fail("window left open after TLAST");
    end else sec_beat++;
  endtask

  // Window opened by the head beat, on the next engine in turn that can
  // take it. A TLAST beat on a window's opening beat gives that window no
  // baud and opens nothing.
  task automatic open_check(beat_t x, int j, output int e);
    int want = next_engine(take_prev & ~open_prev);
    e = -1;
    if (x.last && j > 0) begin
      n_no_open++;
      return;
    end
    if (want < 0) fail($sformatf("%s: issued with no engine free", flags(j, -1)));
    e = want;
    last_engine = e;
  endtask

  // Engines and the control unit, for the next cycle
  task automatic stubs_step();
    for (int e = 0; e < Engines; e++) begin
      if (in_win_open[e] === 1'b1) begin
        if (take_prev[e] !== 1'b1) fail($sformatf("engine %0d opened without eng_take", e));
        halves[e]--;
        opened[e] = 1'b1;
      end
      if (in_win_cancel[e] === 1'b1) begin
        halves[e]++;
        opened[e] = 1'b0;
      end else if (in_win_close[e] === 1'b1) begin
        opened[e] = 1'b0;
        free_at[e].push_back(cycle + hold_min + $urandom_range(hold_max - hold_min));
      end
      while (free_at[e].size() > 0 && free_at[e][0] <= cycle) begin
        void'(free_at[e].pop_front());
        halves[e]++;
      end
      if (halves[e] < 0) fail($sformatf("engine %0d given a third window", e));
      take_q[e] <= (halves[e] > 0) && !opened[e] && ($urandom_range(99) < take_pct);
    end
    grant_q <= ($urandom_range(99) < grant_pct);
    set_q   <= 1'($urandom);
    if ($urandom_range(99) < 2)
      for (int p = 0; p < OUS_DET_PROFILES; p++) invalid_q[p] <= ($urandom_range(99) < invalid_pct);
  endtask

  // Output unit: pops the order FIFO, with stalls long enough to fill it
  int pop_stall;

  // The output unit pops in the cycle it takes the head, so it can pop every
  // cycle. After a pop we pop again only when an entry already pushed will be
  // at the head in the next cycle.
  task automatic ord_step();
    bit pop_d = 1'b0;
    bit popped = 1'b0;
    bit head_next;
    if (ord_valid === 1'b1) begin
      if (ord_expect.size() == 0 || ord_expect[0].pushed >= cycle)
        fail("order FIFO valid with no entry pushed");
      else if ((ord_data & ord_mask(ord_expect[0])) !== ord_expect[0].data)
        fail($sformatf("order entry %h, expected %h", ord_data, ord_expect[0].data));
    end else if (ord_valid !== 1'b0) fail("ord_valid unknown");
    else if (ord_expect.size() > 0 && ord_expect[0].pushed + 2 < cycle)
      fail("order FIFO empty with an entry pushed");
    if (out_ord_pop === 1'b1 && ord_expect.size() > 0) begin
      void'(ord_expect.pop_front());
      ord_count--;
      n_entries++;
      popped = 1'b1;
      n_pop_pairs += int'(pop_prev);
    end
    pop_prev  = popped;
    head_next = popped ? (ord_expect.size() > 0) : (ord_valid === 1'b1);
    if (pop_stall > 0) pop_stall--;
    else if (pop_stall_pct > 0 && $urandom_range(999) < pop_stall_pct)
      pop_stall = $urandom_range(pop_stall_max);
    else pop_d = head_next && ($urandom_range(99) < pop_pct);
    out_ord_pop <= pop_d;
  endtask

  // Source: holds each beat until it is taken
  task automatic source_step();
    if (s_axis_tvalid === 1'b1 && s_axis_tready !== 1'b1 && cycle > reset_cycle + 2) n_ready_low++;
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
      beat_t x = source.pop_front();
      x.taken = cycle;
      skid.push_back(x);
    end
    if (source.size() > 0 && (s_axis_tvalid === 1'b1 || $urandom_range(99) < valid_pct)) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= source[0].data;
      s_axis_tkeep  <= source[0].keep;
      s_axis_tlast  <= source[0].last;
      s_axis_tuser  <= {source[0].bad, 8'($urandom)};
      s_axis_tdest  <= source[0].dest;
    end else begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= {$urandom, $urandom};
      s_axis_tkeep  <= KeepW'($urandom);
      s_axis_tlast  <= 1'($urandom);
      s_axis_tuser  <= OUS_DET_TUSER_W'($urandom);
      s_axis_tdest  <= OUS_DET_TDEST_W'($urandom);
    end
  endtask

  // Skid buffer: two beats, and TREADY falls exactly when both are held
  task automatic skid_check();
    if (skid.size() > SkidBeats) fail($sformatf("%0d beats in a skid buffer of two", skid.size()));
    if (cycle == reset_cycle) begin
      if (s_axis_tready !== 1'b0) fail("s_axis_tready high in the first cycle after reset");
    end else if (s_axis_tready !== (skid.size() < SkidBeats))
      fail($sformatf("s_axis_tready %b with %0d beats held", s_axis_tready, skid.size()));
    if (in_sec_req !== (skid.size() > 0 && sec_beat == 0))
      fail($sformatf(
           "in_sec_req %b with %0d beats held, sector beat %0d", in_sec_req, skid.size(), sec_beat
           ));
    else if (in_sec_req === 1'b1 && in_sec_prof !== skid[0].dest)
      fail($sformatf("in_sec_prof %0d, expected %0d", in_sec_prof, skid[0].dest));
    if (in_sec_take === 1'b1 && ctl_sec_grant !== 1'b1) fail("in_sec_take without the grant");
  endtask

  task automatic model_reset();
    skid.delete();
    ord_expect.delete();
    ord_count = 0;
    sec_beat = 0;
    after_reset = 1'b1;
    open_list.delete();
    engine_of.delete();
    for (int e = 0; e < Engines; e++) begin
      halves[e] = 2;
      opened[e] = 1'b0;
      free_at[e].delete();
    end
    take_q <= '0;
    take_prev = '0;
    open_prev = '0;
    last_engine = Engines - 1;
    may_issue = 1'b0;
    must_issue = 1'b0;
    sec_take_prev = 1'b0;
    out_ord_pop <= 1'b0;
    pop_stall = 0;
    pop_prev  = 1'b0;
  endtask

  always @(posedge clk) begin
    if (running) begin
      if (rst_n !== 1'b1) begin
        in_reset = 1'b1;
        model_reset();
        if (s_axis_tready !== 1'b0 || ord_valid !== 1'b0)
          fail("ready or order FIFO valid in reset");
        source_step();
      end else begin
        bit issued;
        if (in_reset) begin
          in_reset = 1'b0;
          reset_cycle = cycle;
        end
        issued = (|in_cap_we === 1'b1) || sec_take_prev;
        if (issued && skid.size() == 0) begin
          fail("strobes with no beat held");
          issued = 1'b0;
        end
        if (cycle > reset_cycle) begin
          if (issued && !may_issue) fail("beat issued while a resource was busy");
          if (!issued && must_issue) fail("beat not issued with every resource free");
          check_issue(issued);
        end
        skid_check();
        issue_rule();
        ord_step();
        stubs_step();
        take_prev = eng_take;
        open_prev = in_win_open;
        set_prev = ctl_sec_set;
        zero_prev = ctl_sec_zero;
        sec_take_prev = (in_sec_take === 1'b1);
        source_step();
      end
      cycle++;
    end
  end

  // TREADY must not follow TVALID inside a cycle
  initial begin
    logic ready_before;
    logic valid_before;
    forever begin
      @(negedge clk);
      if (running && rst_n === 1'b1) begin
        ready_before  = s_axis_tready;
        valid_before  = s_axis_tvalid;
        s_axis_tvalid = ~valid_before;
        #0.3;
        if (s_axis_tready !== ready_before) fail("s_axis_tready follows s_axis_tvalid");
        s_axis_tvalid = valid_before;
      end
    end
  end

  task automatic reset_pulse();
    @(negedge clk);
    #0.6 rst_n = 1'b0;
    n_resets++;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  task automatic wait_drain(int limit);
    int left = limit;
    while ((source.size() > 0 || skid.size() > 0 || ord_expect.size() > 0) && left > 0) begin
      @(posedge clk);
      left--;
    end
    if (left == 0)
      fail($sformatf(
           "no progress: %0d beats to send, %0d held, %0d entries",
           source.size(),
           skid.size(),
           ord_expect.size()
           ));
  endtask

  initial begin
    int sectors;
    errors = 0;
    cycle = 0;
    running = 1'b0;
    in_reset = 1'b1;
    reset_cycle = -1;
    valid_pct = 85;
    take_pct = 90;
    hold_min = 20;
    hold_max = 200;
    grant_pct = 80;
    invalid_pct = 15;
    pop_pct = 80;
    pop_stall_pct = 0;
    pop_stall_max = 0;
    malformed_pct = 10;
    take_mask = 1'($urandom);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SECTORS=%d", sectors)) sectors = 150;

    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tdest = '0;
    out_ord_pop = 1'b0;
    take_q = '0;
    grant_q = 1'b0;
    set_q = 1'b0;
    invalid_q = '0;
    model_reset();

    // A falling edge, so a random start state is reset too
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    running = 1'b1;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    case (test_name)
      "shapes": add_shapes();
      "random": for (int i = 0; i < sectors; i++) add_random_sector();
      "fullrate": begin
        valid_pct = 100;
        take_pct = 100;
        hold_min = FreeAfterClose;
        hold_max = FreeAfterClose;
        grant_pct = 100;
        pop_pct = 100;
        malformed_pct = 0;
        take_mask = 1'b1;
      end
      "full": begin
        take_mask = 1'b0;
        pop_pct = 30;
        pop_stall_pct = 30;
        pop_stall_max = 400;
        take_pct = 100;
        hold_min = 5;
        hold_max = 40;
        for (int i = 0; i < sectors; i++) add_sector($urandom_range(3 * OUS_DET_WIN));
      end
      "busy": begin
        take_mask = 1'b0;
        take_pct  = 40;
        hold_max  = 600;
        grant_pct = 30;
        for (int i = 0; i < sectors; i++) add_random_sector();
      end
      "reset": begin
        for (int i = 0; i < sectors; i++) add_random_sector();
      end
      default:  fail({"unknown test ", test_name});
    endcase

    // Single sectors after an idle input never stall
    if (test_name == "fullrate") begin
      for (int i = 0; i < 6; i++) begin
        add_sector(OUS_DET_WIN * (2 + $urandom_range(30)) + $urandom_range(OUS_DET_WIN));
        wait_drain(20000);
        repeat (20) @(posedge clk);
      end
    end
    if (test_name == "reset") begin
      while (source.size() > 0) begin
        repeat ($urandom_range(1500, 100)) @(posedge clk);
        if (source.size() > 0) reset_pulse();
      end
    end
    wait_drain(200000);
    repeat (10) @(posedge clk);
    running = 1'b0;

    $display(
        "%s: %0d sectors, %0d beats, %0d windows, %0d cancelled, %0d entries, %0d frame errors",
        test_name, n_sectors, n_beats, n_windows, n_cancels, n_entries, n_frame);
    $display("%s: waits of %0d cycles for an engine, %0d for the grant, %0d for an order slot",
             test_name, n_engine_waits, n_grant_waits, n_full_waits);
    $display("%s: %0d double closes, %0d resets, %0d cycles, %0d order pops in back-to-back cycles",
             test_name, n_double_close, n_resets, cycle, n_pop_pairs);
    $display("%s: %0d TLAST beats on a window's opening beat, eng_take %s in the open cycle",
             test_name, n_no_open, take_mask ? "low" : "left high");
    if (n_beats == 0 || n_entries == 0) fail("the run issued nothing");
    if (test_name != "fullrate" && n_pop_pairs == 0)
      fail("the order FIFO was never popped in two cycles in a row");
    if (test_name == "full" && n_full_waits == 0) fail("the order FIFO never filled");
    if (test_name == "reset" && n_resets == 0) fail("the run made no reset");
    if (test_name == "fullrate" && n_ready_low > 0)
      fail($sformatf("s_axis_tready low in %0d cycles at full rate", n_ready_low));
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
