// Reference model of the NCO and interpolators, beat by beat
package itp_ref_pkg;

  localparam int Lanes = 8;
  localparam int MaxReaders = 2;
  localparam int Slots = 7;
  localparam int FracW = 22;
  localparam longint One = longint'(1) <<< FracW;
  localparam longint BeatLen = 8 * One;
  localparam longint StepMin = 64'h4A4925;
  localparam longint AdjLimit = One / 8;
  localparam longint StepMax = 15 * One / 4;
  localparam longint StepReset = 2 * One;
  localparam int SfStart = 0;
  localparam int SfEnd = 1;
  localparam int SfActive = 2;
  localparam int SfZerr = 3;
  localparam int SfZoneLsb = 4;

  typedef struct {
    bit [7:0] sf;
    bit hold;
    int x[MaxReaders][Lanes];
    longint cfg_step;
    bit [31:0] cfg_acq;
    bit [31:0] cfg_limit;
  } beat_t;

  typedef struct {
    bit valid;
    longint adj;
    longint dstep;
    int epoch;
  } loop_t;

  // Acquisition outcome for a beat, as it arrives one cycle ahead of it
  typedef struct {
    bit handoff;
    bit closes;
    longint jump;
    longint step;
  } acq_t;

  typedef struct {
    // Slot bus
    int cnt;
    int lane[Slots];
    int mu[Slots];
    int z[MaxReaders][Slots];
    int bidx;
    int sidx;
    int epoch;
    bit track;
    bit [7:0] sf;
    bit hold;
    bit indexed;
    // NCO after the beat
    longint step;
    longint phase;
    longint ref_step;
    bit step_sat;
    bit freq_lim;
    // What happened, for the tests' coverage
    int n;
    int n0;
    int wrap;
    bit exact_wrap;
    bit exact_end;
    bit extra;
    bit adj_neg;
    bit adj_pos;
    bit adj_edge;
    bit adj_sat;
    bit handoff;
    bit applied;
    bit drop_epoch;
    bit drop_hold;
    bit drop_idle;
    bit sat_high;
    bit sat_low;
    bit lim_high;
    bit lim_low;
    bit hold_at_limit;
    bit start_hold_load;
  } rec_t;

  function automatic longint sat_signed(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    longint bottom = -(longint'(1) <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  // Cubic Lagrange interpolation at mu = k / 64 between x0 and x1
  function automatic int farrow(int xm1, int x0, int x1, int x2, int k);
    longint c1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2;
    longint c2 = 3 * xm1 - 6 * x0 + 3 * x1;
    longint c3 = -xm1 + 3 * x0 - 3 * x1 + x2;
    longint m1 = 16 * k;
    longint m2 = (k * k) / 4;
    longint m3 = (k * k * k) / 256;
    longint t = c1 * m1 + c2 * m2 + c3 * m3;
    return int'(sat_signed(x0 + ((t * 683 + (longint'(1) <<< 21)) >>> 22), 10));
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  class itp_ref;
    longint step;
    longint phase;
    longint ref_step;
    longint limit;
    bit limit_en;
    int epoch;
    bit epoch_step;
    int next_bidx;
    int last_sidx;
    bit closed;
    int handoff;
    bit bypass;
    bit seen_start;

    function new();
      reset();
    endfunction

    function void reset();
      step = StepReset;
      phase = 0;
      ref_step = StepReset;
      limit = 0;
      limit_en = 0;
      epoch = 0;
      epoch_step = 0;
      next_bidx = 0;
      last_sidx = 0;
      closed = 0;
      handoff = 0;
      bypass = 0;
      seen_start = 0;
    endfunction

    // One NCO beat. lr is the loop result and acq the acquisition outcome
    // registered in the cycle before.
    function rec_t nco(beat_t b, loop_t lr, acq_t acq);
      rec_t r;
      bit start = b.sf[SfStart] && !b.sf[SfZerr];
      bit active = b.sf[SfActive];
      bit steer = active && !start;
      bit jump;
      longint t;
      longint inst[9];
      longint x[Slots];
      longint q;
      longint v;
      longint a;
      longint ds;
      longint sum;
      longint bounded;
      int n0;
      int n;
      int m;

      r = '{default: 0};
      r.sf = b.sf;
      r.hold = b.hold;

      // Epoch: one more on a start beat and on the beat after a hand-off
      if (epoch_step) epoch = (epoch + 1) % 16;
      epoch_step = 0;
      if (start) epoch = (epoch + 1) % 16;
      r.epoch = epoch;
      t = start ? clamp(b.cfg_step, StepMin, StepMax) : step;

      // The hand-off beat is active and without hold
      jump = acq.handoff && steer && !b.hold;
      r.handoff = jump;

      // Loop result, taken only by an active beat after the start beat, and
      // saturated to an eighth of a sample
      a = 0;
      ds = 0;
      if (lr.valid && !acq.handoff) begin
        if (lr.epoch != epoch) r.drop_epoch = 1;
        else if (!steer) r.drop_idle = 1;
        else if (b.hold) r.drop_hold = 1;
        else begin
          r.applied = 1;
          a = clamp(lr.adj, -AdjLimit, AdjLimit - 1);
          ds = lr.dstep;
          r.adj_sat = (a != lr.adj);
          r.adj_edge = (a == -AdjLimit || a == AdjLimit - 1);
        end
      end

      // Regular instants
      n0 = 0;
      for (int j = 0; j <= 8; j++) begin
        inst[j] = phase + j * t;
        if (inst[j] < BeatLen) n0 = j + 1;
      end
      if (n0 > Slots) $fatal(1, "model: %0d instants at step %0h", n0, t);
      r.n0 = n0;
      r.exact_end = (inst[n0] == BeatLen);
      q = inst[n0] - BeatLen;
      for (int j = 0; j < n0; j++) x[j] = inst[j];

      // Next phase and the instant that a negative V adds
      n = n0;
      m = 0;
      if (jump) begin
        // From the moved instant on the instants are S_a apart
        v = q + acq.jump;
        if (v >= 0 && v < BeatLen - acq.step) begin
          phase = v;
        end else if (v >= BeatLen - acq.step) begin
          phase = v - acq.step;
          m = -1;
        end else if (n0 <= Slots - 1 && (inst[n0] + acq.jump) / One > inst[n0-1] / One) begin
          x[n0] = inst[n0] + acq.jump;
          n = n0 + 1;
          phase = v + acq.step;
          r.extra = 1;
        end else begin
          phase = v + acq.step;
          m = 1;
        end
      end else begin
        v = q + a;
        r.adj_neg = (a < 0);
        r.adj_pos = (a > 0);
        if (v >= 0) begin
          phase = v;
        end else begin
          if (n0 >= Slots) $fatal(1, "model: extra instant after %0d at step %0h", n0, t);
          x[n0] = inst[n0] + a;
          n = n0 + 1;
          phase = v + t;
          r.extra = 1;
        end
      end
      r.n = n;
      r.wrap = m;

      // Step, first match wins
      if (start) begin
        r.step_sat = (t != b.cfg_step);
        r.start_hold_load = b.hold && (t != step);
        step = t;
        ref_step = t;
        limit = b.cfg_limit[15:0];
        limit_en = b.cfg_limit[16];
      end else if (b.hold) begin
        r.hold_at_limit = active && limit_en && (step == ref_step - limit || step == ref_step + limit);
      end else if (jump) begin
        step = acq.step;
        ref_step = acq.step;
      end else if (active) begin
        sum = step + ds;
        bounded = limit_en ? clamp(sum, ref_step - limit, ref_step + limit) : sum;
        r.freq_lim = (bounded != sum);
        r.lim_low = (bounded > sum);
        r.lim_high = (bounded < sum);
        step = clamp(bounded, StepMin, StepMax);
        r.step_sat = (step != bounded);
        r.sat_low = (step > bounded);
        r.sat_high = (step < bounded);
      end
      if (jump) epoch_step = 1;
      r.step = step;
      r.phase = phase;
      r.ref_step = ref_step;

      // Slots
      r.cnt = active ? n : 0;
      for (int j = 0; j < r.cnt; j++) begin
        r.lane[j] = int'(x[j] / One);
        r.mu[j]   = int'((x[j] % One) / (One / 64));
        if (x[j] % One == 0) r.exact_wrap = 1;
      end

      // Indexes and tracking. The hand-off beat adds n + m.
      if (start) begin
        handoff = b.cfg_acq[15:0];
        bypass = b.cfg_acq[16];
        next_bidx = 0;
        last_sidx = 0;
        closed = 0;
        r.sidx = 0;
      end else begin
        last_sidx = (last_sidx + 8) % 65536;
        r.sidx = last_sidx;
      end
      // The indexes count from the first start beat after reset
      if (start) seen_start = 1;
      r.indexed = seen_start;
      r.bidx = next_bidx;
      if (active && bypass && r.bidx >= handoff) closed = 1;
      r.track = active && closed;
      if (active) next_bidx = (next_bidx + r.cnt + m + 65536) % 65536;
      if (acq.closes && !bypass) closed = 1;
      return r;
    endfunction

    // Interpolated samples of a beat, once the next beat is known. Reader
    // offsets are 0.
    function void interpolate(ref rec_t r, input beat_t prior, input beat_t b, input beat_t after);
      int x[Lanes+3];
      for (int reader = 0; reader < MaxReaders; reader++) begin
        x[0] = prior.x[reader][Lanes-1];
        for (int i = 0; i < Lanes; i++) x[i+1] = b.x[reader][i];
        x[Lanes+1] = after.x[reader][0];
        x[Lanes+2] = after.x[reader][1];
        for (int j = 0; j < Slots; j++) begin
          if (j < r.cnt)
            r.z[reader][j] = farrow(
                x[r.lane[j]], x[r.lane[j]+1], x[r.lane[j]+2], x[r.lane[j]+3], r.mu[j]
            );
          else r.z[reader][j] = 0;
        end
      end
    endfunction
  endclass

endpackage
