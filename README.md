# Ouessant-RC

Ouessant-RC is the timing front end of a hard-disk read channel. It takes
one beat of 8 ADC samples every 333 MHz cycle from a reader sampled at a
fixed 2.667 GS/s, equalizes it at the ADC rate, finds the baud instants with
an NCO and interpolated timing recovery, slices the interpolated samples,
and delivers equalized baud samples with tentative decisions on an
AXI4-Stream port. A sync-mark stamp gives the baud index and the NCO phase
of the mark in 1/64-sample steps.

```
 adc_data -> ous_fe -> ous_fse -> look-ahead -> ous_itp -> ous_tl -> ous_sm -> ous_pck -> AXI4-Stream
 8 x 6 b     DC, gain,  16-tap     delay         NCO +       DFE       sync      packer,
             TA, drop   FIR        20 beats      8 Farrow    slicer,   mark      64-beat FIFO
                                                   ^         MM TED,
                                                   |         PI loop
                                                   +--- A, dS ---+
 APB4, rd_gate, zone_sel -> ous_ctl (registers, two-bank zone table, staging, sequencer) -> irq
```

## Features

- 8 lanes of 6-bit ADC samples a cycle, one clock of 333 MHz, no clock
  crossing.
- Front end with DC-offset and gain loops, a thermal-asperity detector and
  a dropout detector on the magnitude before the gain. Either one raises
  hold, and the loops coast while it is raised.
- 16-tap, 8-lane fractionally spaced FIR at the ADC rate, taps per zone,
  adapted by sign-sign LMS from one baud a beat with a regressor
  interpolated at that baud's phase. The taps in use can be read as a
  snapshot.
- NCO with a 24-bit step and a 25-bit phase, and 8 cubic Farrow
  interpolators with a 6-bit fractional phase, 0 to 7 bauds a cycle.
- Look-ahead DFE slicer on a programmable 3-tap target, Mueller-Muller
  detector as a select-and-add, PI loop filter with three gears. The loop
  from interpolator output back to the NCO takes 5 cycles, NCO to NCO 9.
- Sync-mark detector with a 32-bit pattern, Hamming tolerance and a window,
  stamped with the baud index, the sample index and mu.
- Packer with a 64-beat output FIFO, overflow with the bad flag, and up to
  255 pending closes, so every read gate gives exactly one TLAST.
- APB4 register file with 16 double-buffered zone sets, staging with a
  zone-error sector for a stale or loading zone, and an interrupt.

Not built yet: the acquisition unit (zones run in acquisition-bypass mode,
where the loop closes at a programmed baud) and the
dual-reader variant `ous_2r` with its joint equalizer. Their zone fields and
the rules that other units depend on are already in the specification.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `ous_1r.f` file list, include files in `rtl/include/` |
| `dv/` | testbench, reference models, unit testbenches, bound checkers (`dv/sva/`), mutation table |
| `formal/` | proof of the packer at 4 lanes |
| `doc/` | interface and datapath specification, unit notes, design review, verification, timing, results |
| `sw/` | C register header `ous_regs.h` |
| `syn/` | timing constraints |
| `tools/` | the team's simulator, synthesis, router and equivalence commands (see `tools/README.rst`) |
| `scripts/` | CI summary, mutant draw and run, the generator of the Farrow power table |

## Running

`make ci` is the test command. It runs lint, the synthesis read-through,
the unit and top-level tests, the packer proof, the reduced target set and
the mutants, and ends with one `N passed, N failed` line. `.ci/run`
takes each open tool from PATH or installs it from Debian's packages or
PyPI, installs the Python packages of `dv/model/requirements.txt` when they
are missing, checks the team's tools with `tools/check.sh`, and calls it.
It stops before the checks only when something it needs cannot be
installed (slang, SymbiYosys and the Yosys slang front end have no package
in the registries CI reaches).
Single targets: `make lint`, `make elab`, `make test-top`, `make test-itp`,
`make test-pck`, `make test-model`, `make formal-pck`, `make targets`,
`make mutants`, `make synth` (outside CI), `make synth-unit UNIT=ous_fse`
(one unit alone, outside CI), `make targets-full` (2,000 sectors, outside
CI).

## Measured results

| result | figure | make target |
| --- | --- | --- |
| synthesis of `ous_1r` at 3.0 ns, ASAP7 slow corner | no negative slack, worst +159 ps; 64,245 cells, area 11,169 um^2 | `make synth` |
| interpolator output to NCO, NCO to NCO | 5 and 9 cycles, measured at the top level | `make test-top` (`loop_latency`) |
| RTL against the Python copy of the datapath, 2,000 seeded sectors | bit-exact in every sector | `make targets-full` |
| tracking RMS timing error at 16 dB, acquisition bypass (target 0.03 T) | median 0.068 T, missed | `make targets-full` |
| cycle slips (target none) | 1,131 in 395 of 2,000 sectors, missed | `make targets-full` |
| output SNR within 0.5 dB of the floating-point model (target every sector) | 1,420 of 2,000 sectors, missed | `make targets-full` |
| sync index exact | 1,880 of 2,000 sectors (98 marks not found) | `make targets-full` |
| RTL line and branch coverage points by the top-level tests | 90.2% and 96.7% | `make coverage` |
| mutants | 18 of 22 killed, 2 proved equivalent, 2 waived as equivalent | `make mutants` |
| acquisition targets | not measured, acquisition not built | |

The loop gains behind the target figures are the target harness's
programming, described with the study that chose them in `doc/results.rst`.
Layout (`make pnr`), equivalence of the routed netlist and the gate-level
test have not been run. Known issues are listed in `doc/known_issues.rst`.
