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
* Timing loop (precursor detector on the slicer error, PI filter of shifts
  with hysteresis, held equalizer cursor and precursor taps, AFE phase steps
  of 1/64 symbol)
  and gain loops (AGC of the digital gain against the mean level,
  AFE gain steps of 1.5 dB chosen from the raw peak), commands in the port's
  own TDM slot, and compensation of every receive sample back to the gain at
  enable. Loops are held in echo training. A per-port phase window (LOCK)
  stops a timing loop that loses its lock at the window edge, with a LOCK
  flag and interrupt, and an AGC that reaches the end of its gain range sets
  SAT. Both show in a LOCK_STATUS word.
* A clipped block keeps its CLIP mark for the six blocks after it, whose
  equalizer windows still hold the clipped samples, so a clipping burst in
  data mode adapts nothing and moves no loop.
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

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, eqy, Icarus Verilog, ccache, gcc and Python 3. `.ci/run`
installs what it can and runs the test command:

```
make lint elab test coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verible's format check of every RTL file and RAM wrapper, then Verilator `-Wall` and slang on the shipped build (`rtl/cec.f`) and on the build with the synthesis RAM wrappers |
| `make elab` | Yosys elaboration of `cec_top`, failing on a latch, loop, undriven or multiply driven net |
| `make test` | model self-test, both echo runs, register header check, unit testbenches of the coefficient store, scheduler, adaptation, loops and monitors, the AFE interface testbench in Icarus, the coefficient store testbench and sixteen top-level tests on the synthesis RAM wrappers, and the top-level tests of `dv/tests/top_tests.txt`, each testbench built once with line, branch and cover-point coverage and the tests run in parallel |
| `make coverage` | merges the coverage of the last `make test` and fails on a module under 90% of its lines or branches, an unlisted exclusion or a cover point never hit |
| `make formal` | SymbiYosys proofs at small sizes of every `dv/formal/*.sby` |
| `make mutants` | the eqy proofs of the equivalent mutants (`make equiv`), then the one-line RTL mutants of the units listed for CI, each against its test |
| `make top-NAME`, `make unit-NAME` | one top-level or unit test (`SEED=N` selects the seed) |
| `make syn-top-NAME` | one top-level test on the synthesis RAM wrappers (`PLUSARGS=+ram_collisions` prints every read of a two-port macro that meets a write) |
| `make echo`, `make echo-rtl` | the C-level echo-training run of both models, and the RTL echo test for the full 60,000 symbols |
| `make loop-run` | the closed-loop runs of the double-precision model behind the datapath document's loop figures (`LOOP_LIST=level`, `burst`, `gain`, `snr` or `seeds` for the level step, clipping burst, range of g and SNR tables and the bring-up's 1,200 m ports at seeds 1 to 100, `window5` for a phase step under a window of 5, `silent` for the level step with the far end silent) |
| `make loop-window` | the phase window runs of the double-precision model (a phase step of four on the 6 km loop at seeds 1 to 6, and a step past the window on the 300 m loop) |
| `make bringup-full`, `make longrun-full`, `make loopstep-full` | the bring-up, long-run and step tests at the datapath document's lengths, outside CI |
| `make bringup-seeds` | `make bringup-full` at seeds 1 to 4, two at a time, with one log per seed in `build/seeds`, outside CI |
| `make top-bringuppam` | the bring-up of a PAM-8 and a PAM-32 port on the 300 m loop among 46 reference ports, outside CI |
| `make top-bringupgain` | the bring-up of a PAM-16 port on the 1,200 m loop through a receive path 10 dB quiet, where step 1 writes the cursor 2^23 - 1, outside CI |
| `make synth` | synthesis and pre-layout timing of one unit or the whole engine |
| `make pnr`, `make pnr-check` | layout of one unit or a list of units, and the check of every layout run's reports |
| `make netlist-smoke`, `make netlist-engine` | the top-level smoke test with each unit of the synthesized netlist in the RTL top (`NETLIST_JOBS=2` runs two units at a time), and with the whole engine's netlist (which needs more than 12 GB to build) |
| `make netlist-xcheck`, `make netlist-xcheck-fault` | the synthesized netlist in Icarus from X, failing on any unknown control output after reset, and the same check on a copy with a deliberate test bug, which must fail it |

Synthesis, layout and the netlist runs are outside CI, and the physical design
and verification documents describe them.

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
| Timing loop, 8 phase steps early or late | settled within one step by block 64 | within one step from block 13 (late) and 15 (early) | `make top-loopphase` |
| AGC from a 6 dB level error, AFE step compensated | residual echo within 1 dB of before the step | +0.09 dB (step down), +1.28 dB (steps up, misses), seed 1 | `make top-loopagc` |
| Bring-up step 0, AFE gain with both ends on, 4 ports | AFE_GAIN reads the steps the AFE took, n above -8, and no sample of the last 256 blocks reaches 22,528 (raw peak 11) | 0, -1, -2 and -2 steps after 256 to 401 blocks, largest samples 17,330 to 22,361 (seed 1) | `make top-bringup` |
| Bring-up from reset among 44 reference ports at PERIOD 1536, 4 ports (PAM-4 and PAM-16, 8 and 16 feedback taps), echo training | at least 60 dB over APB and by the testbench at the end of step 2, which ends at 63 dB over APB | 63.30 to 63.72 dB over APB and 70.90 to 75.24 dB by the testbench after 1,104 to 1,158 blocks (seed 1); every beat of the 48 ports bit-exact | `make top-bringup` |
| Bring-up, decisions against the far-end symbols from data-mode block 256 | no error | none in 6,152 to 34,016 symbols per port (seed 1) | `make top-bringup` |
| Bring-up, PHASE_POS in data mode, 256-block means | within one step of the end of step 1, at most one phase command per 500 blocks | means -1.00 to 0.00 on all 4 ports, 0 to 5 phase commands in 1,025 to 4,508 data blocks (seed 1) | `make top-bringup` |
| Bring-up, MSE of PAM-4 on the 1,200 m loop with 8 feedback taps | within 2 dB of 2^26 E[q²] (2.5 x 10^(-SNR/10) + F) = 100,691, the datapath document's level for steady data mode (the test allows 3 dB at its shortened length) | 148,830 (+1.70 dB, seed 1); 1.11e6, 367,490 and 48,358 on the other ports, which the test does not check against the formula | `make top-bringup` |
| g against its clamp of 2^18 - 1 in every block of the bring-up, long-run and step tests (design review L-17) | off the clamp and CLAMP clear in every block, LOCK_STATUS.CLAMP clear at the end | largest g 10,958 (27.58 dB under the clamp) in bring-up, 5,401 in the long run and 7,388 in the step test, CLAMP never set (seed 1); SAT read set at the end only on the two bring-up ports where step 0 had set it. At full length (seed 1) 29,749 (18.90 dB under the clamp, the PAM-16 port of the 1,200 m loop) in bring-up, 5,438 in the long run and 7,492 in the step test, CLAMP never set, SAT set at the end only on the three bring-up ports where step 0 had set it | `make top-bringup`, `make top-longrun`, `make top-loopstep`, `make bringup-full`, `make longrun-full`, `make loopstep-full` |
| Bring-up with the cursor 2^23 - 1, PAM-16 on the 1,200 m loop with 16 feedback taps through a receive path 10 dB quiet (estimate 76,754) | no decision error from data-mode block 256, every beat bit-exact, g off its clamp | equalizer learned after 8,082 blocks, g 32,471 to 43,305 (15.64 dB under the clamp), every beat bit-exact, but echo training ended at its time-out of 15,000 blocks with 61.08 dB over APB against the 63 dB of step 2, so the port never reached data mode (misses, seed 1) | `make top-bringupgain` |
| Bring-up of PAM-8 and PAM-32 on the 300 m loop with 16 feedback taps among 46 reference ports | no decision error from data-mode block 256, every beat bit-exact | PAM-8 none in 38,640 symbols; PAM-32 136 errors in 6,144 symbols (misses); every beat bit-exact; measured with the 64-block level step on the RTL before this release's loop, store and CLIP changes | `make top-bringuppam` |
| Bring-up at full length (steps 1 and 2 at least 8,192 and 7,500 blocks and then until their conditions), the same ports with PAM-16 on the 1,200 m loop in place of the PAM-4 300 m port, seeds 1 to 4 | echo training at least 60 dB, no decision error, MSE within 2 dB of the formula (the test allows 3 dB), residual echo in data mode 40 to 50 dB below the echo | seeds 1, 3 and 4 pass, seed 2 misses; step 0 ended after 256 to 422 blocks (AFE 0 to -2 steps), step 1 after 8,192 to 8,541 and step 2 after 7,500 to 7,689; echo training 63.01 to 69.11 dB over APB and 69.10 to 82.68 dB by the testbench; the PAM-16 1,200 m port ends +0.86, +3.96 (misses), +1.35 and +2.49 dB from the formula's 1,711,740 at seeds 1 to 4, the PAM-4 1,200 m port +2.01, +1.70, -7.99 and +0.68 dB from 100,691 (seed 1 misses the 2 dB and passes the test), and the ports the test does not check against the formula -4.74 to -1.73 dB (PAM-16, 300 m, F = 3.7e-4) and -8.45 to +4.07 dB (PAM-4, 6 km, F = 9.9e-4); no decision error in 6,152 to 9,112 symbols per port; residual echo 40.31 to 62.50 dB below the echo; 0 to 2 phase commands per port; every beat bit-exact; measured on the RTL and testbench of commit ff8d066 | `make bringup-seeds` |
| Residual echo in data mode (design review L-8) | 40 to 50 dB below the echo | 42.65 to 50.14 dB in bring-up and 43.45 dB in the long run (seed 1); at full length 40.31 to 62.50 dB in bring-up (seeds 1 to 4) and 45.47 dB in the long run (seed 1) | `make top-bringup`, `make top-longrun`, `make bringup-seeds`, `make longrun-full` |
| Echo training in the long-run and step tests, 5 ports PAM-4 on the 300 m and 1,200 m loops, until 63 dB over APB | at least 60 dB over APB and by the testbench | 63.06 to 63.98 dB over APB and 70.37 to 75.26 dB by the testbench after 1,135 to 1,178 blocks | `make top-longrun`, `make top-loopstep` |
| Data mode after bring-up, 1 port PAM-4 on the 1,200 m loop, 2,048 blocks | no decision error, PHASE_POS means within one step | none in 14,336 symbols, means -1.00 to 0.00, 2 commands, MSE 106,344 (0.24 dB over the formula's 100,691) | `make top-longrun` |
| Data mode for 20,480 blocks after bring-up, 1 port PAM-4 on the 1,200 m loop | no decision error, PHASE_POS 256-block means within one step, at most one phase command per 500 blocks on average, 4,096-block MSE means within 1 dB (our figure) | no error in 161,792 symbols, means -1.00 to 0.00, 14 phase commands, MSE 106,896 (0.26 dB over the formula's 100,691), largest change of the 4,096-block MSE means 0.94 dB, residual echo 45.47 dB below the echo, echo training 65.28 dB over APB and 70.23 dB by the testbench, every beat bit-exact (seed 1) | `make longrun-full` |
| Phase step of 4 late or early, PAM-4 | PHASE_POS means back within one step by block 1,024 | within one step from block 1,024 to 2,047 on both ports (-4.28 to -4.00 and 4.00, around locks at -4 and 4) | `make top-loopstep` |
| Phase step of 4 late or early after 20,480 data blocks, PAM-4, 2 ports | PHASE_POS means back within one step by block 1,024, MSE within 1 dB from block 2,816 | within one step from block 1,024 (means -4.79 to -4.00 and 4.00, around locks at -4 and 4); MSE -28.16 dB before and -28.27 dB after, -29.40 dB and -28.54 dB; every beat bit-exact | `make loopstep-full` |
| Far-end level step of -3 dB and +3 dB after 20,480 data blocks, PAM-4 | MSE within 1 dB from block 1,536 | -30.08 dB before and -31.36 dB after on the 1,200 m loop (-3 dB step, 1.28 dB, misses); -29.61 dB before and -28.10 dB after on the 300 m loop (+3 dB step, 1.51 dB, misses), where step 0 had set the AFE two steps down and no block clipped (509 clipped without step 0); every beat bit-exact | `make loopstep-full` |

The residual echo z is not visible at the engine's ports, so the RTL echo figure
is computed from the model's z for each block. It stands because every output
beat of the run matched the model. `make test` runs the same test for 10,000
symbols, where the echo reduction read over APB (10 log of EST_POWER over
RES_POWER) agrees with the testbench's figure to within 2.7 dB, the residual
power words being only 12 to 856 counts.

The whole engine is synthesized with its hierarchy kept by
`SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top`, which also times it before
placement (data pins only, ideal clock, slow corner). The figures below come
from that target on the RTL of this release (commit 759c591), and the
gate-level runs use its netlist. The physical design document gives the
setup, the per-unit shares and the changes against earlier runs.

| Figure | Measured | Make target |
|---|---|---|
| Cells | 557,803, of which 87,512 buffers, 55,586 flip-flops and 65 SRAM macros | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Area | 14.40 mm², of which 6.32 mm² SRAM macros | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Worst setup slack as synthesized | +1.53 ns, in a stage of the feedback phase (`terms4_reg` to `low_half5_reg`) | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Worst setup slack rebuffered | +2.77 ns, from a transmit history line macro into the history store's window register (`win_tx`), 6.31 ns of it the macro's read access | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Run time | 33.8 min wall time (Yosys 23 min at 4.41 GB peak, timing about 10 min) on an 8-core machine shared with two layout runs and a CI run | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Smoke test, each unit's netlist in the RTL top (Verilator) | all 13 units pass, 9,605 checks each, 26.6 min with two units at a time | `make netlist-smoke`, or one unit by `make netlist-unit-<unit>` |
| Control outputs known after reset, netlist from X (Icarus) | every valid, ready and error output 0 or 1 from the first cycle after a one-cycle reset to cycle 700, across the pool clear; the deliberate test bug (TVALID never reset) fails it | `make netlist-xcheck`, `make netlist-xcheck-fault` |

| Unit | Cells | Area (mm²) | Of which macros | Flip-flops |
|---|---|---|---|---|
| cec_ctrl | 75,699 | 2.66 | 1.44 | 10,957 |
| cec_ff_array | 146,693 | 1.77 | 0 | 7,096 |
| cec_mon | 55,209 | 1.40 | 0.58 | 5,704 |
| cec_coef_store | 4,103 | 1.34 | 1.28 | 707 |
| cec_adapt | 96,816 | 1.31 | 0 | 6,752 |
| cec_hist_store | 19,292 | 1.23 | 0.90 | 3,099 |
| cec_fb_slicer | 74,943 | 1.06 | 0 | 6,647 |
| cec_fb_state | 1,645 | 1.00 | 0.96 | 548 |
| cec_loops | 15,754 | 0.89 | 0.58 | 3,533 |
| cec_afe_if | 13,306 | 0.81 | 0.58 | 2,319 |
| cec_sched | 32,971 | 0.54 | 0 | 4,592 |
| cec_out_mon | 20,652 | 0.38 | 0 | 3,577 |
| cec_row_seq | 720 | 0.01 | 0 | 55 |
| cec_top | 557,803 | 14.40 | 6.32 | 55,586 |

Layout runs one unit at a time (`make pnr UNIT=<module>`), each unit whole up
to 40,000 cells and otherwise as its submodules, and `make pnr-check` reads
every run and prints the commit it was made from. What has been laid out:

| Unit | Laid out | RTL | Result |
|---|---|---|---|
| cec_fb_state | whole with its 10 macros | current | routed, no DRC violation, setup +0.713 ns slow, hold +0.221 ns fast and +0.377 ns slow (pass) |
| cec_ff_array | `cec_ff_sum`, one of its eight summing modules | current | routed, no DRC violation, setup +1.095 ns slow, hold +0.191 ns fast (below the 0.2 ns margin) |
| cec_ff_array | `cec_ff_lane_group` at the echo parameters (`PNR_TAG=echo PNR_PARAMS="SAMPLE_W 6 MULT_W 20 PROD_W 26 DROP 4 LO_W 10 KIND 1"`), one of its six echo lane groups | current | routed, no DRC violation, setup +3.789 ns slow, hold +0.192 ns fast and +0.469 ns slow (pass, fast hold below the 0.2 ns margin), 9,733 cells, 26 minutes |
| cec_ff_array | `cec_ff_lane_group` at the equalizer parameters (`PNR_TAG=equalizer`, the module's defaults), one of its two equalizer lane groups | current (commit 2b013ef) | routed, no DRC violation, setup +1.005 ns slow, hold +0.193 ns fast and +0.468 ns slow (pass, fast hold below the 0.2 ns margin), 23,904 cells, 47 minutes |
| cec_adapt | `cec_adapt_lane`, one of its eight update lanes | current (commit 2b013ef) | routed, no DRC violation, setup +1.011 ns slow, hold +0.212 ns fast and +0.443 ns slow (pass), 2,806 cells, 7 minutes |
| cec_adapt | `cec_adapt_exit` | current (commit 2b013ef) | routed, no DRC violation, setup +5.114 ns slow, hold +0.192 ns fast and +0.466 ns slow (pass, fast hold below the 0.2 ns margin), 3,563 cells, 3 minutes |
| cec_adapt | `cec_adapt_grad` at `PNR_TAG=narrow PNR_PARAMS="REGR_W 6"`, one of its six echo gradient sums | current (commit 2b013ef) | routed, no DRC violation, setup +1.857 ns slow, hold +0.217 ns fast and +0.514 ns slow (pass), 5,522 cells, 10 minutes |
| cec_ctrl | `cec_ctrl_tree` at `PNR_TAG=length PNR_PARAMS="WIDTH 7 COUNT 96 TAKE_MIN 0"`, the tree of the longest slot | current (commit 2b013ef) | routed, no DRC violation, setup +2.638 ns slow, hold +0.201 ns fast and +0.389 ns slow (pass), 6,616 cells, 12 minutes |
| cec_row_seq | whole | current | routed, no DRC violation, setup +0.716 ns slow, hold +0.194 ns fast and +0.390 ns slow (pass) |
| cec_coef_store | whole with its 16 macros | current, with the registered pool request | not finished in three attempts, each stopped in global routing: the router's own error GRT-0183 (heap underflow during 3D maze routing) at the usual placement density of 0.60, an overflow of 8 at 0.58, and at 0.58 with `-allow_congestion` the error GRT-0232 (congestion too high) in the global route after repair |
| cec_coef_store | whole with its 16 macros | before the registered pool request (commit 3ebf38a) | routed, no DRC violation, setup -0.480 ns slow (misses), hold +0.314 ns fast and +0.457 ns slow. The worst path ran from the input `pool_req_addr` through five hold delay cells (about 4 ns) and the bank select into a bank's `A_REN`, which the registered pool request removes. An earlier run of this RTL was stopped in detailed routing |
| cec_coef_store | whole with its 16 macros | before the descriptor grew by seven bits | routed, no DRC violation, setup +0.424 ns slow, hold +0.059 ns fast |
| cec_afe_if | the whole unit was started | before the CLIP hold | not finished, stopped in detailed routing |
| cec_fb_slicer | `cec_fb_capture` was started twice | current | not finished, the first run stopped in detailed routing, the second in antenna repair after detailed routing reached no violation |
| cec_sched | whole, after its block counters moved into a table | current | not finished in two runs, both stopped in detailed routing (+0.14 ns setup and +0.20 ns hold after global routing) |
| cec_out_mon | whole | current (commit da54bdd) | routed, no DRC violation, setup +1.504 ns slow, hold +0.197 ns fast and +0.474 ns slow (pass), 21,429 cells, 49 minutes |
| cec_loops | whole with its 6 macros | commit 7cfb833, port delays from the ideal clock edge | routed, no DRC violation, setup -0.041 ns slow (misses), hold +0.227 ns fast and +0.403 ns slow, 28,429 cells, 93 minutes. The worst path runs from the input `slot_desc` through eleven hold delay cells (6.8 ns) into the context queue; hold repair added 5,585 delay cells to the 15,365 of synthesis |
| cec_loops | whole with its 6 macros, second run with the port delays against the neighbouring units' clock | commit 96583dc, before the status read fix of this release | routed, no DRC violation, setup +0.733 ns slow, hold +0.098 ns fast and +0.520 ns slow (pass), 28,081 cells, 87 minutes; hold repair still added 7,150 delay cells, most of them between the unit's own registers under the 0.5 ns hold margin of the macro units |
| cec_hist_store | whole with its 6 macros | with the new window cut (commit ff8d066), before the registered block buffer request | not finished: global routing left +0.01 ns of setup slack (the fixed macro-to-`win_tx` path +0.06 ns), and detailed routing was stopped after ten iterations with 838 violations after 170 minutes, because it could not finish before the release closed. Hold repair added 7,500 delay cells to the 18,453 of synthesis |
| cec_hist_store | whole with its 6 macros | before the new window cut (commit 3ebf38a) | routed, no DRC violation, setup -4.281 ns slow (misses), hold +0.273 ns fast and +0.479 ns slow, 30,694 cells, 156 minutes. The worst path runs from the receive line macro's read data (6.57 ns access) through three gates, one of them a weak cell driving 0.35 pF with a 5.2 ns slew, and three multiplexers into the window register `win_rx` |
| cec_mon | `cec_mon_phase` was started | current | not finished, stopped in synthesis |
| cec_ctrl | `cec_ctrl_div` alone, at its default 24-bit numerator (25 in the unit) | current | routed, no DRC violation, setup +4.709 ns slow, hold +0.202 ns fast (pass) |
| cec_ctrl | `cec_ctrl_admit` at 24 ports (`PNR_TAG=ports24 PNR_DEFINES="CEC_NUM_PORTS=24"`) with its 8 macros, port delays against the neighbouring units' clock | current (commit 96583dc) | routed, no DRC violation, setup -0.068 ns slow (misses, first run), hold +0.093 ns fast and +0.549 ns slow, 49,347 cells, 142 minutes. The worst path runs from the input `port_active` into the release pick through nine hold delay cells (6.0 ns of 7.9 ns); hold repair added 9,240 delay cells to the 37,074 of synthesis |
| cec_ctrl | `cec_ctrl_div` at the unit's widths (`PNR_TAG=unit PNR_PARAMS="NUM_W 25 DEN_W 16 QUO_W 17"`), port delays against the neighbouring units' clock | current (commit 96583dc) | routed, no DRC violation, setup +5.335 ns slow, hold +0.196 ns fast and +0.391 ns slow (pass, fast hold below the 0.2 ns margin), 951 cells, 4 minutes |
| cec_adapt | `cec_adapt_source`, port delays against the neighbouring units' clock | current (commit 96583dc) | routed, no DRC violation, setup +0.109 ns slow, hold -0.063 ns fast (misses, first run) and +0.318 ns slow, 21,989 cells, 79 minutes. The output `old_words` comes straight from a flop whose clock arrives 0.35 ns after the source, earlier than the 0.5 ns the constraint gives the receiving unit's clock |
| cec_ctrl | `cec_ctrl_tree` at `PNR_TAG=period PNR_PARAMS="WIDTH 16 COUNT 96 TAKE_MIN 1"`, the tree of the shortest period, port delays against the neighbouring units' clock | current (commit 96583dc) | routed, no DRC violation, setup +1.525 ns slow, hold +0.081 ns fast and +0.543 ns slow (pass, fast hold below the 0.2 ns margin), 17,044 cells, 52 minutes |
| cec_adapt | `cec_adapt_grad` at `PNR_TAG=wide PNR_PARAMS="REGR_W 16"`, one of its two equalizer gradient sums, port delays against the neighbouring units' clock | current (commit 96583dc) | routed, no DRC violation, setup +0.595 ns slow, hold +0.051 ns fast and +0.482 ns slow (pass, fast hold below the 0.2 ns margin), 13,389 cells, 13 minutes on eight cores |
| every other unit | nothing | | not run, see the physical design document |

Verification figures, from the runs named:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line coverage of every RTL module | at least 90% | 94.9% (cec_afe_if) to 100%, six points excluded with reasons | `make coverage` |
| Branch coverage of every RTL module | at least 90% | 91.7% (cec_ctrl_div) to 100% | `make coverage` |
| Cover points of the test plan | every point hit | 68 of 68 | `make coverage` |
| SymbiYosys proofs | every task passes | 12 of 12 (three are cover runs of the harnesses): bank steering, pool access bound, frozen and padding words, regions apart, beat order and credits unbounded; scheduler order, earliest deadline and deadlines, one block per port in the feedback unit and loops queue, and the utilization sum bounded | `make formal` |
| Mutants | every live row killed, proved equivalent or waived | of 65 rows (deliberate test bugs on copies), 50 live (25 in control logic): 39 killed, 7 proved equivalent, 2 waived (M42, M54), 2 survivors listed and not run (M63, M64, see Known issues); 14 lines gone and 1 row that does not build | `make mutants` |

## Documents

The documents are in `doc/`, in reStructuredText:

* Interface: ports, reset, TDM bus and commands, APB4, AXI4-Stream, registers, commit and admission
* Datapath and unit interfaces: row format, arithmetic, slot timing, loops, monitors and the signals between units
* Design review: the review findings, their fixes and the tests that cover them
* Verification: testbench, tests, checkers, mutants and equivalence runs, formal proofs, coverage and gate-level runs
* Models: the C models, the echo run and the closed-loop runs
* Physical design: synthesis, layout and timing setup and results

`sw/cec_regs.h` is the register header for software.

## Continuous integration

CI (`.ci/run`) installs what it lacks and runs the checks of
`make lint elab test coverage formal mutants` in three steps: lint and
elaboration side by side, `make test` alone, and then coverage, the SymbiYosys
tasks, the equivalence proofs and the mutants side by side. It aims at 30
minutes and must stay within 60 minutes on two cores.

The last measurement ran `.ci/run` on a clean clone of commit 759c591, with
an empty HOME, pinned to two cores of an eight-core machine (`taskset -c
6,7`) whose other six cores ran two layout runs and a synthesis. It passed
in 39.8 minutes. The commits after it change only documents and the wording
of a known failure's reason.

| Step | Two cores, commit 759c591 | Result |
|---|---|---|
| `make lint`, `make elab` | 0.1 min | pass |
| `make test` | 18.7 min (36.4 min of CPU) | 64 passed, 0 failed, 2 known failures |
| `make coverage`, `make formal`, `make mutants` (with `make equiv`) | 21.0 min (40.8 min of CPU) | coverage passed, 12 of 12 SymbiYosys tasks passed, 7 equivalence proofs passed, 39 mutants killed, 2 waived, 2 survivors listed and not run |
| Whole run | 39.8 min | pass |

The longest single jobs of the third step were the scheduler's queue proof
(261 s), the equivalence proof of M60 (310 s) and the proofs of the
scheduler's earliest deadline and the bounded feedback unit (135 s each).

## Known issues

* `make top-loopagc` fails and is listed in `dv/known_failures.txt`. After
  the AGC has pulled a 6 dB low level in and the AFE has stepped its gain up
  five times, the residual echo of that port is 1.28 dB above its level
  before the steps (-6.04 to -4.76 dB LSB², seed 1), against a target of 1 dB
  (the port that steps down ends 0.09 dB above). The residual is about
  0.25 LSB² there, where the measure moves by about 1 dB between windows, and
  every beat matched the model. With the testbench's earlier admission
  prediction the same seed read six steps and +1.29 dB, and seed 2 passed
  (+0.20 dB); seed 2 has not been run since.
* `make echo-256` fails and is listed: the 256-tap case decay80 at PAM-16 ends
  1.05 dB from the double-precision model, against 1 dB. Two roundings of the
  update were tried (a dither was worse, round half to even is kept). With the
  noise 75 dB down the 256-tap gap is 0.73 to 1.69 dB.
* `make top-bringuppam`, which is not part of `make test`, fails and is
  listed in `dv/known_failures.txt`. The PAM-32 port on the 300 m loop makes
  136 decision errors in 6,144 data-mode symbols (2.2%), while the PAM-8 port
  makes none in 38,640. Every beat matched the model. The double-precision
  model makes 1.4 to 1.6% errors in the same case (`loop_run
  dv/tests/cases/loop_g04_short.txt --pam=3 --nfb=16 --noise-db=70
  --thresh=11`, seeds 1 to 3), also with 8 feedback taps, 48 equalizer taps
  or the timing loop open, so the errors come from the equalizer's residual
  at the slicer (about 0.11 level²) and not from the noise. The datapath
  document gives no setting at which PAM-32 decisions are right (design
  review L-19), and no data-mode figure for PAM-8.
* The SG13G2 two-port macro returns no defined word for a read of the word
  being written, where the behavioral wrapper (`cec_ram_2p`) returns the old
  word. On the synthesis RAM wrappers, `make syn-top-longrun` and `make
  syn-top-bringup` found status reads over APB that reached the loops unit's
  or the monitors' state RAM in the cycle of the same port's state write. The
  read of AFE_GAIN in the long run returned 0x909D000B instead of zero, and the
  read of CONV in bring-up returned a count of 1,575 blocks and ended step 1
  early. Both units now drop any state RAM read that meets a write of the same
  word and answer such a status read from the word being written, so it
  returns the values after that block in the usual three or four cycles
  (interface document, "Requests that meet"). Both tests pass on the wrappers,
  and with `PLUSARGS=+ram_collisions` no read of any two-port macro met a write
  in either run. The unit testbenches of both units aim status reads at the
  write, and both checkers assert that the state RAM is never read at the
  address being written. The monitors' read enable now passes a compare of
  the read and write ports, which leaves +7.91 ns of setup slack before
  layout (`make synth UNIT=cec_mon`, physical design document).
* The timing loop locks where the first precursor at the slicer is zero, and
  the lock is unique only with the equalizer's cursor and precursor taps held
  (MODE.REF and HOLD). The data-mode figures of the datapath document come
  from the double-precision model (`make loop-run`) and cover only the cases
  whose decisions are right there: PAM-4 on all five test loops and PAM-16 on
  the 300 m and 1,200 m loops. At PAM-16 on the longer loops and at PAM-32 the
  decisions are 0.2% to 80% wrong. On the 2 km loop at PAM-32 the gain g sat at
  its clamp (design review L-17), which the bring-up's cursor rule avoids in
  the double model. The loop still steps between the two phases either side of its
  lock, less often since a command keeps
  half the threshold in the accumulator (2 to 22 commands per 20,480 blocks at
  PAM-4 in `make loop-run`, 2 to 38 before). Each command moves the echo path,
  so on the 6 km loop at PAM-16 the data-mode MSE is 0.13 to 0.14 level²
  against 0.024 with the loop open. The longer stays on each phase widen the
  spread of the 4,096-block MSE means, to 3.1 dB on the 3.5 km loop. At PAM-16
  the MSE takes up to 16,000 blocks to come back within 1 dB after a phase or
  level step.
* The step figures on the long loops depend on the seed (design review L-24).
  On the 6 km loop at PAM-4 a phase step of four late did not come back in 3
  of 6 seeds without feedback taps (`make loop-window`), before and after
  the hysteresis and with either AGC step rule. At seed 1, the seed of `make
  loop-run`, it comes back with the bring-up's AGC step rule, so that list
  passes, but only at that seed. A drop of 3 dB met the 1,536-block MSE figure
  on the 3.5 km and 6 km loops in 10 of 24 runs, and on the 2 km loop it
  misses at seed 1 with 0 and 16 feedback taps (2,304 and 1,792 blocks).
* The residual echo of data mode falls below 40 dB after phase commands
  (design review L-34). An earlier `make bringup-full` read 38.70 and
  37.62 dB on the two ports that made one and two commands in data mode. On
  commit ff8d066 `make bringup-seeds` read 40.31 to 44.90 dB on the four
  ports that made one or two, just above the limit. Each command moves
  the echo seen through the equalizer by 30 to 38 dB below the echo, and at
  its data-mode step the canceller takes thousands of blocks to learn it
  again. In `make loop-run` the residual echo is 40.1 to 47.5 dB below the
  echo over 20,480 blocks but 33.3 to 41.2 dB over the lowest 768 blocks. A
  larger echo step raises the canceller's own floor and does not help. Moving
  the echo taps with each command gained about 2 to 6 dB in the lowest 768
  blocks in the double model (`loop_run --echo-follow`), but it left the 300 m and 3.5 km loops
  below 40 dB and slowed the MSE's return after a phase step that no command
  made, so the engine does not have it (datapath document, Residual echo
  after phase commands).
* The hysteresis makes a fast timing loop wander around an exact lock (design
  review L-21). At the acquisition settings of `make top-loopphase` (KP 3,
  THRESH 8) the same test run for 1,024 blocks (`+loop_blocks=1024`) left the
  band of one step on one port, and a run of the bit-exact C model at those
  settings, outside the test suite, reached two steps from the lock at an SNR
  of 25 or 30 dB. The test itself runs 256 blocks and passes. The bring-up's
  data-mode settings have 16 times less loop gain and stayed on two adjacent phases in every case.
* In `make test` the bring-up tests end each step on its condition alone and
  run data mode for 768 to 2,048 blocks (verification document, Tests). Echo
  training then ends near 63 dB over APB after about 1,100 blocks, and the
  ports that reach data mode first spend longer in it, with up to three
  phase commands. Each command moves the echo path, so the residual echo of
  those ports ends 41.00 to 45.54 dB below the echo (`make top-bringup`,
  seeds 1 and 2), close to the 40 dB that the test checks, against 49.00 to
  52.04 dB on the ports without a command. In `make top-loopstep` the two
  ports of the level steps show their residual echo 39.17 and 38.74 dB below
  the echo after the step, which that test prints but does not check.
* At full length `make loopstep-full` fails on both far-end level steps, a
  miss listed after two attempts at the figure. Step 0 of the bring-up sets
  the AFE of the 300 m port two steps down, so the +3 dB step no longer clips
  (0 of 6,916 blocks, 509 without step 0), but on this release's RTL and
  bring-up the MSE over the 4,096 blocks from block 1,536 after the step is
  1.51 dB above the 4,096 blocks before it. After the -3 dB step on the
  1,200 m loop, whose AFE gain step 0 leaves alone, the MSE is 1.28 dB below
  its level before the step. The best figures of the other runs this release
  made were +0.89 dB after the rise (with a 64-block level step, which passes
  that step) and -1.26 dB after the drop (0.85 dB before step 0 was added).
  The MSE thus follows the far-end level by about half its change in both
  directions, which clipping cannot explain, and which would fit a
  misadjustment of the equalizer and feedback filter that grows with the
  signal power under fixed step shifts. We have not separated that cause, and
  the 4,096-block means of steady data mode move by up to 1.8 dB on their own.
  The phase steps pass. `make longrun-full` passes on this release (seed 1),
  and so does `make bringup-full` at seed 1. One full-length run takes 13 to
  18 minutes of CPU (806 to 843 s for `make bringup-full` at seeds 1, 3 and
  4, 1,062 s for `make loopstep-full`).
  The MSE tolerance of 3 dB around the datapath formula and the drift limit of
  1 dB between 4,096-block means are the testbench's own.
* `make bringup-seeds` fails at seed 4, where the PAM-16 port of the 1,200 m
  loop reads its residual echo 39.52 dB below the echo after two phase
  commands, against 40 dB (design review L-34). Seeds 1 to 3 pass. The
  bring-up's AGC step now never rounds toward the larger loop gain (interface
  document, Bring-up), so this port runs at AGC_STEP 6 and its MSE ends -0.34
  to +1.60 dB from the formula at seeds 1 to 4, where seed 2 ended 3.96 dB
  over it at AGC_STEP 5. In the double model it still misses the test's 3 dB
  MSE check at 9 of 100 seeds (`make loop-run LOOP_LIST=seeds`).
* The held CLIP mark is checked at the top level against the model in `make
  top-clip`, `top-irq`, `top-looptrain`, `top-loopclamp` and
  `top-clipdata`, and each of these fails on a copy whose model holds the mark
  for 1 or 12 blocks in place of 6 (deliberate test bugs, see the
  verification document). `make top-loopstep` checks the mark on every beat
  too, but at seed 1 none of its blocks clips, so there its check cannot
  fail. Of these tests only `make top-clipdata` runs the phase loop on held
  blocks, because looptrain and loopclamp clip in data mode with PLL_ON
  clear.
* Layout (`make pnr`) covers only part of the engine, and `make pnr-check`
  fails. On the current RTL the feedback state unit, the row sequencer, the
  output unit, every submodule of the array (a summing module and a lane group
  at the echo and at the equalizer parameters) and three submodules of the
  adaptation unit (`cec_adapt_lane`, `cec_adapt_exit` and the narrow
  `cec_adapt_grad`) pass. Several of them have 0.19 ns of hold slack at the
  fast corner, which is positive but below the 0.2 ns that hold repair aims
  at. The coefficient store's second run on the RTL before its registered
  pool request routed with no DRC violation but missed setup by 0.480 ns,
  from the input `pool_req_addr` through about 4 ns of hold delay cells and
  the bank select into a bank enable. The store now registers the pool
  request. Its first run on that RTL stopped in global routing on the
  router's own error GRT-0183 (heap underflow during 3D maze routing, a
  known fault of this OpenROAD version), its second, at a placement
  density of 0.58 in place of 0.60, stopped there with an overflow of 8,
  and its third, which let that overflow through to detailed routing, stopped
  on GRT-0232 (congestion too high) in the global route that follows timing
  repair. So the registered pool request has no layout, and the unit is a
  miss whose best figure is the -0.480 ns of the run before it.
  The history store's first run routed with no DRC violation but missed
  setup by 4.281 ns from the receive line macro's read data into the window
  register, a path that selects among the macro's words before any register
  and that the resizer left with a weak driver on a long net. The window is
  now cut so that the macro output passes one multiplexer and two gates. The
  second run on that RTL had +0.06 ns on the fixed path after global routing,
  but was stopped in detailed routing with 838 violations after 170 minutes,
  so the unit is a miss after two attempts.
  The AFE interface's run (before its CLIP hold) was stopped in detailed
  routing, after global routing left 0.07 ns of setup slack on
  `bb_rd_data`, which leaves the unit straight from the block buffer macro.
  The AFE interface now drives its block buffer macro from registers only,
  and the monitors drive their state RAM from registers except its read
  enable, which a 6-bit compare with the write port gates so that no read
  meets a write. Neither unit has a layout on this RTL. The loops unit missed
  setup by 0.041 ns in its first run, from the input `slot_desc` through
  eleven hold delay cells into its context queue, with the port delays
  counted from the ideal clock edge. The constraint now times the ports
  against a virtual clock 0.5 ns late, which stands for the neighbouring
  units' clock tree, and the second run passes (table above). Every other
  layout in the table was made with the earlier constraint and has not been
  repeated. Hold repair still put 7,150 delay cells into the loops unit,
  most of them between its own registers, because the 0.5 ns hold margin
  that the macro units need at their macro pins applies to every path
  (physical design document, Loops unit). Of the
  units above 40,000 cells only the array has been laid out in full, by its
  submodules (`cec_ff_sum` and a lane group at the echo and at the
  equalizer parameters), each of which passes. Both runs of
  `cec_fb_capture` were stopped unfinished, the second after 134 minutes in
  antenna repair, once detailed routing had reached no violation. Its hold
  repair added 1,212 buffers, many of them on input ports whose minimum delay
  does not include the clock tree, as in the coefficient store. The
  scheduler fits whole (33,602 cells in its layout run), but both of its runs
  were stopped in detailed routing, the second after global routing had left
  +0.14 ns of setup slack on the input `per_rd_data`. The run of
  `cec_mon_phase` was stopped in synthesis after 46 minutes, although its
  synthesis alone now takes under three minutes with the layout settings, and
  the cause was not found. The other submodules named in the physical design
  document were not run, and its Planned runs section lists their commands
  and cells. Control's `cec_ctrl_admit` synthesizes alone to 109,041 cells
  (more than half of them buffers, from the wire-load step of ABC, physical
  design document, Planned runs), so it is laid out at 24 ports, which keeps
  its kinds of path but not their full depth. Its first run missed setup by
  0.068 ns through nine hold delay cells, like the loops unit's first run,
  and `cec_adapt_source` missed hold by 0.063 ns on an output whose own
  clock tree is shorter than the 0.5 ns the constraint gives the neighbour.
  A single latency for every neighbouring unit is thus too small for the
  macro units and too large for the smallest units, and the 0.5 ns hold
  margin of the macro units pads every path of those units. Neither has been
  changed, and neither miss has had a second run. Control's APB module, the
  feedback phase and the monitor phase have no finished layout. In both control modules some
  inputs drive macro address pins without a register (`cfg_rd_port` and
  `cfg_rd_gen` in `cec_ctrl_admit`, `s_apb_paddr` and `shadow_rd_port` in
  `cec_ctrl_apb`), although in the admission module's run these were not on
  the worst paths. No KLayout DRC or LVS and no IR-drop analysis were run.
* After a stop, AFE_GAIN and PHASE_POS can be ahead of the AFE by the two
  commands that were still pending, and no status word shows the AFE
  interface's own gain position n (design review L-6, open). The interface
  therefore has software train a port again once its AFE gain or phase has
  moved. The residual echo of a port restarted in data mode on its old
  coefficients is not measured.
* `make top-bringupgain`, which is not part of `make test`, fails and is
  listed in `dv/known_failures.txt`. Every loop and PAM order whose estimate
  of GAIN passes 2^16 at the plant's own level makes decision errors in the
  double model (PAM-16 on the 2 km loop and PAM-32 on the 2 km, 3.5 km and
  6 km loops), so the test runs PAM-16 on the 1,200 m loop through a receive
  path 10 dB quiet, the least whole number of decibels that makes the rule
  apply in both the double model and the testbench. The port learned its equalizer with the cursor
  2^23 - 1, every beat matched the model and g stayed 15.64 dB under its
  clamp, but its echo training ended at the time-out with 61.08 dB over APB,
  short of the 63 dB that ends step 2, because the quiet path takes training
  toward the rounding of the 16-bit receive samples. So the RTL has run the
  larger cursor in steps 1 and 2 but not in data mode, where the double model
  alone covers it (`make loop-run LOOP_LIST=gain`).
* The clamp check of the bring-up, long-run and step tests reads g and CLAMP
  from the model's loop state after every block, which stands for the
  engine's because every beat matched, and reads LOCK_STATUS and PORT_STATUS
  over APB only at the end. SAT is sticky and is also set by saturated beats
  and by the compensation, and step 0 set it on two ports of `make
  top-bringup` and on the port of `make top-bringupgain`. A SAT read set at
  the end therefore
  passes when step 0, a saturated beat or a compensation clamp of the port
  explains it, as on two ports of `make top-bringup`, and the AGC's own
  clamp is checked through CLAMP alone there.
* The whole engine's netlist does not build in Verilator within 12 GB, so
  the smoke test runs one unit's netlist at a time, each cut from the
  whole-engine netlist and put in the RTL top. The gate-level runs have no
  cell delays, and only the smoke test and the reset check run on gates.
* After the timing fixes the feedback phase's stages carry 27 or 28 logic
  cells, a little above the house limit of about 25, with at least 3.9 ns of
  slack before layout (unit synthesis only).
* The admission blocking term counts Lmax + 12 cycles, the whole lead from a
  block's last strobe to the first slot that can take it (the compensation
  multiply, the ready path and the pick lead). The scheduler testbench runs
  sets at the limit with the worst phasing we know and misses no deadline,
  which is a simulation, not a proof, and it does not show that the whole lead
  is needed. Its boundary simulation also leaves out the 14-cycle delay that
  the loops and monitors add to cool-down.
* The SymbiYosys proofs are bounded where they did not close unbounded: the
  scheduler at 72 cycles (2 ports) and 40 cycles (4 ports, earliest deadline),
  the feedback unit and loops queue at 80 cycles, and the utilization sum of
  admission at 30 cycles. The proved bound of a pool access, 602 cycles from
  request to response, is an upper bound not shown to be reached, so it
  neither confirms nor refutes the 600 cycles that the interface document
  states. The verification document gives every proof's size and assumptions.
  The scheduler's earliest-deadline task runs on smtbmc with bitwuzla, which
  reaches its depth in under a minute of CPU where abc bmc3 took over five.
* The output unit's overrun counters (16 bits a port, each with its own
  incrementer) and control's port and excess tables (3,504 bits, in
  flip-flops under the RAM wrapper's 4,096-bit rule) are read one port at a
  time but stay in registers. The physical design document gives the reasons.
* Coverage excludes a push into a full port queue of the scheduler (four
  branches that we hold unreachable by reasoning, with an assertion that
  agrees, not by a proof) and the constant function of the control trees.
  Some reachable code is still not hit (a write of OVERRUNS, AFE gain
  positions -8 to -4, saturation of e and of the soft value), within the 90%
  of every module. `make top-loopagc`, a known failure, writes no coverage.
* The far-end detector keeps marking blocks after any lasting rise of the
  residual (a changed echo path as well as far-end speech) until a commit of
  the port restarts it. At 60 dB of echo reduction RES_POWER holds only tens of
  counts, so the reduction read over APB moves by about 0.3 dB per count.
* The loop status words keep the previous run's values after an enable until
  the first block of the new run has finished.
* TUSER carries the block number modulo 16, so a sink cannot count 16 or more
  consecutive drops of one port from the stream alone (OVERRUNS counts them).
* The unit testbenches of the loops and the monitors check against references
  written by the designers of those units. The top-level tests, which use the
  C model written from the specification alone, are the independent check.
  The loops testbench's restart case (design review L-26) also runs each of
  its blocks through the loop part of the bit-exact model.
* The testbench cannot see when block 0 of a new enable is issued. Its
  admission rules therefore keep the enable pending until all eight beats of
  block 0 have been delivered or 64 cycles have passed after its deadline, and
  a commit made after the sixth symbol of block 0 but before then waits. The
  64 cycles allow for the drop to reach PENDING, so an engine that ended the
  enable up to 64 cycles late after a dropped block 0 would still pass `make
  top-enablebusy`.
* A level step run while the far end is still silent makes no gain command on
  the 300 m loop, and a far-end rise of 3 dB in data mode then clips again
  (1,240 of 20,480 blocks with a clipped sample at PAM-4, 34 at PAM-32, in
  `make loop-run LOOP_LIST=silent`). The interface has software start the
  level step only once the far end sends, but no status word shows the
  receive level in data mode, so software cannot check it (design review
  L-30, open).
* The AFE interface keeps its per-port assembly and command state (1,008 bits)
  in flops, because two writers can update a port in one cycle and a stop
  clears a port at once.
* Mutants M63 and M64 are neither killed nor proved equivalent. Each turns a
  loop's increment into a decrement, so the loop ends only when its 32-bit
  index wraps. M63's random test ran into the wall-clock limit before any
  check, M64's adaptation testbench ended on a SIGKILL without a failed check,
  and Yosys elaborated neither file. Both are listed in
  `dv/mutants/survivors.txt` and `make mutants` does not run them.
* The SymbiYosys tasks have wall-clock limits (1,200 s in the files of the
  coefficient store, admission and output proofs, 3,600 s in `make formal`),
  so `make formal` can fail on a heavily loaded machine. In the last two-core
  run every task passed, the longest (the scheduler's queue proof) in 261 s,
  but on a machine at a load of 30 admit_load once reached only step 27 of 30
  in 1,200 s.
* CI's 39.8 minutes on two cores leave 20 minutes to the 60-minute limit but
  miss the 30 minutes that CI aims at.
* A review of this release's RTL found no functional fault, but the
  top-level tests on the synthesis RAM wrappers found one: a status read of a
  monitor or loop word could read the state RAM in the cycle that the port's
  state was written, which the SRAM macro leaves undefined. Both units now
  drop such a read and answer from the written word (interface document,
  Requests that meet). The review left these unchanged: the timing loop's command share subtracts two shifted copies of
  the threshold, a second 32-bit carry chain in its stage 4; the feedback state
  unit's write register loads under an enable that includes the input
  `fbw_valid` (about 219 flops); `cec_ff_lane_group` does not check that its
  product width fits its operands; and the adaptation unit's source and exit
  modules each keep a copy of the sideband stage constants.
* `make test` runs the coefficient store testbench and sixteen top-level
  tests on the synthesis RAM wrappers: smoke, random, refload, freeze, retap,
  relock, levelgap, backpressure, reset, review, freezeall, disable, loopdrop,
  commit, loopstat and longrun. Every other top-level test of `make test` but
  loopagc ran on the wrappers once at seed 1 before the state RAM fix and
  passed, apart from bringup, which passes since the fix, and they stay out
  of `make test` for CI time. Before the state RAM fix, no read met a write in
  these sixteen apart from the status reads of the long run. A change that
  starts relying on the old word is therefore caught only where a test makes
  the two meet, and Verilator stands for X with one random word per run,
  which can happen to be harmless. Our cycle models of the macros have no access or setup times.
