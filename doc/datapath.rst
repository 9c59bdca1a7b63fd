Datapath specification
======================

This page fixes every number format, rounding, saturation and latency of the
Ouessant-RC datapath, so that a bit-true model can be written from it alone.
The register fields it names are laid out in the interface specification
(interface.rst).

Conventions
-----------

All arithmetic is on two's-complement integers. ``x >>> k`` is an arithmetic
right shift (floor division by 2^k). ``sat_n(x)`` clamps ``x`` to the signed
``n``-bit range ``[-2^(n-1), 2^(n-1) - 1]``, and ``usat_n(x)`` clamps to
``[0, 2^n - 1]``. ``round_k(x) = (x + 2^(k-1)) >>> k`` rounds half up.
Every width named below is a localparam in ``ous_defs.vh``.

Beats and sectors
-----------------

The block receives one ADC beat of 8 samples every cycle. Lane 0 is the
oldest sample of a beat. Sample ``8b + i`` of the reader is lane ``i`` of beat
``b``.

The read gate is sampled with the ADC beat of the same cycle. Each beat
carries four sector flags down the pipeline:

========== ==============================================================
flag       set on
========== ==============================================================
start      the first beat with the read gate seen high (a rise)
active     every beat with the read gate high in an open sector
end        the first beat with the read gate seen low after a sector
zone_err   a rise on a stale, loading or invalid zone
========== ==============================================================

A rise with ``zone_err`` opens a sector that is closed on the same beat:
that beat has start, end and zone_err set and active clear. The rest of that
read-gate pulse is ignored, and no end beat follows when the gate falls.
Otherwise a sector is the run of active beats from its start beat up to the
beat before its end beat. The end beat carries no samples.

Every unit captures the staging fields it uses (zone and global) when a
start beat without zone_err reaches it, and keeps them until its next
start. The front end captures on the cycle after the rise, so the fields
are those staged when the read gate rose.

Latencies
---------

Cycle ``b`` is the cycle in which ADC beat ``b`` is on ``adc_data``. The
latencies below are exact and the RTL must keep them.

==================================== =========== ==========================
event                                cycle       localparam
==================================== =========== ==========================
sector flags of beat b registered    b + 1       OUS_LAT_CTL
front-end output of beat b           b + 3       OUS_LAT_FE
equalizer output of beat b           b + 7       OUS_LAT_FSE
look-ahead delay output of beat b    b + 27      OUS_LAD_DEPTH (20)
NCO computes the instants of beat b  b + 27      OUS_LAT_NCO
interpolated slots of beat b         b + 31      OUS_LAT_ITP (4)
decisions of beat b                  b + 33      OUS_LAT_TL (2)
sync verdict and stream bus          b + 35      OUS_LAT_SM (2)
FIFO write of a beat completed by b  end of b+36 OUS_LAT_PCK (2)
first cycle it can show on TVALID    b + 37
==================================== =========== ==========================

The timing loop has a delay of ``OUS_LAT_LOOP = 9`` NCO beats. The phase
adjustment and step increment derived from the bauds of NCO beat ``t``
enter the NCO recurrence of beat ``t + 9``. The interpolator output of beat
``t`` appears in cycle ``t + 31`` and the NCO uses the result in cycle
``t + 36``, so the path from interpolator output back to the NCO is 5 cycles
(two for the slicer, one for the detector, one for the loop filter and one
NCO input register). From NCO to NCO it is 9 cycles. ``ous_2r`` places
the joint equalizer between the interpolator and the slicer, which moves
every event from the decisions on by 3 cycles; its table is in the
dual-reader section below.

Front end (ous_fe)
------------------

The front end removes the DC offset, applies the gain and flags thermal
asperities and dropouts. Let ``c_i`` be the 6-bit ADC sample of lane ``i``.

Offset and gain::

    dcq   = dc_acc >>> 4                         (10-bit signed)
    u_i   = 16 * c_i - dcq                       (11-bit signed)
    v_i   = sat_8(round_10(u_i * g))             (FE output, 8-bit signed)
    g     = gain_acc >> 8                        (12 bits, 4.8 format)

``dc_acc`` is a 14-bit signed register in units of 2^-8 ADC LSB, reset to 0.
``gain_acc`` is a 20-bit unsigned register, reset to 0x10000 (a gain of 1.0).
At unit gain the FE output is 4 times the ADC code.

Loop updates from beat ``b``, made only when beat ``b`` is active, its hold
flag is clear and the loop is enabled in FE_CTRL::

    e_dc     = sum_i u_i                                       (14-bit)
    dc_acc   = sat_14(dc_acc + (e_dc >>> k_dc))
    mag      = sum_i |v_i|                                     (11-bit)
    e_g      = 8 * gref - mag                                  (13-bit)
    gain_acc = usat_20(gain_acc + ((e_g * 256) >>> k_g))

An update from beat ``b`` first applies to beat ``b + 3``, so beats ``b + 1``
and ``b + 2`` still use the values from before it. When a start beat
reaches the front end and GAIN_LOAD is set in FE_CTRL, ``gain_acc`` is loaded
with ``FE_GAIN << 8`` and that start beat already uses the loaded gain. The
load replaces any update that would first apply to the start beat, and
updates that apply later are added to the loaded value. The offset and gain
are otherwise kept across sectors and while the read gate is low.

Asperity detector. With ``s_b = sum_i c_i`` (raw samples, 9-bit), the short
moving average is ``m_b = s_b + s_(b-1)``. Beat ``b`` exceeds when
``|m_b| > ta_thresh`` and ``ta_thresh`` is not 0. The asperity flag is set on
an exceeding beat and on the ``ta_hang`` beats after the last exceeding beat.

Dropout detector. It measures the magnitude before the gain, so that a weak
but healthy signal is never held against the gain loop that would level
it: ``mu_b = sum_i |u_i|`` (14-bit, units of 2^-4 LSB). A beat is low when
``mu_b < do_thresh`` and ``do_thresh`` is not 0. The defect flag is set on the
beat that completes ``do_count`` consecutive low beats (``do_count`` of 0
counts as 1) and on every following low beat, and clears on the first beat
that is not low.

Both detectors run on every beat, inside a sector or not, with the
thresholds captured at the last start beat. Their hangover and run counters
are not cleared at a start, and the run counter stops at 255.

The hold flag of a beat is the OR of its asperity and defect flags, and it
is carried with the beat to every later unit. The thresholds come from the
TA_CTRL and DROPOUT_CTRL registers, captured at the front end's start beat.

Equalizer (ous_fse)
-------------------

A 16-tap FIR runs at the ADC rate on the FE output ``v``. For sample ``n``::

    y_n = sat_10(round_8(sum_{m=0..15} h_m * v_(n-m)))

The taps ``h_m`` are signed 10-bit values with 9 fractional bits, captured
from zone words FSE_TAP at the equalizer's start beat. The whole start beat,
including the outputs whose history reaches into earlier beats, uses the
new taps. A main tap of 256 (0.5) passes ``v`` unchanged. The history is
never cleared; after reset it is 0.

Sign-sign LMS adaptation is specified with its RTL. Until then the taps stay
as loaded, whatever LMS_EN says.

Look-ahead delay
----------------

A fixed delay of 20 beats of equalizer output, flags and hold.

NCO and interpolators (ous_itp)
-------------------------------

Step, phase and the instants of a beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The NCO holds the step ``S`` (24-bit unsigned, 2.22 format, samples per
baud), the phase ``P`` (25-bit unsigned, 3.22, the position of the next
instant in the current beat, always in [0, 8)), a carry ``C`` (26-bit signed,
3.22) and the epoch ``E`` (4 bits). Values below are in units of 2^-22 sample.

After reset ``S`` is 2.0 (``OUS_STEP_RESET``), and ``P``, ``C`` and ``E`` are 0.
The baud and sample indexes are undefined until the first start beat. The
NCO registers the multiples of the zone step one cycle ahead of the start
beat, which is safe because the capture lock keeps the staging steady from
the rise until every unit has captured.
A zone-error beat is not a start beat for the NCO or any later unit. It is
treated as a beat that is not active.

For NCO beat ``t`` the step in use is ``T``: the zone step ``STEP`` on a
start beat, clamped to [OUS_STEP_MIN, OUS_STEP_MAX], otherwise the value of
``S``. The instants are::

    c_j = P + j * T        for j = 0 .. 7
    n   = number of j with c_j < 8 * 2^22     (1 .. 7)

Instant ``j < n`` lies in lane ``floor(c_j / 2^22)`` with
``mu = (c_j >> 16) & 63``, the top six fractional bits, truncated. Because
``T`` is at least ``OUS_STEP_MIN`` (8/7 sample, rounded up), a lane holds at
most one instant and ``n`` is at most 7.

Next phase. With ``Q = c_n - 8 * 2^22`` (in [0, T)), the adjustment ``A``
and the carry::

    V      = Q + A + C                          (signed)
    U      = 8 * 2^22 - T - OUS_PHASE_GUARD     (guard is 1/64 sample)
    P_next = min(max(V, 0), U)
    C_next = sat_26(V - P_next)

so the first instant of the next beat is never before that beat starts.
The part of ``A`` that the clamp holds back is kept in ``C`` and applied on
the following beats, so phase is never lost. ``A``, ``dS`` and ``C`` act only
on active beats. On any other beat, the start beat included, they are
treated as 0, so ``P_next = Q``, ``C`` is cleared, and ``S`` keeps its value
(apart from the start-beat load). On an active beat with hold, ``A`` and
``dS`` are 0 but ``C`` still acts. The start beat therefore begins at ``P < 3.75`` samples,
and every active beat has at least two instants.

Step update at the end of beat ``t``, first match wins:

1. start beat: ``S`` = the clamped ``STEP``, also under hold. A clamp raises
   the STEP_SAT status bit;
2. hold flag of beat ``t`` set: ``S`` unchanged;
3. hand-off from acquisition: ``S`` = the acquisition estimate;
4. active beat: ``S = S + dS``, clamped to [OUS_STEP_MIN, OUS_STEP_MAX]. A
   clamp raises the STEP_SAT status bit;
5. otherwise ``S`` is unchanged.

``A`` and ``dS`` for beat ``t`` come from the loop filter (below). They are
0 when the loop result for beat ``t`` is absent or discarded, and when beat
``t`` has hold set.

Epochs, baud index and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``E`` increments (modulo 16) on each start beat and at a zero-phase start
(never on a zone-error beat);
the beat carries the new value. The baud index of the first instant of a
start beat is 0, and each active beat adds its ``n``. Beats that are not
active deliver no bauds (``n`` is reported as 0), although the NCO keeps
running. The sample index of lane 0 of the start beat is 0 and advances by
8 per beat (16 bits, wrapping), so the timestamp of a baud is
``(sample index of lane 0 + lane) * 64 + mu`` (22 bits, modulo 2^22).

The loop is open at the start of a sector. In acquisition-bypass mode
(BYPASS in zone word ACQ_MODE) it closes, with no phase jump, on the first
active beat whose first baud index is at least HANDOFF; that beat and every
later one in the sector are marked tracking. Acquisition mode is specified
with the acquisition unit.

A loop result for beat ``t`` reaches the NCO at beat ``t + 9`` (``t + 12``
in ``ous_2r``) with the epoch and the tracking flag of beat ``t``. It is
applied only if beat ``t`` was tracking and had no hold, its epoch equals
that of the beat it reaches, and that beat is active without hold. Results that reach a beat after the end
of their sector are therefore dropped.

Farrow interpolators
~~~~~~~~~~~~~~~~~~~~

Lane ``i`` interpolates between samples ``x_i`` and ``x_(i+1)`` of the
equalizer output, with ``x_(-1)`` the last sample of the previous beat and
``x_8``, ``x_9`` the first two of the next beat. It is a cubic Lagrange
interpolator in Farrow form. With ``k = mu``::

    C1 = -2 x_(i-1) - 3 x_i + 6 x_(i+1) - x_(i+2)
    C2 =  3 x_(i-1) - 6 x_i + 3 x_(i+1)
    C3 = -x_(i-1) + 3 x_i - 3 x_(i+1) + x_(i+2)
    m1 = 16 k,  m2 = floor(k^2 / 4),  m3 = floor(k^3 / 256)
    T  = C1 * m1 + C2 * m2 + C3 * m3
    z  = sat_10(x_i + ((T * 683 + 2^21) >>> 22))

``m1``, ``m2`` and ``m3`` are mu, mu squared and mu cubed in units of 2^-10,
and 683 / 2^22 approximates 1 / (6 * 1024). At ``k = 0`` the output is ``x_i``
exactly.

The interpolated samples of a beat leave in slots 0 to ``n - 1`` in time
order. Each slot carries its sample ``z``, its lane and its ``mu``.

Slicer, detector and loop filter (ous_tl)
-----------------------------------------

The target is ``g0, g1, g2`` (signed 10-bit, in units of the interpolator
output), from zone word TARGET. For each baud ``k`` of a sector, in order::

    th  = g1 * a_(k-1) + g2 * a_(k-2)
    a_k = +1 if z_k - th >= 0, else -1
    d_k = g0 * a_k + g1 * a_(k-1) + g2 * a_(k-2)          (12-bit)

with ``a_(-1) = a_(-2) = -1`` at the start of a sector. The tentative bit is
1 for ``a_k = +1``. The stream sample is ``sat_8(round_2(z_k))``. In
``ous_2r`` the slicer, the detector and the stream take the joint equalizer
output ``y_k`` in place of ``z_k`` throughout this section.

Mueller-Muller detector. For every baud ``k >= 1`` of a sector whose
predecessor ``k - 1`` has the same epoch::

    e_k = z_k * d_(k-1) - z_(k-1) * d_k

Other bauds contribute 0. The sum of beat ``t`` is
``sum_t = sat_16((sum of e_k over the bauds of beat t) >>> 6)``.

Loop filter. The gear of beat ``t`` is 0 while its first baud index is below
GEAR1, 1 below GEAR2, else 2. With that gear's shifts ``kp`` and ``ki``
(zone word LOOP_GAIN)::

    A  = sat_26((sum_t * 2^16) >>> kp)
    dS = sat_16((sum_t * 2^6) >>> ki)

A late sampling phase gives a negative sum, so a positive gain pulls the
instants earlier and lowers the step. Changing gear changes only ``kp`` and
``ki``, so the phase stays continuous.

Sync-mark detector (ous_sm)
---------------------------

A 32-bit register ``R`` shifts in the tentative bit of each baud
(``R = {R[30:0], bit_k}``) and is cleared at the start of each sector. At each
baud ``k`` with ``start <= k < start + length`` (SYNC_WINDOW), the distance
``popcount(R ^ pattern)`` is compared with the tolerance (SYNC_CTRL). The
first baud within tolerance is the mark. Its stamp is ``k`` and the
timestamp of baud ``k``.

With sync enabled, a sector in which no mark was accepted by the time the
window closes, or by its end (whether or not the window ever opened), is a
sync miss. The miss is decided at the first of these two moments: after the beat whose
bauds bring the baud count to ``start + length`` (a 17-bit sum, so a window
that reaches past the 16-bit index never closes before the end beat), or on
the end beat. A
miss marks the sector bad. With sync disabled there is no mark and no miss,
and a zone-error sector has no verdict. The window compares use the 16-bit
baud index.

Acquisition rules (ous_acq)
---------------------------

The acquisition unit is not built yet. Its bit-exact formats will be added
here with its RTL. The rules below are already fixed, because the other
units and the tests depend on them.

- During acquisition the loop is open and the NCO runs at the zone step, so
  baud ``k`` of the sector lies at ``P_s + k * STEP`` samples from lane 0 of
  the start beat, where ``P_s`` is the NCO phase on that beat.
- Block phasors are numbered by their position in the window, also through
  a gap. A block that overlaps hold is discarded. The lag pairing uses every
  two valid blocks ``L`` apart, so valid blocks on either side of a gap still
  pair up, and the window is extended by whole blocks until the number of
  pairs that a window without gaps would give is reached, or the deadline
  passes.
- The phase is projected to the hand-off baud from the mean position of the
  blocks that were accepted, not from the nominal window centre.
- Hold wins at hand-off. The hand-off waits for the first beat without hold,
  and the jump is projected to that baud.
- The deadline, a small magnitude of ``D``, or a sector end before hand-off is an
  acquisition failure: ACQ_FAIL, the sector is bad, no jump is made, and
  tracking starts from the zone step.

Packer and FIFO (ous_pck)
-------------------------

Stream samples with their tentative bits are packed in order into 8-lane
beats. A beat is due when it holds 8 samples; the residue is at most 7. On
the end beat of a sector the residue is closed as the TLAST beat, with
TKEEP set for lanes 0 to ``r - 1`` (``r`` of 0 gives an empty close with TKEEP
0). TUSER[8] of a TLAST beat is the bad flag of its sector, and 0 on other
beats.

A due beat is written into the 64-beat FIFO at the end of cycle ``b + 36``
unless one of these holds, checked in order:

1. a close is pending at the start of the cycle, or the sector is already
   dropping: the beat is dropped and the sector marked bad. A beat dropped
   only because a close was pending does not make the sector dropping, so
   its later beats are written again once the pending closes are gone;
2. the FIFO holds 64 beats at the start of that cycle (a read in the same
   cycle does not make room): the beat is dropped, OVERFLOW is set, and the
   sector is marked bad and dropping.

A close that meets either case becomes a pending close: an empty TLAST beat
with the bad flag. A close that meets a full FIFO also sets OVERFLOW, unless
a pending close was the reason. Samples are taken only on active beats, and
the baud count of a sector (SECTOR_INFO) counts every sample that entered
the packer, dropped ones included, modulo 2^16. Pending closes are counted (8 bits) and written one a
cycle, in order, whenever the FIFO has room at the start of a cycle and no
other beat is written, so a close deferred in cycle t is written in t+1 at
the earliest. A close that would take the count past 255 is lost and sets
CLOSE_LOST, unless a pending close is written in the same cycle.

A sector is bad when it is a zone-error sector, when it has a sync miss or
an acquisition failure, or when any of its beats or its close was dropped.

Dual-reader variant (ous_2r)
----------------------------

``ous_2r`` runs a front end and an equalizer on each reader's ADC stream,
exactly as ``ous_1r`` does on its one stream, and delays both through the
look-ahead delay. One NCO finds the baud instants, both interpolator banks
interpolate at them, each shifted by its reader's offset, and the joint
equalizer combines the two interpolated streams into the one stream that
the slicer, detector, sync detector and packer see. Reader 0 is the stream
on ``adc0_data`` and reader 1 the stream on ``adc1_data``. Every rule of
the sections above holds for each reader unless this section says
otherwise.

Readers and hold
~~~~~~~~~~~~~~~~

Each front end runs its own DC and gain loops and its own asperity and
dropout detectors, with the same zone and global fields for both readers,
and freezes its loops on its own flags. The hold flag of a beat is the OR
of the hold flags of both readers, so an asperity or a dropout on either
reader makes the NCO coast and sets STATUS.HOLD. The sector flags come from
the one sequencer and are the same for both readers.

Reader offsets
~~~~~~~~~~~~~~

The offset ``o_r`` of reader ``r`` is the signed 9-bit field of zone word
OFFSET, in 1/64 sample. The interpolator captures both offsets when a start
beat without zone error is on its input, in the same cycle as HANDOFF and
BYPASS, and uses them from that start beat up to the next one. A value
outside the range is clamped first::

    o  = min(max(o_r, -128), 128)
    I  = o >>> 6              (integer part, -2 .. 2)
    F  = o & 63               (fraction, 0 .. 63)

Take an instant of NCO beat ``t`` in lane ``i`` with phase ``mu``, as the NCO
section defines them. Bank ``r`` interpolates it at ``i + mu/64 + o/64``
samples::

    u    = mu + F             (0 .. 126)
    c    = u >> 6             (carry, 0 or 1)
    mu_r = u & 63
    p    = i + I + c          (-2 .. 9)
    z_r  = Farrow(x_r[p-1], x_r[p], x_r[p+1], x_r[p+2], mu_r)

where ``Farrow`` is the interpolator formula of the Farrow section with
``x_(i-1) .. x_(i+2)`` replaced by the four samples given and ``k = mu_r``.
The samples ``x_r[n]`` are reader ``r``'s equalizer output numbered from
lane 0 of beat ``t``: ``x_r[-3] .. x_r[-1]`` are lanes 5 to 7 of beat
``t - 1`` and ``x_r[8] .. x_r[11]`` are lanes 0 to 3 of beat ``t + 1``. The
position is exact at the 1/64 step, because the truncation of ``mu`` and
the addition of ``o`` commute. Note that the integer part acts as a static
delay: the bank reads the shifted stream ``s_r[n] = x_r[n + I]``, and the
carry moves a lane's window one sample later in that stream, so lane 7 can
need ``s_r[10]``.

Examples, all for lane 7 with ``mu = 40``:

======= ===== ===== ====== ===== ===== =====================
``o``   ``I`` ``F`` ``u``  ``c`` ``p`` window
======= ===== ===== ====== ===== ===== =====================
0       0     0     40     0     7     ``x[6] .. x[9]``
+26     0     26    66     1     8     ``x[7] .. x[10]``
+128    2     0     40     0     9     ``x[8] .. x[11]``
+127    1     63    103    1     9     ``x[8] .. x[11]``
-1      -1    63    103    1     7     ``x[6] .. x[9]``
-128    -2    0     40     0     5     ``x[4] .. x[7]``
======= ===== ===== ====== ===== ===== =====================

with ``mu_r`` 40, 2, 40, 39, 39 and 40 in the same rows. Lane 0 with
``mu = 0`` and ``o = -128`` reads ``x[-3] .. x[0]``, and lane 7 with
``mu = 63`` and ``o = +127`` reads ``x[8] .. x[11]`` with ``mu_r = 62``, which
is as far as any instant reaches.

Both banks deliver the NCO count ``n`` every beat, in the same slots, with
the lane and ``mu`` of the NCO instants. Timestamps, the baud index and the
sample index are those of the NCO and do not include an offset. The slot
bus of the interpolator carries reader ``r`` in bits ``[70r+69:70r]``.
``ous_1r`` ignores zone word OFFSET.

Joint equalizer (ous_jeq)
~~~~~~~~~~~~~~~~~~~~~~~~~

The taps ``w_r[m]``, ``m = -2 .. 2``, are signed 10-bit values with 8
fractional bits (256 is 1.0). Tap ``m`` of reader 0 is bits [9:0] and of
reader 1 bits [25:16] of zone word ``JEQ_TAP0 + m + 2`` (words 21 to 25).
They are captured when a start beat without zone error reaches the joint
equalizer and are used for every baud of that sector.

Let ``z_r[k]`` be reader ``r``'s interpolated sample of baud ``k`` of the
sector, ``k = 0 .. N - 1``, and ``z_r[k] = 0`` for ``k < 0`` and ``k >= N``.
Then::

    acc_k = sum over r = 0, 1 and m = -2 .. 2 of  w_r[m] * z_r[k - m]
    y_k   = sat_10((acc_k + 128) >>> 8)

``acc_k`` is exact in 24 bits, so only the output saturates. Tap ``m = -2``
weighs the sample two bauds later and ``m = +2`` the sample two bauds
earlier. With ``w_0[0] = 256`` and every other tap 0, ``y_k = z_0[k]``, and
with ``w_0[0] = w_1[0] = 128`` it is the rounded mean of the two readers.

``y_k`` goes out in the slot of baud ``k``, with the count, lanes, ``mu``,
indexes, epoch, tracking flag, sector flags and hold of its own beat. Slots
past the count and every slot of a beat that is not active carry 0. The
output of beat ``t`` needs the first two bauds of beat ``t + 1`` and the
last two before beat ``t``. Every active beat has at least two instants, so
one beat of history on each side is enough. The bauds of the previous
sector are never used, because the history is taken as zero on a start
beat, and the beat after the last active beat of a sector is its end beat,
which has no bauds. The equalizer treats an epoch change like any other
baud, so the outputs next to a zero-phase start mix samples from both sides
of the jump, and the detector discards its straddling pair as before.

Latencies and the timing loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The joint equalizer takes ``OUS_LAT_JEQ = 3`` cycles. Everything up to the
interpolator output is timed as in ``ous_1r``, and everything after it moves
by 3 cycles:

==================================== =========== ===========
event                                ``ous_1r``  ``ous_2r``
==================================== =========== ===========
interpolated slots of beat b         b + 31      b + 31
joint equalizer output of beat b                 b + 34
decisions of beat b                  b + 33      b + 36
sync verdict and stream bus          b + 35      b + 38
FIFO write of a beat completed by b  end of b+36 end of b+39
first cycle it can show on TVALID    b + 37      b + 40
==================================== =========== ===========

A loop result of NCO beat ``t`` leaves the loop filter in cycle ``t + 38``
and enters the NCO recurrence in cycle ``t + 39``, which is the NCO cycle
of beat ``t + 12``. The path from interpolator output back to the NCO is
therefore ``OUS_LAT_BACK_2R = 8`` cycles (``OUS_LAT_BACK = 5`` in
``ous_1r``), and the whole loop is ``OUS_LAT_LOOP_2R = 12`` NCO beats
(``OUS_LAT_LOOP = 9``). The requirement allows at most 10 cycles from
interpolator output to NCO.
