Known issues
============

Each line is a feature not built yet, a missed target, a failing or
skipped check, or a weakness found by a probe or by reasoning, with its
reason.

Features not built
------------------

================================== ============================================
item                               reason and state
================================== ============================================
acquisition unit (ous_acq)         Not built. Zones run in acquisition-bypass
                                   mode, where the loop closes from the zone
                                   step at a programmed baud with no jump. The
                                   rules the other units depend on are in the
                                   datapath specification.
ous_2r (second reader, joint       Not built. Its ports and zone fields are
equalizer, reader offsets)         specified, and ous_itp already builds two
                                   interpolator banks, but the offsets are not
                                   applied.
================================== ============================================

Missed targets
--------------

The figures are on the results page, each with the make target that
measured it. In acquisition-bypass mode at 16 dB input SNR the tracking
RMS timing error, the cycle slips, the output SNR against the
floating-point model and the sync fractional phase miss their targets in
many sectors. The acquisition targets are not measured because acquisition
is not built. The floating-point model's own output SNR is about 8 dB at
this input SNR, so decision errors drive the Mueller-Muller detector, and
the loop gains programmed by the harness are a choice of the harness, not
part of the design.

Checks not run
--------------

================================== ============================================
check                              reason
================================== ============================================
coverage (90% of lines and         Not in CI, because the two Verilator builds
branches)                          take about 8 minutes. ``make coverage``
                                   measured 90.2% of the RTL's line points and
                                   96.7% of its branch points, with no
                                   exclusions. The cover points of the test
                                   plan are not yet tied to this figure.
make pnr, equivalence of the       Not run. Only synthesis and its timing have
routed netlist, gate-level test    been run (``make synth``).
formal proofs beyond the packer    Not written. The packer's size and drain
                                   properties are bounded at 14 and 16 cycles;
                                   order is proved for every depth.
Murphi models of the protocol      Not written. The block's main job is not a
                                   coherence or link protocol.
================================== ============================================

Weaknesses
----------

- Readback sectors of the top-level tests find the sync mark only because
  bit 0 is placed on an NCO instant, as in the target harness. Without
  acquisition, a sector started at a random phase can leave the loop near
  half a baud for hundreds of bauds.
- At 16 dB input SNR the loop slips in bypass mode, so the output SNR that
  ``lms_pw50`` measures on the written bits falls within a sector with
  fixed taps and with LMS alike. The test therefore compares the two runs
  of the same sector rather than an absolute figure.
- The runs from a random register state hold the reset released for two
  clock edges before the falling edge, so that the synchronized reset sees
  an edge. With the edge at time 0, one seed kept PREADY high from the edge
  to the first clock, as the simulator clears a flop whose asynchronous
  reset never changed only on a clock edge.
- The fakeregfile macro of the output FIFO is taken as active-high write
  and read enables with a write mask of ones. The platform has no matching
  simulation model, so the mapping has not been simulated.
