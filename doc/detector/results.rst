Detector results
================

We measure the soft detector with two Python models written from its
specification. The bit-true model takes the input beats and the APB writes
and gives every output beat, SECTOR_INFO and SAT_COUNT exactly as the
datapath specification defines them. The floating-point model runs the same
16-state PDNP trellis with unquantized tables over the whole sector, with no
windows. A third detector, with one class and no prediction (a Euclidean
metric to the zone's target), gives the gain of pattern-dependent noise
prediction. Every figure below names the make target that produced it.

============================== ============================ =====================
target                         figure                       make target
============================== ============================ =====================
bit-exact against the bit-true 15 of 15 sectors of the      ``targets-det``
model in every sector          short set, 306 of 306 of a
                               longer set (Bit-exact runs)
bit-true model within 0.2 dB   0.00, 0.02 and 0.02 dB at    ``study-det-ber``
of the float model at BER 1e-4 PW50/T 1.6, 2.0 and 2.6
PDNP gain over one class       1.02, 1.32 and above 7.4 dB  ``study-det-ber``
without prediction, reported
============================== ============================ =====================

Channel
-------

The channel (``ous_det_channel.py``) follows the front end's channel and
reuses its Python pieces: the Lorentzian, the zone's equalizer design and
the floating-point equalizer. The readback is a sum of
Lorentzian transitions ``1 / (1 + (2t / PW50)^2)`` with Gaussian jitter on
every transition, white noise is added at the ADC, and the 6-bit ADC code
is equalized in floating point by the zone's 16-tap FSE to the zone's 3-tap
target. The zone is the front end's own design at 16 dB (its MMSE equalizer
design, with a DC null in the target and the largest tap at 500/256). We sample the
equalizer output at the ideal baud instants, which the channel places on
whole samples, and round it to the 8-bit stream format
(``sat_8(round_2(z))``).

========================== =================================================
parameter                  value
========================== =================================================
oversampling ratio         2.0 samples per bit, no frequency or clock offset
isolated-transition peak   16 LSB
PW50/T                     1.6, 2.0 and 2.6
noise                      80 % of the noise power from transition jitter,
                           20 % white at the ADC
sector                     32-bit 2T preamble, then 4,096 random bits;
                           random bits on both sides, as on a track
bits counted               the 4,096 data bits of each sector
training                   100 known-data sectors of the same SNR and PW50
                           (training page)
========================== =================================================

Input SNR is the front end's: the isolated-transition peak squared over the
noise power in a bandwidth of half the baud rate. The noise power is the
sum of the white part and the jitter part. To first order, a jitter of RMS
``s`` (in T) on random data adds ``peak^2 s^2 pi / (4 PW50/T)`` of noise
power, so at 22 dB and PW50/T 2.0 the jitter is 0.11 T RMS. The self-test
checks this figure against the channel's own readback within 5 %. The
jitter makes the noise depend on the data pattern, which is what PDNP is
for.

The first bauds of a sector have branch metrics 0, and with PDNP the LLR of
baud 0 carries almost no information. Every front end sector begins with
its preamble, so we count the bits behind a short one.

Bit error rate
--------------

``make study-det-ber`` (also the first step of ``make targets-det-full``)
runs 2,000 seeded sectors of 4,096 data bits at each point. A coarse scan
of 100 sectors a point, 18 to 32 dB in 2 dB steps, places the full points
around each detector's BER 1e-4 crossing, and the crossing is found by
linear interpolation of log BER between the neighbouring 1 dB points. Each
point trains its own profile, and the bit-true model runs on the profile
words as the registers would hold them. The saturated column is the share
of the bit-true model's delivered LLRs that saturated.

====== ====== ========== ========== ========== =========
PW50/T SNR dB float      bit-true   one class  saturated
====== ====== ========== ========== ========== =========
1.6    20     5.94e-04   6.08e-04   1.55e-03   0.152
1.6    21     1.61e-04   1.63e-04   5.33e-04   0.305
1.6    22     3.17e-05   3.16e-05   1.58e-04   0.451
1.6    23     4.76e-06   5.25e-06   3.65e-05   0.602
2.0    21     8.61e-04   8.75e-04   2.65e-03   0.111
2.0    22     2.61e-04   2.59e-04   1.06e-03   0.246
2.0    23     5.74e-05   6.07e-05   3.65e-04   0.398
2.0    24     9.16e-06   9.64e-06   9.31e-05   0.576
2.0    25     1.83e-06   not run    2.06e-05
2.6    23     8.56e-04   8.76e-04   1.36e-02   0.032
2.6    24     2.49e-04   2.55e-04   8.78e-03   0.168
2.6    25     5.40e-05   5.62e-05   5.59e-03   0.432
2.6    26     9.40e-06   1.04e-05   3.45e-03   0.657
====== ====== ========== ========== ========== =========

SNR at BER 1e-4 and the two targets (bit-true within 0.2 dB of the float
model, and the PDNP gain over one class without prediction, reported):

====== ========= ========== ============ ========== ========= =======
PW50/T float dB  bit-true   bit-true     one class  PDNP gain verdict
                 dB         loss dB      dB         dB
====== ========= ========== ============ ========== ========= =======
1.6    21.29     21.30      0.00         22.31      1.02      meets
2.0    22.63     22.66      0.02         23.95      1.32      meets
2.6    24.60     24.62      0.02         above 32   above 7.4 meets
====== ========= ========== ============ ========== ========= =======

At PW50/T 2.6 the one-class detector never reaches BER 1e-4 in the scan
(2.3e-4 at 32 dB). The zone's 3-tap target leaves a large residual
response at this density, which the one-class detector sees as noise,
while the PDNP means of the 5-bit patterns absorb most of it. The gain
there is a lower bound.

Word lengths
------------

``make study-det-wordlength`` narrows one width at a time, with the others
at their include values, and runs the bit-true model on 300 sectors at
PW50/T 2.0 at the two whole-dB points around the float model's BER 1e-4
crossing (22 and 23 dB, where the float BER is 2.60e-4 and 6.76e-5). The
loss is the BER ratio against the float model on the same sectors, turned
into dB by the float curve's slope between the two points (0.59 decades a
dB) and averaged over both. At these counts a loss below about 0.05 dB is
within the counting noise. Each variant is trained with the training
page's rules for its own widths, so a narrower tap or metric also changes
SHIFT_E. The sample path is the stream sample rounded to fewer bits, and
the whitened sample is set by the taps, because ``f`` is exact in
``OUS_DET_F_W`` bits.

========================== ========= ======= =====================================
width                      value     loss dB saturated LLRs, remark
========================== ========= ======= =====================================
all at include values                -0.02   0.246
sample path ``Z_W``        7         0.02
\                          6         0.12
\                          5         0.40
taps ``TAP_W``             7         0.01
\                          6         0.06
\                          5         -0.01
means ``MEAN_W``           14, 13    -0.02
\                          12        2.97    means reach 4,042 and clip
bias ``LAMBDA_W``          6, 4, 2   -0.02   ``lambda`` is 0 to 4 here
error ``E_W``              5         -0.02   15^2 still fits the 8-bit metric
\                          4         1.94
metric ``BM_W``            10, 9     0.00    with ``E_W`` and ``SM_W`` scaled
\                          7         0.03
\                          6         0.04
state metric ``SM_W``      11        -0.02   below the bound of the datapath
                                             specification
\                          10        5.52    comparisons wrap
\                          9         5.38
LLR ``LLR_W``              7, 6, 5   -0.02   0.984, 0.998, 0.999 saturate
metric scale (sigma)       4         0.45    training rule, not a width
\                          5         0.04
\                          8         0.02
========================== ========= ======= =====================================

We recommend keeping the include values. The state metric must stay at
``OUS_DET_BM_W + 4`` bits, because the modulo comparison is only proved
within that bound, even though 11 bits happened to pass here. Two widths
could be narrowed at no measurable cost on these profiles: ``E_W`` to 5
bits (a 15 by 15 square still fits the 8-bit metric) and ``LAMBDA_W`` to 4
bits, although zones with a wider spread of class variances need more
``lambda`` range. The LLR width sets no bit error rate, since the hard
decision is taken from the raw LLR, but with the training page's shift
rule a 7-bit LLR saturates on almost every baud, so a narrower LLR needs a
larger SHIFT_LLR.

Bit-exact runs against the RTL
------------------------------

``make targets-det`` (a short set for CI) and ``make targets-det-full``
replay seeded stimulus through the testbench's replay run (``make
test-det-replay``) and compare every output beat and every sector report
with the bit-true model.
The short set has 15 sectors at PW50/T 1.6, 2.0 and 2.6 with the framing
corners (empty, one baud, odd, a hole in the last TKEEP, an invalid
profile, a profile invalidated between sectors, an input bad flag) and
output ready in 70 % of cycles. The full set has 2,000 sectors of 4,128
bauds at each PW50, at the float model's BER 1e-4 SNR.

The short set is bit-exact in all 15 sectors and 698 output beats. A
longer set of the same kind, ``make targets-det DET_SHORT_SECTORS=300
DET_SHORT_BAUDS=4128 DET_SEED=7`` (306 sectors, most of 4,128 bauds, with
the framing corners and the output ready in 70 % of cycles), is bit-exact
in all 306 sectors and 134,130 output beats. The full set of 2,000 sectors
at each PW50 has not been run through the RTL.

Chained run
-----------

The chained run (verification page, Chained run) reads sectors of the
front end's testbench channel through ``ous_1r`` into ``ous_det``, with a
profile trained on the RTL front end's stream. In every sector both blocks
were bit-exact against their own models. We count the detector's hard
decisions against the written data bits, aligned by the front end's sync
mark stamp, and the front end's tentative bits in the same way.

=================================== ==================== ===================
figure, PW50/T 2.0, input SNR 22 dB value                make target
=================================== ==================== ===================
sectors, data bits counted          1,000, 4,096,000     ``test-chain-full``
detector bit errors                 37, BER 9.0e-06      ``test-chain-full``
front end tentative bit errors      10,805, BER 2.6e-03  ``test-chain-full``
CI set, detector bit errors         0 in 65,536 bits,    ``test-chain``
                                    below the 1e-2
                                    ceiling
=================================== ==================== ===================

These figures cannot be set beside the bit error rate table above. The
testbench channel takes most of its noise as white noise at the ADC, with
0.02 T RMS of jitter, while the study's channel takes 80 % of its noise
power from jitter. Its sectors also run with speed modulation and a timing
loop, and its profile comes from 100 sectors of the RTL stream. The full
set takes about 11 minutes on 2 cores, and the CI set under half a minute.

Model self-test
---------------

``make test-det-model`` runs 123 directed checks in a few seconds.
The expected values come from scalar code written separately from the
vectorized model, one baud and one branch at a time:

- branch metrics against the datapath formulas, with random and saturating
  profiles;
- raw LLRs of sectors of 2 to 10 bauds against an enumeration of every path
  (four start bits and the data), for both models;
- window and warm-up rules against a literal implementation for sectors of
  129 to 415 bauds, and a chain of metrics that shows a baud exactly at the
  edge of a warm-up is outside the window and the one before it inside;
- modulo state metrics at ``OUS_DET_SM_W`` bits, also with every metric at
  0 or ``BM_MAX``, against unbounded integers;
- the delivered LLR, its saturation and the hard decision;
- framing of empty, one-baud, odd, TKEEP-0-closed, hole-TKEEP and partial
  beats, the bad flag and every SECTOR_INFO field;
- profile commit, shadow bank and invalidation semantics;
- replay file round trips, and a dump with one flipped bit or a missing
  report is found;
- training on class-dependent AR(2) noise recovers the predictor and the
  variances;
- the channel's jitter noise power and the target of its noiseless stream.

Synthesis
---------

``make synth-det`` synthesizes ``ous_det`` whole at 3.0 ns at the ASAP7
slow corner, with the RAM wrappers on the platform's macros, under its own
constraints (``syn/ous_det.sdc``).

======================= ==================================================
figure                  value
======================= ==================================================
cells                   542,423, of them 68,953 registers
macros                  18 ``fakeregfile_64x64`` (the six beta LIFOs, 3
                        each) and 4 ``fakeram7_256x32`` (the profile RAM)
worst setup slack       +4 ps, no negative slack; the latest path runs
                        from the beta LIFO's read port into an engine's
                        LLR unit
======================= ==================================================

The detector has not been through layout, so neither its routed timing
nor the timing of its reset's assertion to the output ports, which layout
checks for the front end, has been measured. The slack is thin, and the
LIFO read into the LLR unit and the branch-metric unit's whitening stage
are the paths to watch.

