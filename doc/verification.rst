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

============================ ===============================================================
File                         Contents
============================ ===============================================================
dv/tb/cec_tb_top.sv          clock, engine, AFE and sink, scoreboard feed, cycle watchdog
dv/tb/cec_tb_if.sv           engine pins and the slot nets used for measurements
dv/tb/cec_tb_afe.sv          drives the TDM bus from the plant, one slot per cycle
dv/tb/cec_tb_plant.svh       per-port plant: symbol timing, PAM levels, echo, far end, noise
dv/tb/cec_tb_axis_sink.sv    ``m_axis_tready`` with a seeded ready percentage and stalls
dv/tb/cec_tb_env.svh         APB4 tasks, commits, admission prediction, scoreboard, end checks
dv/tb/cec_tb_pkg.sv          configuration type, region and load arithmetic, register map
dv/tests/cec_tb_tests.svh    the tests, one task per ``+test`` name
dv/sva/cec_invariants_chk.sv invariants of the engine, bound to ``cec_top``
dv/gen/loops.py              loop responses for the plant
============================ ===============================================================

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
counts as a drop, and OVERRUNS, the sticky flags of every port and all 6144
pool words (read over the APB window) are compared with the model.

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
default), and the echo test takes ``+symbols=N`` (10,000 by default).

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
              and BLOCKING 1536, then 2 ms (192,000 cycles) measured with the PERF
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
              mode off accepted with out-of-range fields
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
              or more every port must reach 60 dB
gear          1 port in echo training with echo steps 2 to 31 and gear interval 2, then
              interval 0 for 30 blocks, then 1, then 6 and 2 once the count has passed 2.
              The descriptor's GEAR_OFS of every slot and the model's offset after every
              block must follow the rule of Datapath, "Arithmetic", recomputed in the
              testbench
review        design review R-3: a change committed after a port's symbols stopped stays
              pending, keeps both regions reserved (OVERLAP) and makes a second change BUSY,
              then mode off is accepted, clears PENDING at once and frees both regions for
              two other ports. R-6: a port with L = 86 among 35 silent reference ports,
              its change to L = 44 held pending, a reference port refused as BLOCKING until
              the change lands and then accepted, with LOAD and BLOCKING read back
============= ==========================================================================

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
M01   cec_afe_if     one partition, SAT k-induction (k up to 5)
M07   cec_out_mon    one partition, SAT k-induction (k up to 5)
M11   cec_sched_edf  one partition, SAT k-induction (k up to 5)
M15   cec_afe_if     one partition, SAT k-induction (k up to 5)
M17   cec_hist_store one partition, SAT k-induction (k up to 5)
M05   cec_sched_port in the scheduler's context, abc pdr (unbounded)
===== ============== =========================================================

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
slot length 86, slot length 8                    random
PERIOD 1024 and PERIOD 48000 in a slot           random
decimation codes 0 and 3, PAM-4 and PAM-32       random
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

While the timing and gain loops are not built, every AFE command is counted as
an error, and the plant applies none.

The engine's z is not visible at the ports, so the echo test measures the
residual on z of the bit-exact model (``cec_model_last_z``) after each block.
The figure holds for the engine only because every output beat of the run
matched the model. The echo power is the plant's echo part before noise and
rounding.

Planned tests
-------------

These tests wait for parts that are not built or for test code not yet
written.

======================== ==================================================================
Test                     What it will check
======================== ==================================================================
AFE gain step            After training to 60 dB, a data-mode AGC step of the AFE gain must
                         leave the residual echo within the target, because the receive
                         path scales samples back to the training gain (loops unit)
gain race                Block k+1 of a 1.5 Mbaud port issued right after block k's slot
                         must use the gain and loop state that block k produced, under
                         heavy contention and in a quiet engine alike (loops unit)
freeze and write         A running adapting port is committed frozen, the test waits for
                         PENDING to clear, writes its region over APB and checks that no
                         later write-back changed any written word
COMMIT during evaluation A second COMMIT write inside an evaluation gets PSLVERR
far-end start-up         Far-end activity during echo training marks the blocks and stops
                         their gradients (monitors)
======================== ==================================================================
