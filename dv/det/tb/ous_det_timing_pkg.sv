// Cycle model of a sector sent to an idle detector

package ous_det_timing_pkg;
  `include "ous_det_defs.vh"

  // One window as the input unit cuts it and an engine runs it
  class ous_det_timing_window;
    int index;
    int engine;
    int len;
    int span;
    int pad;
    bit last;
    int tail;
    int warm_steps;
    bit cancelled;
    longint open_issue;
    longint open_seen;
    longint close_seen;
    longint cancel_seen;
    longint back_start;
    longint fwd_start;
    longint released;

    function new(int index);
      this.index = index;
      engine = -1;
      warm_steps = (index == 0) ? 0 : OUS_DET_WARM / 2;
      cancelled = 1'b0;
      open_issue = -1;
      open_seen = -1;
      close_seen = -1;
      cancel_seen = -1;
      back_start = -1;
      fwd_start = -1;
      released = -1;
    endfunction

    function int padded();
      return last ? len + pad : len;
    endfunction

    function int back_steps();
      return span / 2;
    endfunction

    function int fwd_steps();
      return padded() / 2 + warm_steps;
    endfunction

    function int rows();
      return (len + OUS_DET_LANES - 1) / OUS_DET_LANES;
    endfunction

    // Cycle at whose end LLR pair q (bauds s + 2q, s + 2q + 1) is written
    function longint pair_written(int q);
      return fwd_start + warm_steps + q + OUS_DET_LAT_BM + OUS_DET_LAT_LLR;
    endfunction

    // First cycle in which eng_ob_rows counts row r
    function longint row_counted(int r);
      int q;
      q = (OUS_DET_LANES / 2) * r + OUS_DET_LANES / 2 - 1;
      if (q > padded() / 2 - 1) q = padded() / 2 - 1;
      return pair_written(q) + 1;
    endfunction

    function int rows_counted(longint t);
      int count;
      count = 0;
      if (fwd_start < 0) return 0;
      for (int r = 0; r < rows(); r++) if (row_counted(r) <= t) count++;
      return count;
    endfunction

    // First cycle in which eng_take may see the half free, -1 while held
    function longint half_free();
      if (cancelled) return cancel_seen + 1;
      if (fwd_start < 0) return -1;
      return fwd_start + fwd_steps();
    endfunction

    function bit held(longint t);
      return open_seen >= 0 && open_seen <= t && (half_free() < 0 || t < half_free());
    endfunction

    function bit open_at(longint t);
      return open_seen >= 0 && open_seen <= t && !(close_seen >= 0 && t > close_seen) &&
          !(cancel_seen >= 0 && t > cancel_seen);
    endfunction
  endclass

  // Order FIFO entry: a window, a sector end or both
  class ous_det_timing_entry;
    ous_det_timing_window window;
    bit has_end;
    int tail;
    longint pushed;
    longint taken;
    int next_row;
    bit window_done;

    function new(ous_det_timing_window window, bit has_end, int tail, longint pushed);
      this.window = window;
      this.has_end = has_end;
      this.tail = tail;
      this.pushed = pushed;
      taken = -1;
      next_row = 0;
      window_done = (window == null);
    endfunction

    function int rows_needed();
      if (window == null) return 0;
      return window.last ? (window.len - tail) / OUS_DET_LANES : OUS_DET_ROWS;
    endfunction
  endclass

  // Beat m of the sector is accepted in cycle m, one a cycle from an idle
  // input, with the output always ready and every engine idle. Cycles are
  // counted from the first beat's acceptance.
  class ous_det_timing;
    localparam int Phases = OUS_DET_WIN_BEATS;
    localparam int OpenPhase = Phases - OUS_DET_PRE_BEATS;
    localparam int ClosePhase = OUS_DET_WARM_BEATS - 1;
    localparam int IssueDelay = 1;
    localparam int SeenDelay = 1;
    localparam int PortDelay = 3;

    // Engine the turn pointer names before the sector
    int first_engine;
    // Cycles from a release decided by the output unit to a free slot
    int release_to_free;

    int beats;
    int bauds;
    int tail;
    ous_det_timing_window windows[$];
    ous_det_timing_window last_window;
    longint beat_decided[$];
    longint beat_valid[$];
    int latency;
    string problems[$];

    // Engines, input and output unit
    protected ous_det_timing_window on_engine[OUS_DET_ENGINES][$];
    protected ous_det_timing_window last_back[OUS_DET_ENGINES];
    protected ous_det_timing_window last_fwd[OUS_DET_ENGINES];
    protected longint last_open[OUS_DET_ENGINES];
    protected int turn;
    protected ous_det_timing_entry entries[$];
    protected int fifo_head;
    protected ous_det_timing_entry queue[$];

    function new();
      first_engine = 0;
      release_to_free = 2;
    endfunction

    // Sector of `full_beats` beats of eight bauds and a TLAST beat of
    // `tail_bauds` (0 to 8). Fills beat_valid and latency.
    function void predict(int full_beats, int tail_bauds);
      longint limit;
      beats = full_beats + 1;
      tail = tail_bauds;
      bauds = OUS_DET_LANES * full_beats + tail_bauds;
      windows.delete();
      last_window = null;
      beat_decided.delete();
      beat_valid.delete();
      problems.delete();
      entries.delete();
      queue.delete();
      fifo_head = 0;
      turn = first_engine;
      for (int e = 0; e < OUS_DET_ENGINES; e++) begin
        on_engine[e].delete();
        last_back[e] = null;
        last_fwd[e]  = null;
        last_open[e] = -10;
      end

      limit = beats + 4000;
      for (longint t = 0; beat_decided.size() < beats; t++) begin
        if (t - IssueDelay >= 0 && t - IssueDelay < beats) issue(int'(t - IssueDelay), t);
        for (int e = 0; e < OUS_DET_ENGINES; e++) run_sequencer(e, t);
        output_unit(t);
        if (t > limit) begin
          problem($sformatf("%0d of %0d beats decided after %0d cycles", beat_decided.size(), beats,
                            t));
          break;
        end
      end

      foreach (beat_decided[k]) begin
        longint valid;
        valid = beat_decided[k] + PortDelay;
        if (k > 0 && valid <= beat_valid[k-1]) valid = beat_valid[k-1] + 1;
        beat_valid.push_back(valid);
      end
      latency = (beat_valid.size() == beats) ? int'(beat_valid[beats-1] - (beats - 1)) : -1;
      check_geometry();
    endfunction

    function void problem(string text);
      problems.push_back($sformatf("%0d bauds, TLAST with %0d: %s", bauds, tail, text));
    endfunction

    // Input unit: the beat accepted in cycle m issues in cycle t = m + 1
    protected function void issue(int m, longint t);
      int phase;
      int own;
      bit last;
      int taken;
      phase = m % Phases;
      own = m / Phases;
      last = (m == beats - 1);
      taken = last ? tail : OUS_DET_LANES;

      if (!last) begin
        if (m == 0) open(0, t);
        if (phase == OpenPhase) open(own + 1, t);
        if (phase == ClosePhase && own >= 1) close(own - 1, t, OUS_DET_WIN, OUS_DET_WIN + OUS_DET_WARM, 0, 0, 0);
        if (phase == 0) push(windows[own], 1'b0, 0, t);
        return;
      end

      // TLAST beat
      if (m == 0 && taken == 0) begin
        push(null, 1'b1, 0, t);
        return;
      end
      if (m == 0) open(0, t);
      if (phase == 0 && taken == 0) begin
        cancel(own, t);
        close(own - 1, t, OUS_DET_WIN, OUS_DET_WIN, 0, 1, 0);
      end else begin
        int len;
        int pad;
        len = OUS_DET_LANES * phase + taken;
        pad = taken % 2;
        close(own, t, len, len + pad, pad, 1, taken);
        if (phase < OUS_DET_WARM_BEATS && own >= 1)
          close(own - 1, t, OUS_DET_WIN, OUS_DET_WIN + len + pad, pad, 0, 0);
      end
      if (phase > OpenPhase) cancel(own + 1, t);
      push((phase == 0 && taken > 0) ? windows[own] : null, 1'b1, taken, t);
    endfunction

    // Dealt in turn from the engine after the last one that took a window
    protected function void open(int index, longint t);
      ous_det_timing_window window;
      window = new(index);
      window.open_issue = t;
      window.open_seen = t + SeenDelay;
      if (windows.size() != index) problem($sformatf("window %0d opened out of order", index));
      windows.push_back(window);
      for (int k = 0; k < OUS_DET_ENGINES; k++) begin
        int e;
        e = (turn + k) % OUS_DET_ENGINES;
        if (can_take(e, t)) begin
          window.engine = e;
          last_open[e] = t;
          on_engine[e].push_back(window);
          turn = (e + 1) % OUS_DET_ENGINES;
          return;
        end
      end
      problem($sformatf("window %0d finds no engine in cycle %0d, so the input would wait", index, t));
    endfunction

    protected function bit can_take(int e, longint t);
      int held;
      if (last_open[e] == t - 1) return 1'b0;
      held = 0;
      for (int k = 0; k < on_engine[e].size(); k++) begin
        if (on_engine[e][k].open_at(t)) return 1'b0;
        if (on_engine[e][k].held(t)) held++;
      end
      return held < 2;
    endfunction

    protected function void close(int index, longint t, int len, int span, int pad, bit last,
                                  int tail);
      ous_det_timing_window window;
      if (index >= windows.size()) begin
        problem($sformatf("window %0d closed but never opened", index));
        return;
      end
      window = windows[index];
      window.len = len;
      window.span = span;
      window.pad = pad;
      window.last = last;
      window.tail = tail;
      window.close_seen = t + SeenDelay;
      if (last) last_window = window;
    endfunction

    protected function void cancel(int index, longint t);
      if (index >= windows.size()) begin
        problem($sformatf("window %0d cancelled but never opened", index));
        return;
      end
      windows[index].cancelled = 1'b1;
      windows[index].cancel_seen = t + SeenDelay;
    endfunction

    protected function void push(ous_det_timing_window window, bit has_end, int tail, longint t);
      ous_det_timing_entry entry;
      entry = new(window, has_end, tail, t);
      entries.push_back(entry);
      if (entries.size() - fifo_head > OUS_DET_ORDER_DEPTH)
        problem($sformatf("order FIFO full in cycle %0d, so the input would wait", t));
    endfunction

    // Window sequencer: each pass starts in the first cycle its conditions hold
    protected function void run_sequencer(int e, longint t);
      ous_det_timing_window back;
      ous_det_timing_window fwd;
      ous_det_timing_window previous;
      int buffered;

      back = null;
      fwd = null;
      previous = null;
      for (int k = 0; k < on_engine[e].size(); k++) begin
        ous_det_timing_window window;
        window = on_engine[e][k];
        if (window.cancelled) continue;
        if (fwd == null && window.back_start >= 0 && window.fwd_start < 0) fwd = window;
        if (back == null && window.back_start < 0) back = window;
        else if (back == null) previous = window;
      end

      if (back != null && back.close_seen >= 0 && t >= back.close_seen + 1 &&
          (last_back[e] == null || t >= last_back[e].back_start + last_back[e].back_steps()) &&
          (previous == null ||
           (previous.fwd_start >= 0 && t >= previous.fwd_start + previous.warm_steps + 3))) begin
        back.back_start = t;
        last_back[e] = back;
      end

      buffered = 0;
      for (int k = 0; k < on_engine[e].size(); k++)
        if (on_engine[e][k].fwd_start >= 0 && on_engine[e][k].fwd_start < t &&
            (on_engine[e][k].released < 0 || t < on_engine[e][k].released + release_to_free))
          buffered++;
      if (fwd != null && t >= fwd.back_start + ((fwd.back_steps() > fwd.warm_steps) ?
          fwd.back_steps() - fwd.warm_steps : 0) + 1 &&
          (last_fwd[e] == null || t >= last_fwd[e].fwd_start + last_fwd[e].fwd_steps()) &&
          buffered <= 1) begin
        fwd.fwd_start = t;
        last_fwd[e] = fwd;
      end
    endfunction

    // The engine shows a window once every older one on it is released
    protected function bit shown(ous_det_timing_window window, longint t);
      if (window.fwd_start < 0 || t <= window.fwd_start) return 1'b0;
      for (int k = 0; k < on_engine[window.engine].size(); k++) begin
        ous_det_timing_window older;
        older = on_engine[window.engine][k];
        if (older == window) break;
        if (older.cancelled) continue;
        if (older.released < 0 || t < older.released + 2) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Output unit: decide from the head entry, then refill the queue of two
    protected function void output_unit(longint t);
      bit used_up;
      used_up = 1'b0;
      if (queue.size() > 0 && queue[0].taken < t) begin
        ous_det_timing_entry entry;
        entry = queue[0];
        if (!entry.window_done && entry.next_row == entry.rows_needed()) entry.window_done = 1'b1;
        if (!entry.window_done) begin
          ous_det_timing_window window;
          window = entry.window;
          if (shown(window, t) && window.rows_counted(t) > entry.next_row) begin
            beat_decided.push_back(t);
            entry.next_row++;
            if (entry.next_row == entry.rows_needed()) begin
              entry.window_done = 1'b1;
              if (!window.last) window.released = t;
              if (!entry.has_end) used_up = 1'b1;
            end
          end
        end else if (entry.has_end) begin
          if (entry.tail > 0) begin
            if (last_window == null) problem("a tail row without a last window");
            else if (shown(last_window, t) &&
                     last_window.rows_counted(t) > (last_window.len - entry.tail) / OUS_DET_LANES) begin
              beat_decided.push_back(t);
              last_window.released = t;
              used_up = 1'b1;
            end
          end else begin
            beat_decided.push_back(t);
            if (last_window != null) last_window.released = t;
            used_up = 1'b1;
          end
        end else used_up = 1'b1;
      end
      if (used_up) void'(queue.pop_front());

      if (fifo_head < entries.size() && entries[fifo_head].pushed < t &&
          (fifo_head == 0 || entries[fifo_head-1].taken < t) && queue.size() < 2) begin
        entries[fifo_head].taken = t;
        queue.push_back(entries[fifo_head]);
        fifo_head++;
      end
    endfunction

    // The windows cut from the beats against the window rule of the datapath
    protected function void check_geometry();
      int count;
      int padded_bauds;
      int kept;
      padded_bauds = bauds + bauds % 2;
      count = (bauds + OUS_DET_WIN - 1) / OUS_DET_WIN;
      kept = 0;
      foreach (windows[j]) begin
        int s;
        int len;
        int lp;
        int eb;
        if (windows[j].cancelled) continue;
        kept++;
        s = OUS_DET_WIN * j;
        len = (bauds - s < OUS_DET_WIN) ? bauds - s : OUS_DET_WIN;
        lp = (s + len == bauds) ? len + bauds % 2 : len;
        eb = (s + OUS_DET_WIN + OUS_DET_WARM < padded_bauds) ? s + OUS_DET_WIN + OUS_DET_WARM :
            padded_bauds;
        if (windows[j].len != len || windows[j].padded() != lp || windows[j].span != eb - s ||
            windows[j].last != (j == count - 1))
          problem($sformatf("window %0d cut as L %0d, Lp %0d, span %0d, last %b; expected %0d, %0d, %0d, %b",
                            j, windows[j].len, windows[j].padded(), windows[j].span,
                            windows[j].last, len, lp, eb - s, j == count - 1));
      end
      if (kept != count) problem($sformatf("%0d windows, expected %0d", kept, count));
    endfunction

    // The worked cycle counts of the datapath and input-output pages
    function void self_check(ref string failures[$]);
      ous_det_timing_window window;
      ous_det_timing_window later;
      longint base;
      longint x;

      // Full rate: window 7 of a 4,384-baud sector, own first beat in cycle 0
      predict(548, 0);
      take_problems(failures);
      base = OUS_DET_WIN_BEATS * 7;
      window = windows[7];
      expect_cycle(failures, "full rate: open seen", window.open_seen - base, -3);
      expect_cycle(failures, "full rate: close seen", window.close_seen - base, 21);
      expect_cycle(failures, "full rate: first backward step", window.back_start - base, 22);
      expect_cycle(failures, "full rate: last backward step",
                   window.back_start + window.back_steps() - 1 - base, 101);
      expect_cycle(failures, "full rate: first LIFO write",
                   window.back_start + 4 + (window.span - window.padded()) / 2 - base, 42);
      expect_cycle(failures, "full rate: last LIFO write",
                   window.back_start + 3 + window.span / 2 - base, 105);
      expect_cycle(failures, "full rate: first forward step", window.fwd_start - base, 87);
      expect_cycle(failures, "full rate: last forward step",
                   window.fwd_start + window.fwd_steps() - 1 - base, 166);
      expect_cycle(failures, "full rate: first LIFO read",
                   window.fwd_start + 3 + window.warm_steps - base, 106);
      expect_cycle(failures, "full rate: last LIFO read",
                   window.fwd_start + 3 + window.fwd_steps() - 1 - base, 169);
      expect_cycle(failures, "full rate: first LLRs written", window.pair_written(0) - base, 110);
      expect_cycle(failures, "full rate: last LLRs written",
                   window.pair_written(window.padded() / 2 - 1) - base, 173);
      for (int r = 0; r < OUS_DET_ROWS; r++)
        expect_cycle(failures, $sformatf("full rate: row %0d counted", r),
                     window.row_counted(r) - base, 114 + 4 * r);
      expect_cycle(failures, "full rate: eng_take sees the half free", window.half_free() - base, 167);
      later = windows[13];
      expect_cycle(failures, "full rate: window j + 6 on the same engine", later.engine,
                   window.engine);
      expect_cycle(failures, "full rate: backward of window j + 6 allowed from",
                   window.fwd_start + window.warm_steps + 3 - base, 106);
      expect_cycle(failures, "full rate: backward of window j + 6 starts", later.back_start - base,
                   118);
      expect_cycle(failures, "full rate: window j - 6 on the same engine", windows[1].engine,
                   window.engine);
      if (windows[1].released + 1 - base > 182)
        failures.push_back($sformatf("full rate: window j - 6 released on the port in %0d, after 182",
                                     windows[1].released + 1 - base));
      later = windows[19];
      expect_cycle(failures, "full rate: window j + 12 on the same engine", later.engine,
                   window.engine);
      expect_cycle(failures, "full rate: open of window j + 12 issued", later.open_issue - base, 188);
      expect_cycle(failures, "full rate: forward of window j + 12 less two after the last LLRs",
                   later.fwd_start - release_to_free - window.pair_written(window.padded() / 2 - 1),
                   104);

      // A full last window alone: 256 bauds, TLAST with TKEEP 0 on phase 0
      predict(32, 0);
      take_problems(failures);
      x = beats - 1;
      expect_cycle(failures, "256 bauds: last window's backward start", windows[1].back_start - x, 3);
      expect_cycle(failures, "256 bauds: last window's last LLRs", windows[1].pair_written(63) - x, 138);

      // Window previous a last window of 32 bauds, closed by the same TLAST
      predict(35, 8);
      take_problems(failures);
      x = beats - 1;
      expect_cycle(failures, "288 bauds, TKEEP 0xFF: span of window 1", windows[1].span, 160);
      expect_cycle(failures, "288 bauds, TKEEP 0xFF: backward start of window 1",
                   windows[1].back_start - x, 3);
      expect_cycle(failures, "288 bauds, TKEEP 0xFF: last LLRs of window 1",
                   windows[1].pair_written(63) - x, 154);

      // A row with nothing in front of it reaches the port three cycles
      // after it is counted
      predict(8, 0);
      take_problems(failures);
      for (int r = 0; r < windows[0].rows(); r++)
        expect_cycle(failures, $sformatf("64 bauds: row %0d from counted to the port", r),
                     beat_valid[r] - windows[0].row_counted(r), 3);

      predict(0, 0);
      take_problems(failures);
      expect_cycle(failures, "empty sector: TLAST in to TLAST out", latency, 6);

      // Descriptors of the 301-baud example
      predict(37, 5);
      take_problems(failures);
      expect_cycle(failures, "301 bauds: windows", windows.size(), 3);
      expect_cycle(failures, "301 bauds: close of window 0 seen", windows[0].close_seen, 19 + 2);
      expect_cycle(failures, "301 bauds: span of window 0", windows[0].span, 160);
      expect_cycle(failures, "301 bauds: close of window 1 seen", windows[1].close_seen, 35 + 2);
      expect_cycle(failures, "301 bauds: span of window 1", windows[1].span, 160);
      expect_cycle(failures, "301 bauds: L of window 2", windows[2].len, 45);
      expect_cycle(failures, "301 bauds: span of window 2", windows[2].span, 46);
      expect_cycle(failures, "301 bauds: pad of window 2", windows[2].pad, 1);
      expect_cycle(failures, "301 bauds: tail of window 2", windows[2].tail, 5);

      predict(17, 3);
      take_problems(failures);
      expect_cycle(failures, "TLAST on phase 1 with 3 bauds: span before", windows[0].span, 140);
      expect_cycle(failures, "TLAST on phase 1 with 3 bauds: pad before", windows[0].pad, 1);

      predict(48, 0);
      take_problems(failures);
      expect_cycle(failures, "384 bauds: engine of window 2", windows[2].engine,
                   (first_engine + 2) % OUS_DET_ENGINES);

      // Every framing: no wait at the input, windows as the datapath cuts
      // them, and every window closed by TLAST and alone on its engine
      // starts its backward pass three cycles after it
      for (int full = 0; full <= 4384 / OUS_DET_LANES; full++)
        for (int n = 0; n <= OUS_DET_LANES; n++) begin
          if (OUS_DET_LANES * full + n > 4384) continue;
          predict(full, n);
          take_problems(failures);
          x = beats - 1;
          foreach (windows[j])
            if (!windows[j].cancelled && windows[j].close_seen == x + IssueDelay + SeenDelay &&
                alone_on_engine(windows[j], x + 3) && windows[j].back_start != x + 3)
              failures.push_back($sformatf(
                                 "%0d bauds, TLAST with %0d: window %0d closed by TLAST starts its backward pass in x + %0d",
                                 bauds, n, j, windows[j].back_start - x));
        end
      check_release_margin(failures);
    endfunction

    // The slot of a released window is free two cycles after the release
    // is decided. A sector alone must come out the same with one cycle less
    // or more, so that no beat of it hangs on this one rule.
    protected function void check_release_margin(ref string failures[$]);
      for (int full = 0; full <= 4384 / OUS_DET_LANES; full += 7)
        for (int n = 0; n <= OUS_DET_LANES; n += 4) begin
          longint want[$];
          if (OUS_DET_LANES * full + n > 4384) continue;
          release_to_free = 2;
          predict(full, n);
          want = beat_valid;
          for (int delay = 1; delay <= 3; delay += 2) begin
            release_to_free = delay;
            predict(full, n);
            if (beat_valid != want)
              failures.push_back($sformatf("%0d bauds, TLAST with %0d: beats move with a slot free %0d cycles after the release",
                                           bauds, n, delay));
          end
        end
      release_to_free = 2;
    endfunction

    protected function bit alone_on_engine(ous_det_timing_window window, longint t);
      for (int k = 0; k < on_engine[window.engine].size(); k++)
        if (on_engine[window.engine][k] != window && on_engine[window.engine][k].held(t))
          return 1'b0;
      return 1'b1;
    endfunction

    protected function void take_problems(ref string failures[$]);
      foreach (problems[k]) failures.push_back(problems[k]);
    endfunction

    protected function void expect_cycle(ref string failures[$], input string what, longint got,
                                         longint want);
      if (got != want) failures.push_back($sformatf("%s: %0d, expected %0d", what, got, want));
    endfunction
  endclass
endpackage
