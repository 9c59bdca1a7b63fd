Detector datapath specification
===============================

The soft detector ``ous_det`` runs a max-log-MAP (min-sum) detector with
pattern-dependent noise prediction on a 16-state trellis. It cuts each
sector into windows of 128 bauds, gives each window to one of six engines,
and each engine runs a backward and then a forward recursion over its
window, two bauds a cycle. This page fixes every number format, rounding,
saturation, window rule and latency, so that a bit-true model can be
written from it alone. Ports, framing and registers are in the detector's
interface specification (interface.rst in this folder).

Conventions
-----------

Arithmetic is on two's-complement integers. ``x >>> k`` is an arithmetic
right shift. ``round_k(x) = (x + 2^(k-1)) >>> k`` for ``k > 0`` rounds half
up, and ``round_0(x) = x``. ``ssat_n(x)`` clamps ``x`` to the symmetric
range ``[-(2^(n-1) - 1), 2^(n-1) - 1]`` and ``usat_n(x)`` to
``[0, 2^n - 1]``. Every width named here is a localparam in
``ous_det_defs.vh``. The widths below are the values in that file today.
The word-length study on the detector's results page chooses them, so the
RTL and both models take them from the named parameters and never from a
literal.

========================= ====== ==============================================
localparam                value  meaning
========================= ====== ==============================================
OUS_DET_Z_W               8      input sample ``z``
OUS_DET_TAP_W             8      whitening taps ``w0``, ``w1``, ``w2``
OUS_DET_F_W               18     whitened sample ``f``
OUS_DET_MEAN_W            16     branch mean ``m``
OUS_DET_LAMBDA_W          8      class bias ``lambda``
OUS_DET_E_W               6      error after shift and saturation
OUS_DET_BM_W              8      branch metric
OUS_DET_SM_W              12     state metric, modulo 2^OUS_DET_SM_W
OUS_DET_LLR_W             8      delivered LLR
========================= ====== ==============================================

``OUS_DET_SM_W`` must be at least ``OUS_DET_BM_W + 4`` for the bounds
below to hold. The engine's bound checker asserts it.

Trellis
-------

Bits ``a_k`` are 0 or 1, and bit 1 is the positive NRZ level. The state
before baud ``k`` holds the four bits before it and is numbered::

    s_k = 8 a_(k-1) + 4 a_(k-2) + 2 a_(k-3) + a_(k-4)

The branch at baud ``k`` adds ``a_k`` and is numbered by its five-bit
pattern::

    b = 16 a_k + s_k

so it leaves state ``b mod 16`` and enters state ``b >> 1``. Its class is
``c = b >> 2 = 4 a_k + 2 a_(k-1) + a_(k-2)``. Each state has two incoming
and two outgoing branches. For example branch 21 (``a_k = 1``, state 5,
bits 1 0 1 0 1 from ``a_k`` back to ``a_(k-4)``) enters state 10 and has
class 5.

Branch metric
-------------

The sector's samples are ``z_0 .. z_(N-1)``, 8-bit two's complement as the
stream carries them. A profile (interface specification) gives for each
class ``c`` the taps ``w0_c``, ``w1_c``, ``w2_c``, the bias ``lambda_c`` and
for each branch ``b`` the mean ``m_b``, with two shifts ``SHIFT_E`` and
``SHIFT_LLR``. For baud ``k`` of a sector::

    f_c(k)  = w0_c z_k + w1_c z_(k-1) + w2_c z_(k-2)              (OUS_DET_F_W bits, exact)
    e_b(k)  = ssat_E( round_SHIFT_E( f_(b>>2)(k) - m_b ) )          (E = OUS_DET_E_W)
    BM_k(b) = usat_BM( e_b(k)^2 + lambda_(b>>2) )                   (BM = OUS_DET_BM_W)

``f`` is exact (three 8 by 8 products and two adds fit 18 bits), and the
difference ``f - m`` is exact in 19 bits. So only eight whitened samples are
formed per baud, and the 32 metrics share them. ``BM_MAX = 2^OUS_DET_BM_W -
1`` is the largest metric.

Three cases have every branch metric of the baud equal to 0:

- bauds 0 and 1 of a sector, whose whitened sample would reach samples
  before the sector;
- the pad baud ``N`` of a sector with an odd ``N`` (Windows);
- every baud of a sector whose profile is not valid (interface
  specification), which therefore gives raw LLRs of 0.

A baud with metrics 0 carries no channel information. Bauds 0 and 1 get
their LLRs only through the later samples that they reach through the
target, so those LLRs are small (baud 0's are near 0 with a trained
profile). A sector from the front end begins with its preamble, so nothing
of value is lost.

Recursions
----------

The forward and backward state metrics are::

    alpha_(k+1)(s') = min over b with b >> 1 = s'   of alpha_k(b mod 16) + BM_k(b)
    beta_k(s)       = min over b with b mod 16 = s  of BM_k(b) + beta_(k+1)(b >> 1)

and the raw LLR of baud ``k`` is::

    T_k(b)  = alpha_k(b mod 16) + BM_k(b) + beta_(k+1)(b >> 1)
    L_k     = min over b < 16 of T_k(b)  -  min over b >= 16 of T_k(b)

A positive ``L_k`` means the paths with ``a_k = 1`` are the cheaper, so the
hard decision is ``d_k = 1`` when ``L_k > 0`` and 0 otherwise (a tie
decides 0). Only values are taken from the minimums, never which branch won,
so no tie-breaking rule is needed anywhere.

The hardware steps two bauds at a time (radix 4). The step from ``alpha_k``
to ``alpha_(k+2)`` takes, for each state, the minimum over its four
two-baud predecessors of ``alpha_k + BM_k + BM_(k+1)``, which is exactly the
result of two radix-2 steps, and the backward step is the mirror image. A
model may therefore run radix-2 steps in plain integers.

Modulo state metrics
~~~~~~~~~~~~~~~~~~~~

The hardware holds every state metric modulo ``2^OUS_DET_SM_W`` and never
subtracts a normalization term. Any state is reached from any other in four
bauds, and metrics are never negative, so at every baud the spread of a
recursion's metrics is at most ``4 BM_MAX``. The candidates that one
radix-4 compare sees differ by at most ``6 BM_MAX < 2^(OUS_DET_SM_W - 1)``,
so comparing them by the sign of their ``OUS_DET_SM_W``-bit difference
gives the true order. With ``OUS_DET_BM_W = 8`` the bound is 1,530 against
2,048.

The LLR unit first takes each metric relative to that of state 0::

    a'(s) = (alpha_k(s) - alpha_k(0)) mod 2^SM, read as signed
    b'(s) = (beta_(k+1)(s) - beta_(k+1)(0)) mod 2^SM, read as signed

which is exact because ``|a'|, |b'| <= 4 BM_MAX < 2^(SM-1)``. It then forms
``T'(b) = a'(b mod 16) + BM_k(b) + b'(b >> 1)`` in ``OUS_DET_SM_W + 1``
bits. ``T'`` lies in ``[-8 BM_MAX, 9 BM_MAX]`` and differs from ``T`` by the
same constant for every branch, so ``L_k`` is unchanged. Any two ``T`` of
one baud differ by at most ``9 BM_MAX`` (2,295 with 8-bit metrics), so
``L_k`` fits ``OUS_DET_SM_W + 1`` bits. A bit-true model may run the whole
detector in unbounded integers and will agree with the hardware exactly.

Delivered LLR
~~~~~~~~~~~~~

The delivered LLR keeps the sign of ``L_k`` and shifts its magnitude, which
truncates toward zero and keeps the output symmetric::

    llr_k = sign(L_k) * min( |L_k| >> SHIFT_LLR , 2^(OUS_DET_LLR_W-1) - 1 )

so it lies in ``[-127, 127]`` and -128 never occurs. The baud counts as
saturated when ``|L_k| >> SHIFT_LLR`` exceeds 127. A sector's saturated
count is the number of its delivered bauds that saturated (the pad baud is
never counted).

Windows
-------

A sector of ``N`` bauds is cut into windows of ``W = 128`` bauds
(``OUS_DET_WIN``) from baud 0: window ``j`` covers ``[s, s + L)`` with
``s = 128 j`` and ``L = min(128, N - s)``. An empty sector has no window.
When ``N`` is odd the sector is extended to ``Np = N + 1`` bauds by the pad
baud ``N``, whose metrics are 0, so that every radix-4 step covers two bauds
and the backward recursion starts on an even baud. The pad's LLR is never
delivered. ``Lp`` is ``L`` plus 1 for the last window of an odd sector and
``L`` otherwise.

With ``D = 32`` (``OUS_DET_WARM``), window ``j``:

- runs its backward recursion from ``beta_eb = 0`` for all states, with
  ``eb = min(Np, s + W + D)``, down to ``beta_(s+2)``, and keeps
  ``beta_k`` for the even ``k`` in ``[s + 2, s + Lp]``;
- runs its forward recursion from ``alpha_fs = 0`` for all states, with
  ``fs = max(0, s - D)``, up to ``alpha_(s+Lp-2)``;
- delivers ``llr_k`` and ``d_k`` for ``k`` in ``[s, s + L)``.

The backward warm-up is ``eb - s - Lp`` bauds (0 to 32) and the forward
warm-up ``s - fs`` bauds (0 or 32). The first window of a sector has no
forward warm-up, and the last window has no backward warm-up, so at a
sector's edges the recursions start from all-equal metrics, and nothing
passes from one sector to the next. The samples a window needs are bauds
``[fs - 2, eb)`` of its sector, that is beats ``16 j - 5`` to
``16 j + 19`` at most (25 beats, and fewer at the sector's edges).

For example a sector of 301 bauds has three windows and ``Np = 302``.
Window 0 runs beta from 160 down to 2 and alpha from 0. Window 1 runs beta
from 288 and alpha from 96. Window 2 has ``L = 45`` and ``Lp = 46``, runs
beta from 302 (the pad baud 301 has metrics 0) and alpha from 224, and
delivers bauds 256 to 300.

Radix-4 steps of a window:

============================ =================================================
recursion                    steps
============================ =================================================
backward, warm-up and kept   ``(eb - s - 2) / 2``, of which the last
                             ``Lp / 2 - 1`` give kept values; ``beta_(s+Lp)``
                             is the first kept value (the start value when
                             ``eb = s + Lp``)
forward                      ``(s + Lp - 2 - fs) / 2``
LLR pairs                    ``Lp / 2``, pair ``(k, k + 1)`` for even ``k``
============================ =================================================

LLR pairs
~~~~~~~~~

The forward recursion gives ``alpha`` at even bauds and the LIFO holds
``beta`` at even bauds, so the LLR unit forms the odd ones itself. For the
pair ``(k, k + 1)`` it takes ``alpha_k``, ``BM_k``, ``BM_(k+1)`` and
``beta_(k+2)``, forms ``alpha_(k+1)`` by one radix-2 forward step and
``beta_(k+1)`` by one radix-2 backward step, and then ``L_k`` from
``alpha_k``, ``BM_k``, ``beta_(k+1)`` and ``L_(k+1)`` from ``alpha_(k+1)``,
``BM_(k+1)``, ``beta_(k+2)``. The radix-2 intermediates are held modulo
``2^SM`` like every metric and obey the same spread bound.

Engines
-------

There are six engines (``OUS_DET_ENGINES``). Each has one backward unit,
one forward unit, one LLR unit, branch-metric units for two bauds a cycle
in each direction, a sample buffer of two halves, the beta LIFO and an
output buffer of two windows. An engine holds at most two windows, one in each half of its
sample buffer.

Dispatch
~~~~~~~~

A window is opened on an engine by the first beat of its sector that it
needs (beat ``16 j - 5`` or the sector's first beat), and closed by its
last needed beat (beat ``16 j + 19``) or by the sector's TLAST beat,
whichever comes first. An engine can take a window when one half of its
sample buffer is free and it holds no open window. The engines are
searched in turn, starting from the engine after the one that took the
previous window (engine 0 after reset), and the window goes to the first
one that can take it. A window whose history beats
(``16 j - 5`` to ``16 j - 1``) were captured but whose own first beat never
comes, because the sector ended, is cancelled: its half is freed and it
leaves no trace, though the search has moved past its engine. At
one beat a cycle the rule deals the windows out to the engines in turn, and
an engine that is still busy is skipped, so that a sector of short and
long windows does not leave its long windows always on the same engines.

The rule is not simply the lowest-numbered engine that can take the window.
In a 384-baud sector after an idle input, engine 0 can take window 2 (its
window 0 is closed and it has a free half), but its forward unit is busy
with window 0 until about cycle 166, so window 2 would come out about 210
cycles after the TLAST beat. Dealt in turn, window 2 goes to engine 2.

Inside an engine the windows go through the backward unit, the forward
unit and the output buffer in the order they were opened. Each stage waits
for the next:

- the backward pass of a window starts when the window is closed, its
  profile set is loaded, the backward unit is free, and the forward pass of
  the window before it on the same engine has read its first LIFO entry;
- the forward pass of a window starts when the forward unit is free, the
  output buffer has a free slot for the whole window, and the window's backward
  pass is close enough to its end that the first beta the forward pass
  reads is written before it (Engine schedule);
- a sample buffer half is freed when the forward pass has read the
  window's last samples.

An output-ready stall therefore stops the engines window by window and
then the input, and nothing overflows or is reordered.

Beta LIFO
~~~~~~~~~

The LIFO holds 64 entries of 16 metrics (``OUS_DET_WIN / 2`` by
``16 OUS_DET_SM_W`` bits) in one 1R1W RAM behind the wrapper. Successive
windows on an engine alternate the address direction. A window in the up
direction writes its ``t``-th kept beta (``t = 0`` for ``beta_(s+Lp)``) at
address ``t``, and its forward pass reads them back from ``Lp / 2 - 1`` down
to 0. A window in the down direction writes at ``63 - t`` and reads from
``64 - Lp / 2`` up to 63. The backward pass of the next window writes from
the far end while the forward pass of the window before it reads toward the
near end. Because the next window writes only after that forward pass has
made its first read, and both then move one entry a cycle, every write
lands on an entry that has already been read, whatever the two windows'
lengths.

Engine schedule
~~~~~~~~~~~~~~~

The cycle counts of an engine's pipeline are localparams:

======================== ===== ==============================================
localparam               value from, to
======================== ===== ==============================================
OUS_DET_LAT_BM           3     cycle a step is issued, end of the cycle its
                               branch metrics and two-baud sums are
                               registered; the ACS adds them in the next
                               cycle
OUS_DET_LAT_LLR          4     end of that cycle, end of the cycle the
                               step's two LLRs are written into the output
                               buffer
======================== ===== ==============================================

A pass issues one step a cycle from its start cycle, with no bubble inside
a window, and a step issued in cycle ``t`` is in the ACS in cycle ``t + 4``.
The backward pass of a window with span ``S = eb - s`` issues ``S / 2``
steps. Step ``i`` covers bauds ``s + S - 2 - 2i`` and ``s + S - 1 - 2i``, and
the last one, which covers bauds ``s`` and ``s + 1``, only writes
``beta_(s+2)``. The forward pass issues ``Lp / 2 + w`` steps, with ``w = 0``
for the first window of a sector and 16 for the others. Step ``i`` covers
bauds ``fs + 2i`` and ``fs + 2i + 1``, and the last one only feeds the LLR
unit. So each pass takes one step more than its recursion has, and a full
window costs 80 cycles in each direction.

A backward step writes the metrics it starts from into the LIFO in its ACS
cycle, when it is one of the last ``Lp / 2`` steps. With the backward start
in cycle ``B``, the writes therefore fall in cycles ``B + 4 + (S - Lp) / 2``
to ``B + 3 + S / 2``. Forward step ``i`` with ``i >= w`` reads its beta in
cycle ``F + 3 + i``, one cycle before its ACS cycle, with the forward start
in cycle ``F``.

The sequencer starts a pass in the first cycle in which all its conditions
hold. A window counts as closed from the cycle after the engine sees its
close.

============= ===============================================================
pass          starts when
============= ===============================================================
backward      the window is closed and is the oldest one not yet started;
              its set is loaded (or its profile is invalid); the backward
              unit has issued its last step; and the window before it on
              the engine, until the output unit releases it, has started
              its forward pass at least ``w' + 3`` cycles before, ``w'``
              being that pass's ``w``, so that its first LIFO read is done
              (this holds for a window of four bauds or fewer too, whose
              half is freed before that read)
forward       the window's backward pass started at least
              ``max(S / 2 - w, 0) + 1`` cycles before; the forward unit has
              issued its last step; and the output buffer holds at most
              one window
============= ===============================================================

The forward rule puts the first LIFO read in cycle ``B + S / 2 + 4``, one
cycle after the last write, and when ``S / 2 >= w`` (every window except a
last window of fewer than 32 bauds) the window's last LLRs are written in
cycle ``B + (S + Lp) / 2 + 7``. A sample buffer half is freed at the end of
the forward pass's last issue cycle, and ``eng_take`` shows it from the next
cycle.

At one beat a cycle with window ``j``'s own first beat accepted in cycle 0,
a full window (``S = 160``, ``Lp = 128``, ``w = 16``) runs as follows, with
the input unit issuing a beat the cycle after it is accepted:

============================================= ===============================
work                                          cycles
============================================= ===============================
window opened by beat ``16 j - 5``, seen by   -3
the engine
last needed beat accepted, close seen by the  19, 21
engine
backward pass issues its 80 steps             22 to 101
LIFO writes                                   42 to 105
forward pass issues its 80 steps              87 to 166
LIFO reads                                    106 to 169
LLRs written to the output buffer             110 to 173, row ``r``
                                              complete in ``113 + 4r``
                                              and counted by
                                              ``eng_ob_rows`` from
                                              ``114 + 4r``
sample buffer half freed, ``eng_take`` high   end of 166, 167
backward pass of window ``j + 6`` on the same may start from 106, starts at
engine                                        118
output buffer slot for window ``j + 6``       freed by the release of window
                                              ``j - 6``, needed by 182
same half needed by window ``j + 12``         issued in 188
============================================= ===============================

So a half comes free 21 cycles before it is needed. Because the output
buffer holds two windows, the output unit has 104 cycles after the last row
of a window is written to release it before the engine's forward pass after
next waits.

A window closed by the TLAST beat accepted in cycle ``x`` starts its
backward pass in cycle ``x + 3`` unless the window before it on its engine
holds it back. In a sector of seven windows, for example, window 6 shares
its engine with window 0, and when the TLAST beat comes soon after beat 96
it waits for window 0's first LIFO read. A full last window (``S = Lp = 128``)
then writes its last LLRs in cycle ``x + 138`` when it is alone on its
engine. When both slots of its engine's output buffer still hold windows,
its forward pass waits for the older one's release, so its last LLRs come
later. The slowest case is the window before a last window of 32
bauds, which is closed by the same TLAST beat and has ``S = 160``, and it
writes its last LLRs in cycle ``x + 154``.

Latency and throughput
----------------------

With the output ready, the detector takes any single sector after an idle
input at one beat a cycle, and the runs of back-to-back sectors that stall
are given below. The latency from a
sector's TLAST input beat to its TLAST output beat is set by its last two
windows, because the window before the last one ends its backward pass at
the sector's end too when the last window has 32 bauds or fewer. The exact
figures, in cycles from the cycle the TLAST beat is accepted to the cycle
the TLAST output beat is first valid, are given in the table below with the
make target that measures them.

================================================ =======
case (``make test-det-known``, run ``latency``)  cycles
================================================ =======
empty sector alone                               6
1 baud alone                                     16
7 bauds alone                                    22
8 bauds alone                                    23
16, 32 and 64 bauds alone                        31, 47, 79
33 bauds alone                                   48
128 bauds alone                                  143
129 bauds alone                                  144
160 to 4,384 bauds alone                         162
40 back-to-back sectors of 1 to 4,384 bauds      no bound
================================================ =======

A sector of 160 bauds or more measures 162 cycles alone whether its last
window is full (256, 384 or 4,096 bauds) or has 32 bauds or fewer, because
the window before the last one then ends at the sector's end too.

The ``alone`` run of ``make test-det`` sends each of these single sectors,
every TLAST position and TKEEP in the first two windows and random
lengths, each after an idle gap and some earlier traffic, and checks the
cycle of every output beat against a cycle model of this specification.

Under back-to-back input a sector also waits for the engines that earlier
sectors still hold, so its latency depends on the lengths before it, and
the design guarantees no worst case there. The ``latency`` run draws 40
back-to-back sectors of 1 to 4,384 bauds on one profile with the output
always ready. Over its seeds 15 to 54 (``make test-det-known
DET_KNOWN_RUNS="latency:15 ... latency:54"``) the largest latency measured
is 225 cycles, at seed 36.

No length below 4,096 bauds is free of stalls in every case, so the
specification states no no-stall bound, and the requirement of one beat a
cycle for sectors of two windows or more is missed. Back-to-back sectors of one length from
129 bauds up stall the input for most lengths, on one profile and on two in
turn alike, and so does the random mix of the ``throughput`` run. The table
gives the stall cycles of 30 sectors of each length (``make test-det``, run
``rate_sweep``).

=========== ============ ==================
bauds       input beats  input stall cycles
=========== ============ ==================
129         510          128
136         540          116
144         570          97
160         630          101
176         690          62
192         750          35
224         870          16
256         990          3
257         990          216
288         1,110        117
320         1,230        44
384         1,470        3
385         1,470        190
448         1,710        0
512         1,950        9
640         2,430        14
1,024       3,870        9
4,096       4,104        0 (8 sectors, run ``dd2_full_rate``)
=========== ============ ==================

One cause is known. With the windows dealt in turn, the engines that take
each sector's window 0, which has no forward warm-up and so cannot overlap
its passes, can be the same few engines sector after sector. For 136-baud
sectors, two windows each, these are every second engine. A second limit
is the sample buffer. A window 0 holds its half for about 150 cycles (its
17 beats, then 68 backward and 64 forward steps in turn), so 136-baud
sectors at one beat a cycle keep about 10 of the 12 halves busy, and any
uneven dealing stalls the input. Preferring, in turn, an engine whose
backward unit is free and whose windows have all started their forward
passes removes the stalls from 224 to 256 bauds and at 640 and 1,024 bauds,
but adds stalls at 129 to 176 and at 448 bauds, so the design keeps the
dealing in turn. The stalls of sectors whose last window has one baud (257
and 385 bauds) have not been traced. Under the random lengths of the
``latency`` run the largest latency measured is 225 cycles, above the
requirement.

The output unit takes one order entry a cycle, so the output path itself
adds no bubble at window and sector ends. This does not change any figure
above, because the stalls come from the engines. Runs of one-beat sectors
are limited by the engines too: a window of 5 to 8 bauds holds its engine
for 7 or 8 cycles (backward start, its steps, and the forward pass that
must follow), so six engines take 6 such sectors in 7 or 8 cycles.

Input and output part
~~~~~~~~~~~~~~~~~~~~~

The input and output units add fixed pipeline depths to the engine's part.
A cycle count below runs from the cycle named in the first column to the
cycle in which the event of the second column is first seen, with nothing
waiting in front of the beat and the output ready.

=========================================== =============================== ======
from                                        to                              cycles
=========================================== =============================== ======
input beat accepted at the port (``a``)     beat issued                     1
beat issued                                 its capture, open, close or     1
                                            cancel seen by the engines
row first counted on ``eng_ob_rows``        pop seen by the engine, row     1
                                            read
row read                                    beat written into the output    1
                                            FIFO (cycle ``w``), sector
                                            reported on ``out_sec_*``
beat written into the output FIFO           beat valid on ``m_axis``        1
empty sector's TLAST beat accepted          its output beat valid on        6
                                            ``m_axis``
=========================================== =============================== ======

So a sector's TLAST beat reaches the engines two cycles after it is
accepted, and a row reaches the port three cycles after the engine counts
it. An empty sector after an idle input takes one cycle to issue, one to
the order FIFO's head and one into the output unit's entry queue, and then
the three cycles of a row.

The requirement is a latency of at most 200 cycles for any sector with the
output ready, and one input beat a cycle for sectors of two windows or
more. A profile switch between sectors costs nothing measurable: every
length of the ``rate_sweep`` run stalls exactly as much on two profiles in
turn as on one.

Guidance to software: training a profile
----------------------------------------

Software trains the profile of each zone from sectors of known data, read
through the zone's front end settings. It estimates per class the noise
covariance, an order-2 predictor and the prediction error variance, and
per branch the mean samples, and quantizes them into the profile words with
SHIFT_E and SHIFT_LLR chosen by rule. The procedure and its rules are on
the training page (training.rst in this folder).
