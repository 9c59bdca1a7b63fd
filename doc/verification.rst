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
  ADC beat to the bus that enters the packer, with every loop latency;
- a control and packer model (register file, two-bank zone table, staging
  copy timing, read-gate sequencer, status and interrupt, packer and FIFO
  with drops and pending closes) driven by the observed TREADY handshakes;
- a scoreboard that compares every stream beat (TDATA, TUSER, TKEEP, TLAST),
  every register read and PSLVERR, and status and ``irq``;
- a cycle watchdog that fails a test that hangs.

A NumPy floating-point model (dv/model) with ideal band-limited
interpolation at the true bit instants replays dumped stimuli for the
requirement targets. Its results are on the results page.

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

Bound checkers (dv/sva) carry the invariants as concurrent assertions:
one slot per NCO instant, phase continuity except at an epoch change, the
step frozen under hold, strictly increasing timestamps, AXI4-Stream and APB
rules, FIFO never written full or read empty, TLAST count against closes,
at most one sync verdict per sector, and on ous_2r the joint equalizer bus
three cycles behind the slots with every joint sample recomputed from the taps.

Test suites
-----------

==================== ============================== =================================================
make target          what runs                      checks
==================== ============================== =================================================
``test-top``         28 top-level runs of ous_1r    every stream beat, register read and status bit
                     on fixed seeds, two of them    against the models, with the bound checkers on
                     from a random register state
``test-top-vlt``     the same runs under Verilator  as above, with line coverage
``test-itp``         16 unit runs of ous_itp        every slot, lane, mu, index, epoch, P, C and S
                                                    against an independent model
``test-pck``         20 unit runs of ous_pck        every stream beat and event against an
                                                    independent model
``test-top-2r``      17 top-level runs of ous_2r:   as ``test-top``, on the two-reader model
                     its own tests, ten ous_1r
                     tests and one run from a
                     random register state
``test-top-2r-full`` 36 runs of ous_2r, every       as above (not in CI)
                     ous_1r test among them
``test-model``       the datapath model self-test   properties that follow from the specification
``formal-pck``       the packer proof at 4 lanes    order (unbounded), frame, size and drain
                                                    (bounded, see the packer note)
``targets``          48 seeded sectors              samples and decisions bit-exact against the
                                                    Python datapath; requirement targets against
                                                    the float model (misses listed, not failed)
``targets-2r``       12 seeded two-reader sectors   as ``targets``, through ous_2r, with the gain
                     through ous_2r                 of two readers over one
``targets-selftest`` the harness self-test          channel, noise, interpolator and estimator,
                                                    second reader, two-reader model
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
osr125/200/333 readback sectors in acquisition bypass at OSR 1.25, 2.0, 3.33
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
close_lost     one-cycle read gates under a long stall, pending closes up to 255
reset_mid      reset alone in mid-traffic, then an APB access and a read gate in
               the first cycle after reset
random_init    a start from a random register state
phase_clamp    the phase clamp at S = 3.33 with a large positive adjustment
loop_latency   interpolator output to NCO and NCO to NCO latencies, measured
hold           asperity and dropout holds in tracking
step_sat       the step register driven into both limits
weak_sector    a third-amplitude sector after a strong one: no hold, and the gain
               loop levels it
random         random sectors, zones, backpressure and register traffic
============== ===================================================================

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
interpolator output to NCO), ``hold``, ``random``, ``reset_mid`` and
``random_init``. ``test-top-2r-full`` adds the rest.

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
=============================== ===========================================
