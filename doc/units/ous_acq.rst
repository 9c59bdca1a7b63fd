Acquisition
===========

The acquisition unit (``ous_acq``) measures the 2T preamble of every sector
on the equalizer output and gives the NCO a step estimate and a phase jump
on one beat, the hand-off beat. It sits ahead of the look-ahead delay, so it
sees each beat 20 cycles before the NCO works on it. Its answer for NCO beat
``t`` is on ``acq_*`` in cycle ``t + 26``, like a loop result, and the NCO
acts on it in cycle ``t + 27``. The rules it follows are in the datapath
specification under Acquisition. This page explains how the RTL is built.

The unit is made of these modules:

===================== ========================================================
module                work
===================== ========================================================
``ous_acq_demod``     positions, angles, demodulated samples, group sums
``ous_acq_trig``      quarter-wave cosine and negated sine, one per lane
``ous_acq_joint``     stage J of ``ous_2r``, which combines the two readers
``ous_acq_block``     block phasors, lag history, pairs, ``D`` and the window
``ous_acq_cordic``    normalization and 12-iteration vectoring CORDIC
``ous_acq_est``       rate, step estimate, mean position, constant terms
``ous_acq``           nominal baud count, beat line, hand-off stages, readback
===================== ========================================================

The adds that do not fit their cycle as ripple chains are instances of
``ous_prefix_add``, a Kogge-Stone adder that the loop filter of ``ous_tl``
uses as well (see Timing below).

Pipeline
--------

Beat ``b`` of the equalizer output is on ``fse_*`` in cycle ``b + 7``. The
stages below are named by the cycle in which they work. Every stage holds
at most a multiply and an add, or two adds.

======== ============== ========================================================
stage    cycle          work
======== ============== ========================================================
S1       b + 7          lane positions (kept a beat ahead), block index and tag,
                        cosine and sine, products
S2       b + 8          masked sums of each group, two halves of the beat
S3       b + 9          whole-beat group sums, which groups end in this beat
S4       b + 10         close up to two blocks, scale to 16 bits, read partners
S5       b + 11         lag products, pair count, window end, phasor sum
S6       b + 12         accumulate ``D``
CORDIC   b + 13 .. 19   angle of ``D`` (the phasor sum runs a cycle ahead)
E0, E1   b + 18, 19     ``M RN[N]``, mean position ``ubar``
E2       b + 20         rate ``r`` and ``MAG``
E3       b + 21         partial products of ``S_z r`` and ``r ubar``
E4       b + 22         ``dS`` and the constant ``F`` of the jump
E5       b + 23         step estimate ``S_a``, clamped
H1       t + 22         decisions, ``r b0``, correction count ``c``
H2       t + 23         phase error ``e``
H3       t + 24         partial products of ``e S_a``
H4       t + 25         jump ``J``, outputs and readback
======== ============== ========================================================

A window that ends in beat ``b_w`` has its estimate ready for the hand-off
stages of beat ``b_w`` itself, which is why the specification lets the
hand-off beat be ``b_w``. There is no cycle to spare on the way: ``F`` is
first read in cycle ``b_w + 23`` and ``S_a`` in ``b_w + 24``. With two
readers ``ous_acq_block`` puts ``ous_acq_joint`` in front of S4, a stage
that combines the readers, and the hand-off beat is ``b_w + 1`` at the
earliest.

Blocks in a beat
----------------

A beat is at most seven bauds long, so with blocks of four bauds it can
touch three blocks. We tag each lane by its block number minus the block of
lane 0 (or minus 0 when lane 0 is still in the settle), and form one sum per
tag. Only the first two groups can end in a beat, because the third one
starts after a whole block and there are not eight samples left for another.
``ous_acq_block`` therefore closes zero, one or two blocks a cycle, and its
pairing and accumulators take two blocks a cycle. The last sample of a block
is found by looking at the next sample's block, which ``ous_acq_demod``
computes as a ninth point from the next beat's lane 0.

The lag history keeps the last 16 blocks by block number modulo 16, with a
valid bit each. A block that overlaps hold is written with its valid bit
clear, so its number is used up and pairs that would need it are skipped.
With ``L = 1`` the partner of the second block of a beat is the first one,
forwarded in the same cycle.

Hand-off stages
---------------

The beat line carries every beat's flags, hold, nominal count ``b0`` and
nominal phase ``p0`` from S1 to H1, and the block stage drops the
window-end bit into it at the beat's own position. H1 therefore sees each
beat once, in order, with everything the rules need. The NCO's start phase
``P_s`` comes back from ``ous_itp`` on ``itp_start_phase`` from cycle
``s + 28``, and ``r us8`` is ready from ``s + 31``, which is why a hand-off
is never earlier than ``s + 8``.

The phase error at the first baud after the beat is a sum of terms, most of
which do not depend on the beat. ``ous_acq_est`` keeps them in ``F``
(``2^16 (phi - REF) - r ubar + 2^15``), ``us16`` and ``r us8``, and keeps
``256 k r`` for ``k = 1 .. 4`` ready, so the hand-off stages need one
multiply (``r b0``), one add of five terms and the final ``-e S_a``. All
of it is modulo 2^32, and only bits 31 to 16 are the phase error.

Sectors close together
----------------------

A sector can start one beat after the previous one ended, while the old
sector is still in the hand-off stages or the estimate chain. We keep the
two apart in two ways. Every stage that reads zone fields captures them
from ``cfg_*`` when the start beat reaches the matching point of the beat
line (cycles ``s + 6`` to ``s + 22``, from ``s + 5`` with two readers), so
a stage always holds the fields of the sector whose data it is working on. The capture lock of ``ous_ctl``
keeps the staging steady over that span, so every stage sees the fields
staged when the read gate rose. The estimate registers (``r``, ``F``,
``S_a``, ``MAG``) change only when a window ends, and the next sector's
window ends late enough that each of them changes only after the old
sector's end beat has passed the stage that reads it. The window counts
travel with the angles on a six-stage line for the same reason.

Two readers
-----------

With ``READERS = 2`` the demodulator turns each reader by its own angle,
which is the lane position minus ``(o_r R) >>> 6`` with the offset ``o_r``
clamped to [-128, 128] (``ous_core`` clamps it, as for the interpolator),
and the block stage combines the group sums of both readers through ``H_r``,
the joint taps' response at a quarter turn per baud. The combination is
linear, so doing it on group sums gives the same block phasors as doing it
on block sums. The joint taps have 8 fractional bits, so the combined sums
are shifted by ``lb + 12`` where one reader's are shifted by ``lb + 4``. A
unit main tap on one reader therefore gives that reader's phasors bit for
bit.

The combination is a stage of its own (J, cycle ``b + 10``) in the module
``ous_acq_joint``, which ``ous_acq_block`` instantiates only with two
readers. Each output is a sum of four products of a 20-bit group sum and a
12-bit response part. Written with ``*`` it missed the cycle by 0.15 to 0.37 ns,
so we build it like the joint equalizer:

- The six response values (real part, imaginary part and its negation for
  each reader) are computed from ``cfg_jeq`` and kept as radix-4 Booth
  digits, so the products start from registers.
- The digits are loaded on every beat outside a sector and held from the
  start beat until the end beat, so no start select sits in front of the
  products. The capture lock keeps the staging steady from the rise, so the
  digits loaded in the cycle before the start beat hold the fields staged
  at the rise, which is what the specification captures.
- The 28 Booth rows and corrections of each output go into one carry-save
  tree (``ous_tl_csa``) that ends in a prefix add (``ous_prefix_add``).

The extra stage is why the hand-off beat is ``b_w + 1`` at the earliest
with two readers. It lies ahead of the look-ahead delay, so the unit's
outputs to the NCO keep their cycle.

Timing
------

The synthesis tool builds a plain ``+`` as a ripple chain and its
multipliers with a ripple final add, which decided most of the structure.
The CORDIC stages hold two dependent add-subtracts, so those are
``ous_prefix_add`` instances with their ``subtract`` input tied, and both
directions of every iteration are formed so that the sign of ``y`` only
picks a result. Every multiply of the
estimate and hand-off stages that is wider than about 16 x 12 is split into
partial products, whose sum takes the next stage. The lane positions are
kept a beat ahead so that the first stage starts with a select, not an add.

The same adder serves four more adds: the block sums of S4 (40 bits wide
with two readers), the accumulation of ``D`` in S6, the partial products
of ``P_s R`` and the reader combination. The partial products of ``P_s R``
have three operands, which one carry-save level in ``ous_acq_est`` turns
into two ahead of the adder. S5 registers its eight lag products alone, and
S6 adds them into ``D`` in carry-save form, because a multiplier and an add
behind it left the cycle with no margin. ``P_s R``
needs no multiplier at all. ``R`` is steady long before ``P_s`` arrives,
so its multiples 0 to 7 are registered, and 3-bit slices of ``P_s`` select
three of them for each partial product. In ``make synth`` the unit has
5,037 registers in ``ous_1r`` and 6,809 in ``ous_2r``, and its worst
endpoints have 189 ps (the lag products) and 50 ps (the demodulator
positions) of slack (see the timing page).

Readback and status
-------------------

The hand-off or failure beat, or the end beat of a sector that was never
released, writes ACQ_STEP, ACQ_PHASE and ACQ_MAG in ``ous_ctl`` at the end
of cycle ``t + 26`` and pulses ``acq_fail`` on a failure. The bad flag of a
failed sector reaches ``ous_pck`` with its end beat in cycle ``e + 35`` on
``acq_bad``, through a ten-stage delay.
