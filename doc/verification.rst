Verification
============

The engine is verified at its top level against the bit-exact C model. A
behavioral AFE plays every port's line into the TDM bus, an APB4 driver
configures the engine and a seeded AXI4-Stream sink takes the output with
random backpressure. The scoreboard groups the output beats into blocks, runs
the model on exactly the symbols that the AFE sent for each block, and compares
every beat. A checker bound to ``cec_top`` watches the invariants of the
engine while the tests run. The tests and the model are written from the
Interface and Datapath documents, and expected values come only from the model
and from the admission rules recomputed in the testbench.

Testbench
---------

=============================== =================================================================
File                            Contents
=============================== =================================================================
dv/tb/cec_tb_top.sv             clock, engine, AFE and sink, scoreboard feed, cycle watchdog
dv/tb/cec_tb_if.sv              engine pins and the slot nets used for measurements
dv/tb/cec_tb_afe.sv             drives the TDM bus from the plant, one slot per cycle
dv/tb/cec_tb_plant.svh          per-port plant: symbol timing, PAM levels, echo, far end, noise
dv/tb/cec_tb_axis_sink.sv       ``m_axis_tready`` with a seeded ready percentage and stalls
dv/tb/cec_tb_env.svh            APB4 tasks, commits, admission prediction, scoreboard, end checks
dv/tb/cec_tb_mon.svh            monitor status words, port flags and interrupt against the model
dv/tb/cec_tb_pkg.sv             configuration type, region and load arithmetic, register map
dv/tests/cec_tb_tests.svh       the tests, one task per ``+test`` name
dv/tests/cec_tb_tests_sweep.svh parameter sweep, freeze and write, COMMIT during evaluation
dv/tests/cec_tb_tests_mon.svh   far-end start-up and interrupt tests
dv/sva/cec_invariants_chk.sv    invariants of the engine, bound to ``cec_top``
dv/gen/loops.py                 loop responses for the plant
=============================== =================================================================

Every test is one run of the testbench with ``+test=NAME +seed=N``. It prints
a count of checks by group and ends with a ``PASS`` line and ``$finish``, or
with a ``FAIL`` line and ``$fatal``. A test that has made no check fails, and
so does a run that reaches its cycle watchdog. The seed drives every random
stream (transmit levels, noise, coefficients, configurations and
backpressure) through the testbench's own generator, so a run depends on the
seed alone. RAMs and registers start from random contents
(``+verilator+rand+reset+2`` with ``+verilator+seed+N``), and assertions are
on.

Plant
~~~~~

Symbol n of a port is due n x PERIOD / 16 cycles after the port was started
and goes out in the port's next TDM slot. The transmit level is a random odd
level of the port's PAM order. The receive sample is the sum of the echo (the
transmit levels scaled to a unit peak and convolved with the loop's echo
response), the far-end signal (an independent PAM sequence through the loop's
far-end response, when enabled) and noise, times the port's gain, rounded and
clipped to 16 bits. A test can force a burst of full-scale samples. Every
symbol is recorded with the cycle in which the engine samples it and with its
echo part.

The loop responses are made by ``python3 dv/gen/loops.py`` (make loops, which
installs SciPy first) and are kept in ``dv/tests/cases``. The generator models
a twisted pair by its per-unit-length R, L, G and C with skin effect, forms the
line's ABCD matrix, and drives it through a hybrid whose 100-ohm balance does
not match the line's input impedance. The difference between the line voltage
and the balance replica is the echo path, and the voltage across the far-end
load is the insertion response. Both are taken for an NRZ pulse through
third-order transmit and receive filters, sampled at the symbol rate at the
far-end main cursor, and scaled together so that the echo plus the far-end
signal peaks at 0.9 of full scale for a unit transmit peak.

======================= ====== ======== ======
Loop                    Pair   Length   PERIOD
======================= ====== ======== ======
loop_g04_short.txt      0.4 mm 300 m    1536
loop_g04_long.txt       0.4 mm 2000 m   1536
loop_g05_medium.txt     0.5 mm 1200 m   1024
loop_g05_long.txt       0.5 mm 3500 m   6144
loop_g06_long.txt       0.6 mm 6000 m   48000
======================= ====== ======== ======

A loop file holds 80 echo taps and 16 far-end taps. Any loop can be given to any
port, and the PERIOD only says at which symbol rate the file was sampled.

Commits
~~~~~~~

A configuration change of a running port is written to the shadow registers,
and the COMMIT write is issued right after the strobe of the first symbol of one
of the port's blocks. The testbench then polls COMMIT_STATUS until it shows the
result. Because the next block starts eight symbol periods later, the change
applies from the next block. The testbench checks that no block of the port
starts between the COMMIT write and the poll that saw the result, and tells the
model the new configuration from that block on. An enable is committed while
the plant sends nothing for the port, and the plant starts the port after the
result, so block 0 begins with the first symbol sent.

Before every commit the testbench works out the expected result from the checks
of Interface, "Commit and admission", in their order. It keeps its own copy of
every port's charged load, slot length, PERIOD and reserved regions, with both
configurations while a change is pending. The reason read back must match. A
test waits for PORT_STATUS.PENDING and STOPPING to clear before it relies on a
change having landed.

Scoreboard
~~~~~~~~~~

Beats are grouped by TDEST into blocks of eight. The first beat's TUSER block
number is compared with the next expected block of the port, and every block
skipped is a drop. The model is told of it with ``cec_model_drop``, and the
count must equal the port's OVERRUNS register at the end. The model is then run
on the block with ``cec_model_block``, and decision, soft value, TUSER and
TLAST must match for all eight beats. At the end of a test the plant stops and
the output drains. Every block that was complete but never delivered then
counts as a drop, and OVERRUNS, the five sticky flags of every port and all
6144 pool words (read over the APB window) are compared with the model.
IRQ_STATUS, IRQ_PORTS_LO and IRQ_PORTS_HI and the ``irq`` pin are then
compared with what the model's flags and the IRQ_ENABLE read back give.

Monitors
~~~~~~~~

The model keeps each port's monitor state as the datapath document specifies
it and marks far-end blocks itself, so a marked block's missing gradient is
part of every bit-exact comparison. The MON register is written with the rest
of the shadow configuration and reaches the model with the configuration at
its block boundary. The testbench writes MON only when a test sets it, so
tests that leave the monitors at their reset value never access it.

Status words are compared only while the port has no block in flight, because
the model runs a block when its beats arrive and so lags the engine. Tests that
configure the monitors compare words 0x14 to 0x3C of every port's status block
at the end, and the far-end and interrupt tests also compare them at their
pauses. A sticky flag is cleared in the model at the same point as its write
of one to PORT_STATUS, so the far-end and interrupt tests clear flags only
while the port is paused.

Invariants
~~~~~~~~~~

The checker sees the top-level ports and the nets ``slot_valid``,
``slot_desc``, ``seq_valid``, ``seq_addr``, ``wb_valid``, ``wb_addr``,
``issue_valid``, ``issue_port``, ``overrun_valid``, ``overrun_port``,
``beat_valid`` and ``beat_data`` of ``cec_top``. A violation prints a
``FAIL invariant`` line and stops the run.

=============================== ==================================================================
Invariant                       How it is checked
=============================== ==================================================================
Output matches the model        the scoreboard, on every beat of every port in every test
Every block once and in order,  slots and history-only jobs of a port carry SEQ one above the last
or reported as an overrun       (0 at block 0), beats leave in the order of the issued slots,
                                history-only jobs and ``overrun_valid`` differ by at most two,
                                the output FIFO returns exactly the beats produced, and the
                                scoreboard accounts for every block
Reads and write-backs stay in   the row reads of a slot are base + 8c for every c below the
the port's region, and regions  descriptor's rows, and rows and slot length match the tap lengths,
never overlap                   every write-back is the row read WB_DELAY cycles earlier and
                                never in the bank half read in that cycle, and no other port's
                                slot uses a port's region between two of its own slots
No accumulator wraps silently   the accumulators are not visible at the top, so this rests on the
                                scoreboard: a wrap gives values or a TUSER saturation bit that
                                differ from the model, which saturates as specified
=============================== ==================================================================

The checker also requires the stream to hold stable while stalled, PSLVERR
only with PREADY, and PREADY, PSLVERR, TVALID, ``m_cmd_valid`` and ``irq`` low
while reset is taken.

Tests
-----

Every test is run by ``make test``. The smoke test takes ``+freeze=N`` to
choose which filters adapt (7, all frozen, by default), the random test
takes ``+rounds=N`` and ``+round_cycles=N`` (3 rounds of 120,000 cycles by
default), the sweep test takes ``+rounds=N`` random rounds after its corner
rounds and ``+round_cycles=N`` for every round (1 and 100,000 by default), and
the echo test takes ``+symbols=N`` (10,000 by default).

============= ==========================================================================
Test          Stimulus and checks
============= ==========================================================================
smoke         2 ports at PERIOD 1024 with (80, 24, 8), filters frozen, random
              coefficients, 80% sink ready, at least 200 blocks each and no drops
random        rounds of 3 to 10 ports with adaptation on and 75% sink ready. The first
              round has all eight corners of the tap lengths at PERIOD 1024 and 48000,
              every PAM order and decimation code, and the 86-cycle slot. Later rounds
              draw corners and random values of PERIOD, lengths, PAM order, decimation,
              mode, steps, gear, leakage and gain, with the far end on in data mode.
              Halfway through a round one running port changes its PERIOD, steps, gear,
              freeze bits and mode between two of its blocks
refload       48 ports at PERIOD 1536 with (80, 24, 8) and decimation code 1, LOAD 57360
              and BLOCKING as the admission rule gives it, then 2 ms (192,000 cycles) measured with the PERF
              counters: no overruns, the last beat of every block accepted before its
              port's next block is ready, busy fraction 0.875 within one block period's
              slots (672 / PERF_CYCLES), every slot 14 cycles and slots at least 14
              cycles apart, productive lane fraction at least 0.78
backpressure  16 reference ports and a sink stall of 3072 cycles. Overruns must occur,
              with the OVERRUN interrupt, IRQ_STATUS and IRQ_PORTS_LO, and the ports
              stay bit-exact for 30,000 cycles after the recovery (design review DR-2)
commit        every refusal reason with its code: CLEARING right after reset, RANGE at
              each limit with the accepted boundary beside it, ALIGN, POOL with 32
              regions of 192 words filling the pool exactly (DR-9), OVERLAP, INPLACE
              (DR-4), LOAD with 47 reference ports and a long fast port, BLOCKING with
              the DR-8 set, a 32 kbaud port of R = 43 among fast ports up to the load
              limit accepted, BUSY while a change is pending and while stopping, and
              mode off accepted with out-of-range fields. It also reads and writes LOOP
              and MON (reset value, stored bits, no effect on the other shadow words),
              checks that both reach the slot descriptor after a commit, reads all 16
              words of a status block (no PSLVERR, unserved words zero, answer within
              ANSWER_MAX + 3 cycles), writes one (ignored), reads the block of port 48
              (PSLVERR) and reads back IRQ_ENABLE bit 5
odd           5 ports of different rates, lengths and modes, 70% sink ready
reset         reset in mid-traffic with an APB access held open: outputs low during
              reset, an ID read set up in the first cycle after reset completes after
              one wait state, STATUS.READY low, a commit refused as CLEARING, a pool read
              done no earlier than 384 cycles after reset and reading zero, then 4 new
              ports bit-exact
disable       mode off committed 3 cycles after a slot of the port issues, an immediate
              re-enable refused as BUSY and another port's commit of the same region
              refused as OVERLAP, then the region given to the other port and the first
              port enabled elsewhere (DR-7)
retap         48 reference ports, a new region filled over APB under full traffic, one
              port's tap lengths and base changed, another port's base moved, an in-place
              change refused, no overruns, every APB access done within 600 cycles
              (DR-4, DR-5)
clip          2 ports in echo training with the equalizer frozen and a burst of 12
              full-scale samples: clipped blocks in TUSER, PORT_STATUS.CLIP on that port
              only, IRQ_STATUS.CLIP, ``irq`` and IRQ_PORTS_LO
echo          4 ports at PERIOD 1024, one per PAM order, each on its own loop with the far
              end silent and noise 70 dB below the echo. Echo training from zero echo
              taps with the equalizer frozen at a unit cursor on f(0) and the feedback
              frozen, decimation code 1, the reset STEP and GEAR values (read back after
              reset) and g = 256. Each port sends exactly ``+symbols=N`` symbols (10,000 by
              default) and prints its echo reduction over the last 2,000. With N of 60,000
              or more every port must reach 60 dB. MON averages the training powers with
              shift 4 and sets CONV_BLOCKS and CONV_EXP. At the end the status words,
              the CONV flag and 10 log10(EST_POWER / RES_POWER) are read over APB, the
              words and the flag compared with the model and the figure printed
gear          1 port in echo training with echo steps 2 to 31 and gear interval 2, then
              interval 0 for 30 blocks, then 1, then 6 and 2 once the count has passed 2.
              The descriptor's GEAR_OFS of every slot and the model's offset after every
              block must follow the rule of Datapath, "Arithmetic", recomputed in the
              testbench
review        design review R-3: a change committed after a port's symbols stopped stays
              pending, keeps both regions reserved (OVERLAP) and makes a second change BUSY,
              then mode off is accepted, clears PENDING at once and frees both regions for
              two other ports. R-6: a port with L = 86 among 34 silent reference ports,
              its change to L = 44 held pending, a reference port refused as BLOCKING until
              the change lands and then accepted, with LOAD and BLOCKING read back
loopphase     2 ports in data mode at PAM-4 with a unit cursor, PLL_ON, KP 4, KI 31 and
              THRESH 8, the AFE 8 phase steps late on port 0 and early on port 1. The
              plant's pulse must give Kd of 160 to 640, PHASE_POS must reach the lock
              within one step by block 64 and stay there, and the slicer error must fall
              by at least 1 dB
loopagc       2 ports trained to at least 60 dB, then data mode with g 6 dB high on port
              0 (raw level near full scale, AFE steps down) and 6 dB low on port 1 (raw
              level low, AFE steps up). At the end g must be within 1 dB of the ideal,
              and the residual echo, with the rounding of the bus and compensated samples,
              within 1 dB of its level before the steps
loopmode      1 port with all loops on through training, data, training and data.
              Training blocks leave the loop state alone, their soft values are those of
              GAIN (computed from z), LIVE_GAIN read in training is the AGC's g, and the
              first data block after training uses it
looptrain     a raw level that asks for a gain step in every block and a clip burst in
              training: no command in training, then exactly 7 steps up to the clamp in
              data mode
loopload      the reference load with all three loops on every port: no overruns, no
              late block, commands on every port
loopcool      one 1.5 Mbaud port alone and then among 31 more with sink stalls that hold
              its blocks to just before the deadline: its beats and commands must not
              change
loopstat      the five loop status words of 2 ports over APB against the model, and
              words 9 to 15 and an unused port reading zero
loopdrop      a port whose loops moved n, the phase and the integrator is stopped and
              enabled again under a stalled sink, so that block 0 is dropped. The next
              block starts afresh: exactly 7 gain steps up to the clamp, and the status
              words read GAIN, n 7 with 7 steps, and zero phase, integrator and
              accumulator (design review L-2)
loopclamp     a signal at 1.5 of full scale makes the AFE step down until the bus is
              clean, after which the compensation clamps. Clamped blocks must carry
              TUSER bit 4, and CLIP and SAT must be set (L-4)
sweep         the 64 corners of the parameter range in rounds that admission accepts,
              then random rounds strictly between the corners (see below). Adaptation
              on, random steps, gear, leakage and gain, far end on in data mode, 85% sink
              ready. Every refused candidate is committed and must give the reason the
              rules give. After each round the round's pool words are compared with the
              model, and every corner must have delivered 50 blocks (PERIOD 1024) or 3
              (PERIOD 48000)
freeze        a 32 kbaud port in data mode with adaptation on among 24 fast ports. The
              sink stalls just before one of its blocks is ready, so that block's slot
              waits, and all filters are frozen before it issues. PENDING must stay set
              past the old slot's write-back and clear only with the first frozen block.
              The region is then rewritten over APB under traffic, read back, read again
              after three frozen blocks, and the port is unfrozen. Later blocks are
              bit-exact on the new words, and the model takes them after the first frozen
              block
evalcommit    a COMMIT write back to back with the COMMIT of an accepted enable, and one
              with the COMMIT of a refused change of the same running port, each followed
              by a COMMIT_STATUS read that still shows the first evaluation. Both second
              writes must get PSLVERR, the first results must be as predicted, and the
              second port must stay off until its own later commit
farend        2 ports in echo training from zero echo taps with FE_RATIO 4 and RES_AVG 3.
              After 150 blocks the far end starts on one port in the middle of a block.
              Its blocks are marked, the region read at a pause and again after 20
              marked blocks must not change, FAREND and ``irq`` rise with the FAREND
              cause enabled and fall after a write of one. After the far end stops at
              most 3 more blocks are marked and the echo taps adapt again. The other
              port is never marked
irq           OVERRUN, SAT, CLIP, FAREND and CONV each raised on its own port (10, 35,
              12, 40 and 47) while the others are paused, then COMMIT. For each cause:
              ``irq`` low with no cause enabled and with every other cause enabled, high
              with its own cause, IRQ_ENABLE read back, IRQ_PORTS_LO and IRQ_PORTS_HI
              naming the port, a write of one to the other flags leaving it set and a
              write of one to its own bit clearing it. COMMIT is not cleared by a zero
              and is cleared by a one
============= ==========================================================================

Monitor unit testbench
~~~~~~~~~~~~~~~~~~~~~~

``make unit-mon`` (``dv/unit/mon``) drives ``cec_mon`` alone with 6,000 rounds
of two slots, their z bundles and block exits on ten ports, with random MON
settings, clipped blocks, far-end bursts, restarts by FILL = 0 and CFG_FIRST
(history-only jobs included) and status reads of every word. Its reference
follows the Monitors section of the datapath document and checks every
far-end mark, every block-end state word, every CONV event and every status
answer. A quarter of the blocks that can be marked put the residual power
exactly at the threshold or one above it. The run fails if it saw no mark, no
CONV event or no status answer.

Scheduler at the admission limit
--------------------------------

The scheduler's unit testbench (``make unit-sched``) drives the scheduler and
the output unit with its own model of the ports, one TDM slot per cycle, and
fails on any block that is dropped or issued at or after its deadline. Three
of its sets sit at the admission limit with the worst phasing we know. Fast
ports at PERIOD 1024 fill consecutive TDM slots and share one start, so the
last symbols of every third block land in consecutive cycles. A slow port one
slot earlier has its last symbol one cycle before that burst, so an idle
engine starts its long slot BLOCK_LEAD cycles after that symbol, just before
the burst becomes visible, and every fast block waits behind it.

=========================== ============================================== =========
Set                         Ports                                          Sum
=========================== ============================================== =========
burst of short slots        slow L = 84 at PERIOD 43008, 38 fast L = 10,   65536
                            4 fast L = 8
long fast slots             slow L = 84 at PERIOD 43008, 4 fast L = 84,    65536
                            6 fast L = 10, 2 fast L = 8
32 kbaud port               slow L = 86 at PERIOD 48000, 37 fast L = 10,   65515
                            5 fast L = 8
=========================== ============================================== =========

The sum is utilization plus blocking plus gap reserve, and two more cycles on
the slow slot must be refused. A slow block period of 21,504 cycles is 14
times the fast burst pattern, so in the first two sets every slow block meets
a burst (five in 110,000 cycles), and the test counts these meetings. The 32
kbaud port meets the burst once in its 40,000 cycles. Forced pool gaps are
taken as often as the scheduler allows.

Parameter sweep
~~~~~~~~~~~~~~~

The corners are every combination of PERIOD 1024 and 48000, 16 and 256 echo
taps, 8 and 48 equalizer taps, 0 and 16 feedback taps and the four PAM orders.
The decimation code of a corner is the number of its upper values plus its PAM
code, modulo 4, so every tap set at each rate runs all four codes over the PAM
orders. Half of the corners run in echo training and half in data mode.

Corners are tried heaviest first. Each one is placed after the last region of
the round and kept if the testbench's admission rules accept it, and a corner
that does not fit in the pool waits for the next round without a commit. No
corner is refused on its own, so every round places at least one. Admission
refuses combinations for two reasons:

* BLOCKING. A PERIOD 1024 corner with 256 echo taps at decimation code 0 has
  L = 86, the longest slot. Its blocking term is ceil((86 + CEC_BLOCK_LEAD) x
  2^17 / 1024), which is 11520 at a lead of 4 cycles and leaves 53760 for the
  utilization. The four such corners charge 44032 together. Once a round
  holding them is near that limit, every further corner is refused, slow ones
  included.
* LOAD. Without that slot, a round is full at 58982, which about ten fast
  corners with 256 echo taps (5632 each at L = 44) reach.

The 352-word regions of the 256-tap corners also limit a round to 17 of them.
With seed 1 and a lead of 4 cycles, ``make top-sweep`` placed the 64
corners in four rounds of 9, 15, 30 and 10 corners and committed 95 refused
candidates (80 BLOCKING, 15 LOAD), and its random round placed 29 ports. The
run prints every refusal with its configuration.

Running the tests
-----------------

``make test`` builds every testbench once and then runs the tests side by side,
with as many jobs as ``nproc`` reports (``TEST_WORKERS=N`` sets another count).
All top-level tests share one build. A test starts as soon as its own build
has finished, so the short builds and their tests run while the scheduler
testbench, the longest build, is still compiling. The run prints one line per
build and per test with its time, then a summary, and it exits non-zero if any
test fails. A test whose build fails, that crashes or that runs past 30 minutes
counts as failed. A test listed in ``dv/known_failures.txt`` (make target and
reason) still runs, and its failure is reported without failing the run.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, which
are deliberate test bugs applied only to copies of the tree. The lines were
drawn with shuf over the units listed in ``dv/mutants/units.txt``, half of them
in control logic, and each line's fault comes from a fixed list of operators.
A row gives the file, the line, the old and new text and the test that catches
the fault.

The runner finds a row's line by its old text, which must match a whole line
exactly. If the text occurs more than once in the file, the occurrence nearest
the recorded line is taken, and if it no longer occurs the row is reported as
"line gone". ``python3 scripts/mutants.py relocate`` writes the current line
numbers back into the table. Rows are never removed. A row whose line is gone
or that does not build (``dv/mutants/no_build.txt``) no longer counts, and
``python3 scripts/mutants.py draw --add N`` appends N new rows drawn the same
way, from lines not yet in the table, so that control and data rows stay at
half each. A new unit is opened to mutants by one line in ``units.txt`` (name,
class, test for new rows, and any sub-module file stems), and its rows join
``make mutants`` once the unit is listed in ``dv/mutants/ci_units.txt``.

``make mutants`` copies the tree once per worker, one worker per usable core.
For each row it applies the fault, rebuilds the row's testbench and runs the
row's test. Mutant builds split the C++ per function and compile through
ccache, so only the pieces of the changed module are compiled again (a
top-level mutant build took 16 s against 56 s for a clean build). The C++ stays
at ``-O1``. A top-level build at ``-O0`` saves little once the cache is warm,
and its random test with M21 applied had not finished after ten minutes on a
loaded machine, against 53 s for the clean test at ``-O1``. Before
the rows, every test in use is built and run on the clean tree (a pass from
``make test`` on unchanged sources is reused), and a test that fails there
kills nothing. A row counts as killed only when its test fails. A build error
and a wall-clock time-out are reported as such and never count as kills, and
the cycle watchdog of a testbench is an ordinary test failure. A survivor must
be listed in ``dv/mutants/survivors.txt`` or waived in
``dv/mutants/waivers.txt`` (at most two, each with its reason), otherwise the
run fails. ``run --search`` tries every test that contains the row's file,
shortest first, and ``--update`` writes the first test that kills the row into
its test column.

The scheduler testbench has a directed case for M04. A port at PERIOD 2056
sees its next block about 20 cycles before the waiting block's deadline, and
the credit is held low until a cycle swept around that push, so on some trials
the waiting block issues in the cycle the next one is pushed. The case fails
unless this happens at least once, and with M04 applied it fails on the block
order (checked with the testbench cut down to this case).

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A surviving row that cannot change behavior is proved equivalent with eqy.
``dv/formal/<row>.eqy`` reads the unit as gold and the same unit with the
row's fault as gate, with the RAM wrappers as black boxes, and ``make equiv``
writes the gate file from the table and runs every proof. Rows with a proof
are not simulated by ``make mutants``, which reports them as equivalent. A
proof that does not finish within ``EQY_TIMEOUT`` (1200 s) fails.

===== ============== =========================================================
Row   Top            How it is proved
===== ============== =========================================================
M07   cec_out_mon    one partition, SAT k-induction (k up to 5)
M11   cec_sched_edf  one partition, SAT k-induction (k up to 5)
M17   cec_hist_store one partition, SAT k-induction (k up to 5)
M47   cec_mon_square one partition, SAT k-induction (k up to 5)
M05   cec_sched_port in the scheduler's context, abc pdr (unbounded)
===== ============== =========================================================

M01 and M15 were proved on the AFE interface before the gain compensation was
added. On the rewritten interface the proof of M01 did not finish within five
minutes, and M15 now puts a second driver on the raw-peak mask bits, which
``make elab`` reports and no simulation test sees. Both are listed in
``dv/mutants/survivors.txt``.

M05 sets the due flag of the empty second queue entry after a pop. At the
port's own outputs that is visible, because ``head_due`` can differ while the
queue is empty. ``cec_sched`` pops only a port whose ``has_block`` is set and
reads ``head_due`` only together with ``has_block``, so the proof wraps the
port in ``dv/formal/cec_sched_port_ctx.v``, which applies both rules, resets
the port in the first cycle and masks the outputs in that cycle. The due
flags, the count, the pop and the reset are left unmatched, so their gold and
gate copies stay inside one partition and the property is proved over every
cycle. As a check of the setups, a copy with a fault that does change behavior
(the due flag of a push and pop on a one-block queue set instead of cleared) and
the row M35 both fail their proofs.

Gate-level runs
---------------

The synthesized netlist runs the smoke test in Verilator, one unit at a time
in the RTL top (``make netlist-smoke``), and the whole engine's netlist runs a
reset check from X in Icarus (``make netlist-xcheck``), both outside CI. The
physical design document describes how the netlist and the cell models are put
together and gives the results. The reset check is our own testbench,
``dv/netlist/cec_netlist_xcheck_tb.v``. It checks the engine's valid, ready and
error outputs in every cycle from the first after a reset of one edge to cycle
700, across the pool clear, and a few register reads against values of the
register map.

To show that the reset check can fail, ``make netlist-xcheck-fault`` runs it on
a copy of the netlist in ``build/netlist-x/fault`` with a deliberate test bug.
The flop that drives ``m_axis_tvalid`` takes its own output as D, so it is
never reset and keeps the X it starts with. The target passes only if the check
fails and names ``m_axis_tvalid``. On the netlist of the whole-engine run the
check reported ``m_axis_tvalid`` as X in every one of the 701 cycles, from the
first cycle after reset, and failed, while the same check on the netlist as
synthesized passed. The faulty copy is made in the build folder only.

Cover points
------------

The cover properties of the checker are read from the coverage data of
``make coverage``. The scoreboard's counts (blocks, drops, saturated beats,
clipped and training blocks) are printed at the end of every test.

================================================ ===========================
Cover point                                      Aimed at by
================================================ ===========================
history-only job                                 backpressure
first slot under a new configuration             commit, retap
slot of a clipped block                          clip
slot length 86, slot length 8                    random, sweep
PERIOD 1024 and PERIOD 48000 in a slot           random, sweep
decimation codes 0 and 3, PAM-4 and PAM-32       random, sweep
echo training slot                               random, odd, clip
row read and write-back in one cycle             every test with traffic
overrun                                          backpressure
stream stalled with data                         every test with backpressure
every refusal reason                             commit
================================================ ===========================

Limits of the testbench
-----------------------

The block number in TUSER counts modulo 16, so the scoreboard cannot tell 16 or
more consecutive drops of one port from none. The tests keep sink stalls short
enough that a port drops only a few blocks in a row, and the OVERRUNS check at
the end would show a miscount.

The region check of the checker sees only slots, so it finds an overlap only
when both ports run. A change of region whose first block is dropped rather
than issued could be reported wrongly, and no test makes that case.

The plant applies the AFE commands that it takes from the command lines. The
loop checks compare every command taken with the model's command for that
symbol, check that gain steps of a port are at least 24 symbols apart (the
hold-off of two blocks), and work out each block's clip from the bus samples
and the AFE's gain position since the enable, against TUSER bit 4. The residual
echo of the loop tests is the plant's echo, scaled by the compensation, minus
the model's echo estimate. The figure with sample rounding uses the
compensated bus sample minus the plant's far-end and noise part instead. With
``+afe_from_model`` the plant ignores the command lines and takes the model's
commands, which runs a loop test's stimulus against the model alone. Such a
run always fails.

The engine's z is not visible at the ports, so the echo test measures the
residual on z of the bit-exact model (``cec_model_last_z``) after each block.
The figure holds for the engine only because every output beat of the run
matched the model. The echo power is the plant's echo part before noise and
rounding.

