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

Beside the flags every beat carries the sector's zone, 4 bits, which
becomes TDEST at the stream. It is the ``zone_sel`` of the rise cycle on the
start beat and on every later beat of that sector up to its end beat, and 0
on beats with no flag set.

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
acquisition decision for NCO beat b  b + 26      OUS_LAT_ACQ (19)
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

Sign-sign LMS
~~~~~~~~~~~~~

The taps in use are the top 10 bits of 16 signed 16-bit accumulators
``acc_m`` (units of 2^-15)::

    h_m = acc_m >>> 6

At the equalizer's start beat every accumulator is loaded with
``FSE_TAP_m * 2^6``, so each sector starts from the zone's taps, whatever
the sector before it learned. FSE_CTRL (main tap index, LMS_EN, step shift)
is captured at the same beat. After reset the accumulators are 0.

One baud of each NCO beat ``b`` is used, its slot 0 (the first baud of the
beat). Let ``z`` be its interpolated sample, ``d`` its ideal sample ``d_k``
from the slicer (below), and ``L`` and ``M`` its lane and mu. The error
sign and the regressor signs are::

    s_e = +1 if z - d >= 0, else -1
    n   = 8b + L
    r_m = 64 * v_(n-m) + M * (v_(n-m+1) - v_(n-m))      (15-bit signed)
    s_m = +1 if r_m >= 0, else -1                        (m = 0 .. 15)

``r_m`` is 64 times the FE output ``v`` interpolated linearly at
``n + M/64 - m``, the instant of the baud less ``m`` samples, so the
regressor has the same lane and phase as the error. It reads FE samples
``v_(n-15)`` to ``v_(n+1)``, which lie in FE beats ``b - 2`` to ``b + 1``.

When the update conditions below hold, every tap but the main one moves by
one step against the sign of the gradient::

    acc_m = sat_16(acc_m - s_e * s_m * 2^k)       for m != main

``k`` is the step shift FSE_CTRL[15:12] and ``main`` the main tap index
FSE_CTRL[3:0]. A step moves ``h_m`` by ``2^(k-6)`` tap LSB, and because the
accumulator saturates, the taps stop at -512 and +511. For example, with
``k = 4`` a tap moves by one LSB every four updates in the same direction.

The update from beat ``b`` is made only when all of these hold:

1. LMS_EN (FSE_CTRL[8]) is set;
2. beat ``b`` is marked tracking, has no hold flag and is in gear 1 or 2
   by the rule of the loop filter (its first baud index is at least the
   GEAR1 of its sector). A tracking beat is active and has at least one
   baud;
3. no start beat, with or without zone_err, has reached the equalizer
   after beat ``b``.

The tracking flag is set from the hand-off on, so there is no adaptation
during acquisition. Condition 3 drops the updates of a sector's last beats
that arrive after the next sector's start beat or after a zone-error beat,
so a zone-error sector never changes the taps. With LMS_EN clear the taps
stay as loaded.

Timing. The table follows NCO beat ``b`` (ADC beat ``b``) through the
adaptation. The history of FE beats that the regressor reads is never
cleared. It never holds a value from before reset when an update reads it,
because beats ``b - 2`` to ``b + 1`` leave the front end after the read
gate rise that opened the sector of beat ``b`` was sampled.

=========== ================================================================
cycle       step
=========== ================================================================
b + 3       FE beat ``b`` on the equalizer input
b + 4       FE beat ``b`` in the first FIR stage, with the taps of this cycle
b + 31      slots of beat ``b`` leave the interpolator
b + 33      error sign, lane and mu of slot 0 reach the equalizer, and the
            samples of FE beats ``b - 2`` to ``b + 1`` are selected
b + 34      regressor signs ``s_m``
b + 35      accumulators written at the end of the cycle
b + 36      FE beat ``b + 32`` in the first FIR stage with the new taps
=========== ================================================================

So the update from beat ``b`` first applies to equalizer beat ``b + 32``
(``OUS_LMS_DELAY``), whose output leaves in cycle ``b + 39``, and beats up
to ``b + 31`` use the taps from before it. One update is made per beat, so
updates from consecutive beats are never lost. A start beat ``s`` loads the
accumulators at the end of cycle ``s + 3``, and condition 3 means exactly
that an update written in cycle ``b + 35`` is dropped when ``s > b``.

In ``ous_2r`` both equalizers adapt from the error of the joint output,
which arrives three cycles later, as given under the dual-reader variant
(equalizer adaptation).

Look-ahead delay
----------------

A fixed delay of 20 beats of equalizer output, flags and hold.

NCO and interpolators (ous_itp)
-------------------------------

Step, phase and the instants of a beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The NCO holds the step ``S`` (24-bit unsigned, 2.22 format, samples per
baud), the phase ``P`` (25-bit unsigned, 3.22, the position of the first
instant of the current beat, always in [0, 8)), the epoch ``E`` (4 bits) and
the tracking reference ``S_0`` (24 bits, the step at the start of tracking).
Values below are in units of 2^-22 sample.

Two counts of bauds are used below. Baud ``k`` of a sector, in the
slicer, detector, joint equalizer and LMS sections, is the ``k``-th sample
that the interpolator delivers in the sector (from 0). The baud index,
which the stamps, the gears and the sync window use, counts the bauds of
the written grid. The two are equal up to a hand-off and differ by the
hand-off's ``m`` after it.

After reset ``S`` and ``S_0`` are 2.0 (``OUS_STEP_RESET``), and ``P`` and
``E`` are 0. The baud and sample indexes are undefined until the first start
beat. The NCO registers the multiples of the zone step one cycle ahead of the
start beat, which is safe because the capture lock keeps the staging steady
from the rise until every unit has captured.
A zone-error beat is not a start beat for the NCO or any later unit. It is
treated as a beat that is not active.

For NCO beat ``t`` the step in use is ``T``: the zone step ``STEP`` on a
start beat, clamped to [OUS_STEP_MIN, OUS_STEP_MAX], otherwise the value of
``S``. The regular instants are::

    c_j = P + j * T        for j = 0 .. 8
    n_0 = number of j with c_j < 8 * 2^22     (1 .. 7)
    Q   = c_(n_0) - 8 * 2^22                  (in [0, T))

``Q`` is where the next instant would fall, counted from the start of the
next beat. The adjustment ``A`` of the beat moves that instant and every
later one::

    V = Q + A                                  (signed)

- If ``V >= 0`` the beat keeps its ``n = n_0`` instants, and ``P_next = V``.
- If ``V < 0`` the moved instant still lies inside this beat, at
  ``c_(n_0) + A``. The beat delivers it as one more instant, so
  ``n = n_0 + 1``, and ``P_next = V + T``.

Every instant is therefore placed where the adjustment puts it, within the
beat it reaches or the next one, and nothing is carried further. Instant
``j < n`` lies in lane ``floor(x_j / 2^22)`` with ``mu = (x_j >> 16) & 63``,
the top six fractional bits, truncated, where ``x_j = c_j`` for the regular
instants and ``x_(n_0) = c_(n_0) + A`` for the extra one.

``A`` is 0 on every beat that is not active, on the start beat and on an
active beat with hold. On the hand-off beat of acquisition it is the jump
(below). Otherwise it is the loop filter's adjustment for the beat, which
the NCO saturates to ``sat_20(A)``, so ``|A| <= 1/8`` sample. The bounds
that follow from this are used throughout:

- ``OUS_STEP_MIN`` is 65/56 sample (0x4A4925, rounded up), so
  ``c_(n_0) + A`` lies at least ``T - 1/8 > 1`` sample after ``c_(n_0 - 1)``
  and never shares its lane, and ``c_7 + A >= 8 * 2^22``, so ``n`` never
  exceeds 7. A step of exactly 8/7 would leave no room for an instant to
  move earlier, because a beat carries at most 7 instants.
- ``P_next`` is below ``T + 1/8``, and ``OUS_STEP_MAX`` is 3.75, so
  ``P_next + S < 8 * 2^22`` and every active beat has at least two instants.

For example, at ``T = 2.0`` with ``P = 0`` the instants are 0, 2, 4 and 6,
and ``Q = 0``. An adjustment of -0.05 sample gives ``V = -0.05``: the beat
delivers a fifth instant at 7.95 (lane 7, ``mu = 60``) and the next beat
starts at ``P = 1.95``.

On the hand-off beat the jump ``J`` (in [-S_a/2, S_a/2], see Acquisition)
takes the place of ``A``, and from the moved instant on the instants are
spaced by the new step ``S_a``. With ``V = Q + J``, the first case that
holds decides:

==================================== ======= ============= ===========
case                                 ``n``   ``P_next``    ``m``
==================================== ======= ============= ===========
``0 <= V < 8 * 2^22 - S_a``          n_0     V             0
``V >= 8 * 2^22 - S_a``              n_0     V - S_a       -1
``V < 0``, ``n_0 <= 6`` and the      n_0 + 1 V + S_a       0
moved instant ``c_(n_0) + J`` lies
in a later lane than ``c_(n_0 - 1)``
``V < 0`` otherwise                  n_0     V + S_a       +1
==================================== ======= ============= ===========

In the first and third rows every baud gets exactly one instant, as with a
loop adjustment. In the third row the first baud that the new timing
serves is the hand-off beat's extra instant, which still carries the old
epoch. The other two rows are the only places where the stream
and the written grid part. With ``m = +1`` the moved instant of baud ``k'``
cannot be placed in this beat (its lane is taken, or the beat holds 7
instants already), so that preamble baud gets no sample. With ``m = -1``
the moved instant is so late that the next beat would hold only one
instant, so the next beat starts one step earlier and serves again the
baud of the beat's last instant. ``V < S + S_a / 2`` on a hand-off, so
``m = -1`` needs a step above about 3.2 samples. In every row
``P_next + S_a < 8 * 2^22``, so the next beat has at least two instants.
The baud index adds ``n + m`` on the hand-off beat (see below), so it keeps
counting the bauds of the written grid, and ``m`` is reported in ACQ_STEP.

For example, at ``S = S_a = 2.0`` with ``P = 0.3`` the instants of the
hand-off beat are 0.3, 2.3, 4.3 and 6.3, and ``Q = 0.3``. A jump of -0.5
sample gives ``V = -0.2``. The moved instant at 7.8 lies in lane 7, after
lane 6 of the instant at 6.3, so the beat delivers 5 instants and the next
beat starts at 1.8 with ``m = 0``.

Step update at the end of beat ``t``, first match wins:

1. start beat: ``S`` = the clamped ``STEP``, also under hold, and
   ``S_0 = S``. A clamp raises the STEP_SAT status bit;
2. hold flag of beat ``t`` set: ``S`` unchanged;
3. hand-off beat of acquisition: ``S`` = the estimate ``S_a``, and
   ``S_0 = S_a``;
4. active beat: ``S = limit(S + dS)``, below;
5. otherwise ``S`` is unchanged.

The limit of rule 4 applies the zone's frequency limit ``L`` (zone word
FREQ_LIM) around ``S_0`` and then the legal range::

    X = S + dS
    Y = clamp(X, S_0 - L, S_0 + L)      only with FREQ_LIM enabled, else X
    S = clamp(Y, OUS_STEP_MIN, OUS_STEP_MAX)

``Y != X`` raises the FREQ_LIM status bit and ``S != Y`` raises STEP_SAT;
both can be raised by one update. ``S_0`` and ``L`` stay fixed from the
start of tracking to the next start beat, so the limit holds through gear
shifts, coast and a change of ``zone_sel`` during the sector. Under hold
``S`` is unchanged, as rule 2 says, so the coast invariant holds with the
limit too. In bypass mode and after an acquisition failure tracking starts
from the zone step, which is ``S_0``.

``A`` and ``dS`` for beat ``t`` come from the loop filter (below). They are
0 when the loop result for beat ``t`` is absent or discarded, and when beat
``t`` has hold set.

Epochs, baud index and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``E`` increments (modulo 16) on each start beat and at a zero-phase start
(never on a zone-error beat);
the beat carries the new value. The baud index of the first instant of a
start beat is 0, and each active beat adds its ``n``. The hand-off beat
adds ``n + m``, with ``m`` from the hand-off rule above, so the baud index
keeps counting the bauds of the written grid across a skipped or repeated
preamble baud. Beats that are not
active deliver no bauds (``n`` is reported as 0), although the NCO keeps
running. The sample index of lane 0 of the start beat is 0 and advances by
8 per beat (16 bits, wrapping), so the timestamp of a baud is
``(sample index of lane 0 + lane) * 64 + mu`` (22 bits, modulo 2^22).

The loop is open at the start of a sector. In acquisition-bypass mode
(BYPASS in zone word ACQ_MODE) it closes, with no phase jump, on the first
active beat whose first baud index is at least HANDOFF; that beat and every
later one in the sector are marked tracking. Otherwise the acquisition unit
closes it after the hand-off beat or a failure beat, as given under
Acquisition.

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

Choosing the target
~~~~~~~~~~~~~~~~~~~

The slicer compares ``z_k - g1 a_(k-1) - g2 a_(k-2)`` with 0, so the margin
of every decision is ``g0`` alone, and ``g1`` and ``g2`` only cancel the two
bauds before it. Software should therefore design the equalizer taps and the
target together for the least mean-square error with ``g0`` held at 1 (a
monic target), without a DC null, and take the decision delay that gives the
least error against ``g0``. It then scales the taps and the target by the
same factor, so that the largest equalizer tap is 500 (in FSE_TAP units).
For example, at PW50/T 2.6 and OSR 2.00 at 16 dB this gives a target of
141, 22, -49 at a delay of 7.875 samples, where the earlier design with a
DC null gave 93, -23, -70. Decisions at the true instants are then wrong in
8 % of data bits instead of 14 %, and over 2,000 sectors with acquisition
in front 75 sectors slip instead of 529 (results page, Decisions and the
target).

The soft detector that follows the block never reads the TARGET word. Its
profile holds a mean for every five-bit pattern, which software trains from
known data on the zone's own stream (the detector's training page), so the
means follow whatever response the equalizer leaves, target and residue
alike. What the detector needs from the zone is a stream that stays inside
its 8 bits and a response short enough for its five-bit patterns:

- The equalized response should be close to the three taps of the target,
  because a residue beyond ``a_(k-2)`` is not in the detector's patterns
  and counts as noise. ``g0 > |g1| + |g2|`` is a margin rule of the slicer,
  not of the detector. The monic design above keeps it by at least 44 codes
  over PW50/T 1.6 to 2.6 and OSR 1.25 to 3.33.
- The stream carries ``sat_8(round_2(z))``. With the largest equalizer tap
  at 500, ``|g0| + |g1| + |g2|`` is at most 318 (80 stream LSB) over that
  range, and noise at 16 dB drives the stream into saturation in fewer
  than 1 in 10,000 samples. A zone that scales its taps up must keep that.
- The target has no DC null. ``g0 + g1 + g2`` is 0.40 to 0.89 of ``g0`` in
  the monic design, and the detector's training takes the means as they
  come, with no such assumption.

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
first baud index plus its count ``n`` reaches ``start + length`` (a 17-bit sum, so a window
that reaches past the 16-bit index never closes before the end beat), or on
the end beat. A
miss marks the sector bad. With sync disabled there is no mark and no miss,
and a zone-error sector has no verdict. The window compares use the 16-bit
baud index. A baud index that a hand-off with ``m = -1`` repeats is
compared again, like any baud, while the window is open.

Acquisition (ous_acq)
---------------------

Acquisition works feed-forward on the equalizer output, ahead of the
look-ahead delay. It demodulates the 2T preamble into block phasors,
measures the frequency error from lag products of the phasors and the phase
from their sum, and hands both to the NCO as a new step and a phase jump on
one beat, the hand-off beat. The rules below are exact. A zone runs them
unless BYPASS is set in ACQ_MODE, in which case the unit does nothing and
the loop closes at HANDOFF as described above.

The loop is open until the hand-off, so the NCO runs at the clamped zone
step ``S_z = clamp(STEP, OUS_STEP_MIN, OUS_STEP_MAX)`` with ``A = 0``.
Baud ``k`` of the sector then lies at ``P_s + k * S_z`` (units of 2^-22
sample) from lane 0 of the start beat, where ``P_s`` is ``P`` on the start
beat.

Fields
~~~~~~

The unit's start beat is beat ``s`` on ``fse_*`` in cycle ``s + 7``. The
unit reads each field from ``cfg_*`` when the start beat reaches the stage
that uses it, in cycles ``s + 6`` to ``s + 22`` (from ``s + 5`` with two
readers, which take RSTEP and OFFSET a cycle earlier for the offset
angles), and keeps it for the sector. The capture lock of ous_ctl holds
the staging steady over that span, so the fields are those staged when the
read gate rose. A bench that drives the unit alone must hold ``cfg_*``
steady over the same span.

============ ============================= ==================================
symbol       field                         use
============ ============================= ==================================
``S_z``      STEP, clamped                 zone step
``R``        RSTEP [23:0]                  baud per sample, 0.24, which
                                           software sets to
                                           ``round(2^46 / STEP)``
``N_s``      ACQ_WIN [7:0]                 settle, bauds
``W``        ACQ_WIN [15:8]                window, bauds
``lb``       ACQ_WIN [17:16]               block ``B = 2^lb``: code 0, 1, 2
                                           give ``lb`` 2, 3, 4, and code 3
                                           acts as 2 (16 bauds)
``L``        ACQ_WIN [21:18]               lag in blocks, 0 acts as 1
``DL``       ACQ_LIMIT [15:0]              deadline, bauds
``DMIN``     ACQ_LIMIT [31:16]             least ``MAG``
``REF``      ACQ_REF [15:0]                reference phase, 2^-16 of a
                                           quarter turn
``w[r][m]``  JEQ_TAP                       joint taps (two readers only)
``o``        OFFSET                        reader offset, clamped (two
                                           readers only, reader offsets)
============ ============================= ==================================

The number of blocks in a window without gaps is ``N_b = W >> lb`` and the
number of pairs it gives is ``N_p = max(N_b - L, 1)``.

Position and demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~

Sample ``x`` of the sector is lane ``i`` of beat ``s + j`` with
``x = 8 j + i``. Its position in bauds, in units of 2^-24 baud, is::

    u(x) = x * R

The baud count of the sample is ``floor(u(x) / 2^24)`` and its demodulator
angle is the 8-bit ``a = (u(x) >> 18) mod 256``, the position modulo four
bauds in steps of 1/64 baud. One baud of the preamble is a quarter turn, so
``a`` counts 1/256 of a turn. The quarter ``q = a[7:6]`` and the step
``f = a[5:0]`` select a cosine and sine of the angle from a quarter-wave
table sampled at the middle of each step::

    K[f] = round(127 * cos(pi * (2 f + 1) / 256))      f = 0 .. 63

    K = 127 127 127 127 126 126 125 125 124 124 123 122 121 120 119 118
        117 115 114 113 111 110 108 106 105 103 101  99  97  95  93  91
         89  86  84  82  79  77  74  72  69  67  64  61  58  56  53  50
         47  44  41  38  35  32  29  26  23  20  17  14  11   8   5   2

    q   cos          sin
    0   K[f]         K[63 - f]
    1   -K[63 - f]   K[f]
    2   -K[f]        -K[63 - f]
    3   K[63 - f]    -K[f]

With ``y(x)`` the 10-bit equalizer output, the demodulated sample is
``I(x) = y * cos`` and ``Q(x) = -y * sin`` (17-bit signed), so that a block
sum turns counterclockwise when the preamble runs faster than ``R``
predicts.

Blocks
~~~~~~

With ``v = floor(u(x) / 2^24) - N_s``, sample ``x`` belongs to block
``m = v >> lb`` when ``v >= 0`` and ``m <= 63``, and to no block
otherwise. Blocks are numbered from 0 at the end of the settle, and block
``m`` covers the bauds ``[N_s + m B, N_s + (m + 1) B)`` of the acquisition
frame. There are at most 64 blocks in a sector. The sums of a block are::

    SI_m = sum of I(x),  SQ_m = sum of Q(x)        (23-bit signed)
    P_m  = (sat_16(SI_m >>> (lb + 4)), sat_16(SQ_m >>> (lb + 4)))

A block is complete when its last sample has been seen, which is always in
an active beat of the sector. A block is valid when none of its samples lies
in a beat with hold. A block that overlaps hold keeps its number, so the
numbers run on through a gap.

Pairs and the window
~~~~~~~~~~~~~~~~~~~~

Complete blocks are taken in increasing order. A valid block ``m`` with
``m >= L`` whose block ``m - L`` is valid forms a pair, and::

    D = D + (I_m I_(m-L) + Q_m Q_(m-L),  Q_m I_(m-L) - I_m Q_(m-L))

where ``(I_m, Q_m) = P_m``. ``D`` starts at 0 in every sector and is held in
40 bits, which never overflow. The window ends with the block ``m_end``
whose pair brings the pair count to ``N_p``. Blocks after ``m_end`` are not
used. Without gaps, ``m_end = N_b - 1`` and the window is bauds ``N_s`` to
``N_s + W`` when ``W`` is a multiple of ``B``. A gap costs the pairs that
touch it, so the window grows by whole blocks until ``N_p`` pairs are found.
If block 63 passes without that, the window never ends.

The blocks accepted for the phase are the valid blocks ``m <= m_end``. Over
them::

    N   = their count (1 .. 64)
    M   = sum of their numbers m (11 bits)
    SP  = sum of their P_m (24-bit signed, both parts)

The beat ``b_w`` is the beat that holds the last sample of block ``m_end``.

Two readers
~~~~~~~~~~~

With ``READERS = 2`` each reader is demodulated on its own. Reader ``r``
uses the angle of ``u(x) - U_r`` with ``U_r = (o * R) >>> 6``, where ``o``
is the clamped offset of reader ``r`` (reader offsets, below), in units of
2^-24 baud, floor, so that its phasor refers to the
instants at which that reader is interpolated. Block membership comes from
``u(x)`` alone, so both readers' blocks hold the same samples, and validity
from the hold flag of the beat, which is the OR of the readers' flags. The
joint equalizer's response at the preamble frequency is, for each reader::

    H_r = (w[r][0] - w[r][-2] - w[r][2]) + j (w[r][-1] - w[r][1])

because a delay of one baud turns the preamble by a quarter turn. The block
phasor used from here on is the complex sum::

    P_m = sat_16((H_0 S_m(0) + H_1 S_m(1)) >>> (lb + 12))   (both parts)

where ``S_m(r) = SI_m + j SQ_m`` of reader ``r``. The joint taps are in the
format of the joint equalizer, 8 fractional bits, so the extra shift of 8
keeps the scale of one reader. A unit main tap (``w[0][0] = 256`` and
every other tap 0) gives ``H_0 = 256``, ``H_1 = 0`` and exactly the
``P_m`` of reader 0 alone, ``sat_16(S_m(0) >>> (lb + 4))``. With
``w[0][0] = w[1][0] = 128`` it is the mean of the two readers' phasors.
With one reader ``P_m`` is as given above.

The combination takes one more pipeline stage inside the look-ahead
delay, so the decisions still reach the NCO in cycle ``t + 26`` and the
timing loop is not lengthened. It is why the hand-off beat is ``b_w + 1``
at the earliest with two readers.

Angles
~~~~~~

Both angles come from the same normalization and CORDIC. For a vector
``(X, Y)`` let ``n`` be the larger of the two's-complement widths of ``X``
and ``Y`` (the width of 0 is 1), and ``h = max(0, n - 18)``. Then::

    X0, Y0 = X >>> h, Y >>> h
    if X0 < 0:  X0, Y0, Z0 = -X0, -Y0, 0x8000  else  Z0 = 0

and 12 iterations, ``i = 0 .. 11``, in 20-bit signed ``X``, ``Y`` and 16-bit
``Z`` (modulo 2^16)::

    d = +1 if Y_i >= 0 else -1
    X_(i+1) = X_i + d * (Y_i >>> i)
    Y_(i+1) = Y_i - d * (X_i >>> i)
    Z_(i+1) = Z_i + d * T_i

    T = 8192 4836 2555 1297 651 326 163 81 41 20 10 5

``T_i = round(2^16 atan(2^-i) / 2 pi)``, so the angle ``Z_12`` is in units
of 2^-16 turn (signed), and ``X_12`` is the magnitude times the CORDIC gain
of about 1.6468, scaled by ``2^-h``. The gain is not removed.

Estimates
~~~~~~~~~

``alpha`` is the angle of ``D`` and ``beta`` the angle of ``SP``. Over ``L``
blocks of ``B`` bauds the phasor turns by ``alpha``, so the rate of the
preamble against ``R`` is ``delta = 4 alpha / (2^16 L B)`` quarter turn per
baud. In fixed point, with ``RL[L] = round(2^16 / L)``::

    RL  = 65536 32768 21845 16384 13107 10923 9362 8192 7282 6554 5958
          5461 5041 4681 4369                                (L = 1 .. 15)
    a_c = clamp(alpha, -(L << (lb + 7)), L << (lb + 7))
    r   = (a_c * RL[L]) >>> (6 + lb)          phase rate, 2^-24 quarter
                                              turn per baud, |r| <= 2^17
    dS  = (S_z * r + 2^23) >>> 24
    S_a = clamp(S_z - dS, OUS_STEP_MIN, OUS_STEP_MAX)    estimated step

The clamp of ``alpha`` keeps the correction within 1/128 of the step. A
faster preamble gives a positive ``r`` and a shorter step. The estimate is
first-order in ``delta``, which leaves an error of ``delta^2`` (6 ppm at
0.25 %).

The magnitude readback and the threshold use, with ``X`` and ``h`` from the
angle of ``D``::

    MAG = usat_16((X_12 << h) >> 16)

``MAG`` is about 1.6468 ``|D|`` / 2^16.

The phase is that of the preamble at the mean position of the accepted
blocks, ``phi = (beta << 2) mod 2^16`` in units of 2^-16 quarter turn. That
position in units of 2^-8 baud, with ``RN[N] = round(2^16 / N)``, is::

    ubar = 256 N_s + 128 B + ((M * RN[N]) >>> (8 - lb))

    RN  = 65536 32768 21845 16384 13107 10923 9362 8192 7282 6554 5958
          5461 5041 4681 4369 4096 3855 3641 3449 3277 3121 2979 2849 2731
          2621 2521 2427 2341 2260 2185 2114 2048 1986 1928 1872 1820 1771
          1725 1680 1638 1598 1560 1524 1489 1456 1425 1394 1365 1337 1311
          1285 1260 1237 1214 1192 1170 1150 1130 1111 1092 1074 1057 1040
          1024                                               (N = 1 .. 64)

The NCO's start phase enters through ``P_s * R`` (49 bits, 2^-46 baud)::

    us16 = (P_s * R >> 30) mod 2^16       its fraction, 2^-16 baud
    us8  =  P_s * R >> 38                 2^-8 baud

The acquisition frame and the NCO are taken to agree exactly, one baud per
``S_z`` samples, so NCO baud ``k`` lies at ``us + k`` bauds. The mismatch of
``R`` against ``1 / S_z`` is below 2^-24 baud per baud and is ignored.

Nominal baud count
~~~~~~~~~~~~~~~~~~

The unit counts bauds as the NCO would with ``P_s = 0``. For every beat
``t`` from the start beat up to and including the end beat::

    p0(s) = 0,  b0(s) = 0
    n0(t) = number of j in 0 .. 7 with p0(t) + j S_z < 8 * 2^22
    b0(t + 1) = min(b0(t) + n0(t), 2^16)
    p0(t + 1) = p0(t) + n0(t) S_z - 8 * 2^22

``b0(t + 1)`` is the nominal count of bauds before beat ``t + 1``. The
NCO's own count before beat ``t + 1`` is ``k(t + 1) = b0(t + 1) - c`` with::

    c = number of i in 1 .. 4 with p0(t + 1) + P_s >= i * S_z

The deadline is compared with ``b0``.

Hand-off, failure and the jump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each beat ``t`` of the sector is examined once, in order, until the sector
is released. A beat with ``t >= s + 8``, active, without hold, at or after
``b_w`` (``b_w + 1`` with two readers) and with ``b0(t + 1) <= DL`` is the
hand-off beat if ``MAG >= DMIN``, and a failure beat (low ``|D|``)
otherwise. An active beat
that does not qualify and has ``b0(t + 1) > DL`` is a failure beat
(deadline). The end beat of a sector that has not been released is a
failure (sector end). Hold therefore defers the hand-off to the first beat
without hold, and the window ends no earlier than ``b_w``, whatever its
gaps. With one reader beat ``b_w`` never has hold, because hold on it would
make block ``m_end`` invalid, so hold defers the hand-off by growing the
window, or when it falls on the beats from ``s + 8`` on that follow an
early window.

For the hand-off beat ``t``, the jump is aimed at baud ``k' = k(t + 1)``,
the baud of the first instant after the beat's regular instants. The
first baud that the new timing serves is ``k' + m`` (``m`` from the NCO's
hand-off rule). The phase of the preamble at baud ``k'``, against the
reference, is::

    du = us8 + 256 k' - ubar                                (signed)
    e  = (us16 + phi - REF + ((r * du + 2^15) >>> 16)) mod 2^16

read as a signed 16-bit value, a fraction of a baud in [-1/2, 1/2). The
jump, in units of 2^-22 sample, is::

    J = ((-e) * S_a + 2^15) >>> 16          |J| <= S_a / 2

On the hand-off beat the NCO uses ``A = J`` in place of a loop result,
reduced modulo ``S_a`` as the NCO section gives it. At
the end of the beat ``S`` takes ``S_a`` (rule 3 of the step update), and
``E`` increments. Beat ``t + 1`` carries the new epoch. It is the zero-phase
start and the first tracking beat, and every later beat of the sector is
tracking.

A failure makes no jump, loads no step and leaves ``E`` alone. Tracking
starts from the zone step on the beat after the failure beat. Every failure
sets ACQ_FAIL and makes the sector bad, including one on the end beat,
which leaves nothing for the NCO to do (``acq_release`` stays low on it).
The readback of a failure with a valid estimate holds the ``J`` computed
for its beat as above, the end beat included, if the beat is ``s + 8`` or
later. An earlier beat shows no jump, because ``P_s`` is not in yet. The
step load of a hand-off raises no STEP_SAT. Sectors in bypass and
zone-error sectors have no acquisition outcome.

The reference phase ``REF`` is the phase that the unit measures for the
preamble when the NCO's baud sits on a correct baud instant, modulo a baud.
Software computes it in quarter turns, modulo 1, as::

    REF = 1/2 + (2/pi) arg(P(f0) e^(j 2 pi f0 d)) - e_d + 1 / (128 S)

The first two terms are the phase of the equalized preamble's fundamental
at a true instant. ``f0`` is a quarter of the baud rate, ``P(f0)`` the
equalized bit response there (the channel's bit response times
``sum h_m e^(-j 2 pi f0 m)`` over the equalizer taps, ``f0`` in cycles per
sample), and ``d`` the equalizer delay in samples from a bit's instant to
its true baud instant. The target's ``G(e^(-j pi/2))``, with
``G(z) = g0 + g1 z + g2 z^2``, is the same response sampled at the bauds,
and it holds the third harmonic aliased onto the fundamental, which the
demodulator rejects. Taken in place of ``P(f0)`` it misplaces the jump by up
to 0.011 T at OSR 1.25 (``make study-bias``). For example the target 1 + D (``g0 = g1``,
``g2 = 0``) has ``arg G = -pi/4``, which would give ``REF = 0``.

``e_d`` is the demodulator's mean offset over the window, the mean of
``(1/2 - frac(u(x) / 2^18)) / 64`` quarter turn over the samples ``x`` of
blocks 0 to ``N_b - 1``. The angle is truncated to 1/64 baud and the table
is read at the middle of each step, so a sample whose position falls on a
step boundary is turned 1/128 baud too far. At OSR 2.00 every sample does,
and ``e_d`` is 0.0078. It depends on ``R``, ``N_s``, ``W`` and ``lb`` only.

The last term is half a step of ``mu`` in bauds, with ``S`` the zone step
in samples. The interpolator truncates ``mu``, so an instant is used up to
1/64 sample early, and aiming half a step late centres that.

With two readers the first term adds ``arg(sum a_r H_r)``, with ``a_r`` the
amplitude software assumes for reader ``r``, and ``e_d`` is the mean of the
two readers' offsets at their own angles ``u(x) - U_r``, weighted by
``|a_r H_r|``.

Latencies
~~~~~~~~~

Beat ``t`` is on ``fse_*`` in cycle ``t + 7``. The decision for beat ``t``
is on the unit's outputs to the NCO in cycle ``t + 26``, so the NCO acts on
beat ``t`` in its own cycle ``t + 27``. The unit takes ``P_s`` from the NCO
in cycle ``s + 28``.

================================== ==========================================
event                              cycle
================================== ==========================================
hand-off or failure of beat t      ``acq_*`` to ous_itp in t + 26
jump, step load, epoch advance     NCO cycle t + 27
ACQ_FAIL set in STATUS             end of t + 26 (``irq`` from t + 28)
readback registers written         end of t + 26, for a failure on the end
                                   beat ``e`` at the end of e + 26
``m`` of a hand-off in ACQ_STEP     end of t + 28, from the NCO's register
bad flag of the sector             with the end beat at ous_pck, e + 35
================================== ==========================================

The failure on the end beat is therefore decided nine cycles before the
packer closes the sector, so the TLAST beat carries it.

The hand-off baud ``k'`` is at most ``k_a + 1 + 8 / S_z``, with
``k_a = N_s + (m_end + 1) B``, when no hold defers it and the window ends
after beat ``s + 7``. With the settle and
window at most 112 bauds together, ``k'`` is at most 119 at OSR 1.25, and
the first baud served after the jump is at most 120, which is the
deadline with no margin when ``m = +1``.

With two readers the hand-off beat comes a beat later, so ``k'`` can reach
``k_a + 1 + 16 / S_z``, and the window must be chosen against the count
itself. The deadline is compared with ``b0(t + 1)``, which is at least
``k'``, but the first baud served is ``k' + m``, one more than ``b0(t + 1)``
when ``c = 0`` and the jump skips a baud. To have the new timing in place
by baud ``D``, software sets ``DL`` to ``D`` and picks a window whose
``b0(t + 1)`` on the earliest hand-off beat is at most ``D - 1``. For
example, at OSR 1.535 a 112-baud window from baud 0 ends in beat
``s + 21``, and the two-reader hand-off beat ``s + 22`` has
``b0 = 120``. A jump that skips baud 120 then serves baud 121 first,
although the deadline of 120 is met. A 96-baud window gives ``b0 = 105``.
A hand-off that hold defers to a later beat can still have ``b0(t + 1) =
DL``, and then serve baud ``D + 1`` first when the jump skips a baud.
Software that needs the bound under hold too sets ``DL`` to ``D - 1``.

Packer and FIFO (ous_pck)
-------------------------

Stream samples with their tentative bits are packed in order into 8-lane
beats. A beat is due when it holds 8 samples; the residue is at most 7. On
the end beat of a sector the residue is closed as the TLAST beat, with
TKEEP set for lanes 0 to ``r - 1`` (``r`` of 0 gives an empty close with TKEEP
0). TUSER[8] of a TLAST beat is the bad flag of its sector, and 0 on other
beats. TDEST of every beat is the zone carried by the beats it was packed
from, and a close takes the zone of its end beat.

A due beat is written into the 64-beat FIFO at the end of cycle ``b + 36``
unless one of these holds, checked in order:

1. a close is pending at the start of the cycle, or the sector is already
   dropping: the beat is dropped, and the sector is marked bad and dropping;
2. the FIFO holds 64 beats at the start of that cycle (a read in the same
   cycle does not make room): the beat is dropped, OVERFLOW is set, and the
   sector is marked bad and dropping.

A dropping sector drops every later beat until its end, whatever the FIFO
and the pending count do in the meantime, so a sector always delivers its
samples from the first one up to the first drop and never has a hole. Its
close then becomes a pending close. OVERFLOW is set only under rule 2. A
drop under rule 1 does not set it again, because a close is pending, or a
sector dropping, only after an overflow that set it.

A close that meets either case becomes a pending close: an empty TLAST beat
with the bad flag. A close that meets a full FIFO under rule 2 also sets
OVERFLOW. Samples are taken only on active beats, and the baud count of a
sector (SECTOR_INFO) counts every sample that entered the packer, dropped
ones included, modulo 2^16. Pending closes are counted (8 bits), their
zones are kept in a queue of 255 entries beside the count, and they are
written one a cycle, in order, whenever the FIFO has room at the start of a cycle
and no other beat is written, so a close deferred in cycle t is written in
t+1 at the earliest. A close that would take the count past 255 is lost and sets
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
reader makes the NCO coast and sets STATUS.HOLD. Acquisition, the
look-ahead delay and every unit after it see only this OR, so hold on
either reader also invalidates an acquisition block, defers the hand-off
and stops the adaptation of both equalizers. The sector flags come from
the one sequencer and are the same for both readers, so the units that
take one set of flags (acquisition, the look-ahead delay and the tap
snapshot) take those of reader 0.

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

Equalizer adaptation
~~~~~~~~~~~~~~~~~~~~

Both equalizers adapt from the one error of the joint stream. The rules of
the sign-sign LMS section hold for each reader, with the error, the
regressor instant and the timing below in place of those of ``ous_1r``.

The error of NCO beat ``b`` is that of its slot 0 in the joint stream,
``y - d``, with ``y`` the joint output and ``d`` its ideal sample from the
slicer. Its sign ``s_e`` is common to both readers, and reader ``r``
steps its taps with::

    s_e(r) = -s_e  if w_r[0] < 0,  else  s_e

so a reader whose centre joint tap is negative adapts against its inverted
contribution. A centre tap of 0 counts as positive. The magnitude of the
centre tap and the other four joint taps of the reader change nothing,
because only signs enter the update. The sign bit of ``w_r[0]`` (bit 9 of
zone word 23 for reader 0, bit 25 for reader 1) is captured with FSE_CTRL
at the equalizer's start beat. The update conditions use the tracking
flag, hold and gear of the joint beat, so hold on either reader stops both.

Each reader's regressor is taken where its bank interpolated the baud.
With slot 0 in lane ``i`` at phase ``mu``, and ``I``, ``c`` and ``mu_r``
of reader ``r`` from the offset rule (reader offsets)::

    L_r = i + I + c                                        (-2 .. 9)
    n_r = 8b + L_r
    r_m = 64 * v_r(n_r - m) + mu_r * (v_r(n_r - m + 1) - v_r(n_r - m))

with ``v_r`` the FE output of reader ``r``. It reads FE samples
``v_r(n_r - 15)`` to ``v_r(n_r + 1)``, which lie in FE beats ``b - 3`` to
``b + 1``. For example, an offset of -128 with slot 0 in lane 0 at
``mu = 0`` gives ``L_r = -2``, and the oldest sample read is
``v_r(8b - 17)``, lane 7 of beat ``b - 3``. With a zero offset the
regressor is that of ``ous_1r``.

=========== ================================================================
cycle       step
=========== ================================================================
b + 31      slots of beat ``b`` leave the interpolator, with ``L_r`` and
            ``mu_r`` of slot 0 for each reader
b + 34      joint output of beat ``b``
b + 36      error sign, ``L_r`` and ``mu_r`` reach the equalizers, and the
            samples of FE beats ``b - 3`` to ``b + 1`` are selected
b + 37      regressor signs ``s_m``
b + 38      accumulators written at the end of the cycle
b + 39      FE beat ``b + 35`` in the first FIR stage with the new taps
=========== ================================================================

So the update from beat ``b`` first applies to equalizer beat ``b + 35``
(``OUS_LMS_DELAY_2R``), whose output leaves in cycle ``b + 42``, and
beats up to ``b + 34`` use the taps from before it. Each equalizer keeps
``OUS_LMS_HIST_2R = 35`` FE beats of history (``OUS_LMS_HIST = 31`` in
``ous_1r``), so that its five oldest entries hold beats ``b - 3`` to
``b + 1`` when the error arrives. Beat ``b - 3`` enters that history one
cycle after the rise of its sector was sampled at the earliest, so an
update never reads a value from before reset. Condition 3 means exactly
that an update written in cycle ``b + 38`` is dropped when ``s > b``.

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
acquisition decision for NCO beat b  b + 26      b + 26
error sign of beat b at the FSE      b + 33      b + 36
first FSE beat with its update       b + 32      b + 35
==================================== =========== ===========

A loop result of NCO beat ``t`` leaves the loop filter in cycle ``t + 38``
and enters the NCO recurrence in cycle ``t + 39``, which is the NCO cycle
of beat ``t + 12``. The path from interpolator output back to the NCO is
therefore ``OUS_LAT_BACK_2R = 8`` cycles (``OUS_LAT_BACK = 5`` in
``ous_1r``), and the whole loop is ``OUS_LAT_LOOP_2R = 12`` NCO beats
(``OUS_LAT_LOOP = 9``). The requirement allows at most 10 cycles from
interpolator output to NCO, and the joint equalizer is the only addition
to that path. Acquisition and the adaptation lie outside the timing loop.
