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

* 48 ports, each with its own symbol rate (32 kbaud to 1.5 Mbaud), PAM-4 to PAM-32, 16 to 256 echo
  taps, 8 to 48 equalizer taps and 0 to 16 feedback taps from one 6,144-word coefficient pool.
* Earliest-deadline-first slots back to back, overrun drops with history-only jobs, output credits
  and forced pool-access gaps.
* Sixteen coefficient banks steered by row parity, so that row reads and write-backs never collide,
  with APB access in idle bank cycles.
* Feed-forward array of 48 narrow and 16 wide lanes, three multiply stages and 40-bit accumulators.
  Two interleaved feedback phases with a two-cycle decision recursion, DFE and slicer.
* Delayed block LMS on all three filters with power-of-two steps, gear shift, leakage, gradient
  decimation, per-filter freeze and round-half-to-even updates.
* Timing loop (precursor detector, PI filter with hysteresis, AFE phase steps of 1/64 symbol, phase
  window with LOCK), AGC and AFE gain loop (steps of 1.5 dB), with each receive sample compensated
  back to the gain at enable. A clipped block and the six after it adapt nothing, and a clipped block
  moves no loop but can still lower the AFE gain.
* Monitors per port: MSE, residual echo and echo estimate power, far-end detection in echo
  training, convergence, and sticky flags with maskable interrupts.
* APB4 register map with shadow configuration committed at the block boundary, admission (ranges,
  pool fit, overlap, load and blocking), per-port status block and performance counters.
* Bit-exact C model, double-precision model, behavioral AFE on generated RLC loop responses, and
  bound assertion checkers on every unit but the row sequencer, whose reads the top-level checker covers. `sw/cec_regs.h` is the register header.

## Build and test

The tools are Verilator 5, Verible, slang, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, eqy, Icarus Verilog, ccache, gcc and Python 3 (SciPy only for `make loops`). Synthesis and
layout need the OpenROAD flow scripts (`FLOW_HOME`) and the IHP SG13G2 PDK (`PDK_ROOT`). The test
command, which `.ci/run` runs after installing what it lacks, is:

```
make lint elab test coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verible format check, then Verilator `-Wall` and slang on `rtl/cec.f` and on the build with the synthesis RAM wrappers |
| `make elab` | Yosys elaboration of `cec_top`, failing on a latch, combinational loop, undriven or multiply driven net |
| `make test` | model self-test, echo runs, register header check, unit testbenches and the top-level tests of `dv/tests/top_tests.txt`, seventeen of them also on the synthesis RAM wrappers, with coverage |
| `make coverage` | merges the coverage of the last `make test`, failing under 90% of a module's lines or branches or on a cover point never hit |
| `make formal` | the SymbiYosys proofs of `dv/formal/*.sby` |
| `make mutants` | the eqy proofs of the equivalent mutants (`make equiv`), then the mutant rows against their tests |
| `make top-NAME`, `make unit-NAME`, `make syn-top-NAME` | one top-level or unit test, or a top-level test on the synthesis RAM wrappers (`SEED=N`) |
| `make echo`, `make echo-rtl` | the echo-training run of both C models, and the RTL echo test for 60,000 symbols |
| `make loop-run`, `make loop-window` | the closed-loop runs of the double-precision model (`LOOP_LIST=steps`, `level`, `levelcause`, `hold`, `burst`, `gain`, `snr`, `seeds`, `window5` or `silent`, one case file each in `dv/tests/cases`) |
| `make bringup-full`, `make longrun-full`, `make loopstep-full`, `make bringup-seeds` | the bring-up, long-run and step tests at full length, the first at seeds 1 to 4 in the last |
| `make loops` | regenerates the loop responses in `dv/tests/cases` |
| `make synth` | synthesis and pre-layout timing of one unit (`UNIT=`) or the whole engine |
| `make pnr`, `make pnr-check` | layout of one unit (`UNIT=`, `PNR_TAG`, `PNR_PARAMS`, `PNR_DEFINES`), and the check of the layout runs in `build/pnr` or `PNR_RUNS` |
| `make netlist-smoke`, `make netlist-xcheck` | the smoke test with each unit's netlist in the RTL top, and the netlist in Icarus from X through reset |

`make echo` and everything from `make echo-rtl` down run outside CI. The verification and physical design documents
describe the tests and the synthesis, layout and netlist runs. Layout takes the row sequencer, feedback
state, coefficient store, AFE interface, history store, loops, scheduler and output units whole (the
scheduler and every submodule by `UNIT=`, the rest also by plain `make pnr`), and the array, feedback unit, adaptation unit, monitors and control, which are above 40,000 cells, as their
submodules, each at the size it has in the engine (Physical design, Layout).

## Measured results

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Reference load, overruns and late blocks over 2 ms | none | none in 12,001 blocks, every slot 14 cycles | `make top-refload` |
| Reference load, busy fraction | 87.5% | 87.50% (168,007 of 192,003 cycles) | `make top-refload` |
| Reference load, productive lane-cycles | at least 78% | 81.25% | `make top-refload` |
| Rate changes that admission accepts near its limit, sink always ready | no overrun | none, with the blocking sum at 65,088, 63,712 and 65,515 of 65,536, every beat bit-exact | `make top-rateadmit`, `make top-ratewait`, `make top-ratelen` |
| Echo reduction by 60,000 symbols, 80 taps, bit-exact C model | at least 60 dB | 68.89 to 69.68 dB over 14 cases | `make echo-default` |
| Gap to the double-precision model, 80 taps | within 1 dB | 0.13 to 0.46 dB | `make echo-default` |
| Echo reduction and gap, 256 taps on paths up to 80 symbols | 60 dB, 1 dB | 68.39 to 69.22 dB, gap 0.46 to 1.05 dB (one case misses) | `make echo-256` |
| Echo reduction on the RTL, 6 ports, 80 and 256 taps | at least 60 dB | 68.42 to 70.15 dB, every beat bit-exact | `make echo-rtl` |
| Bit-exact over the parameter range | every beat | every beat of the 64 corners and a random round | `make top-sweep` |
| Reset of one clock edge, then register reads from the first cycle after it | the interface document's reset values | every global register and one port's configuration and status words as documented | `make top-resetregs` |
| Layout at 96 MHz, routed, no DRC violation, no negative slack at both corners | every unit | not every unit passes (Layout below) | `make pnr`, `make pnr-check` |
| Whole engine synthesized and timed | timed at 96 MHz | 561,191 cells, 14.51 mm², +2.316 ns of setup slack before layout (commit 361ef20) | `SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top` |
| Netlist runs a top-level test and leaves reset known from X | pass | every control output known, and the smoke test passed by all 13 units' netlists (361ef20) | `make netlist-smoke`, `make netlist-xcheck` |
| Line and branch coverage, cover points | 90%, every point | at least 95.9% and 91.7% per module, 69 of 69 | `make coverage` |
| Formal proofs | every task passes | 12 of 12 tasks (nine proofs, four of them bounded, and three cover tasks) | `make formal` |
| Mutants | each killed, equivalent or waived (two at most) | of 48 counted rows, 39 killed, 7 equivalent, 2 waived | `make mutants` |

The main data-mode and loop figures below were checked on the RTL at seed 1, with every beat
bit-exact. The verification document gives every port's figures (Tests,
Measured figures), and the physical design document the synthesis and layout figures (Results,
Layout results).

| Figure | Checked | Measured | Make target |
|---|---|---|---|
| Timing loop acquisition from 8 phase steps | within one step by block 64 | from block 13 (late) and 15 (early) | `make top-loopphase` |
| Bring-up from reset of 4 ports among 44 reference ports | 60 dB of echo training, no decision error from data-mode block 256 | 63.63 to 63.74 dB over APB, no decision error | `make top-bringup` |
| Data mode for 20,480 blocks after bring-up, PAM-4 on the 1,200 m loop | no decision error, at most one phase command per 500 blocks | none in 161,792 symbols, 14 commands, MSE 0.26 dB over the formula | `make longrun-full` |
| Phase step of 4 after 20,480 data blocks | within one step by block 1,024, MSE within 1 dB | met on both ports | `make loopstep-full` |
| Clipping burst of 8 blocks in data mode | MSE within 1 dB of the twin from block 128 | -0.16 dB | `make top-clipdata` |
| AGC from a 6 dB level error | residual echo within 1 dB of before | +0.09 dB (step down), +1.28 dB (steps up, misses) | `make top-loopagc` |

## Layout

Each unit is laid out alone by `make pnr UNIT=<module>` at 96 MHz, at the slow and fast corners, whole
up to 40,000 cells and otherwise as the submodules it instantiates. A row gives the worst figures over
the unit's runs, and the physical design document gives every run, its constraint and the cause of each
miss (Physical design, Layout results). Runs from commit a7bb1f9 on count the port delays from the
clock at one of the unit's own flops, and the earlier ones from the ideal clock edge or a fixed 0.5 ns.
Those earlier runs are of modules that the release left unchanged and were not repeated. `make pnr-check`
over the release's runs (commits a7bb1f9 to 3d6f3c2, edba2bc for the scheduler, 1b1bb5e for the admission
entries block and 84c6ee5 for the load block, whose runs replace the earlier ones of those modules) passes 15 and fails
`cec_ctrl_apb` and `cec_ctrl_admit_entries`, and flags the
coefficient store, the feedback capture banks, the admission block of active copies and `cec_mon_state`
for hold delay cells over a tenth of their cells. The physical design document gives the cause for all
four. In `cec_mon_state` (617 delay cells, 11.4%) the block-end write reaches the state RAM macros from
the input ports without a register, so about 60 write data pins miss the macros' hold of about 1 ns at the
slow corner without a delay cell. Repair's 0.5 ns target at macro pins and the padding of both inputs of
the phase multiplexer make up most of the rest.

| Unit | Laid out | Commit | Cells | Die (µm), util. | Setup slow (ns) | Hold fast / slow (ns) | Hold delay cells | Result |
|---|---|---|---|---|---|---|---|---|
| cec_afe_if | whole, 6 macros | 254f7b9 | 20,673 | 2,600 x 960, 39% | 1.142 | 0.159 / 0.222 | 381 | pass |
| cec_ctrl | `cec_ctrl_admit` as its six blocks at 48 ports (entries, tables, load, ports, evaluation, active copies with 8 macros), `cec_ctrl_tree` (length, period), `cec_ctrl_div` | 6b3bcf0, 2b013ef, 96583dc; entries 1b1bb5e, load 84c6ee5 | 951 to 45,376 | from cell area, 40 to 55%; active copies 1,600 x 1,140, 48% | 1.746 (entries -0.026) | 0.081 / 0.340 | 56 to 2,332 | pass but for `cec_ctrl_admit_entries` (1b1bb5e, 45,376 cells, 43%, whole although above 40,000 cells), which misses setup by 0.026 ns, and `cec_ctrl_apb` (6b3bcf0, 10,182 cells, 1,760 x 1,100, 45%), which misses by 0.162 ns |
| cec_sched | whole | edba2bc | 43,177 | 1,287 x 1,287, 41% | 0.074 | 0.127 / 0.334 | 1,829 | pass |
| cec_coef_store | whole, 16 macros | a7bb1f9 | 10,809 | 1,800 x 2,860, 29% | 1.035 | 0.061 / 0.233 | 1,347 | pass |
| cec_hist_store | whole, 6 macros | a7bb1f9 | 25,717 | 2,600 x 960, 56% | 0.299 | 0.138 / 0.308 | 1,243 | pass |
| cec_ff_array | `cec_ff_sum`, `cec_ff_lane_group` (echo, equalizer) | before bbc9baf, da54bdd, 2b013ef | 4,936 to 23,904 | from cell area, 34 to 43% | 1.005 | 0.191 / 0.468 | | pass |
| cec_fb_state | whole, 10 macros | 1b8faf9 | 8,317 | 1,760 x 1,340, 48% | 0.713 | 0.221 / 0.377 | | pass |
| cec_fb_slicer | `cec_fb_phase`, `cec_fb_capture` | 6b3bcf0 | 10,817 to 27,194 | from cell area, 37 to 52% | 1.623 | 0.161 / 0.354 | 665 and 1,317 | pass |
| cec_adapt | `cec_adapt_lane`, `cec_adapt_exit`, `cec_adapt_grad` (narrow, wide), `cec_adapt_source` | 2b013ef, 96583dc, 6b3bcf0 | 2,806 to 21,420 | from cell area, 40 to 59% | 0.039 | 0.051 / 0.369 | 1,512 (source) | pass |
| cec_loops | whole, 6 macros | b34399f | 25,364 | 1,900 x 960, 59% | 1.581 | 0.175 / 0.283 | 2,453 | pass |
| cec_out_mon | whole | da54bdd | 21,429 | from cell area, 45% | 1.504 | 0.197 / 0.474 | | pass |
| cec_mon | `cec_mon_phase`; `cec_mon_state` with 6 macros | 6b3bcf0; 3d6f3c2 | 28,117; 5,393 | from cell area, 39%; 1,900 x 960, 38% | 0.431; 0.042 | 0.143 / 0.341; 0.194 / 0.273 | 544; 617 | pass |
| cec_row_seq | whole | 4fa843a | 970 | from cell area, 50% | 0.716 | 0.194 / 0.390 | | pass |

## Documents

The documents in `doc/` cover the interface (ports, registers, commit, admission and bring-up), the
datapath and unit interfaces, the design review, the reference models, verification and physical
design.

## Known issues

Known failures, each listed in `dv/known_failures.txt` with the same reason and the checks that it may fail (Verification, Known failures):

* `make top-loopagc`: the port whose AFE steps up five times ends 1.28 dB above its residual echo before the steps, against 1 dB, at about 0.25 LSB², where the measure moves by about 1 dB between windows (Verification, Measured figures).
* `make echo-256`: the 256-tap case decay80 at PAM-16 ends 1.05 dB from the double-precision model, against 1 dB, from the 20-bit echo multiplicand and updates that round to zero (Models, Echo training run).
* `make top-bringuppam` (outside `make test`): PAM-32 on the 300 m loop makes 92 decision errors in 6,152 data-mode symbols, and the double model makes 1.4% to 1.6% there at any feedback length but 1.1% at AGC_STEP 7 and 0.2% at AGC_STEP 8, so a slower AGC lowers that floor; the cause is not separated further (Datapath, PAM orders by loop and SNR).
* `make top-bringupgain` (outside `make test`): PAM-16 on the 1,200 m loop through a receive path 10 dB quiet ends echo training at its time-out with 61.26 dB over APB against 63 dB, near the rounding of the receive samples (Datapath, Range of g).
* `make bringup-seeds`: at seed 4 the PAM-16 port of the 1,200 m loop reads its residual echo 39.52 dB below the echo after two phase commands, against 40 dB (design review L-34); seeds 1 to 3 pass with the bring-up's AGC step rule (Datapath, Data-mode figures).
* `make loopstep-full`: after the far-end level steps of 3 dB the MSE ends 1.51 dB above (rise, 300 m) and 1.28 dB below (drop, 1,200 m) its level before, against 1 dB, because the AGC's update does not scale with g, so its loop gain and the wander of g grow with the far-end amplitude (Datapath, MSE after a far-end level step).
* `make loop-run LOOP_LIST=snr`: 16 cases at an SNR of 25 or 30 dB run to the end of the phase range, because 73% to 96% of their decisions are wrong (Datapath, PAM orders by loop and SNR).

Misses and limits:

* `cec_ctrl_apb` misses setup at the slow corner by 0.162 ns in its first layout, on the path from `s_apb_paddr` to a shadow macro's enable, which carries a hold delay cell because the input drives the macro without a register (Physical design, Layout results).
* `cec_ctrl_admit_entries` misses setup at the slow corner by 0.026 ns in its best of three layouts at the period read (1b1bb5e, 45,376 cells), on the path from `per_rd_port` through the 96-way select of the charged PERIODs into `per_rd_reg`, where single-strength cells drive the select's long wires. The other two gave -0.398 and -0.214 ns. A passing read would take a second cycle, which changes its latency and the scheduler (Physical design, Admission module).
* No KLayout DRC or LVS and no IR-drop analysis were run, and the gate-level runs have no cell delays (Physical design, Known limits).
* The whole engine's netlist does not build in Verilator within 12 GB, so the smoke test runs one unit's netlist at a time (Physical design, Gate-level simulation).
* The feedback phase's stages carry 27 or 28 logic cells, above the house limit of about 25, because their 30-bit sums map to carry chains (Physical design, Timing fixes).
* CI does not fit its 60-minute limit on two cores: `.ci/run` on a clean clone of f08eb25 with an empty HOME, pinned to two otherwise idle cores, passed in 68.1 minutes (`make test` 30.1 minutes, coverage, proofs and mutants 37.9 minutes) (Verification, Continuous integration).
* Four proofs are bounded (the scheduler at 88 and 40 cycles, the feedback unit at 80, the load sum at 30), and the load sum can miss its 1,200 s limit on a loaded machine (Verification, Formal proofs).
* The scheduler's queue proof lets the block period change at every block within a ratio of two, so it cannot reach two rate changes on consecutive blocks, which at full size would fill a port's queue in spite of the deadline cap; control's BUSY rule for a pending change excludes that case, and this rests on reasoning, not on a proof (Verification, Formal proofs).
* The proved pool-access bound of 602 cycles is not shown to be reached, so it neither confirms nor refutes the interface's 600 cycles (Verification, Coefficient store, admission and output).
* The admission limit rests on a simulation of the worst phasing we know, not on a proof, and leaves out the 14 cycles that the loops and monitors add to cool-down (Verification, Scheduler at the admission limit).
* The unit testbenches of the loops and the monitors check against references written by the designers of those units, and the top-level tests are the independent check (Verification, Unit and model tests).
* The testbench cannot see when block 0 of an enable is issued, so an enable that ends up to 64 cycles late after a dropped block 0 passes `make top-enablebusy` (Verification, Commits).
* Only seventeen top-level tests run on the synthesis RAM wrappers in `make test`, and the macro models have no access or setup times (Verification, Tests on the synthesis RAM wrappers).
* `make top-loopstep` checks the held CLIP mark, but none of its blocks clips at seed 1, and it prints the residual echo after its level steps without checking it (Verification, Hold length probes).
* In data mode each phase command moves the echo path, and the residual echo falls to 33.3 to 41.2 dB below the echo over the lowest 768 blocks, against 40 dB (design review L-34 and Datapath, Residual echo after phase commands).
* The data-mode figures cover PAM-4 on all five test loops and PAM-16 on the 300 m and 1,200 m loops only, because elsewhere the double model makes decision errors (design review L-19 and Datapath, Data-mode figures).
* On the 3.5 km and 6 km loops a drop of 3 dB met the 1,536-block MSE figure in 10 of 24 runs, on the 2 km loop it misses at seed 1 with 0 and 16 feedback taps, and a phase step of four late on the 6 km loop failed to return in 3 of 6 seeds (design review L-24 and Datapath, Data-mode figures).
* Without a phase window, the 6 km loop at PAM-4 without feedback taps runs to the end of the phase range after a step of four late at seeds 4 to 6 of 6, at a second zero of its detector. `make loop-window` reports these runs and passes, because the same runs with a window of 3 hold (Models, Phase window run).
* At the acquisition settings of `make top-loopphase` the hysteresis lets the phase wander past one step within 1,024 blocks, although the test's 256 blocks pass (design review L-21).
* A restart in data mode on old coefficients after the AFE's gain or phase has moved is not measured; AFE_STATE shows the AFE's own gain position and pending commands, and the interface has such a port trained again (design review L-6 and Interface, Status block).
* The level step makes no gain command on the 300 m loop while the far end is silent. RX_LEVEL shows the receive level for software to check first, but no run has measured which RX_LEVEL values tell a silent far end from a sending one on the test loops (design review L-30 and Interface, Status block).
* The bring-up needs p(0), the far-end power and the steady data-mode MSE of each port, which no register gives, so the line card's software must supply them per loop class and PAM order; the testbench takes them from its plant model (Interface, Bring-up).
* The bring-up's 32-block time-out of the RX_LEVEL.VALID wait and values of `s_tdm_tx` outside the allowed set are not exercised by any test, and in the full-length runs step 1 can end up to two block periods short of its 8,192-block minimum counted from the document's origin (Interface, Bring-up).
* The known-failures entries of `make bringup-seeds` and `make loopstep-full` were written from their tests' messages and have not been judged against a run (Verification, Known failures).
* `make loop-run` fails a case only when the phase leaves the plant's range or a window case misses its own figure, so the MSE and recovery figures of its other lists are printed, not checked (design review, introduction).
* Hold repair pads every path to the flow's 0.2 ns margin above the 0.1 ns port budget: none of the 1,317 delay cells of `cec_fb_capture` and about 595 of the 1,347 of `cec_coef_store` are needed at sign-off (Physical design, Layout results). In `cec_mon_state` the block-end write drives the state RAM's write pins from the unit's inputs without a register, so repair adds 617 delay cells, of which about 60 are needed (Physical design, Monitors' state block).
* After a rate increase, the block that waits at the acceptance and the port's next block can be due as little as 7/16 of the new block period apart, L / 8 beyond the port's charge. Admission's spare covers one such change at a time, and several at once were checked only in a scheduler-only simulation outside the project (design review C-9 and Interface, Overruns).
* A port holds at most two ready blocks only while every block's symbols arrive no faster than the PERIOD under which it is assembled. When the AFE raises a port's rate before the commit is accepted, a block is lost without a count and later block numbers shift. The engine does not detect it, and the interface document gives software the order of commit and rate change (Interface, Overruns, and design review C-5).
* A review left four minor points of the RTL: a second 32-bit carry chain in stage 4 of the timing loop's command share, about 219 flops of the feedback state unit loading under `fbw_valid`, no width check on the products of `cec_ff_lane_group`, and two copies of the adaptation sideband constants.
