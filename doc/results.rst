Measured results
================

We measure the timing front end the way the requirements state its targets:
seeded sectors of Lorentzian readback go through ``ous_1r`` (or ``ous_2r``,
see Two readers), the bench dumps the ADC beats and the stream, and a
floating-point model replays the same ADC samples with ideal processing.
Every figure below names the make target that produced it. A figure that
was not measured says so and why.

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
  minimum mean-square design for the sector's PW50, OSR and SNR, with a DC
  null in the target (``g0 + g1 + g2 = 0``) and the largest tap at 500/256.
  The design also gives the equalizer delay, which the model adds to the
  true bit instants.
- Step. The zone step is the nominal OSR corrected by the written frequency
  offset, with a residual error drawn from -100 to +100 ppm. This stands in
  for the acquisition estimate. The ADC clock offset and the speed
  modulation are left to the tracking loop.
- Loop. The loop closes in acquisition-bypass mode at baud 16. The shifts
  come from the expected detector gain (2T preamble for gears 0 and 1,
  random data for gear 2). In gears 0 and 1 a phase error shrinks by 1/16
  per NCO beat, with an integral gain of 1/8 (gear 0) and 1/4 (gear 1) of
  the square of that. In gear 2 it shrinks by 1/80 per baud, which is
  ``8 / (80 OSR)`` per beat, with an integral gain of 1/4 of the square of
  the per-beat figure. Gear 1 starts at baud 192 and gear 2 at baud 320.
  Each gain is rounded to the nearest power of two. With a PW50/T of 2.1,
  for example, the gear 2 shifts (kp, ki) are (9, 7) at OSR 1.25 and 3.33
  and (8, 7) at OSR 2.00.
- Sync mark. Tolerance 6, window from baud 272 for 96 bauds.

Bypass mode has no zero-phase start, and from a random NCO phase the
Mueller-Muller loop can hang near half a baud for hundreds of bauds. To keep
that out of the tracking figures, the bench places each sector on the NCO.
It first runs a one-beat sector with the loop open and the sync window on
baud 0, so that SYNC_TIME returns the NCO's first instant. While the loop
stays open the NCO instants then advance by exactly the zone step, and the
bench puts the ideal instant of bit 0 on one of them. The probe reads the
phase to 1/64 sample.

The bench resets the block ahead of every sector, restarts the channel's
generator from the sector's seed and erases the channel's history. A
sector therefore replays exactly from its line in the sector list, whatever
ran before it, and the seed on the miss list is enough to find it.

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

The stream carries no instants, so bauds are matched to bits through the
tentative decisions, in windows of 256 bauds. A change of the best match
between windows is a cycle slip. The timing error of each group of 16 data
bauds is the least-squares shift that takes the model's samples onto the
stream samples, in three Newton steps on the model's sinc slope. The RMS
timing error of a sector is taken over those groups. On the Python copy of
the datapath, where the instants are known, a static error of 0.05 T was
read back as 0.045 T to 0.053 T, and no error at all as 0.013 to 0.018 T
RMS at OSR 1.25 (mostly the cubic interpolator's own error) and at most
0.005 T at OSR 2.00 and 3.33 (``make targets-selftest``).

The sync index is exact when SYNC_INDEX equals the last bit of the mark
plus the baud-to-bit offset of the first data window. The sync phase error
is SYNC_TIME minus the ideal instant of the mark's last bit, in T.

Targets
-------

Acquisition is not built, so the acquisition targets are not measured, and
the other targets are measured in bypass mode as described above.

The reduced set (``make targets``, 48 sectors, 16 at each of OSR 1.25,
2.00 and 3.33) runs in CI. The full set (``make targets-full``, 2,000
sectors with the OSR drawn from 1.25 to 3.33) runs outside it. Both print
every miss with its sector and seed, and the counts below are taken from
those lists.

============================ ====================== ========================= =========================
target                       requirement            reduced set, 48 sectors   full set, 2,000 sectors
============================ ====================== ========================= =========================
acquisition phase error      at most 4 % of T in    not measured, acquisition not measured, acquisition
                             99 % of sectors        not built                 not built
acquisition frequency error  at most 100 ppm in     not measured, acquisition not measured, acquisition
                             99 % of sectors        not built                 not built
tracking RMS timing error    at most 0.03 T         median 0.070 T, worst     median 0.068 T, worst
                                                    0.35 T, met in 0 sectors  0.39 T, met in 5 sectors
cycle slips                  none                   18 in 6 sectors           1,131 in 395 sectors
output SNR, OSR 1.25 to 1.70 within 0.5 dB of the   met in 6 of 16, worst     met in 272 of 432, worst
                             model                  loss 2.09 dB              loss 3.65 dB
output SNR, OSR 1.70 to 2.60 within 0.5 dB of the   met in 12 of 16, worst    met in 638 of 888, worst
                             model                  loss 3.49 dB              loss 6.90 dB
output SNR, OSR 2.60 to 3.33 within 0.5 dB of the   met in 14 of 16, worst    met in 510 of 680, worst
                             model                  loss 1.23 dB              loss 6.48 dB
sync index                   exact                  exact in 46 of 48,        exact in 1,880 of 2,000,
                                                    no mark in 1, off in 1    no mark in 98, off in 22
sync fractional phase        within 1/32 T of the   met in 24 of 47, worst    met in 736 of 1,902, worst
                             model                  0.27 T                    52.06 T
============================ ====================== ========================= =========================

The model's output SNR is about 8 dB in every OSR band, and the sectors
cover clock offsets up to 500 ppm.

The misses come from the timing loop at this SNR, not from a datapath
fault. Both targets also run the Python copy of the datapath formats
(``dv/model/ous_fixed.py``, written from the datapath specification) on
every dump from the same NCO phase, and its samples and decisions match the
block's exactly, baud for baud, in all 48 sectors of the reduced set and
all 2,000 of the full set. A sector that tracks loses a few tenths of a dB
against the model (a median of 0.25 dB over the 1,605 sectors of the full
set without a slip), and about 0.2 dB of that at OSR 1.25 is the
interpolator's own error (see the word-length study). Even without a slip
the RMS timing error has a median of 0.061 T and is never below 0.028 T,
so the tracking loop as programmed here does not reach 0.03 T at 16 dB.
The loop gains follow the rule above, which came from the study below.

Loop gains
----------

We chose the loop programming with ``make study-loop``. It writes a sector
list drawn like the full set (240 sectors, seed 3), has the channel bench
dump the ADC codes, and runs the Python copy of the datapath on every dump
with each candidate program, placed on the NCO as the bench does. Only the
loop words change between candidates, so they all see the same samples.
The instants are known in the Python run, so the RMS timing error is taken
from them over the same 16-baud groups, while slips and SNR loss are
measured as in the targets. We ranked the programs by the number of
sectors with a slip and then by the median RMS error.

A gain per beat is the fraction of a phase error removed per NCO beat,
and a gain per baud is scaled by the bauds in a beat at the sector's OSR.
The integral gain is given in parentheses as a fraction of the square of
the per-beat gain, and it is 1/8 in gear 0 in every program.

======================= ======================= ======================= ========= ====== ========== ===========
gear 0                  gear 1 (integral)       gear 2 (integral)       sectors   slips  median     SNR within
                                                                        with slip        RMS error  0.5 dB
======================= ======================= ======================= ========= ====== ========== ===========
1/16 per beat           1/16 per beat (1/4)     1/80 per baud (1/4)     45        115    0.068 T    172
1/16 per beat           1/32 per beat (1/4)     1/80 per baud (1/4)     50        142    0.068 T    170
1/16 per beat           1/16 per beat (1/4)     1/96 per baud (1/2)     50        181    0.072 T    163
1/16 per beat           1/32 per beat (1/4)     1/96 per baud (1/4)     51        109    0.069 T    166
1/8 per beat            1/16 per beat (1/4)     1/96 per baud (1/4)     52        154    0.071 T    165
1/8 per beat            1/8 per beat (1/8)      1/16 per beat (1/8)     58        189    0.078 T    154
======================= ======================= ======================= ========= ====== ========== ===========

The first row is the rule of the harness, and the last row gives every
gear the same per-beat gain as a reference. Gear 1 starts at baud 192 and
gear 2 at baud 320 in every row.

These programs led two earlier sweeps on another 120 sectors
(``make study-loop LOOP_SEED=2 LOOP_SECTORS=120``, first with
``LOOP_SWEEP=tracking`` and then with ``LOOP_SWEEP=gears``). There the
reference program slips in 34 sectors with a median RMS error of 0.080 T,
and the harness rule in 29 with 0.069 T.

- Tracking gear. With gears 0 and 1 at 1/8 per beat, no gear 2 setting
  brought the sectors with a slip below 30 of 120. A narrower gear 2 falls
  behind the speed modulation and the clock offset. At 1/64 or 1/128 per
  beat the median error grew to 0.19 to 0.25 T, and a per-beat gain is
  narrowest in bits at OSR 1.25, where a beat holds 6.4 bauds. A larger
  integral gain fails the other way (at 1/16 per beat with the integral at
  the full square, 105 of 120 sectors slip). Setting gear 2 per baud, at
  1/80 to 1/96 with the integral at 1/4 of the square, lowered the median
  error to about 0.074 T.
- Preamble gears. A narrower gear 1 (1/16 or 1/32 per beat, with gear 0
  at 1/8 or 1/16) was worth a few sectors and another 0.005 T. Moving
  gear 1 to baud 128 or gear 2 to baud 288 made no consistent difference.

The first five programs of the table lie within three sectors of each
other on the set of 120 and within seven on the set of 240, and their
order differs between the sets (on the set of 120 the harness rule has 29
sectors with a slip and the best of them 26), so we took the leader of
the larger set.

We traced one slipping sector of the reference program at OSR 3.10. While
the loop tracked within 0.15 T, the tentative decisions were already wrong
in 6 to 27 % of the bauds. Once the error passed about 0.2 T half the
decisions were wrong, the detector lost its gain, and the NCO ran off by
about 3,000 ppm for the rest of the sector (eight slips). We do not expect
any choice of gains to remove the slips at 16 dB with decisions this poor,
and the programs above leave about one sector in five with a slip and a
median RMS error near 0.068 T.

Clock offset
------------

The clock-offset study runs ``ous_1r`` with the zone step at the nominal
OSR, no written frequency offset and no speed modulation, so the loop alone
takes up the offset (``make study-ppm``, four sectors per point, other
conditions as above). The same dumps also go through the Python copy of the
datapath, and every figure of its table equals the block's.

===== ===== =========== =========== ============== ===== ===========
OSR   ppm   model SNR   block SNR   worst loss     slips mean RMS
                        (mean)      (one sector)         error
===== ===== =========== =========== ============== ===== ===========
1.25  0     7.79 dB     7.36 dB     0.44 dB        0     0.072 T
1.25  100   8.15 dB     7.68 dB     0.55 dB        0     0.068 T
1.25  200   7.56 dB     6.31 dB     3.12 dB        7     0.155 T
1.25  300   8.25 dB     7.71 dB     0.79 dB        0     0.076 T
1.25  400   7.44 dB     6.84 dB     1.15 dB        0     0.092 T
1.25  500   8.66 dB     8.10 dB     0.66 dB        0     0.070 T
2.00  0     7.83 dB     7.24 dB     1.84 dB        3     0.103 T
2.00  100   8.23 dB     8.06 dB     0.24 dB        0     0.058 T
2.00  200   7.94 dB     7.70 dB     0.36 dB        0     0.061 T
2.00  300   7.64 dB     7.08 dB     1.24 dB        0     0.102 T
2.00  400   7.74 dB     7.42 dB     0.73 dB        0     0.077 T
2.00  500   7.64 dB     7.23 dB     0.83 dB        0     0.087 T
3.33  0     8.32 dB     7.91 dB     1.26 dB        0     0.076 T
3.33  100   7.77 dB     7.52 dB     0.55 dB        0     0.066 T
3.33  200   8.04 dB     7.80 dB     0.45 dB        0     0.067 T
3.33  300   7.44 dB     6.56 dB     2.91 dB        7     0.125 T
3.33  400   7.55 dB     7.08 dB     1.38 dB        1     0.097 T
3.33  500   7.28 dB     6.88 dB     0.95 dB        0     0.098 T
===== ===== =========== =========== ============== ===== ===========

Slips occur at all three OSR corners, in 4 of the 18 points (7 at OSR 1.25
and 200 ppm, 3 at OSR 2.00 and 0 ppm, 7 at OSR 3.33 and 300 ppm and 1 at
OSR 3.33 and 400 ppm), and show no trend with the offset. In the other
points the worst loss is 0.24 to 1.26 dB and the mean RMS timing error
0.058 to 0.102 T. With four sectors a point these trends are rough.

Word lengths
------------

The word-length study (``make study-wordlength``) runs a bit-true Python
copy of the datapath formats (``dv/model/ous_fixed.py``) with one width
changed at a time, on six sectors per OSR under the channel conditions
above. Each figure is the output SNR of the floating-point model minus that
of the fixed-point path, in dB, averaged over the six sectors. The
datapath widths are swept with the samples taken at the true instants, so
the timing loop plays no part. An asterisk marks the width of the datapath
specification.

=================================== ===== ========= ========= =========
width                               bits  OSR 1.25  OSR 2.00  OSR 3.33
=================================== ===== ========= ========= =========
front-end output                    5     0.29      0.10      0.06
                                    6     0.20      0.02      -0.01
                                    7     0.20      0.02      -0.01
                                    8 \*  0.20      0.02      -0.01
                                    10    0.20      0.02      -0.01
FSE tap fraction                    5     0.22      0.02      0.00
                                    6     0.20      0.02      -0.01
                                    7     0.20      0.02      -0.01
                                    8     0.20      0.02      -0.01
                                    9 \*  0.20      0.02      -0.01
                                    11    0.20      0.02      -0.01
FSE output                          6     0.25      0.05      0.00
                                    7     0.22      0.02      0.00
                                    8     0.20      0.02      -0.01
                                    9     0.21      0.02      -0.01
                                    10 \* 0.20      0.02      -0.01
                                    12    0.20      0.02      -0.01
mu                                  3     0.38      0.08      0.02
                                    4     0.25      0.03      0.00
                                    5     0.21      0.02      -0.01
                                    6 \*  0.20      0.02      -0.01
                                    8     0.20      0.02      -0.01
interpolator output                 6     0.25      0.05      0.00
                                    7     0.22      0.02      0.00
                                    8     0.20      0.02      -0.01
                                    9     0.20      0.02      -0.01
                                    10 \* 0.20      0.02      -0.01
                                    12    0.20      0.02      -0.01
stream sample                       5     0.42      0.17      0.06
                                    6     0.26      0.05      0.00
                                    7     0.22      0.02      0.00
                                    8 \*  0.20      0.02      -0.01
                                    10    0.20      0.01      -0.01
=================================== ===== ========= ========= =========

At 16 dB input SNR every datapath width of the specification costs at most
0.01 dB against a wider one, and each could lose one or two bits for a few
hundredths of a dB. The 0.20 dB at OSR 1.25 does not depend on any width.
It is the cubic Lagrange interpolator's own error near the band edge, and
it uses up less than half of the 0.5 dB budget before timing error adds to
it.

The loop widths are swept with the loop closed, from the same zero-phase
placement as the bench. Their figures include the loss of the loop itself.

=================================== ===== ========= ========= =========
width                               bits  OSR 1.25  OSR 2.00  OSR 3.33
=================================== ===== ========= ========= =========
detector sum                        12    1.19      0.63      0.85
                                    14    1.19      0.63      0.88
                                    16 \* 1.19      0.63      0.88
                                    18    1.19      0.63      0.88
NCO fraction                        18    0.92      0.28      0.81
                                    20    1.24      0.25      0.86
                                    22 \* 1.19      0.63      0.88
                                    24    1.23      0.62      0.91
=================================== ===== ========= ========= =========

The detector sum can lose four bits at no cost. The NCO fraction shows a
lower loss at 18 bits than at 22 in every column, and at 20 bits at OSR
2.00, which we have not traced. Note that these are means over six sectors
a point, where one sector that slips or not moves the mean by tenths of a
dB.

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
reader. The loop programming is that of the one-reader sets, so the loop
runs with its delay of 12 beats on gains chosen for 9.

The floating-point model interpolates each reader at its true instants
(the bit instants delayed by its offset) and combines the two with the
zone's joint taps. The gain of two readers over one compares the output
SNR of ``ous_2r`` with that of reader 0 alone through the bit-true
one-reader datapath, from the same NCO placement (the Python copy, which
matches ``ous_1r`` baud for baud), and the model's gain compares the
model's two-reader output with reader 0 alone in the same model.

Both target runs (``make targets-2r`` with 12 sectors in CI, 4 at each of
OSR 1.25, 2.00 and 3.33, and ``make targets-2r-full`` with 2,000 sectors
outside it) also run the Python two-reader datapath on every dump, and its
samples and decisions match the block's exactly, baud for baud, in every
sector of both sets.

============================ ====================== ========================= =========================
target                       requirement            reduced set, 12 sectors   full set, 2,000 sectors
============================ ====================== ========================= =========================
acquisition phase error      at most 4 % of T in    not measured, acquisition not measured, acquisition
                             99 % of sectors        not built                 not built
acquisition frequency error  at most 100 ppm in     not measured, acquisition not measured, acquisition
                             99 % of sectors        not built                 not built
tracking RMS timing error    at most 0.03 T         median 0.045 T, worst     median 0.045 T, worst
                                                    0.25 T, met in 2 sectors  0.35 T, met in 142 sectors
cycle slips                  none                   3 in 1 sector             54 in 19 sectors
output SNR, OSR 1.25 to 1.70 within 0.5 dB of the   met in 2 of 4, worst      met in 348 of 432, worst
                             model                  loss 2.53 dB              loss 3.25 dB
output SNR, OSR 1.70 to 2.60 within 0.5 dB of the   met in 4 of 4, worst      met in 863 of 888, worst
                             model                  loss 0.30 dB              loss 7.68 dB
output SNR, OSR 2.60 to 3.33 within 0.5 dB of the   met in 4 of 4, worst      met in 671 of 680, worst
                             model                  loss 0.13 dB              loss 3.62 dB
sync index                   exact                  exact in 12 of 12         exact in 1,981 of 2,000,
                                                                              no mark in 17, off in 2
sync fractional phase        within 1/32 T of the   met in 5 of 12, worst     met in 1,011 of 1,983,
                             model                  0.14 T                    worst 54.11 T
gain of two readers over     none (reported)        model 1.79 dB, block      model 1.89 dB, block
one, mean                                           2.00 dB                   2.29 dB
============================ ====================== ========================= =========================

The model's output SNR is 9.8 to 9.9 dB in every OSR band of the full set,
against about 8 dB for one reader, and the sectors cover clock offsets up
to 500 ppm. The second reader also steadies the loop. In the full set 19
sectors slip, against 395 for ``ous_1r`` with the same seeds, and the 1,981
sectors without a slip lose a median of 0.19 dB against the model (0.35 dB
in the lowest OSR band, 0.13 dB in the highest). The RMS timing error of
those sectors has a median of 0.045 T and is never below 0.022 T, so
tracking still misses 0.03 T with the loop gains of the one-reader sets.
Over the sectors without a slip, the block gains 1.0 to 8.3 dB (median
2.1 dB) over reader 0 alone through the one-reader datapath, more than the
model's 1.9 dB, because one reader alone also loses more to timing error.
The least gain of the full set, -6.1 dB, is in a sector that slips.

The clock-offset study of ``ous_2r`` (``make study-ppm-2r``, four sectors
a point, conditions of the one-reader study with two readers drawn as
above) gives:

===== ===== =========== =========== ============== ===== ===========
OSR   ppm   model SNR   block SNR   worst loss     slips mean RMS
                        (mean)      (one sector)         error
===== ===== =========== =========== ============== ===== ===========
1.25  0     9.46 dB     8.94 dB     0.83 dB        0     0.060 T
1.25  100   10.17 dB    9.46 dB     1.05 dB        0     0.068 T
1.25  200   9.09 dB     8.47 dB     0.86 dB        0     0.077 T
1.25  300   10.01 dB    9.42 dB     0.94 dB        0     0.059 T
1.25  400   9.19 dB     8.14 dB     2.92 dB        2     0.105 T
1.25  500   10.66 dB    9.89 dB     0.99 dB        0     0.060 T
2.00  0     9.63 dB     9.41 dB     0.28 dB        0     0.046 T
2.00  100   10.19 dB    9.97 dB     0.28 dB        0     0.042 T
2.00  200   10.04 dB    9.83 dB     0.27 dB        0     0.044 T
2.00  300   9.48 dB     9.15 dB     0.42 dB        0     0.061 T
2.00  400   9.62 dB     9.43 dB     0.35 dB        0     0.043 T
2.00  500   9.44 dB     9.21 dB     0.28 dB        0     0.047 T
3.33  0     10.40 dB    10.27 dB    0.15 dB        0     0.034 T
3.33  100   9.72 dB     9.59 dB     0.16 dB        0     0.039 T
3.33  200   10.03 dB    9.92 dB     0.15 dB        0     0.034 T
3.33  300   9.48 dB     9.32 dB     0.21 dB        0     0.043 T
3.33  400   9.07 dB     8.97 dB     0.13 dB        0     0.039 T
3.33  500   9.36 dB     9.22 dB     0.22 dB        0     0.046 T
===== ===== =========== =========== ============== ===== ===========

At OSR 2.00 and 3.33 every point is within 0.5 dB of the model, up to
500 ppm. At OSR 1.25 no point is, and the point at 400 ppm slips twice.
