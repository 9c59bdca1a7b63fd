# Ouessant-RC

Ouessant-RC is the timing front end of a hard-disk read channel. It takes
one beat of 8 ADC samples every 333 MHz cycle from a reader sampled at a
fixed 2.667 GS/s, equalizes it at the ADC rate, acquires the phase and
frequency of the preamble, finds the baud instants with an NCO and
interpolated timing recovery, slices the interpolated samples, and delivers
equalized baud samples with tentative decisions on an AXI4-Stream port,
with the sector's zone as TDEST. A
sync-mark stamp gives the baud index and the NCO phase of the mark in
1/64-sample steps. It ships as `ous_1r` for one reader and `ous_2r` for two
readers that share one NCO and are combined by a joint equalizer.

Release 1.2. Since 1.1 the reset synchronizer samples `rst_n` on both
edges, so every port output changes only at a clock edge and a neighbour
that is not reset with the block sees its reset as a register change, and
two-reader acquisition takes the clamped reader offsets. Synthesis,
layout, equivalence, the gate-level runs, both full target sets, coverage
and the mutants have passed again on this design.

```
                               +-> ous_acq (preamble phase and frequency) --+
                               |                                            v
 adc_data -> ous_fe -> ous_fse -+-> look-ahead -> ous_itp -> [ous_jeq] -> ous_tl -> ous_sm -> ous_pck -> AXI4-Stream
 8 x 6 b     DC, gain,  16-tap       delay         NCO +      2x5 joint   DFE       sync      packer,
 (per        TA, drop   FIR,         20 beats      8 Farrow   taps,       slicer,   mark      64-beat FIFO
  reader)               LMS ^                      per reader ous_2r      MM TED,
                            |                        ^        only        PI loop
                            |                        +------- A, dS -------+
                            +------------- LMS error sign -----------------+
 APB4, rd_gate, zone_sel -> ous_ctl (registers, two-bank zone table, staging, sequencer, tap snapshot) -> irq
```

## Features

- 8 lanes of 6-bit ADC samples a cycle per reader, one clock of 333 MHz,
  no clock crossing.
- Front end with DC-offset and gain loops, a thermal-asperity detector and
  a dropout detector on the magnitude before the gain. Either one raises
  hold, and the loops coast while it is raised.
- 16-tap, 8-lane fractionally spaced FIR at the ADC rate, taps per zone,
  adapted by sign-sign LMS from one baud a beat with a regressor
  interpolated at that baud's phase. The taps in use can be read as a
  consistent snapshot.
- Feed-forward preamble acquisition ahead of the look-ahead delay: block
  phasors of the 2T preamble, lag products for the frequency, a pipelined
  CORDIC, and a hand-off at a fixed baud with a step estimate and a
  zero-phase jump. Failures (deadline, small magnitude, sector end) raise
  ACQ_FAIL and mark the sector bad. Each sector's estimate, and whether the
  hand-off skipped or repeated a preamble baud, can be read back.
- NCO with a 24-bit step and a 25-bit phase, and 8 cubic Farrow
  interpolators with a 6-bit fractional phase, 0 to 7 bauds a cycle. Every
  loop adjustment is placed whole within the beat it reaches or the next
  one: an adjustment that moves an instant before the next beat gives its
  own beat one more instant, so nothing waits in a carry.
- Look-ahead DFE slicer on a programmable 3-tap target, Mueller-Muller
  detector as a select-and-add, PI loop filter with three gears, and a
  per-zone frequency limit around the step at the start of tracking, with
  its own status bit. The loop from interpolator output back to the NCO
  takes 5 cycles in `ous_1r` and 8 in `ous_2r`, NCO to NCO 9 and 12.
- `ous_2r`: per-reader phase offsets of up to 2 samples either way in
  1/64-sample steps, both banks driven by one NCO, the 2x5-tap joint
  equalizer at baud rate, acquisition on both readers through the joint
  equalizer's response, and LMS on both equalizers from the combined error.
- Sync-mark detector with a 32-bit pattern, Hamming tolerance and a window,
  stamped with the baud index, the sample index and mu.
- Packer with a 64-beat output FIFO. Any dropped beat drops the rest of its
  sector, which closes bad, and up to 255 pending closes keep one TLAST per
  read gate.
- APB4 register file with 16 double-buffered zone sets, staging with a
  zone-error sector for a stale or loading zone, and an interrupt.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `ous_1r.f`, `ous_2r.f` and `ous_det.f` file lists, include files in `rtl/include/` |
| `dv/` | testbench, reference models, unit testbenches, bound checkers and cover modules (`dv/sva/`), RAM macro models (`dv/macro/`), gate-level benches (`dv/gate/`), mutation tables; the detector's testbench, models and unit benches in `dv/det/`, the chained run in `dv/chain/`, test inputs in `dv/tests/cases/` |
| `formal/` | proofs of the packer at 4 lanes, the NCO's coast invariant, the zone banks and staging, and the output FIFO |
| `doc/` | interface and datapath specification, unit notes, design review, verification, timing and layout, results, known issues; the detector's pages in `doc/detector/` |
| `sw/` | C register headers `ous_regs.h` and `ous_det_regs.h` |
| `syn/` | timing constraints |
| `pnr/` | layout settings for the OpenROAD flow scripts and their hooks |
| `tools/` | the team's simulator, synthesis, router and equivalence commands (see `tools/README.rst`) |
| `scripts/` | CI summary, mutant draw, run and proof, coverage summary, layout report, the generator of the Farrow power table |

## Running

`make ci` is the test command. It runs lint and the synthesis read-through
on the three tops, the model self-tests, the unit tests, the proofs, the
top-level tests of every top (the front end's also on the RAM macro
models), the chained run, the reduced target sets, line, branch and
cover-point coverage of the front end's tops, and every mutant row of both
blocks, side by side within the machine's cores, and ends with the wall
time of each stage and one `N passed, N failed` line. `.ci/run` takes each
open tool from PATH or installs it from Debian's packages or PyPI, installs
the Python packages of `dv/model/requirements.txt` when they are missing,
checks the team's tools with `tools/check.sh`, and calls it. It stops
before the checks only when something it needs cannot be installed
(slang, SymbiYosys and the Yosys slang front end have no package in the
registries CI reaches).

Single targets include `make lint`, `make elab`, `make test-top`,
`make test-top-2r`, `make test-top-macro`, `make test-acq`, `make test-itp`,
`make test-pck`, `make test-model`, `make formal`, `make targets`,
`make targets-2r`, `make coverage` and `make mutants`. Outside CI:
`make synth` (the three tops), `make pnr` (layout and equivalence of the
front end's two tops),
`make gate` (gate-level runs of both tops), `make gate-reset-rtl` (the
gate-level reset bench on the RTL), `make formal-twins` (planted
faults against the proofs and their checkers), `make targets-full` and
`make targets-2r-full` (2,000 sectors each), `make targets-lms`,
`make study-bias`, `make study-slips`, `make study-bounds`,
`make study-loop`, `make study-ppm` and `make study-wordlength`.

## Measured results

| result | figure | make target |
| --- | --- | --- |
| synthesis at 3.0 ns, ASAP7 slow corner | no negative slack on either top; `ous_1r` 120,380 cells, worst +87 ps; `ous_2r` 223,113 cells, worst +32 ps | `make synth` |
| layout of both tops, whole | every net routed (153,409 and 295,111); no router DRC violation; no negative setup or hold slack at the slow (WC) or fast (BC) corner, with 20 ps of hold uncertainty and the reset's assertion timed to the ports: worst setup +505 ps and +284 ps at WC, worst hold +7.9 ps and +8.3 ps at BC | `make pnr` |
| routed netlists against the RTL | proved equal on both tops, macros at their pins | `make pnr` |
| gate-level runs of the synthesized tops | two top-level tests of `ous_1r` and one of `ous_2r` pass, and on both every control output is known from the edge that enters reset, started from X | `make gate` |
| interpolator output to NCO, NCO to NCO | 5 and 9 cycles (`ous_1r`), 8 and 12 (`ous_2r`), measured at the top level | `make test-top`, `make test-top-2r` (`loop_latency`) |
| NCO placement rule | every loop adjustment and hand-off jump takes full effect by the end of the beat after it, and each baud's instant equals the model's, at steps 8/7 (clamped), 65/56, 8/6, 8/5, 2, 8/3 and 3.75 | `make test-top` (`nco_steps`, `nco_handoff`), `make test-itp` |
| RTL against the Python copy of the datapath | bit-exact in every sector of both tops, acquisition registers and baud instants included: 2,000 of 2,000 (`ous_1r`) and 2,000 of 2,000 (`ous_2r`, acquisition in front) | `make targets-full`, `make targets-2r-full TGT2_BYPASS=0` |
| acquisition phase error at baud 120 within 4% T (target 99% of sectors) | 55.4% (`ous_1r`), 64.9% (`ous_2r`), missed; the Cramer-Rao bound is 0.042 to 0.056 T | `make targets-full`, `make targets-2r-full TGT2_BYPASS=0`, `make study-bounds` |
| acquisition frequency error within 100 ppm (target 99%) | 10.8%, median 517 ppm (`ous_1r`), 12.6%, median 398 ppm (`ous_2r`), missed; the bound is 583 to 787 ppm | as above |
| tracking RMS timing error (target 0.03 T) | median 0.056 T without a slip, met in 1 of 2,000 (`ous_1r`); 0.041 T, met in 140 (`ous_2r`); missed | as above |
| cycle slips (target none) | in 75 of 2,000 sectors (`ous_1r`) and 14 (`ous_2r`), missed; none with the written bits as decisions | as above, `make study-slips SLIP_SECTORS=2000` |
| output SNR within 0.5 dB of the floating-point model | 1,870 of 2,000 (`ous_1r`), 1,960 (`ous_2r`), missed | as above |
| sync index exact | 1,968 of 2,000 (`ous_1r`), 1,990 (`ous_2r`), missed | as above |
| sync fractional phase within 1/32 T | 690 of 2,000 (`ous_1r`), 892 (`ous_2r`), missed | as above |
| `ous_2r` gain of two readers over reader 0 alone | 1.86 dB mean (model 1.61 dB) | `make targets-2r-full TGT2_BYPASS=0` |
| frequency limit at 2,000 ppm of the step, first 500 sectors, earlier target | slips 427 without it, 413 with it | `make targets-full TGT_FULL_SECTORS=500 TGT_FLIM=2000` |
| RTL line and branch coverage points | 99.1% and 97.5% (`ous_1r`), 99.0% and 97.7% (`ous_2r`), every cover point of the test plan hit | `make coverage` |
| proofs | 9 of 9 pass: the packer's 5 tasks, the coast invariant, the zone banks, the staging and the output FIFO | `make formal` |
| planted faults of the proofs | 10 of 10: each proof fails on its fault, and so does one of its bound checker's assertions in simulation (for bus writes to the live bank only in `make twin-ctl`, not in the top-level tests) | `make formal-twins` |
| mutants | 31 rows: 24 killed, 5 proved equivalent again in the run, 2 waived as equivalent at the ports | `make mutants` |
| CI | 870 checks passed, 0 failed, from a clean clone with an empty HOME: in 4 minutes 43 seconds on 8 cores (four targets at once), and in 19 minutes 49 seconds held to 2 of those cores by CPU affinity (one target at a time) | `make ci` |

All target figures are at the requirements' 16 dB input SNR, with
acquisition in front and LMS off. The loop gains and the acquisition
window are the target harness's programming, described with the studies
that chose them in `doc/results.rst`. Both tops go through layout whole,
not unit by unit. Known issues, every missed target with its best figure
among them, are listed in `doc/known_issues.rst`.

## Soft detector `ous_det`

The first companion of the front end is a soft-output detector with
pattern-dependent noise prediction, usable alone or chained to the front
end's stream by wires (its TDEST selects the detector's profile). It runs a
window-parallel max-log-MAP detector on a 16-state trellis: each sector is
cut into windows of 128 bauds, and six engines each run a backward and a
forward radix-4 recursion, two bauds a cycle, with 32 bauds of warm-up on
either side. Every baud comes out with an 8-bit LLR and its hard decision,
framed like the input.

```
 s_axis (8 x 8-bit samples,  -> ous_det_in ------> 6 x ous_det_eng --------> ous_det_out -> m_axis (8 LLRs,
  TKEEP, TLAST, TDEST)          skid buffer,      branch metrics,          order FIFO,     hard bits,
                                windows of 128,   backward ACS + beta      packing,        TKEEP, TLAST)
                                dispatch in turn, LIFO, forward ACS +      8-beat FIFO
                                order FIFO        LLR unit, 2-window
                                                  output buffer
 APB4 -> ous_det_ctl (registers, 16 two-bank profiles, two active sets, loader) -> irq
```

Features:

- 16-state trellis, branch metric of 8 whitened samples a baud (three
  taps per class of three bits) and 32 branch means, with a bias per class;
  modulo state metrics of 12 bits with the bound stated in the
  specification.
- Windows of 128 bauds with 32-baud warm-ups, an odd sector padded by one
  silent baud, and no information carried from one sector to the next.
- 16 double-buffered profile entries with a commit and valid bits, two
  active sets shared by consecutive sectors on one profile.
- Framing rules for empty, odd and malformed sectors, an invalid profile
  and the first sector after a reset, each closing with the bad flag where
  the specification says; a per-sector count of saturated LLRs.
- Register header `sw/ous_det_regs.h`, and a training procedure for the
  profiles (`doc/detector/training.rst`).

Single targets: `make test-det`, `make test-det-eng`, `make test-det-in`,
`make test-det-ctl`, `make test-det-model`, `make targets-det`,
`make test-chain` and `make mutants-det` (in CI); `make synth-det`,
`make test-det-full`, `make test-det-known`, `make test-det-verilator`,
`make targets-det-full`, `make study-det-ber`,
`make study-det-wordlength` and `make test-chain-full` outside it.

| result | figure | make target |
| --- | --- | --- |
| RTL against the Python bit-true model | bit-exact in 15 of 15 sectors of the CI set, and in 306 of 306 sectors (134,130 beats, most of 4,128 bauds) of a longer set | `make targets-det`, `make targets-det DET_SHORT_SECTORS=300 DET_SHORT_BAUDS=4128 DET_SEED=7` |
| bit-true model against the floating-point model at BER 1e-4 (target within 0.2 dB) | 0.00, 0.02 and 0.02 dB at PW50/T 1.6, 2.0 and 2.6 | `make study-det-ber` |
| gain of PDNP over one class without prediction | 1.02, 1.32 and more than 7.4 dB at PW50/T 1.6, 2.0 and 2.6 | `make study-det-ber` |
| chained run `ous_1r` into `ous_det`, 22 dB, PW50/T 2.0 | both blocks bit-exact against their models; BER 9.0e-6 (37 errors in 4,096,000 data bits) | `make test-chain-full` |
| latency, TLAST in to TLAST out, output ready (target at most 200 cycles) | at most 162 cycles for a sector alone, with every output beat in the cycle the timing model gives (392 sectors of 0 to 4,384 bauds); no bound under back-to-back sectors, and up to 225 measured over 40 seeds of 40 random back-to-back sectors, missed | `make test-det`, `make test-det-known DET_KNOWN_RUNS="latency:15 ... latency:54"` |
| one input beat a cycle with the output ready (target for sectors of two windows or more) | no stall for back-to-back 4,096-baud sectors; shorter sectors stall, missed | `make test-det`, `make test-det-known` |
| mutants | 31 rows: 23 killed, 6 proved equivalent again in the run, 2 waived as equivalent at the ports | `make mutants-det` |

The misses and the checks not yet run are in `doc/known_issues.rst`.

