Measured results
================

We measure the timing front end the way the requirements state its targets:
seeded sectors of Lorentzian readback go through ``ous_1r`` or ``ous_2r``
with acquisition in front, the bench dumps the ADC beats, the stream, the
registers and the instant of every baud, and a floating-point model replays
the same ADC samples with ideal processing. Every figure below names the
make target that produced it. A figure that was not measured says so and
why.

The NCO was changed late in the design. It now places every adjustment,
the hand-off jump included, within the beat it reaches or the next one,
where the earlier NCO held back in a carry any adjustment that would have
put an instant before the start of its beat (datapath specification, NCO
and interpolators). The target tables and clock-offset studies of both
tops, the frequency limit, the input-SNR sweep, the clean-preamble trace,
the LMS runs of the reduced set and the slip table were measured on the
current NCO, and each says so. Every other figure on
this page was measured on the earlier NCO and has not been run again, as
its section says.

The harness's zone design changed after that. It now designs a monic
target without a DC null, for the slicer (see Decisions and the target),
where it used to design a target with a DC null whose decision delay gave
the least error over the whole target. At the same time the target bench
began to draw each sector right after reseeding the channel, as the
channel dump of the model studies does, so that both benches give the same
bits and noise for a sector of the list (see Cycle slips). The target
tables of ``ous_1r``, the reduced sets of ``ous_2r``, the two-reader full
set, the decision study and the slip table were measured with the monic
target and the new draws, and each says so. The other figures on this page
come from the earlier target and draws.

Channel
-------

The channel class (``dv/tb/ous_channel.svh``) builds the readback with real
arithmetic. Each bit boundary carries a transition response
``h(t) = 1 / (1 + (2t / PW50)^2)`` weighted by half the change of the NRZ
level, the sum is scaled to the isolated-transition peak, noise is added,
and the result is rounded and clipped to the 6-bit ADC code. These are the
conditions of every run on this page unless a study says otherwise.

========================== =================================================
parameter                  value
========================== =================================================
ADC                        2.667 GS/s, 6-bit two's complement
isolated-transition peak   16 LSB
oversampling ratio (OSR)   1.25 to 3.33 samples per bit (zone nominal)
PW50/T                     1.6 to 2.6, uniform per sector
input SNR                  16 dB
transition jitter          0.02 T RMS, Gaussian, per transition
written frequency offset   -0.25 % to +0.25 %, uniform per sector
ADC clock offset           -500 to +500 ppm, uniform per sector
speed modulation           0.05 % sinusoidal, one period per 4,096 bits,
                           random start phase
sector                     256-bit 2T preamble (1100 repeating), 32-bit sync
                           mark 0x5A3CF00D, 4,096 random bits, then idle
start                      equalized bit 0 up to one baud and two samples
                           ahead of the read gate, at a random phase
asperities and dropouts    none in these runs
========================== =================================================

Input SNR is the isolated-transition peak squared over the noise variance in
a bandwidth of half the baud rate. The noise is white at the ADC, so its
per-sample variance is ``peak^2 / 10^(SNR/10) * (fs/2) / (fb/2)``, which is
``peak^2 / 10^(SNR/10) * OSR`` with the actual samples per bit.

The ADC clock offset scales the sampling rate and the written frequency
offset scales the bit rate. The actual samples per bit is therefore
``OSR * (1 + clock offset) / (1 + frequency offset)``. The speed modulation
moves the bit boundaries by up to 0.33 T either side of that rate.

Zone programming
----------------

The harness (``dv/model/ous_sectors.py``) programs one zone per sector.

- Equalizer and target. The 16 taps and the three-tap target are the joint
  minimum mean-square design for the sector's PW50, OSR and SNR, with
  ``g0`` held at 1 (a monic target) and no DC null, scaled together so
  that the largest tap is 500/256. The design is solved for decision
  delays from 2 to 14 samples in steps of 1/8 sample, and the delay with
  the least error against ``g0`` is kept. ``TGT_DESIGN`` selects the
  earlier form (``whole``) or the monic form with a DC null
  (``monic-null``) on any target of this page. The delay is
  the equalizer delay: the taps are chosen so that the equalized readback,
  sampled at a bit's instant plus the delay, best matches the target, so
  the model and every timing figure below take the true baud instant as
  the channel's bit instant plus this delay.
- Step. The zone step is the nominal OSR, and RSTEP is
  ``round(2^46 / STEP)``. The written frequency offset (up to 0.25 %) is
  left to acquisition, and the ADC clock offset and the speed modulation
  to the loop.
- Acquisition. A 112-baud window of 16-baud blocks from baud 0 (no
  settle), paired at a lag of 4 blocks, about half the block count. This
  is the longest window the datapath specification allows. The deadline
  is baud 120 and the magnitude floor DMIN is 10. A clean preamble gives a
  magnitude of 57 at OSR 1.25 and PW50/T 2.0, and more at a higher OSR,
  while noise alone at 16 dB gave 0 in 20 trials (``make
  targets-selftest``). The reference phase REF is computed from the
  equalized response at the preamble frequency with the demodulator's and
  the interpolator's corrections, as the datapath specification gives it
  (see Acquisition on clean preambles). ``TGT_ACQ`` sets other
  values of settle, window and lag (``make targets TGT_ACQ=8,96,3``).
- Loop. Tracking starts in gear 0 on the beat after the hand-off. The
  shifts come from the expected detector gain (2T preamble for gears 0 and
  1, random data for gear 2). In gears 0 and 1 a phase error shrinks by
  1/16 per NCO beat, with an integral gain of 1/8 (gear 0) and 1/4 (gear 1)
  of the square of that. In gear 2 it shrinks by 1/80 per baud, which is
  ``8 / (80 OSR)`` per beat, with an integral gain of 1/4 of the square of
  the per-beat figure. Gear 1 starts at baud 192 and gear 2 at baud 320.
  Each gain is rounded to the nearest power of two. With a PW50/T of 2.1,
  for example, the gear 2 shifts (kp, ki) are (9, 7) at OSR 1.25 and 3.33
  and (8, 7) at OSR 2.00.
- Sync mark. Tolerance 6, window from baud 272 for 96 bauds.
- Frequency limit. Off (zone word FREQ_LIM is 0). ``TGT_FLIM`` enables it
  in every zone at the given ppm of the zone step (``make targets-full
  TGT_FLIM=4000``), see Frequency limit.

Acquisition bypass stays a harness option (``TGT_BYPASS=1`` on any target
below). The zones then close the loop at baud 16 with no jump, and the
zone step carries the written frequency offset with a residual error drawn
from -100 to +100 ppm, standing in for an estimate.

The bench resets the block ahead of every sector. After the reset the NCO
runs at its reset step of 2.0 samples, so its phase stays 0 and the start
beat begins at ``P_s = 0``. The channel then starts bit 0 a whole number
of samples before the read gate, plus a uniform fraction of a sample. The
whole number is the equalizer delay rounded up, plus one, plus 0 to
ceil(OSR) - 1 further samples drawn per sector, so the equalized preamble is present from
baud 0 and the first baud falls at a random phase within the bit. The
bench also restarts the channel's generator from the sector's seed and
erases its history, so a sector replays exactly from its line in the
sector list, whatever ran before it, and the seed on the miss list is
enough to find it (``make targets-replay TGT_ID=n``).

Figures
-------

The floating-point model (``dv/model/ous_float.py``) replays the dumped ADC
codes with ideal processing: no DC offset and unit gain, the zone's taps in
floating point, a 64-tap Kaiser-windowed sinc interpolator at the true bit
instants plus the equalizer delay, and the target ``d_k = g0 a_k + g1 a_(k-1)
+ g2 a_(k-2)`` from the written bits. On a tone at 0.4 cycles per sample the
interpolator's error is 98 dB below the tone (``make targets-selftest``).

Output SNR is ``10 log10(sum d_k^2 / sum (y_k - d_k)^2)`` over the 4,096
data bits of a sector, where ``y_k`` is the model's sample or four times the
stream sample. The SNR loss of a sector is the model's output SNR minus the
block's.

Bauds are matched to bits through the tentative decisions, in windows of
256 bauds. A change of the best match between windows is a cycle slip.

The timing error is read from the block's own instants. A monitor bound to
``ous_itp`` (``dv/tb/targets/ous_instant_mon.sv``) records every baud that
the unit delivers on an active beat, with its baud index, the sample index
of its beat, its lane and mu, the epoch, the tracking flag and the NCO step.
The instant of a baud is ``sample index + lane + mu / 64`` samples from lane
0 of the start beat, which is exactly the point at which the Farrow
interpolator took it. The monitor's bauds are checked one for one against
the stream samples. The timing error of a data baud is its instant minus
the true instant of the bit it was matched to (the channel's bit instant
plus the equalizer delay), in T, and the RMS timing error of a sector is
taken over every data baud, so a static offset counts in full. On the
Python copy of the datapath with the loop open and a known offset of
0.05 T, this reads back the exact instants less the truncation of mu, by
0 to 1/64 sample, on every baud (``make targets-selftest``).

As a cross-check ``make targets`` also prints the older estimate, which
does not use the instants (the full set leaves it out to halve its run
time). The timing error of each group of 16 data bauds is
the least-squares shift that takes the model's samples onto the stream
samples, in three Newton steps on the model's sinc slope, and the RMS is
taken over the groups. On the Python copy with the loop open it reads a
static error of 0.05 T as 0.044 T to 0.053 T, and no error at all as 0.013
to 0.019 T RMS at OSR 1.25 (mostly the cubic interpolator's own error) and
at most 0.005 T at OSR 2.00 and 3.33 (``make targets-selftest``).

Acquisition is measured at baud 120, the last baud the requirement allows,
in every sector whose hand-off (the first baud of the new epoch) came by
then. The phase error is the instant of baud 120 minus the nearest true
baud instant, in T, because the preamble fixes the phase only modulo one
baud. The frequency error is the NCO step at baud 120 against the
channel's local bit period there, in ppm. The NCO places the jump on the
hand-off beat or the beat after it, and the loop's first result arrives
only nine beats after the hand-off, so at baud 120 the NCO still runs on
acquisition's step and jump alone. A sector with ACQ_FAIL set, or without
a hand-off by baud 120, misses both targets.

The sync index is exact when SYNC_INDEX equals the last bit of the mark
plus the baud-to-bit offset of the first data window. The sync phase error
is SYNC_TIME minus the ideal instant of the mark's last bit, in T.

Both targets run the Python copy of the datapath formats
(``dv/model/ous_fixed.py`` with ``dv/model/ous_acq.py``, written from the
datapath specification) on every dump from the same start. A sector passes
when its stream samples, tentative bits and baud instants equal the
Python's baud for baud, and its three acquisition registers equal the
Python's decision. A difference is a failure of the target, while a missed
requirement is listed and counted beside it. The closing line says both,
for example ``bit-exact: 48 passed, 0 failed (sectors equal to the Python
datapath); requirement targets missed in 48 of 48 sectors``.

Cramer-Rao bounds
-----------------

Through the acquisition window the equalized 2T preamble is a tone at a
quarter of the baud rate, so the bounds for the phase and frequency of a
tone of unknown amplitude in white Gaussian noise apply. With a tone SNR
``rho`` (tone power over the noise power in half the baud rate, which is
the SNR per baud) and a window of ``N`` bauds::

    var(w)      >= 12 / (rho N (N^2 - 1))              w in radians per baud
    var(phi_c)  >= 1 / (rho N)                         at the window centre
    var(phi_k)  >= var(phi_c) + (k - k_c)^2 var(w)     projected to baud k

The frequency error is ``sigma_w / (pi / 2)`` of the bit rate, and one
radian of the tone is ``2 / pi`` of T.

The preamble's transitions come every 2T with alternating sign, so its
fundamental has the amplitude ``a = |H(1/4T)| / T``, where
``H(f) = peak (pi PW50 / 2) exp(-pi PW50 |f|)`` is the Fourier transform of
the Lorentzian transition. That gives
``a = peak (pi PW50 / 2T) exp(-pi PW50 / 4T)``, or 0.65 peak at a PW50/T
of 2.0. By the definition of input SNR the noise power in half the baud
rate is ``peak^2 / SNR``, so ``rho = (a / peak)^2 SNR / 2``. The equalizer
scales the tone and the noise at the tone's frequency by the same gain, so
``rho`` is the same after it. We leave out the ADC's quantization and the
transition jitter, so these are bounds for the white noise alone.

At 16 dB and the harness window (``N = 112`` from baud 0, so the window
centre is baud 56 and the hand-off near baud 114) the bounds are
(``make study-bounds``):

======= ========= ============ ============== ============ ============
PW50/T  tone SNR  phase at     phase at the   phase at     frequency
                  the centre   window end     baud 120
======= ========= ============ ============== ============ ============
1.6     10.1 dB   0.019 T      0.038 T        0.042 T      583 ppm
2.0     9.3 dB    0.021 T      0.041 T        0.046 T      639 ppm
2.6     7.5 dB    0.025 T      0.051 T        0.056 T      787 ppm
======= ========= ============ ============== ============ ============

Each figure is one standard deviation. To hold 99 % of sectors within a
limit, a Gaussian error needs a standard deviation of 1/2.58 of it, which
is 39 ppm and 0.0155 T here. The frequency bound is 15 to 20 times that,
and the phase bound at baud 120 is 2.7 to 3.6 times that. This window is
the longest that the datapath specification allows, and no estimator over
it meets either acquisition target at 16 dB. Even at 22 dB the bounds are
292 to 394 ppm and 0.021 to 0.028 T at baud 120. The window of the first
attempt below (96 bauds after 8 of settle) gives 735 to 992 ppm and 0.051
to 0.069 T at baud 120. A periodogram estimator on a synthetic tone at the
same tone SNR comes within 10 % of the frequency bound and the phase bound
at the window end (``make targets-selftest`` checks that it lies within
0.9 to 1.3 times the bound).

Targets
-------

The reduced set (``make targets``, 48 sectors, 16 at each of OSR 1.25,
2.00 and 3.33) runs in CI. The full set (``make targets-full``, 2,000
sectors with the OSR drawn from 1.25 to 3.33) runs outside it and takes
13 to 15 minutes on 2 jobs of a loaded 8-core machine (3.5 minutes for the
zone designs, about a minute in the simulator and the rest in the Python
copy and the report). Both print every miss with its sector and seed, and
the counts below are taken from those lists. Every zone runs acquisition
with LMS and the frequency limit off, and every sector starts at a random
phase. Both columns were measured on the current NCO, with REF as the
harness now programs it, the monic target and the new draws. The full set
ran again on the release design, whose acquisition clamps its rate after
the product rather than before it (timing page), and gave the same
figures and the same list of misses, in 26 minutes on 2 jobs of a machine
loaded 3 to 5 times over.

============================ ====================== ========================= =========================
target                       requirement            reduced set, 48 sectors   full set, 2,000 sectors
============================ ====================== ========================= =========================
acquisition phase error      at most 4 % of T at    met in 30, median 0.031   met in 1,107, median
                             baud 120 in 99 % of    T, 99th percentile 0.12 T 0.035 T, 99th percentile
                             sectors                                          0.14 T
acquisition frequency error  at most 100 ppm at     met in 4, median 423      met in 215, median 517
                             baud 120 in 99 % of    ppm, 99th percentile      ppm, 99th percentile
                             sectors                1,401 ppm                 1,978 ppm
tracking RMS timing error    at most 0.03 T         met in 0, median 0.062 T, met in 1, median 0.057 T,
                                                    without a slip median     without a slip median
                                                    0.061 T, worst 0.141 T    0.056 T, worst 0.188 T
cycle slips                  none                   4 in 3 sectors            246 in 75 sectors
output SNR, OSR 1.25 to 1.70 within 0.5 dB of the   met in 9 of 16, worst     met in 383 of 432, worst
                             model                  loss 0.69 dB              loss 9.45 dB
output SNR, OSR 1.70 to 2.60 within 0.5 dB of the   met in 13 of 16, worst    met in 837 of 888, worst
                             model                  loss 1.31 dB              loss 8.83 dB
output SNR, OSR 2.60 to 3.33 within 0.5 dB of the   met in 16 of 16, worst    met in 650 of 680, worst
                             model                  loss 0.27 dB              loss 8.30 dB
sync index                   exact                  exact in 48               exact in 1,968, no mark
                                                                              in 3, off in 29
sync fractional phase        within 1/32 T of the   met in 8, median 0.060 T  met in 690, median 0.046
                             model                                            T
============================ ====================== ========================= =========================

Every sector handed off between baud 112 and baud 119, and none failed
acquisition. The model's output SNR against the sector's own target is
about 7.5 dB in every OSR band (7.9 dB with the earlier target, whose DC
null fits the Lorentzian channel better over the whole target but leaves
the slicer less), and the sectors cover clock offsets up to 500 ppm.

Both sets are bit-exact: the Python copy of the datapath and acquisition
matches the block in every stream sample, tentative bit, baud instant and
acquisition register of all 48 and all 2,000 sectors, so the misses are
those of the specified design under the harness's programming, not of
the RTL.

Acquisition. The frequency error is close to its Cramer-Rao bound. Over
the full set its median of 517 ppm stands for a standard deviation of
about 770 ppm, against bounds of 583 to 787 ppm across PW50, and it grows
with PW50 as the bound does (medians of 474, 509 and 578 ppm in the
thirds of the PW50 range). The phase error at baud 120 has a median of
0.035 T, again near the bound. Where the jump was aimed (the instant the
first baud after the hand-off would have had with the whole jump), the
median is 0.033 T and the 99th percentile 0.13 T. The NCO places the jump
within the hand-off beat or the next, and no sector of the full set is
more than 0.02 T from the aim at baud 120. On the earlier NCO, which held
such a jump in its carry until the phase of later beats left room for it,
56 sectors were, and the 99th percentile of the phase error at baud 120
was 0.22 T. The counts that meet each target hardly depend on the NCO or
the target (1,115 and 230 sectors on the earlier NCO, 1,129 and 227 with
the earlier target on the new draws), because the median sector is
limited by the noise. Only 205 sectors meet both acquisition targets.

Tracking. The RMS timing error from the instants has a median of 0.057 T,
and 0.056 T over the 1,925 sectors without a slip, whose static offset has
a median magnitude of 0.008 T. One sector reaches 0.03 T, at 0.0298 T. The
worst figures of slipping sectors (up to 9 T) only say that their bauds
no longer pair with the written bits. The group-fit cross-check on the
reduced set agrees with the instants within a few thousandths of T in the
median. The slips follow decision errors (see Decisions and the target and
Cycle slips), and at 22 dB input SNR no sector of 48 slipped and the
median RMS error was 0.028 T with the earlier target (see the input-SNR
sweep below).

Output SNR. A sector without a slip loses a median of 0.17 dB against the
model (0.28, 0.15 and 0.14 dB in the three OSR bands), and about 0.2 dB
at OSR 1.25 is the interpolator's own error (see the word-length study).
Every sector within 0.5 dB is one without a slip, and the misses come from
the sectors that slip or track with a large error.

Sync. A mark that is not found, or found at the wrong index, follows a
slip or a large timing error ahead of the mark. The sync phase error is
the timing error at the mark's last bit, so it misses 1/32 T for the same
reason as the tracking RMS error.

For comparison, the first attempt used a 96-baud window after 8 bauds of
settle at a lag of 3 blocks (``make targets TGT_ACQ=8,96,3``, the reduced
set, on the earlier NCO and REF). It met the phase target in 25 and the
frequency target in 3 of the 48 sectors, with medians of 0.040 T and 605
ppm, and 17 sectors slipped.

Decisions and the target
------------------------

The slicer decides ``a_k`` from ``z_k - g1 a_(k-1) - g2 a_(k-2)``, so the
margin of a decision is ``g0`` alone. The earlier zone design held ``g0``
at 1 with a DC null, but took the decision delay with the least error over
the whole target's energy. That favours delays at which ``g2`` carries
much of the target (1, -0.25, -0.75 at PW50/T 2.6), and leaves the slicer
a small share of the signal. We compared three forms of the design, all
with ``g0`` at 1 before the common scaling:

- ``whole``, the earlier design;
- ``monic-null``, with the DC null and the delay of least error against
  ``g0``;
- ``monic``, without the DC null and with the delay of least error against
  ``g0``.

``make study-bounds`` first gives the channel's own limits at 16 dB for
the white noise alone. The matched-filter bound of a bit's response is
``SNR pi w / (8 (w^2 + 1))`` with ``w`` = PW50/T, and the ideal unbiased
MMSE-DFE reaches ``exp(mean of ln(1 + S(f))) - 1`` over the Nyquist band,
where ``S`` is the folded signal spectrum over the noise density. Each
implies a decision error rate of ``Q(sqrt(SNR))``.

======= ============== ============ ============== ============
PW50/T  matched-filter error rate   ideal MMSE-DFE error rate
        bound                       (unbiased)
======= ============== ============ ============== ============
1.6     8.47 dB        0.40 %       7.85 dB        0.68 %
2.0     7.96 dB        0.62 %       7.02 dB        1.24 %
2.6     7.19 dB        1.10 %       5.58 dB        2.87 %
======= ============== ============ ============== ============

It then runs the slicer on its own decisions at the true instants, in
floating point and through the datapath formats, on 12 channel sectors at
each PW50 (4 at each of OSR 1.25, 2.00 and 3.33, 49,152 data bits), and
counts the data bits it gets wrong. The design SNR is ``g0^2`` over the
design's mean-square error. For the ideal MMSE-DFE the same ratio is one
more than its unbiased SNR (8.51, 7.81 and 6.64 dB).

======= ============ ============== ========== =========== ===========
PW50/T  form         target at OSR  design     decision    decision
                     2.00           SNR        errors,     errors,
                                               floating    bit-true
                                               point
======= ============ ============== ========== =========== ===========
1.6     whole        106, -37, -68  7.50 dB    3.3 %       4.0 %
1.6     monic-null   106, -37, -68  7.50 dB    3.3 %       4.0 %
1.6     monic        129, -17, -54  8.13 dB    1.4 %       1.5 %
2.0     whole        102, -29, -73  6.33 dB    6.3 %       6.9 %
2.0     monic-null   102, -29, -73  6.34 dB    6.2 %       7.0 %
2.0     monic        135, -1, -59   7.11 dB    3.2 %       3.3 %
2.6     whole        93, -23, -70   4.38 dB    13.6 %      14.3 %
2.6     monic-null   95, -24, -71   4.38 dB    13.6 %      14.2 %
2.6     monic        141, 22, -49   5.54 dB    8.1 %       8.2 %
======= ============ ============== ========== =========== ===========

With the DC null held, the delay of least error against ``g0`` is nearly
always the one the earlier design took, so ``monic-null`` is the earlier
design in all but a few zones. Dropping the null gives the slicer 0.6 to
1.2 dB more and halves its errors at every PW50. The monic design still
falls 0.4 to 1.1 dB short of the ideal MMSE-DFE, the cost of 16 taps and
two feedback taps, and its slicer errs 2 to 4 times as often as the
bound's rate, because its own errors feed back through ``g1`` and
``g2``. The bit-true path errs more than floating point only at OSR 1.25,
where the cubic interpolator's own error counts (874 against 567 errors at
PW50/T 1.6 with the earlier target, 241 against 219 with the monic one).

Then the full set ran with each form (``make targets-full
TGT_DESIGN=whole``, ``TGT_DESIGN=monic-null`` and the harness default,
monic), on the same draws and the current NCO. The output SNR of each
sector is taken against the model with that sector's own target. The
block matched the Python copy bit for bit in all 2,000 sectors of each
run.

============================ =========== =========== ===========
full set, 2,000 sectors      whole       monic-null  monic
============================ =========== =========== ===========
sectors with a slip          529         530         75
slips                        2,238       2,199       246
slipping sectors by PW50/T   22, 117,    23, 107,    2, 10, 63
thirds                       390         400
median RMS timing error      0.071 T     0.072 T     0.057 T
median RMS error, no slip    0.061 T     0.061 T     0.056 T
RMS error within 0.03 T      0           1           1
output SNR within 0.5 dB     1,277       1,278       1,870
median SNR loss, no slip     0.26 dB     0.26 dB     0.17 dB
sync index exact             1,770       1,763       1,968
sync phase within 1/32 T     602         599         690
acquisition phase, 4 % T     1,129       1,122       1,107
acquisition frequency,       227         230         215
100 ppm
============================ =========== =========== ===========

The monic target cuts the slipping sectors by a factor of 7, and every
figure that follows the decisions improves with it: the output SNR, the
sync index and, less, the RMS error. Acquisition works on the preamble
before any decision and hardly changes. The slips that remain are at the
largest PW50 (63 of the 75 sectors above PW50/T 2.27), where the monic
slicer still errs on about 8 % of bits at the true instants. The harness
and the datapath specification's guidance to software (Choosing the
target) now take the monic form, and ``make targets``, ``make
targets-2r``, ``make targets-2r-acq`` and ``make targets-selftest`` pass
with it, bit-exact.

Frequency limit
---------------

With FREQ_LIM enabled the loop keeps the NCO step within the limit ``L``
of the step at the start of tracking, which after a hand-off is
acquisition's estimate. The harness leaves it off. ``TGT_FLIM`` enables it
in every zone at a limit given in ppm of the zone step. The step has to
move from acquisition's estimate by the estimate's error (a 99th
percentile of 1,947 ppm on the full set) and the speed modulation (500
ppm), so we took 4,000 ppm, 0.4 % of the zone step, as the limit with
margin, and 2,000 ppm as a tight second point. Both ran on the first 500
sectors of the full set (``make targets-full TGT_FULL_SECTORS=500
TGT_FLIM=4000`` and ``TGT_FLIM=2000``), whose draws equal sectors 0 to 499
of ``make targets-full`` apart from zone word 26. The column without the
limit is those 500 sectors of the same target run. All three runs are on
the current NCO with the earlier target and draws (537 slipping sectors
in the whole set), and the block matched the Python copy bit for bit in
every sector of both limited runs.

======================== ========= ============ ========= ============ ============ ===========
limit, 500 sectors       FREQ_LIM  sectors with slips     median RMS   SNR within   sync index
                         set in    slip                   error, no    0.5 dB       exact
                                                          slip
======================== ========= ============ ========= ============ ============ ===========
off                      none      129          427       0.061 T      323          453
4,000 ppm of the step    1         129          426       0.061 T      323          453
2,000 ppm of the step    85        125          413       0.061 T      324          449
======================== ========= ============ ========= ============ ============ ===========

No sector meets the RMS target in any of the three runs, and the
acquisition figures are the same in all three, because the limit acts
only from the start of tracking. At 4,000 ppm the limit was reached in one
sector, which slipped 10 times instead of 11. At 2,000 ppm it was reached
in 85 sectors, and 16 of them slipped less and 3 more. Five sectors no
longer slip and one starts to, after acquisition left it 2,179 ppm off,
more than the limit allows the loop to correct. The limit therefore stops
a few runaways after a slip but does not prevent the slips, which follow
decision errors (see Cycle slips). To leave every sector room to pull in,
the limit must exceed acquisition's largest error, and at that width it is
rarely reached, so the harness keeps it off.

Acquisition on clean preambles
------------------------------

On a noiseless, jitter-free preamble acquisition should put the jump on
the true instant and load the true step. It comes close but not exactly,
and ``make study-bias`` traces why on nine clean sectors (on the current
NCO, which gives the same figures as the earlier one here), at OSR 1.25,
2.00 and 3.33 and PW50/T 1.6, 2.0 and 2.6, with no offsets and no speed
modulation. It runs the bit-true Python copy of acquisition, then makes
one step at a time exact in floating point and prints what is left after
each. The aim is where the jump puts the first baud that the new timing
serves, against the nearest true instant, and the step error is that of
the step the hand-off loads. The columns below are what each step adds to
the aim (T) and to the step (ppm), with REF taken from the target as the
harness did before. They add up to the first column.

===== ====== ============ ======= =========== ============ ============= ============= ============
OSR   PW50/T left         REF     demodulator lag, CORDIC, equalizer     ADC rounding  block edges
                                              rounding     rounding
===== ====== ============ ======= =========== ============ ============= ============= ============
1.25  1.6    -0.0073 T,   -0.0039 0.0017      0.0000, -6   0.0017, 11    -0.0068, -51  0
             -45 ppm
1.25  2.0    -0.0190 T,   -0.0109 0.0000      0.0003, 5    -0.0001, 0    -0.0082, -27  0
             -26 ppm
1.25  2.6    0.0158 T,    -0.0040 0.0008      -0.0002, -2  0.0003, 9     0.0190, 159   0
             163 ppm
2.00  1.6    -0.0090 T,   -0.0001 0.0085      -0.0003, -4  -0.0002, 1    -0.0168, -20  0
             -26 ppm
2.00  2.0    0.0227 T,    0.0006  0.0085      -0.0002, -3  -0.0005, -2   0.0144, 34    0
             26 ppm
2.00  2.6    0.0179 T,    0.0010  0.0085      -0.0004, -3  -0.0001, -2   0.0090, 44    0
             35 ppm
3.33  1.6    -0.0076 T,   -0.0081 -0.0002     0.0001, 2    0.0001, 1     -0.0008, -15  0.0012, 23
             7 ppm
3.33  2.0    -0.0053 T,   -0.0067 -0.0002     -0.0002, -5  -0.0001, -1   -0.0013, -24  0.0032, 57
             26 ppm
3.33  2.6    -0.0041 T,   -0.0037 -0.0002     0.0003, -1   -0.0003, -4   -0.0012, -17  0.0009, 18
             -7 ppm
===== ====== ============ ======= =========== ============ ============= ============= ============

The reciprocal step (``x * RSTEP`` in place of ``x / STEP``) and the onset
of the preamble after the idle level add at most 0.0001 T and 4 ppm, so
they have no column. The causes are these.

- REF. The target's response at the preamble frequency is the equalized
  response sampled at the bauds, so it holds the preamble's third
  harmonic aliased onto the fundamental, while the demodulator, which
  takes every sample, measures the fundamental alone. At OSR 2.00 the two
  agree within 0.001 T, and elsewhere they differ by up to 0.011 T.
- Demodulator. The angle is truncated to 1/64 baud and the quarter-wave
  table is read at the middle of each step. At OSR 2.00 every sample sits
  on a step boundary and is turned half a step too far, which moves the
  phase by 1/128 baud (0.0078 T computed, 0.0085 T measured with the
  table's rounding). At OSR 1.25 a fifth of the samples do, and at OSR
  3.33 the positions fill the steps evenly.
- Lag products, CORDIC and rounding. The fixed-point arithmetic from the
  block sums to the jump adds at most 0.0004 T and 6 ppm.
- Equalizer rounding. The equalizer's 10-bit output adds at most
  0.0017 T and 11 ppm.
- ADC rounding. The 6-bit ADC rounds a noiseless, periodic readback with
  an error that repeats with the preamble, so it has a component at the
  preamble frequency that the estimator cannot tell from the signal. This
  is the largest term on clean sectors, up to 0.019 T and 159 ppm. At
  16 dB input SNR the noise dithers the rounding, and the mean change it
  makes over 128 noise draws a sector is given in the next table.
- Block edges. At OSR 3.33 a 16-baud block holds 53 or 54 samples, so the
  image of the preamble at twice its frequency does not cancel within a
  block, and it differs from block to block with the sample phase. Cutting
  each block exactly at its edges removes it. At OSR 1.25 and 2.00 a block
  holds a whole number of preamble periods in samples (20 and 32) and the
  term is 0. Because it follows the random phase of bit 0, software
  cannot program it away.

The harness now programs REF as the datapath specification gives it
(Acquisition, hand-off, failure and the jump): the phase of the equalized
preamble's fundamental at a true instant, less the demodulator's mean
offset over the window, plus half a step of mu. The last term centres the
instants that the interpolator uses, which are truncated to 1/64 sample,
on the aim. With that REF the same sectors leave the following. The NCO
columns give the instant of baud 120 with the jump and the new step, exact
and as stamped (mu truncated), which is what the targets measure. The last
column is the mean change that ADC rounding makes at 16 dB input SNR.

===== ====== ========= ======== ========== ========== ================
OSR   PW50/T aim       step     NCO at     stamped at ADC rounding at
                                baud 120   baud 120   16 dB, mean
===== ====== ========= ======== ========== ========== ================
1.25  1.6    0.0013 T  -45 ppm  0.0011 T   -0.0052 T  0.0002 T, 4 ppm
1.25  2.0    -0.0034 T -26 ppm  -0.0035 T  -0.0079 T  0.0003 T, -1 ppm
1.25  2.6    0.0245 T  163 ppm  0.0252 T   0.0203 T   -0.0002 T, -6 ppm
2.00  1.6    -0.0128 T -26 ppm  -0.0131 T  -0.0141 T  0.0000 T, 4 ppm
2.00  2.0    0.0182 T  26 ppm   0.0184 T   0.0169 T   -0.0004 T, -5 ppm
2.00  2.6    0.0130 T  35 ppm   0.0133 T   0.0092 T   0.0006 T, 9 ppm
3.33  1.6    0.0028 T  7 ppm    0.0029 T   -0.0011 T  -0.0003 T, -3 ppm
3.33  2.0    0.0038 T  26 ppm   0.0039 T   0.0034 T   -0.0001 T, -1 ppm
3.33  2.6    0.0019 T  -7 ppm   0.0019 T   0.0000 T   -0.0001 T, 0 ppm
===== ====== ========= ======== ========== ========== ================

The aim now sits half a step of mu (0.0063 T at OSR 1.25, 0.0023 T at
3.33) late on purpose, and the stamped instant is centred instead. On
these nine sectors the NCO puts baud 120 where the jump aimed it, within
0.0007 T, and the stamped phase differs from it only by the truncation of
mu. The self-test's clean sector at OSR 2.00 is aimed 0.027 T from the
true instant, and the NCO is 0.023 T off at baud 120 (``make
targets-selftest``). On the earlier NCO that sector's jump waited in the
carry, and the NCO was still 0.46 T off at baud 120.

What the harness REF leaves on clean sectors is the ADC's rounding of a
noiseless preamble, up to 0.019 T and 159 ppm, and at OSR 3.33 the block
edges. At 16 dB the noise dithers the rounding, which then moves the mean
by at most 0.0006 T and 9 ppm over 128 draws. The systematic error left in
a noisy sector is therefore the block edges (up to 0.0032 T and 57 ppm at
OSR 3.33), the arithmetic and the equalizer's rounding (at most 0.0017 T
and 11 ppm, measured on clean sectors only), all well below the
Cramer-Rao bounds above. The target figures on this page were measured
with this REF.

LMS
---

Sign-sign LMS adapts the 15 taps beside the main one from gear 1 on, one
update per NCO beat. We ran the reduced set again with LMS on in every
zone (``make targets-lms``, whose ``TGT_LMS_SHIFT`` sets the step shift
and is 3 unless given), against the same floating-point model, which keeps
the zone's taps. In both LMS runs the Python copy of the datapath, with
its own LMS, matched the block bit for bit in all 48 sectors. All three
columns are on the current NCO with the earlier target and draws, so the
first differs from the reduced set of the targets above.

============================ ===================== ===================== =====================
target, 48 sectors           LMS off               LMS on, step shift 3  LMS on, step shift 5
                             (``make targets``)    (``make               (``make targets-lms
                                                   targets-lms``)        TGT_LMS_SHIFT=5``)
============================ ===================== ===================== =====================
output SNR, OSR 1.25 to 1.70 met in 6 of 16, worst met in 5 of 16, worst met in 3 of 16, worst
                             loss 8.57 dB          loss 4.07 dB          loss 7.69 dB
output SNR, OSR 1.70 to 2.60 met in 9 of 16, worst met in 12 of 16,      met in 9 of 16, worst
                             loss 2.63 dB          worst loss 1.73 dB    loss 6.64 dB
output SNR, OSR 2.60 to 3.33 met in 13 of 16,      met in 13 of 16,      met in 13 of 16,
                             worst loss 3.45 dB    worst loss 6.51 dB    worst loss 3.57 dB
median SNR loss by band      0.53, 0.34, 0.22 dB   0.55, 0.28, 0.25 dB   0.61, 0.30, 0.26 dB
cycle slips                  56 in 12 sectors      40 in 9 sectors       51 in 9 sectors
sync index exact             44 of 48              42 of 48              43 of 48
============================ ===================== ===================== =====================

The harness designs each zone's taps for the sector's own PW50, so LMS has
little to correct there, and a larger step mostly adds tap noise. Its use
is a zone whose taps no longer fit the channel. The top-level test
``lms_pw50`` (``make test-top``) runs one sector of PW50/T 2.6 at OSR 2.0
and 16 dB twice, on taps designed for PW50/T 1.6 with the target for 2.6,
first with the taps fixed and then with LMS at step shift 5. The output SNR
is taken on the written bits (verification page). The figures below are
from the earlier NCO.

============== ===================== ===================== ======================
seed           run                   first 512 data bits   last 1,024 data bits
============== ===================== ===================== ======================
42             fixed taps            4.93 dB               0.55 dB
42             LMS                   5.76 dB               5.30 dB
43             fixed taps            5.96 dB               1.53 dB
43             LMS                   5.92 dB               5.15 dB
============== ===================== ===================== ======================

With the fixed taps the loop slips later in the sector, which the SNR on
the written bits counts as noise. With LMS the sector holds about 5 dB to
its end.

Loop gains
----------

``make study-loop`` compares loop programs on the same samples. It writes
a sector list drawn like the full set (240 sectors, seed 3), has the
channel bench dump the ADC codes, and runs the Python copy of the datapath
and acquisition on every dump with each candidate program. Only the loop
words change between candidates. The RMS timing error is taken from the
Python run's baud instants, as in the targets, and slips and SNR loss are
measured as in the targets. Programs are ranked by the number of sectors
with a slip and then by the median RMS error. Every sweep of this section
was run on the earlier NCO.

A gain per beat is the fraction of a phase error removed per NCO beat,
and a gain per baud is scaled by the bauds in a beat at the sector's OSR.
The integral gain is given in parentheses as a fraction of the square of
the per-beat gain. Gears 0 and 1 run at 1/16 per beat with integral gains
of 1/8 and 1/4 in every row, gear 1 starts at baud 192 and gear 2 at baud
320.

With acquisition in front we swept a narrower tracking gear
(``make study-loop LOOP_SWEEP=narrow``):

===================== ========= ====== ============ ============ ===========
gear 2 (integral)     sectors   slips  median RMS   median RMS   SNR within
                      with slip        error        error, no    0.5 dB
                                                    slip
===================== ========= ====== ============ ============ ===========
1/80 per baud (1/4)   60        238    0.070 T      0.060 T      161
1/80 per baud (1/8)   62        192    0.083 T      0.068 T      136
1/128 per baud (1/4)  96        266    0.128 T      0.082 T      80
1/128 per baud (1/8)  144       332    0.192 T      0.097 T      40
1/192 per baud (1/4)  187       413    0.219 T      0.126 T      6
1/192 per baud (1/8)  203       489    0.217 T      0.129 T      2
1/256 per baud (1/4)  217       483    0.230 T      0.194 T      0
1/256 per baud (1/8)  217       527    0.239 T      0.210 T      0
1/384 per baud (1/4)  226       549    0.255 T      0.252 T      0
1/384 per baud (1/8)  226       573    0.255 T      0.263 T      0
===================== ========= ====== ============ ============ ===========

The first row is the harness rule, and every narrower gear is worse in
sectors with a slip and in RMS error. Halving the integral gain of the
harness rule cuts the slips by a fifth, but two more sectors slip and the
median error grows by 0.013 T. The premise of the sweep does not hold.
Acquisition leaves a median frequency error of about 500 ppm at the
hand-off (see the targets), close to its Cramer-Rao bound, so gears 0 and
1 still have most of the frequency to pull in, and gear 2 must also follow the speed modulation (0.05 % over
4,096 bits) and up to 500 ppm of clock offset. A narrower gear 2 falls
behind both, and at 1/192 per baud or narrower almost no sector keeps its
SNR within 0.5 dB. We kept the harness rule.

The gear 0 and 1 programming and the per-baud gear 2 came from earlier
sweeps of the same target in acquisition bypass (``LOOP_SWEEP=tracking``,
``gears`` and ``leaders``), which the target still runs. Those sweeps
placed each sector on the NCO and read the timing error from group fits,
and the harness now does neither, so their figures are not repeated here.
Their findings were that a narrower gear 1 was worth a few sectors, that
moving gear 1 or gear 2 by 32 to 64 bauds made no consistent difference,
and that a gear 2 set per baud beat one set per beat.

We traced one slipping sector of the bypass runs at OSR 3.10. While the
loop tracked within 0.15 T, the tentative decisions were already wrong in
6 to 27 % of the bauds. Once the error passed about 0.2 T half the
decisions were wrong, the detector lost its gain, and the NCO ran off by
about 3,000 ppm for the rest of the sector. We do not expect any choice of
gains to remove the slips at 16 dB with decisions this poor.

Cycle slips
-----------

``make study-slips`` tells the loop's own slips from those that follow
decision errors. It takes the first sectors of the full set (200 by
default, ``SLIP_SECTORS=2000`` for all of them, the same draws as ``make
targets-full``), has the channel bench dump them, and runs the Python copy
of the datapath on every dump twice. The first run is the datapath as
specified. In the second the slicer's decision is replaced by the written
level of the bit whose true instant lies nearest to the baud
(decision-aided), and everything else, acquisition, loop programming and
NCO included, stays as it is. Slips and the RMS timing error are measured
as in the targets. The target prints every slipping sector with the baud
of its first slip (the first data baud whose instant lies nearest to
another bit than that of the first data baud did), the gear then in use, the acquisition errors at baud 120, the distance of its samples per
bit from the nearest 8/n and its PW50, and then the groups below. The
whole set on the current NCO (``make study-slips SLIP_SECTORS=2000``),
with the earlier target and draws, gave:

=============================== ======= =========== ====== =========== =========== ====== ===========
group                           sectors slipping    slips  median RMS  slipping    slips  median RMS
                                        (slicer)           no slip     (aided)            (aided)
=============================== ======= =========== ====== =========== =========== ====== ===========
all sectors                     2,000   529         2,235  0.061 T     0           0      0.043 T
distance 0 to 0.005 sample      42      12          51     0.057 T     0           0      0.043 T
distance 0.005 to 0.02          114     28          128    0.065 T     0           0      0.047 T
distance 0.02 to 0.05           218     66          275    0.063 T     0           0      0.047 T
distance 0.05 to 0.1            376     107         461    0.063 T     0           0      0.048 T
distance 0.1 to 0.2             542     141         584    0.063 T     0           0      0.046 T
distance 0.2 and more           708     175         736    0.056 T     0           0      0.039 T
acquisition below 300 ppm       626     123         383    0.058 T     0           0      0.042 T
acquisition 300 to 1,000 ppm    1,029   222         834    0.061 T     0           0      0.044 T
acquisition 1,000 ppm and more  345     184         1,018  0.068 T     0           0      0.047 T
PW50/T 1.60 to 1.94             635     22          116    0.050 T     0           0      0.039 T
PW50/T 1.94 to 2.27             648     117         401    0.065 T     0           0      0.042 T
PW50/T 2.27 to 2.61             717     390         1,718  0.091 T     0           0      0.049 T
=============================== ======= =========== ====== =========== =========== ====== ===========

The distance is that of the channel's samples per bit from the nearest
8/n for a whole n, in samples. The median RMS of the decision-aided run
is taken over every sector, since none slips.

The same target on the earlier NCO, whose carry could hold a negative
jump or adjustment back for many beats when the step lies close to 8/n,
gave the following by distance (the same 2,000 sectors, with the slicer):

========================== ======= ================= ================= ============= =============
distance from 8/n          sectors slipping, earlier slipping, current slips,        slips,
(samples)                          NCO               NCO               earlier NCO   current NCO
========================== ======= ================= ================= ============= =============
0 to 0.005                 42      12                12                52            51
0.005 to 0.02              114     29                28                132           128
0.02 to 0.05               218     64                66                271           275
0.05 to 0.1                376     106               107               464           461
0.1 to 0.2                 542     140               141               581           584
0.2 and more               708     174               175               736           736
all sectors                2,000   525               529               2,236         2,235
========================== ======= ================= ================= ============= =============

The new NCO leaves the slips where they were. They did not depend on the
distance from 8/n before and do not now (between 25 and 30 % of the
sectors slip in every group), so the carry was not their cause.

With the written bits in place of the decisions no sector slips, so the
loop and its programming do not slip on their own, and every slip of the
datapath follows decision errors. The slips grow steeply with PW50, from
3 % of the sectors at PW50/T below 1.94 to 54 % above 2.27, as the
equalized SNR falls.

With the earlier target, all but 6 first slips fell in gear 2 (quartiles of all first slips at
bauds 654, 1,370 and 2,483), and acquisition's frequency error set when.
The 184 slipping sectors that acquisition left 1,000 ppm or more off have
their first slip at a median of baud 564, and 125 of them before baud 700,
soon after the data gear takes over at baud 320, while the 123 left below
300 ppm slip late, at a median of baud 2,431. A sector left 1,000 ppm or
more off slips in 53 % of cases, against 20 % below 300 ppm. With correct
decisions the loop pulls in those frequency errors without a slip, but
with the slicer the phase error of the pull-in costs decisions.

With the monic target and the new draws the same target gives the
following. Its slipping sectors and slips equal those of ``make
targets-full`` on the block sector for sector.

=============================== ======= =========== ====== =========== =========== ====== ===========
group                           sectors slipping    slips  median RMS  slipping    slips  median RMS
                                        (slicer)           no slip     (aided)            (aided)
=============================== ======= =========== ====== =========== =========== ====== ===========
all sectors                     2,000   75          246    0.056 T     0           0      0.042 T
acquisition below 300 ppm       621     9           25     0.054 T     0           0      0.041 T
acquisition 300 to 1,000 ppm    1,026   15          38     0.055 T     0           0      0.041 T
acquisition 1,000 ppm and more  353     51          183    0.067 T     0           0      0.045 T
PW50/T 1.60 to 1.94             635     2           3      0.046 T     0           0      0.038 T
PW50/T 1.94 to 2.27             648     10          41     0.054 T     0           0      0.041 T
PW50/T 2.27 to 2.61             717     63          202    0.073 T     0           0      0.045 T
=============================== ======= =========== ====== =========== =========== ====== ===========

Again no sector slips with the written bits as decisions. The slips that
are left gather where the decisions are worst and the pull-in longest:
63 of the 75 sectors lie above PW50/T 2.27, and 51 were left 1,000 ppm or
more off by acquisition. Those 51 slip first at a median of baud 578 (33
before baud 700), and the 9 left below 300 ppm at a median of baud 2,569.
72 first slips fall in gear 2 and 3 in gear 1.

This study used to count 529 slipping sectors where ``make targets-full``
counted 537 on the block for the same sector list (525 and 547 on the
earlier NCO). The two benches did not draw the same sectors. The channel
takes a sector's bits, the fraction of its start, the jitter and the noise
from one generator, which the sector's seed restarts. The channel dump
drew the sector right after the reseed, but the target bench reseeded
before it wrote the sync and zone registers, and its channel made a noise
beat in every cycle of those writes, so the sector's draws began later in
the sequence. The OSR, PW50, offsets and lead of the list were the same,
but the bits and the noise were not, and the 8 sectors were the scatter
between two independent draws of 2,000 sectors. The target bench now
draws the sector right after the reseed and takes its first history beat
next, and the channel dump keeps the gate's 12 beats after the last bit,
as the target bench does. Both benches then give the same ADC beats, bits
and instants (compared on the first 10 sectors), and with the earlier
target the block's full set counts 529 slipping sectors, the count of this
study.

The pull-in and data-gear sweeps that follow were run on the earlier NCO.

Faster integral gains in gears 0 and 1 would pull in more of the
frequency before the data gear. ``make study-loop LOOP_SWEEP=pullin
LOOP_SECTORS=160`` tried them with acquisition in front:

================== ================== ========= ====== ==========
gear 0 integral    gear 1 integral    sectors   slips  median RMS
                                      with slip
================== ================== ========= ====== ==========
1/8 (harness)      1/4                40        174    0.068 T
1/4                1/2                38        157    0.068 T
1/2                1/2                36        159    0.068 T
1/2                1                  50        296    0.076 T
1                  1                  50        295    0.075 T
================== ================== ========= ====== ==========

Up to four times the harness's integral gains change the slipping sectors
by at most 4 of 160, which is within the scatter of a set this size, and
more than that adds slips. A gear 0 gain of 1/8 per beat (at integral
gains of 1/4 and 1/2) gave 39 sectors and 191 slips. We kept the harness
rule.


Even with correct decisions the RMS timing error has a median of
0.043 T on the current NCO, and only 31 of the 2,000 sectors reach
0.03 T (0.042 T and 30 sectors with the monic target). ``make study-loop
LOOP_SWEEP=aided LOOP_AIDED=1`` sweeps the data gear with both kinds of
decision on 60 sectors drawn like the full set:

===================== ========= ====== ========== ========= ====== ==========
gear 2                slicer                      decision-aided
--------------------- --------------------------- ---------------------------
(integral)            sectors   slips  median     sectors   slips  median
                      with slip        RMS        with slip        RMS
===================== ========= ====== ========== ========= ====== ==========
1/40 per baud (1/8)   22        140    0.102 T    4         15     0.061 T
1/40 per baud (1/4)   31        230    0.159 T    10        75     0.069 T
1/40 per baud (1)     60        636    18.9 T     60        615    33.6 T
1/80 per baud (1/8)   14        30     0.094 T    0         0      0.042 T
1/80 per baud (1/4)   13        51     0.066 T    0         0      0.041 T
1/80 per baud (1)     34        260    0.205 T    7         54     0.064 T
1/160 per baud (1/8)  48        105    0.204 T    0         0      0.067 T
1/160 per baud (1/4)  41        87     0.208 T    0         0      0.054 T
1/160 per baud (1)    14        56     0.073 T    0         0      0.039 T
1/320 per baud (1/8)  60        151    0.248 T    1         1      0.145 T
1/320 per baud (1/4)  59        152    0.237 T    0         0      0.132 T
1/320 per baud (1)    54        130    0.252 T    0         0      0.068 T
===================== ========= ====== ========== ========= ====== ==========

The harness rule (1/80 per baud, 1/4) has the fewest slips and the lowest
RMS error with the slicer. With correct decisions a wider gear 2 slips by
itself, because the loop's 9 beats of delay leave it too little phase
margin, and a narrower one falls behind the speed modulation (0.33 T of
phase either side over 4,096 bits) and the clock offset. The best
decision-aided figure, 0.039 T with 1/160 per baud and a full integral
gain, is still above 0.03 T, and that program slips more with the
slicer. So the loop programming has no fault that these sweeps can show,
and we kept it. The slips come from the decisions, and the RMS target is
out of reach of this loop at 16 dB even with correct decisions.

Clock offset and input SNR
--------------------------

The clock-offset study runs ``ous_1r`` with the zone step at the nominal
OSR, no written frequency offset and no speed modulation, so acquisition
and the loop take up the ADC clock offset alone (``make study-ppm``, four
sectors per point, other conditions as above, on the current NCO). The
same dumps also go through the Python copy of the datapath, and every
figure of its table equals the block's. The RMS error is the mean of the
sectors' RMS timing errors from the instants, so a sector with slips
raises it far above the others.

===== ===== =========== =========== ============== ===== ===========
OSR   ppm   model SNR   block SNR   worst loss     slips mean RMS
                        (mean)      (one sector)         error
===== ===== =========== =========== ============== ===== ===========
1.25  0     7.90 dB     7.16 dB     1.53 dB        0     0.099 T
1.25  100   8.14 dB     7.07 dB     2.71 dB        3     0.123 T
1.25  200   7.58 dB     6.24 dB     3.79 dB        10    0.245 T
1.25  300   8.22 dB     7.37 dB     1.89 dB        2     0.101 T
1.25  400   7.38 dB     5.26 dB     3.68 dB        9     0.467 T
1.25  500   8.76 dB     8.11 dB     0.75 dB        0     0.070 T
2.00  0     7.97 dB     6.80 dB     4.18 dB        13    0.150 T
2.00  100   8.19 dB     7.98 dB     0.27 dB        0     0.054 T
2.00  200   8.03 dB     7.84 dB     0.25 dB        0     0.051 T
2.00  300   7.59 dB     7.22 dB     0.75 dB        0     0.082 T
2.00  400   7.79 dB     7.17 dB     1.97 dB        3     0.098 T
2.00  500   7.64 dB     7.04 dB     1.75 dB        3     0.104 T
3.33  0     8.30 dB     8.17 dB     0.27 dB        0     0.049 T
3.33  100   7.76 dB     6.99 dB     2.58 dB        6     0.115 T
3.33  200   8.00 dB     7.27 dB     2.44 dB        1     0.105 T
3.33  300   7.40 dB     6.51 dB     2.14 dB        4     0.138 T
3.33  400   7.61 dB     6.95 dB     2.21 dB        3     0.111 T
3.33  500   7.15 dB     5.17 dB     3.32 dB        23    0.250 T
===== ===== =========== =========== ============== ===== ===========

Slips occur at every OSR and show no trend with the offset, because the
frequency error that acquisition leaves (a median of several hundred ppm,
see the targets) is larger than the offsets swept here. In the points
without a slip the worst loss is 0.25 to 1.53 dB and the mean RMS timing
error 0.049 to 0.099 T. With four sectors a point these trends are rough.

The same target also sweeps the input SNR (``make study-ppm``, 48 sectors
at each of 16, 19 and 22 dB, drawn like the reduced set with a seed per
point, so the 16 dB point is the reduced set of ``make targets``). Every
sector handed off by baud 120 without a failure. Phase and frequency are
the acquisition errors at baud 120, and the aimed phase is where the jump
was aimed (see the targets). The bounds are those of the 112-baud window
at PW50/T 2.0 (``make study-bounds``).

======== ============ ============ ========== ============ ============ ========== ===========
input    phase error  phase error  aimed      frequency    frequency    tracking   slips
SNR      median       99th pct.    median     median       99th pct.    RMS median (sectors)
======== ============ ============ ========== ============ ============ ========== ===========
16 dB    0.024 T      0.10 T       0.023 T    388 ppm      1,584 ppm    0.063 T    56 (12)
19 dB    0.030 T      0.094 T      0.030 T    438 ppm      1,576 ppm    0.038 T    11 (2)
22 dB    0.018 T      0.061 T      0.019 T    285 ppm      890 ppm      0.028 T    0 (0)
======== ============ ============ ========== ============ ============ ========== ===========

=========== ============ ============ ============
input SNR   bound, phase bound, phase bound,
            at the end   at baud 120  frequency
=========== ============ ============ ============
16 dB       0.041 T      0.046 T      639 ppm
19 dB       0.029 T      0.032 T      452 ppm
22 dB       0.021 T      0.023 T      320 ppm
=========== ============ ============ ============

For a Gaussian error the median of its magnitude is 0.67 standard
deviations, so the frequency medians above stand for about 580, 650 and
420 ppm, against bounds of 640, 450 and 320 ppm. With 48 sectors a point
the median is itself uncertain by some 15 %, and the estimator sits near
its bound at 16 dB and within 1.5 times it at 19 and 22 dB. No point comes
near the 100 ppm target. The frequency figures equal those measured on
the earlier NCO, because the step at baud 120 is acquisition's estimate
either way.
The 99th percentile of the phase error fell from 0.27 to 0.36 T on the
earlier NCO to 0.06 to 0.10 T, because no jump now waits in a carry. The
tracking RMS error falls with the SNR and reaches the 0.03 T target in the
median at 22 dB, where no sector slips, which shows that the tracking
misses at 16 dB come from the decisions, not from the loop's structure.
The output SNR loss has a median of 0.41, 0.23 and 0.19 dB at the three
points.

Word lengths
------------

The word-length study (``make study-wordlength``) runs a bit-true Python
copy of the datapath formats (``dv/model/ous_fixed.py``) with one width
changed at a time, on six sectors per OSR under the channel conditions
above. Each figure is the output SNR of the floating-point model minus that
of the fixed-point path, in dB, averaged over the six sectors. The
datapath widths are swept with the samples taken at the true instants, so
the timing loop plays no part. An asterisk marks the width of the datapath
specification. Both tables of this section were measured on the earlier
NCO.

=================================== ===== ========= ========= =========
width                               bits  OSR 1.25  OSR 2.00  OSR 3.33
=================================== ===== ========= ========= =========
front-end output                    5     0.29      0.12      0.07
                                    6     0.19      0.02      0.00
                                    7     0.19      0.02      0.00
                                    8 \*  0.19      0.02      0.00
                                    10    0.19      0.02      0.00
FSE tap fraction                    5     0.21      0.03      0.00
                                    6     0.19      0.02      -0.01
                                    7     0.19      0.02      0.00
                                    8     0.19      0.02      0.00
                                    9 \*  0.19      0.02      0.00
                                    11    0.19      0.02      0.00
FSE output                          6     0.23      0.06      0.00
                                    7     0.20      0.03      0.00
                                    8     0.19      0.02      -0.01
                                    9     0.19      0.02      0.00
                                    10 \* 0.19      0.02      0.00
                                    12    0.19      0.02      0.00
mu                                  3     0.35      0.09      0.03
                                    4     0.23      0.04      0.00
                                    5     0.20      0.02      0.00
                                    6 \*  0.19      0.02      0.00
                                    8     0.19      0.02      -0.01
interpolator output                 6     0.24      0.06      0.00
                                    7     0.20      0.03      0.00
                                    8     0.19      0.02      -0.01
                                    9     0.19      0.02      0.00
                                    10 \* 0.19      0.02      0.00
                                    12    0.19      0.02      -0.01
stream sample                       5     0.38      0.16      0.05
                                    6     0.24      0.06      0.01
                                    7     0.20      0.03      0.00
                                    8 \*  0.19      0.02      0.00
                                    10    0.19      0.02      -0.01
=================================== ===== ========= ========= =========

At 16 dB input SNR every datapath width of the specification costs at most
0.01 dB against a wider one, and each could lose one or two bits for a few
hundredths of a dB. The 0.19 dB at OSR 1.25 does not depend on any width.
It is the cubic Lagrange interpolator's own error near the band edge, and
it uses up less than half of the 0.5 dB budget before timing error adds to
it.

The loop widths are swept with acquisition and the loop closed, from the
bench's start. Their figures include the loss of acquisition and the loop
themselves.

=================================== ===== ========= ========= =========
width                               bits  OSR 1.25  OSR 2.00  OSR 3.33
=================================== ===== ========= ========= =========
detector sum                        12    1.66      0.26      0.73
                                    14    1.66      0.26      0.53
                                    16 \* 1.66      0.26      0.53
                                    18    1.66      0.26      0.53
NCO fraction                        18    0.89      0.25      0.71
                                    20    1.52      0.25      0.90
                                    22 \* 1.66      0.26      0.53
                                    24    1.40      0.25      0.66
=================================== ===== ========= ========= =========

The detector sum can lose two bits at no cost, and at 12 bits it costs
0.2 dB at OSR 3.33 only. The NCO fraction shows no trend: 18 bits gives a
lower loss than 22 at OSR 1.25 and 24 at OSR 3.33 gives a higher one. With
six sectors a point, one sector that slips or not moves a mean by tenths of
a dB, so these loop figures do not rank the widths.

Two readers
-----------

``ous_2r`` is measured the same way, on the same seeded sectors with a
second reader added. The reader draws come from a generator of their own,
so a sector of a given seed and id has the same bits, PW50, frequency and
clock offsets, and reader-0 noise in the one-reader and the two-reader
sets.

=========================== ================================================
parameter                   value
=========================== ================================================
reader offsets              each reader's track delayed by -2 to +2 samples,
                            uniform in 1/64 steps, drawn per reader and
                            sector
reader amplitudes           reader 0 at 1.0, reader 1 from 0.7 to 1.0
                            of the peak above
noise                       16 dB input SNR on each reader, independent
transition jitter           the same transitions for both readers
=========================== ================================================

The zone's OFFSET word holds the channel's offsets exactly. Both readers
use the one-reader equalizer and target of the sector. The joint taps are
the 2x5 minimum mean-square design on the two readers' baud-rate equalizer
outputs (``dv/model/ous_common.py``), taking each reader's amplitude and
its own noise, coloured by the equalizer. At OSR 2.00 with equal
amplitudes, for example, it gives 5, -9, 147, -9, 5 (in 1/256) to each
reader.

The loop of ``ous_2r`` is 12 beats long against 9 for one reader, so the
harness programs its own gains. ``make study-loop LOOP_READERS=2
LOOP_BYPASS=0 LOOP_SWEEP=latency`` (120 two-reader sectors drawn like the
full set, acquisition in front, Python datapath, on the earlier NCO) tried
the one-reader
gains, 9/12 of them and half of them, for the preamble gears (per beat)
and the data gear (per baud) apart:

============ ============ ========= ====== =========== =========== ===========
gears 0, 1   gear 2       sectors   slips  median RMS  median RMS  SNR within
                          with slip        error       error, no   0.5 dB
                                                       slip
============ ============ ========= ====== =========== =========== ===========
1/16         1/80         7         52     0.046 T     0.046 T     104
1/16         3/320        7         47     0.045 T     0.044 T     111
1/16         1/160        15        61     0.067 T     0.063 T     72
3/64         1/80         7         57     0.049 T     0.048 T     103
3/64         3/320        10        47     0.046 T     0.045 T     104
3/64         1/160        20        69     0.069 T     0.065 T     66
1/32         1/80         10        75     0.051 T     0.048 T     99
1/32         3/320        10        53     0.048 T     0.046 T     99
1/32         1/160        25        107    0.073 T     0.066 T     61
============ ============ ========= ====== =========== =========== ===========

The first row is the one-reader rule. We took the second, which scales
the data gear alone by 9/12: it has the fewest slips, the lowest RMS error
and the most sectors within 0.5 dB, although the margin over the
one-reader rule is small for 120 sectors, and 1 sector instead of 7
reaches 0.03 T. Narrower preamble gears cost slips. Each gain is still
rounded to a power of two, so the change moves the data gear's kp by one
step in some zones only.

Two readers hand off a beat after the window, so with the 112-baud window
the hand-off came after baud 120 at OSR 1.25. The harness counts the
bauds to the hand-off beat as the unit does and shortens the window to 96
bauds, at a lag of 3 blocks, in the zones where that count would reach
the deadline, because a jump that skips a baud (``m = +1``) serves one
baud past the count. That is 450 of the 2,000 zones of the full set, OSR
1.25 included, and none above OSR 2.22. The rule first let a count of 120
pass, and the full set then showed 19 sectors measured at baud 121 and
one that was truly late. The 19 delivered the moved instant in the
hand-off beat, under the old epoch, and the harness took the first baud
of the new epoch as the hand-off, one too late. Sector 775 (OSR 1.471)
skipped baud 120, served baud 121 first, and was counted at 120. The
harness now takes the first baud of the written grid that the new timing
serves, and the top-level test ``acq_deadline_2r`` runs that sector's zone
with both windows. On the 12 sectors of ``make targets-2r-acq`` with LMS
on, the block hands off by baud 120 in all of them and matches the Python
copy bit for bit. The shorter window has the wider Cramer-Rao bounds of a
96-baud window.

The reduced set of CI (``make targets-2r``) runs its zones in acquisition
bypass with LMS off, as ``TGT_BYPASS=1`` sets them for one reader, and the
full set runs them with acquisition in front and LMS off (``make
targets-2r-full TGT2_BYPASS=0``). The bench resets the block and starts
each sector at a random phase, as for ``ous_1r``.

The floating-point model interpolates each reader at its true instants
(the bit instants delayed by its offset) and combines the two with the
zone's joint taps. The gain of two readers over one compares the output
SNR of ``ous_2r`` with that of reader 0 alone through the bit-true
one-reader datapath, from the same start and with the same zone words, so
with acquisition in front that datapath acquires from reader 0 alone (the
Python copy, which matches ``ous_1r`` baud for baud). The model's gain
compares the model's two-reader output with reader 0 alone in the same
model.

Both target runs also run the Python two-reader datapath on every dump.
The first instants of a sector can read the last lanes of the beat before
the start beat through a reader offset. That beat leaves the equalizer
through the taps in force before the start beat, which are 0 after the
reset the bench gives every sector, and the Python copy takes it so. On
the current NCO the block matches the Python copy bit for bit in all 12
sectors of ``make targets-2r``, in all 12 of ``make targets-2r-acq``
(acquisition in front, LMS on) and in all 2,000 of the full set, whose
figures follow. The full set ran with the two-reader loop gains and
acquisition window above, and leaves out the group-fit cross-check, as the
one-reader full set does.

============================ ====================== ===============================
target                       requirement            full set, 2,000 sectors
============================ ====================== ===============================
acquisition phase error      at most 4 % of T at    met in 1,297, median 0.029 T,
                             baud 120 in 99 % of    99th percentile 0.13 T
                             sectors
acquisition frequency error  at most 100 ppm at     met in 252, median 398 ppm,
                             baud 120 in 99 % of    99th percentile 1,707 ppm
                             sectors
tracking RMS timing error    at most 0.03 T         met in 140, median 0.041 T,
                                                    without a slip median
                                                    0.041 T, worst 0.157 T
cycle slips                  none                   33 in 14 sectors
output SNR, OSR 1.25 to 1.70 within 0.5 dB of the   met in 401 of 432, worst loss
                             model                  4.39 dB
output SNR, OSR 1.70 to 2.60 within 0.5 dB of the   met in 879 of 888, worst loss
                             model                  4.60 dB
output SNR, OSR 2.60 to 3.33 within 0.5 dB of the   met in 680 of 680, worst loss
                             model                  0.40 dB
sync index                   exact                  exact in 1,990, off in 10
sync fractional phase        within 1/32 T of the   met in 892, median 0.036 T
                             model
gain of two readers over     none (reported)        model 1.61 dB, block 1.86 dB
one, mean
============================ ====================== ===============================

This run (``make targets-2r-full TGT2_BYPASS=0``) is the release run, on
the monic target, the new draws and the harness's corrected window rule
and hand-off baud for two readers. It took 42 minutes on 2 jobs of a
machine loaded 3 to 5 times over. The model's output SNR is about 9.1 dB
in every OSR band, against about 7.5 dB for one reader, and the sectors
cover clock offsets up to 500 ppm. No sector failed acquisition, and
every sector's new timing served its first baud between baud 101 and
baud 119. The rule gave the 96-baud window to 450 zones and the 112-baud
window to 1,550. The run before the correction had 20 sectors handing
off at baud 121, all with the 112-baud window at OSR 1.47 to 2.07, and
with the rule none is late. In 52 sectors, all with the 96-baud window,
the NCO at baud 120 is more than 0.02 T from where the jump was aimed
(31 before the correction), which has not been traced.

Two readers slip far less than one. 14 sectors slip, against 75 for
``ous_1r`` on the same draws, 140 sectors reach 0.03 T RMS against 1, and
1,960 keep their output SNR within 0.5 dB of the model against 1,870.
15 sectors meet every target. A sector without a slip loses a median of
0.14 dB (0.22, 0.14 and 0.10 dB in the three OSR bands). The block's
mean gain of 1.86 dB exceeds the model's 1.61 dB because the one-reader
reference slips more, and its median is 1.72 dB. The least gain, -1.89
dB, is in a sector where ``ous_2r`` slips twice. With the earlier target
and draws the same set had 80 slipping sectors, 87 sectors within 0.03 T,
1,820 within 0.5 dB and a mean gain of 2.79 dB (model 1.89 dB), and on
the earlier NCO, in acquisition bypass and with the one-reader loop
gains, 237 slipping sectors. ``make targets-2r`` prints the same table
for its 12 sectors.

The clock-offset study of ``ous_2r`` (``make study-ppm-2r``, four sectors
a point, conditions of the one-reader study with two readers drawn as
above) runs its zones in acquisition bypass at the nominal step, so the
loop closes at baud 16 from the random start phase, up to half a baud
off, and must also pull in the clock offset. On the current NCO and bench
it gives:

===== ===== =========== =========== ============== ===== ===========
OSR   ppm   model SNR   block SNR   worst loss     slips mean RMS
                        (mean)      (one sector)         error
===== ===== =========== =========== ============== ===== ===========
1.25  0     9.38 dB     8.29 dB     2.10 dB        0     0.095 T
1.25  100   10.10 dB    8.82 dB     3.44 dB        2     0.097 T
1.25  200   9.15 dB     8.46 dB     1.65 dB        0     0.073 T
1.25  300   9.99 dB     9.41 dB     0.91 dB        0     0.050 T
1.25  400   9.14 dB     8.43 dB     1.56 dB        0     0.083 T
1.25  500   10.66 dB    10.06 dB    0.83 dB        0     0.039 T
2.00  0     9.74 dB     8.19 dB     4.79 dB        7     0.142 T
2.00  100   10.12 dB    8.48 dB     3.84 dB        1     0.123 T
2.00  200   10.07 dB    9.92 dB     0.23 dB        0     0.030 T
2.00  300   9.50 dB     7.43 dB     4.87 dB        4     0.178 T
2.00  400   9.72 dB     8.79 dB     2.34 dB        0     0.096 T
2.00  500   9.42 dB     8.36 dB     3.66 dB        1     0.093 T
3.33  0     10.43 dB    7.55 dB     6.48 dB        8     0.182 T
3.33  100   9.65 dB     9.57 dB     0.10 dB        0     0.034 T
3.33  200   10.07 dB    8.80 dB     3.01 dB        1     0.117 T
3.33  300   9.38 dB     8.19 dB     2.43 dB        0     0.122 T
3.33  400   9.24 dB     8.77 dB     0.89 dB        0     0.075 T
3.33  500   9.24 dB     8.47 dB     1.91 dB        0     0.085 T
===== ===== =========== =========== ============== ===== ===========

Only 2 of the 18 points are within 0.5 dB of the model, and sectors slip
at every OSR. We put most of the loss down to the start in bypass,
because the full set with acquisition in front slipped in 4 % of its
sectors with the same target (and slips in 0.6 % with the monic target
above). The
same study on an earlier bench, which placed bit 0 on an NCO instant and
did not reset the block between sectors, and on the earlier NCO, had
every point at OSR 2.00 and 3.33 within 0.5 dB and slipped only at OSR
1.25, so the two runs differ in the start phase as well as in the NCO.
