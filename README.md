# Crocus-EC

Crocus-EC is a shared echo canceller and equalizer engine for a 48-port
twisted-pair line card. One engine time-slices a 64-lane multiply array over the
ports. Each slot loads one port's coefficient rows and history from banked RAM,
filters that port's block of eight symbols, adapts the same rows by delayed
block LMS and writes them back, while the next slot's rows follow without a
bubble. Per-port timing and gain loops steer the AFE's sampling phase and gain,
and monitors report each port's error, echo reduction and convergence. The RTL
is Verilog-2005 for one 96 MHz clock on IHP SG13G2.

```
 TDM bus ──> cec_afe_if ──(ready blocks)──> cec_sched ──(slot descriptor)──┐
 (rx, tx) <─ gain compensation,             EDF, cool-down, phases,        │
 commands    block buffers, commands        credits, overrun drops         v
    ^             cec_coef_store (16 banks) <── cec_row_seq <──────── slot start
    │                │ rows              ^ write-back
    │                v                   │
    │ cec_hist_store ─> cec_ff_array ──> cec_adapt (32 lanes, delayed LMS)
    │    windows        │ z, echo estimate ^ errors, decisions
    │                   v                  │
    │             cec_fb_slicer ──> cec_fb_state (decisions, errors, marks)
    │   gain, far-end ^  │ beats
    │                 │  v
    └─ cec_loops <────┴──┼──────── cec_mon (MSE, echo powers, far-end, convergence)
       (phase, AGC)      v
 APB4 ──> cec_ctrl   cec_out_mon ──> AXI4-Stream (decision, soft value, TDEST = port)
          registers, commit, admission, status reads, interrupt
```

## Features

* 48 ports, each with its own symbol period (32 kbaud to 1.5 Mbaud), PAM-4 to
  PAM-32, 16 to 256 echo taps, 8 to 48 equalizer taps and 0 to 16 feedback taps
  from one 6,144-word coefficient pool.
* Earliest-deadline-first slot scheduling with back-to-back slots, overrun drops
  with history-only jobs, output credits and forced pool-access gaps.
* Sixteen coefficient banks steered by row parity, so row reads and
  write-backs never collide, with APB access in idle bank cycles.
* Feed-forward array with 48 narrow and 16 wide lanes, three real multiply
  stages (partial products, then their sum) and 40-bit accumulators. Two
  interleaved feedback phases with a two-cycle decision recursion, DFE and
  PAM-4 to PAM-32 slicer.
* Delayed block LMS on all three filters, with power-of-two steps, gear shift,
  leakage, gradient decimation, per-filter freeze, no-gradient marks and
  round-half-to-even updates.
* Timing loop (Mueller-Muller detector, PI filter of shifts, AFE phase steps of
  1/64 symbol) and gain loops (AGC of the digital gain against the mean level,
  AFE gain steps of 1.5 dB chosen from the raw peak), commands in the port's
  own TDM slot, and compensation of every receive sample back to the gain at
  enable. Loops are held in echo training.
* Monitors per port: MSE, residual echo and echo estimate power, a far-end
  detector that stops the echo gradient of marked blocks, and a convergence
  flag. Sticky flags with maskable interrupts for overrun, saturation, clip,
  far-end, convergence and commit.
* APB4 register map with shadow configuration, commit at the block boundary,
  admission (ranges, pool fit, overlap, in-place length change, utilization and
  blocking), stop and re-enable, per-port status block, performance counters.
* Bit-exact C model and a double-precision model, a behavioral AFE driven by
  generated RLC loop responses at 64 phases per symbol, bound assertion checkers
  on every unit, and our own cycle models of the SRAM macros for the synthesis
  RAM wrappers.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, eqy, ccache, gcc and
Python 3. `.ci/run` installs what it can and runs the test command:

```
make lint elab test equiv mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/cec.f`) and on the build with the synthesis RAM wrappers |
| `make elab` | Yosys elaboration of `cec_top`, failing on a latch, loop, undriven or multiply driven net |
| `make test` | model self-test, both echo runs, register header check, unit testbenches of the coefficient store, scheduler, adaptation, loops and monitors, the coefficient store testbench and the smoke test on the synthesis RAM wrappers, and the top-level tests of `dv/tests/top_tests.txt`, each testbench built once and the tests run in parallel |
| `make top-NAME` | one top-level test (`SEED=N` selects the seed) |
| `make echo` | the C-level echo-training run of both models (`echo-default` and `echo-256` split its cases) |
| `make echo-rtl` | the RTL echo test for the full 60,000 symbols |
| `make equiv` | eqy proofs that the surviving mutants in `dv/formal` are equivalent to the RTL |
| `make mutants` | the one-line RTL mutants of the units listed for CI, each against its test |
| `make synth` | synthesis and pre-layout timing of one unit or the whole engine, see the physical design document |
| `make pnr` | layout of one unit (`UNIT=<module>`) or of the units in `PNR_UNITS`, one at a time, with the OpenROAD flow |
| `make pnr-check` | reads every layout run in `build/pnr/` and fails on a missing report, an unrouted net, a DRC violation or a negative slack |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference load, busy fraction | 87.5% | 87.50% (168,007 of 192,003 cycles) | `make top-refload` |
| Reference load, productive lane-cycles | at least 78% | 81.25% | `make top-refload` |
| Reference load, overruns and late blocks over 2 ms | none | none (12,001 blocks, slots of 14 cycles) | `make top-refload` |
| Echo reduction by 60,000 symbols, bit-exact model, 80 taps | at least 60 dB | 68.89 to 69.68 dB over 14 cases | `make echo-default` |
| Bit-exact model against the double-precision model, 80 taps | within 1 dB | 0.13 to 0.46 dB | `make echo-default` |
| Echo reduction, bit-exact model, 256 taps on paths up to 80 symbols | at least 60 dB | 68.39 to 69.22 dB over 7 cases | `make echo-256` |
| Bit-exact model against the double-precision model, 256 taps | within 1 dB | 0.46 to 1.05 dB (one case misses) | `make echo-256` |
| Echo reduction on the RTL, 6 ports PAM-4 to PAM-32, 80 and 256 taps, 60,000 symbols | at least 60 dB | 68.42 to 70.15 dB (69.88 and 69.16 dB on the two 256-tap ports), every beat bit-exact | `make echo-rtl` |
| Parameter sweep, 64 corners and random values between them | every beat bit-exact | all corners in four admitted rounds plus a random round, every beat bit-exact | `make top-sweep` |
| Timing loop, 8 phase steps early or late | settled within one step by block 64 | within one step from block 31 (late) and 28 (early) | `make top-loopphase` |
| AGC from a 6 dB level error, AFE step compensated | residual echo within 1 dB of before the step | -0.78 dB (step down), +1.36 dB (steps up, misses) | `make top-loopagc` |

The residual echo z is not visible at the engine's ports, so the RTL echo figure
is computed from the model's z for each block. It stands because every output
beat of the run matched the model. `make test` runs the same test for 10,000
symbols, where the echo reduction read over APB (10 log of EST_POWER over
RES_POWER) agrees with the testbench's figure to within 2.7 dB, the residual
power words being only 12 to 856 counts.

Layout runs one unit at a time (`make pnr UNIT=<module>`), each unit whole
up to 40,000 cells and otherwise as its submodules. What has been laid out so
far, read by `make pnr-check`:

| Unit | Laid out | Left out | Result |
|---|---|---|---|
| cec_row_seq | whole | nothing | routed, no DRC violation, setup +0.745 ns slow, hold +0.195 ns fast |
| cec_fb_state | whole with its 10 macros | nothing | routed, no DRC violation, setup -0.289 ns slow (miss), hold +0.205 ns fast |
| cec_coef_store | whole with its 16 macros | nothing | routed with no DRC violation, final report and sign-off timing not finished |
| every other unit | nothing | the whole unit | not run, see the physical design document |

Synthesis before placement is described in the physical design document, with
the make target of every figure. The whole engine of this release, synthesized
with its hierarchy kept (`SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top`), maps
to 642,137 cells in 14.64 mm² including 6.12 mm² of SRAM macros. Its worst
setup slack at the slow corner before placement (data pins only, ideal clock)
is -83.3 ns as synthesized, on single flops that drive whole lane arrays, and
+2.28 ns once the netlist is rebuffered, on a path from the echo products to
the echo sums of the array. The run used the RTL of this release before two
removals of dead logic in the loops unit and the monitors. The area per unit:

| Unit | Cells | Area with macros (mm²) | Of which macros (mm²) |
|---|---|---|---|
| cec_ctrl | 72,139 | 2.44 | 1.25 |
| cec_ff_array | 231,633 | 2.28 | 0 |
| cec_mon | 54,812 | 1.39 | 0.58 |
| cec_coef_store | 4,006 | 1.34 | 1.28 |
| cec_adapt | 96,568 | 1.29 | 0 |
| cec_hist_store | 16,645 | 1.21 | 0.90 |
| cec_fb_slicer | 75,078 | 1.05 | 0 |
| cec_fb_state | 1,086 | 0.99 | 0.96 |
| cec_loops | 15,061 | 0.87 | 0.58 |
| cec_afe_if | 12,212 | 0.80 | 0.58 |
| cec_sched | 41,228 | 0.61 | 0 |
| cec_out_mon | 20,879 | 0.37 | 0 |
| cec_row_seq | 790 | 0.01 | 0 |
| cec_top | 642,137 | 14.64 | 6.12 |

## Documents

The documents are in `doc/`, in reStructuredText:

* Interface: ports, reset, TDM bus and commands, APB4, AXI4-Stream, registers, commit and admission
* Datapath and unit interfaces: row format, arithmetic, slot timing, loops, monitors and the signals between units
* Design review: the review findings, their fixes and the tests that cover them
* Verification: testbench, tests, checkers, mutants and equivalence runs
* Models: the C models and the echo run
* Physical design: synthesis and timing setup and results

`sw/cec_regs.h` is the register header for software.

CI (`.ci/run`) aims at 60 minutes on two cores. Pinned to two cores of a shared
machine, lint, elaboration, `make test` and `make equiv` took 24.5 minutes
together. The mutant run took 15 minutes on two cores when it was last
measured, before the loop and monitor rows were added, so the whole run on two
cores has not been measured in its final form.

## Known issues

* `make top-loopagc` fails and is listed in `dv/known_failures.txt`. After
  the AGC has pulled a 6 dB low level in and the AFE has stepped its gain up to
  the +7 clamp, the residual echo of that port is 1.36 dB above its level
  before the steps, against a target of 1 dB (the port that steps down ends
  0.78 dB below). The residual is about 0.25 LSB² there, where the measure moves
  by about 1 dB between windows, and every beat matched the model.
* `make echo-256` fails and is listed: the 256-tap case decay80 at PAM-16 ends
  1.05 dB from the double-precision model, against 1 dB. Two roundings of the
  update were tried (a dither was worse, round half to even is kept). With the
  noise 75 dB down the 256-tap gap is 0.73 to 1.69 dB.
* The timing loop is tested only with a unit-cursor equalizer and no feedback
  filter adapting, because the Mueller-Muller detector works on the soft value
  after the feedback filter, which an adapting first feedback tap biases. A
  phase step also moves the echo path, so a trained port that acquires its
  phase in data mode loses part of its echo reduction until it adapts again.
  The bring-up order (acquire, then train, then track) is proposed in the
  datapath document and not tested.
* Layout (`make pnr`) covers only part of the engine, and `make pnr-check`
  fails. The row sequencer is laid out and passes. The feedback state unit
  routes with no DRC violation but misses setup at the slow corner by
  0.289 ns, on the input `slot_desc` that reaches the state macro addresses
  through two multiplexers and hold delay cells with no register. The
  coefficient store's run is described in the physical design document, and
  the other units have not been laid out. For those above 40,000 cells the
  split into submodules is named there but not run, and the scheduler
  (41,228 cells) cannot be reduced by a parameter today. The whole-engine
  timing above is before placement with an ideal clock. The unit table in the physical design
  document comes from unit runs that predate the pipelining changes of this
  release. The feedback phase's stage for the second feedback tap still
  has about 36 logic cells, above the house limit of about 25, and a few
  combinational enables (`row_valid` at the array operands, the feedback
  phase's start, `hold1_valid_next` in the adaptation unit) and the feedback
  capture bank select `run_bank_reg` (about 600 loads) are not duplicated.
* The history store's appends take `bb_rd_data` straight from the block buffer
  macro into the data pins of the line macros, with no logic between but also
  no register.
* The admission blocking term counts Lmax + 12 cycles, the whole lead from a
  block's last strobe to the first slot that can take it (the compensation
  multiply, the ready path and the pick lead). The scheduler testbench runs
  sets at the limit with the worst phasing we know and misses no deadline,
  which is a simulation, not a proof, and it does not show that the whole lead
  is needed. Its boundary simulation also leaves out the 14-cycle delay that
  the loops and monitors add to cool-down.
* The far-end detector keeps marking blocks after any lasting rise of the
  residual (a changed echo path as well as far-end speech) until a commit of
  the port restarts it. At 60 dB of echo reduction RES_POWER holds only tens of
  counts, so the reduction read over APB moves by about 0.3 dB per count.
* The loop status words keep the previous run's values after an enable until
  the first block of the new run has finished. After 16 or more consecutive
  drops the block number modulo 16 can make the loops reuse a stale last
  symbol or hold off a gain step.
* TUSER carries the block number modulo 16, so a sink cannot count 16 or more
  consecutive drops of one port from the stream alone (OVERRUNS counts them).
* The unit testbenches of the loops and the monitors check against references
  written by the designers of those units. The top-level tests, which use the
  C model written from the specification alone, are the independent check.
* The AFE interface keeps its per-port assembly and command state (1,008 bits)
  in flops, because two writers can update a port in one cycle and a stop
  clears a port at once.
* The mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs applied to
  copies) has 50 rows. Thirteen lost their lines (seven resets of data
  registers that are loaded before use were dropped, and later rewrites of the
  control, adaptation, loops and monitor code removed six more), and M28 does
  not build. Of the 36 live rows, 27 are killed by their test (`make
  mutants`), five are proved equivalent (`make equiv`), two are waived with
  their reasons (`dv/mutants/waivers.txt`: M41, a reset value that no access
  can see, and M42, a sign extension replicated wider than its sum, whose eqy
  run over the whole feedback phase did not finish), and two survive and are
  listed in `dv/mutants/survivors.txt`: M01, equivalent by reading, whose eqy
  proof on the rewritten AFE interface did not finish, and M15, a second
  driver on the raw-peak mask bits that `make elab` reports but no simulation
  test sees. The loops and monitors joined the table with four rows each.
* Coverage and the SymbiYosys property proofs have not been run. Only the
  coefficient store testbench and the top-level smoke test run on the synthesis
  RAM wrappers, with our own cycle models of the macros, which have no access
  or setup times.
