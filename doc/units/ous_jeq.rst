Joint equalizer
===============

``ous_jeq`` sits in ``ous_2r`` between the interpolator and ``ous_tl`` and
turns the two readers' interpolated slot buses into the one joint stream
that the slicer, the detector, the sync detector and the packer see. Each
joint baud ``y_k`` is the sum of five taps per reader on that reader's bauds
``k - 2`` to ``k + 2``, rounded by 2^8 and clamped to 10 bits. The formula,
tap format and sector-edge rule are in the datapath specification (joint
equalizer). The joint bus has exactly the layout of the interpolator bus of
reader 0, with the same count, lanes, ``mu``, indexes, epoch, tracking flag,
sector flags and hold, so ``ous_tl`` is the same module in both tops. In
``ous_1r`` the core connects the interpolator straight to ``ous_tl``.

The unit is ``ous_jeq`` with ``ous_jeq_mac``, which forms a sum of products
as carry-save words, and it reuses the carry-save tree ``ous_tl_csa``.

Pipeline
--------

The slots of NCO beat ``t`` arrive in cycle ``t + 31`` and leave in cycle
``t + 34``.

====== ================================================ ==========================
cycle  work                                             registered at the end
====== ================================================ ==========================
t+31   products of slots 0 to 6 and of the two bauds    ``jeq_part_s1`` (two
       before the beat, ten per slot, with the          carry-save words a slot),
       rounding half                                    ``jeq_prev_q``, beat fields
t+32   beat ``t + 1`` is on the input: three products   ``jeq_part_s2`` (two
       per reader of its first two bauds, selected by   words a slot)
       the count into slots ``n - 1`` and ``n - 2``
t+33   final add, shift by 8, clamp, slots past the     ``jeq_slot_*``, ``jeq_*``
       count cleared
====== ================================================ ==========================

The split between the first two cycles is what makes the unit fit the
cycle. Slot ``s`` needs bauds ``s - 2`` to ``s + 2``, and only the last two
slots of a beat reach into the next beat. We therefore form every product
of a beat's own bauds and of the history as soon as the beat arrives, with
no dependence on the count or on the sector flags. In the next cycle, when
beat ``t + 1`` is on the input, only three products per reader are left::

    last = w[-1] * next[0] + w[-2] * next[1]      (to slot n - 1)
    near = w[-2] * next[0]                        (to slot n - 2)

and the count only selects which slot each of them is added to.

The multipliers are written out by hand. ``ous_jeq_mac`` takes each tap as
five radix-4 Booth digits, each a ``{neg, two, one}`` triple, and forms a
product as five rows (the sample, doubled or not, inverted for a negative
digit, at weight ``4^j``) and one correction word that holds the plus ones
of the inverted rows. All rows of a slot's ten products and the rounding
half go into one carry-save tree. The taps are static within a sector, so
we encode them once, when they are loaded, and keep the digits in
``jeq_digits_q``. The rows are then selected straight from registers.

Synthesis showed why. With ``*`` on the taps, the tool built a Booth
encoder after each tap register and shared it among the seven slots, and
that encoder with its fan-out took about 1 ns of the cycle. With any select
in front of the multipliers as well (the count, or the start flag on the
taps), the first stage missed 3.0 ns by 0.1 to 0.25 ns. With the digits in
registers the unit has more than 0.6 ns to spare (see the timing page).

History and sector edges
------------------------

``jeq_prev_q`` holds the last two bauds before the beat on the input, per
reader. After every beat it moves on by the beat's count ``n``: it takes
bauds ``n - 2`` and ``n - 1`` of the sequence that starts with the old
history, so a beat with fewer than two bauds keeps part of the old history,
and a beat with none keeps all of it.

Sector edges need no select in the datapath. A start beat always follows
the end beat of the previous sector (or a beat outside any sector), and
those beats have no bauds. So in the cycle before a start beat arrives we
clear the history and load the taps, and the start beat finds both ready.
We learn of the start beat from its flags on ``lad_sf``, four cycles ahead,
through a three-stage shift register (``jeq_start_ahead``). The staging
registers are held by the capture lock of the sequencer from the rise of
the read gate, so loading the taps one cycle early takes the same values as
a capture with the start beat itself, which is what the specification
states. At the other edge, the beat after the last active beat is the end
beat, whose slots are zero, so the last bauds of a sector see zeros after
them, and the end beat's own output slots are cleared by its count of 0.

The look-ahead of one beat is enough only because every active beat holds
at least two bauds. The NCO clamps the phase adjustment to keep it so
(DR-10), and we rely on it here: with one baud in beat ``t + 1``, the last
slot of beat ``t`` would miss baud ``k + 2``.

Example
-------

Reader 0 alone with a main tap of 1.0 (``w_0[0] = 256``, all other taps 0)
passes reader 0 through unchanged, so the joint stream is reader 0's
interpolated stream, three cycles later. The rest of ``ous_2r`` still
differs from ``ous_1r`` in two ways. The LMS updates reach the equalizers
three beats later, and the earliest hand-off of acquisition is one beat
after the window ends instead of the beat that ends it. With
``w_0[0] = w_1[0] = 128`` the output is the mean of the two readers,
rounded half up: bauds of 100 and -35 give
``(12800 - 4480 + 128) >>> 8 = 33``.

Acquisition and LMS
-------------------

Two other units use the joint taps, and neither needs anything inside
``ous_jeq``. In ``ous_core`` they take their inputs in the ``READERS == 2``
branches of the generate blocks.

Acquisition combines the readers through the joint equalizer's response
at the preamble frequency, a quarter of the baud rate. It demodulates each
reader's equalizer output ahead of the look-ahead delay, with the baud
phase shifted by that reader's offset, and combines the group sums::

    H_r = (w_r[0] - w_r[-2] - w_r[2]) + j (w_r[-1] - w_r[1])
    P   = H_0 P_0 + H_1 P_1

The taps keep their format of 8 fractional bits, and the block phasor is
shifted down by 8 more than with one reader, so a unit main tap on reader
0 (``w_0[0] = 256``, all else 0) gives exactly reader 0's phasor. For the
mean of the example above, ``H_0 = H_1 = 128`` and ``P`` is the mean
phasor.

LMS adapts both equalizers from the one error ``e = y - d`` of the joint
stream, with ``d`` the ideal sample of the slicer. The error sign, the
valid bit and the slicer's slot 0 leave ``ous_tl`` in cycle ``b + 36``.
Each reader's equalizer uses that sign, inverted when its centre tap
``w_r[0]`` is negative (bit ``50r+29`` of ``zone_jeq_taps``), and the lane
and ``mu`` at which its own bank interpolated slot 0. Those come from
``itp_slot_pos`` and are delayed five cycles in the core, the three of
this unit and the two of the slicer, so that they meet the error. The
other joint taps do not enter the update, because only signs do.

Verification
------------

The unit has no testbench of its own. The top-level tests of ``ous_2r``
(``make test-top-2r``) compare the joint stream with the model, and the
checker of ``ous_tl`` sees the joint bus at its input.
