# Ouessant-RC

Ouessant-RC is the timing front end of a hard-disk read channel. It takes
one beat of 8 ADC samples every 333 MHz cycle from a reader sampled at a
fixed 2.667 GS/s, equalizes it at the ADC rate, acquires the phase and
frequency of the preamble, finds the baud instants with an NCO and
interpolated timing recovery, slices the interpolated samples, and delivers
equalized baud samples with tentative decisions on an AXI4-Stream port. A
sync-mark stamp gives the baud index and the NCO phase of the mark in
1/64-sample steps. It ships as `ous_1r` for one reader and `ous_2r` for two
readers that share one NCO and are combined by a joint equalizer.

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
  ACQ_FAIL and mark the sector bad. Each sector's estimate can be read back.
- NCO with a 24-bit step and a 25-bit phase, and 8 cubic Farrow
  interpolators with a 6-bit fractional phase, 0 to 7 bauds a cycle.
- Look-ahead DFE slicer on a programmable 3-tap target, Mueller-Muller
  detector as a select-and-add, PI loop filter with three gears. The loop
  from interpolator output back to the NCO takes 5 cycles in `ous_1r` and
  8 in `ous_2r`, NCO to NCO 9 and 12.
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
| `rtl/` | Verilog-2005 RTL, `ous_1r.f` and `ous_2r.f` file lists, include files in `rtl/include/` |
| `dv/` | testbench, reference models, unit testbenches, bound checkers (`dv/sva/`), mutation table |
| `formal/` | proof of the packer at 4 lanes |
| `doc/` | interface and datapath specification, unit notes, design review, verification, timing, results, known issues |
| `sw/` | C register header `ous_regs.h` |
| `syn/` | timing constraints |
| `tools/` | the team's simulator, synthesis, router and equivalence commands (see `tools/README.rst`) |
| `scripts/` | CI summary, mutant draw, run and proof, coverage summary, the generator of the Farrow power table |

## Running

`make ci` is the test command. It runs lint and the synthesis read-through
on both tops, the model self-test, the unit tests, the packer proof, the
top-level tests of both tops, the reduced target sets, line and branch
coverage, and the mutants, and ends with one `N passed, N failed` line.
`.ci/run` takes each open tool from PATH or installs it from Debian's
packages or PyPI, installs the Python packages of
`dv/model/requirements.txt` when they are missing, checks the team's tools
with `tools/check.sh`, and calls it. It stops before the checks only when
something it needs cannot be installed (slang, SymbiYosys and the Yosys
slang front end have no package in the registries CI reaches).

Single targets include `make lint`, `make elab`, `make test-top`,
`make test-top-2r`, `make test-acq`, `make test-itp`, `make test-pck`,
`make test-model`, `make formal-pck`, `make targets`, `make targets-2r`,
`make coverage` and `make mutants`. Outside CI: `make synth` (both tops),
`make targets-full` and `make targets-2r-full` (2,000 sectors each),
`make targets-lms`, `make study-bounds`, `make study-loop`, `make study-ppm`
and `make study-wordlength`.

## Measured results

| result | figure | make target |
| --- | --- | --- |
| synthesis at 3.0 ns, ASAP7 slow corner | no negative slack on either top; `ous_1r` 109,134 cells, worst +189 ps; `ous_2r` 212,120 cells, worst +50 ps | `make synth` |
| interpolator output to NCO, NCO to NCO | 5 and 9 cycles (`ous_1r`), 8 and 12 (`ous_2r`), measured at the top level | `make test-top`, `make test-top-2r` (`loop_latency`) |
| RTL against the Python copy of the datapath, `ous_1r` | bit-exact in every sector, acquisition registers and baud instants included | `make targets`, `make targets-full` |
| acquisition phase error at baud 120 within 4% T (target 99% of sectors) | 55.8% of 2,000 sectors, missed; the Cramer-Rao bound is 0.042 to 0.056 T | `make targets-full`, `make study-bounds` |
| acquisition frequency error within 100 ppm (target 99%) | 11.5% of sectors, median 493 ppm, missed; the bound is 583 to 787 ppm | `make targets-full` |
| tracking RMS timing error (target 0.03 T) | median 0.061 T without a slip, missed | `make targets-full` |
| cycle slips (target none) | in 547 of 2,000 sectors, missed | `make targets-full` |
| output SNR within 0.5 dB of the floating-point model | 1,254 of 2,000 sectors, missed | `make targets-full` |
| sync index exact | 1,789 of 2,000 sectors | `make targets-full` |
| `ous_2r` against the Python copy, 2,000 sectors | bit-exact in every sector; with acquisition and LMS on, bit-exact in the 12 sectors of the reduced set | `make targets-2r-full`, `make targets-2r-acq` |
| `ous_2r` gain of two readers over one | 1.64 dB mean (model 1.89 dB), acquisition bypass | `make targets-2r-full` |
| RTL line and branch coverage points by the `ous_1r` top-level tests | 93.8% and 98.0% | `make coverage` |
| mutants | 24 of 30 killed, 4 proved equivalent, 2 waived as equivalent at the ports | `make mutants` |

All target figures are at the requirements' 16 dB input SNR. The
`ous_1r` figures come from a run with acquisition in front and LMS off,
and the `ous_2r` figures from a run in acquisition
bypass. The loop gains are the target harness's programming, described
with the study that chose them in `doc/results.rst`. Layout (`make pnr`),
equivalence of the routed netlist and the gate-level test have not been
run. Known issues are listed in `doc/known_issues.rst`.
