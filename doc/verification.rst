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
  copy timing, read-gate sequencer, status and interrupt, tap snapshot of
  each reader,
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
- the instant monitor of the target bench, bound to ``ous_itp``, through
  which the NCO tests compare the baud index, sample index, lane, mu and
  epoch of every baud with the model;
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
The datapath model also runs acquisition and LMS with two readers, and the
tests of ``ous_2r`` below check both against it. The readback zones of the
ous_1r tests stay in acquisition bypass with LMS off on ``ous_2r``, so that
those tests keep the sectors they were written for.

Bound checkers (dv/sva) carry the invariants as concurrent assertions:
one slot per NCO instant, phase continuity except at an epoch change, the
step frozen under hold, strictly increasing timestamps, AXI4-Stream and APB
rules, FIFO never written full or read empty, TLAST count against closes,
at most one sync verdict per sector, in the equalizer the taps frozen 33
cycles (36 on ``ous_2r``) after a beat with hold and still while LMS_EN is clear, and on
``ous_2r`` the joint equalizer bus three cycles behind the slots with every
joint sample recomputed from the taps. Three more checkers carry the
properties that the proofs below establish: the coast invariant of the NCO
(``ous_nco_coast_chk``), the zone banks and staging of ``ous_ctl``
(``ous_ctl_stage_chk``) and the output FIFO (``ous_pck_fifo_chk``).

Each run starts with ``rst_n`` high and lets it fall after one rising
edge, which takes the synchronizer high from any random state. The
checkers stay off until the logic enters reset two rising edges later. The
top of the testbench follows the synchronizer of the interface
specification and checks TVALID, TLAST, TDEST, PREADY, PSLVERR and ``irq``
every 0.1 ns from just after each edge at which the logic enters reset
until the edge at which it leaves, and PREADY through one cycle more. The
scoreboard runs the models through the two edges after a fall of
``rst_n``, so a beat or an access that completes at them is compared as
any other.

On every fall or rise of ``rst_n`` between clock edges the bound checker
``ous_port_hold_chk`` also checks that no port output (the stream, PREADY,
PRDATA, PSLVERR and ``irq``) changes before the next rising edge, and the
testbench fails a change in that window. Each run prints how many such
falls it checked, and a run with none fails.

An APB access that reaches its access phase before or during reset waits
through it, as the master is not reset, and then completes as one in its
access phase in the first cycle after reset would. The interface
specification gives no wait count for that beyond PREADY low in the first
cycle after reset, so the register model takes any wait from the second
cycle on. It compares a read with the registers as reset left them and
applies a write after reset.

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
``test-top``         53 top-level runs of ous_1r    every stream beat, TDEST included, register
                     on fixed seeds, two of them    read and status bit against the models, with
                                                    the bound checkers on
                     from a random register state
``test-top-vlt``     the same runs under Verilator  as above, with coverage
``test-top-2r-vlt``  the runs of ``test-top-2r``    as above
                     under Verilator, and eleven
                     more (see Coverage)
``coverage``         both of the above, then a      at least 90% of the RTL's line and branch
                     summary of their coverage      points on each top, and every cover point of
                                                    the test plan (see Coverage)
``test-itp``         19 unit runs of ous_itp        every slot, lane, mu, index, epoch, P and S
                                                    against an independent model
``test-pck``         22 unit runs of ous_pck        every stream beat and event against an
                                                    independent model
``test-top-2r``      38 top-level runs of ous_2r:   as ``test-top``, on the two-reader model
                     its own 14 tests, 23 ous_1r
                     tests and one run from a
                     random register state
``test-top-2r-full`` 57 runs of ous_2r: those of    as above (not in CI)
                     ``test-top-2r`` and the
                     ous_1r tests other than the
                     LMS and acquisition tests,
                     ``close_hole`` and
                     ``status_timing``
``test-acq``         17 unit runs of ous_acq, one   every decision, jump, step estimate, failure,
                     from a random register state   readback and bad flag against the acquisition
                                                    model
``test-model``       the datapath model self-test   properties that follow from the specification,
                                                    acquisition against real arithmetic, reader
                                                    offsets and the joint equalizer included
``formal``           every proof (below), the       each property proved or bounded as stated;
                     packer's tasks among them      any other status fails
``formal-pck``       the packer's tasks alone       order (unbounded), frame, size and drain
                                                    (bounded, see the packer note)
``formal-twins``     each planted fault of the      the proof must fail and one of its
                     proofs in a copy: the proof,   checker's assertions must fail, while every
                     then simulation runs with the  run passes on an unchanged copy (not in CI)
                     proof's bound checker
``twin-ctl``         ous_ctl alone under random     no assertion of the zone-bank and staging
                     pins, seeds 1 to 3             checker fails, and every case that the
                                                    proof's faults need is reached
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
``mutants``          one-line RTL faults            each is killed, proved again or waived
==================== ============================== =================================================

``make ci`` runs the CI targets side by side (scripts/run_checks.sh), half
as many at once as the machine has cores, because most of them run two
simulators of their own, and starts the longest first. It prints each
target's wall time and verdict and one closing count. A target fails on a
non-zero exit, on a failing count, and on a count of nothing run. From a
clean clone with an empty HOME, ``.ci/run`` passed 619 checks in 7.5
minutes of wall time (44 minutes of CPU time) on 8 cores while a layout ran
beside it. On 2 cores the same work takes about half an hour.

RAM macros
----------

In synthesis, with ``OUS_MACROS`` defined, the sample RAM of the output FIFO
is the platform's ``fakeregfile_64x64`` and the zone table is four
``fakeram7_256x32``. The platform has no simulation model that fits the
first: its Verilog view has the one-port pins of the SRAMs, not the pins of
its LEF and Liberty views. We wrote a model of each macro (dv/macro) from
those views.

=================== ======================= ==============================================
macro               pins                    behaviour of the model
=================== ======================= ==============================================
fakeregfile_64x64   write port ``wclk``,    write on the rising edge of ``wclk`` with
                    ``wen_in``,             ``wen_in`` high, each ``wmask_in`` bit of 1
                    ``waddr_in``,           writing its bit; read on the rising edge of
                    ``wdata_in``,           ``rclk`` with ``ren_in`` high into an output
                    ``wmask_in``; read port register; output unknown after a cycle with
                    ``rclk``, ``ren_in``,   ``ren_in`` low, and in the written bits when
                    ``raddr_in``,           both ports hit one word in one cycle
                    ``rdata_out``
fakeram7_256x32     ``clk``, ``ce_in``,     read on every rising edge with ``ce_in`` high
                    ``we_in``, ``addr_in``, and write as well with ``we_in`` high, the
                    ``wd_in``, ``rd_out``   read returning the old word; output unknown
                                            after a cycle with ``ce_in`` low
=================== ======================= ==============================================

Both enables are active high, as in the Verilog views, while the Liberty
views name the pins without giving a sense. Liberty times the read data
from the rising clock edge (218 ps), so the read takes one cycle as in the
wrappers' flop arrays. No view gives the sense of the write mask, and we
take a 1 as writing its bit. A write with an unknown enable or address
makes the whole array unknown.

The wrappers take the macros only when ``OUS_MACROS`` and ``SYNTHESIS`` are
both defined, so the file lists ``dv/macro/tb_macro.f`` and
``tb_2r_macro.f`` define both and add the models. A bound check stops
elaboration when a wrapper has kept its flop array. The mapping was found
right as written, so the wrappers are unchanged.

========================= ================================ ========= ==========
make target               runs                             result    time
========================= ================================ ========= ==========
``test-top-macro``        regs, copy_edges, backpressure,  7 passed  16 to 18 s
                          long_stall, reset_mid, random
                          and random_init on ous_1r
``test-top-macro-2r``     offsets and random_2r on ous_2r  2 passed  5 to 9 s
``test-top-macro-all``    the 45 runs of ``test-top``      45 passed 89 s
``test-top-macro-2r-all`` the 17 runs of ``test-top-2r``   17 passed 50 s
========================= ================================ ========= ==========

The first two are in CI. The times are for two runs at a time and vary
with the load of the machine. As a check that the runs reach the models, a
write enable of the wrong sense was tried in each model by hand.
``test-top-macro`` then failed 5 of its 7 runs with the register file and
all 7 with the SRAM.

Gate-level simulation
---------------------

``make gate`` (not in CI) simulates the netlists of synthesis of both tops
(``build/synth/ous_1r/ous_1r.v`` and ``build/synth/ous_2r/ous_2r.v``), and
synthesizes each as ``make synth`` does when it is missing or older than
the RTL or the constraints. The netlists run with the platform's RVT cell
models and the macro models above, with zero delays and without timing
checks, and every net starts unknown. Each top runs:

- top-level tests with the whole testbench and scoreboard: on ``ous_1r``
  ``long_stall`` (seed 12), which writes the FIFO full, and
  ``backpressure`` (seed 11), and on ``ous_2r`` ``random_2r`` (seed 47),
  random sectors with reader offsets, amplitudes and joint taps of their
  own and random backpressure;
- a reset bench (dv/gate/ous_gate_reset_tb.sv) that holds every input known
  and ``rst_n`` unknown for four cycles, lets it fall between edges, holds
  it low for eight cycles after the logic enters reset, releases it, starts
  an ID read in the first cycle after the logic leaves reset, and then
  idles for 200 cycles. On ``ous_2r`` (``OUS_GATE_2R``) the second reader gets
  the inverted samples of the first.

The bound checkers read the RTL's internal signals, so the gate file lists
(dv/gate/gate_tb.f and gate_tb_2r.f) leave them out. The rest of the
testbench sees only the ports of the top. Its ``$assertoff`` and
``$asserton`` on the DUT find no assertion in the netlist, and its own
checks of unknown values (TVALID always, the beat while TVALID is high,
PREADY and ``irq`` in reset, PRDATA on a read) apply as they do on the RTL.
The reset bench checks at every falling clock edge from the edge at which
the logic enters reset that TVALID, TLAST, TKEEP, PREADY, PSLVERR and
``irq`` are known, that TVALID, TLAST, PREADY and ``irq`` are low until the
logic leaves reset and PREADY for one cycle more, and that the ID read
returns the ID value without PSLVERR. ``make gate-reset-rtl`` runs the
same bench on the RTL of each top.

A run passes only if the simulator exits with 0 and prints the run's PASS
line and no ERROR or FAIL line. A netlist without its top module, or a
missing group of cell models, fails the target. ``GATE_TOPS=ous_1r`` runs
one top alone.

=========== ============================================== ============
make target result                                         time
=========== ============================================== ============
``gate``    5 passed: ``ous_1r`` long_stall, backpressure, 3 min 50 s
            reset bench; ``ous_2r`` random_2r, reset bench
=========== ============================================== ============

That run synthesized ``ous_1r`` (2 min), and the netlist of ``ous_2r``
was in place from a synthesis of 2 min 20 s. The runs took 7 to 55 s each
on the loaded machine, ``long_stall`` the longest and ``random_2r`` 17 s.

Faults were put into copies of the netlists by hand to see that the runs
catch them. On ``ous_1r``, one data bit of the register file tied high
failed ``backpressure``. Its write enable tied high, so that it writes
every cycle, passed ``backpressure`` but failed ``long_stall``, which is
why the full FIFO is in the set. The reset pin of the FIFO's valid
register tied inactive failed the reset bench. On ``ous_2r`` the first data
bit of the register file tied high failed ``random_2r``, and the same reset
pin tied inactive failed both the reset bench and ``random_2r``.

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
tdest_zones    sectors in three zones back to back, zone-error rises with other
               zones, and select changes under the gate, first behind a stalled
               stream so that closes of several zones wait, then with the stream
               moving; every sector's TDEST against the zone driven at its rise
reset_mid      reset alone in mid-traffic with a beat held on the stream, then an
               APB access and a read gate in the first cycle after reset, then a
               reset during a read that waits on a staging copy
reset_pulse    six one-cycle resets in the middle of sectors under random
               backpressure, two of them during a register read and two during a
               zone-table read; each drops its sector without TLAST, opens a
               zone-error sector and is followed by an exact sector, with an ID
               read in the first cycle after it
reset_loop     eight resets, over several edges and over one in turn, in a sector
               that tracks from its first beat, so loop results are in flight;
               each is followed by a commit in the first cycle after reset and a
               sector as soon as the staging holds the zone, which must be good
               and reach FREQ_LIM
random_init    a start from a random register state, control outputs checked from
               the edge at which the logic enters reset
status_timing  every register with an internal event read back to back around
               its update, with the reads shifted a cycle against the events,
               until each was read in the cycle before and in the first cycle of
               an update
phase_clamp    a readback sector at S = 3.33 whose loop asks for far more than 1/8
               sample a beat: adjustments saturated both ways, an extra instant, a
               first instant past T, two to seven instants in every beat, and every
               baud's instant equal to the model's
loop_latency   interpolator output to NCO and NCO to NCO latencies, measured
hold           asperity and dropout holds in tracking
step_sat       the step register driven into both limits
weak_sector    a third-amplitude sector after a strong one: no hold, and the gain
               loop levels it
random         random sectors, zones, backpressure and register traffic
lms_regs       LMS_SNAP and the LMS_TAP words of every reader of the top: reset
               values, the errors of writes and of LMS_TAP1 reads as the model's
               decode gives them, a snapshot at once and at an end beat, cancel
               and strobes
lms_pw50       the same readback sector (PW50/T 2.6, taps designed for 1.6) with
               fixed taps and with LMS; LMS must end 1 dB above the fixed taps and
               its lead must grow by 0.5 dB within the sector
lms_hold       asperities and a dropout in tracking with LMS on; the checker holds
               the taps for every beat with hold
lms_off        LMS_EN clear: snapshots in mid-sector and at the end beat equal the
               zone's taps
lms_zone       four sectors over two LMS zones and a zone-error sector: every
               sector starts from its zone's taps
acq_latency    hand-off by baud 120 at OSR 1.25, 2.0 and 3.33, each with the
               longest window up to 96 bauds that meets the deadline on its top:
               the hand-off beat and its nominal count as planned from the rules,
               the first baud served (``k' + m``) by 120, the jump within 0.04 T
               of the phase the generated preamble needs, the step within 500 ppm
acq_jump       jumps of -0.45 T and +0.45 T with a hot loop: no loop result from
               before the jump reaches the NCO, the slicer drops the one detector
               pair that straddles the epoch change, results after it apply
acq_hold       hold on the beat that would hand off: on one reader the window grows
               by a block, on two the hand-off is only deferred, and it lands on
               the beat worked out from the rules for the top, with
               the jump still right; a window that ends before beat s + 8 and hold
               from s + 8: the hand-off waits for the first beat without hold and
               the jump is projected there; then a hold past the deadline:
               ACQ_FAIL, bad TLAST, ``irq``, cleared by W1C
acq_asperity   an asperity in mid-preamble at OSR 1.25, 2.0 and 3.33: the blocks
               under hold are discarded, the window, pairs, hand-off beat and its
               nominal count match the rules for the top, the jump stays within
               0.04 T. The deadline is baud 200, because the grown window of two
               readers at OSR 1.25 hands off at a nominal count of 166
acq_gap        B = 16, W = 96, L = 3 with hold over block 3 alone: pairs 4-1, 5-2
               and 7-4, seven accepted blocks, hand-off after block 7
acq_half       a phase error of exactly half a baud at OSR 3.33 and 1.25, and at
               a step of 3.5 where the jump is so late that the next beat starts
               a step earlier, m = -1 (the reference phase and settle are chosen
               from a planning run of the model with the top's readers): the jump
               is +S_a/2, also in ACQ_PHASE. The step-3.5 sector runs three
               times with ACQ_STEP read back to back from a different cycle, so
               that m is read in the cycle before it arrives and in the first
               cycle after
acq_none       no preamble: failure on the magnitude, ACQ_FAIL, bad TLAST, ``irq``,
               no jump, the NCO keeps the zone step
acq_short      sectors of 1, 12 and 27 beats end before the hand-off: the failure
               rides on the TLAST beat, with ACQ_FAIL, and ``irq`` rises exactly
               in cycle t + 28 for the end beat t
acq_fields     63 sectors with windows of 1 to 63 blocks of 4 bauds and lags of
               1 to 15, so that every entry of the estimate's reciprocal tables
               is used; the accepted block count follows the window rules
acq_timing     ACQ_STEP, ACQ_PHASE and ACQ_MAG read back to back through eight
               hand-offs each, in two zones whose outcomes differ, with the reads
               shifted a cycle at a time: each register must have been read in
               the cycle before its write and in the first cycle after it
nco_steps      zone steps of 8/7 (clamped to the minimum, with STEP_SAT), the
               minimum 65/56, 8/6, 8/5, 2, 8/3 and 3.75 under a sawtooth that
               makes runs of saturated adjustments both ways; each step must give
               an extra instant and runs of three beats or more each way, with a
               smaller loop gain where the first sector gave no extra instant
nco_handoff    acquisition sectors planned for jumps of -T/2, -T/4, 0, +T/4 and
               +T/2 at S = 2.0, -T/2, 0 and +T/2 at 3.33 and 1.25, and -T/2 and
               +T/2 at 3.75, with the settle chosen so that every row of the
               hand-off rule occurs: the jump in the next beat, one more instant
               of the hand-off beat, a repeated baud (m = -1, at 3.75) and a
               skipped one (m = +1, at 1.25); each sector must fall in its
               planned row, and ACQ_STEP carries m
nco_freq_limit ramps drive the step into the zone's frequency limit upwards and
               downwards, then through a gear shift and four beats of hold while
               limited, a switch to a zone without the limit (where the step
               passes it) and back; FREQ_LIM is read in the cycle before and the
               first cycle of its rise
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

The NCO tests compare, besides the stream and the registers, every baud
that ``ous_itp`` delivers (baud index, sample index, lane, mu and epoch)
with the model, and each fails when its case never came up. Near the
smallest step the next instant moves on by about 1/8 sample a beat of its
own accord, which a saturated negative adjustment just cancels, so at that
step an extra instant needs a smaller pull, and ``nco_steps`` lowers the
loop gain until it has one. ``nco_handoff`` plans each sector with the
acquisition model on the beats it will send, from phase 0 after a reset.
At S = 2.0 from phase 0 every next instant ``Q`` is 0, so there a negative
jump always gives one more instant, and at 3.33 every ``Q`` lies on a
third of a sample, none late enough for a repeated baud, which is
therefore taken at 3.75.

Tests of ous_2r
---------------

These run only on ``ous_2r``. The offset tests use a null: reader 1 is
reader 0 delayed by a whole number of samples, the zone offsets are set so
that both banks read the same point of the track, and the joint taps are
+1 on reader 0 and -1 on reader 1. Every baud of the sector must then be
exactly zero, whatever the NCO phase, and a pair of offsets that misses the
delay by one sample must leave a signal.

=================== ===================================================================
test                case
=================== ===================================================================
offsets             offsets of +2, -2 and 0 samples and the full spread of 4 samples,
                    fields beyond +-128 clamped, and a control that must not null
offset_wrap         fractions that wrap across a sample boundary (-1/64 against 63/64,
                    63/64 against 1 63/64, 0 against 1 0/64), and 63/64 against
                    64/64 and -1/64 against 0 on the same track, which may differ
                    by at most one stream LSB
lane7_offset        a step of 1.17 samples, so lane 7 fires in most beats, at offsets
                    of +2 and +1 63/64; counts the instants that read sample 11
asperity_one        an asperity on one reader only, weighted 0 in the joint taps, on
                    each reader in turn, then a Lorentzian sector with the
                    asperity on reader 1: hold is the OR of both readers
lookahead           DR-10 on ous_2r: S = 3.33, a loop gain that asks for jumps past
                    the clamp, joint taps at m = -2 and +2; every beat keeps two
                    instants, and the model gathers z[k+2] wherever it lies
random_2r           random sectors as ``random``, with random offsets, amplitudes,
                    joint taps and the reader an asperity hits
acq_2r              hand-off at OSR 1.25, 2.0 and 3.33 with reader offsets of both
                    signs (up to -128 and +127) and unequal amplitudes: the model's
                    demodulator shift of each reader, the hand-off on the beat after
                    the window's last as planned from the rules, the first baud
                    served by 120, the jump within 0.04 T of the preamble and the
                    step within 500 ppm
acq_deadline_2r     the zone of target sector 775 (step 0x5E24DD, PW50/T 2.56, reader
                    offsets 91 and 116, reader 1 at 0.808), transparent, with a jump
                    of -0.45 T: the 112-baud window from baud 0 hands off at a
                    nominal count of 120 and the skip serves baud 121 first; the
                    window the rule picks (96 bauds) serves its first baud by 120.
                    Beats, counts and ``m`` come from the plan and the model
acq_asperity_2r     an asperity on reader 1 at OSR 2.0 and on reader 0 at OSR 3.33
                    in mid-preamble: the blocks under hold, pairs, window and hand-off
                    beat as planned; then hold on reader 1 from the beat after the
                    window's last at OSR 1.25, which costs no block and defers the
                    hand-off; in each the hold must come from the named reader alone
acq_fail_2r         the three failure causes with reader offsets (no preamble, a
                    sector that ends first, hold on reader 1 past the deadline):
                    ACQ_FAIL, ``irq``, the failure bit of ACQ_STEP, and a bad sector
                    on the TLAST beat and in SECTOR_INFO
acq_offset_clamp_2r one preamble sector at OSR 2.0 (112-baud window from baud 0,
                    blocks of 16, lag 4, hand-off on beat s + 28), each run after a
                    reset, with the offsets +128/-128, then +184/-163, +255/-256,
                    +129/-129 and +200/-200: ACQ_PHASE and ACQ_STEP read from
                    ``t + 26`` or ``t + 27`` against the model, and the registers and
                    stream of every out-of-range pair equal to those of +128/-128
lms_hold_2r         two Lorentzian sectors with acquisition and LMS on, full-scale
                    beats on reader 1, then on reader 0, in tracking: both equalizers
                    must skip updates for hold, each must make over 100 updates, the
                    hold must come from the named reader alone, and snapshots of both
                    readers are read all through (fails, see the known issues)
lms_snap_2r         LMS_TAP1 after reset and its errors; a Lorentzian sector with
                    reader 1 inverted (negative centre joint tap): snapshots of both
                    readers before gear 1 (the zone's taps), in mid-sector and at the
                    end beat; both readers' taps must move, differ from each other,
                    and move mostly in the same direction
zone_switch_2r      three back-to-back acquisition sectors between a zone at OSR 2.0
                    with reader 1 offset by 90/64 sample and a zone at OSR 3.33 with
                    no offset and other joint taps; each next sector rises while the
                    last one is still in the pipeline, and each hands off with its own
                    zone's offsets and a jump within 0.04 T of its preamble
=================== ===================================================================

The acquisition tests of ``ous_2r`` build their preambles as the ous_1r
acquisition tests do, with reader ``r`` seeing the track ``d_r`` samples
late. The zone offset of reader ``r`` is ``64 d_r``, so both banks read the
track at the NCO instants and the jump must still land on the bit centres.
The hand-off beat is planned from the acquisition rules as for one reader
and moved one beat later, because the two readers' phasors are combined in
a stage of their own. Where a test needs the hand-off by baud 120, it takes
the longest window whose nominal count on that beat is at most 119, since a
jump that skips a baud serves one baud past the count (datapath
specification, Latencies). At OSR 1.25 ``acq_2r`` and ``acq_latency`` get
80 bauds after a settle of 16 that way.

The ous_1r tests that ``test-top-2r`` runs on ``ous_2r`` are ``regs``,
``zero_phase``, ``seven``, ``osr125``, ``osr333``, ``phase_clamp``,
``loop_latency`` (which expects 12 beats from NCO to NCO and 8 cycles from
interpolator output to NCO), ``hold``, ``random``, ``reset_mid``,
``acq_timing``, ``nco_steps``, ``nco_handoff``, ``nco_freq_limit``,
``acq_hold``, ``acq_latency``, ``acq_half``, ``acq_asperity``,
``lms_regs``, ``reset_pulse``, ``reset_loop``, ``cover_zones`` and ``random_init``. ``test-top-2r-full`` adds
the rest.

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

Proofs
------

``make formal`` runs every proof of the block with SymbiYosys and passes
only when each one ends with the status PASS. A failed, undecided or
timed-out proof fails the target, and so does one that leaves no status.
The four proofs below stop themselves after 10 minutes with the status
TIMEOUT, and ``make formal`` stops any proof after 15 minutes
(``FORMAL_LIMIT``). The packer's five tasks are described in the packer
note, and ``make formal-pck`` still runs them alone.

Our SymbiYosys takes immediate assertions and clocked assertions of one
expression, not sequences, so each harness in formal/ states its property
as immediate assertions, and the bound checker in the second table states
the same property as concurrent SVA. The checkers are listed in
dv/sva/ous_sva.f, so every top-level test runs them, and
``ous_pck_fifo_chk`` also runs in the packer's unit bench.

============= =================================== =================== ================== ======
proof         property                            engine              depth              time
============= =================================== =================== ================== ======
``nco``       coast invariant                     k-induction, Yices  every depth (k 4)  2 s
``ctl_bank``  zone banks around a sector and a    PDR, ABC            every depth        2 s
              copy
``ctl_stage`` staging steady under a sector       k-induction, Yices  every depth (k 4)  38 s
``fifo``      output FIFO: no overflow, no        PDR, ABC            every depth        80 s
              underflow, order
============= =================================== =================== ================== ======

The times are from one ``make formal`` run, which took 4 min 26 s with the
packer's tasks on a machine shared with other jobs.

============= ===================== =========================================
proof         bound checker         assertions
============= ===================== =========================================
``nco``       ``ous_nco_coast_chk`` ``a_coast_step``
``ctl_bank``  ``ous_ctl_stage_chk`` ``a_sector_bank``, ``a_copy_no_write``,
                                    ``a_copy_bank``
``ctl_stage`` ``ous_ctl_stage_chk`` ``a_stage_steady``
``fifo``      ``ous_pck_fifo_chk``  ``a_no_overflow``, ``a_no_underflow``,
                                    ``a_count``, ``a_order``
============= ===================== =========================================

Coast invariant
~~~~~~~~~~~~~~~

The property is rule 2 of the step update in the datapath specification: at
the end of a beat with hold the step ``S`` is what it was, unless the beat is
a start beat. A zone-error beat is not a start beat, so hold freezes the
step there too. The harness (formal/nco) drives ``lad_sf`` and
``lad_hold``, reads ``itp_step`` and resets the NCO in the first cycle. It
connects these ports by name and leaves every other input of ``ous_nco``
open, and the proof script turns open inputs into values that the solver
picks freely in every cycle. Loop results, hand-offs, epochs and zone steps
therefore arrive in any order and at any value. A later NCO with more
inputs runs under the same harness unchanged, as long as the beat flags
and the step keep their names, and a renamed one stops the proof with an
error rather than a pass.

Zone banks and staging
~~~~~~~~~~~~~~~~~~~~~~

The requirement asks for 16 double-buffered zone sets. The interface
specification turns that into rules: the bus reaches only the shadow bank
of a zone, a commit flips ZONE_ACTIVE and so makes the zone change whole,
the staging copy reads the live bank while every bus access waits, and the
units capture the staging at their own start beats, which the capture
lock keeps steady for OUS_CAPTURE_LOCK (40) cycles after a start without
zone error. A sector must therefore run on the words of one bank as they
were when they were copied. We prove three properties:

1. From a start beat without zone error until the end beat of that sector,
   a bus write reaches the bank that the staging was copied from only once
   a commit of that zone has made the bank the shadow bank.
2. While a copy runs, no bus write reaches the zone table and ZONE_ACTIVE
   does not change, so the staging holds one bank, whole.
3. From the start beat until the capture lock has run out and the sector
   has ended at the sequencer, the staging does not change.

A shorter statement, that the bank a running sector was staged from is
never written until the sector ends, is stronger than the specification.
A commit of the staged zone in the middle of a sector is allowed (it only
makes the staging stale, see Where requests meet), and from then on the
old bank is the shadow bank, which software may rewrite. The running
sector is not affected, because its units took their fields from the
staging inside the capture lock and the staging does not change until the
lock has run out (property 3). Property 1 holds without that exception for
every sector with no commit of its zone.

The harness (formal/ctl) drives the read gate, reads ``ctl_sf`` and the
staging, and leaves APB, the zone select and the status inputs free, so
the solver writes, commits and invalidates zones at will. The zone table
RAM is replaced by a model whose read data is free
(formal/ctl/zone_ram_free.v), which stands for every table content at
once. Properties 1 and 2 look at the RAM port, the copy signals and
ZONE_ACTIVE inside ``ous_ctl``. Property 3 compares one staging word,
which the solver picks at each start beat, with its value at that beat.
It carries auxiliary invariants on the sequencer's lock counter, gate and
copy state, proved in the same run, that make it inductive at depth 4. PDR
alone had proved it for one fixed word in 4 min 43 s, too slow for CI. The
harness uses these internal names of ``ous_ctl`` and ``ous_ctl_seq``, so a
renamed signal stops the proof with an error.

Output FIFO
~~~~~~~~~~~

The harness (formal/fifo) runs ``ous_pck`` at four lanes with a FIFO of
four beats and every input free, so the packer writes its FIFO in any
pattern it can make. It proves that the packer never writes a full FIFO,
that TVALID is high only when the FIFO holds a beat, and that the count is
the writes less the reads and never above four. For order, the solver
picks one write, and that beat must leave as the read with the same
number, unchanged. Because the pick is free, this covers every beat, and
with the count it shows that no beat is lost, duplicated or reordered.

Planted faults
~~~~~~~~~~~~~~

Each proof was run on a scratch copy of the RTL with one planted fault.
These faults are now kept in a table of their own (below).

============= ================================================= =================================
proof         fault                                             result
============= ================================================= =================================
``nco``       a loop update applies on a beat with hold         FAIL at step 3
``ctl_bank``  bus writes go to the live bank                    FAIL (property 1) at step 39
``ctl_bank``  an access completes while a copy runs             FAIL (property 2) at step 2
``ctl_stage`` a copy may start under the capture lock           UNKNOWN, as an invariant fails
                                                                the induction step
``fifo``      the packer writes a full FIFO                     FAIL (overflow) at step 6
``fifo``      the FIFO's head bypass is removed                 FAIL (order) at step 5
============= ================================================= =================================

The staging fault leaves no counterexample within the proof's depth of 4,
because a sector can start only after a copy of 33 cycles. The proof
still fails, since its status is not PASS. Run as a bounded check with
ABC's BMC to depth 60 and without the invariants, the same copy fails the
staging property itself at step 41, when the copy under the lock rewrites
the word the solver picked.

Planted faults against the bound checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The faults are kept in formal/twins.tsv as the old and new text of one
place in the RTL. ``make formal-twins`` (scripts/formal_twins.py, not in
CI) plants each row in a copy of the repository, runs the row's proof
there, and then the row's simulation runs, in which the proof's bound
checker is bound. A row passes when the proof fails or stays undecided
and at least one of that checker's assertions fails. A proof that errs,
times out or leaves no status fails the row. Every set of runs is first run on
an unchanged copy, where it must pass with no assertion failing. The first
six rows are the faults of the table above, planted again from their
descriptions because the earlier copies were not kept. The last four add a
fault for each of the packer's tasks apart from the cover task, since no
fault of those had been recorded. The checker assertions of the packer's
tasks are those that the packer note lists.

============= =========== ================================ ============ ====================================
row           proof       fault                            proof        checker assertions that failed
============= =========== ================================ ============ ====================================
nco_hold      nco         a loop update applies on a beat  FAIL, step 3 ``a_coast_step`` in hold, lms_hold
                          with hold
bank_live     ctl_bank    bus writes go to the live bank   FAIL,        ``a_sector_bank`` in twin-ctl only
                                                           step 39
bank_copy     ctl_bank    an access completes while a      FAIL, step 2 ``a_copy_no_write`` in conflicts,
                          copy runs                                     copy_edges and twin-ctl,
                                                                        ``a_copy_bank`` in conflicts and
                                                                        twin-ctl
stage_lock    ctl_stage   a copy may start under the       UNKNOWN      ``a_stage_steady`` in conflicts,
                          capture lock                                  seq_stress (3 seeds) and twin-ctl
fifo_full     fifo        a due beat is written into a     FAIL, step 8 ``a_no_overflow``, ``a_count`` in
                          full FIFO                                     long_stall and the packer's
                                                                        overflow and backpressure
fifo_bypass   fifo        the FIFO's head bypass is        FAIL, step 5 ``a_order`` in backpressure and the
                          removed                                       packer's random and backpressure
pck_hole      pck order   a drop no longer drops the rest  FAIL,        ``a_drop_rest`` in the packer's
                          of its sector                    step 12      backpressure, pending and hole
pck_residue   pck frame   the residue outlives the end     FAIL, step 6 ``a_pack_order``,
                          beat                                          ``a_stream_order`` in all four
pck_count     pck size    the sample count of a sector     FAIL, step 6 ``a_close_bauds`` in all four
                          runs on across its start
pck_pending   pck drain   a pending close is never         FAIL, step 8 ``a_tlast_from_close``,
                          counted down                                  ``a_drain``, ``a_close_account``
                                                                        in backpressure, pending and hole
============= =========== ================================ ============ ====================================

The runs of the first four rows are top-level tests on their fixed seeds
(nco_hold also runs acq_hold and acq_asperity, bank_live also random),
and the ctl rows add ``make twin-ctl`` (below). The packer's rows run
random, backpressure, pending and hole of ``make test-pck``, and the FIFO
rows add one top-level test. In the last run every row passed, in about 5
minutes with two simulations at a time (``make formal-twins``). Each
faulted copy also failed the scoreboard and other checkers, which the
table leaves out. The proofs failed at the recorded steps, apart from the
full-FIFO fault, whose line was chosen again. Its PDR counterexample had 8
steps in this run and 9 in another, against the recorded 6.

The live-bank fault made every run of ``make test-top`` fail, through
the scoreboard and ``a_apb_shadow_bank`` of ``ous_ctl_chk``, but
``a_sector_bank`` failed in none of them. No top-level test writes the
zone table of a zone while a sector of that zone runs, and only such a
write shows the fault to that assertion. ``make twin-ctl`` reaches it.
It runs ``ous_ctl`` alone (formal/twins/ous_ctl_twin_tb.sv) with
``ous_ctl_stage_chk`` bound, and drives the pins that the bank and
staging proofs leave free at random in every cycle: APB, mostly with
zone-table words and ZONE_COMMIT of zones 0 and 1, the zone select among
those zones, and the status inputs, with the read gate in random runs.
Both banks of the two zones are written first, so that the staging never
holds an unknown word. A seed fails unless its 40,000 cycles reached sector
starts, copies, writes to the zone of a running sector, accesses during a
copy and lock cycles after a sector has ended. On the RTL seeds 1 to 3
pass, each with about 170 starts, 330 copies and 200 writes to the zone of
a running sector.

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
at the sector end. The runs
from a random register state use the same build with
``+verilator+rand+reset+2``, and the others start from zeros. The two builds
are separate make targets, so ``make -j2 coverage`` runs them side by side,
and the runs of both tops then share one pool of ``TB_JOBS`` processes.

The summary (scripts/coverage_summary.py) counts the points of the files
under rtl/ alone. A line or branch point counts once per instance, as
Verilator writes it, and each top must reach 90% of its line points and 90%
of its branch points. The merged figure counts each source position once,
as hit when any instance in either top hits it, and is reported but not
gated. The testbench and the checkers are compiled with coverage off
(dv/tb/coverage.vlt), which keeps their points out of the data and shortens
the build. One RTL exclusion stands in the same file: the constant
functions of ous_tl_csa (its lines 18 to 57), which size the carry-save
tree while the design elaborates and therefore never run in simulation.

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
``ous_1r``                540 of 545, 99.1%   632 of 648, 97.5%
``ous_2r``                576 of 582, 99.0%   670 of 686, 97.7%
both, by source position  532 of 537, 99.1%   633 of 640, 98.9%
========================= =================== ===================

Every cover point of the plan below was hit on each top that requires it
in the same run (``make coverage``, 51 runs of ``ous_1r`` and 46 of
``ous_2r``, all passing).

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

Each block keeps its deliberate test bugs in a table of its own
(dv/mutants/mutants.tsv for the front end, dv/mutants/det_mutants.tsv for
the detector). A row is a one-line fault drawn with ``shuf`` by
scripts/mutants.py from the RTL of a unit whose own tests pass, with its
fault taken from a fixed list of operators. The runner applies it to a copy
of the repository and runs the make target in its row, and the run counts
only when that target passes on an unmutated copy. A build error or a
time-out is never a kill.

``make mutants`` and ``make mutants-det`` judge every row of their table,
and CI runs both. A row with an empty note is killed when its target fails
on the mutant with the testbench's own verdict. A row whose note names a
proof ("equivalent: proved by make ...") is proved again in every run, in a
copy of its own, and counts only when that command prints "proved
equivalent". A row whose note starts with "waived:" counts as waived, and a
table with more than two waived rows fails. Every other outcome fails the
run: a survivor, a mutant that does not build, a time-out, a note of another
form, or a row whose text is gone or found on more than one line. A row
whose line moved is followed to the one line that holds its text and is
printed as moved. Each run ends with a count line.

===================== ===== ====== ====== ====== ======
table                 rows  killed proved waived failed
===================== ===== ====== ====== ====== ======
front end             31    24     5      2      0
detector              31    23     6      2      0
===================== ===== ====== ====== ====== ======

The proofs are of three kinds. ``make mutant-prove ID=n METHOD=cells``
proves the mutated module equal to the original with the equivalence cells
of Yosys, the passes that eqy's SAT strategy runs, over the whole flattened
module: SAT over two cycles, then induction over any state in which the
matched registers agree (front-end rows 5, 20 and 26, where a wider sign
extension is cut back to the same width, and detector rows 7, 10 and 11,
widened zero pads). Each takes 14 to 25 s on 8 cores. Without ``METHOD``
the target proves the same rows with eqy, which proves each partition on
its own: rows 5, 20 and 26 took 301, 301 and 1,716 s on two cores, and row
10 had not finished after eight minutes on 8 cores, so CI runs the first
method. It reports "not proved" for a pad of ones on the line of row 10.

``VALID=output`` proves the module equal at the ports where the other
outputs count only while ``output`` is high. The valid must match in every
cycle after reset and the data while it is set. The proof runs k-induction
to depth 24 beside PDR after merging the logic the two copies share (front
-end row 30, the reset value of a CORDIC angle register whose valid resets
to 0, and detector rows 9 and 12, the pair index of the LLR unit, whose
outputs are a write into the output buffer). ``QUALIFY=output:valid,...``
compares each named output only while its own valid is high and every
other output in every cycle (detector row 2, the last-window flag that the
output buffer loads only at a forward start). ``START=output:bit:clear_bit
UNDEFINED=outputs`` lets the named outputs differ until the original first
shows the start bit with the clear bit low, because the datapath
specification leaves them undefined until then, and compares every other
output in every cycle (front-end row 34, the sample-index register, which
the first start beat overwrites). Each qualified mode reports "not proved"
on a fault that is not equivalent: an inverted register input for
``VALID``, rows 1 and 2 for ``START`` and detector row 1 for ``QUALIFY``.

Four rows are waived as equivalent at the ports, two in each table, each
with its reason: front-end rows 9 and 24 of the timing loop, and detector
rows 4 (the reset value of the branch metric unit's valid) and 21 (the
reset value of the output unit's last engine). Port traces of every change
(``PORT_TRACE=1`` on the top-level benches, ``DET_ENG_TRACE=1`` on the
engine bench) are identical on the original and on each mutant over every
run of ``test-top`` and ``test-top-2r`` (rows 9 and 24), of ``test-det``
and ``test-chain`` (row 21) and of ``test-det-eng`` with 150 more runs and
2,122 resets at random points (row 4), and ``reset_loop``,
``reset_first`` and ``reset_any`` were written to look for a difference
after a reset. None was found, and none of the four has a proof.

The tables have changed since they were drawn. The first runner judged a
build by ``-Wall`` lint, so it dropped front-end rows 5, 11 and 21 as not
building, and row 20 the same way before it was committed. All four compile
with warnings and came back under their own numbers once the runner
compiled instead. Row 17 (the reset of the DC accumulator in ``ous_fe``)
left because its text occurs seven times in its file and the runner could
not follow it when the line moved. Row 23 was later drawn on the same
statement with the same fault, and row 35 restores row 17 as it was. Rows
3 (the NCO's carry pick) and 22 (its clamp pick) left with the NCO's carry
and clamp, and no line of ``ous_nco`` does their job now. Row 29 (the
CORDIC's stage loop made to run no iteration) and detector row 8 (the LLR
unit's output loop) still do not build, because the blocks of the loop are
read by name after it. Front-end rows 19 to 24, 31 and 34 and detector row
31 were drawn as replacements. Two faults were rewritten on the line that
now does their job, with the fault unchanged: front-end row 8 takes the
zone in the pending-close word, and detector row 3 resets both windows'
valid bits of the output buffer. Rows 12, 23, 25, 28, 31 and 35 of the
front end and 15, 26, 28 and 32 of the detector have text that occurs
more than once in their file, so they point at their exact line.

Detector row 32 was written by hand, not drawn. It moves the forward
start's half pointer in every cycle without a start, so a forward pass
waits a cycle whenever the cycles since the engine's last forward start
have the wrong parity. Only a check of the cycle each pass starts sees
it: the engine bench's schedule model kills it in every run of
``test-det-eng``, and so does the ``alone`` run of ``test-det``.

A top-level row names the runs of its suite that kill it
(``make mutants-find IDS=...`` runs the whole suite on a mutant and lists
the runs that fail), so the runner needs only those runs, with half the
machine's cores, and two at least, running rows and proofs side by side. A
build, test or baseline is stopped after 900 s and a proof after 3600 s,
and either counts as failed.

Two-reader acquisition and LMS
------------------------------

``make targets-2r-acq`` runs the reduced two-reader set with acquisition in
front and LMS on (step shift 3), and the Python datapath copy, which
follows the two-reader rules of the datapath specification, matches the
block bit for bit in every sector, with each reader demodulated at its own
offset, the phasors combined through the joint taps, and both equalizers
adapting from the joint output's error. The SV model follows the same
rules, and the ``ous_2r`` tests ``acq_2r``, ``acq_asperity_2r``,
``acq_fail_2r``, ``lms_hold_2r``, ``lms_snap_2r``, ``zone_switch_2r`` and
``nco_handoff`` compare the block with it. In ``make test-top-2r`` the
stream, every register read and both readers' tap snapshots agree with the
model in all of them.
