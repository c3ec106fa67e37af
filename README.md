# Crocus-EC

Crocus-EC is a shared echo canceller and equalizer engine for a 48-port
twisted-pair line card. One engine time-slices a 64-lane multiply array over the
ports. Each slot loads one port's coefficient rows and history from banked RAM,
filters that port's block of eight symbols, adapts the same rows by delayed
block LMS and writes them back, while the next slot's rows follow without a
bubble. The RTL is Verilog-2005 for one 96 MHz clock on IHP SG13G2.

```
 TDM bus ──> cec_afe_if ──(ready blocks)──> cec_sched ──(slot descriptor)──┐
 (rx, tx)    block buffers                  EDF, cool-down, phases,        │
                                            credits, overrun drops         v
                  cec_coef_store (16 banks) <── cec_row_seq <──────── slot start
                     │ rows              ^ write-back
                     v                   │
 cec_hist_store ─> cec_ff_array ──────> cec_adapt (32 lanes, delayed LMS)
    windows          │ 8 z values          ^ errors, decisions
                     v                     │
                  cec_fb_slicer ──> cec_fb_state (per-port decisions, errors, marks)
                     │ beats
                     v
 APB4 ──> cec_ctrl   cec_out_mon ──> AXI4-Stream (decision, soft value, TDEST = port)
          registers, commit, admission, interrupt
```

## Features

* 48 ports, each with its own symbol period (32 kbaud to 1.5 Mbaud), PAM-4 to
  PAM-32, 16 to 256 echo taps, 8 to 48 equalizer taps and 0 to 16 feedback taps
  from one 6,144-word coefficient pool.
* Earliest-deadline-first slot scheduling with back-to-back slots, overrun drops
  with history-only jobs, output credits and forced pool-access gaps.
* Sixteen coefficient banks steered by row parity, so row reads and
  write-backs never collide, with APB access in idle bank cycles.
* Feed-forward array with 48 narrow and 16 wide lanes, three-stage multiplies and
  40-bit accumulators. Two interleaved feedback phases with a two-cycle decision
  recursion, DFE and PAM-4 to PAM-32 slicer.
* Delayed block LMS on all three filters, with power-of-two steps, gear shift,
  leakage, gradient decimation, per-filter freeze and no-gradient marks.
* APB4 register map with shadow configuration, commit at the block boundary,
  admission (ranges, pool fit, overlap, in-place length change, utilization and
  blocking), stop and re-enable, per-port flags and overrun counters, interrupt.
* Bit-exact C model and a double-precision model, a behavioral AFE driven by
  generated RLC loop responses, and bound assertion checkers on every unit.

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
| `make test` | model self-test, echo target runs, register header check, unit testbenches of the coefficient store, scheduler, adaptation, loops and monitors, the coefficient store testbench and the smoke test on the synthesis RAM wrappers, and the top-level tests of `dv/tests/top_tests.txt` |
| `make top-NAME` | one top-level test (`SEED=N` selects the seed) |
| `make echo` | the C-level echo-training run of both models |
| `make equiv` | eqy proofs that the surviving mutants in `dv/formal` are equivalent to the RTL |
| `make mutants` | the one-line RTL mutants of the units listed for CI, each against its test |
| `make synth` | synthesis and pre-layout timing of one unit, see the physical design document |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference load, busy fraction | 87.5% | 87.50% (168,007 of 192,003 cycles) | `make top-refload` |
| Reference load, productive lane-cycles | at least 78% | 81.25% | `make top-refload` |
| Reference load, overruns and late blocks over 2 ms | none | none (12,001 slots of 14 cycles) | `make top-refload` |
| Echo reduction by 60,000 symbols, bit-exact model | at least 60 dB | 68.96 to 69.67 dB over 14 cases | `make echo` |
| Bit-exact model against the double-precision model | within 1 dB | 0.15 to 0.51 dB | `make echo` |
| Echo reduction on the RTL, 4 ports PAM-4 to PAM-32, 60,000 symbols | at least 60 dB | 68.49 to 70.12 dB, every beat bit-exact | `make echo-rtl` |

The residual echo z is not visible at the engine's ports, so the RTL echo figure
is computed from the model's z for each block. It stands because every output
beat of the run matched the model. `make test` runs the same test for 10,000
symbols.

Pre-layout synthesis at the slow corner (`make synth UNIT=<unit>`, ideal clock,
no wire load) meets 96 MHz on eight units once the flow has buffered their
high-fanout nets. The runs used copies of the RTL taken while the units were
being finished. The array's PAM rounding of the echo estimate, the wider echo
shift of the adaptation and the scheduler's gear and queue changes came later
and have not been synthesized.

| Unit | Cells | Standard-cell area (mm²) | Slack after buffering (ns) |
|---|---|---|---|
| cec_ff_array | 206,200 | 2.01 | +2.46 |
| cec_adapt | 152,121 | 1.64 | +2.95 |
| cec_fb_slicer | 122,225 | 1.47 | +1.76 |
| cec_ctrl | 121,066 | 1.63 | +3.61 |
| cec_sched | 43,804 | 0.61 | +3.29 |
| cec_out_mon | 16,278 | 0.33 | +5.34 |
| cec_hist_store | 16,825 | 0.31 | +2.61 |
| cec_coef_store | 3,907 | 0.06 | +0.40 |
| cec_afe_if | 2,291 | 0.04 | +2.05 |

## Documents

The documents are in `doc/`, in reStructuredText:

* Interface: ports, reset, TDM bus, APB4, AXI4-Stream, registers, commit and admission
* Datapath and unit interfaces: row format, arithmetic, slot timing and the signals between units
* Design review: the review findings, their fixes and the tests that cover them
* Verification: testbench, tests, checkers and planned tests
* Models: the C models and the echo run
* Physical design: synthesis and timing setup

`sw/cec_regs.h` is the register header for software.

CI (`.ci/run`) takes about 35 minutes on two cores, against an aim of ten. Each
step was timed pinned to two cores of a shared, loaded machine: `make test`
took 15 min 48 s, `make equiv` 3 min 16 s and `make mutants` 15 min 7 s, and
lint with elaboration took under a minute. The scheduler testbench build is the
longest single step (12 min in `make test`), and `make mutants` spends 10.5 min
building the clean testbenches again before it runs the rows.

## Known issues

* The timing and gain loops are not built. No AFE command is sent
  (`m_cmd_valid` is held low), and the gain is the GAIN register of the port's
  configuration.
* `cec_top` has not been synthesized as a whole (the run was stopped after 40
  minutes of technology mapping), and no layout has been made. The unit figures
  above are pre-layout and rely on the flow's buffering of a few nets that
  drive a whole lane array (for example the array's valid pipeline and the
  feedback unit's bank select). Duplicating those registers per lane group is
  the planned fix.
* The gain multiply of the feedback unit (g times z) has 39 logic cells in one
  stage, above the house limit of about 25 levels, although it meets timing
* The C-level match to the double-precision model has about 0.5 dB of margin on
  the 80-tap cases. With 256 echo taps it reaches 1.1 to 2.1 dB, and up to 3.3
  dB with noise 75 dB down, because small updates round to zero.
* TUSER carries the block number modulo 16, so a sink cannot count 16 or more
  consecutive drops of one port from the stream alone (OVERRUNS counts them).
* The top-level tests do not make a COMMIT write during an evaluation (the
  PSLVERR case), because the evaluation length is not fixed.
* The mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs applied to
  copies) has 38 rows, of which 30 are live. Seven rows lost their lines when
  the resets of data registers that are always loaded before use were dropped,
  M28 does not build, and eight rows were drawn to replace them. Of the 30, 23
  are killed by their test (`make mutants`), six are proved equivalent
  (`make equiv`), and M32 survives and is waived. M32 is the reset value of
  `excess_reg`, another data register that is loaded before it is read, and
  dropping that reset in `cec_ctrl_admit` would remove it like the seven.
* Coverage and the SymbiYosys property proofs have not been run. Synthesis uses its own RAM
  wrappers built from the PDK's SRAM macros (`syn/`), while simulation uses the
  behavioral wrappers in `rtl/`.
