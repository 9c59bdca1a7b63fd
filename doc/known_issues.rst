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
sign-sign LMS in ous_fse           Not built. The taps stay as loaded from the
                                   zone, whatever LMS_EN says.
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

``ous_2r`` misses the same targets in bypass mode (``make targets-2r`` and
``make targets-2r-full``), in fewer sectors. In the full set its output SNR
is within 0.5 dB of its model in 1,882 of 2,000 sectors, least often in the
lowest OSR band (348 of 432), 19 sectors slip, and the RMS timing error
has a median of 0.045 T and meets 0.03 T in 142 sectors. Its loop runs on the
one-reader gains with a delay of 12 beats instead of 9, which the harness
has not retuned.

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
ous_2r under Verilator             The ous_2r testbench passes Verilator's lint
                                   but is not built or run there, so
                                   ``test-top-vlt`` and ``coverage`` measure
                                   ous_1r only, and the joint equalizer and
                                   the second bank have no coverage figure.
================================== ============================================

Weaknesses
----------

- Register values set by internal events (STATUS, SEQ_STATUS, SYNC_INDEX,
  SYNC_TIME, SECTOR_INFO, SECTOR_COUNT, NCO_STEP) and ``irq`` are compared
  by the top-level scoreboard within a window of 4 cycles, because the
  specification does not fix their timing at the ports.
- With the readback zone settings of the top-level tests the Lorentzian
  sectors rarely find the sync mark, so SYNC_FOUND is exercised by the
  tests with NRZ input.
- From a random register state in two-state simulation, outputs can hold
  their random value until the first clock edge under reset, because the
  reset already reads low at time zero and no edge triggers the
  asynchronous reset. The top-level tests check the ports from the first
  clock edge on.
- The fakeregfile macro of the output FIFO is taken as active-high write
  and read enables with a write mask of ones. The platform has no matching
  simulation model, so the mapping has not been simulated.
- A beat dropped only because a close was pending does not drop the rest
  of its sector, so such a sector can have a hole in the middle. It is
  marked bad.
- The ous_2r target harness writes the channel's reader offsets into the
  zone exactly and designs the joint taps from the known reader amplitudes.
  Nothing in the block estimates them, so the figures assume software
  that knows both.
