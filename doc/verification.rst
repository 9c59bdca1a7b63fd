Verification
============

The block is verified against one transaction-level reference model that
was written from the specification without reading the RTL. Where the model
and the RTL disagreed, the specification decided which one was changed, and
the specification was settled first where it was silent. Expected values
come only from the models, never from the design.

Environment
-----------

The top-level testbench (dv/tb) is class-based, constrained-random
SystemVerilog. It runs in the simulator and compiles under Verilator 5,
which measures line coverage. It contains:

- interfaces and drivers for the ADC beat, the read gate and zone select,
  APB (with the slave's wait states) and an AXI4-Stream sink with random
  and long backpressure;
- a channel class that builds Lorentzian readback with real arithmetic
  (PW50/T, jitter, noise at a given peak SNR, frequency offset, clock
  offset, speed modulation, asperities and dropouts), for one reader or
  two (below);
- the datapath model (dv/tb/model), cycle-stepped and bit-exact from the
  ADC beat to the bus that enters the packer, with every loop latency and
  the sign-sign LMS of the equalizer;
- a control and packer model (register file, two-bank zone table, staging
  copy timing, read-gate sequencer, status and interrupt, tap snapshot,
  packer and FIFO with drops and pending closes) driven by the observed
  TREADY handshakes. Every register read is compared with the value of its
  own cycle, with each internal event applied from the cycle that the
  interface specification gives (Register timing);
- an equalizer design class that computes the taps, target and loop shifts
  of a readback zone exactly as the target harness does (the MMSE design of
  dv/model, same delays and rounding), so that readback zones fit the
  channel's PW50 and rate;
- a scoreboard that compares every stream beat (TDATA, TUSER, TKEEP, TLAST),
  every register read and PSLVERR, and status and ``irq``;
- a cycle watchdog that fails a test that hangs.

A NumPy floating-point model (dv/model) with ideal band-limited
interpolation at the true bit instants replays dumped stimuli for the
requirement targets. The target bench (dv/tb/targets) runs seeded channel
sectors through ``ous_1r`` with acquisition in front, each from a reset and
at a random phase, and dumps the ADC beats, the stream, the registers and
the instant of every baud, which a monitor bound to ``ous_itp`` records.
With ``OUS_TB_2R`` defined it runs the same sectors through ``ous_2r``
with a second reader, in acquisition bypass. A bit-true Python copy of the
datapath and acquisition formats, written from the datapath specification,
replays every dump, and any difference from the block fails the target.
Its results are on the results page.

The same testbench builds ``ous_2r`` when ``OUS_TB_2R`` is defined
(``dv/tb/tb_2r.f``). The ADC driver then drives ``adc1_data`` too, the
datapath model runs a front end and an equalizer per reader, the two
interpolator banks with their offsets and the joint equalizer, and the
register model reads a reader count of 2. The second reader copies the
first unless a test queues beats of its own or the channel builds two
readers. In the channel each reader sees the track delayed by its own
offset (in samples) and scaled by its own amplitude, with noise from a
generator of its own, so the first reader's samples do not change when a
second is added. Asperities hit the reader or readers a test names, and
dropouts, being on the medium, hit both. Zones written by the ous_1r tests
take the rounded mean of both readers on ``ous_2r`` (joint centre taps of
128 each), which gives back the first reader's samples exactly when the
second copies it, so every ous_1r test checks both banks on ``ous_2r``.
The datapath model also runs acquisition and LMS with two readers, but no
test checks them on ``ous_2r`` yet, so its readback zones stay in
acquisition bypass with LMS off.

Bound checkers (dv/sva) carry the invariants as concurrent assertions:
one slot per NCO instant, phase continuity except at an epoch change, the
step frozen under hold, strictly increasing timestamps, AXI4-Stream and APB
rules, FIFO never written full or read empty, TLAST count against closes,
at most one sync verdict per sector, in the equalizer the taps frozen 33
cycles after a beat with hold and still while LMS_EN is clear, and on
``ous_2r`` the joint equalizer bus three cycles behind the slots with every
joint sample recomputed from the taps.

Each run starts with the reset released and asserts it by an edge after
two clock edges, with the checkers off until then. From a random register
state the synchronized reset may start low, and a fall of ``rst_n`` at time
0 then gives it no edge. From the edge on, TVALID, TLAST, PREADY, PSLVERR
and ``irq`` are checked every 0.1 ns until ``rst_n`` rises, and then at
every clock while the logic is in reset.

Readback sectors place the ideal instant of bit 0 (its cell boundary plus
the equalizer delay) on an NCO instant, which the datapath model predicts
from the NCO state on idle beats. This stands in for the zero-phase start,
so that the Mueller-Muller loop does not hang
near half a baud. Each run prints how many readback sectors found the
sync mark.

Acquisition adds its own. On the NCO (ous_itp_chk) the phase moves only by
a loop result or, on the hand-off beat, by the jump, the step changes only
on a start beat, the hand-off beat and a loop update (never under hold,
apart from the start beat's zone load), the hand-off loads the estimate,
the epoch steps once on a start beat and once after the hand-off, and the
start phase handed to acquisition is that of the start beat. On ous_acq
(ous_acq_chk) every sector is released at most once, a hand-off is never a
failure and never falls on a start, hold or bypass beat, the readback is
written exactly with each decision, and an open sector that reaches its end
beat unreleased fails there.

Test suites
-----------

==================== ============================== =================================================
make target          what runs                      checks
==================== ============================== =================================================
``test-top``         46 top-level runs of ous_1r    every stream beat, register read and status bit
                     on fixed seeds, two of them    against the models, with the bound checkers on
                     from a random register state
``test-top-vlt``     the same runs under Verilator  as above, with coverage
``test-top-2r-vlt``  the runs of ``test-top-2r``    as above
                     under Verilator, and eleven
                     more (see Coverage)
``coverage``         both of the above, then a      at least 90% of the RTL's line and branch
                     summary of their coverage      points on each top, and every cover point of
                                                    the test plan (see Coverage)
``test-itp``         16 unit runs of ous_itp        every slot, lane, mu, index, epoch, P, C and S
                                                    against an independent model
``test-pck``         22 unit runs of ous_pck        every stream beat and event against an
                                                    independent model
``test-top-2r``      18 top-level runs of ous_2r:   as ``test-top``, on the two-reader model
                     its own tests, eleven ous_1r
                     tests and one run from a
                     random register state
``test-top-2r-full`` 36 runs of ous_2r, every       as above (not in CI)
                     ous_1r test among them
``test-acq``         17 unit runs of ous_acq, one   every decision, jump, step estimate, failure,
                     from a random register state   readback and bad flag against the acquisition
                                                    model
``test-model``       the datapath model self-test   properties that follow from the specification,
                                                    acquisition against real arithmetic, reader
                                                    offsets and the joint equalizer included
``formal-pck``       the packer proof at 4 lanes    order (unbounded), frame, size and drain
                                                    (bounded, see the packer note)
``targets``          48 seeded sectors with         samples, decisions, baud instants and the
                     acquisition in front           acquisition registers bit-exact against the
                                                    Python datapath; requirement targets against
                                                    the float model and the channel's instants
                                                    (misses listed and counted, not failed)
``targets-lms``      the 48 sectors with LMS on     as ``targets``, against the Python datapath
                     (step shift 3, not in CI)      with its LMS
``targets-2r``       12 seeded two-reader sectors   as ``targets``, with the gain of two readers
                     through ous_2r in acquisition  over one
                     bypass
``targets-2r-acq``   the 12 two-reader sectors with as ``targets-2r``, against the Python datapath
                     acquisition and LMS on         with two-reader acquisition and LMS
``targets-selftest`` the harness self-test          channel, noise, interpolator, estimators, the
                                                    Cramer-Rao bound, the second reader and the
                                                    two-reader model
``mutants``          one-line RTL faults            each must make its test fail
==================== ============================== =================================================

Top-level tests
---------------

============== ===================================================================
test           case
============== ===================================================================
regs           register reset values, access types, PSTRB, PSLVERR, W1C, irq
zero_phase     an NCO instant exactly on a lane boundary with zero phase
seven          seven bauds in one cycle followed by none
sync_window    sync mark at the first and last window positions and one outside
sync_end       a sector ending with the window open, one ending before the window
               opens, a mark inside the window, sync disabled
osr125/200/333 readback sectors at OSR 1.25, 2.0 and 3.33, the first and last
               in acquisition mode, osr200 in acquisition bypass, zones from the
               equalizer design; at least two of three must find the mark
osr_switch     back-to-back sectors between the extreme steps, sync index and baud
               count exact from baud 0
conflicts      zone select changing in the rise cycle, commit of the staged zone
               during a copy, APB during a copy, read gates during a copy, on an
               invalid zone and while stale
copy_edges     read gates and accesses at the first and last cycles of a copy
seq_stress     random gates, selects, commits and invalidations against the
               sequencer model
backpressure   random backpressure on the stream
long_stall     a stall longer than the FIFO across several sectors
close_hole     a long sector that starts behind pending closes and outlives them:
               it must close empty and bad, with no beat after the closes clear
close_lost     one-cycle read gates under a long stall, pending closes up to 255
reset_mid      reset alone in mid-traffic, then an APB access and a read gate in
               the first cycle after reset
random_init    a start from a random register state, control outputs checked from
               the reset edge
status_timing  every register with an internal event read back to back around
               its update, with the reads shifted a cycle against the events,
               until each was read in the cycle before and in the first cycle of
               an update
phase_clamp    the phase clamp at S = 3.33 with a large positive adjustment
loop_latency   interpolator output to NCO and NCO to NCO latencies, measured
hold           asperity and dropout holds in tracking
step_sat       the step register driven into both limits
weak_sector    a third-amplitude sector after a strong one: no hold, and the gain
               loop levels it
random         random sectors, zones, backpressure and register traffic
lms_regs       LMS_SNAP and LMS_TAP reset values, errors, a snapshot at once and
               at an end beat, cancel and strobes
lms_pw50       the same readback sector (PW50/T 2.6, taps designed for 1.6) with
               fixed taps and with LMS; LMS must end 1 dB above the fixed taps and
               its lead must grow by 0.5 dB within the sector
lms_hold       asperities and a dropout in tracking with LMS on; the checker holds
               the taps for every beat with hold
lms_off        LMS_EN clear: snapshots in mid-sector and at the end beat equal the
               zone's taps
lms_zone       four sectors over two LMS zones and a zone-error sector: every
               sector starts from its zone's taps
acq_latency    hand-off by baud 120 at OSR 1.25, 2.0 and 3.33: the hand-off baud
               within one beat of the window end, the jump within 0.04 T of the
               phase the generated preamble needs, the step within 500 ppm
acq_jump       jumps of -0.45 T and +0.45 T with a hot loop: no loop result from
               before the jump reaches the NCO, the slicer drops the one detector
               pair that straddles the epoch change, results after it apply
acq_hold       hold on the beat that would hand off: the window grows by a block
               and the hand-off lands on the beat worked out from the rules, with
               the jump still right; a window that ends before beat s + 8 and hold
               from s + 8: the hand-off waits for the first beat without hold and
               the jump is projected there; then a hold past the deadline:
               ACQ_FAIL, bad TLAST, ``irq``, cleared by W1C
acq_asperity   an asperity in mid-preamble at OSR 1.25, 2.0 and 3.33: the blocks
               under hold are discarded, the window and pairs match the rules, the
               jump stays within 0.04 T
acq_gap        B = 16, W = 96, L = 3 with hold over block 3 alone: pairs 4-1, 5-2
               and 7-4, seven accepted blocks, hand-off after block 7
acq_half       a phase error of exactly half a baud at OSR 3.33 and 1.25, and at
               a step of 3.5 where the jump meets the NCO's clamp and part of it
               carries (the reference phase and settle are chosen from a planning
               run of the model): the jump is +S_a/2, also in ACQ_PHASE
acq_none       no preamble: failure on the magnitude, ACQ_FAIL, bad TLAST, ``irq``,
               no jump, the NCO keeps the zone step
acq_short      sectors of 1, 12 and 27 beats end before the hand-off: the failure
               rides on the TLAST beat, with ACQ_FAIL, and ``irq`` rises exactly
               in cycle t + 28 for the end beat t
acq_fields     63 sectors with windows of 1 to 63 blocks of 4 bauds and lags of
               1 to 15, so that every entry of the estimate's reciprocal tables
               is used; the accepted block count follows the window rules
cover_zones    a short open-loop sector on each of the 16 zones, each with its
               own step and each a zone switch: baud counts from the NCO model,
               no sector bad
============== ===================================================================

The output SNR of ``lms_pw50`` is measured on the channel's written bits:
``10 log10(sum d_k^2 / sum (y_k - d_k)^2)`` with ``d_k`` the zone's target
applied to the bits and ``y_k`` four times the stream sample. Bauds are
matched to bits from the placed baud of bit 0, and the offset within 4
bauds that best matches the tentative bits is taken in each window. A slip
of the loop therefore counts as noise, in both runs alike.

The acquisition tests generate their own Lorentzian 2T preamble on a
transparent zone (equalizer output four times the ADC code, target g0
alone), so the bit centres, where the instants should land, are known
from the NCO's start phase. The expected window, pairs and hand-off beat of
the hold and gap cases are worked out in the test from the acquisition
rules, apart from the model. On ``ous_1r`` every other top-level test runs
its readback zones in acquisition mode, except osr200, phase_clamp and the
tests on transparent zones, which keep acquisition bypass.

Tests of ous_2r
---------------

These run only on ``ous_2r``. The offset tests use a null: reader 1 is
reader 0 delayed by a whole number of samples, the zone offsets are set so
that both banks read the same point of the track, and the joint taps are
+1 on reader 0 and -1 on reader 1. Every baud of the sector must then be
exactly zero, whatever the NCO phase, and a pair of offsets that misses the
delay by one sample must leave a signal.

============== ===================================================================
test           case
============== ===================================================================
offsets        offsets of +2, -2 and 0 samples and the full spread of 4 samples,
               fields beyond +-128 clamped, and a control that must not null
offset_wrap    fractions that wrap across a sample boundary (-1/64 against 63/64,
               63/64 against 1 63/64, 0 against 1 0/64), and 63/64 against
               64/64 and -1/64 against 0 on the same track, which may differ
               by at most one stream LSB
lane7_offset   a step of 1.17 samples, so lane 7 fires in most beats, at offsets
               of +2 and +1 63/64; counts the instants that read sample 11
asperity_one   an asperity on one reader only, weighted 0 in the joint taps, on
               each reader in turn, then a Lorentzian sector with the
               asperity on reader 1: hold is the OR of both readers
lookahead      DR-10 on ous_2r: S = 3.33, a loop gain that asks for jumps past
               the clamp, joint taps at m = -2 and +2; every beat keeps two
               instants, and the model gathers z[k+2] wherever it lies
random_2r      random sectors as ``random``, with random offsets, amplitudes,
               joint taps and the reader an asperity hits
============== ===================================================================

The ous_1r tests that ``test-top-2r`` runs on ``ous_2r`` are ``regs``,
``zero_phase``, ``seven``, ``osr125``, ``osr333``, ``phase_clamp``,
``loop_latency`` (which expects 12 beats from NCO to NCO and 8 cycles from
interpolator output to NCO), ``hold``, ``random``, ``reset_mid``,
``cover_zones`` and ``random_init``. ``test-top-2r-full`` adds the rest.

Acquisition unit bench
----------------------

The unit bench (dv/unit/acq) drives ous_acq with equalizer beats of a
Lorentzian 2T preamble followed by random data, made with real arithmetic,
and compares every cycle's decision, jump, step estimate, failure flag and
readback words, and the bad flag that meets each end beat at the packer,
with the acquisition model of the datapath model, which the NCO start phase
completes as the NCO would send it. The zone fields on
``cfg_*`` behave as the staging does at the top level: they are steady from
seven cycles before a start beat reaches the unit until the capture lock
of that sector ends, and a sector that follows within 33 beats keeps the
zone, because a staging copy takes that long. The close runs change the
zone 8 to 12 beats before the next start, while the last sector is still in
the unit's pipeline.

============ ==================================================================
run          sectors
============ ==================================================================
random       random OSR 1.25 to 3.33, PW50/T 1.6 to 2.6, phase, offset up to
             0.25 %, noiseless or 16 dB, and random zone fields, holds, short
             sectors, zone errors, bypass sectors and gaps; seeds 1 to 8 and
             109 (a failure on beat s + 7 after an early window), an even
             seed with a reset in mid-traffic, seed 21 from a random state
sweep        every OSR of 1.25, 1.6, 2.0, 2.5, 2.67, 3.0, 3.33 at PW50/T 1.6,
             2.1 and 2.6, each noiseless and at 16 dB, default window
hold         holds inside and after the window and over the deadline
deadline     deadlines around the window end
short        short sectors back to back, zone errors between them
low_d        magnitude thresholds around the measured MAG
close        random sectors 8 to 12 beats apart, each with a new zone
============ ==================================================================

The sweep prints how close the hand-off comes to the preamble that was
sent (``make test-acq``, seed 9, 42 sectors, settle 16, W 96, B 16, L 3;
in six sectors random holds grew the window past the deadline of baud 160,
and those failed):

====================== ========= =============== ========= ============ =========
sectors                hand-offs phase error rms worst     step rms     worst
====================== ========= =============== ========= ============ =========
noiseless              19        0.0055 T        0.0111 T  29 ppm       82 ppm
16 dB, OSR 1.7 to 3.33 11        0.0506 T        0.1145 T  851 ppm      1906 ppm
16 dB, OSR below 1.7   6         0.0684 T        0.1141 T  1170 ppm     2233 ppm
====================== ========= =============== ========= ============ =========

These are a few sectors, not the requirement's figures, which the target
harness measures over its seeded sector set. They show the spread that the
design review expected at 16 dB.

Coverage
--------

``make coverage`` builds each top-level testbench once under Verilator, with
line and branch coverage and the cover properties of dv/sva, and runs it
over its top's test list. On ``ous_1r`` these are the runs of ``test-top``.
On ``ous_2r`` they are the runs of ``test-top-2r`` with eleven ous_1r tests
added. ``sync_window``, ``close_lost`` and ``step_sat`` are there because no
other two-reader run reaches the sync window edges, the FIFO limits or the
step clamp. ``acq_jump``, ``acq_gap``, ``acq_fields``, ``lms_pw50``,
``lms_off`` and ``lms_zone`` run acquisition and LMS with two readers and
pass. ``acq_none`` and ``acq_short`` reach the failures on low ``MAG`` and
at the sector end, and fail on ``ous_2r`` (see the known issues). The runs
from a random register state use the same build with
``+verilator+rand+reset+2``, and the others start from zeros. The two builds
are separate make targets, so ``make -j2 coverage`` runs them side by side,
and the runs of both tops then share one pool of ``TB_JOBS`` processes.

The summary (scripts/coverage_summary.py) counts the points of the files
under rtl/ alone. A line or branch point counts once per instance, as
Verilator writes it, and each top must reach 90% of its line points and 90%
of its branch points. The merged figure counts each source position once,
as hit when any instance in either top hits it, and is reported but not
gated. No point is excluded. The testbench and the checkers are compiled
with coverage off (dv/tb/coverage.vlt), which keeps their points out of the
data and shortens the build.

A run that fails stops before it writes its coverage data, so nothing it
reached is counted. The figures of the last run are below. From an empty
build folder ``make -j2 coverage`` took 6 minutes 56 seconds of wall time on
the shared 8-core machine under a load of 12 to 15, and ``make coverage``,
as CI runs it, 6 minutes 33 seconds (8 minutes of CPU time), nearly all of
it in the two builds, which compile the model without optimization. Each
build already compiles on ``TB_JOBS`` processes, so building the tops side
by side gained nothing there. Most runs take one to three seconds,
``random`` about 18 and ``acq_fields`` about 9.

========================= =================== ===================
top                       line points         branch points
========================= =================== ===================
``ous_1r``                532 of 567, 93.8%   586 of 598, 98.0%
``ous_2r``                576 of 646, 89.2%   624 of 636, 98.1%
both, by source position  548 of 561, 97.7%   598 of 606, 98.7%
========================= =================== ===================

``ous_2r`` misses the line goal, so the target fails. Of its 70 missed line
points, 64 are the same eight lines of ous_tl_csa, which no instance of that
module executes in either top (Verilator keeps them as eight points in each
of its eight instance groups in ``ous_2r``, and three in ``ous_1r``). The
other six are in acquisition.

Cover points
~~~~~~~~~~~~

Each cover point of the test plan is a named cover property in a cover
module bound to its unit (dv/sva/ous_*_cov.sv), so the simulator runs them
as well. The counts that gate are Verilator's. The summary reads the table
below, names each point by its unit and label (``pck.overflow`` is the
label ``overflow`` of the cover module bound to ous_pck), prints its count
on every top the table names with the runs that hit it, and fails a point
that is missing or has a count of 0 there. A range such as ``{0..7}``
stands for one point per index. Verilator merges the cover properties of a
generate loop into one point, so every indexed point is written out. The
failure at the deadline is required on ``ous_1r`` only, because
``acq_hold``, which reaches it, expects the one-reader hand-off beat and is
not run on ``ous_2r``.

================================ ====== ==============================================
point                            tops   case
================================ ====== ==============================================
itp.phase_zero                   both   an active beat whose first instant is exactly
                                        on lane 0 with P = 0
pck.seven_then_none              both   seven bauds into the packer in one cycle and
                                        none in the next
acq.hold_in_acquisition          both   hold on an active beat that acquisition still
                                        examines (an asperity in the preamble)
sm.sync_first_baud               both   a mark accepted at the window's first baud
sm.sync_last_baud                both   a mark accepted at the window's last baud
itp.offset_wrap_reader{0..1}     ous_2r an instant of each reader whose mu plus its
                                        offset fraction carries into the next sample
tl.gear{0..2}                    both   an active beat in gear 0, 1 and 2
tl.shift_gear0_gear1             both   gear 0 to 1 between two beats of a sector
tl.shift_gear1_gear2             both   gear 1 to 2 between two beats of a sector
acq.handoff                      both   readback of a hand-off
acq.fail_deadline                ous_1r readback of a failure at the deadline
acq.fail_magnitude               both   readback of a failure on low ``MAG``
acq.fail_sector_end              both   readback of a failure at the sector end
ctl.zone{0..15}                  both   a sector started without zone error on each
                                        zone
ctl.zone_switch                  both   a sector on another zone than the one before
pck.fifo_full                    both   64 beats in the FIFO
pck.overflow                     both   OVERFLOW raised
pck.pending_saturated            both   255 closes pending
pck.close_lost                   both   CLOSE_LOST raised
itp.step_sat                     both   STEP_SAT raised
pck.tkeep{0..7}                  both   a TLAST beat with 0 to 7 samples transferred
pck.close_backpressure           both   a TLAST beat held on the port by TREADY low
================================ ====== ==============================================

In the same run every point of the table was hit on every top it names,
apart from ``acq.fail_magnitude`` and ``acq.fail_sector_end`` on
``ous_2r``, because ``acq_none`` and ``acq_short`` fail there. Zones 6 to 15 are reached by ``cover_zones`` alone, each sync window edge by
one mark of ``sync_window``, and the FIFO limits by ``close_lost``,
``long_stall`` and ``close_hole`` (``close_lost`` alone on ``ous_2r``).

Mutation testing
----------------

The mutation table (dv/mutants/mutants.tsv) holds deliberate test bugs: one
-line faults drawn with ``shuf`` by scripts/mutants.py from the RTL of the
units whose own tests pass, half of them in control logic. Each is applied
to a copy of the repository and run against the make target in its row;
the run counts only when that target passes on an unmutated copy. A build
error or a time-out is never a kill.

A row whose mutant compiles (warnings allowed) stays in the table, and a
row follows its line when other edits move it. The table holds 30 rows
over ``ous_itp``, ``ous_pck``, ``ous_tl``, ``ous_sm``, ``ous_ctl``,
``ous_fe``, ``ous_fse``, ``ous_acq`` and ``ous_jeq``, 19 of them in control
logic. Each unit's rows were drawn once its own tests passed, and one
acquisition row that did not build was replaced by a later draw. In the
last ``make mutants`` run 24 were killed, 4 were proved equivalent and 2
are waived as equivalent at the ports, each with its reason in the table.

Two kinds of proof are used. ``make mutant-prove ID=n`` proves the mutated
module equal to the original with eqy (rows 5, 20 and 26, where a wider
sign extension is cut back to the same width). ``make mutant-prove ID=n
VALID=output`` proves it equal at the ports where the other outputs count
only while ``output`` is high: the valid must match in every cycle after
reset and the data while it is set. The proof runs k-induction to depth 24
beside PDR after merging the logic the two copies share (row 30, the reset
value of a CORDIC angle register whose valid resets to 0). The same mode
reports "not proved" for a mutant that inverts that register's input.

Two-reader acquisition and LMS
------------------------------

``make targets-2r-acq`` runs the reduced two-reader set with acquisition in
front and LMS on (step shift 3), and the Python datapath copy, which
follows the two-reader rules of the datapath specification, matches the
block bit for bit in every sector, with each reader demodulated at its own
offset, the phasors combined through the joint taps, and both equalizers
adapting from the joint output's error. The SV model follows the same
rules, but no top-level test of ``ous_2r`` runs acquisition or sets
LMS_EN yet.
