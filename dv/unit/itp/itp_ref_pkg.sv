// Reference model of the NCO and interpolators, beat by beat
package itp_ref_pkg;

  localparam int Lanes = 8;
  localparam int MaxReaders = 2;
  localparam int Slots = 7;
  localparam int FracW = 22;
  localparam longint One = longint'(1) <<< FracW;
  localparam longint BeatLen = 8 * One;
  localparam longint Guard = One / 64;
  localparam longint StepMin = 64'h492493;
  localparam longint StepMax = 15 * One / 4;
  localparam longint StepReset = 2 * One;
  localparam int SfStart = 0;
  localparam int SfEnd = 1;
  localparam int SfActive = 2;
  localparam int SfZerr = 3;

  typedef struct {
    bit [3:0] sf;
    bit hold;
    int x[MaxReaders][Lanes];
    longint cfg_step;
    bit [31:0] cfg_acq;
  } beat_t;

  typedef struct {
    bit valid;
    longint adj;
    longint dstep;
    int epoch;
  } loop_t;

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
    bit [3:0] sf;
    bit hold;
    bit indexed;
    // NCO after the beat
    longint step;
    longint phase;
    longint carry;
    bit step_sat;
    // What happened, for the tests' coverage
    int n;
    bit exact_wrap;
    bit exact_end;
    bit clamp_high;
    bit clamp_low;
    bit carry_in;
    bit carry_sat;
    bit carry_drop;
    bit applied;
    bit drop_epoch;
    bit drop_hold;
    bit drop_idle;
    bit sat_high;
    bit sat_low;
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

  class itp_ref;
    longint step;
    longint phase;
    longint carry;
    int epoch;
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
      carry = 0;
      epoch = 0;
      next_bidx = 0;
      last_sidx = 0;
      closed = 0;
      handoff = 0;
      bypass = 0;
      seen_start = 0;
    endfunction

    // One NCO beat. lr is the loop result registered in the cycle before.
    function rec_t nco(beat_t b, loop_t lr);
      rec_t r;
      bit start = b.sf[SfStart] && !b.sf[SfZerr];
      bit active = b.sf[SfActive];
      bit steer = active && !start;
      longint t;
      longint inst[8];
      longint q;
      longint v;
      longint u;
      longint a;
      longint ds;
      longint c_in;
      longint sum;
      int n;

      r = '{default: 0};
      r.sf = b.sf;
      r.hold = b.hold;

      // Epoch and the step in use
      if (start) epoch = (epoch + 1) % 16;
      r.epoch = epoch;
      t = b.cfg_step;
      if (start) begin
        if (t < StepMin) t = StepMin;
        if (t > StepMax) t = StepMax;
      end else begin
        t = step;
      end

      // Loop result, taken only by an active beat after the start beat
      a  = 0;
      ds = 0;
      if (lr.valid) begin
        if (lr.epoch != epoch) r.drop_epoch = 1;
        else if (!steer) r.drop_idle = 1;
        else if (b.hold) r.drop_hold = 1;
        else begin
          r.applied = 1;
          a = lr.adj;
          ds = lr.dstep;
        end
      end

      // Instants
      n = 0;
      for (int j = 0; j < 8; j++) begin
        inst[j] = phase + j * t;
        if (inst[j] < BeatLen) n = j + 1;
      end
      if (n > Slots) $fatal(1, "model: %0d instants at step %0h", n, t);
      r.n = n;
      r.exact_end = (inst[n] == BeatLen);

      // Next phase and carry
      c_in = steer ? carry : 0;
      r.carry_drop = !steer && carry != 0;
      r.carry_in = (c_in != 0);
      q = inst[n] - BeatLen;
      v = q + a + c_in;
      u = BeatLen - t - Guard;
      phase = v;
      if (phase < 0) begin
        phase = 0;
        r.clamp_low = 1;
      end
      if (phase > u) begin
        phase = u;
        r.clamp_high = 1;
      end
      carry = sat_signed(v - phase, 26);
      r.carry_sat = (carry != v - phase);

      // Step, first match wins
      if (start) begin
        r.step_sat = (t != b.cfg_step);
        r.start_hold_load = b.hold && (t != step);
        step = t;
      end else if (b.hold) begin
        step = step;
      end else if (active) begin
        sum = step + ds;
        if (sum < StepMin) begin
          sum = StepMin;
          r.step_sat = 1;
          r.sat_low = 1;
        end
        if (sum > StepMax) begin
          sum = StepMax;
          r.step_sat = 1;
          r.sat_high = 1;
        end
        step = sum;
      end
      r.step  = step;
      r.phase = phase;
      r.carry = carry;

      // Slots
      r.cnt   = active ? n : 0;
      for (int j = 0; j < r.cnt; j++) begin
        r.lane[j] = int'(inst[j] / One);
        r.mu[j]   = int'((inst[j] % One) / (One / 64));
        if (inst[j] % One == 0) r.exact_wrap = 1;
      end

      // Indexes and tracking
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
      if (active) next_bidx = (next_bidx + r.cnt) % 65536;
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
