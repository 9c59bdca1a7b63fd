Slicer, timing loop and sync mark
=================================

``ous_tl`` turns the interpolated slots of each NCO beat into decisions and
stream samples, and closes the timing loop with a Mueller-Muller detector and
a PI loop filter. ``ous_sm`` watches the decisions for the sync mark and
delays the stream bus until its verdict is ready. Both units are fixed
pipelines: a beat moves one stage every cycle and nothing stalls. The number
formats are those of the datapath specification, and this note covers how
the units meet them in time.

Pipeline
--------

The slots of NCO beat ``t`` arrive on ``itp_*`` in cycle ``t+31``. The table
shows where the beat is in each later cycle.

======== ================================== =================================
cycle    ``ous_tl``                         ``ous_sm``
======== ================================== =================================
t+31     capture on the start beat, four
         compares per slot, stream sample,
         gear, detector samples and enables
t+32     decision chain, signed sample
         sums (first half), gear shifts
t+33     signed sample sums (second half),  history, distances, window
         tap products                       (decisions on ``tl_*``)
t+34     final add, clamp, loop filter      first match, verdict, stamp
t+35     result on ``tl_loop_*``            stream bus and verdict on
                                            ``sm_*``
t+36     the NCO uses the result
======== ================================== =================================

So the path from interpolator output back to the NCO is five cycles: two
for the slicer, one each for the detector and the loop filter, and the NCO
input register. The detector starts beside the slicer and ends inside the
loop-filter stage, but its work still adds up to one stage.

In ``ous_2r`` the joint equalizer stands between the interpolator and
``ous_tl`` and takes three cycles, so the slots of beat ``t`` reach
``ous_tl`` in cycle ``t+34``, every row of the table moves three cycles
later, and the NCO uses the result in cycle ``t+39``. The path from
interpolator output to the NCO is then eight cycles, and NCO to NCO twelve.
``ous_tl`` itself is the same in both tops.

Slicer
------

The decision of baud ``k`` depends on the two before it through the
threshold ``g1*a(k-1) + g2*a(k-2)``, and a beat holds up to seven bauds, so
resolving them one after another with a compare each would not fit in a
cycle. We compare every slot with all four thresholds in stage 1. Stage 2
then only has to pick, slot by slot, the compare that matches the two
decisions before it, which is a chain of seven four-way selects. The last
two decisions of a beat (three, for the detector) are kept and feed the
chain of the next beat, so the recurrence closes within stage 2. On a start
beat the chain starts from ``a(-1) = a(-2) = -1`` instead.

The compare is ``z >= th``, so a tie decides +1. For example, with the
target (64, 32, -16) the first baud of a sector sees the threshold
``-32 + 16 = -16``, and ``z = -16`` gives a tentative bit of 1.

The stream sample ``sat_8(round_2(z))`` is formed in stage 1 as
``(z >>> 2) + z[1]``. Only the top code 511 rounds to +128, so the clamp has
one case. Slots at or above the slot count carry zero samples and bits.

Detector
--------

Writing out ``d`` turns the pair term into six products of a target tap, a
sample and a decision:

.. code-block:: text

   e_k = g0 (a(k-1) z_k - a(k) z_(k-1))
       + g1 (a(k-2) z_k - a(k-1) z_(k-1))
       + g2 (a(k-3) z_k - a(k-2) z_(k-1))

Summed over the beat, the sum regroups by tap as ``g0*S0 + g1*S1 + g2*S2``,
where each ``S_i`` adds up to 14 samples, each with the sign of one
decision. The regrouping is exact, so the result is the same integer as the
sum of the ``e_k``. It needs three multiplies a beat instead of 21, and it
keeps the decisions away from any multiplier.

Stage 1 registers each sample, its negation, and the pair enables, which
depend only on the slot count, the start flag and the epochs. Once the chain
settles in stage 2, each term is a select between a sample and its negation,
and the 14 terms of each ``S_i`` enter a carry-save tree. Stage 3 finishes
the three trees, adds each ``S_i`` (15 bits), and multiplies by the taps in
one carry-save tree of 30 partial products. The sign bit of each tap weighs
``-2^9``, so its row is inverted and the missing ones are added as one more
operand. The final 26-bit add, the shift by 6 and the clamp to 16 bits open
the loop-filter stage. That add is a Kogge-Stone adder (``ous_prefix_add``,
the one acquisition uses), because synthesis builds a plain ``+`` as a
ripple chain that leaves too little of the stage for the clamps and the
shifter. The sum needs 26 bits, because ``|S_i|`` is at most
``14 * 512 = 7168`` and three products of at most ``512 * 7168`` stay below
``2^24``.

The first pair of a beat reaches back to the last baud of the previous
beat, whose sample and epoch are kept in stage 1. The pair counts only when
a baud has gone by since the start beat, the beat is not itself a start
beat, and the epochs match. So the first baud of a sector and the first
baud after a zero-phase start contribute 0.

Loop filter
-----------

The gear comes from the beat's first baud index, compared in stage 1 with
the boundaries of the GEAR word. The ``kp`` and ``ki`` shifts of that gear
are picked in stage 2 and travel with the beat. We cannot read them from
the capture register in stage 4, because a start beat that follows an end
beat by one cycle has already replaced it by then.

Stage 4 shifts the detector sum (``A`` from ``sum * 2^16``, ``dS`` from
``sum * 2^6``) with a barrel shifter and clamps it. ``tl_loop_valid`` is set
only for a beat that was tracking and had no hold, and for any other beat
``A`` and ``dS`` are forced to 0. The epoch always goes out with the result,
and the NCO drops a result whose epoch is no longer current.

Timing
------

Each stage is sized for 3.0 ns at the slow corner:

===== ================================================================
stage work on the longest path
===== ================================================================
1     select of the captured or incoming target, threshold add, compare
2     seven four-way selects, then a sample select and three carry-save
      levels
3     three carry-save levels, a 15-bit add, partial products and eight
      carry-save levels
4     26-bit prefix add, clamp, five-level shifter and clamp
===== ================================================================

The chain in stage 2 is the recurrence, and it is also the longest part of
that stage, because every decision steers six terms of the detector.
Synthesis of ``ous_tl`` alone at the slow corner meets the 3.0 ns
clock, but the layout has not been run yet.

Sync-mark detector
------------------

The history register shifts in the tentative bit of each baud and is
cleared by the start beat. In stage 1, the 32 bits that end at slot ``k``
are taken from the register and the bits of slots 0 to ``k``, so all seven
positions of a beat are checked at once. Each position gets a popcount tree
of ``history XOR pattern`` and a compare with the tolerance. Stage 1 also
decides which slots lie in the window and whether the window has closed.

The window is ``[start, start + length)`` in baud index. It closes on the
first active beat whose bauds reach ``start + length``, that is, when
``bidx + n >= start + length``. An empty window therefore closes as soon as
the bauds reach ``start``. A slot's baud index wraps at 16 bits, as the
stamp does, but the window end and ``bidx + n`` are kept 17 bits wide, so a
window that runs past index 65535 is never closed by the wrap.

Stage 2 picks the first slot that is in the window and within tolerance,
and keeps two flags per sector, found and missed. The outcomes are:

=========================================== ===============================
case                                        outcome
=========================================== ===============================
a slot in the window is within tolerance    ``sm_found`` with the stamp of
                                            the first such slot
window closes with no mark                  ``sm_miss`` on that beat
sector ends with no mark and no miss yet    ``sm_miss`` on the end beat
end beat                                    ``sm_sync_found`` and
                                            ``sm_sync_miss`` give the
                                            sector's verdict
sync disabled, or a zone-error sector       no pulse and no verdict
=========================================== ===============================

A found slot in the same beat as the close wins, so a sector never has both.
The stamp is the slot's baud index (16 bits, wrapping) and its timestamp
``(sidx + lane) * 64 + mu``. For example, with the window at 40 and length
10 and four bauds a beat, a mark that ends on baud 49 is found in beat 12,
and one that ends on baud 50 gives a miss in beat 12.

The stream bus goes through both stages unchanged, so it leaves with the
verdict exactly two cycles after it came in.

Capture
-------

Each unit captures its own fields when a start beat without zone error
reaches it (``ous_tl`` in cycle ``t+31``, ``ous_sm`` in ``t+33``), and the
start beat itself already uses the incoming fields. ``ous_tl`` captures
TARGET, LOOP_GAIN and GEAR, and ``ous_sm`` the three sync registers. A
zone-error beat changes no state in either unit.

Assertions
----------

The bound checkers ``ous_tl_chk`` and ``ous_sm_chk`` hold these properties:

=================== ======================================================
checker             property
=================== ======================================================
``ous_tl_chk``      ``tl_loop_valid`` equals tracking without hold, four
                    cycles earlier, and a result that is not valid is zero
``ous_tl_chk``      the loop epoch is that of the beat, and decisions
                    leave two cycles after the slots
``ous_tl_chk``      unused slots are zero
``ous_tl_chk``      the gear index only rises within a sector while the
                    baud index has not wrapped
``ous_sm_chk``      the stream bus is delayed by exactly two cycles
``ous_sm_chk``      at most one found or one miss per sector, never both,
                    and the end-beat verdict agrees with the pulses
``ous_sm_chk``      the verdict appears only on an end beat, and never on
                    a zone-error beat
``ous_sm_chk``      baud timestamps rise strictly within a sector, modulo
                    ``2^22``
=================== ======================================================
