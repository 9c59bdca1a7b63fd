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
  offset, speed modulation, asperities and dropouts);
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
requirement targets. Its results are on the results page.

Bound checkers (dv/sva) carry the invariants as concurrent assertions:
one slot per NCO instant, phase continuity except at an epoch change, the
step frozen under hold, strictly increasing timestamps, AXI4-Stream and APB
rules, FIFO never written full or read empty, TLAST count against closes,
at most one sync verdict per sector, and in the equalizer the taps frozen
33 cycles after a beat with hold and still while LMS_EN is clear.

Each run starts with the reset released and asserts it by an edge after
two clock edges, with the checkers off until then. From a random register
state the synchronized reset may start low, and a fall of ``rst_n`` at time
0 then gives it no edge. From the edge on, TVALID, TLAST, PREADY, PSLVERR
and ``irq`` are checked every 0.1 ns until ``rst_n`` rises, and then at
every clock while the logic is in reset.

Readback sectors place the ideal instant of bit 0 (its cell boundary plus
the equalizer delay) on an NCO instant, which the datapath model predicts
from the NCO state on idle beats. This stands in for the zero-phase start,
as in the target harness, so that the Mueller-Muller loop does not hang
near half a baud. Each run prints how many readback sectors found the
sync mark.

Test suites
-----------

==================== ============================== =================================================
make target          what runs                      checks
==================== ============================== =================================================
``test-top``         36 top-level runs of ous_1r    every stream beat, register read and status bit
                     on fixed seeds, two of them    against the models, with the bound checkers on
                     from a random register state
``test-top-vlt``     the same runs under Verilator  as above, with line coverage
``test-itp``         16 unit runs of ous_itp        every slot, lane, mu, index, epoch, P, C and S
                                                    against an independent model
``test-pck``         22 unit runs of ous_pck        every stream beat and event against an
                                                    independent model
``test-model``       the datapath model self-test   properties that follow from the specification
``formal-pck``       the packer proof at 4 lanes    order (unbounded), frame, size and drain
                                                    (bounded, see the packer note)
``targets``          48 seeded sectors              samples and decisions bit-exact against the
                                                    Python datapath; requirement targets against
                                                    the float model (misses listed, not failed)
``targets-lms``      the 48 sectors with LMS on     as ``targets``, against the Python datapath
                     (step shift 3, not in CI)      with its LMS
``targets-selftest`` the harness self-test          channel, noise, interpolator and estimator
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
osr125/200/333 readback sectors in acquisition bypass at OSR 1.25, 2.0, 3.33, zones
               from the equalizer design; at least two of three must find the mark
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
============== ===================================================================

The output SNR of ``lms_pw50`` is measured on the channel's written bits:
``10 log10(sum d_k^2 / sum (y_k - d_k)^2)`` with ``d_k`` the zone's target
applied to the bits and ``y_k`` four times the stream sample. Bauds are
matched to bits from the placed baud of bit 0, and the offset within 4
bauds that best matches the tentative bits is taken in each window. A slip
of the loop therefore counts as noise, in both runs alike.

Mutation testing
----------------

The mutation table (dv/mutants/mutants.tsv) holds deliberate test bugs: one
-line faults drawn with ``shuf`` by scripts/mutants.py from the RTL of the
units whose own tests pass, half of them in control logic. Each is applied
to a copy of the repository and run against the make target in its row;
the run counts only when that target passes on an unmutated copy. A build
error or a time-out is never a kill.

A row whose mutant compiles (warnings allowed) stays in the table. The
table holds 22 rows drawn for ``ous_itp``, ``ous_pck``, ``ous_tl``,
``ous_sm``, ``ous_ctl`` and ``ous_fe``, in proportion to their size. In the
last ``make mutants`` run 18 were killed, 2 were proved equivalent by eqy
(``make mutant-prove ID=n``), and 2 are waived as equivalent at the ports,
each with its reason in the table. Rows for the equalizer, the
acquisition unit, LMS and the second reader come with those units.

Planned tests
-------------

These cases wait for the units that are not built yet. Their rules are
already in the specification.

=============================== ===========================================
case                            unit
=============================== ===========================================
acquisition at OSR 1.25 within  ous_acq: hand-off at the fixed NCO baud
120 bauds (DR-2)                settle + W, projected from P_s + k S
hold between window end and     ous_acq: hand-off deferred to the first
hand-off (DR-4)                 beat without hold, jump re-projected
frequency estimate at 16 dB     ous_acq: 16-baud blocks, lag of half the
(DR-8)                          block count, figure against the target
asperity in mid-preamble        ous_acq: blocks numbered through the gap,
(R2-3)                          pairs L apart on either side, window
                                extended, phase from the mean accepted
                                position
asperity during preamble        ous_acq with ous_fe: blocks under hold
acquisition                     discarded
reader offset wrapping across   ous_2r: offset carry moves the window one
a sample boundary               sample later
=============================== ===========================================
