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

================================= =================================================================
File                              Contents
================================= =================================================================
dv/tb/cec_tb_top.sv               clock, engine, AFE and sink, scoreboard feed, cycle watchdog
dv/tb/cec_tb_if.sv                engine pins, the slot nets used for measurements, the accepted change and
                                  the configuration read
dv/tb/cec_tb_afe.sv               drives the TDM bus from the plant, one slot per cycle
dv/tb/cec_tb_plant.svh            per-port plant: symbol timing, PAM levels, echo, far end, noise
dv/tb/cec_tb_axis_sink.sv         ``m_axis_tready`` with a seeded ready percentage and stalls
dv/tb/cec_tb_env.svh              APB4 tasks, commits, admission prediction, scoreboard, end checks
dv/tb/cec_tb_mon.svh              monitor status words, port flags and interrupt against the model
dv/tb/cec_tb_loops.svh            AFE commands against the model, per-block trace of the loops
dv/tb/cec_tb_pkg.sv               configuration type, region and load arithmetic, register map
dv/tests/cec_tb_tests.svh         the tests, one task per ``+test`` name
dv/tests/cec_tb_tests_sweep.svh   parameter sweep, freeze and write, COMMIT during evaluation
dv/tests/cec_tb_tests_mon.svh     far-end start-up and interrupt tests
dv/tests/cec_tb_tests_loops.svh   timing and gain loop tests
dv/tests/cec_tb_tests_cov.svh     tests added for coverage closure
dv/tests/cec_tb_tests_bringup.svh bring-up, long data-mode run, phase and level steps, clipping burst
dv/tests/cec_tb_tests_review.svh  a restart with the old phase window, commits in the gap of the level step,
                                  second commits to a port whose enable is pending
dv/sva/cec_invariants_chk.sv      invariants of the engine, bound to ``cec_top``
dv/gen/loops.py                   loop responses for the plant
================================= =================================================================

Every test is one run of the testbench with ``+test=NAME +seed=N``. It prints
a count of checks by group and ends with a ``PASS`` line and ``$finish``, or
with a ``FAIL`` line and ``$fatal``. A test that has made no check fails, and
so does a run that reaches its cycle watchdog. The seed drives every random
stream (transmit levels, noise, coefficients, configurations and
backpressure) through the testbench's own generator, so a run depends on the
seed alone. RAMs and registers start from random contents
(``+verilator+rand+reset+2`` with ``+verilator+seed+N``), and assertions are
on.

The top holds reset for ten clock edges before a test starts, and for exactly
one edge in powerup. The bound checkers are on from the first cycle after the
reset edge. A property that looks at an earlier cycle (``$past``, ``$rose``,
``$fell`` or a pipeline of the checker's own) checks only cycles whose history
lies after the edge, because a register cleared by the reset would otherwise
seem to change on its own. The row flags of the coefficient store come through
three metadata registers that are not reset, so the array checker takes them
from the fourth cycle after the edge.

Plant
~~~~~

Symbol n of a port is due n x PERIOD / 16 cycles after the port was started
and goes out in the port's next TDM slot, with a random odd level of the
port's PAM order. The receive sample is the echo (the transmit levels scaled to
a unit peak through the loop's echo response) plus the far-end signal (an
independent PAM sequence through the loop's far-end response) plus noise,
times the port's gain, rounded and clipped to 16 bits. Each symbol is recorded
with the cycle in which the engine samples it, its echo part and the far-end
symbol sent with it, so that decisions can be compared with the far end. A
test can force a burst of full-scale samples, silence the port's own
transmitter (level 0 on the bus, no echo), switch the far end on or off, step
the sampling phase by whole 1/64 steps and scale the far-end signal, each from
a chosen symbol. The noise is an rms in receive LSBs. The bring-up tests put
it 70 dB below the echo, as the datapath document's figures assume, which
gives a far-end SNR of 58 to 81 dB on the test loops.

``python3 dv/gen/loops.py`` (``make loops``, which installs SciPy first) makes
the loop responses in ``dv/tests/cases``. It models a twisted pair by its
per-unit-length R, L, G and C with skin effect and drives the line's ABCD
matrix through a hybrid whose 100-ohm balance does not match the line's input
impedance. The line voltage less the balance replica is the echo path, and the
voltage across the far-end load is the insertion response. Both are taken for
an NRZ pulse through third-order transmit and receive filters, sampled at the
symbol rate at the far-end main cursor, and scaled together so that echo plus
far-end signal peaks at 0.9 of full scale for a unit transmit peak.

======================= ====== ======== ======
Loop                    Pair   Length   PERIOD
======================= ====== ======== ======
loop_g04_short.txt      0.4 mm 300 m    1536
loop_g04_long.txt       0.4 mm 2000 m   1536
loop_g05_medium.txt     0.5 mm 1200 m   1024
loop_g05_long.txt       0.5 mm 3500 m   6144
loop_g06_long.txt       0.6 mm 6000 m   48000
======================= ====== ======== ======

A loop file holds 80 echo taps and 16 far-end taps. Any loop can be given to
any port, and the PERIOD only says at which symbol rate it was sampled.

Commits
~~~~~~~

A change of a running port is written to the shadow registers, and COMMIT is
written right after the strobe of the first symbol of one of the port's
blocks. The testbench polls COMMIT_STATUS for the result, checks that no block
of the port started in between, and tells the model the new configuration from
the next block on, which starts eight symbol periods later. An enable is
committed while the plant sends nothing for the port, and the plant starts the
port after the result, so block 0 begins with the first symbol sent.

Before every commit the testbench works out the expected result from the checks
of Interface, "Commit and admission", in their order, and the reason read back
must match. It keeps its own copy of every port's charged load, slot length,
PERIOD and reserved regions, with both configurations while a change is
pending. A test waits for PORT_STATUS.PENDING and STOPPING to clear before it
relies on a change having landed.

An enable is pending from its acceptance, and a second commit of a mode other
than off is predicted BUSY until block 0 of the port is issued or dropped. The
testbench sees neither event directly. It takes the enable as still pending
while three or more symbols of block 0 are to come. The last of them is then at
least two TDM frames away and a slot starts no earlier than 12 cycles after a
block's last strobe, while the evaluation ends within 64 cycles. It takes the
enable as landed once all eight beats of block 0 have been delivered or 64
cycles have passed after its deadline. The 64 cycles allow for the drop to
reach PENDING. They also mean that an enable which ends up to 64 cycles late
after a dropped block 0 passes ``make top-enablebusy``. A commit that falls
between the two waits until one of them holds, and a synchronized commit then
waits for the next block start again. A port that never sends a symbol stays
pending, so a change of it is BUSY until it is switched off.

Scoreboard
~~~~~~~~~~

Beats are grouped by TDEST into blocks of eight. The first beat's TUSER block
number is compared with the port's next expected block, and every block
skipped is a drop, which the model is told of (``cec_model_drop``) and which
must show in the port's OVERRUNS at the end. The
model then runs the block (``cec_model_block``), and decision, soft value,
TUSER and TLAST must match for all eight beats. At the end of a test the plant
stops and the output drains, every complete block never delivered counts as a
drop, and OVERRUNS, the six sticky flags of every port and all 6144 pool words
(read over the APB window) are compared with the model. IRQ_STATUS,
IRQ_PORTS_LO, IRQ_PORTS_HI and the ``irq`` pin must then agree with the
model's flags and the IRQ_ENABLE read back.

The loop trace also works out the clip of every block from the plant's bus
samples and the compensation at the AFE's gain position, with the hold length
that the model reports (``cec_model_clip_hold``). TUSER bit 4 of every beat
must equal both the model's mark and that clip or one in the hold before it.
Per port the trace counts the blocks clipped by their own samples, the held
blocks after them and the holds that ended, over every run since the reset.
The tests that clip print these counts and fail unless they saw the holds
their stimulus is built to give.

Monitors
~~~~~~~~

The model keeps each port's monitor state as the datapath document specifies
it and marks far-end blocks itself, so a marked block's missing gradient is
part of every bit-exact comparison. MON reaches the model with the rest of the
configuration at its block boundary. The testbench writes MON, LOOP and LOCK
only in tests that change them. Word 0x24 (LOCK_STATUS) is kept by the loops,
and the model returns it among the monitor words.

Status words other than AFE_STATE and RX_LEVEL are compared only while the
port has no block in flight, because the model runs a block when its beats
arrive and so lags the engine. AFE_STATE and RX_LEVEL are compared at every
read, at the cycle the interface document names, because the testbench feeds
the model the enables, stops, strobes and loop state writes in cycle order.
The loop state write is taken as ``fbs_done_valid`` plus the seven cycles of
the datapath document's timing table. Tests that configure the monitors
compare words 0x14 to 0x3C of every port's status block at the end, and the
far-end and interrupt tests also compare them at their pauses. A sticky flag
is cleared in the model at the same point as its write of one to
PORT_STATUS, so the far-end and interrupt tests clear flags only while the
port is paused.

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
No accumulator wraps silently   the bound checker of every summing module of the array asserts
                                that each accumulation stays in the signed 40-bit range
                                (``ec_acc_no_wrap``, ``ff_acc_no_wrap``). The later sums are
                                checked by the scoreboard, because a wrap gives values or a
                                TUSER saturation bit that differ from the model, which
                                saturates as specified
=============================== ==================================================================

The checker also requires the stream to hold stable while stalled, PSLVERR
only with PREADY, and PREADY, PSLVERR, TVALID, ``m_cmd_valid`` and ``irq`` low
while reset is taken.

Tests
-----

Each top-level test runs alone with ``make top-NAME``, and ``make test`` runs
all of them but bringuppam and bringupgain. Some tests take options:
``+freeze=N`` of smoke (the freeze bits, 7 or all frozen by default),
``+rounds=N`` and ``+round_cycles=N`` of random (3 rounds of 120,000 cycles)
and of sweep (random rounds after the corner rounds and cycles of every round,
1 and 100,000), ``+symbols=N`` of echo (10,000), ``+clip_lead=N`` and
``+clip_tail=N`` of clipdata (data-mode blocks before and after the burst, 512
and 256), and ``+equalizer_blocks=N`` and ``+train_blocks=N`` of the bring-up
tests (the minimum lengths of steps 1 and 2). ``make top-powerup`` runs
powerup once at each seed of ``POWERUP_SEEDS`` (1 to 6) and ignores ``SEED``.

The table runs from plain traffic and load through configuration changes,
overload and reset, the monitors, the loops and the status words to the
bring-up tests.

============= ========================================================================================================
Test          Stimulus and checks
============= ========================================================================================================
smoke         2 ports at PERIOD 1024 with (80, 24, 8), filters frozen, random coefficients, 80% sink ready, at least
              200 blocks each and no drops
odd           5 ports of different rates, lengths and modes, 70% sink ready
random        rounds of 3 to 10 ports with adaptation on and 75% sink ready. The first round has all eight corners of
              the tap lengths at PERIOD 1024 and 48000, every PAM order and decimation code, and the 86-cycle slot.
              Later rounds draw corners and random values of PERIOD, lengths, PAM order, decimation, mode, steps,
              gear, leakage and gain, with the far end on in data mode. Halfway through a round one running port
              changes its PERIOD, steps, gear, freeze bits and mode between two of its blocks. At least one slot of
              decimation code 0 must start within WB_DELAY cycles of the end of a slot of another code, or the
              reverse, so that the two meet at the write-back
refload       48 ports at PERIOD 1536 with (80, 24, 8) and decimation code 1, LOAD 57360 and BLOCKING as the admission
              rule gives it, then 2 ms (192,000 cycles) measured with the PERF counters: no overruns, the last beat of
              every block accepted before its port's next block is ready, busy fraction 0.875 within one block
              period's slots (672 / PERF_CYCLES), every slot 14 cycles and slots at least 14 cycles apart, productive
              lane fraction at least 0.78
slowfast      1 port at PERIOD 48000 (32 kbaud) with (256, 24, 8), so R = 43 and L = 44, among 45 ports at PERIOD 1024
              with (60, 8, 0) and L = 10, all in data mode at decimation code 1 with 100% sink ready. The admission
              rules give LOAD 57,721 and a blocking sum of 65,145 against 65,536, so one more fast port would be
              refused. LOAD must read back as the rules give it, and over 80,000 cycles no block may overrun or finish
              late, with at least 3 blocks from the slow port (design review DR-8)
sweep         the 64 corners of the parameter range in rounds that admission accepts, then random rounds strictly
              between the corners (Parameter sweep below). Adaptation on, random steps, gear, leakage and gain, far
              end on in data mode, 85% sink ready. Every refused candidate is committed and must give the reason the
              rules give. After each round the round's pool words are compared with the model, and every corner must
              have delivered 50 blocks (PERIOD 1024) or 3 (PERIOD 48000)
freezeall     8 ports in data mode with adaptation on, port p with the freeze bits p, so every combination runs. Beats
              and the pool must match the model, every word of a frozen filter and every padding word must keep its
              loaded value, and the echo taps of each port whose canceller adapts must move
gear          1 port in echo training with echo steps 2 to 31 and gear interval 2, then interval 0 for 30 blocks, then
              1, then 6 and 2 once the count has passed 2. The descriptor's GEAR_OFS of every slot and the model's
              offset after every block must follow the rule of Datapath, "Arithmetic", recomputed in the testbench
echo          6 ports at PERIOD 1024 with the far end silent and noise 70 dB below the echo: one per PAM order with 80
              echo taps, each on its own loop, and PAM-4 on the 6 km loop and PAM-16 on the 2 km loop with 256 echo
              taps. Echo training from zero echo taps with the equalizer frozen at a unit cursor on f(0) and the
              feedback frozen, decimation code 1, the reset STEP and GEAR values (read back after reset) and g = 256.
              Each port sends exactly ``+symbols=N`` symbols and prints its echo reduction over the last 2,000. With N
              of 60,000 or more every port must reach 60 dB. MON averages the training powers with shift 4 and sets
              CONV_BLOCKS and CONV_EXP. At the end the status words, the CONV flag and 10 log10(EST_POWER / RES_POWER)
              are read over APB, the words and the flag compared with the model and the figure printed
commit        every refusal reason with its code: CLEARING right after reset, RANGE at each limit with the accepted
              boundary beside it, ALIGN, POOL with 32 regions of 192 words filling the pool exactly (DR-9), OVERLAP,
              INPLACE (DR-4), LOAD with 47 reference ports and a long fast port, BLOCKING with the DR-8 set, a 32
              kbaud port of R = 43 among fast ports up to the load limit accepted, BUSY while a change is pending and
              while stopping, and mode off accepted with out-of-range fields. It also reads and writes LOOP, MON and
              LOCK (reset value, stored bits, no effect on the other shadow words), checks that all three reach the
              slot descriptor after a commit, reads all 16 words of a status block (no PSLVERR, unserved words zero,
              answer within ANSWER_MAX + 3 cycles), writes one (ignored), reads the block of port 48 (PSLVERR) and
              reads back IRQ_ENABLE bits 0 to 6
disable       mode off committed 3 cycles after a slot of the port issues, an immediate re-enable refused as BUSY and
              another port's commit of the same region refused as OVERLAP, then the region given to the other port and
              the first port enabled elsewhere (DR-7)
retap         48 reference ports, a new region filled over APB under full traffic, one port's tap lengths and base
              changed, another port's base moved, an in-place change refused, no overruns, every APB access done
              within 600 cycles (DR-4, DR-5)
review        design review R-3: a change committed after a port's symbols stopped stays pending, keeps both regions
              reserved (OVERLAP) and makes a second change BUSY, then mode off is accepted, clears PENDING at once and
              frees both regions for two other ports. R-6: a port with L = 86 among 34 silent reference ports, its
              change to L = 44 held pending, a reference port refused as BLOCKING until the change lands and then
              accepted, with LOAD and BLOCKING read back
evalcommit    a COMMIT write back to back with the COMMIT of an accepted enable, and one with the COMMIT of a refused
              change of the same running port, each followed by a COMMIT_STATUS read that still shows the first
              evaluation. Both second writes must get PSLVERR, the first results must be as predicted, and the second
              port must stay off until its own later commit
levelgap      46 reference ports (LOAD 54,970), one of them with traffic, and ports 0 and 1 at PERIOD 1024 with L = 20
              (u = 2,560), port 0 in the level step (design review L-32). Port 1's enable is refused as LOAD while
              port 0 runs. Port 0 then commits mode off and waits for STOPPING to clear, port 1 is enabled in that
              gap, and port 0's enable for step 1 must be refused as LOAD. The same gap is then taken by port 1's
              enable on port 0's region, after which port 0 must be refused as OVERLAP, ahead of LOAD, and by a change
              of reference port 2 to PERIOD 1024 at decimation code 0 (u = 3,584), after which it must be refused as
              LOAD. Last the restart with nothing committed in between is accepted. LOAD and PORT_STATUS are read
              after each step
enablebusy    second commits to ports whose enable is pending, 100% sink ready. Port 5 is enabled in data mode and
              committed again to echo training with another gain once seven symbols of block 0 are out. The sink holds
              block 0's beats, so the commit must wait for block 0's deadline, and it must then be accepted and land.
              Port 4 is committed again while fewer than six symbols of block 0 are out, once with other steps, gain
              and mode and once with 300 echo taps. Both must be BUSY (BUSY ahead of RANGE) with PENDING set and mode
              2, PENDING must be clear after block 0's deadline, and 16 blocks must match the model under the first
              configuration. Port 6 is enabled without symbols and must still be pending and BUSY 20,000 cycles later,
              and its mode off must be accepted and leave it off. Port 7 is enabled at PERIOD 1024 while the sink
              stalls, so that block 0 is dropped, and after the deadline PENDING must be clear and a change accepted.
              LOAD is read while ports 4 and 6 are pending
freeze        a 32 kbaud port in data mode with adaptation on among 24 fast ports. The sink stalls just before one of
              its blocks is ready, so that block's slot waits, and all filters are frozen before it issues. PENDING
              must stay set past the old slot's write-back and clear only with the first frozen block. The region is
              then rewritten over APB under traffic, read back, read again after three frozen blocks, and the port is
              unfrozen. Later blocks are bit-exact on the new words, and the model takes them after the first frozen
              block
backpressure  16 reference ports and a sink stall of 3072 cycles. Overruns must occur, with the OVERRUN interrupt,
              IRQ_STATUS and IRQ_PORTS_LO, and some port must issue a block right after its own history-only job. In
              the 30,000 cycles after the stall every port must stay bit-exact, drop no further block and deliver at
              least 30,000 / (PERIOD / 2) - 1 blocks (design review DR-2)
rateup        port 31 in data mode at PERIOD 10,713 with (16, 8, 0), and port 9 in echo training at PERIOD 6144 with
              (48, 16, 4), PAM-8 and decimation code 0. The sink stalls until the output FIFO is full, and each port
              then commits a PERIOD of 1500 or 1024, all else unchanged, between the ready event of a block that waits
              and the next symbol. At least three blocks under the new PERIOD must become ready before that block's
              own deadline, and the block must be dropped. OVERRUNS is read after the commit and the next block
              have brought that deadline forward and before the block's own, and it must count exactly the drops
              whose deadline by Interface, "Overruns", has passed. Every block whose deadline falls in the stall
              must be dropped, and the sink resumes 4,000 cycles after the later commit. The 32 blocks of each port
              ready after that must be delivered and bit-exact, and OVERRUNS and the OVERRUN flag must match the
              blocks missing from TUSER
rateadmit     the case of design review C-4 with the sink always ready. Ports 0 to 10 run at PERIOD 4096 and ports 11
              and 12 at PERIOD 48000, all in data mode with (256, 48, 16) and decimation code 0 (L = 86), each in its
              own region. Ports 11 and 12 are committed to PERIOD 1024 while their block 1 is assembled, and LOAD must
              read 52,288 and BLOCKING 12,544 (a sum of 65,088). Block 20 of ports 0 to 10 and block 1 of ports 11 and
              12 are ready in one frame, at F + port, and the AFE sends ports 11 and 12 at the new rate from F + 64,
              so block 2 is ready at F + 539 and F + 540. Block 1 of ports 11 and 12 must be issued within 512 cycles
              of its ready cycle and block 20 of the others within 2,048. No block of any port may be dropped,
              OVERRUNS must read 0 and OVERRUN be clear on every port, and every block must be processed and bit-exact
ratewait      ports 0 to 12 at PERIOD 8192 and ports 13 to 15 at PERIOD 24000, all with L = 86 and the sink always
              ready, with a block of every port ready in one frame at F + port. Ports 13 to 15 commit PERIOD 1024
              right after their block 1 is ready, while it waits behind the slots at PERIOD 8192, and the AFE sends
              them at the new rate from 64 cycles after the last acceptance. LOAD must read 50,912 and BLOCKING 12,544
              (a sum of 63,712). Block 1 must be issued within 512 cycles of its port's acceptance, with the other
              checks of rateadmit. The numbers are chosen so that block 1 of port 15 would miss its deadline if only
              the cap moved it
ratelen       the two cases of design review C-11 with the sink always ready. Ports 1 to 6 run at PERIOD 1024 and
              port 40 at PERIOD 48000 with L = 86, and the AFE sends port 0 at PERIOD 48000. In the rate decrease
              port 0 runs at PERIOD 1024 with L = 8 and commits PERIOD 48000 with L = 86 between blocks 1 and 2. In
              the mirror it runs at PERIOD 48000 with L = 86 and commits PERIOD 1024 with L = 8 while its block 2 is
              assembled, and the AFE sends block 3 at the new rate. Block 2 of port 0 and block 48 of ports 1 to 6
              are ready in one frame at F + port, 8 cycles after block 2 of port 40. Each case runs first at the
              review's load (L = 80, 80, 80, 80, 74 and 8 on ports 1 to 6), where the commit must be refused as LOAD
              with LOAD at 52,715 or 51,926, BLOCKING at 12,544 and PENDING clear. It runs again with ports 4 and 5 at
              L = 42 and 34, the highest load that admits the commit, which must then be accepted with LOAD at 52,715
              (a blocking sum of 65,515). PENDING must be set when block 2 is ready, and LOAD must fall to 41,942 or
              42,731 once the change has landed. Every block of the frame must be issued by its deadline of
              Interface, "Overruns", no block may be dropped, OVERRUNS must read 0 and OVERRUN be clear on every
              port, and every block must be processed and bit-exact. The engine is reset between the four runs
reset         reset in mid-traffic with an APB access held open: outputs low during reset, an ID read set up in the
              first cycle after reset completes after one wait state, STATUS.READY low, a commit refused as CLEARING,
              a pool read done no earlier than 384 cycles after reset and reading zero, then 4 new ports bit-exact
resetregs     every global register and the shadow words, flags and counters of port 37 set away from their reset
              values under traffic (a port at GAIN 200,000, a stalled sink, a commit refused as RANGE), then a reset
              of exactly one rising edge. From the first cycle after it every global register, the unmapped global and
              per-port words and port 37's per-port and status blocks must give the reset value, PSLVERR and wait
              states of the interface document, which the test holds, with irq, TVALID and ``m_cmd_valid`` low and
              PERF_CYCLES counting from the reset. Port 37 is then enabled again and its blocks checked
powerup       a reset of exactly one rising edge from the random power-up state of each seed. An ID read set up in
              the first cycle after the edge, then STATUS, LOAD, COMMIT_STATUS, IRQ_STATUS and port 0's PORT_STATUS
              and OVERRUNS must give their reset values and wait states with irq, TVALID and ``m_cmd_valid`` low.
              After READY port 0 runs 16 blocks at PERIOD 1024, checked with the pool against the model
lastport      port 47 alone, run with LOCK WINDOW 3 around CENTER -2, stopped, then the engine reset. With the engine
              idle the scheduler reads the active configuration of port 47's generation 1, which the first enable
              after the reset writes. Port 47 is enabled in echo training with LOCK zero and changed to data mode
              after 24 blocks, and 48 blocks and the pool are checked against the model
commitread    port 47 alone in data mode at PERIOD 1024 with the sink always ready, enabled and then changed twelve
              times at block starts, each time with another GAIN and LOCK. With the engine otherwise idle the
              scheduler's configuration read rests on an entry of port 47, so every second change is accepted in a
              cycle in which ``cfg_rd_port`` and ``cfg_rd_gen`` name the port and its new generation. The testbench
              watches ``chg_valid``, ``chg_port`` and the read address in the engine, takes the new generation from
              its own count of accepted commits (one flip per commit), and prints how many changes met the read, of
              which there must be at least one. Every accepted commit must raise ``chg_valid`` once with its port,
              the first slot after each change must carry the new generation, no block may be dropped, and every
              beat and the pool must match the model. On the synthesis RAM wrappers the macro leaves the word of
              that read undefined, so the bound checkers must make no claim on it. It runs with ``make
              top-commitread`` and ``make syn-top-commitread``
clip          2 ports in echo training with the equalizer frozen and a burst of 12 full-scale samples on port 1, which
              clips 2 blocks and holds 6 more. Port 1 is paused after the third held block: PORT_STATUS.CLIP set on
              that port only, IRQ_STATUS.CLIP, ``irq`` and IRQ_PORTS_LO, with the flags and status words compared with
              the model. CLIP is cleared there and must be set again by the three held blocks after the pause, with
              ``irq`` high, TUSER bit 4 on the last held block and not on the block after it, and CLIP must stay clear
              once it is cleared after the hold
farend        2 ports in echo training from zero echo taps with FE_RATIO 4 and RES_AVG 3. After 150 blocks the far end
              starts on one port in the middle of a block. Its blocks are marked, the region read at a pause and again
              after 20 marked blocks must not change, FAREND and ``irq`` rise with the FAREND cause enabled and fall
              after a write of one. After the far end stops at most 3 more blocks are marked and the echo taps adapt
              again. The other port is never marked
irq           OVERRUN, SAT, CLIP, FAREND and CONV each raised on its own port (10, 35, 12, 40 and 47) while the others
              are paused, then COMMIT. For each cause: ``irq`` low with no cause enabled and with every other cause
              enabled, high with its own cause, IRQ_ENABLE read back, IRQ_PORTS_LO and IRQ_PORTS_HI naming the port, a
              write of one to the other flags leaving it set and a write of one to its own bit clearing it. COMMIT is
              not cleared by a zero and is cleared by a one. The CLIP case runs twice, paused inside the hold after a
              burst and again after its last held block, so the second case's flag comes from held blocks alone, and
              CLIP must stay clear after the hold
loopphase     2 ports in data mode at PAM-4 with the equalizer frozen at two taps that null the first precursor at the
              reference phase (cursor f(1)), PLL_ON, KP 3, KI 31 and THRESH 8, the AFE 8 phase steps late on port 0
              and early on port 1. The plant's pulse must give Kd of 60 to 320, PHASE_POS must reach the lock within
              one step by block 64 and stay there, and the slicer error must fall by at least 1 dB. The AFE's phase
              must equal PHASE_POS less the commands of the last blocks whose carrying symbol was not yet sent. The
              other loop tests use the same equalizer
loopagc       2 ports trained to at least 60 dB, then data mode with g 6 dB high on port 0 (raw level near full scale,
              AFE steps down) and 6 dB low on port 1 (raw level low, AFE steps up). At the end g must be within 1 dB
              of the ideal, and the residual echo, with the rounding of the bus and compensated samples, within 1 dB
              of its level before the steps
loopmode      1 port with all loops on through training, data, training and data. Training blocks leave the loop state
              alone, their soft values are those of GAIN (computed from z), LIVE_GAIN read in training is the AGC's g,
              and the first data block after training uses it. After 48 data blocks the line moves four phase steps
              late, and the commit to training is written right after a data block whose loops made a command. A
              command of either of the last two data blocks k must be taken once with symbol 8(k+2)+7 in a training
              block and move the plant's phase or gain from block k+3, and at least one such command must occur
looptrain     a raw level that asks for a gain step in every block and a clip burst in training: no command in
              training, then exactly 7 steps up to the clamp in data mode. A second burst of 10 samples at the clamp
              must step the gain down once, and the single step back up must come from the first block after the hold,
              with no phase command and no step up from a clipped or held block
loopload      the reference load with all three loops on every port: no overruns, no late block, commands on every
              port
loopcool      one 1.5 Mbaud port alone and then among 31 more with sink stalls that hold its blocks to just before the
              deadline: its beats and commands must not change
loopstat      the six loop status words (0 to 4 and LOCK_STATUS) of 2 ports over APB against the model, and words 10
              to 15 and an unused port reading zero
looplock      acquisition as in loopphase with the phase window set: a port eight steps late under WINDOW 3 around
              CENTER 0 and one eight steps early under WINDOW 5 around CENTER -2 must stop at the window edge
              (PHASE_POS -3 and 3), with the AFE never moved past it, EDGE and the LOCK flag set, and a third port
              with GAIN 200,000 and AGC_STEP 0 makes the AGC clamp g (CLAMP and SAT). Status words, flags and commands
              are compared with the model, and LOCK alone enabled in IRQ_ENABLE must raise irq until it is cleared
lockwin       5 ports as in loopphase, paused three times so that the engine's words and flags can be compared with
              the model. Ports 0 and 1 start eight steps late and early under WINDOW 3 around CENTER 0 and port 2
              starts late and outside WINDOW 2 around CENTER -4. At the first pause PHASE_POS must sit at the window
              edge (-3, 3, -6) with EDGE and LOCK set, IRQ_STATUS bit 6 set, ``irq`` low until IRQ_ENABLE bit 6 is
              set, then high with IRQ_PORTS_LO naming ports 0 to 2, and LOCK of port 2 must survive ones written to
              the other flags and clear with a one to bit 5. The line of ports 0 and 1 then moves eight steps towards
              CENTER, and at the second pause their loops must have sent a command back inside the window, which
              clears EDGE while LOCK stays set until it is cleared, and port 2 must have set LOCK again. Port 2, still
              at its edge, then commits WINDOW 6 around the same CENTER, which takes in its lock, and must settle
              within one step of it (-8) with EDGE clear, no new LOCK flag and no command past the wider window. Every
              phase command that the AFE took must keep the window or move towards CENTER. Port 3 has WINDOW 0 and
              CENTER -5, and its beats and commands must equal those of port 4, which gets the same symbols with LOCK
              at its reset value. The test also checks the reset value of LOCK on ports 0 and 47, its fields
              (0xFFFF003F after writing ones), that a LOCK write leaves LOOP, MON and GAIN as they were, and
              LOCK_STATUS of a port never enabled
gainclamp     the AGC at both ends of g with the filters frozen and the own transmitter silent. Port 0 starts at GAIN
              2^18 - 1 - 3,072 with AGC_STEP 4 on a silent line: after block 0 CLAMP and SAT are clear, after 24 more
              blocks g reads 2^18 - 1 with CLAMP and SAT set, and once SAT is cleared a far end 2.5 times too loud for
              that g must pull g down with CLAMP and SAT clear. Port 1 starts at GAIN 4,000 on a level that needs
              about 1,300, with AGC_STEP 0, and is paused after every block until CLAMP has been read set (with g = 1
              and SAT) and then clear. No beat may carry TUSER bit 5, so SAT comes from the clamp alone
loopdrop      a port whose loops moved n, the phase and the integrator is stopped and enabled again under a stalled
              sink, so that block 0 is dropped. The next block starts afresh: exactly 7 gain steps up to the clamp,
              and the status words read GAIN, n 7 with 7 steps, and zero phase, integrator and accumulator, and
              LOCK_STATUS as the model has it (design review L-2)
relock        3 ports acquire as in loopphase from six steps early with no window, and ports 0 and 1 then commit
              WINDOW 2 around the PHASE_POS read over APB. All three are stopped, the AFE then samples three steps
              late (ports 0 and 2) or early (port 1), and they are enabled again, ports 0 and 1 with that LOCK still
              committed and port 2 with LOCK zero (design review L-26). PHASE_POS must restart within one step of
              zero. Port 0 must refuse earlier commands (EDGE and LOCK) with its AFE taking none, port 1 must take the
              later commands to within one step of its lock, no command that the AFE takes may move away from CENTER
              outside the window, and port 2 must be back within one step of its lock by block 64 with no refusal.
              Status words and flags are compared with the model
loopclamp     a signal at 1.5 of full scale makes the AFE step down until the bus is clean, after which the
              compensation clamps. Clamped blocks and the blocks held after them must carry TUSER bit 4, and CLIP and
              SAT must be set (L-4). The line then goes quiet, so that the last hold ends. No clipped or held block
              may send a phase command or a step up, and the loop status words at the end must equal the model's
afestate      AFE_STATE of 4 ports at PERIOD 1024 in data mode with their loops on, read back to back under traffic.
              Every read is compared with the model's interface status after the strobes of its first access cycle A
              and earlier and the loop state writes of A + 1 and earlier, and reads are aimed so that a strobe that
              carries a command falls in A and in A + 1 and a loop state write in A + 1 and in A + 2 (design review
              L-6). Port 1 is stopped after block k + 1, where block k made a gain step, with mode off landing on
              block k + 1's slot, so that block k + 1's command (at seed 1) is asked for after the stop. Its word must
              then show the step pending, N must equal the AFE's own gain steps, AFE_GAIN must equal N plus the
              pending gain steps and PHASE_POS the AFE's phase plus the pending phase steps. Port 2 is stopped and its
              word must hold while it is off. Port 1 enabled again must read zero at once and N must follow the AFE
              afterwards. Every read must end four cycles after A, words 0x30 to 0x3C must read zero after one wait
              state, and a read set up in the first cycle after a reset in mid-traffic must read zero
rxlevel       RX_LEVEL of 4 ports at PERIOD 1024 (levels 1.0 and 0.1 in data mode, 0.5 in echo training with the far
              end silent, and one port in the level step), read back to back under traffic and compared with the
              model's word after the loop state writes that each read sees (A + 2 and earlier, or A + 3 behind a state
              read request). Reads are aimed so that a loop state write falls in A + 2 and in A + 3 (design review
              L-30). A sink stall drops blocks of every port, and port 2 is stopped and enabled again in data mode
              while the sink stalls, so that block 0 of the new run is dropped and the last run's word must stay until
              block 1. Reads must end five or six cycles after A, the loud port must peak above the quiet one, and a
              read set up in the first cycle after a reset in mid-traffic must read zero
bringup       4 ports brought up from reset among 44 reference ports at PERIOD 1536, in the four steps of Interface,
              "Bring-up", with the settings of Datapath, "Bring-up", worked out from the plant: PAM-4 on the 1,200 m
              loop with 8 feedback taps, PAM-16 on the 300 m loop with 16, PAM-4 on the 6 km loop with 16 and PAM-4 on
              the 300 m loop with 8 (PAM-16 on the 1,200 m loop in the full run). Step 1 takes its cursor and GAIN by
              the cursor rule of Interface, "Bring-up". The testbench polls every port once a block period and moves
              it on when its step's condition holds, and a step that reaches its time-out fails the test. At the end
              of step 0 AFE_GAIN must read the gain steps that the AFE took, and a port whose step 0 ends at n = -8
              fails a check and is left off, as the interface document requires, while the other ports go on. At the
              end of step 2 EST_POWER over
              RES_POWER read over APB and the testbench's own measure over the last 64 training blocks must both be at
              least 60 dB. In data mode, from block 256 on, every decision must equal the far-end symbol sent five
              symbols earlier (line cursor plus REF), the 256-block means of PHASE_POS must stay within one step of
              the value at the end of step 1, with at most one phase command per 500 blocks, the residual echo must be
              at least 40 dB below the echo, and on the 1,200 m port with 8 feedback taps the MSE must lie within 3 dB
              of the specification's formula. Data mode runs until the last port has had 1,024 blocks of it. In every
              block of every bring-up port, from step 0 to the end, g in the model's loop state (which the engine
              holds, because every beat matched) must lie above 1 and below its clamp of 2^18 - 1 with CLAMP clear. At
              the end LOCK_STATUS.CLAMP must read clear over APB, and PORT_STATUS.SAT too unless step 0, a saturated
              beat or a sample clamped by the compensation explains it
bringuppam    PAM-8 and PAM-32 on the 300 m loop with 16 feedback taps, brought up among 46 reference ports with the
              steps and checks of bringup (no MSE check). It runs with ``make top-bringuppam`` and not in ``make
              test``, whose CI budget has no room for another bring-up
bringupgain   1 port at PAM-16 on the 1,200 m loop with 16 feedback taps at PERIOD 1024, with the plant's far end,
              echo and noise 10 dB below their levels, so that the estimate of GAIN passes 2^16 and step 1 writes
              f(REF) = 2^23 - 1. It runs the four steps and the data-mode checks of bringup with the MSE check and the
              checks of g, CLAMP and SAT, and f(REF) must still hold 2^23 - 1 at the end. It runs with ``make
              top-bringupgain`` and not in ``make test``, because step 1 alone takes about 8,000 blocks
longrun       1 port at PAM-4 on the 1,200 m loop at PERIOD 1024 through the same four steps and then 2,048 data-mode
              blocks with the data-mode checks of bringup. The full run adds 20,480 data-mode blocks and requires the
              MSE of every 4,096-block window after convergence to stay within 1 dB of the first. It checks g, CLAMP
              and SAT as bringup does
loopstep      4 ports at PAM-4 (1,200 m and 300 m, 8 and 16 feedback taps) through the same four steps. In data mode
              the plant's sampling phase moves by 4 steps on two ports (late, early) and the far-end level by 3 dB on
              the other two (down, up). The 256-block means of PHASE_POS must be back within one step of the lock from
              block 1,024 after the step. The full run steps after 20,480 data-mode blocks and also requires the MSE
              over the 4,096 blocks from block 2,816 (phase) or 1,536 (level) after the step to lie within 1 dB of the
              4,096 blocks before it. The short run steps once every port has had 768 data-mode blocks, before the MSE
              has settled, checks PHASE_POS from block 1,024 to 2,047 after the step and only prints the MSE of the
              512 blocks before the step and of the last 512. No block of the +3 dB port may clip from the step on. It
              checks g, CLAMP and SAT as bringup does, and the clip marks as every test does, but with seed 1 no block
              of its run clips
clipdata      2 ports brought up as in longrun on the same line with the same symbols and noise, started in the same
              frame and stepped in the same block, so that they stay exact twins (every beat equal before the burst).
              After 512 data-mode blocks the far end of port 0 is 8 times as loud for 8 blocks, which must clip
              exactly those blocks on the bus, and TUSER bit 4 must be set on every beat of them and of the 6 held
              blocks after them and on no other beat, with PORT_STATUS.CLIP clear before the burst and set after it.
              The MSE of port 0 over the 128 blocks from block 128 after the burst must lie within 1 dB of the twin's
              over the same blocks, both from the model's errors and from the mean of the MSE status words read after
              every block, and port 0 must make no decision error against the far-end symbols after the held blocks.
              It prints the MSE of every 128-block window of both ports (Clipping burst below)
============= ========================================================================================================

The bring-up tests move each port on when the condition of its step holds
(Interface, "Bring-up"). In ``make test`` they apply only those conditions and
shorten data mode, so that each takes a few minutes of CPU (200 s for ``make
top-bringup``). ``make bringup-full``, ``make longrun-full`` and ``make
loopstep-full`` run them outside CI with data mode at the datapath document's
lengths, and there steps 1 and 2 also last at least the specification's 8,192
blocks of equalizer acquisition and 60,000 symbols (7,500 blocks) of echo
training. ``make bringup-seeds`` runs ``make bringup-full`` at seeds 1 to 4,
two at a time, with one log per seed in ``build/seeds``.

============= ================================ ================================
Test          Data mode in ``make test``       Data mode in the full run
============= ================================ ================================
bringup       1,024 blocks                     1,024 blocks
longrun       2,048 blocks                     20,480 blocks
loopstep      768 blocks before the steps and  20,480 blocks before the steps
              2,048 after                      and 6,912 after
============= ================================ ================================

The counts start once the last port of the test has entered data mode. The
twin ports of clipdata, which must change step in the same block, run steps 1
and 2 for a fixed 1,024 and 1,536 blocks instead of to their conditions.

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
  2^17 / 1024), which is 12544 at the lead of 12 cycles and, with the gap
  reserve of 256, leaves 52736 for the utilization. The four such corners
  charge 44032 together. Once a round holding them is near that limit, every
  further corner is refused, slow ones included.
* LOAD. Without that slot, a round is full at 58982, which about ten fast
  corners with 256 echo taps (5632 each at L = 44) reach.

The 352-word regions of the 256-tap corners also limit a round to 17 of them.
With seed 1, ``make top-sweep`` placed the 64 corners in four rounds of 9, 15,
30 and 10 corners and committed 95 refused candidates (80 BLOCKING, 15 LOAD),
and its random round placed 29 ports. These counts were read with a lead of 4
cycles and have not been read again at 12. The run prints every refusal with
its configuration.

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from the runs named, at seed 1 unless the row gives
other seeds, with every output beat bit-exact against the model. The check is
the test's own, taken from the datapath document's figures where it has one.

.. list-table::
   :header-rows: 1
   :widths: 22 22 40 16

   * - Figure
     - Checked
     - Measured
     - Make target
   * - Echo reduction on the RTL, 6 ports PAM-4 to PAM-32, 80 and 256 taps, 60,000 symbols
     - at least 60 dB
     - 68.42 to 70.15 dB (69.88 and 69.16 dB on the two 256-tap ports)
     - ``make echo-rtl``
   * - Timing loop, 8 phase steps early or late
     - settled within one step by block 64
     - within one step from block 13 (late) and 15 (early)
     - ``make top-loopphase``
   * - AGC from a 6 dB level error, AFE step compensated
     - residual echo within 1 dB of before the step
     - +0.09 dB (step down), +1.28 dB (steps up, misses)
     - ``make top-loopagc``
   * - Bring-up step 0, AFE gain with both ends on, 4 ports
     - AFE_GAIN reads the steps the AFE took, n above -8, and no sample of the last 256 blocks reaches 22,528 (raw peak 11)
     - 0, -1, -2 and -2 steps after 256 to 402 blocks, largest samples 17,330 to 22,361
     - ``make top-bringup``
   * - Bring-up from reset among 44 reference ports at PERIOD 1536, 4 ports (PAM-4 and PAM-16, 8 and 16 feedback taps), echo training
     - at least 60 dB over APB and by the testbench at the end of step 2, which ends at 63 dB over APB
     - 63.63 to 63.74 dB over APB and 69.39 to 75.24 dB by the testbench after 1,104 to 1,155 blocks, every beat of the 48 ports bit-exact
     - ``make top-bringup``
   * - Bring-up, decisions against the far-end symbols from data-mode block 256
     - no error
     - none in 6,152 to 34,016 symbols per port
     - ``make top-bringup``
   * - Bring-up, PHASE_POS in data mode, 256-block means
     - within one step of the end of step 1, at most one phase command per 500 blocks
     - means -1.00 to 0.00 on all 4 ports, 0 to 5 phase commands in 1,025 to 4,508 data blocks
     - ``make top-bringup``
   * - Bring-up, MSE of PAM-4 on the 1,200 m loop with 8 feedback taps
     - within 2 dB of 2^26 E[q²] (2.5 x 10^(-SNR/10) + F) = 100,691, the datapath document's level for steady data mode (the test allows 3 dB at its shortened length)
     - 145,940 (+1.61 dB), and 1,112,304, 367,490 and 76,576 on the other ports, which the test does not check against the formula
     - ``make top-bringup``
   * - g against its clamp of 2^18 - 1 in every block (design review L-17)
     - off the clamp and CLAMP clear in every block, LOCK_STATUS.CLAMP clear at the end
     - largest g 10,938 (27.59 dB under the clamp) in bring-up, 5,401 in the long run and 7,388 in the step test, CLAMP never set, SAT read set at the end only on the two bring-up ports where step 0 had set it
     - ``make top-bringup``, ``make top-longrun``, ``make top-loopstep``
   * - g against its clamp at full length
     - as above
     - largest g 29,749 (18.90 dB under the clamp, the PAM-16 port of the 1,200 m loop) in bring-up, 5,438 in the long run and 7,492 in the step test, CLAMP never set, SAT set at the end only on the three bring-up ports where step 0 had set it
     - ``make bringup-full``, ``make longrun-full``, ``make loopstep-full``
   * - Bring-up with the cursor 2^23 - 1, PAM-16 on the 1,200 m loop with 16 feedback taps through a receive path 10 dB quiet (estimate 76,754)
     - no decision error from data-mode block 256, every beat bit-exact, g off its clamp
     - misses: the equalizer learned after 8,081 blocks and g stayed at 32,471 to 43,305 (15.64 dB under the clamp), but echo training ended at its time-out of 15,000 blocks with 61.26 dB over APB against the 63 dB of step 2, so the port never reached data mode
     - ``make top-bringupgain``
   * - Bring-up of PAM-8 and PAM-32 on the 300 m loop with 16 feedback taps among 46 reference ports
     - no decision error from data-mode block 256, every beat bit-exact
     - PAM-8 none in 36,152 symbols, PAM-32 92 errors in 6,152 symbols (misses)
     - ``make top-bringuppam``
   * - Bring-up at full length (steps 1 and 2 at least 8,192 and 7,500 blocks and then until their conditions), the same ports with PAM-16 on the 1,200 m loop in place of the PAM-4 300 m port, seeds 1 to 4
     - echo training at least 60 dB, no decision error, MSE within 2 dB of the formula (the test allows 3 dB), residual echo in data mode 40 to 50 dB below the echo
     - seeds 1 to 3 pass and seed 4 misses with the bring-up's AGC step rule. At seed 4 the PAM-16 1,200 m port reads its residual echo 39.52 dB below the echo after two phase commands, against 40 dB (design review L-34). That port runs at AGC_STEP 6 and ends +1.60, +0.53, -0.34 and +1.19 dB from the formula's 1,711,740 at seeds 1 to 4, and the PAM-4 1,200 m port -4.03, +1.70 and -7.93 dB from 100,691 at seeds 1 to 3. No decision error. The step lengths, echo training and other ports' figures of this run were last read on the RTL and testbench of commit ff8d066, before the rule
     - ``make bringup-seeds``
   * - Residual echo in data mode (design review L-8)
     - 40 to 50 dB below the echo
     - 42.65 to 50.14 dB in bring-up and 43.45 dB in the long run. At full length 40.31 to 62.50 dB in bring-up (seeds 1 to 4) and 45.47 dB in the long run
     - ``make top-bringup``, ``make top-longrun``, ``make bringup-seeds``, ``make longrun-full``
   * - Echo training in the long-run and step tests, 5 ports PAM-4 on the 300 m and 1,200 m loops, until 63 dB over APB
     - at least 60 dB over APB and by the testbench
     - 63.06 to 63.98 dB over APB and 70.37 to 75.26 dB by the testbench after 1,135 to 1,178 blocks
     - ``make top-longrun``, ``make top-loopstep``
   * - Data mode after bring-up, 1 port PAM-4 on the 1,200 m loop, 2,048 blocks
     - no decision error, PHASE_POS means within one step
     - none in 14,336 symbols, means -1.00 to 0.00, 2 commands, MSE 106,344 (0.24 dB over the formula's 100,691)
     - ``make top-longrun``
   * - Data mode for 20,480 blocks after bring-up, 1 port PAM-4 on the 1,200 m loop
     - no decision error, PHASE_POS 256-block means within one step, at most one phase command per 500 blocks on average, 4,096-block MSE means within 1 dB (our figure)
     - no error in 161,792 symbols, means -1.00 to 0.00, 14 phase commands, MSE 106,896 (0.26 dB over the formula's 100,691), largest change of the 4,096-block MSE means 0.94 dB, echo training 65.28 dB over APB and 70.23 dB by the testbench
     - ``make longrun-full``
   * - Phase step of 4 late or early, PAM-4
     - PHASE_POS means back within one step by block 1,024
     - within one step from block 1,024 to 2,047 on both ports (-4.28 to -4.00 and 4.00, around locks at -4 and 4)
     - ``make top-loopstep``
   * - Phase step of 4 late or early after 20,480 data blocks, PAM-4, 2 ports
     - PHASE_POS means back within one step by block 1,024, MSE within 1 dB from block 2,816
     - within one step from block 1,024 (means -4.79 to -4.00 and 4.00, around locks at -4 and 4), MSE -28.16 dB before and -28.27 dB after on one port, -29.37 dB and -28.55 dB on the other
     - ``make loopstep-full``
   * - Far-end level step of -3 dB and +3 dB after 20,480 data blocks, PAM-4
     - MSE within 1 dB from block 1,536
     - misses on both ports: -30.08 dB before and -31.36 dB after on the 1,200 m loop (-3 dB step, 1.28 dB), -29.61 dB before and -28.10 dB after on the 300 m loop (+3 dB step, 1.51 dB), where step 0 had set the AFE two steps down and no block clipped (509 clipped without step 0)
     - ``make loopstep-full``

The residual echo z is not visible at the engine's ports, so the echo test
takes the residual from the bit-exact model's z after each block
(``cec_model_last_z``) and the echo power from the plant's echo part before
noise and rounding. The figure stands for the engine because every output
beat of the run matched the model. ``make test`` runs the same test for
10,000 symbols, where the echo reduction read over APB (10 log of EST_POWER
over RES_POWER) agrees with the testbench's figure to within 2.7 dB, the
residual power words being only 12 to 856 counts.

In ``make top-loopagc`` the port whose AFE steps up five times ends with its
residual echo at -6.04 to -4.76 dB LSB² against its level before the steps.
That is about 0.25 LSB², where the measure moves by about 1 dB between
windows. Seed 2 passed (+0.20 dB) on an earlier admission prediction of the
testbench and has not been run since.

The PAM-32 errors of ``make top-bringuppam`` are the equalizer's. The
double-precision model makes 1.4% to 1.6% errors in the same case (``loop_run
dv/tests/cases/loop_g04_short.txt --pam=3 --nfb=16 --noise-db=70
--thresh=11``, seeds 1 to 3), also with 8 feedback taps, 48 equalizer taps or
the timing loop open, with about 0.11 level² of equalizer residual at the
slicer.

``make top-bringupgain`` runs its port through a receive path 10 dB quiet
because every loop and PAM order whose estimate of GAIN passes 2^16 at the
plant's own level makes decision errors in the double model (Datapath, Range
of g). Ten decibels is the least whole number that makes the cursor rule apply
in both the double model and the testbench.

Each phase command in data mode moves the echo path and so raises the
residual echo. In ``make top-bringup`` (seeds 1 and 2), where echo training
ends near 63 dB over APB after about 1,100 blocks and the ports that reach
data mode first spend longer in it, the ports with up to three phase commands
end 41.00 to 45.54 dB below the echo, against 49.00 to 52.04 dB on the ports
without a command. ``make bringup-seeds`` on commit ff8d066 read 40.31 to
44.90 dB on the four ports that made one or two commands (design review
L-34). In ``make top-loopstep`` the two ports of the level steps end 39.17 and
38.74 dB below the echo, which that test prints but does not check.

The far-end level steps of ``make loopstep-full`` move the MSE by about half
the step in the direction of the step. The cause is the AGC, whose update
does not scale with g, so its loop gain and the wander of g grow with the
far-end amplitude (Datapath, "MSE after a far-end level step"). Clipping is
not the cause, because step 0 of the bring-up sets the AFE of the 300 m port
two steps down and the +3 dB step then clips none of its 6,916 blocks.

The MSE tolerance of 3 dB around the datapath formula and the drift limit of
1 dB between 4,096-block means are the testbench's own, and the 4,096-block
means of steady data mode move by up to 1.8 dB on their own. One full-length
run takes 13 to 18 minutes of CPU (806 to 843 s for ``make bringup-full`` at
seeds 1, 3 and 4, 1,062 s for ``make loopstep-full``).

Clipping burst
~~~~~~~~~~~~~~

``make top-clipdata`` compares the port that clips with a twin rather than
with its own level before the burst, because the 128-block MSE means of
steady data mode move by several dB from one window to the next (-24.91 to
-29.63 dB for the twin over the 768 blocks around the burst at seed 1). The
twin gets the same symbols and noise, so the difference is the burst's own
effect, except that a phase command that only one of the two ports makes
moves it by up to about 2 dB for a few hundred blocks. The test checks the
window from block 128 after the burst, the recovery figure of the datapath
document (Clipping burst in data mode), which it holds as
``CLIP_RECOVERY_BLOCKS``. The runs gave:

================================== ================ ================
Figure                             Seed 1           Seed 2
================================== ================ ================
largest equalizer tap change       -96.5 dB         -101.6 dB
within 4 blocks after the burst,
of the largest equalizer tap
the same for the feedback taps     -82.3 dB         -82.5 dB
the same for the echo taps         -90.8 dB         -96.8 dB
residual echo below the echo in    51.3 dB (50.6)   54.9 dB (54.9)
the first 128 blocks (twin)
MSE over blocks 128 to 255 above   -0.16 dB         0.07 dB
the twin
first 128-block mean within 1 dB   block 1          block 1
of the twin (status words)         (block 0)        (block 0)
decision errors in the held blocks 4                2
decision errors after them         none             none
================================== ================ ================

The first block after the burst still has the burst's samples in its
equalizer window, so its errors are large (15.9 dB level² on seed 2) and the
testbench's first window within 1 dB starts one block later. The status words
leave that block out, because the hold marks it clipped.

Hold length probes
~~~~~~~~~~~~~~~~~~

To show that the top-level checks of the held CLIP mark can fail, we built the
testbench on two copies of the tree whose model holds the mark for 1 and for
12 blocks in place of the 6 of the specification. These are deliberate test
bugs in copies, never a switch in the product. Against the hold of 1 the
engine holds too long, and against the hold of 12 it looks like an engine that
drops the second half of the hold. Each of the four tests below failed at seed
1, in these check groups (failed checks in parentheses):

========== ======================================== ========================================
Test       Model hold 1                             Model hold 12
========== ======================================== ========================================
clip       bit-exact (6), clip-mark (5),            bit-exact (10), clip-mark (6),
           clip-hold (3), flags (1), irq (3),       clip-hold (4), flags (1), irq (3),
           monitor (2), pool (1)                    monitor (2), pool (1)
irq        bit-exact (6), clip-mark (5),            bit-exact (11), clip-mark (6),
           clip-hold (2), flags (2), irq (23),      clip-hold (1), monitor (4), pool (1)
           monitor (6), pool (1), stimulus (1)
looptrain  bit-exact (41), clip-mark (10),          bit-exact (47), clip-mark (12),
           clip-hold (2), commands (2),             clip-hold (3), commands (2),
           command-lines (2), pool (1)              command-lines (2), pool (1)
loopclamp  bit-exact (65), clip-mark (26),          bit-exact (6), clip-mark (6),
           clip-hold (1), loop-status (1), pool (1) clip-hold (1), loop-status (1), pool (1)
========== ======================================== ========================================

With the hold of 12 the clip test's engine did not set CLIP again after the
clear, which is what a hold cut short looks like at PORT_STATUS and ``irq``.
The loopstep test was not probed, because none of its blocks clips at seed 1
and the hold length changes none of its expected values. That test also only
prints the residual echo after its level steps (Measured figures).

Unit and model tests
~~~~~~~~~~~~~~~~~~~~

``make test`` also runs these targets. The model tests are described in the
models document.

======================= ==========================================================================================
Target                  Stimulus and checks
======================= ==========================================================================================
unit-coef_store         row sequencer and coefficient store against the testbench's own pool model and row layout:
                        the row format examples at every decimation code, random lengths and row counts, pool
                        traffic, the clear over random bank contents with a pool access from the first cycle,
                        every bank busy so that accesses need forced gaps, and a reset in mid-traffic. Pool
                        requests also come in the cycle right after a response, and the fastest access must take
                        exactly 3 cycles. An access whose bank is read or written back in each of the 512 cycles
                        from its arrival must see the gap request rise in the next cycle, and the request must not
                        rise at any other point of a wait
syn-unit-coef_store     the same testbench on the synthesis RAM wrappers and macro models
unit-adapt              adaptation unit against the update formula of the arithmetic section: back-to-back slots
                        on alternating phases with random descriptors, feedback-state words and rows, history-only
                        jobs, forced gaps, held equalizer words and a reset in mid-traffic
unit-loops              loops unit against a reference of the loop arithmetic: random blocks, drops (runs of 16 to
                        20 among them), re-enables with block 0 dropped, the THRESH = 31 case, the phase window at
                        both edges and with a centre that wraps d, the AGC clamp at both ends of g, the LOCK and
                        SAT flags, the post-done delay, and state read requests with and without a slot. Status
                        reads are checked in their answer cycle, alone and one cycle before, in and after a
                        request. 32 status reads are aimed at the state write of their port (directly and behind a
                        refused request, for both blocks of a pair, four of them of RX_LEVEL) and must return the
                        state after the block. RX_LEVEL groups are completed both first and later in a run. A run
                        started from position 0 with CENTER 6 and WINDOW 2 and the same blocks with WINDOW 0 also
                        check each block against the loop part of the bit-exact model (design review L-26)
unit-sched              Scheduler at the admission limit below
unit-mon                Monitor unit testbench below
unit-afe_if             AFE interface block assembly below
regs-test               offsets and fields of the register header against ``cec_defs.vh``, and its offsets,
                        fields, codes and reset values against the register tables of the interface document
                        (``dv/tests/regs/doc_regs.py``)
model-test              self-test of the C models
echo-default, echo-256  echo training run of both models, 80-tap and 256-tap cases
syn-top-NAME            the top-level test NAME on the synthesis RAM wrappers (Tests on the synthesis RAM wrappers
                        below)
======================= ==========================================================================================

The references of the loops and monitor testbenches were written by the
designers of those units, so they are not independent of the RTL. The
top-level tests, whose C model was written from the specification alone, are
the independent check of both units, and the restart case of the loops
testbench also runs each of its blocks through the loop part of the
bit-exact model.

Scheduler at the admission limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

The admission limit therefore rests on a simulation of the worst phasing we
know, not on a proof. The testbench's cool-down ends 35 cycles after the slot
and leaves out the 14 cycles (CEC_POST_LAT) that the loops and monitors add
to it (design review L-1).

Four directed cases stop a port one to four cycles after its issue decision,
30 times each, and re-enable it from block 0. At one cycle the stop meets the
write of the port's block-counter word, and the testbench's model checks the
FILL, SEQ, MOD3, GEAR_OFS and CFG_FIRST of the blocks that follow (design
review A-1). The stop is aimed from the scheduler's ``slot_rd_valid`` output,
and a case fails unless every stop follows an issued slot.

A directed case gives a port at PERIOD 2056 its next block about 20 cycles
before the waiting block's deadline, and holds the credit low until a cycle
swept around that push, so on some trials the waiting block issues in the
cycle the next one is pushed. The case fails unless this happens at least
once.

The testbench's model gives every block the deadline of the Interface
document (Overruns): its strobe plus PERIOD / 2, with the PERIOD that the
testbench answers to the block's period read. That is the PERIOD of the
block's own configuration word, or the smaller charged PERIOD of a change
accepted for the port. When the port's next block becomes ready and
the waiting block is not issued in that cycle, the model moves the waiting
block's deadline to the next block's strobe plus PERIOD / 8 of the next
block, if that is earlier. The pick is checked against each deadline as it was
in the cycle the pick sampled it, and a ready event that finds two blocks of
its port waiting fails the run. The rate-increase case tests the cap on its
own, with no change signalled to the scheduler. Port 31 runs at PERIOD 10,713 and takes PERIOD 1500 from
block 14 (its second configuration word), with the credit held low from block
13 on and raised 30 cycles after block 18's deadline. The model caps block
13's deadline 187 cycles after block 14's strobe, about 3,800 cycles before
its own, and the block must be dropped within a few cycles of the capped
deadline. The case fails unless blocks 13 to 18 are dropped in order, every
later block is issued, and exactly one deadline was capped. With the cap
taken out of a copy of the scheduler, the testbench cut down to this case
failed on block 13 left waiting past its capped deadline.

The testbench also signals accepted changes as control does (``chg_valid``,
``chg_port``, ``chg_period``), and its model pulls the port's waiting blocks
by the rule of the Datapath document (Ready events and stops). The pull fires
in the first cycle with no ready event of the port in either scheduler stage,
leaves out a block popped in that cycle, and moves every other block of the
port to the acceptance cycle plus half the new PERIOD where that is earlier.
The model keeps the last two moves of each deadline, because a cap and a pull
can come within one pick lead. The testbench answers period reads with the
charged PERIOD from zero to two cycles after the acceptance, so the pull must
also catch a block read just before it.

Eleven directed cases place the ready events themselves and hold the credit
low, as a stalled sink does, unless the case raises it. Each case checks the
cycle of every issue and drop against its own plan:

================================ =================================================
Case                             Checked
================================ =================================================
empty queue                      the next block drops at its charged deadline
one block, moved or kept         the drop at the pulled deadline, or at its own
two blocks, second moved         the first block drops at its own deadline, the
                                 second at the pulled one
two blocks, both kept            both drop at their own deadlines
two blocks, both moved           both drop from the pulled deadline on
ready event of the port in the   the pull fires two cycles after the event and
first or second stage            takes the block, and the pick of the next cycle
                                 issues it ahead of a port with a later deadline
ready events of other ports      the pull fires in the cycle after the acceptance
pop in the pull's cycle          the second block moves up with the pulled deadline
issue with credit                the pulled block goes ahead of twelve 86-cycle
                                 slots and starts before its new deadline
================================ =================================================

A pull cannot move the first of two waiting blocks alone, because the cap
keeps the first block's deadline earlier than the second's, so that case runs
with one block.

In the random sets a change comes every 300 to 6,000 cycles, or 4 to 12
cycles after the last one in a burst, and half the changes go to a port with
a waiting block. A change is a rate increase where admission still holds and
keeps the PERIOD otherwise, and the AFE takes the new rate at the port's next
block boundary. Half of the sets are filled to 3,000 below the admission sum,
so that increases fit, and every set ends at the limit. No block may be
dropped. At seed 1 the sets made 142 rate increases, and 39 deadlines were
pulled.

Three deliberate test bugs, each applied to a copy of the scheduler, failed
``make unit-sched``:

============================================ ====================================================
Deliberate test bug                          First failures
============================================ ====================================================
pull hit compare reversed                    random set 0 (port 16 picked over port 3 with the
                                             earlier deadline), then all directed cases but the
                                             empty queue
pull not held by a ready event of the port   both ready-event cases (port 40 picked over port 9
                                             at cycle 310); the random sets passed
pull left out of a pop's cycle               the pop case (block of port 16 not dropped at its
                                             pulled deadline 2224)
============================================ ====================================================

Monitor unit testbench
~~~~~~~~~~~~~~~~~~~~~~

``make unit-mon`` (``dv/unit/mon``) drives ``cec_mon`` alone with 6,000 rounds
of two slots, their z bundles and block exits on ten ports, with random MON
settings, clipped blocks, far-end bursts, restarts by FILL = 0 and CFG_FIRST
(history-only jobs included) and status reads of every word. Every slot's
state read request (``slot_rd_valid``) comes in the cycle before the slot, as
the scheduler gives it, and some requests are left without a slot, as after a
refused pick. Its reference follows the Monitors section of the datapath
document and checks every far-end mark, every block-end state word, every
CONV event and every status answer in its cycle, three cycles after the
request or four behind a state read request. A quarter of the status reads
that can are aimed at the port whose block-end write comes in their RAM read
cycle, and those must return the state after the block. A quarter of the
blocks that can be marked put the residual power exactly at the threshold or
one above it. The run fails if it saw no mark, no CONV event, no status
answer, no request without a slot, or no status read that met the write
directly and behind a request.

AFE interface block assembly
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make unit-afe_if`` (``dv/unit/afe_if``) runs ``cec_afe_if`` alone in Icarus,
because a four-state simulator shows two drivers of one net as X. The seed is
7 unless ``+seed=N`` is given. The testbench models each port's gain position
n, compensated samples, block word, clip of each block and pending commands.
It checks every ready event in the cycle AFE_RDY_LAT after the eighth strobe
(port, buffer, generation bit and clip bit), reads the block in that cycle
and compares the whole 192-bit word two cycles later, and checks every
saturation event and the command lines in every cycle. On the block buffer's
pins every taken symbol must be written at its port's address AFE_RDY_LAT
cycles after its strobe, unless a stop of the port came in one of the three
cycles before, and no word may be read in the cycle it is written.

Four ports run directed cases, and their clip bits are also compared with a
fixed sequence:

============ ===================================================================
Port         Case
============ ===================================================================
0            one block with a full-scale sample, then eight clean blocks (the
             next six are marked, the seventh is not)
29           full-scale samples in blocks 1 and 4, the second on the eighth
             symbol, so the hold restarts from block 4 and ends after block 10
47           a gain step down for block 0, so n = -1 from block 3, then samples
             that the compensation clamps in blocks 4 (eighth symbol) and 12.
             Block 3 holds 27554, which lands on 32767 without a clamp and
             does not clip
13           a stop inside a hold and a re-enable (the new run is clean), and a
             stop two cycles after an eighth strobe, which cancels that ready
             event. Full-scale strobes while the port is off are ignored
============ ===================================================================

Eight more ports take a symbol every one to three frames with random samples,
full-scale samples, clamps, gain and phase commands within the loops' rules,
generation bits and stops, some of them one to four cycles after an eighth
strobe. After half of the stops that leave room for it, the block whose slot
was issued before the stop asks for a command, in the cycle of the stop or
while the port is off. The run fails unless it saw held blocks, the end of a
hold, a clip inside a hold, a clamp-only clip, a stop inside a hold, a
cancelled ready event and a write dropped by a stop in the cycle before the
write.

The testbench also reads AFE_STATE in every cycle (of the port of the slot,
of the port of the slot before, or of any port) and now and then a word of
another unit, which must go unanswered. Its model of the word follows the
interface's registers, in which a symbol counts in the cycle after its strobe
and a request and a stop in their own cycle, and holds the word from a stop
to the next enable. Every answer is compared two cycles after its request, and
the first read comes in the first cycle after reset. The run fails unless
reads saw an eighth symbol in the cycle it counted and one cycle before, met
a request, showed a pending gain part and two pending commands, showed
commands and a position left by a stop, and read a port in the cycle of its
enable after a stop, and unless a request came in the cycle of a stop and
while a port was off.

Tests on the synthesis RAM wrappers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make syn-tb-build`` builds the top-level testbench with the synthesis RAM
wrappers, which put every RAM above 4,096 bits into SG13G2 macros, on our cycle
models of the macros (Physical design, RAM macros), and ``make
syn-top-NAME`` runs one test on it. Where the behavioral two-port wrapper
returns the old word for a read of the word being written in that cycle, the
macro model returns X. Verilator has no X, so that word becomes one random
value for the whole run, chosen by the seed, and a test fails only if the
engine uses the word and the value changes what the test checks. The bound
checkers make no claim on the word of such a read, and those of the AFE
interface, the loops and the monitors assert that their units never make one.
A word that was never written starts random in both builds. With
``PLUSARGS=+ram_collisions`` the two-port models print every read that meets
a write, with its cycle and macro. The models have no access or setup times.

``make test`` runs seventeen tests on this build, those that drive the RAMs
hardest for their CPU time: smoke, random, refload, freeze, retap, relock,
levelgap, backpressure, reset, review, freezeall, disable, loopdrop, commit,
commitread, loopstat and longrun. They fill and rewrite the pool over APB
under traffic, stop and restart ports and their loops, reset the engine in
mid-traffic, run the reference load and random configurations, read the loop
status words and write active configuration entries while the scheduler reads
them, in about 300 s of CPU together. The other top-level tests stay out of ``make
test`` for CI time. Of these, bringup, loopstep, clipdata, sweep, echo,
loopload, looplock, odd, slowfast, loopcool, lockwin, irq, farend, loopphase,
loopmode, looptrain, clip, evalcommit, gear, gainclamp and loopclamp passed
on this build once at seed 1, all but bringup on the RTL before the fix below.
The tests rateadmit and ratewait passed on it once at seed 1.
The tests enablebusy, afestate, rxlevel, resetregs, powerup and lastport have
not been run on it,
and loopagc is a known failure on the behavioral wrappers.

That fix came from these runs. A status read over APB could reach the state
RAM of the loops unit or of the monitors in the cycle in which the unit wrote
the same port's word, which the macro leaves undefined (a read of AFE_GAIN
returned 0x909D000B in ``make syn-top-longrun`` and kept step 0 from ending,
and a read of CONV returned 1,575 blocks in ``make syn-top-bringup`` and ended
step 1 early). Both units now drop any state RAM read that meets a write of
the same word and answer such a status read from the word being written
(Interface, Requests that meet). ``a_no_read_on_write`` in both checkers
asserts that no state RAM read meets a write of its address, both unit
testbenches aim status reads at the write, and with
``PLUSARGS=+ram_collisions`` no read of any two-port macro met a write in
either test. A change that starts relying on the old word is caught only
where a test makes the two meet.

Running the tests
-----------------

``make test`` builds every testbench once and then runs the tests side by side,
with as many jobs as ``nproc`` reports (``TEST_WORKERS=N`` sets another count).
All top-level tests share one build. The top-level build is made first, and a
test starts as soon as its own build has finished. The longest tests
(bring-up, step, long run, sweep, the scheduler testbench, echo, random,
reference load and freeze) start ahead of the others, so that no worker is
left alone with a long test at the end. The run prints one line per build and
per test with its wall-clock and CPU time, then a summary, and it exits
non-zero if any test fails. A test whose build fails, that crashes or that
runs past 30 minutes counts as failed. A test that fails only on the checks
listed for it in ``dv/known_failures.txt`` is reported as a known failure and
does not fail the run (Known failures).

The testbench C++ is compiled through ccache (``build/ccache``), so the
Verilator runtime and the C models are compiled once for all builds. The
scheduler testbench is built with its loops rolled (``--unroll-count 4``),
because Verilator inlines its cycle task at each of a dozen calls. Its
coverage build then takes 111 s of CPU in place of 377 s and its run 54 s in
place of 44 s, with the same output and coverage data.

Known failures
~~~~~~~~~~~~~~

A test that fails stays in the suite and is listed in ``dv/known_failures.txt``
with the checks that it is allowed to fail. Its reason is the line of the
README's known issues. An entry is a line with the make target, a colon and the
reason, followed by one indented line for each check that may fail, for
example::

   echo-256: the 256-tap case decay80 at PAM-16 ends 1.05 dB from ...
     decay80 256 PAM-16: -1.05 dB from the double model, against 1 dB

A check line matches a failed check's message as a whole, and may use the
wildcards ``*``, ``?`` and ``[...]``. We give the exact message wherever the
run is fixed by its seed, so that a change in the figure fails the run and the
line is updated on purpose. A run of a listed target counts as a known failure
only when all of these hold:

* the run ended on its own report, with make's status 1, so a crash, a
  time-out, the watchdog, an assertion or any other simulator error fails it
* every failed check was printed and matches a line of the entry
* every line of the entry matched a failed check

Any other run of a listed target fails, and so does a pass, because its entry is
then stale. A list that cannot be parsed stops ``make test`` before any test
runs. ``scripts/known_failures.py judge TARGET LOG STATUS`` gives the verdict
from a run's output and exit status. ``make test`` calls it for every test, and
a target outside ``make test`` is judged the same way from its saved output::

   make loop-window > window.log 2>&1; scripts/known_failures.py judge loop-window window.log $?

The failed checks are read from these lines of the output:

==================================== ==================================================== ===============================================
Targets                              Failed check                                         End of the run
==================================== ==================================================== ===============================================
``top-*``, ``syn-top-*``,            ``[cycle] ERROR group: message``, matched without    ``FAIL test seed N: E of C checks failed`` with
``*-full``, ``echo-rtl``             the cycle                                            E ERROR lines (the testbench prints 40 at most)
``echo``, ``echo-default``,          ``FAIL path Nec PAM-n: message``, one per missed     the count of passed and failed cases, every
``echo-256``                         check of a failed case                               failed case with a check line
``bringup-seeds``                    the seed's ERROR lines, as ``seed N: group:          each seed's own report
                                     message``
``loop-run``, ``loop-window``        each failed case with its reason, such as            ``loop_run.sh LIST: N cases failed:`` and N
                                     ``phase left the plant's range``                     cases
==================================== ==================================================== ===============================================

The entries of ``top-loopagc``, ``echo-256``, ``top-bringuppam``,
``top-bringupgain`` and ``loop-run LOOP_LIST=snr`` were judged against runs of
those targets at seed 1. The entries of ``bringup-seeds`` and
``loopstep-full`` were written from their tests' messages and the figures of
their known issues and have not been judged against a run.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs the tools it lacks and then runs the checks of
``make lint elab test coverage formal mutants`` in three steps:

1. ``make lint`` and ``make elab`` side by side.
2. ``make test`` alone. Its own pool keeps every core busy, and its tests have
   a wall-clock limit that other jobs must not eat into.
3. ``make coverage``, ``make formal`` and ``make mutants`` side by side under
   ``make -k -j``. Every equivalence proof is a make target of its own
   (``make equiv-M01`` and so on), so the proofs run beside the SymbiYosys
   tasks and the coverage merge, and the mutants start once the proofs have
   passed. With ``-k`` a failure in one check does not stop the others.

Each step prints its wall-clock and CPU time. CI aims at 30 minutes and must
stay within 60 minutes on two cores. The last measurement ran ``.ci/run`` on a
clean clone of commit f08eb25, with an empty HOME, pinned to two otherwise idle
cores of an eight-core machine (``taskset -c 0,1``). It passed in 68.1
minutes, which misses the limit. A run just before on e157a69, whose RTL and
checks are the same, pinned to two cores under ``nice -n 19`` while a layout
used all eight cores for its first 30 minutes, passed in 86.2 minutes.

=========================================== ============================= ============================================
Step                                        Two idle cores, f08eb25       Result
=========================================== ============================= ============================================
``make lint``, ``make elab``                0.2 min                       pass
``make test``                               30.1 min (59.4 min of CPU)    75 passed, 0 failed, 2 known failures
``make coverage``, ``make formal``,         37.9 min (70.1 min of CPU)    coverage passed, 12 of 12 SymbiYosys tasks,
``make mutants`` (with ``make equiv``)                                    7 equivalence proofs, 39 mutants killed,
                                                                          2 waived, 3 listed rows not run
whole run                                   68.1 min                      pass
=========================================== ============================= ============================================

The longest jobs of the third step were the scheduler's earliest-deadline and
queue proofs (834 s and 751 s, 440 s and 377 s of CPU), the equivalence proofs
of M01, M17 and M07 (676 s, 661 s and 359 s) and the mutant runs (635 s). At
commit 1d68cff, on the earlier proof engines and with a layout on four other
cores for 80 minutes, the same run took 120.3 minutes, of which the queue
proof took 3,356 s.

M63 and M64 are listed as rows that do not build (Rows and results).

At commit 1c69f1a ``.ci/run`` was run twice on two cores of the same machine.
Pinned to two cores under ``nice`` while a scheduler layout used six cores and
other simulations ran, it passed in 112.3 minutes (``make test`` 60.1 minutes
with 59.5 minutes of CPU, so about one core), which says nothing about the
limit. Pinned to two otherwise idle cores (``taskset -c 0,1``), its first two
steps took 0.2 minutes and 26.2 minutes (``make test``, 70 passed, 2 known
failures, 50.4 minutes of CPU). Its third step had not finished when this was
written, with M01's equivalence proof alone at 16.6 minutes, so the two-core
time of the whole run at this commit is not known.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, which
are deliberate test bugs applied only to copies of the tree. The lines were
drawn with shuf over the units listed in ``dv/mutants/units.txt``, half of them
in control logic, and each line's fault comes from a fixed list of operators.
A row gives the file, the line, the old and new text and the test that catches
the fault. Rows are never removed.

The runner (``scripts/mutants.py``) finds a row's line by its old text, which
must match a whole line exactly. If the text occurs more than once in the
file, the occurrence nearest the recorded line is taken.
``python3 scripts/mutants.py relocate`` writes the current line numbers back
into the table. A row that does not build is listed with its reason in
``dv/mutants/no_build.txt``, and the runner neither runs nor counts it. A
build error in a run is never a kill, and the run fails until the row is
listed. ``python3 scripts/mutants.py draw --add N`` appends N new rows drawn
the same way, from lines not yet in the table, so that control and data rows
stay at half each. A new unit is opened to mutants by one line in
``units.txt`` (name, class, test for new rows, and any sub-module file
stems), and its rows join ``make mutants`` once the unit is listed in
``dv/mutants/ci_units.txt``.

``make mutants`` copies the tree once per worker, one worker per usable core.
Before the rows, every test in use is built on the clean tree, which after
``make test`` costs only the Verilator runs and the links, and run there
unless ``make test`` passed it on unchanged sources. A test that fails there
kills nothing. For each row the runner applies the fault, rebuilds the row's
testbench and runs the row's test. The test is stopped at its first line that
starts with ``FAIL``, ``ERROR``, ``[cycle] ERROR`` or Verilator's ``%Error``,
and that line is printed with the row. Every testbench prints such a line only
on its way to a failing exit (a failed check, an assertion or the cycle
watchdog), so the outcome is the one the whole run would give. A row counts as
killed only when its test fails. A build error and a wall-clock time-out are
reported as such and never count as kills, and the cycle watchdog of a
testbench is an ordinary test failure. A survivor must be listed in
``dv/mutants/survivors.txt`` or waived in ``dv/mutants/waivers.txt`` (at most
two, each with its reason), otherwise the run fails. A listed survivor is
reported without being run. ``run --search`` tries every test that contains
the row's file, shortest first, and ``--update`` writes the first test that
kills the row into its test column. The runner ends with the CPU time of its
baseline and of its rows, counted over every build and test it started.

A mutant is built exactly as ``make test`` builds the testbench, with
coverage and at ``-O1``. The unit and top-level testbenches are split into
small files (``VTB_SPLIT``) and compiled through ccache, so a rebuild
compiles only the pieces of the changed module again. On two clones side by
side on an otherwise nearly idle machine, sharing these builds took ``python3
scripts/mutants.py run --ci --workers 2`` from 652 s to 497 s of CPU for its
rows and its clean builds from 137 s to 21 s of wall time, with the same
result on every row, while the split made the builds of the top-level and the
five unit testbenches 95 s of CPU longer (327 s against 232 s).

Two mutants are caught by checks aimed at them. M41 clears the pool-access
wait counter to all ones instead of zero, so a waiting access starts from the
wrapped value and its gap request rises in the 513th cycle of the wait instead
of the 512th. The coefficient store testbench tracks the bank of each access
against its own row reads and write-backs, and when the bank was busy in every
cycle from the arrival on it requires the request to rise exactly 512 cycles
after the arrival. ``python3 scripts/mutants.py run --only M41`` reported the
row killed by unit-coef_store, which failed at the first access that waited
under full load.

M15 runs the block-buffer mask loop one lane too far, so the ninth lane drives
the mask bits of the raw-peak field beside their real driver. Verilator keeps
one of the two values, so no Verilator test sees it. ``make unit-afe_if`` runs
the AFE interface alone in Icarus, whose four-state nets turn the conflict into
X, and it compares every block-buffer word with the word of its own model,
which fails on the X in the peak field.

Rows and results
~~~~~~~~~~~~~~~~

The table holds 66 rows. The lines of fifteen are gone (M02 to M04, M08, M10
to M14, M27, M30, M32, M36, M43 and M49) and M28, M63 and M64 do not build, so
48 rows count, 24 of them in control logic.

A row whose line is gone counts as having left the table, although it stays
in the file so that its number is never given to another row. ``relocate``
prints it as "line gone" and leaves its file and line as they were, and
``make mutants`` reports it as "line gone" without applying, building or
running it. It is neither a kill nor a survivor and does not fail the run,
and ``draw --add`` leaves it out when it balances the two classes. Every one
of the fifteen lines was removed by a change of the RTL, and none of the old
texts occurs in any file of ``rtl/``, so there was nothing to re-point when
the admission logic moved into the submodules of ``cec_ctrl_admit``:

====================================== ==========================================================
Rows                                   Change that removed the line
====================================== ==========================================================
M02, M03, M08, M10, M12, M13 and M14   resets dropped from data registers that are always loaded
                                       before they are read
M32 and M36                            control's per-port tables moved into RAMs
M27                                    coefficient update rounded half to even
M30                                    held-row selects of the adaptation unit kept per group
M43                                    the loops' default state word dropped, because every
                                       field overwrites it
M11                                    the scheduler's pick tree given empty nodes for the small
                                       sizes of the formal proofs, and its proof file removed
M49                                    the monitors' pending-exit flag moved into their checker
M04                                    the scheduler's push and pop on a queue holding two
                                       blocks removed, because the deadline cap leaves no third
                                       block to push
====================================== ==========================================================

M52 to M65 were drawn with ``draw --add 14`` in place of the fourteen gone
lines, seven in each class, and committed before they were run. M44, M46 and
M48 had moved and were relocated. M06, M33, M37, M39, M40, M51 and M54 moved
with the admission logic into the submodules of ``cec_ctrl_admit`` and were
re-pointed to their new files (``cec_ctrl_admit_eval.v``,
``cec_ctrl_admit_load.v`` and ``cec_ctrl_admit_ports.v``) with their old and
new text unchanged. On the split RTL, ``python3 scripts/mutants.py run --only
M06,M33,M37,M39,M40,M51,M54 --workers 1`` reported M51 killed by top-review,
the other five killed by top-commit and M54 waived, as before the split.

============================================= ====
Result of ``make mutants`` and ``make equiv`` Rows
============================================= ====
killed by their test                          39
proved equivalent                             7
waived (M42, M54)                             2
============================================= ====

These are the counts from before the deadline cap, with M04 taken out and
M66, killed in its own run, added.

The new rows and the relocated ones were run with ``python3 scripts/mutants.py
run --only ... --workers 2``:

=== ========== ================================================== ===============
Row Unit       Fault                                              Result
=== ========== ================================================== ===============
M44 loops      gain valid to the feedback unit set in reset       top-loopmode
M46 loops      a later phase step leaves the position unchanged   top-loopphase
M48 mon        the status read serves neither EST nor CONV        unit-mon
M52 ctrl       only a refused COMMIT write starts an evaluation   top-commit
M53 afe_if     a compensated sample below full scale clamps to 0  top-loopclamp
M54 ctrl       the divide state waits for either divider          waived
M55 row_seq    the paired flag is set in reset                    equivalent
M56 sched      the gear offset steps down                         unit-sched
M57 sched      only a discarded pop starts the cool-down          unit-sched
M58 sched      gear interval 0 counts, all ones does not          unit-sched
M59 adapt      the held second job takes the first four symbols   unit-adapt
M60 adapt      a third gradient pair past the ends of its vectors equivalent
M61 ff_array   the final take is set in reset                     top-random
M62 hist_store the row tag never toggles at a slot                top-random
M63 fb_slicer  the feedback tap loop counts down                  no build
M64 adapt      the pipeline loop counts down                      no build
M65 adapt      word 6 takes the narrow echo regressors            unit-adapt
=== ========== ================================================== ===============

M53 survived the random test, which is the test drawn for its unit. The clamp
test (loopclamp) sends a signal at 1.5 of full scale until the AFE has stepped
down, and the compensation then clamps. With M53 a clamped low sample comes out
as zero instead of -32768, and the test failed on the bit-exact comparison of
port 0's block 5.

M63 and M64 turn a loop's increment into a decrement, so the loop's index never
reaches its bound. In M63 the loop is the feedback unit's combinational tap
select, and in M64 it runs on every clock of the gradient pipeline. Yosys
cannot elaborate either file (M63 had not finished after five minutes, M64 ran
out of memory at 2 GB). The random test ran into the runner's wall-clock limit
on M63 (the row took 1,433 s), and the adaptation testbench ended on a SIGKILL
from outside after 98 s on M64, both before any check. Such a row is not
synthesizable RTL, so both are listed in ``dv/mutants/no_build.txt`` with that
reason, and ``make mutants`` neither runs nor counts them.

M54 lets the divide state move on when either divider is done instead of both.
The two dividers have the same widths, share their start and count alike from
reset, so their done flags always agree and the mutant is equivalent by
reading. Its eqy proof did not finish (``dv/mutants/waivers.txt``), so the row
is waived, which with M42 uses both waivers.

The new rows add 891 s of CPU to the third CI step: 362 s for the nine
simulated rows (``python3 scripts/mutants.py run --only M52,...,M65 --workers
2`` on an empty ccache, with the unchanged pieces from the baseline build and
a load of about 11), 25 s for M54, which is waived and so still run, 6 s for
``make equiv-M55`` and 498 s for ``make equiv-M60``. The mutants start only
once the proofs have passed, so M60's 429 s of wall time on two jobs also
lengthens that step.

M66 was drawn with ``draw --add 1`` in place of M04 and committed before it
was run. With M04 gone the counted rows stood at 24 control and 23 data, so
the draw gave a data row. M31, M56, M57 and M58 moved with the deadline cap
and were relocated. M05's old text now occurs three times in
``cec_sched_port.v``, and the push branch and the pop branch, on which the row
was drawn, lie equally far from its recorded line. ``relocate`` takes the
lower of the two, the push branch, so M05's line was set to the pop branch
(74) by hand. ``python3 scripts/mutants.py run --only M31,M56,M57,M58,M66
--workers 1`` reported all five killed, the four scheduler rows by unit-sched
and M66 by top-random, in 925 s after a baseline of 754 s. ``make equiv-M05``
proved M05 equivalent again in 5 s, with the port's two cap inputs added to
``dv/formal/cec_sched_port_ctx.v``, and the faulty copy of the M05 setup below
still fails it.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A surviving row that cannot change behavior is proved equivalent with eqy.
``dv/formal/<row>.eqy`` reads the unit as gold and the same unit with the
row's fault as gate, with the RAM wrappers as black boxes, and ``make equiv``
writes the gate file from the table and runs every proof. Rows with a proof
are not simulated by ``make mutants``, which reports them as equivalent. A
proof that does not finish within ``EQY_TIMEOUT`` (2400 s) fails. Each proof
is also its own target (``make equiv-M01``), which prints its time.

===== ============== =========================================================
Row   Top            How it is proved
===== ============== =========================================================
M07   cec_out_mon    one partition, abc pdr (unbounded)
M17   cec_hist_store one partition, abc pdr (unbounded)
M47   cec_mon_square one partition, abc pdr (unbounded)
M01   cec_afe_if     memories mapped to flops, one partition per output, abc
                     pdr (unbounded)
M05   cec_sched_port in the scheduler's context, abc pdr (unbounded)
M55   cec_row_seq    behind the engine's reset, abc pdr (unbounded)
M60   cec_adapt_grad one partition per bit, abc pdr (unbounded)
===== ============== =========================================================

Every row is proved with abc pdr through sby, because eqy's sat strategy
cannot fail on a partition that holds flops. That strategy runs ``sat
-tempinduct`` with ``-set-init-undef``, which starts every flop at x, and with
``-set-def-formal``, which requires the gate's flops to start defined. The base
case therefore has no trace, and only the induction step is checked. As
deliberate test bugs, a copy of ``cec_afe_if`` whose ``bb_rd_en_reg`` resets to
one and a copy of ``cec_hist_store`` whose receive span reads one word off both
passed the sat strategy and both fail with pdr, as does a copy of
``cec_out_mon`` whose ``rd_ptr_reg`` resets to one. With pdr, M01 took 473 s,
M07 275 s and M17 633 s of wall time at two jobs on a loaded machine (``make
equiv-M01`` and so on), and M47 takes 2 s (``make equiv-M47``), where a gate
with the cross product shifted one place too little fails it.

M01 widens the zero padding of the block-buffer read address, and the sum is
truncated back to the same address. Its proof maps the interface's per-port
arrays to flops and leaves eqy to split the design by output, because one
partition of the whole unit had not finished after ten minutes. It has 1,494
partitions.

M05 sets the due flag of the empty second queue entry after a pop. At the
port's own outputs that is visible, because ``head_due`` can differ while the
queue is empty. ``cec_sched`` pops only a port whose ``has_block`` is set and
reads ``head_due`` only together with ``has_block``, so the proof wraps the
port in ``dv/formal/cec_sched_port_ctx.v``, which applies both rules, resets
the port in the first cycle and masks the outputs in that cycle. The due
flags, the count, the pop and the reset are left unmatched, so their gold and
gate copies stay inside one partition and the property is proved over every
cycle. As a check of the setups, a copy with a fault that does change behavior
(the due flag of a push and pop on a one-block queue set instead of cleared)
and the row M35 both fail their proofs.

M55 sets the row sequencer's paired flag in reset. The flag only matters while
a row stream is busy, and a stream starts only with a slot, which writes the
flag in the same cycle. ``dv/formal/cec_row_seq_ctx.v`` resets the sequencer in
the first cycle and masks its outputs there, and the flag is left unmatched.
The proof takes about 25 s, and a copy that sets the flag from a nonzero
decimation code instead of a zero one fails it.

M60 runs the gradient pair loop once too often, and the third pair reads and
writes only bits past the ends of the product and pair vectors, which Yosys
drops as Verilog requires. Verilator and slang flag the selects in ``make
lint``, but the testbench build accepts them. In one partition neither SAT
induction nor abc pdr had finished after ten minutes, because both copies of
the four multipliers then have to be matched. Split by bits, abc merges the
identical cones and the proof took 429 s of wall time and 498 s of CPU over
1,068 partitions. No faulty copy was run against this setup.

Module splits
~~~~~~~~~~~~~

For layout, the monitors' state RAM, valid bits, slot contexts and status
reads were moved from ``cec_mon`` into ``cec_mon_state``, and
``cec_ctrl_admit`` was divided into its evaluation, load, table, port, entry
and active-copy blocks. We proved with eqy that each unit at 48 ports behaves
as it did before its split, with the RTL of the commit before the split as gold
and the release RTL as gate, both flattened, with the RAM wrappers as black
boxes and the outputs compared at the unit's ports. Every gold net is matched
to the same name at the gate's top or inside the block that now holds it, and
abc pdr proved all 336 partitions of ``cec_mon`` in 216 s of CPU and all 2,314
of ``cec_ctrl_admit`` in 1,167 s. Both sides are read with ``insbuf off`` and an
``opt_merge`` after the flatten, because the split gives one net several names
and leaves copies of the same logic in two blocks. As checks of the setup, four
copies of the new RTL with deliberate test bugs failed the proof: the monitors'
restart no longer zeroing ``issue_zero_reg``, the monitors' RAM read no longer
dropped when it meets the write, the overlap check counting touching regions,
and the excess table's read enable without ``release_read``. The proof needs the
old RTL from version control and a generated list of matched names, so it was
run once and is not a make target. eqy's sat strategy (depth 5) accepted two of
those faulty copies in this setup, because its base case starts from undefined
flops, so these proofs use pdr.

Formal proofs
-------------

``make formal`` runs every SymbiYosys file in ``dv/formal`` (``*.sby``), as
many tasks at once as there are cores and the scheduler, load and feedback
proofs first, each in its own folder under ``build/formal``. Every task runs
under a wall-clock limit of ``FORMAL_TIMEOUT`` seconds (3600 by default), and
the files of the coefficient store, admission and output proofs set 1,200 s
of their own. Each task's line gives its wall-clock and CPU time. The run
fails unless every task ends in PASS, so a missing tool, an error, a time-out
or an undecided proof fails it, and on a heavily loaded machine a task can
miss its limit.

Each proof reads the RTL unchanged through ``read_slang`` together with a
small harness (``dv/formal/*_formal.sv``), which drives the unit's inputs the
way its neighbours do and states the properties as immediate assertions.
Every property also has a concurrent mirror in the unit's bound checker, so
the simulation tests check it at full size. Two mirrors compute the same
values as their proofs in a cheaper form, because at full size they took most
of the top-level simulation time. The scheduler checker finds the earliest
eligible port in one scan, keeping the lower port on a tie, where the proof
compares every pair of ports. The control checker compares every pair of its
96 reserved regions only at time zero and when an input of the comparison
changes, where always_comb would evaluate them in every cycle. This cuts
``make top-bringup`` from 1,383 s to 425 s of CPU with the same output and
coverage data.

Four proofs are bounded: the scheduler's queue and earliest-deadline tasks,
the feedback task and the load sum of admission. The scheduler did not close
unbounded with abc pdr at 4 ports and 7- or 8-bit timestamps within ten to
fifteen minutes. With the change pull, and after scorr and dc2, abc pdr had
decided neither scheduler task after 880 s (frame 42 of the queue task and
frame 16 of the earliest-deadline task). k-induction would need invariants
that tie the harness's queues to the RTL's, which we have not written. The feedback proof has not
been run unbounded with its final harness.

Sizes
~~~~~

The port count, the port index width and the timestamp width are `ifndef
defaults in ``cec_defs.vh``, which the proofs set on the Yosys command line,
so the shipped build is unchanged. The scheduler's pick tree and its
history-only pick pad the ports that a small count leaves empty, so the tree
keeps its three stages. Yosys (``equiv_make``, ``equiv_simple -seq 2``,
``equiv_induct``) proved all 15,047 equivalence points between the scheduler
at 48 ports with this padding and the one without it.

=================== ===================== ===== ========== ========= ======== ======== =====
Task                Units                 Ports Port index Timestamp Block    Slot     Depth
                                                                     period   length
=================== ===================== ===== ========== ========= ======== ======== =====
``cec_sched_queue`` ``cec_sched``         2     1 bit      7 bits    32 to 64 8 to 10  88
``cec_sched_edf``   ``cec_sched``         4     2 bits     6 bits    24 to 32 8 to 10  40
``cec_fb_bounded``  ``cec_fb_slicer``,    4     6 bits     not used  not used 8 to 16  80
                    ``cec_fb_state``,
                    ``cec_loops``
=================== ===================== ===== ========== ========= ======== ======== =====

All three tasks run from reset on abc bmc3 with the CaDiCaL solver (``-c``),
after ``scorr`` and two ``dc2`` passes on the AIG. scorr merges only signals
that it proves equal in every reachable state, and dc2 rewrites the logic
without changing its function, so BMC answers the same question at the same
depth on a smaller AIG (322 latches and 3,767 AND gates in place of 338 and
5,968 in the queue task, 415 and 5,483 in place of 430 and 8,694 in the
earliest-deadline task). The scheduler file also turns the x bits that
techmap leaves in mux arms that no index reaches into free values
(``setundef -anyseq``), because the AIGER writer refuses them. That can only
add behaviours. The block period is PERIOD / 2 cycles. At
full size it is 512 cycles or more against a cool-down of at most about L + 50
cycles, and the scheduler proofs keep that order by scaling the cool-down with
the block period (see the assumptions below). In the queue task every block
takes its own period from the range, as if the port's PERIOD changed at every
block boundary, while the earliest-deadline task keeps one period per port.

The queue task's range is set by the deadline cap. At 32 cycles the cap lies 8
cycles after the new block's strobe, the earliest cap that the port's due flag
still sees, because the capped entry is first compared with now + 2 two cycles
after the ready event. At full size the cap lies at least 128 cycles ahead. At
64 cycles the strobes of two more blocks of the shortest period, each up to
the port count early, come before a long block's own deadline, so without the
cap the third block finds the queue full (see the copies under Results). The
timestamps have 7 bits, so every difference between a deadline and the
present cycle lies within half their range.

The depths are chosen as follows. In the queue task the first block of a port
can be ready at cycle 1, its own deadline is at most cycle 61, and it must be
gone by cycle 85. The port's next block is ready from cycle 31, which caps the
first block's deadline at cycle 35 or later, and a third block is ready from
cycle 61. So 88 cycles cover a long block capped by a short one and dropped,
the third block's push while the second still waits, and every first block
from ready to drop. In the earliest-deadline task all four ports can be running and
ready by cycle 6, and 40 cycles cover the first three slot decisions among
them, including ties. In the feedback task a slot of L = 16 issued at cycle 2
has its z bundle at cycle 27, its block exit near cycle 55 and the end of its
cool-down near cycle 70, so 80 cycles cover an early block of each port, its
exit from both the feedback unit and the loops queue, and the next slot of the
same port issued in the cycle its cool-down ends. Blocks issued later in the
run have no successor within the depth.

Scheduler
~~~~~~~~~

The harness keeps its own queue of every accepted ready block per port, with
its buffer index, generation and deadline (the ready cycle minus AFE_RDY_LAT
plus the block's period), and its own cool-down per port from the issue until
``fbs_done_valid`` names the port. A ready event is accepted when the port
runs and no stop names it in the event's cycle or the next one. When a block
is pushed while one block of its port waits, and that block is not issued in
the push cycle, the harness moves the waiting block's deadline to the new
block's ready cycle minus AFE_RDY_LAT plus a quarter of its period, if that
is earlier (Interface, Overruns). When control accepts a configuration in
cycle A, the harness gives every block of that port's queue the deadline A
plus half the new PERIOD, where that is earlier. It does so in the first cycle
from A + 1 on in which neither scheduler stage holds a ready event of the port,
after the port's issue of that cycle (Datapath, Ready events and stops). The
pull therefore reaches a block that was on its way to the queue at A, and the
existing properties check the pulled deadlines.

==================================================== ===============================
Property                                             Formal form
==================================================== ===============================
Every slot or history-only job takes the oldest      the reference queue of the port
waiting block of its port (in order, at most once)   is not empty and its head has
                                                     the descriptor's BUF and GEN
No more than two blocks of a port wait at once, so   reference count, less this
no ready block is lost                               cycle's issue, plus this
                                                     cycle's push, at most 2
Every waiting block is issued or dropped at most     for every waiting block, now is
DROP_SLACK (24) cycles after its deadline            at most deadline + 24
A normal slot starts before its block's deadline,    for the head at issue,
and a history-only job at or after it                now < deadline, or now >=
                                                     deadline for a drop
A port in cool-down is never issued                  no issue of a cooling port
                                                     (an issue in the cycle of its
                                                     ``fbs_done_valid`` is allowed)
The issued block had the earliest deadline among     the port issued in a normal
the eligible ports when the pick sampled them,       slot at t was the earliest at
PICK_LEAD cycles before the slot (ties to the lower  t - PICK_LEAD among ports that
port)                                                had a waiting block, were not
                                                     cooling down and were at least
                                                     two cycles from the deadline
==================================================== ===============================

The queue task asserts the first five and the earliest-deadline task the last
one. Together the first three say that every accepted ready block is issued or
dropped exactly once, in order, unless a stop discards it. The pick and issue
path that the two-cycle configuration read brought (pick two cycles before the
decision, the re-check, the stale history-only pick) lies inside all of them.

The harness assumes what the neighbouring units guarantee:

* Control drops ``port_run`` in the cycle of ``stop_valid``, stops only a
  running port, and runs a port again no sooner than STOP_SETTLE cycles after
  its stop and only while ``port_active`` of the port is low.
* The AFE interface raises ready events only for running ports, with buffer
  indices 0, 1, 2 in turn from 0 after an enable. A block's event comes at
  least its own block period, less the port count (the TDM jitter of a frame
  with one slot per port), after the port's previous event. Generation and
  clip bits are free.
* Control answers the period read with the block's PERIOD, which in the queue
  task is free for every block within the range of the table and in the
  earliest-deadline task fixed per port for the run. It answers the
  configuration read with any word whose slot length is even and within the
  range of the table.
* Control accepts a configuration (``chg_valid``) at most once in any four
  cycles, for any port, and never in reset. Half of ``chg_period`` lies in the
  block-period range of the table, and its lowest bit is free. The period read
  does not follow an accepted change, which leaves the harness more behaviors
  than control has. The admission proof shows the four-cycle spacing.
* ``fbs_done_valid`` names only a port in cool-down, once per issue, no later
  than 12 cycles after a normal slot and 8 cycles after a history-only job.
  At full size these are about L + 50 and 17 cycles, and the small bounds keep
  them well inside the block period as the full ones are.
* ``credit_ok`` and ``gap_req`` are free.

Feedback unit and loops queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness connects ``cec_fb_slicer``, ``cec_fb_state`` and ``cec_loops`` as
``cec_top`` does and drives them with the scheduler's rules.

======================================================= ===============================
Property                                                Formal form
======================================================= ===============================
Two blocks of one port are never in the feedback unit   per port, normal slots less
at once, from the slot that fills the capture bank to   block exits (``fbw_valid``,
the block exit                                          ``fbw_port``) is at most 1, and
                                                        every exit finds one block
Two blocks of one port are never in the loops queue at  the live entries of both phase
once                                                    queues (free to tail pointer)
                                                        hold different ports
======================================================= ===============================

The harness assumes:

* Slots start on even cycles, never overlap (a normal slot lasts its even
  length, a history-only job 2 cycles), and normal slots take alternate
  phases.
* A port is not issued again until ``post_done_valid`` of ``cec_loops`` names
  it, or in that cycle, which is the scheduler's cool-down rule.
* The z bundle comes L + 9 cycles after the slot's first cycle, the latest the
  array produces, and the far-end mark CEC_FE_LAT cycles after it. The row bus
  is idle, because the feedback taps are data only.
* The descriptor's other fields, z values, marks and raw peaks are free.

The multipliers are replaced by free values (``cutpoint``), which can only add
behaviors.

The proof reads the loops queue through the pointers ``tail_ptr_reg`` and
``free_ptr_reg`` and the port field of ``ctx_reg``, so a change of the loops
unit that renames them, changes the queue depth or moves the point where an
entry is freed must update ``dv/formal/cec_fb_formal.sv`` and the loops
checker.

Results
~~~~~~~

The times are those of ``make formal FORMAL_WORKERS=1`` under ``nice -n 19``
on the eight-core machine, with a load of about 8 from other jobs when it
started. The same target ran beside it on the tree before the change of
engines. The earliest-deadline task took 490 s of CPU in a second run of its
own. CPU time is the user and system time of ``sby -f`` and its solvers as
``make formal`` prints it.

=================== ===== ============================= ====== ========== ==========
Task                Depth Engine                        Result CPU before CPU after
=================== ===== ============================= ====== ========== ==========
``cec_sched_queue`` 88    abc bmc3 -c, after scorr, dc2 PASS   1,238 s    388 s
``cec_sched_edf``   40    abc bmc3 -c, after scorr, dc2 PASS   546 s      504 s
``cec_fb_bounded``  80    abc bmc3 -c, after scorr, dc2 PASS   84 s       45 s
``admit_load``      30    smtbmc bitwuzla (unchanged)   PASS   115 s      107 s
all 12 tasks                                                   2,071 s    1,128 s
=================== ===== ============================= ====== ========== ==========

Before the change the queue and feedback tasks ran on abc bmc3 with ABC's
default solver and the earliest-deadline task on smtbmc with bitwuzla. The
free changes made both scheduler tasks much slower. With ``chg_valid`` tied
low, and on the earlier engines, the queue task took 361 s of CPU and the
earliest-deadline task 113 s, about a fifth and an eighth of their time with
the pull.

We compared the engines on the present harness, two runs at a time under
``nice -n 19``:

* Queue task at depth 88: 1,167 s of CPU with the default solver, 534 s with
  CaDiCaL, and 384 s with CaDiCaL after scorr and dc2 (491 s for CaDiCaL alone
  in the same pair). At depth 60 the default solver took 131 s, Glucose 117 s
  and CaDiCaL 73 s.
* Earliest-deadline task at depth 40: 526 s on bitwuzla against 426 s on abc
  bmc3 with CaDiCaL. Here scorr and dc2 gained nothing at depth 40 (446 s
  against 444 s) and 10% at depth 30. At depth 30 ABC's default solver had
  not passed step 24 after 1,130 s, yices reached only step 18 in 900 s and
  boolector did not finish in 900 s. The ``--syn`` and ``--stbv`` options of
  smtbmc made bitwuzla slower at depth 30 (181 s and 199 s, run as a pair,
  against 176 s for plain bitwuzla in an earlier pair).
* Feedback task: 73 s with the default solver, 43 s with CaDiCaL and 38 s
  after scorr and dc2.
* Load sum: abc bmc3 with CaDiCaL took 157 s against 87 s on bitwuzla, so it
  stays on bitwuzla.

Splitting a task by property costs more CPU than it saves, so every task keeps
all its properties. At depth 60 the queue task's groups took 12 s (order), 9 s
(room), 24 s (drop bound), 60 s (slot against deadline) and 1 s (cool-down),
106 s in all against 73 s for the whole task. The earliest-deadline property
of one port took about 70 s at depth 30, against 141 s for all four ports, so
a split by port would double the CPU on two cores. Narrowing the harness's
counters that feed only assumptions (``since_ready`` saturating at BLOCK_MAX
less the port count, above which its assumption holds for every period, and
``cool_age`` at DONE_MAX) removed 8 latches and no time (57 s against 53 s
for the deadline group at depth 60), so the harness is unchanged. scorr finds
no more merges with deeper induction (``scorr -F 4``, ``&scorr``).

The queue task with periods of 32 to 72 cycles and 8-bit timestamps also
passed at a depth of 90, in 618 s of CPU on the earlier engine.

Copies with a deliberate test bug or a probe show that the proofs can fail and
that they reach the cases they are about. Each copy was run again on the
present engines and fails at the same step as before. The times are CPU
seconds on the present engines, with those of the earlier engines in
parentheses, and the traces are described as read from the earlier runs.

* two copies of ``cec_sched_edf``, one where a compare lets the later deadline
  win and one where a tie goes to the higher port, fail the earliest-deadline
  property at step 12 (4 s) on abc bmc3 and on bitwuzla
* a copy of the scheduler harness that also asserts that no block is dropped
  while a second block of its port waits fails at step 36 of the queue task in
  10 s (7 s), where a block due at cycle 31 is dropped at cycle 34 after its
  successor was pushed, so drops and full queues lie within its depth
* a copy of the scheduler without the cap (``rdy1_cap_hit`` tied low), with
  the harness's cap taken out too, fails the queue's room property at step 64
  in 71 s (247 s, and 45 s before the pull). Port 0's blocks have periods of
  64, 32 and 32 cycles and are ready at cycles 1, 31 and 61. The first is due
  at cycle 60, and the third is pushed at cycle 62 while the first two wait.
  The trace also accepts two changes of port 0, whose pulls move no deadline.
* a copy of the scheduler whose pull ignores ready events (``pull_fire``
  without ``pull_blocked``) fails the property that a normal slot starts
  before its deadline at step 34 of the queue task in 7 s (7 s). A change of
  port 0 with PERIOD 64 is accepted at cycle 0, so the blocks of port 0 are
  due by cycle 32. The copy pulls at cycle 1, when the queue is still empty,
  and the block that became ready at cycle 1 (due at cycle 36) keeps its own
  deadline and is issued at cycle 32.
* a copy whose pull takes the later deadline (both compares reversed) fails
  the same property at step 32 in 6 s (6 s). Port 0's block, due at cycle 29,
  is moved to the pulled deadline 40 and issued at cycle 30.
* a copy whose pull in the cycle of a pop leaves the second entry's deadline
  as it was fails the same property at step 68 in 113 s (404 s). A change of
  port 0 with PERIOD 64 is accepted at cycle 34, while port 0's next block is
  ready at cycle 35, so the pull waits until cycle 37, when the first block is
  issued. The second block, due at cycle 67 and pulled to 66, keeps 67 in the
  copy and is issued at cycle 66.
* a copy of the feedback harness that frees a port at ``fbs_done_valid``
  instead of ``post_done_valid`` fails the loops queue property at cycle 59
  (15 s)

The mirrors in the bound checkers held after the cap in ``make unit-sched``
and the top-level tests smoke, backpressure and random (the last as the clean
run of a mutant baseline), and before the cap also in refload, odd and reset.
With the pull and the new period read they held in the top-level tests commit
and rateup (seed 1). Both tests accept changes, but they were not checked for
a pull that moves a deadline.

Limits
~~~~~~

The proofs are bounded and start from reset, so a fault that needs more cycles
than the depth, or a state reached only after a reset in mid-run, is not
covered by them. The queue task runs at 2 ports, so it has at most one
other port's history-only job ahead of a drop. At 4 ports the third stage of
the pick tree compares one real winner with two empty nodes, so its compare of
real deadlines is covered only by the simulation mirror. The feedback proof
fixes the z latency at its maximum.

The queue task's periods span a ratio of two, so a cap lies at most 16 cycles
after the strobe that sets it, and the port's next strobe is always later.
At full size the ratio reaches 47, and two rate changes on consecutive blocks
would fill the queue in spite of the cap. With PERIOD 48000, then 8000 from
block k+1 and 1024 from block k+2, block k's deadline is capped 1,000 cycles
after block k+1's strobe, but the eight symbols of block k+2 take only 512
cycles, so block k+2 can be ready before that cap.
Control excludes this case, because it refuses a change as BUSY while the
port's last change is pending, and that change stays pending until block k+1,
which waits behind block k, is issued or dropped (Interface, Commit and
admission). The harness does not model that rule and cannot reach the case at
its size, so this part of the two-block bound rests on control's rule and not
on the proof. The scheduler testbench, cut down to its rate-increase case and
changed to make these two changes, fails on the third ready block.

Coefficient store, admission and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coefficient store, admission and output units have harnesses of their own
(``cec_coef_store_formal.sv``, ``cec_ctrl_admit_formal.sv`` and
``cec_out_mon_formal.sv``). One ``.sby`` file runs each group of properties (``sby -f dv/formal/NAME.sby`` from the top of
the tree), and their mirrors are the ``f_`` blocks at the top of
``cec_coef_store_chk``, ``cec_ctrl_chk`` and ``cec_out_mon_chk``. The sizes
are set through the same guarded defines:

=============== ==============================================================
Harness         Size
=============== ==============================================================
store           16 banks of 4 words (a 64-word pool), gap timeout 16 cycles,
                echo taps 16 to 30, equalizer taps 8 to 12, feedback taps 0
                to 16, so up to 8 rows and slots of up to 16 cycles
admission       3 ports with a 2-bit port number, a 256-word pool
output          a 16-beat FIFO
=============== ==============================================================

No proof reads coefficient or beat data except the tracked beat, so the RAM
wrappers are replaced by models with the same one-cycle read latency
(``dv/formal/cec_ram_1p_free.v`` returns free read data,
``cec_ram_2p_keep.v`` keeps one word at a freely chosen address and
``cec_ram_2p_regs.v`` holds every word in a named register). The admission
harness also replaces the three dividers of the load, the pending load and
the blocking term with ``cec_ctrl_div_free.v``, whose done is free and whose
quotient is any value below 256, so its properties hold for any evaluation
length and for loads up to 255 per port. The loads are kept that small
because the bounded run of the load sum gets ten cycles deeper with them, and
the regions do not depend on them.

The properties are these:

* Bank steering. A row read and a write-back are never due on one bank in one
  cycle. Every read reaches its bank half as a read of its row, every masked
  word of a write-back reaches its bank with its address and data, and rows
  are read on the parity of their bank half.
* Pool bound. A pool access is answered within G + Lmax + 4 cycles of its
  request, where G is the gap timeout and Lmax the longest slot. That is 36
  cycles at this size and 602 at full size. The store registers the request
  before it reaches a bank, and the bound counts from the cycle in which the
  request is first valid at the store's port.
* Frozen and padding words. After the clear, a bank word is written only by a
  pool write to it or by a write-back whose row read gave it the kind of a
  filter that is not frozen in that slot. The kinds are the row sequencer's,
  which the coefficient store testbench compares with its own layout of
  every row, so this proof does not check them.
* Regions apart. Reserved regions of different ports never overlap, each lies
  in the pool, and each equals the region computed in the harness from the
  accepted tap lengths and base.
* Period read. One cycle after a read, ``per_rd_data`` equals the PERIOD of
  the read entry, or that of the port's other entry where that entry is live
  and its PERIOD is smaller. The harness records the PERIOD of the shadow word
  at every accepted configuration and takes liveness from the unit, as the
  region properties do, and it skips entries not written since reset.
  Every accepted configuration raises ``chg_valid`` with the committed port
  and PERIOD, at most once in any four cycles, which the scheduler proof
  assumes. The mirrors are ``f_period_read``, ``f_chg_port`` and
  ``f_chg_apart``. The checker does not see the shadow word, so the PERIOD of
  a change is compared with it only in the proof. On a copy of the RTL whose
  period read always gives the read entry's PERIOD (a deliberate test bug),
  ``f_period_read`` fails in the top-level test commit.
* Load sum. The running sum, and LOAD two cycles later, equal the sum over
  running and stopping ports of their term, or of their pending term (the
  longer slot at the shorter period of both configurations) while a change is
  charged twice, after any sequence of commits, refusals, stops, issues and
  releases. The harness assumes what the real dividers give. The pending term
  is at least the new term and the port's current one, and it equals the new
  term when both dividers take the same operands, which holds for every enable
  and for every change to a slot no shorter at a period no longer.
* Beat order and credits. A tracked beat leaves exactly once, at its place in
  the write order and unchanged. No beat meets a full FIFO, and the credit
  count equals the held plus reserved beats and never exceeds the FIFO.
  Because every beat leaves at its place in the write order, the blocks of
  one port leave in the order the feedback unit wrote them.

Times are wall-clock seconds of ``sby -f`` with at most two proofs running:

=========================== ================== =========== ================= ========
Property                    File               Engine      Depth             Time
=========================== ================== =========== ================= ========
Bank steering               coef_store_meet    abc pdr     unbounded         44 s
Pool bound                  coef_store_pool    k-induction unbounded, k = 24 3 s
Frozen and padding words    coef_store_keep    k-induction unbounded, k = 16 7 s
Regions apart, period read  admit_region       k-induction unbounded, k = 16 59 s
Load sum                    admit_load         BMC         30 cycles         195 s
Beat order and credits      out_mon            k-induction unbounded, k = 12 5 s
=========================== ================== =========== ================= ========

The k-induction proofs carry extra assertions in their harnesses that make
the properties inductive (the position of the tracked beat, the wait counter
of the store, the evaluation and release stages of admission). They are
proved along with the properties. The pool bound runs on bitwuzla, which took
5 s of CPU against 77 s on yices. The other k-induction proofs run on yices,
which was faster on the regions (29 s against 34 s). The cover runs
(``coef_store_cover``, ``admit_cover``, ``out_mon_cover``) took 25 s, 25 s and
3 s. They show that the harnesses are not vacuous, because they reach a
forced gap with a pool request waiting, a pool access answered after the gap
timeout, a write-back of the tracked word, two running ports with a pending
change, a release with a load left, a period read answered with the other
entry's smaller PERIOD (at cycle 26), a full FIFO and a tracked beat leaving a
full FIFO. The three admission tasks were last run with the period read and
the change output added, on the loaded machine of the scheduler results.

The load sum is proved only to a depth of 30 cycles from reset, which is a
bounded proof and not enough for the property as stated. It runs on
bitwuzla. The time of the table was measured with the pending charge, next to
the proof as it stood before that charge, which took 140 s, both under
``nice -n 19`` on the eight-core machine at a load of about 3. With the
pending term free where both dividers take the same operands, the proof took
756 s next to 113 s for the earlier one at a load of about 5. Before the
pending charge it passed in the last two-core CI run (Continuous
integration). In an earlier two-core CI run and in one run alone on a loaded
machine it reached only step 27 within the 1,200 s limit of its file, so the
task can fail on a loaded machine. With the dividers free an evaluation
takes about 11 cycles, so 30 cycles hold two commits with every outcome and
the issues, pending ends and stops that fit between them, and the cover run reaches two running ports with a pending change at cycle 24 and a
release at cycle 26. Longer sequences, a release after a change and loads
near the admission limit are not covered. k-induction runs of the same
harness with k from 5 to 16, on two and on three ports, with yices and
bitwuzla, and short abc pdr runs did not decide within the two to five
minutes each was given, and a bounded run slows to about a minute a cycle
past cycle 25, so the unbounded proof stays open. The property runs in every
simulation as ``f_sum_now`` and ``f_load_reg`` of ``cec_ctrl_chk``.

As a check of the harnesses, copies of the RTL with a planted fault were run
through the proof they should break. These are deliberate test bugs, applied
to copies of the tree only, and none of them passed:

====================== ============================================== =============== ===================
Copy of                Fault                                          Proof           Result
====================== ============================================== =============== ===================
cec_coef_store         write-back steered to the other bank half      coef_store_meet pdr fails
cec_coef_store         write-back writes all eight words of its half  coef_store_keep induction step fails
cec_coef_store         gap requested one cycle later                  coef_store_pool induction step fails
                                                                                      (bitwuzla and yices)
cec_coef_store         arrival cycle of a pool request not counted    coef_store_pool base case fails (wait
                       toward the gap timeout                                         counter, step 8)
cec_out_mon            credit_ok with room for seven beats            out_mon         induction step fails
cec_out_mon            output stage refilled from the RAM on a pop    out_mon         induction step fails
cec_ctrl_admit_entries overlap test misses a one-unit overlap         admit_region    induction step fails
cec_ctrl_admit_entries period read always gives the read entry's      admit_region    induction step fails,
                       PERIOD                                                         bounded run to 30
                                                                                      cycles fails at step
                                                                                      26
cec_ctrl_admit_entries period read takes the other entry's PERIOD     admit_region    base case fails
                       also when that entry is not live                               (step 14)
cec_ctrl_admit_load    pending term taken from the load divider       admit_load      ``a_excess`` fails
                                                                                      (step 23), and
                                                                                      ``a_sum_now`` at
                                                                                      step 26 without it
cec_ctrl_admit_load    excess charged from the new term in place of   admit_load      the same
                       the pending one
cec_ctrl_admit_load    both of the above, the charge before the       admit_load      ``a_sum_now`` fails
                       pending charge                                                 (step 26)
====================== ============================================== =============== ===================

Where the induction step fails, the base case held to the proof's depth,
because these faults need more cycles after reset than that depth to show,
and sby reports the proof as not passed.

The harnesses assume what the neighbouring units guarantee:

* Store, scheduler side. Jobs start on even cycles counted from reset, after
  the clear, once the previous slot, history-only job or gap has ended. A
  raised gap request takes the next boundary, as in ``cec_sched``, where a gap
  wins over any issue. The scheduler's gap spacing of G - 1 cycles never
  delays it, because a request needs G cycles of waiting before it asks.
* Store, descriptors. Rows and slot length follow the row format, the region
  is aligned and inside the pool, and the decimation code and freeze bits are
  free.
* Store, adaptation side. Each row read is written back exactly WB_DELAY
  cycles later at the same address, or not at all, and its mask has no bit for
  a padding word or a word of a frozen filter (the adaptation checker asserts
  the same rule as ``wb_mask_skips_pad_and_frozen``).
* Store, control side. A pool request starts after the clear, holds its
  fields until its response and drops in the cycle after it.
* Store, pool bound. The row sequencer is replaced by the rule that the meet
  proof shows it keeps: rows are read only inside a slot and each on the
  parity of its half.
* Admission. COMMIT and issues name existing ports, and issues are at least
  two cycles apart. For the load sum the scheduler also issues only running
  ports (or in the cycle after a stop), and a block of the previous generation
  only while a change of the port is pending. The region proof makes no
  assumption about issues, and ``port_active`` and the clear are free.
* Output. A slot takes credit one cycle after it saw ``credit_ok``, and slots
  are at least ``CEC_SLOT_LEN_MIN`` cycles apart. Beats come only for reserved
  blocks, at most one a cycle. The sink's ready is free.

The bound of the pool access follows from the store alone. The request waits
G cycles before it asks for a gap, a slot of up to Lmax cycles may start in
that cycle, the gap frees every bank once in its two cycles, and the response
comes two cycles after the bank access. At full size the same sum is 512 + 86
+ 4 = 602 cycles from request to response. The store registers the request,
but the copy is valid from the second cycle of the request while the banks
are freed by a gap no earlier than G cycles after it, so a request served in
a gap is served in the same cycle as without the register. The store counts
the arrival cycle toward the gap timeout for this reason, and the copy in the
table above that leaves the arrival cycle out fails the proof. An access whose
bank is idle takes 3 cycles from request to response, and a request whose
bank was idle only in its arrival cycle waits for the next idle cycle or the
gap.

The bound is an upper bound and not shown to be reached. The longest slots
run at decimation code 0, whose row reads leave bank cycles free, and a cover
of the bound was not reached within 48 cycles at the small size. The proof
therefore neither confirms nor refutes the 600 cycles that the Interface
document (APB4) states for the whole access.

The admission proofs use the unit's own port states (``port_run``,
``port_stopping`` and whether a change is still charged twice) and the load
term that the unit computed for each configuration. They check the regions,
the running sums, the port table and the release of every port, and not the
divider, whose quotients the commit test compares with the testbench's own
admission arithmetic.

Coverage
--------

Every testbench is built with Verilator's line and branch coverage and the
cover properties of the bound checkers (``--coverage-line --coverage-user``,
no toggle coverage). ``dv/coverage/cec_cov.vlt`` turns the line and branch
points off in every file under ``dv/``, so only the RTL carries them, while the
checkers' cover properties stay. ``make test`` therefore collects the coverage
as it runs the tests, and each simulation writes its own data file, named
after its make target (``build/cov/top-commit.dat``). The C-model tests write
none. The runs outside CI (``make bringup-full``, ``make netlist-engine``)
name their file the same way, because a testbench built with coverage and
started without a file name writes ``coverage.dat`` into the working folder.

``make coverage`` uses the data of the last ``make test`` and runs it first if
its test list (``build/logs/tests.txt``) is missing. ``scripts/coverage.py``
merges the files with ``verilator_coverage --write`` into
``build/cov/merged.dat``, reads the merged file and prints the lines and
branches of every RTL module and the count of every cover point. It fails when:

* a test of the run has no result, or failed other than as a known failure
* a test that passed wrote no data, or data older than the run
* a line of a data file cannot be parsed
* a module has less than 90% of its lines or less than 90% of its branches
  covered
* an exclusion matches no coverage point
* a cover point was never hit

The data of a known failure is merged like that of a pass, because the run
failed on its listed checks alone. A top-level test that fails stops on
``$fatal`` and writes no data, so the report names it as left out.

Verilator puts a line point (page ``v_line``) on every block of procedural
statements, with the source lines that the block spans, and a branch point
(page ``v_branch``) on each arm of an ``if``, the implied ``else`` included, and
of a conditional operator. We count a source line as covered when every line
point that lists it has run, and a branch when its arm has been taken. The
points of one source line and column are summed over all instances and
parameter sets of a module, which Verilator reports under separate pages
(``cec_ram_1p__W18_D180``), and the file ``rtl/NAME.v`` gives the module NAME.
Continuous assignments and instances carry no point, so ``cec_top``,
``cec_ctrl`` and ``cec_adapt`` have nothing to count.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one line per exclusion: the module, the
line on which the excluded points start, and the reason. An exclusion removes
every line and branch point that starts on that line.

============== ====== =================================================================
Module         Line   Reason
============== ====== =================================================================
cec_ctrl_tree  23, 30 the constant function ``node_depth``, which runs only at
                      elaboration
============== ====== =================================================================

The scheduler's port queue has no exclusions. It no longer has branches for a
push into a queue that holds two blocks, because the deadline cap keeps a third
block from becoming ready while two wait (Formal proofs, Scheduler and
Limits). The
branch in which a push caps the waiting block's deadline is covered by the
rate-increase case of the scheduler testbench, and the pull's branches by its
directed pull cases.

Cover points
~~~~~~~~~~~~

The cover properties sit in one block at the end of each checker. A cover in
a generate loop would be counted once over all its copies, so every bin is
written out. The last column names the tests whose data hit the point in the
run of the results below, top-level tests by their ``+test`` name. The
scoreboard also prints its counts (blocks, drops, saturated beats, clipped and
training blocks) at the end of every test.

================== ===================== ====================================================== =========================================
Checker            Cover                 Event                                                  Hit by
================== ===================== ====================================================== =========================================
cec_afe_if_chk     c_phase_later         phase command 01 (later)                               loopcool, loopload, loopmode and 2 more
                   c_phase_earlier       phase command 11 (earlier)                             loopcool, loopdrop, loopload and 3 more
                   c_gain_up             gain command 01 (up)                                   loopcool, loopdrop, loopload and 3 more
                   c_gain_down           gain command 11 (down)                                 loopclamp, loopcool, loopdrop and 2 more
                   c_gain_to_clamp       gain step taken to the +7 clamp                        loopdrop, looptrain
                   c_compensation_clamp  clamp of the gain compensation                         loopclamp
cec_coef_store_chk c_pool_wait_clear     pool access waiting for the clear after reset          syn-unit-coef_store, unit-coef_store
                   c_pool_wait_bank      pool access waiting more than 16 cycles for its bank   backpressure, echo, freeze and 8 more
                   c_pool_wait_gap       pool access served in a forced gap                     syn-unit-coef_store, unit-coef_store
cec_ctrl_chk       c_accepted            commit accepted                                        backpressure, clip, commit and 26 more
                   c_refused_range       commit refused as RANGE                                commit
                   c_refused_align       commit refused as ALIGN                                commit
                   c_refused_pool        commit refused as POOL                                 commit
                   c_refused_overlap     commit refused as OVERLAP                              commit, disable, evalcommit and 1 more
                   c_refused_inplace     commit refused as INPLACE                              commit, retap
                   c_refused_load        commit refused as LOAD                                 commit, sweep
                   c_refused_blocking    commit refused as BLOCKING                             commit, review, sweep
                   c_refused_busy        commit refused as BUSY                                 commit, disable, review
                   c_refused_clearing    commit refused as CLEARING                             commit, reset
                   c_lock_window         commit with a LOCK window set                          commit, lockwin, looplock
cec_fb_slicer_chk  c_phase0_alone        phase 0 running 16 cycles with phase 1 empty           backpressure, clip, commit and 26 more
                   c_phase1_alone        phase 1 running 16 cycles with phase 0 empty           backpressure, clip, commit and 26 more
                   c_phases_paired       both phases running                                    backpressure, echo, freeze and 10 more
cec_invariants_chk c_hist_only           history-only job                                       backpressure, freeze, irq and 2 more
                   c_cfg_first           first slot under a new configuration of a running port commit, freeze, gear and 5 more
                   c_clip                slot of a clipped block                                clip, irq, loopclamp and 3 more
                   c_clip_train          slot of a clipped block in echo training               clip, irq, looptrain and 1 more
                   c_len_max             slot length 86                                         random, review, sweep
                   c_len_min             slot length 8                                          random, sweep
                   c_period_min          PERIOD 1024 in a slot                                  clip, echo, farend and 18 more
                   c_period_max          PERIOD 48000 in a slot                                 freeze, random, slowfast and 1 more
                   c_nec_min             16 echo taps                                           random, sweep
                   c_nec_max             256 echo taps                                          echo, random, review and 2 more
                   c_nff_min             8 equalizer taps                                       loopclamp, loopdrop, loopmode and 7 more
                   c_nff_max             48 equalizer taps                                      random, review, sweep
                   c_nfb_none            no feedback taps                                       loopclamp, loopdrop, loopmode and 7 more
                   c_nfb_max             16 feedback taps                                       random, review, sweep
                   c_decim_1             decimation code 0 (every error)                        odd, random, reset and 2 more
                   c_decim_2             decimation code 1 (every second error)                 backpressure, clip, commit and 26 more
                   c_decim_4             decimation code 2 (every fourth error)                 odd, random, reset and 1 more
                   c_decim_8             decimation code 3 (every eighth error)                 odd, random, reset and 1 more
                   c_pam_4               PAM-4                                                  echo, freeze, freezeall and 13 more
                   c_pam_8               PAM-8                                                  echo, freeze, freezeall and 5 more
                   c_pam_16              PAM-16                                                 backpressure, clip, commit and 18 more
                   c_pam_32              PAM-32                                                 echo, freeze, freezeall and 4 more
                   c_freeze_0            freeze bits 000 (fb, ff, ec)                           backpressure, commit, disable and 11 more
                   c_freeze_1            freeze bits 001 (fb, ff, ec)                           freezeall
                   c_freeze_2            freeze bits 010 (fb, ff, ec)                           clip, freezeall
                   c_freeze_3            freeze bits 011 (fb, ff, ec)                           freezeall, random
                   c_freeze_4            freeze bits 100 (fb, ff, ec)                           freezeall
                   c_freeze_5            freeze bits 101 (fb, ff, ec)                           freezeall, random
                   c_freeze_6            freeze bits 110 (fb, ff, ec)                           echo, farend, freezeall and 8 more
                   c_freeze_7            freeze bits 111 (fb, ff, ec)                           freeze, freezeall, irq and 4 more
                   c_train               echo training slot                                     clip, echo, farend and 7 more
                   c_read_and_write_back row read and write-back in one cycle                   backpressure, clip, commit and 26 more
                   c_overrun             overrun                                                backpressure, freeze, irq and 2 more
                   c_stream_stall        stream stalled with data                               backpressure, clip, echo and 19 more
                   c_reset_in_traffic    reset within 64 cycles of a slot or a beat             commit, loopcool, reset
cec_out_mon_chk    c_credit_zero         no credit for another block (credit_ok low)            backpressure, clip, commit and 27 more
                   c_farend_mark         far-end mark of a training block                       farend, irq
                   c_conv                CONV event                                             irq
                   c_loop_lock           LOCK event of the loops unit                           lockwin, looplock, unit-sched
                   c_loop_sat            SAT event of the loops unit (AGC clamp)                gainclamp, looplock, unit-sched
                   c_lock_set_clear      LOCK set and cleared in the same cycle                 unit-sched
cec_sched_chk      c_overrun_hist_job    overrun issued as a history-only job                   backpressure, freeze, irq and 3 more
                   c_forced_gap          forced pool gap                                        unit-sched
                   c_credit_wait         ready block held back by the output credits            backpressure, freeze, irq and 3 more
                   c_stop_in_flight      mode off while a slot of the port is in flight         commit, disable
                   c_pull_moves_deadline a change's pull moves a waiting block's deadline       unit-sched, in its own run (Results)
================== ===================== ====================================================== =========================================

Results
~~~~~~~

``make coverage`` after ``make test`` (seed 1), in the run of ``.ci/run``
described under Continuous integration (commit e157a69, the loaded run), gave these figures
with the exclusions above, and all 69 cover points of the table above were
hit. The data
of ``top-loopagc`` is missing, because that known failure ends on ``$fatal``.

====================== ======= ====== ======== ======
Module                 Lines   %      Branches %
====================== ======= ====== ======== ======
cec_adapt              none           none
cec_adapt_exit         18/18   100.0% 10/10    100.0%
cec_adapt_grad         11/11   100.0% 2/2      100.0%
cec_adapt_lane         11/11   100.0% 10/10    100.0%
cec_adapt_source       80/80   100.0% 64/64    100.0%
cec_afe_if             123/126 97.6%  69/70    98.6%
cec_coef_store         38/38   100.0% 40/40    100.0%
cec_ctrl               none           none
cec_ctrl_admit         none           none
cec_ctrl_admit_active  2/2     100.0% 0/0      100.0%
cec_ctrl_admit_entries 34/34   100.0% 18/18    100.0%
cec_ctrl_admit_eval    47/49   95.9%  38/38    100.0%
cec_ctrl_admit_load    11/11   100.0% 24/24    100.0%
cec_ctrl_admit_ports   21/21   100.0% 29/30    96.7%
cec_ctrl_admit_tables  0/0     100.0% 4/4      100.0%
cec_ctrl_apb           181/181 100.0% 45/46    97.8%
cec_ctrl_div           7/7     100.0% 11/12    91.7%
cec_ctrl_tree          1/1     100.0% 8/8      100.0%
cec_fb_capture         46/46   100.0% 36/36    100.0%
cec_fb_phase           167/169 98.8%  64/64    100.0%
cec_fb_slicer          1/1     100.0% 2/2      100.0%
cec_fb_state           43/43   100.0% 18/18    100.0%
cec_ff_array           20/20   100.0% 16/16    100.0%
cec_ff_lane_group      3/3     100.0% 6/6      100.0%
cec_ff_sum             51/51   100.0% 10/10    100.0%
cec_hist_store         40/40   100.0% 96/96    100.0%
cec_loops              132/132 100.0% 96/96    100.0%
cec_loops_update       133/133 100.0% 34/34    100.0%
cec_mon                none           none
cec_mon_phase          20/20   100.0% 43/44    97.7%
cec_mon_power          16/16   100.0% 20/20    100.0%
cec_mon_square         6/6     100.0% 0/0      100.0%
cec_mon_state          26/26   100.0% 38/38    100.0%
cec_out_mon            26/26   100.0% 20/20    100.0%
cec_ram_1p             1/1     100.0% 4/4      100.0%
cec_ram_2p             2/2     100.0% 4/4      100.0%
cec_row_seq            18/18   100.0% 38/38    100.0%
cec_sched              53/53   100.0% 52/52    100.0%
cec_sched_edf          32/32   100.0% 6/6      100.0%
cec_sched_port         25/25   100.0% 16/16    100.0%
cec_top                none           none
====================== ======= ====== ======== ======

Every line and branch of the scheduler is covered with no exclusion, and
``c_pull_moves_deadline`` was hit 52 times. The directed pull cases of ``make
unit-sched`` drop blocks on ports 16, 20 and 35, which covers the groups of the
history-only pick that the other tests miss.

Instrumentation cost
~~~~~~~~~~~~~~~~~~~~

The counters cost build and run time. The figures are CPU times of the
top-level testbench.

================================================== ============ =================
Testbench build (JOBS=2)                           Build CPU    ``top-smoke`` CPU
================================================== ============ =================
no coverage (``VTB_COV=``)                         2 min 05 s   18.5 s
line and branch points in the RTL, cover points    3 min 14 s   24.1 s
line and branch points also in every ``dv/`` file  3 min 45 s   43.0 s
================================================== ============ =================

The second row is the build that ``make test`` uses, and the third is the
build without ``cec_cov.vlt``.

Verilator registers every coverage point in one function, which gcc compiles
in 18 s at ``-O0`` and had not compiled after 8 minutes at ``-O1``. The
testbench builds therefore compile run-once code at ``-O0`` (``OPT_SLOW``) and
the rest at ``VTB_OPT``. At ``-O2`` the top-level build takes 616 s of CPU
against 225 s at ``-O1`` and runs top-random only 5% faster (158 s against
166 s), so the tests stay at ``-O1``.

Gate-level runs
---------------

The synthesized netlist runs the smoke test in Verilator, one unit at a time
in the RTL top (``make netlist-smoke``), and the whole engine's netlist runs a
reset check from X in Icarus (``make netlist-xcheck``), both outside CI. The
physical design document describes how the netlist and the cell models are put
together and gives the results (Gate-level simulation). The reset check is our
own testbench, ``dv/netlist/cec_netlist_xcheck_tb.v``. It checks the engine's
valid, ready and error outputs in every cycle from the first after a reset of
one edge to cycle 700, across the pool clear, and a few register reads against
values of the register map.

To show that the reset check can fail, ``make netlist-xcheck-fault`` runs it on
a copy of the netlist in ``build/netlist-x/fault`` with a deliberate test bug.
The flop that drives ``m_axis_tvalid`` takes its own output as D, so it is
never reset and keeps the X it starts with. The target passes only if the check
fails and names ``m_axis_tvalid``, and the faulty copy is made in the build
folder only.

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
and the AFE's gain position since the enable, with the hold of six blocks
counted over dropped blocks too, against TUSER bit 4. The residual echo of the
loop tests is the plant's echo, scaled by the compensation, minus the model's
echo estimate. The figure with sample rounding uses the compensated bus sample
minus the plant's far-end and noise part instead. With ``+afe_from_model`` the
plant ignores the command lines and takes the model's commands, which runs a
loop test's stimulus against the model alone. Such a run always fails.

The engine's z is not visible at the ports, so every residual echo figure
comes from the bit-exact model's z and holds for the engine only because every
output beat of the run matched the model (Measured figures).
