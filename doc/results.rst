Measured results
================

We measure the timing front end the way the requirements state its targets:
seeded sectors of Lorentzian readback go through ``ous_1r``, the bench dumps
the ADC beats and the stream, and a floating-point model replays the same ADC
samples with ideal processing. Every figure below names the make target that
produced it. A figure that was not measured says so and why.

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
  random data for gear 2) so that a phase error shrinks by 1/8 per NCO beat
  in gears 0 and 1 and by 1/16 in gear 2, with an integral gain of 1/8 of the
  square of that. Gear 1 starts at baud 192 and gear 2 at baud 320.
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
tracking RMS timing error    at most 0.03 T         median 0.081 T, worst     median 0.080 T, worst
                                                    0.47 T, met in 0 sectors  0.46 T, met in 0 sectors
cycle slips                  none                   62 in 15 sectors          1,831 in 514 sectors
output SNR, OSR 1.25 to 1.70 within 0.5 dB of the   met in 3 of 16, worst     met in 229 of 432, worst
                             model                  loss 2.09 dB              loss 3.52 dB
output SNR, OSR 1.70 to 2.60 within 0.5 dB of the   met in 10 of 16, worst    met in 599 of 888, worst
                             model                  loss 2.83 dB              loss 9.28 dB
output SNR, OSR 2.60 to 3.33 within 0.5 dB of the   met in 6 of 16, worst     met in 396 of 680, worst
                             model                  loss 8.25 dB              loss 9.63 dB
sync index                   exact                  exact in 44 of 48,        exact in 1,804 of 2,000,
                                                    no mark in 4              no mark in 140
sync fractional phase        within 1/32 T of the   met in 13 of 44, worst    met in 532 of 1,860, worst
                             model                  0.18 T                    37.60 T
============================ ====================== ========================= =========================

The model's output SNR is about 8 dB in every OSR band, and the sectors
cover clock offsets up to 500 ppm.

The misses come from the timing loop at this SNR, not from a datapath
fault. Both targets also run the Python copy of the datapath formats
(``dv/model/ous_fixed.py``, written from the datapath specification) on
every dump from the same NCO phase, and its samples and decisions match the
block's exactly, baud for baud, in all 48 sectors of the reduced set and
1,908 of the full set. In the other 92 the two differ at isolated bauds by
one LSB of the stream sample. The first of them in sector 64 is baud 31,
in beat 11, before the first loop correction reaches the NCO in beat 14,
so both runs sample at the same instant there (lane 0, mu 26). From the
dumped ADC codes the specification gives equalizer samples -431, -291, -66
and 135 around it, an interpolated sample of -204 and a stream sample of
-51, and the block delivers -50. This is an open issue between the RTL and the specification.
It changed the RMS error by more than 0.005 T or the SNR by more than
0.05 dB in only 3 sectors. A sector that tracks loses a few tenths of a dB
against the model (a median of 0.31 dB over the 1,486 sectors of the full
set without a slip), and about 0.2 dB of that at OSR 1.25 is the
interpolator's own error (see the word-length study). Even without a slip
the RMS timing error has a median of 0.070 T and is never below 0.035 T,
so the tracking loop as programmed here does not reach 0.03 T at 16 dB.
The loop gains follow the rule above. A handful of other settings, tried
on other seeds with the Python datapath, did no better.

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
1.25  0     7.79 dB     7.45 dB     0.40 dB        0     0.058 T
1.25  100   8.15 dB     7.75 dB     0.49 dB        0     0.052 T
1.25  200   7.56 dB     7.16 dB     0.61 dB        0     0.067 T
1.25  300   8.25 dB     7.87 dB     0.54 dB        0     0.051 T
1.25  400   7.44 dB     7.08 dB     0.51 dB        0     0.063 T
1.25  500   8.66 dB     8.09 dB     0.76 dB        0     0.070 T
2.00  0     7.83 dB     7.60 dB     0.32 dB        0     0.065 T
2.00  100   8.23 dB     8.04 dB     0.24 dB        0     0.059 T
2.00  200   7.94 dB     7.71 dB     0.36 dB        0     0.060 T
2.00  300   7.64 dB     7.10 dB     1.11 dB        0     0.102 T
2.00  400   7.74 dB     7.40 dB     0.72 dB        0     0.082 T
2.00  500   7.64 dB     7.27 dB     0.70 dB        0     0.085 T
3.33  0     8.32 dB     7.53 dB     1.38 dB        1     0.118 T
3.33  100   7.77 dB     6.86 dB     2.54 dB        8     0.130 T
3.33  200   8.04 dB     5.96 dB     7.00 dB        10    0.162 T
3.33  300   7.44 dB     5.50 dB     6.02 dB        14    0.181 T
3.33  400   7.55 dB     6.31 dB     2.86 dB        11    0.171 T
3.33  500   7.28 dB     4.29 dB     6.93 dB        20    0.280 T
===== ===== =========== =========== ============== ===== ===========

At OSR 1.25 and 2.00 no sector slips. The worst loss there is 0.3 to
0.4 dB at 0 ppm and 0.7 to 0.8 dB at 500 ppm, with 1.1 dB at OSR 2.00 and
300 ppm. At OSR 3.33 the loop slips at every offset, roughly more often as
the offset grows (one slip at 0 ppm, 20 at 500 ppm), and the slips set the
mean SNR there. With four sectors a point these trends are rough.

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
detector sum                        12    1.17      0.65      0.63
                                    14    1.17      0.65      0.67
                                    16 \* 1.17      0.65      0.67
                                    18    1.17      0.65      0.67
NCO fraction                        18    0.95      0.31      0.50
                                    20    1.10      0.48      0.66
                                    22 \* 1.17      0.65      0.67
                                    24    1.18      0.55      0.67
=================================== ===== ========= ========= =========

The detector sum can lose four bits at no cost. The NCO fraction shows a
lower loss at 18 and 20 bits than at 22, which we have not traced. Note
that these are means over six sectors a point, where one sector that slips
or not moves the mean by tenths of a dB.
