Known issues
============

Each line is a feature not built yet, a missed target, a failing or
skipped check, or a weakness found by a probe or by reasoning, with its
reason.

Features not fully verified
---------------------------

Every feature is built.

================================== ============================================
item                               reason and state
================================== ============================================
acquisition and LMS on ous_2r      The Python datapath copy follows the
                                   datapath specification's two-reader rules
                                   (each reader demodulated at its own offset,
                                   the phasors combined through the joint
                                   taps, both equalizers adapting from the
                                   joint output's error at their own reader's
                                   instant), and ``make targets-2r-acq`` (in
                                   CI) matches the block bit for bit in all 12
                                   sectors. The SV model follows the same
                                   rules, but no top-level test of ous_2r runs
                                   acquisition or sets LMS_EN, so the SV side
                                   of those paths is not run against the RTL.
================================== ============================================

Missed targets
--------------

Every requirement target is missed at 16 dB input SNR with acquisition in
front. The best figure below is from ``make targets-full`` (2,000
sectors) unless it names another target, and the results page has the
rest. The block and its Python copy agree bit for bit in every sector of
``ous_1r``, so none of these is a datapath fault.

============================ =============================== ==============================================
target                       best figure                     reason
============================ =============================== ==============================================
acquisition phase error,     55.8 % of sectors (1,115),      The Cramer-Rao bound over the longest window
4 % of T at baud 120 in      median 0.035 T. The first       allowed is 0.042 to 0.056 T at baud 120 (one
99 % of sectors              attempt, a 96-baud window       standard deviation), 2.7 to 3.6 times what
                             (``make targets                 99 % of sectors need. Some jumps also wait
                             TGT_ACQ=8,96,3``), met 52 %     in the NCO's carry (see the weaknesses).
                             of 48 sectors.
acquisition frequency error, 11.5 % of sectors (230),        The Cramer-Rao bound is 583 to 787 ppm, 15 to
100 ppm at baud 120 in 99 %  median 493 ppm. The first       20 times what 99 % of sectors need. The
of sectors                   attempt met 6 % of 48 sectors.  estimate is close to the bound.
tracking RMS timing error,   2 of 2,000 sectors; median      Tentative decisions at a model output SNR of
0.03 T                       0.061 T without a slip          about 8 dB. At 22 dB input SNR the median is
                                                             0.028 T (``make study-ppm``). A narrower
                                                             tracking gear is worse (``make study-loop
                                                             LOOP_SWEEP=narrow``).
no cycle slips               1,453 of 2,000 sectors without  As above, the detector loses its gain when
                             a slip                          the decisions fail.
output SNR within 0.5 dB of  1,254 of 2,000 sectors; median  Slipping sectors, and about 0.2 dB of
the model                    loss 0.25 dB without a slip     interpolator error at OSR 1.25.
sync index exact             1,789 of 2,000 sectors          Slips and timing error ahead of the mark.
sync fractional phase within 612 of 2,000 sectors, median    The timing error at the mark.
1/32 T                       0.051 T
============================ =============================== ==============================================

``ous_2r`` misses the tracking, output SNR and sync targets too, measured
in acquisition bypass from a random start phase (``make targets-2r-full``,
2,000 sectors): output SNR within 0.5 dB in 1,194 sectors, slips in 237,
sync index exact in 1,603, tracking RMS met in 87. Its loop runs on the
one-reader gains with a delay of 12 beats instead of 9, which the harness
has not retuned, and its acquisition targets are not measured.

Checks not run
--------------

================================== ============================================
check                              reason
================================== ============================================
cover points of the test plan      ``make coverage`` (in CI) measured 93.8% of
                                   the RTL's line points and 98.0% of its
                                   branch points on ``ous_1r``, with no
                                   exclusions, but the test plan's cover
                                   points are not tied to that figure.
gate-level test of the             Not run. The synthesized netlist has not
synthesized netlist                been through a top-level test, nor started
                                   from X to show that every control output is
                                   known when reset ends.
pulses in the routed-netlist       ``make pnr`` proves each routed netlist
proof                              equal to its RTL with the checker's control
                                   rule off, so the proof does not look for
                                   glitches on the clock and reset nets. With
                                   the rule on, the checker finds no partner of
                                   its own in the reference for the reset
                                   synchronizer's output register and gives no
                                   answer, also on the synchronizer and two
                                   registers straight from synthesis.
``make synth`` under the current   Not run again. The constraints now give the
constraints                        reset input its delays too and leave the
                                   recovery and removal of the synchronized
                                   reset out before placement, so the synthesis
                                   figures of the timing page are from the
                                   earlier constraints. The synthesis inside
                                   ``make pnr`` estimated -14 ps on ``ous_1r``
                                   and -102 ps on ``ous_2r`` (see the timing
                                   page), and both layouts meet the clock.
formal proofs beyond the packer    Not written. The packer's size and drain
                                   properties are bounded at 14 and 16 cycles;
                                   order is proved for every depth.
Murphi models of the protocol      Not written. The block's main job is not a
                                   coherence or link protocol.
ous_2r under Verilator             The ous_2r testbench passes Verilator's lint
                                   but is not built or run there, so
                                   ``test-top-vlt`` and ``coverage`` measure
                                   ous_1r only, and the joint equalizer and
                                   the second bank have no coverage figure.
================================== ============================================

Weaknesses
----------

- The 60 ps clock uncertainty of the constraints counts for hold as well
  as setup, so the layouts of ``make pnr`` carry 32,023 (``ous_1r``) and
  50,704 (``ous_2r``) hold buffers, about a fifth of their standard cells.
  The hold repair during clock tree synthesis stops at the flow's buffer
  limit, and the repair after global routing finishes the job. A smaller
  hold uncertainty of its own, without the jitter share, would save most
  of these cells. It has not been set, because the margin that skew and
  extraction error need at the fast corner has not been measured.
- The parallel-prefix adder is written out as a function in several
  modules (``ous_acq_block``, ``ous_acq_est``, ``ous_acq_cordic``,
  ``ous_tl_filter``) instead of one shared module with a width parameter.
  The copies are the same logic and are covered by their units' tests, but
  a fix to one must be made in all of them.
- Readback sectors of the top-level tests place bit 0 on an NCO instant,
  as the target harness did before it started sectors at a random phase.
  Their sync-mark counts therefore do not show how often a sector at a
  random phase finds its mark. The target harness gives that figure.
- At 16 dB input SNR the loop slips, so the output SNR that ``lms_pw50``
  measures on the written bits falls within a sector with fixed taps and
  with LMS alike. The test therefore compares the two runs of the same
  sector rather than an absolute figure. It runs its zone in acquisition
  bypass, because in acquisition mode the sector that starts from taps
  designed for PW50/T 1.6 on a 2.6 channel lost lock in both runs (tentative
  bits agreeing with the written bits in 51 % of the last 1,024, seeds 42
  and 43).
- The runs from a random register state hold the reset released for two
  clock edges before the falling edge, so that the synchronized reset sees
  an edge. With the edge at time 0, one seed kept PREADY high from the edge
  to the first clock, as the simulator clears a flop whose asynchronous
  reset never changed only on a clock edge.
- The fakeregfile macro of the output FIFO is taken as active-high write
  and read enables with a write mask of ones. The platform has no matching
  simulation model, so the mapping has not been simulated.
- ACQ_STEP, ACQ_PHASE and ACQ_MAG are compared by the top-level scoreboard
  within a window of 4 cycles, although the interface specification gives
  the cycle in which they are written. The other registers set by internal
  events are checked at their exact cycle.
- A negative phase jump at the hand-off, or any negative adjustment, that
  would put an instant before the start of its beat is held in the NCO's
  carry until the phase of a later beat leaves room for it. With a step
  close to 8/n samples for a whole n (OSR 2.00 with no offset, for
  example) the phase moves little from beat to beat, so the carry can wait
  for hundreds of bauds. A clean sector at OSR 2.00 was still 0.46 T off
  at baud 120 although the jump was aimed within 0.032 T
  (``make targets-selftest``), and 56 sectors of ``make targets-full``
  were more than 0.02 T from the aim at baud 120. This follows the
  datapath specification's clamp and carry rule, which lets no instant
  fall before the start of its beat. Removing the limit needs an NCO that
  can place an instant in the previous beat's last lane, which the
  interpolator windows do not reach today.
- On clean preambles acquisition leaves up to about 0.03 T and 100 ppm
  (``make targets-selftest``), a good part of both targets before any
  noise. On the three clean sectors of the self-test, at OSR 1.25, 2.00
  and 3.33, the jump was aimed 0.012, 0.032 and 0.006 T from the true
  instant. The cause has not been traced. The harness takes the reference
  phase from the target, as the datapath specification gives it.
- The acquisition unit adds about 35,000 cells (``make synth``), so
  ``ous_1r`` is near 100,000 cells against the rough 50,000 of the
  architecture. The lane positions, the lag history and the beat line are
  the largest register groups.
- The acquisition unit reads its zone fields in cycles s+6 to s+22 of a
  sector and relies on the capture lock of ``ous_ctl`` to keep them
  steady. A bench that drives the unit alone must hold them over that
  span.
- With the harness's acquisition window of 112 bauds and its deadline at
  baud 120, the hand-off of two readers, a beat after the window, falls
  past the deadline at OSR 1.25 in the Python model (sector 6 of ``make
  targets-selftest``). An ous_2r run in acquisition mode needs a shorter
  window at that rate.
- The ous_2r target harness writes the channel's reader offsets into the
  zone exactly and designs the joint taps from the known reader amplitudes.
  Nothing in the block estimates them, so the figures assume software
  that knows both.
