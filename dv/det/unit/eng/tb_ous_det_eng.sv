// Unit testbench of the detector engine
`timescale 1ns / 1ps

module tb_ous_det_eng;

  import eng_ref_pkg::*;

  localparam int SetBusW = OUS_DET_SETS * OUS_DET_PROF_BITS;
  localparam int RowCntW = OUS_DET_ROW_AW + 1;
  localparam int ObDataW = OUS_DET_LANES * OUS_DET_LLR_W + OUS_DET_LANES;
  localparam int LoadRowWords = 4;

  // Full-rate schedule of a window, from its own first beat's acceptance
  localparam int RowDone = 114;
  localparam int RowStep = 4;
  localparam int LastFullDone = 139;
  localparam int BeatSeen = 2;
  localparam int SchedIdleMax = 100;

  logic clk;
  logic rst_n;
  logic [BeatW-1:0] in_cap_data;
  logic cap_we;
  logic [OUS_DET_BUF_AW-1:0] cap_ofs;
  logic win_open;
  logic win_first;
  logic win_set;
  logic win_zero;
  logic win_close;
  logic [OUS_DET_LEN_W-1:0] win_len;
  logic [OUS_DET_SPAN_W-1:0] win_span;
  logic win_pad;
  logic win_last;
  logic [OUS_DET_KEEP_CNT_W-1:0] win_tail;
  logic win_cancel;
  logic eng_take;
  logic [SetBusW-1:0] ctl_set_data;
  logic [OUS_DET_SETS-1:0] ctl_set_ready;
  logic eng_ob_valid;
  logic [RowCntW-1:0] eng_ob_rows;
  logic [ObDataW-1:0] eng_ob_data;
  logic [OUS_DET_LEN_W-1:0] eng_ob_len;
  logic [OUS_DET_KEEP_CNT_W-1:0] eng_ob_tail;
  logic eng_ob_last;
  logic [OUS_DET_LEN_W-1:0] eng_ob_sat;
  logic out_ob_pop;
  logic out_ob_release;

  ous_det_eng dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_cap_data   (in_cap_data),
      .cap_we        (cap_we),
      .cap_ofs       (cap_ofs),
      .win_open      (win_open),
      .win_first     (win_first),
      .win_set       (win_set),
      .win_zero      (win_zero),
      .win_close     (win_close),
      .win_len       (win_len),
      .win_span      (win_span),
      .win_pad       (win_pad),
      .win_last      (win_last),
      .win_tail      (win_tail),
      .win_cancel    (win_cancel),
      .eng_take      (eng_take),
      .ctl_set_data  (ctl_set_data),
      .ctl_set_ready (ctl_set_ready),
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

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Port trace, one line for each rising edge with the values it samples
  int trace_fd;

  initial begin
    string trace_path;
    longint edge_count;
    trace_fd = 0;
    edge_count = 0;
    if ($value$plusargs("TRACE=%s", trace_path)) begin
      trace_fd = $fopen(trace_path, "w");
      if (trace_fd == 0) $fatal(1, "cannot open trace file %s", trace_path);
      forever begin
        @(posedge clk);
        $fwrite(trace_fd, "%0d %b | %b %b %0d %h %0d %0d %b %0d | %b%b%b%b%b%b%b %h %0d\n", edge_count,
                rst_n, eng_take, eng_ob_valid, eng_ob_rows, eng_ob_data, eng_ob_len, eng_ob_tail,
                eng_ob_last, eng_ob_sat, cap_we, win_open, win_close, win_cancel, out_ob_pop,
                out_ob_release, win_zero, ctl_set_ready, cap_ofs);
        edge_count++;
      end
    end
  end

  final if (trace_fd != 0) $fclose(trace_fd);

  string test_name;
  int errors;
  longint cycle;
  bit running;
  bit hung;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Knobs
  int gap_pct;
  int idle_max;
  int pop_pct;
  int release_max;
  int stall_pct;
  int stall_max;
  int reload_pct;
  int hold_max;
  int zero_pct;
  int random_prof_pct;
  int noise_max;
  bit sched;
  int target[3];

  // Counts for the closing lines
  int n_windows;
  int n_delivered;
  int n_last;
  int n_pad;
  int n_cancel;
  int n_zero;
  int n_first;
  int n_near;
  int n_copies;
  int n_ready_waits;
  int n_sat;
  int n_long_stalls;
  int n_timed;
  int n_pop_release;
  int n_model_rows;
  int n_take_rises;
  int n_take_freed;

  // Active sets as the control unit would hold them
  det_profile set_prof[OUS_DET_SETS];
  det_profile set_next[OUS_DET_SETS];
  det_profile blank;
  int users[OUS_DET_SETS];
  longint copy_start[OUS_DET_SETS];
  int copy_hold[OUS_DET_SETS];
  bit copy_on[OUS_DET_SETS];
  bit ever_loaded[OUS_DET_SETS];

  // Windows in the engine, in open order, and windows still to send
  det_window jobs[$];
  det_window flight[$];
  longint last_progress;
  int next_id;

  // Pass schedule model, stepped with the ports of every cycle
  eng_sched_pkg::eng_sched sched_model;
  bit take_model_prev;
  bit take_pending;
  bit take_pending_want;
  longint take_pending_from;
  string take_pending_why;

  // Window kinds of the random mix
  typedef enum int {
    KindFull,
    KindFirst,
    KindLast,
    KindNear,
    KindCancel
  } kind_e;

  function automatic det_window make_job(kind_e kind, int len_pick = 0);
    det_window w = new;
    int j;
    int n;
    bit tail_full = 1'($urandom);
    case (kind)
      KindFull: begin
        j = 1 + $urandom_range(30);
        n = OUS_DET_WIN * j + Span + $urandom_range(1500);
      end
      KindFirst: begin
        j = 0;
        n = ($urandom_range(1)) ? 1 + $urandom_range(Span + 40) : 1 + $urandom_range(3000);
      end
      KindLast: begin
        j = ($urandom_range(3) == 0) ? 0 : 1 + $urandom_range(30);
        n = OUS_DET_WIN * j + ((len_pick > 0) ? len_pick : 1 + $urandom_range(OUS_DET_WIN - 1));
      end
      KindNear: begin
        j = ($urandom_range(3) == 0) ? 0 : 1 + $urandom_range(30);
        n = OUS_DET_WIN * j + OUS_DET_WIN + 1 + $urandom_range(OUS_DET_WARM - 2);
      end
      default: begin
        int tlast_beat;
        int r;
        j = 1 + $urandom_range(30);
        tlast_beat = OUS_DET_WIN_BEATS * j - OUS_DET_PRE_BEATS + 1 +
            $urandom_range(OUS_DET_PRE_BEATS - 1);
        if (tlast_beat == OUS_DET_WIN_BEATS * j) begin
          n = OUS_DET_WIN * j;
          tail_full = 1'b0;
        end else begin
          r = 1 + $urandom_range(OUS_DET_LANES - 1);
          n = OUS_DET_LANES * tlast_beat + r;
          tail_full = (r == OUS_DET_LANES);
        end
      end
    endcase
    w.shape(n, j, tail_full);
    if ($urandom_range(99) < 50) w.samples_channel(target, $urandom_range(noise_max));
    else w.samples_random();
    w.zero = ($urandom_range(99) < zero_pct);
    w.set = 1'($urandom);
    w.reload = !w.zero && !w.cancel && ($urandom_range(99) < reload_pct);
    return w;
  endfunction

  function automatic kind_e pick_kind(int cancel_pct);
    int roll = $urandom_range(99);
    if (roll < cancel_pct) return KindCancel;
    roll = $urandom_range(99);
    if (roll < 30) return KindFull;
    if (roll < 50) return KindFirst;
    if (roll < 80) return KindLast;
    return KindNear;
  endfunction

  // Input side: the input unit's registered strobes, one beat a cycle
  typedef enum int {
    InIdle,
    InWait,
    InBeats
  } in_state_e;
  in_state_e in_state;
  det_window cur;
  int beat_next;
  int idle_left;
  longint open_from;
  longint open_to;

  function automatic int beat_offset(det_window w, int b);
    return b - (OUS_DET_WIN_BEATS * w.j - OUS_DET_PRE_BEATS);
  endfunction

  task automatic start_copy(int set);
    set_next[set] = new;
    if ($urandom_range(99) < random_prof_pct) set_next[set].make_random();
    else set_next[set].make_channel(target);
    copy_start[set] = cycle + 1;
    copy_hold[set] = (hold_max > 0) ? $urandom_range(hold_max) : 0;
    copy_on[set] = 1'b1;
    ever_loaded[set] = 1'b1;
    ctl_set_ready[set] <= 1'b0;
    n_copies++;
  endtask

  function automatic bit loader_busy();
    for (int i = 0; i < OUS_DET_SETS; i++)
    if (copy_on[i] && cycle + 1 < copy_start[i] + OUS_DET_LOAD_CYCLES) return 1'b1;
    return 1'b0;
  endfunction

  task automatic in_step();
    bit opening = 1'b0;
    cap_we <= 1'b0;
    win_open <= 1'b0;
    win_close <= 1'b0;
    win_cancel <= 1'b0;
    in_cap_data <= {2{$urandom}};
    cap_ofs <= OUS_DET_BUF_AW'($urandom);
    win_first <= 1'($urandom);
    win_set <= 1'($urandom);
    win_zero <= 1'($urandom);
    win_len <= OUS_DET_LEN_W'($urandom);
    win_span <= OUS_DET_SPAN_W'($urandom);
    win_pad <= 1'($urandom);
    win_last <= 1'($urandom);
    win_tail <= OUS_DET_KEEP_CNT_W'($urandom);

    if (in_state == InIdle) begin
      if (idle_left > 0) idle_left--;
      else if (jobs.size() > 0) begin
        cur = jobs.pop_front();
        in_state = InWait;
      end
    end

    if (in_state == InWait) begin
      bit go = (eng_take === 1'b1);
      if (!cur.zero && !cur.cancel && !ever_loaded[cur.set]) cur.reload = 1'b1;
      if (cur.reload && (users[cur.set] != 0 || loader_busy())) go = 1'b0;
      if (sched) begin
        if (cycle + 1 < cur.open_cycle) go = 1'b0;
        else if (cycle + 1 == cur.open_cycle && !go)
          fail($sformatf("eng_take low in the issue cycle of %s at full rate", cur.name()));
      end
      if (go) begin
        opening = 1'b1;
        cur.id = next_id++;
        cur.open_cycle = cycle + 1;
        if (cur.reload) start_copy(cur.set);
        if (!cur.cancel) begin
          det_window w = cur;
          if (cur.zero) w.predict(blank);
          else w.predict(copy_on[cur.set] ? set_next[cur.set] : set_prof[cur.set]);
          if (!cur.zero) users[cur.set]++;
          flight.push_back(cur);
          if (!cur.zero && (copy_on[cur.set])) n_ready_waits++;
        end
        open_from = cycle + 1;
        open_to   = -1;
        beat_next = cur.first_beat;
        in_state  = InBeats;
        n_windows++;
        if (cur.cancel) n_cancel++;
        if (cur.last) n_last++;
        if (cur.pad) n_pad++;
        if (cur.zero) n_zero++;
        if (cur.first) n_first++;
        if (!cur.last && !cur.cancel && cur.span < Span) n_near++;
        if (cur.sat > 0) n_sat++;
      end
    end

    if (in_state == InBeats && (opening || sched || $urandom_range(99) >= gap_pct)) begin
      int b = beat_next;
      cap_we <= 1'b1;
      cap_ofs <= OUS_DET_BUF_AW'(beat_offset(cur, b));
      in_cap_data <= cur.beat(b);
      if (opening) begin
        win_open  <= 1'b1;
        win_first <= cur.first;
        win_set   <= cur.set;
        win_zero  <= cur.zero;
      end
      if (b == cur.end_beat) begin
        // The cancelling TLAST beat is not captured
        if (cur.cancel) begin
          win_cancel <= 1'b1;
          cap_we <= 1'b0;
        end else begin
          win_close <= 1'b1;
          win_len   <= OUS_DET_LEN_W'(cur.len);
          win_span  <= OUS_DET_SPAN_W'(cur.span);
          win_pad   <= cur.pad;
          win_last  <= cur.last;
          if (cur.last) win_tail <= OUS_DET_KEEP_CNT_W'(cur.tail);
        end
        open_to   = cycle + 1;
        in_state  = InIdle;
        idle_left = sched ? 0 : $urandom_range(idle_max);
      end
      beat_next++;
      last_progress = cycle;
    end
  endtask

  // Copies: one row of four words a cycle, ready after the last row. A
  // copy held longer keeps random words in the set until its last cycle,
  // because nothing may read a set that is not ready.
  task automatic set_step();
    for (int i = 0; i < OUS_DET_SETS; i++) begin
      if (copy_on[i]) begin
        int k = int'(cycle + 1 - copy_start[i]);
        int ready_at = OUS_DET_LOAD_CYCLES + copy_hold[i];
        for (int w = 0; w < OUS_DET_PROF_WORDS; w++) begin
          bit in_row = (w / LoadRowWords == k - 1);
          if (copy_hold[i] == 0 ? in_row : k == ready_at - 1)
            ctl_set_data[i*OUS_DET_PROF_BITS+WordW*w+:WordW] <= set_next[i].bits[WordW*w+:WordW];
          else if (copy_hold[i] > 0 && k >= 1 && k < ready_at - 1)
            ctl_set_data[i*OUS_DET_PROF_BITS+WordW*w+:WordW] <= $urandom;
        end
        if (k == ready_at) begin
          ctl_set_ready[i] <= 1'b1;
          set_prof[i] = set_next[i];
          copy_on[i]  = 1'b0;
        end
      end
    end
  endtask

  // Output side: pops rows as they are written, reads the tail row and
  // releases, with random and long stalls
  typedef enum int {
    OutIdle,
    OutRun,
    OutRelease
  } out_state_e;
  out_state_e out_state;
  det_window head;
  int popped;
  int pops_needed;
  int prev_rows;
  int wait_left;
  bit pop_q;
  bit counted;
  bit release_armed;
  bit just_released;
  bit head_fresh;

  function automatic int stall_pick(int normal_max);
    if (stall_pct > 0 && $urandom_range(999) < stall_pct) begin
      n_long_stalls++;
      return $urandom_range(stall_max);
    end
    return $urandom_range(normal_max);
  endfunction

  task automatic out_step();
    bit pop_d = 1'b0;
    bit release_d = 1'b0;

    just_released = (out_state == OutRelease);
    if (just_released) out_state = OutIdle;
    else if (out_state == OutIdle && eng_ob_valid === 1'b1) begin
      if (flight.size() == 0) fail("output buffer valid with no window in the engine");
      else begin
        head = flight[0];
        popped = 0;
        prev_rows = 0;
        head_fresh = 1'b1;
        counted = 1'b0;
        release_armed = 1'b0;
        wait_left = sched ? 0 : stall_pick(2);
        pops_needed = head.last ? (head.len - head.tail) / OUS_DET_LANES : OUS_DET_ROWS;
        out_state = OutRun;
      end
    end

    if (out_state == OutRun) begin
      int rows = int'(eng_ob_rows);
      if (eng_ob_valid !== 1'b1)
        fail($sformatf("eng_ob_valid fell before the release of %s", head.name()));
      if (eng_ob_len !== OUS_DET_LEN_W'(head.len) || eng_ob_last !== head.last ||
          (head.last && eng_ob_tail !== OUS_DET_KEEP_CNT_W'(head.tail)))
        fail($sformatf(
             "head fields len %0d last %0d tail %0d, expected %s tail %0d",
             eng_ob_len,
             eng_ob_last,
             eng_ob_tail,
             head.name(),
             head.tail
             ));
      // A head that waited behind the window before it may show rows at once
      if ($isunknown(
              eng_ob_rows
          ) || rows < prev_rows || (rows > prev_rows + 1 && !head_fresh) || rows > head.rows())
        fail($sformatf(
             "eng_ob_rows %0d after %0d, %0d rows in %s",
             eng_ob_rows,
             prev_rows,
             head.rows(),
             head.name()
             ));
      else begin
        head_fresh = 1'b0;
        for (int r = prev_rows; r < rows; r++) head.row_seen[r] = cycle;
        if (rows != prev_rows) last_progress = cycle;
        prev_rows = rows;
      end

      if (popped < prev_rows && eng_ob_data !== head.row(popped))
        fail($sformatf(
             "%s row %0d: got %h, expected %h", head.name(), popped, eng_ob_data, head.row(popped)
             ));
      if (pop_q) begin
        popped++;
        last_progress = cycle;
      end

      if (prev_rows == head.rows() && !counted) begin
        counted = 1'b1;
        if (!head.zero) users[head.set]--;
        if (eng_ob_sat !== OUS_DET_LEN_W'(head.sat))
          fail($sformatf("%s saturated count %0d, expected %0d", head.name(), eng_ob_sat, head.sat
               ));
      end

      // The release may come with the last row's pop, as the output unit
      // does for a window that is not its sector's last
      if (popped < pops_needed) begin
        if (wait_left > 0) wait_left--;
        else if (popped < prev_rows && (sched || $urandom_range(99) < pop_pct)) begin
          pop_d = 1'b1;
          wait_left = sched ? 0 : stall_pick(0);
        end
      end
      if (counted && popped + int'(pop_d) == pops_needed) begin
        bit now = 1'b0;
        if (pop_d) now = !head.last && !sched && $urandom_range(1);
        else if (!release_armed) begin
          release_armed = 1'b1;
          wait_left = sched ? 0 : stall_pick(release_max);
          now = (wait_left == 0);
        end else if (wait_left > 0) wait_left--;
        else now = 1'b1;
        if (now) begin
          release_d = 1'b1;
          check_timing(head);
          void'(flight.pop_front());
          out_state = OutRelease;
          n_delivered++;
          last_progress = cycle;
          if (pop_d) n_pop_release++;
        end
      end
    end

    out_ob_pop <= pop_d;
    out_ob_release <= release_d;
    pop_q = pop_d;
  endtask

  task automatic check_timing(det_window w);
    eng_sched_pkg::eng_sched_window m = sched_model.head();
    if (m == null || m.tag != w.id || m.len != w.len)
      fail($sformatf("%s released, the schedule model's head is %s", w.name(),
                     (m == null) ? "empty" : m.name()));
    else begin
      for (int r = 0; r < w.rows(); r++) begin
        n_model_rows++;
        if (w.row_seen[r] != m.row_counted(r))
          fail($sformatf(
               "%s row %0d first counted on eng_ob_rows in cycle %0d, expected %0d (%s)",
               w.name(),
               r,
               w.row_seen[r],
               m.row_counted(r),
               m.name()
               ));
      end
    end

    for (int r = 0; r < w.rows(); r++) begin
      if (w.row_cycle[r] > 0) begin
        n_timed++;
        if (w.row_seen[r] != w.row_cycle[r])
          fail($sformatf(
               "%s row %0d complete from cycle %0d, the schedule gives %0d",
               w.name(),
               r,
               w.row_seen[r],
               w.row_cycle[r]
               ));
      end
    end
  endtask

  // A half is surely held by the head while it has more than three rows to
  // write, and then by the window behind it, whose forward pass cannot have
  // started. The output buffer holds two windows, so every window from the
  // third on holds a half too.
  function automatic int halves_held();
    int held = 0;
    bit head_writing = out_state == OutRun && flight.size() > 0 && prev_rows + 3 < flight[0].rows();
    foreach (flight[i]) begin
      if (flight[i].open_cycle >= cycle) continue;
      if (i >= 2 || head_writing) held++;
    end
    return held;
  endfunction

  // Model step for this cycle's inputs, which the bench drove at the
  // edge before
  task automatic model_step();
    sched_model.clock(cycle, win_open, win_first, win_set, win_zero, win_close, int'(win_len),
                      int'(win_span), win_pad, win_last, win_cancel, ctl_set_ready, out_ob_release,
                      (cur != null) ? cur.id : -1);
    while (sched_model.faults.size() > 0) fail(sched_model.faults.pop_front());
  endtask

  // A mismatch of eng_take is reported when it ends, with both rise cycles
  task automatic take_report(longint end_cycle, bit now_want);
    if (take_pending_want && now_want)
      fail($sformatf("eng_take rose in cycle %0d, expected %0d (%s)", end_cycle, take_pending_from,
                     take_pending_why));
    else if (!take_pending_want && now_want)
      fail($sformatf("eng_take rose in cycle %0d, expected %0d (%s)", take_pending_from, end_cycle,
                     take_pending_why));
    else
      fail($sformatf("eng_take %0d in cycles %0d to %0d, expected %0d (%s)", !take_pending_want,
                     take_pending_from, end_cycle - 1, take_pending_want, take_pending_why));
    take_pending = 1'b0;
  endtask

  task automatic take_check();
    bit got = (eng_take === 1'b1);
    bit want = sched_model.take;
    if (want && !take_model_prev) begin
      n_take_rises++;
      if (sched_model.freed_by_pass(cycle)) n_take_freed++;
    end
    take_model_prev = want;
    if (take_pending && got == want) take_report(cycle, want);
    else if (!take_pending && got != want) begin
      take_pending = 1'b1;
      take_pending_want = want;
      take_pending_from = cycle;
      take_pending_why = sched_model.take_reason(cycle);
    end
  endtask

  task automatic take_flush();
    if (take_pending) begin
      fail($sformatf("eng_take %0d from cycle %0d to the end or a reset, expected %0d (%s)",
                     !take_pending_want, take_pending_from, take_pending_want, take_pending_why));
      take_pending = 1'b0;
    end
    take_model_prev = 1'b1;
  endtask

  task automatic monitor();
    if ($isunknown(eng_take) || $isunknown(eng_ob_valid)) fail("eng_take or eng_ob_valid unknown");
    if (open_from >= 0 && cycle >= open_from && (open_to < 0 || cycle < open_to) && eng_take === 1'b1)
      fail("eng_take high while a window is open");
    if (eng_take === 1'b1 && halves_held() > 1)
      fail("eng_take high while both halves hold windows");
    if (out_state == OutIdle && !just_released && flight.size() == 0 && eng_ob_valid === 1'b1)
      fail("eng_ob_valid high with the engine empty");
  endtask

  // Reset drops every window and empties both sets, as the control unit's
  // own reset does
  int n_dropped;
  int n_resets;
  int n_single;
  int n_early;
  bit reset_seen;
  bit early_open;
  bit opened_early;

  task automatic bench_reset();
    n_dropped += flight.size();
    flight.delete();
    in_state = InIdle;
    out_state = OutIdle;
    open_from = -1;
    open_to = -1;
    pop_q = 1'b0;
    for (int i = 0; i < OUS_DET_SETS; i++) begin
      users[i] = 0;
      copy_on[i] = 1'b0;
      ever_loaded[i] = 1'b0;
    end
    ctl_set_ready <= '0;
    cap_we <= 1'b0;
    win_open <= 1'b0;
    win_close <= 1'b0;
    win_cancel <= 1'b0;
    out_ob_pop <= 1'b0;
    out_ob_release <= 1'b0;
    last_progress = cycle;
    reset_seen = 1'b1;
  endtask

  always @(posedge clk) begin
    if (running && rst_n !== 1'b1) begin
      bench_reset();
      sched_model.reset();
      take_flush();
      opened_early = 1'b0;

      // Open a window with the first beat after reset, at the last edge
      // that still sees rst_n low
      if (early_open && jobs.size() > 0) begin
        int opens;
        opens = n_windows;
        idle_left = 0;
        in_step();
        set_step();
        opened_early = (n_windows != opens);
        if (opened_early) n_early++;
      end
      cycle++;
    end else if (running) begin
      if (reset_seen) begin
        reset_seen = 1'b0;
        if (eng_take !== !opened_early || eng_ob_valid !== 1'b0)
          fail($sformatf(
               "eng_take %b eng_ob_valid %b after reset, %s",
               eng_take,
               eng_ob_valid,
               opened_early ? "open seen" : "no open"
               ));
      end
      model_step();
      take_check();
      out_step();
      monitor();
      in_step();
      set_step();
      if (cycle - last_progress > 4000 + stall_max + hold_max && !hung) begin
        hung = 1'b1;
        fail($sformatf(
             "no progress for %0d cycles, %0d windows in the engine, %0d to send",
             cycle - last_progress,
             flight.size(),
             jobs.size()
             ));
      end
      cycle++;
    end
  end

  task automatic reset_pulse();
    @(negedge clk);
    #0.6 rst_n = 1'b0;
    n_resets++;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  // Short resets at any point, falling mid-cycle or just after an edge as
  // the synchronizer's output does
  task automatic reset_any();
    int edges = $urandom_range(3, 1);
    if ($urandom_range(1)) begin
      @(negedge clk);
      #0.6 rst_n = 1'b0;
    end else begin
      @(posedge clk);
      #0.1 rst_n = 1'b0;
    end
    n_resets++;
    if (edges == 1) n_single++;
    repeat (edges - 1) @(posedge clk);
    #0.2 early_open = 1'($urandom);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    early_open = 1'b0;
  endtask

  function automatic int reset_gap();
    case ($urandom_range(2))
      0: return $urandom_range(40, 1);
      1: return $urandom_range(400, 41);
      default: return $urandom_range(2500, 401);
    endcase
  endfunction

  task automatic drain();
    while (!hung && (jobs.size() > 0 || in_state != InIdle || flight.size() > 0)) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Full rate through one engine: it gets every sixth window of the
  // stream, beat b of the sector seen two cycles after its acceptance in
  // cycle a0 + b
  task automatic schedule_sector(int n, bit tail_full, int first_j, int idle);
    det_window w;
    longint a0;
    int last_j;
    drain();
    a0 = cycle + 40 + idle;
    w  = new;
    w.shape(n, 0, tail_full);
    last_j = (n - 1) / OUS_DET_WIN;
    for (int j = first_j; j <= last_j; j += OUS_DET_ENGINES) begin
      det_window x = new;
      x.shape(n, j, tail_full);
      x.samples_channel(target, noise_max);
      x.zero = 1'b0;
      x.set = 1'b0;
      x.reload = 1'b0;
      x.open_cycle = a0 + x.first_beat + BeatSeen;
      for (int r = 0; r < OUS_DET_ROWS; r++) x.row_cycle[r] = 0;
      if (!x.last && x.span == Span) begin
        for (int r = 0; r < OUS_DET_ROWS; r++)
        x.row_cycle[r] = a0 + OUS_DET_WIN_BEATS * j + RowDone + RowStep * r;
      end else if (x.last && x.len == OUS_DET_WIN && x.span == OUS_DET_WIN) begin
        x.row_cycle[OUS_DET_ROWS-1] = a0 + x.tlast_beat + LastFullDone;
      end
      jobs.push_back(x);
    end
  endtask

  // Extra idle cycles before a full-rate sector, odd and even in turn
  int idle_parity;

  function automatic int sched_idle(int sector);
    return 2 * $urandom_range(SchedIdleMax / 2) + (idle_parity + sector) % 2;
  endfunction

  initial begin
    int windows;
    string model_faults[$];
    errors = 0;
    cycle = 0;
    running = 1'b0;
    hung = 1'b0;
    next_id = 0;
    gap_pct = 20;
    idle_max = 20;
    pop_pct = 70;
    release_max = 6;
    stall_pct = 0;
    stall_max = 0;
    reload_pct = 15;
    hold_max = 0;
    zero_pct = 8;
    random_prof_pct = 30;
    noise_max = 12;
    sched = 1'b0;
    sched_model = new;
    take_model_prev = 1'b1;
    take_pending = 1'b0;
    n_model_rows = 0;
    n_take_rises = 0;
    n_take_freed = 0;
    eng_sched_pkg::self_check(model_faults);
    foreach (model_faults[i]) fail({"schedule model: ", model_faults[i]});
    target = '{12 + $urandom_range(8), 16 + $urandom_range(12), 4 + $urandom_range(8)};
    blank = new;
    blank.bits = '0;
    blank.decode();
    for (int i = 0; i < OUS_DET_SETS; i++) begin
      set_prof[i] = blank;
      users[i] = 0;
      copy_on[i] = 1'b0;
      ever_loaded[i] = 1'b0;
    end
    in_state = InIdle;
    out_state = OutIdle;
    idle_left = 0;
    open_from = -1;
    open_to = -1;
    pop_q = 1'b0;
    last_progress = 0;
    early_open = 1'b0;
    opened_early = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("WINDOWS=%d", windows)) windows = 160;

    in_cap_data = '0;
    cap_we = 1'b0;
    cap_ofs = '0;
    win_open = 1'b0;
    win_first = 1'b0;
    win_set = 1'b0;
    win_zero = 1'b0;
    win_close = 1'b0;
    win_len = '0;
    win_span = '0;
    win_pad = 1'b0;
    win_last = 1'b0;
    win_tail = '0;
    win_cancel = 1'b0;
    ctl_set_data = {(SetBusW / WordW) {$urandom}};
    ctl_set_ready = '0;
    out_ob_pop = 1'b0;
    out_ob_release = 1'b0;

    // A falling edge, so a random start state is reset too
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;

    case (test_name)
      "random": begin
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(8)));
      end
      "lengths": begin
        gap_pct  = 10;
        idle_max = 8;
        for (int l = 1; l <= OUS_DET_WIN; l++) jobs.push_back(make_job(KindLast, l));
        for (int i = 0; i < 40; i++) jobs.push_back(make_job(KindNear));
        for (int i = 0; i < 20; i++) jobs.push_back(make_job(KindCancel));
      end
      "stall": begin
        pop_pct = 40;
        release_max = 30;
        stall_pct = 40;
        stall_max = 600;
        gap_pct = 5;
        idle_max = 3;
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(5)));
      end
      "sets": begin
        reload_pct = 45;
        hold_max = 300;
        zero_pct = 25;
        random_prof_pct = 50;
        idle_max = 4;
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(5)));
      end
      "reset": begin
        stall_pct = 10;
        stall_max = 200;
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(8)));
        while (jobs.size() > 0 && !hung) begin
          repeat ($urandom_range(2500, 200)) @(posedge clk);
          if (jobs.size() > 0) reset_pulse();
        end
      end
      "reset_any": begin
        stall_pct = 10;
        stall_max = 200;
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(8)));
        while (jobs.size() > 0 && !hung) begin
          repeat (reset_gap()) @(posedge clk);
          if (jobs.size() > 0) reset_any();
        end
      end
      "cancel": begin
        gap_pct  = 30;
        idle_max = 2;
        for (int i = 0; i < windows; i++) jobs.push_back(make_job(pick_kind(35)));
      end
      "schedule": begin
        pop_pct = 100;
        release_max = 0;
        ever_loaded[0] = 1'b1;
        jobs.push_back(make_job(KindFirst));
        jobs[0].zero = 1'b0;
        jobs[0].set = 1'b0;
        jobs[0].reload = 1'b1;
        drain();
        sched = 1'b1;
        idle_parity = $urandom_range(1);
        schedule_sector(OUS_DET_WIN * 25 + OUS_DET_WARM, 1'b1, 0, sched_idle(0));
        schedule_sector(OUS_DET_WIN * 7, 1'b1, 6, sched_idle(1));
        schedule_sector(OUS_DET_WIN * 7, 1'b0, 6, sched_idle(2));
        schedule_sector(OUS_DET_WIN * 7 + OUS_DET_WARM, 1'b1, 0, sched_idle(3));
        schedule_sector(OUS_DET_WIN * 13 + OUS_DET_WARM, 1'b1, 3, sched_idle(4));
      end
      default: fail({"unknown test ", test_name});
    endcase
    drain();
    running = 1'b0;
    take_flush();

    if (eng_ob_valid !== 1'b0 || eng_take !== 1'b1) fail("engine not idle at the end");
    $display("%s: %0d windows, %0d delivered, %0d last, %0d with the pad, %0d cancelled, %0d zero",
             test_name, n_windows, n_delivered, n_last, n_pad, n_cancel, n_zero);
    $display(
        "%s: %0d first, %0d warm-up cut, %0d with saturation, %0d copies, %0d on a loading set",
        test_name, n_first, n_near, n_sat, n_copies, n_ready_waits);
    $display("%s: %0d long stalls, %0d timed rows, %0d releases with the last pop, %0d cycles",
             test_name, n_long_stalls, n_timed, n_pop_release, cycle);
    $display("%s: %0d rows timed by the schedule model, %0d eng_take rises, %0d at a freed half",
             test_name, n_model_rows, n_take_rises, n_take_freed);
    $display("%s: %0d resets, %0d windows dropped by them", test_name, n_resets, n_dropped);
    $display("%s: %0d resets over one edge, %0d windows opened in the first cycle after reset",
             test_name, n_single, n_early);
    if (n_delivered == 0) fail("the run delivered no window");
    if (test_name == "schedule" && n_timed == 0) fail("the run timed no row");
    if (n_model_rows == 0 || n_take_freed == 0)
      fail("the schedule model timed no row or no eng_take rise at a freed half");
    if (test_name == "sets" && n_ready_waits == 0) fail("no window waited for its set");
    if (test_name == "stall" && n_long_stalls == 0) fail("the run made no long stall");
    if (n_windows != n_delivered + n_cancel + n_dropped) fail("windows lost");
    if (test_name == "reset" && n_resets == 0) fail("the run made no reset");
    if (test_name == "reset_any" && (n_single == 0 || n_early == 0))
      fail("the run made no one-edge reset or no open in the first cycle after reset");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d mismatches", test_name, errors);
    $finish;
  end

endmodule
