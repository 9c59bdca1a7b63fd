Known issues
============

Each line is a feature not built yet, a missed target, a failing or
skipped check, or a weakness found by a probe or by reasoning, with its
reason.

Every feature is built.

Missed targets
--------------

Every requirement target is missed at 16 dB input SNR with acquisition in
front. The best figure below is from ``make targets-full`` (2,000
sectors, ``ous_1r``) unless it names another target, and the results page
has the rest. Every figure was measured on the current design and NCO,
which places every adjustment within its beat, with the harness's monic
target. The block and its Python copy agree bit for bit in every sector
of both tops, so none of these is a datapath fault.

============================ =============================== ==============================================
target                       best figure                     reason
============================ =============================== ==============================================
acquisition phase error,     55.4 % of sectors (1,107),      The Cramer-Rao bound over the longest window
4 % of T at baud 120 in      median 0.035 T. ``ous_2r``      allowed is 0.042 to 0.056 T at baud 120 (one
99 % of sectors              meets it in 64.9 % (1,297,      standard deviation), 2.7 to 3.6 times what
                             ``make targets-2r-full          99 % of sectors need.
                             TGT2_BYPASS=0``).
acquisition frequency error, 10.8 % of sectors (215),        The Cramer-Rao bound is 583 to 787 ppm, 15 to
100 ppm at baud 120 in 99 %  median 517 ppm. ``ous_2r``      20 times what 99 % of sectors need. The
of sectors                   meets it in 12.6 % (252).       estimate is close to the bound.
tracking RMS timing error,   1 of 2,000 sectors; median      Decision errors, and the loop itself. At 22 dB
0.03 T                       0.056 T without a slip.         input SNR the median is 0.028 T (``make
                             ``ous_2r`` meets it in 140,     study-ppm``, earlier target). With the written
                             median 0.041 T without a slip.  bits as decisions it is still 0.042 T, met
                                                             in 30 sectors (``make study-slips
                                                             SLIP_SECTORS=2000``). A wider data gear is
                                                             unstable over the loop's 9 beats and a
                                                             narrower one falls behind the speed
                                                             modulation (``make study-loop
                                                             LOOP_SWEEP=aided LOOP_AIDED=1``, earlier
                                                             NCO).
no cycle slips               1,925 of 2,000 sectors without  Decision errors. At the true instants the
                             a slip (246 slips in 75).       slicer errs on 1.4, 3.2 and 8.1 % of the
                             ``ous_2r`` has 1,986.           bits at PW50/T 1.6, 2.0 and 2.6, where an
                                                             ideal MMSE-DFE would err on 0.7, 1.2 and
                                                             2.9 % and the matched-filter bound allows
                                                             0.4, 0.6 and 1.1 % (``make study-bounds``).
                                                             63 of the 75 slipping sectors lie above
                                                             PW50/T 2.27. With the written bits as
                                                             decisions no sector slips (``make
                                                             study-slips SLIP_SECTORS=2000``). The
                                                             earlier target with a DC null slipped in
                                                             529 sectors (``make targets-full
                                                             TGT_DESIGN=whole``).
output SNR within 0.5 dB of  1,870 of 2,000 sectors; median  Slipping sectors, and about 0.2 dB of
the model                    loss 0.17 dB without a slip.    interpolator error at OSR 1.25.
                             ``ous_2r`` has 1,960.
sync index exact             1,968 of 2,000 sectors.         Slips and timing error ahead of the mark.
                             ``ous_2r`` has 1,990.
sync fractional phase within 690 of 2,000 sectors, median    The timing error at the mark.
1/32 T                       0.046 T. ``ous_2r`` has 892,
                             median 0.036 T.
============================ =============================== ==============================================

``ous_2r`` misses the same targets on the full set with acquisition in
front, LMS off and its own loop gains and window (``make targets-2r-full
TGT2_BYPASS=0``, 2,000 sectors, monic target), with the figures above. It
slips in 14 sectors against 75 for ``ous_1r``, and the block's mean gain
over reader 0 alone is 1.86 dB (model 1.61 dB). No sector failed
acquisition, and with the harness's corrected window rule every sector's
new timing served its first baud between baud 101 and baud 119. In 52
sectors, all with the 96-baud window, the NCO at baud 120 is more than
0.02 T from where the jump was aimed, which has not been traced.

The soft detector misses its throughput and latency requirements under
back-to-back input. Sectors of two windows or more stall the input at most
lengths below 4,096 bauds, and no latency bound is given for back-to-back
sectors. The largest latency measured, in 40 seeds of 40 back-to-back
sectors of random length, is 225 cycles against the 200 required (``make
test-det-known``, run ``latency`` seed 36). Making the output path take an
order entry every cycle did not change these figures, and preferring idle
engines at dispatch helped some lengths and hurt others, so it was not
kept. The runs ``throughput``,
``latency``, ``dd3_short_switch`` and ``rate_sweep`` of ``make test-det``
fail for this and run in ``make test-det-known``, outside CI. The
detector's datapath specification (Latency and throughput) gives the
figures and the known cause.

Checks not run
--------------

================================== ============================================
check                              reason
================================== ============================================
gate-level test of a routed        ``make gate`` runs the synthesized netlists
netlist                            of both tops, with zero delays and no
                                   timing checks. The routed netlists are
                                   proved equal to the RTL by ``make pnr`` but
                                   not simulated.
bounded proofs                     The packer's size and drain tasks of
                                   ``make formal`` are bounded at 14 and 16
                                   cycles. Every other proof there holds for
                                   every depth.
planted faults of the proofs in     ``make formal-twins`` runs the planted
CI                                 faults against the proofs and their bound
                                   checkers outside CI, because it builds a
                                   copy of the repository for each fault and
                                   takes about 5 minutes.
pulses in the routed-netlist       ``make pnr`` proves each routed netlist
proof                              equal to its RTL with the checker's control
                                   rule off, so the proof does not look for
                                   glitches on the clock and reset nets. With
                                   the rule on, the checker gave no answer on
                                   the earlier synchronizer, whose registers
                                   were cleared from ``rst_n``. It has not
                                   been run with the rule on since the
                                   synchronizer samples ``rst_n`` on both
                                   edges.
Murphi models of the protocol      Not written. The block's main job is not a
                                   coherence or link protocol.
================================== ============================================

Weaknesses
----------

- Hold has a clock uncertainty of 20 ps for skew and extraction error,
  without the jitter share that setup keeps. The 20 ps is an allowance,
  because the margin that skew and extraction error need at the fast
  corner has not been measured. With it the layouts of ``make pnr`` carry
  7,450 (``ous_1r``) and 16,345 (``ous_2r``) hold buffers and keep +7.9
  and +8.3 ps of hold slack at the fast corner.
- No top-level test writes the zone table of a zone while a sector of
  that zone runs, so ``a_sector_bank`` of ``ous_ctl_stage_chk`` cannot fail
  there. With bus writes planted to go to the live bank, every run of
  ``make test-top`` fails through other checks, but not through that
  assertion. Only ``make twin-ctl``, which drives ``ous_ctl`` alone with
  random pins, shows the fault to it. A top-level test that rewrites the
  shadow bank of the running zone in mid-sector would close the gap.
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
- The runs from a random register state keep ``rst_n`` high for one
  rising edge before its first fall, so the synchronizer leaves its random
  state before the logic enters reset. No test holds ``rst_n`` low from
  time 0, and the port outputs before the logic first enters reset, which
  the specification leaves unknown, are not checked.
- An APB access that waits through a reset is checked to complete with
  the registers' reset values (``reset_mid``, ``reset_pulse``), but the
  models accept any number of wait cycles after reset for it, so the cycle
  in which it completes is not checked.
- No test writes a zone-table or profile-table word at the edge where the
  logic enters reset, so the rule that the RAM keeps such a write is not
  checked.
- The macro models in dv/macro are written from our reading of the
  platform's views. The platform's Verilog view of
  ``fakeregfile_64x64`` has the pins of a one-port RAM, not those of its
  LEF and Liberty views, and the Verilog views of both macros OR the write
  data into the word. Our models use the LEF and Liberty pins and write the
  word. No view gives the sense of ``wmask_in``, and the models take a 1 as
  writing its bit. If the macro took a 0 as writing, the wrapper's mask of
  ones would write nothing.
- The wrappers' flop arrays and the macros differ in two ways that no user
  of the wrappers depends on today. With its enable low, a flop array holds
  its last read, and a macro's output is unknown. A read of the word being
  written in the same cycle returns the old word from the flop array and is
  unknown on ``fakeregfile_64x64``. The FIFO ties its read enable high and
  takes such a word from its bypass register, and ``ous_ctl`` reads the
  zone table only in the cycle after an enabled one. The macro runs pass
  with these unknowns in the models.
- On clean preambles acquisition still leaves up to 0.025 T and 163 ppm
  (``make study-bias``, nine sectors). The largest part is the 6-bit ADC's
  rounding of a noiseless, periodic preamble, which 16 dB of noise dithers
  to at most 0.0006 T and 9 ppm in the mean. REF taken from the target
  (up to 0.011 T) and the demodulator's half-step offset (0.0085 T at OSR
  2.00) were two more causes, and the harness now programs both away
  through REF. What stays in noisy sectors is the block edges, up to
  0.0032 T and 57 ppm at OSR 3.33 where a block holds a fractional number
  of samples. It follows the random phase of bit 0, so REF cannot take it
  out, and removing it needs blocks weighted at their edges in the
  datapath.
- The demodulator's table is read at the middle of each 1/64-baud step
  while the angle is truncated, so at OSRs where the positions fall on
  step boundaries (2.00 exactly) the phase is off by half a step. The
  harness compensates it in REF from RSTEP and the window. Rounding the
  angle and reading a 65-entry table at whole steps would remove the need,
  but the datapath specification, the RTL and the SV model have not been
  changed.
- The transparent zones of the top-level acquisition tests take REF from
  their target, because their synthetic preambles have no channel response
  to compute it from. Readback zones take it from the equalized preamble,
  as the datapath specification gives it.
- The acquisition unit adds about 35,000 cells, and ``ous_1r`` has
  120,380 cells after synthesis (``make synth``) against the rough 50,000
  of the architecture. The lane positions, the lag history and the beat line are
  the largest register groups.
- The acquisition unit reads its zone fields in cycles s+6 to s+22 of a
  sector and relies on the capture lock of ``ous_ctl`` to keep them
  steady. A bench that drives the unit alone must hold them over that
  span.
- The hand-off of two readers comes a beat after the window, and a jump
  that skips a baud serves one baud past the hand-off beat's nominal
  count. The harness therefore shortens the window to 96 bauds wherever
  that count would reach the deadline of 120 with 112 bauds, which is 450
  of the 2,000 zones of the full set, OSR 1.25 included, and none above
  OSR 2.22. Those zones have the wider acquisition bounds of a 96-baud
  window.
- The target harness finds the moved instant of a hand-off beat in the
  RTL's record from the stamps alone, where it lies a step plus the jump
  after the instant before it. A jump within 2/64 sample of zero cannot be
  told from a regular step, and such a hand-off is counted one baud late.
  The Python copy knows the instant, but the report does not compare the
  two.
- The ous_2r target harness writes the channel's reader offsets into the
  zone exactly and designs the joint taps from the known reader amplitudes.
  Nothing in the block estimates them, so the figures assume software
  that knows both.
- The register timing table of the interface specification gives the
  offsets of ``ous_1r`` only, while ``ous_2r`` passes the joint
  equalizer's 3 cycles more on the way to the packer (CR-8). This is not
  yet written.
- The top-level testbench still designs its zones with the earlier DC-null
  target (``dv/tb/ous_eq_design.svh``), while the target harness and the
  datapath specification's guidance take the monic target. Its tests check
  the datapath against the bit-true model, so they hold with either, and
  the bench was left as it is to keep the mutants' killing runs unchanged.

Soft detector
-------------

- ``make targets-det-full`` (2,000 sectors of 4,128 bauds at each of
  PW50/T 1.6, 2.0 and 2.6 through the RTL against the bit-true model) has
  not been run. The RTL matches the bit-true model in every sector of the
  runs that were made: 306 sectors of ``make targets-det
  DET_SHORT_SECTORS=300 DET_SHORT_BAUDS=4128 DET_SEED=7``, the 15 of the
  CI set, and the 1,000 of the chained run (``make test-chain-full``).
  The bit error rate figures are of the Python bit-true model.
- Four mutant rows are waived as equivalent at the ports without a proof,
  two in each table, the most a table may hold: front-end rows 9 and 24
  and detector rows 4 and 21. Port traces of the original and of each
  mutant agree over every run of their suites and of the reset tests
  written to look for a difference, but a difference in an input sequence
  that no run makes is not excluded. A proof of row 4 at the engine's ports
  has to show that the ACS metrics, which have no reset, are cleared
  before use, and it had not closed. Row 21 can be seen at the output
  unit's own ports, for an end entry with a tail and no window before it,
  which the input unit never sends.
- Front-end row 29 and detector row 8, two generate loops made to run no
  iteration, do not build, so they are not in their tables. Their loops
  are still in the design.
- The detector's bit error rates and word lengths were measured on zones
  whose target has a DC null (the front end's earlier design), which the
  detector's channel keeps. The front end's harness now takes the monic
  target for its slicer, whose residue beyond three taps is larger (its
  noiseless stream departs from the target by up to 33 codes at PW50/T 2.6,
  against 14 at 1.6); the detector has not been measured on it.
- ``ous_det_fifo`` is the design of the packer's ``ous_pck_fifo`` (a RAM
  whose read register is the head, with a bypass register) with one data
  field instead of two. One module should serve both; the packer was left
  as it is because the front end's release checks ran on it.
- The detector has not been laid out; its synthesis meets 3.0 ns with
  +4 ps (``make synth-det``). The timing of its reset's assertion to its
  output ports, which layout checks for the front end, has therefore not
  been measured.
- Under Verilator (``make test-det-verilator``, outside CI) the detector's
  runs stop at a profile copy on assertions of the control unit's checker
  (``a_data_from_copy``, and ``a_load_free`` in ``reset_pulse``,
  ``reset_mid`` and ``random_init``), which pass in the simulator. It is
  taken for a Verilator fault on the checker's generate-local slice, which
  has not been shown, and the detector's coverage is not measured.
- At the top level only sectors sent alone are timed (the ``alone`` run).
  A one-line fault of the read wait before the next backward pass, or of
  the output buffer's room, moves output beats only when two short
  sectors of one engine follow each other closely, as seven back-to-back
  sectors of 16, 1, 1, 1, 1, 1 and 16 bauds do, and no top-level run
  checks the cycles of such traffic. The engine bench's schedule model
  (``make test-det-eng``) times every pass of every window in its random
  traffic and fails on each of these faults.
