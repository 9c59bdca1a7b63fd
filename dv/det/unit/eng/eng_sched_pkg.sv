// Pass schedule of one detector engine, cycle by cycle from its ports
package eng_sched_pkg;

  import eng_ref_pkg::*;

  localparam longint Never = 64'sh3fff_ffff_ffff_ffff;
  localparam int WarmSteps = OUS_DET_WARM / 2;
  localparam int PairsPerRow = OUS_DET_LANES / 2;

  // A forward step issued in cycle t reads its beta in t + 3, a cycle
  // before its ACS cycle, and has its LLR pair written in t + 7
  localparam int LifoLead = OUS_DET_LAT_BM;
  localparam int PairWrite = OUS_DET_LAT_BM + OUS_DET_LAT_LLR;

  class eng_sched_window;
    int tag;
    int half;
    bit first;
    bit set;
    bit zero;
    int len;
    int span;
    bit pad;
    bit last;
    longint opened;
    longint closed;
    longint bwd_start;
    longint fwd_start;
    longint released;
    longint head_from;

    function new(int tag_in, int half_in, longint cycle);
      tag = tag_in;
      half = half_in;
      opened = cycle;
      closed = -1;
      bwd_start = -1;
      fwd_start = -1;
      released = -1;
      head_from = 0;
    endfunction

    function int warm();
      return first ? 0 : WarmSteps;
    endfunction

    // Only the last window delivers the pad baud's pair
    function int lp();
      return len + int'(last && pad);
    endfunction

    function int bwd_steps();
      return span / 2;
    endfunction

    function int fwd_steps();
      return lp() / 2 + warm();
    endfunction

    // Cycles from the backward start to the earliest forward start
    function int fwd_lead();
      int ahead = bwd_steps() - warm();
      return ((ahead > 0) ? ahead : 0) + 1;
    endfunction

    function int rows();
      return (len + OUS_DET_LANES - 1) / OUS_DET_LANES;
    endfunction

    function longint pair_written(int pair);
      return fwd_start + warm() + pair + PairWrite;
    endfunction

    function longint row_written(int r);
      int pair = PairsPerRow * r + PairsPerRow - 1;
      if (pair > lp() / 2 - 1) pair = lp() / 2 - 1;
      return pair_written(pair);
    endfunction

    // A row counts from the cycle after its write, and not before the
    // window becomes the head
    function longint row_counted(int r);
      longint at = row_written(r) + 1;
      return (at > head_from) ? at : head_from;
    endfunction

    // First cycle the window's half is free again
    function longint half_freed();
      return fwd_start + fwd_steps();
    endfunction

    function longint first_lifo_read();
      return fwd_start + LifoLead + warm();
    endfunction

    function longint last_lifo_write();
      return bwd_start + LifoLead + bwd_steps();
    endfunction

    function string name();
      return $sformatf("window %0d (len %0d, span %0d%s%s%s, B %0d, F %0d)", tag, len, span,
                       first ? ", first" : "", last ? ", last" : "", pad ? ", pad" : "",
                       bwd_start, fwd_start);
    endfunction
  endclass

  class eng_sched;
    eng_sched_window windows[$];
    eng_sched_window open_window;
    int next_half;
    longint open_to;
    longint half_free_from[2];
    eng_sched_window half_owner[2];
    longint bwd_free_from;
    longint fwd_free_from;
    longint last_release;
    bit take;
    string faults[$];

    function new();
      reset();
    endfunction

    function void reset();
      windows.delete();
      open_window = null;
      next_half = 0;
      open_to = -1;
      half_free_from = '{0, 0};
      half_owner = '{null, null};
      bwd_free_from = 0;
      fwd_free_from = 0;
      last_release = -1;
      take = 1'b1;
    endfunction

    // Oldest window in the output buffer
    function eng_sched_window head();
      foreach (windows[i]) begin
        if (windows[i].fwd_start >= 0 && windows[i].released < 0) return windows[i];
      end
      return null;
    endfunction

    function string take_reason(longint t);
      eng_sched_window owner = half_owner[next_half];
      if (t <= open_to) return "a window open";
      if (owner == null) return $sformatf("half %0d free", next_half);
      if (t >= half_free_from[next_half])
        return $sformatf("half %0d free from cycle %0d after %s", next_half,
                         half_free_from[next_half], owner.name());
      return $sformatf("half %0d held by %s", next_half, owner.name());
    endfunction

    // eng_take rises because a forward pass has just freed the next half
    function bit freed_by_pass(longint t);
      return half_owner[next_half] != null && half_free_from[next_half] == t;
    endfunction

    // One cycle: the strobes and levels the engine sees in cycle t
    function void clock(longint t, bit open, bit first, bit set, bit zero, bit close, int len,
                        int span, bit pad, bit last, bit cancel,
                        bit [OUS_DET_SETS-1:0] set_ready, bit head_release, int tag);
      eng_sched_window bwd_next;
      eng_sched_window bwd_before;
      eng_sched_window fwd_next;
      bit bwd_go;
      int in_buffer;

      // Release of the head
      if (head_release) begin
        eng_sched_window h = head();
        if (h == null)
          faults.push_back($sformatf("release in cycle %0d with the output buffer empty", t));
        else begin
          h.released = t;
          last_release = t;
          foreach (windows[i]) if (windows[i].released < 0) windows[i].head_from = t + 1;
        end
      end

      // Open, close and cancel
      if (open) begin
        eng_sched_window w;
        if (open_window != null)
          faults.push_back($sformatf("open in cycle %0d with window %0d open", t, open_window.tag));
        w = new(tag, next_half, t);
        w.first = first;
        w.set = set;
        w.zero = zero;
        w.head_from = last_release + 1;
        windows.push_back(w);
        open_window = w;
        open_to = Never;
        half_free_from[next_half] = Never;
        half_owner[next_half] = w;
        next_half ^= 1;
      end
      if (close || cancel) begin
        if (open_window == null)
          faults.push_back($sformatf("close or cancel in cycle %0d with no window open", t));
        else if (cancel) begin
          void'(windows.pop_back());
          next_half = open_window.half;
          half_free_from[next_half] = t + 1;
          half_owner[next_half] = null;
        end else begin
          open_window.closed = t;
          open_window.len = len;
          open_window.span = span;
          open_window.pad = pad;
          open_window.last = last;
        end
        open_window = null;
        open_to = t;
      end

      take = t > open_to && t >= half_free_from[next_half];

      // Backward start
      bwd_next = null;
      bwd_before = null;
      bwd_go = 0;
      foreach (windows[i]) begin
        if (windows[i].bwd_start < 0) begin
          bwd_next = windows[i];
          if (i > 0) bwd_before = windows[i-1];
          break;
        end
      end
      if (bwd_next != null && bwd_next.closed >= 0 && bwd_next.closed < t &&
          (bwd_next.zero || set_ready[bwd_next.set]) && t >= bwd_free_from) begin
        // We take the window before as held until its release, not just
        // until its half is freed. The two differ only for a window of four
        // bauds or fewer, whose half is freed before its first LIFO read.
        bwd_go = 1;
        if (bwd_before != null)
          bwd_go = bwd_before.fwd_start >= 0 &&
              t - bwd_before.fwd_start >= bwd_before.warm() + LifoLead;
      end

      // Forward start
      fwd_next = null;
      in_buffer = 0;
      foreach (windows[i]) begin
        if (windows[i].fwd_start >= 0) in_buffer++;
        else if (fwd_next == null && windows[i].bwd_start >= 0) fwd_next = windows[i];
      end
      if (fwd_next != null && t - fwd_next.bwd_start >= fwd_next.fwd_lead() && t >= fwd_free_from &&
          in_buffer <= 1) begin
        fwd_next.fwd_start = t;
        fwd_free_from = t + fwd_next.fwd_steps();
        half_free_from[fwd_next.half] = fwd_next.half_freed();
      end

      if (bwd_go) begin
        bwd_next.bwd_start = t;
        bwd_free_from = t + bwd_next.bwd_steps();
      end

      // Released windows leave after their last cycle in the buffer
      while (windows.size() > 0 && windows[0].released >= 0) void'(windows.pop_front());
    endfunction
  endclass

  // The worked figures of the specification, replayed through the model

  localparam longint Base = 1000;
  localparam int BeatSeen = 2;

  function automatic void expect_cycle(ref string faults[$], input string what, longint got,
                                       longint want);
    if (got != want)
      faults.push_back($sformatf("%s: model gives %0d, worked figure %0d", what, got, want));
  endfunction

  // Strobes of one window at one beat a cycle, beat b accepted in cycle
  // base + b; release after the last row when release_at is 0
  class worked_window;
    longint open_at;
    longint close_at;
    bit first;
    int len;
    int span;
    bit pad;
    bit last;
    longint release_at;
  endclass

  function automatic void replay(eng_sched m, worked_window plan[], longint last_cycle,
                                 ref eng_sched_window seen[int]);
    m.reset();
    seen.delete();
    for (longint t = 0; t <= last_cycle; t++) begin
      bit open = 0;
      bit close = 0;
      bit head_release = 0;
      bit first = 0;
      int len = 0;
      int span = 0;
      bit pad = 0;
      bit last = 0;
      int tag = 0;
      eng_sched_window h = m.head();
      foreach (plan[k]) begin
        if (plan[k].open_at == t) begin
          open = 1;
          first = plan[k].first;
          tag = k;
        end
        if (plan[k].close_at == t) begin
          close = 1;
          len = plan[k].len;
          span = plan[k].span;
          pad = plan[k].pad;
          last = plan[k].last;
        end
      end
      if (h != null) begin
        if (plan[h.tag].release_at == t) head_release = 1;
        else if (plan[h.tag].release_at == 0 && h.row_counted(h.rows() - 1) < t) head_release = 1;
      end
      m.clock(t, open, first, 0, 0, close, len, span, pad, last, 0, '1, head_release, tag);
      foreach (m.windows[i]) seen[m.windows[i].tag] = m.windows[i];
    end
  endfunction

  // Window j at full rate with its own first beat accepted in cycle a
  function automatic worked_window full_window(longint a, longint release_at = 0);
    worked_window w = new;
    w.open_at = a - OUS_DET_PRE_BEATS + BeatSeen;
    w.close_at = a + OUS_DET_WIN_BEATS + OUS_DET_WARM_BEATS - 1 + BeatSeen;
    w.first = 0;
    w.len = OUS_DET_WIN;
    w.span = OUS_DET_WIN + OUS_DET_WARM;
    w.pad = 0;
    w.last = 0;
    w.release_at = release_at;
    return w;
  endfunction

  // A window closed by the TLAST beat accepted in cycle x
  function automatic worked_window tlast_window(longint x, bit first, int len, int span, bit pad,
                                                bit last);
    worked_window w = new;
    w.open_at = x - 2 * OUS_DET_WIN_BEATS + BeatSeen;
    w.close_at = x + BeatSeen;
    w.first = first;
    w.len = len;
    w.span = span;
    w.pad = pad;
    w.last = last;
    w.release_at = 0;
    return w;
  endfunction

  function automatic void self_check(ref string faults[$]);
    eng_sched m = new;
    worked_window plan[];
    eng_sched_window seen[int];
    eng_sched_window w;
    longint x;

    // Full-rate window j with j - 6 before it and j + 6 after it
    plan = new[3];
    plan[0] = full_window(Base - 96);
    plan[1] = full_window(Base);
    plan[2] = full_window(Base + 96);
    replay(m, plan, Base + 400, seen);
    w = seen[1];
    expect_cycle(faults, "full window backward start", w.bwd_start, Base + 22);
    expect_cycle(faults, "full window forward start", w.fwd_start, Base + 87);
    expect_cycle(faults, "full window last LIFO write", w.last_lifo_write(), Base + 105);
    expect_cycle(faults, "full window first LIFO read", w.first_lifo_read(), Base + 106);
    expect_cycle(faults, "full window first LLR write", w.pair_written(0), Base + 110);
    expect_cycle(faults, "full window last LLR write", w.pair_written(w.lp() / 2 - 1), Base + 173);
    for (int r = 0; r < OUS_DET_ROWS; r++) begin
      expect_cycle(faults, $sformatf("full window row %0d complete", r), w.row_written(r),
                   Base + 113 + 4 * r);
      expect_cycle(faults, $sformatf("full window row %0d counted", r), w.row_counted(r),
                   Base + 114 + 4 * r);
    end
    expect_cycle(faults, "full window half free", w.half_freed(), Base + 167);
    expect_cycle(faults, "window j + 6 backward start", seen[2].bwd_start, Base + 118);
    expect_cycle(faults, "window j + 6 forward start", seen[2].fwd_start, Base + 183);

    // Slot for j + 6 freed by the release of j - 6 in cycle 182 at the
    // latest, and one cycle later for a later release
    plan[0].release_at = Base + 182;
    replay(m, plan, Base + 400, seen);
    expect_cycle(faults, "window j + 6 forward start, release in 182", seen[2].fwd_start,
                 Base + 183);
    plan[0].release_at = Base + 183;
    replay(m, plan, Base + 400, seen);
    expect_cycle(faults, "window j + 6 forward start, release in 183", seen[2].fwd_start,
                 Base + 184);

    // Backward interlock: j + 6 closed early may start from 106
    plan[0].release_at = 0;
    plan[2].open_at = Base + 30;
    plan[2].close_at = Base + 60;
    replay(m, plan, Base + 400, seen);
    expect_cycle(faults, "window j + 6 earliest backward start", seen[2].bwd_start, Base + 106);

    // eng_take of the full window's half, with the next open after it
    plan = new[2];
    plan[0] = full_window(Base);
    plan[1] = full_window(Base + 96);
    m.reset();
    replay(m, plan, Base + 166, seen);
    if (m.take) faults.push_back("eng_take high in the full window's last issue cycle");
    m.clock(Base + 167, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, '1, 0, 0);
    if (!m.take) faults.push_back("eng_take low in the cycle after the full window's last issue");

    // Full last window alone, and the window before a 32-baud last window
    x = Base;
    plan = new[1];
    plan[0] = tlast_window(x, 0, OUS_DET_WIN, OUS_DET_WIN, 0, 1);
    replay(m, plan, x + 400, seen);
    expect_cycle(faults, "full last window backward start", seen[0].bwd_start, x + 3);
    expect_cycle(faults, "full last window last LLR write",
                 seen[0].pair_written(seen[0].lp() / 2 - 1), x + 138);
    plan[0] = tlast_window(x, 0, OUS_DET_WIN, OUS_DET_WIN + OUS_DET_WARM, 0, 0);
    replay(m, plan, x + 400, seen);
    expect_cycle(faults, "window before a 32-baud last window, last LLR write",
                 seen[0].pair_written(seen[0].lp() / 2 - 1), x + 154);
  endfunction

endpackage
