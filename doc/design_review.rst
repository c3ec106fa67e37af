Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show.
Cases DR-1 to DR-9 come from that review and R-1 to R-6 from a second reading
of the plan. The review of the timing and gain loops specification gave L-1 to
L-12, the change of the timing detector and the drop count gave L-13 to L-16,
a review of that change gave L-17 to L-19, and the full-length data-mode runs
gave L-20 to L-24. A review of the phase window and of a level step
proposed for the bring-up gave L-25 to L-32, and the closed-loop runs of the
level step and of a clipping burst gave L-33. The search for the cause of the
residual-echo miss of the full-length bring-up gave L-34. The move of the
scheduler's block counters into a table and the feedback-state read requested
a cycle ahead were reviewed against the RTL in the same way, which gave A-1
and A-2, where no fault was found. The deadline cap of a waiting block after a
rate increase (Interface, Overruns) was reviewed against the documents and the
RTL, which gave C-1 to C-7. The deadline rule under a pending change, that is
the charged PERIOD of the period read and the pull of waiting blocks when a
change is accepted, was reviewed in the same way, which gave C-8 to C-13 and
brought C-1 to C-5 and C-7 up to date. Each row gives the failing case, its
severity, the fix now in the design or the reason for none, and the test or
run that covers it. A fix marked open is named but not yet made.

The targets named in the table run in ``make test``, apart from ``make
lint``, which CI runs on its own, and these, which run outside CI: ``make
echo-rtl``, ``make loop-run``, ``make loop-window``, ``make top-bringuppam``,
``make top-bringupgain``, the full-length ``make bringup-full``, ``make
longrun-full`` and ``make loopstep-full``, and ``make bringup-seeds``. A run
of ``loop_run`` with its own options is named as such and is not a make
target. A case of ``make loop-run`` fails only when the phase leaves the
plant's range. The window lists and the silent list check their own figures
as well, and every other figure that a row takes from ``loop_run`` is read
from its output.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A decimation-1 slot read row c at slot cycle 2c, so after a 14-cycle
       slot with an 11-cycle write-back, row 1 was read at cycle 16 while row 5
       of the previous slot was written into the same banks.
     - high
     - At decimation 1, rows 2j and 2j+1 are read at slot cycles 4j and 4j+1,
       and the adaptation holds the second row. Every row is read on its own
       parity and written back an odd 13 cycles later.
     - bank checker in ``make unit-coef_store`` with mixed decimations back to
       back; the same checker bound in every top-level test, among them
       ``make top-random``, whose rounds run decimation codes 0 to 3 side by
       side
   * - DR-2
     - An overrun's history-only job appended block k at cycles 100 and 101
       while block k+1 of the same port could issue at 102 and read stale
       history, and a pick made before the drop could issue block k as well.
     - high
     - The issue stage alone decides issue or drop, re-checking in the issue
       cycle, and a history-only job puts its port in cool-down until its
       writes have landed.
     - ``make top-backpressure`` (overruns forced by the sink, then bit-exact
       recovery); overrun path of ``make unit-sched``
   * - DR-3
     - The canceller sits after the equalizer, so with the equalizer cursor at
       tap 4 an 80-tap canceller left lags 80 to 83 uncancelled.
     - medium
     - Software freezes the equalizer and the feedback filter for echo
       training (MODE freeze bits), at a unit cursor or at the taps that
       equalizer acquisition left. The bring-up sets Nec to at least the echo
       span plus Nff - 1 (datapath document, Bring-up).
     - ``make echo-default`` (both C models, 80 echo taps on paths up to 80
       symbols with the equalizer frozen at a unit cursor at f(0), at least
       60 dB by 60,000 symbols); ``make top-echo`` (the same setting on the
       RTL for 10,000 symbols, bit-exact, with no figure checked) and ``make
       echo-rtl`` (60,000 symbols, at least 60 dB on every port); ``make
       top-bringup`` (104 echo taps for echo paths of 80 symbols and
       Nff = 24, in data mode)
   * - DR-4
     - Committing (80, 22, 8) over (80, 24, 8) at the same base made b1 and b2
       read the old f22 and f23.
     - high
     - A tap-length change of a running port must move to a region that does
       not overlap the current one (refused as INPLACE), and the first slot
       under a new configuration applies no gradient.
     - ``make top-commit`` (INPLACE refusal); ``make top-retap`` (length and
       base change under full traffic, then an in-place change refused)
   * - DR-5
     - One forced two-cycle gap per pending pool access let a region load of 80
       words take 552 cycles in every 512 at 89.8% load.
     - high
     - A pool access is served in the first idle cycle of its bank, and a
       forced gap comes at most once in 512 cycles, which admission reserves.
     - gap phase of ``make unit-coef_store``; gap-spacing assertion of the
       scheduler checker; ``make top-retap`` (pool writes under full load, every
       wait within 600 cycles, no overrun)
   * - DR-6
     - The AGC and the timing loop ran during echo training and changed the
       echo path being learned.
     - high
     - Both loops and the digital gain are held in echo training and no AFE
       command is sent. A clipped block and a far-end block (a jump of the
       residual power) give no gradient and set CLIP or FAREND.
     - ``make top-bringup`` (echo training to 60 dB on four ports with PLL_ON
       and AGC_ON set); ``make top-looptrain`` (a raw level that asks for a
       gain step in every training block and a clip burst, no command in
       training);
       ``make top-loopmode`` (training blocks leave the loop state alone);
       clip marking: ``make top-clip``; far-end marking: ``make top-farend``
   * - DR-7
     - Mode off at cycle 2 and mode on with the same base at cycle 6 let the
       old slot append history and free the region while the port ran again.
     - high
     - After mode off the port is stopping, and every commit to it is BUSY,
       until its issued slot has left the feedback unit and the port's
       cool-down has ended, so the loop and monitor state of that block are
       written too. Only then are its load and regions released.
     - ``make top-disable`` (mode off mid-block, BUSY re-enable, another
       port's overlapping commit refused until release)
   * - DR-8
     - Five 1.5 Mbaud ports with L = 86, two short ones and a 32 kbaud port with
       L = 86 summed to 89.8% yet missed deadlines behind the long slot.
     - high
     - Admission also requires U + (Lmax + 12) / (8 Tmin) + 2/512 at or below
       100%, where the 12 cycles run from a block's last strobe to the first
       slot that can take it. The EDF pick samples the queues PICK_LEAD = 6
       cycles before the slot boundary, and the issue decision re-checks it.
     - boundary simulation of ``make unit-sched`` (random admitted sets and
       three sets at the limit, two of them exactly, with the slow slot
       started just before a burst of fast blocks, no miss; the refused set
       misses);
       ``make top-commit`` (BLOCKING refusal); ``make top-slowfast`` (a 32 kbaud
       port with R = 43 among 45 ports at 1.5 Mbaud, where one more fast port
       would be refused, no overrun and no late block)
   * - DR-9
     - A (48, 48, 16) port reserves 192 words for 112 taps.
     - medium
     - No change. The region size is a stated formula and admission refuses a
       region that does not fit.
     - ``make top-commit`` (POOL refusal and the exact boundary accepted)
   * - R-1
     - An AFE gain step in data mode scales the receive samples but not the
       echo estimate, so the residual echo returns.
     - high
     - Rule for the loops unit: from the first symbol at a new AFE gain the
       receive path scales samples back to the training gain, and AFE steps
       are chosen from the raw sample level.
     - ``make top-loopagc`` (AFE steps down on one port and up on the other
       after training, every beat bit-exact; the residual echo after the steps
       is within 1 dB of before them on the first port and 1.28 dB above it on
       the second at seed 1, a known issue)
   * - R-2
     - Block k+1 could read the gain before the loops unit had written block
       k's update, so a port's output depended on the other ports' load.
     - high
     - Cool-down lasts until every write of block k has landed, including the
       loops' and monitors' writes once they exist.
     - ``make top-loopcool`` (the same port input in a quiet engine and among
       31 busy ports with sink stalls gives the same beats and commands);
       ``a_write_before_post`` of the loops checker and the monitors' latency
       check in every top-level test
   * - R-3
     - A port whose symbols stop while a change is pending could never be
       switched off, because the second commit was always BUSY.
     - high
     - A mode-off commit is accepted unless the port is already stopping, and
       it cancels the pending change.
     - ``make top-review``
   * - R-4
     - After a freeze commit software could not tell when the last slot under
       the old configuration had written back.
     - medium
     - PORT_STATUS.PENDING clears only when the first block under the new
       configuration issues, after every older slot has written back.
     - ``make top-freeze`` (a running port frozen while its old slot waits,
       PENDING set past that slot's write-back and clear with the first frozen
       block, then the region rewritten over APB and every later block
       bit-exact)
   * - R-5
     - With 48-cycle TDM frames a 1.5 Mbaud block takes 480 or 528 cycles, so
       dropping a block when the next is ready dropped it before its deadline.
     - medium
     - A block is dropped only at its own deadline, and the next block waits
       behind it. The next block brings that deadline forward only after a
       rate increase (Interface, Overruns), never at an unchanged PERIOD.
     - ``make unit-sched`` (ready events only in each port's TDM slot of
       48-cycle frames; drops checked against the deadline)
   * - R-6
     - A change from L = 86 to L = 44 freed the old slot length for admission
       while old blocks still had to run.
     - high
     - While a change is pending the port is charged the longer slot length
       and the shorter period of its two configurations, and the load of that
       pair (C-11).
     - ``make top-review``
   * - L-1
     - The loops set CEC_POST_LAT = 12, but the monitors' block-end write lands
       13 cycles after ``fbs_done_valid``. At ``post_done_valid`` the
       monitor state is not yet written, so the monitors' assertion that their
       write comes first fails on every block. A scheduler that issued the
       port's next slot in the ``post_done_valid`` cycle would read the old
       word, and the far-end test of block k+1 would use block k-1's
       average, depending on load. No run failed only because the present
       scheduler issues at least three cycles after ``post_done_valid``.
     - high
     - Fixed: CEC_POST_LAT = 14, one cycle after the last write, so that a
       read in the ``post_done_valid`` cycle sees it, and the monitors' text
       and check ask for 14. Open: the cool-down of the scheduler's boundary
       simulation ends 35 cycles after the slot and leaves out this delay.
     - ``a_write_before_post`` and ``a_post_delay`` of the loops checker in
       every top-level test; the post-done delay in ``make unit-loops``; the
       monitors' latency check (strict form) and ``make top-loopcool``
   * - L-2
     - A port is enabled while the sink stalls, so block 0 is dropped and
       block 1 issues with FILL = 1. The loops start afresh only at FILL = 0,
       so block 1 takes g, I, A, the counts and n of the previous run from the
       loop state RAM. With a stale n of -3 the loops still ask for a step up
       when the interface is at +7. The AFE takes it, the interface clamps n,
       and the compensation is one step off from then on (residual echo at
       16% of the echo).
     - high
     - Fixed: the history-only job of block 0 sets a per-port restart bit in
       the loops unit, and the port's next normal slot starts afresh from the
       initial state and clears it.
     - ``make unit-loops`` (re-enables with block 0 dropped, state and
       commands against the reference); ``make top-loopdrop``
       (enable under a stalled sink with a stale loop state);
       ``a_gain_clamp`` of the AFE interface checker sees only the clamp case
   * - L-3
     - AFE_GAIN_ON, RAW_LOW = 8, RAW_HIGH = 12 and a raw peak of 25000
       (P = 12). Block k steps down, and blocks k+1 and k+2, sampled at the old
       gain, step down as well, so the AFE drops 4.5 dB for one overload. At
       n = -3 the peak reads 7, three steps up follow, and the gain swings
       by three steps with a period of ten blocks (worked block by block).
     - medium
     - Fixed: a block makes no gain command when block SEQ - 1 or SEQ - 2
       made one, from the SEQ of the last gain command kept in the loop state
       with a valid bit. The same case then settles after one step.
     - ``make unit-loops`` (held-off steps against the reference);
       ``a_gain_spacing`` of the AFE interface checker in every top-level
       test; ``make top-loopagc`` (gain steps of a port at least three blocks
       apart)
   * - L-4
     - A signal that peaks at 1.1 of full scale at the enable gain clips the
       raw samples, and the AFE gain loop steps down until the raw peak is
       below RAW_HIGH (n = -2 or lower). The compensation scales the samples
       back to the enable gain and clamps r_comp at full scale in every block, but CLIP is taken from the raw sample, so the blocks are
       not marked. Their gradients are applied and the loops update from them,
       while the same signal at n = 0 would have been marked and skipped.
     - medium
     - Fixed: a compensation clamp marks the block clipped exactly as a
       full-scale bus sample does (ready event, CLIP flag, TUSER bit 4, no
       gradient, no loop update) and still raises the saturation event.
     - ``a_clamp_clips`` of the AFE interface checker, bound in every
       top-level test; ``make top-loopclamp`` (a signal at 1.5 of full scale,
       clamped blocks carry TUSER bit 4 and set CLIP and SAT)
   * - L-5
     - The data-mode AGC has raised g to 1024, and the port is committed to
       echo training for a retrain with AGC_ON still set. Training blocks use
       g(k) = 1024, and with d = 0 the error is g z, so every echo gradient is
       four times that at GAIN = 256, for which the steps and the 60 dB target
       were set.
     - medium
     - Fixed: training blocks use GAIN, and the loop state keeps the AGC's g
       for the next data-mode block.
     - ``make unit-loops`` (training blocks against the reference);
       ``a_train_gain`` of the loops checker in every top-level test;
       ``make top-loopmode`` (training soft values computed with GAIN)
   * - L-6
     - The AFE gain loop has stepped down twice on a trained port. The port is
       stopped and enabled again in data mode on its kept coefficients. n
       restarts at 0, the samples reach the filters 3 dB below the trained
       level, and the residual echo rises to 29% of the echo. The interface
       text said the restart does no harm, and AFE_GAIN can be ahead of the
       AFE by two discarded commands.
     - medium
     - Interface text now says that the AFE's gain and phase at the enable are
       the new reference, that the status words count requests, and that a
       port whose AFE gain or phase has moved is trained again. The AFE_STATE
       status word shows the interface's own n and the commands still
       pending, keeps both from a stop to the next enable and reads zero from
       that enable on, so software can tell how far AFE_GAIN and PHASE_POS
       are ahead of the AFE before it enables the port again.
     - ``make top-loopdrop`` (stop after the loops moved n and the phase, then
       re-enable); ``make top-afestate`` (AFE_STATE of four ports against
       the model under traffic, with reads aimed at the strobes that carry
       commands and at the loop state writes, a stop with a command pending
       and the enable after it, and a reset in mid-traffic); ``make
       unit-afe_if`` (a read in every cycle against the testbench's own
       model of the interface, including reads that meet a request, an
       eighth symbol, a stop and an enable); ``a_stat_word`` of the AFE
       interface checker in every top-level test. The residual echo after
       such a restart is not measured
   * - L-7
     - Block k in data mode asks for a later phase, and a commit to echo
       training takes effect from block k+1. The command rides with symbol
       8(k+2)+7 and the AFE samples later from block k+3, a training block,
       although DR-6 says no command is sent in training.
     - low
     - Interface text now says that the commands of the last two data-mode
       blocks can land in the first three training blocks. DR-6 covers
       commands made by training blocks.
     - ``make top-loopmode`` (data to training and back with the loops on,
       every command checked against the model). The change to training is
       committed just after a data block that made a command, and the AFE
       must take that command with symbol 8(k+2)+7 in a training block and
       move its phase or gain from block k+3.
   * - L-8
     - A port trained to 60 dB enters data mode eight phase steps late, as in
       the acquisition test. The timing loop moves the sampling instant by
       T/8, each sampled echo tap changes by up to pi/8 of the echo path, and
       the residual echo can rise to about 8 dB below the echo until the
       data-mode adaptation follows. With the echo filter frozen it stays
       there. R-1 covered the gain step only.
     - high
     - Fixed by the bring-up of the datapath document: the equalizer learns
       at the AFE's phase with the timing loop off, the canceller trains
       through it, and the lock of data mode is that phase, so no phase step
       comes between training and data mode. Predicted residual echo in data
       mode 40 to 50 dB below the echo at PAM-4 and PAM-16, set mostly by the
       dither of the timing loop between two phase steps, which the canceller
       follows at its data-mode step.
     - ``make top-bringup`` measures the residual echo in data mode on the RTL
       after the bring-up (50.9 to 60.6 dB below the echo on four ports) and
       ``make top-longrun`` on one port (43.4 dB); ``make loop-run`` (double
       model, five loops). At full length ``make bringup-full`` measured 37.62
       to 50.91 dB, under 40 dB on the two ports that made phase commands in
       data mode (open, listed in the README), and ``make bringup-seeds`` on
       commit ff8d066 40.31 to 62.50 dB at seeds 1 to 4
   * - L-9
     - PLL_ON, THRESH = 31 and a port that samples late long enough for A to
       saturate at -2^31. Then A1 <= -2^31 gives an earlier command and
       A' = 0, although the text implied that THRESH = 31 stops the commands.
     - low
     - Text now says that only PLL_ON turns the phase commands off.
     - directed case in ``make unit-loops`` (A driven to -2^31 at
       THRESH = 31, no later command and then an earlier one)
   * - L-10
     - A 1.5 Mbaud block issued one cycle before its deadline in an 86-cycle
       slot makes its request 131 cycles after the slot starts, not within
       about 100, and the TDM phasing brings the slot of symbol 8(k+2)+7 up to
       47 cycles early. The margin is still over 300 cycles.
     - low
     - Text now gives the budget (more than 460 cycles after the deadline at
       the shortest block period) and names the checker.
     - ``a_cmd_req_in_time`` and ``a_cmd_delivered`` of the AFE interface
       checker in every top-level test, ``make top-slowfast`` and ``make
       top-retap`` among them. No test measures the request latency itself.
   * - L-11
     - With the compensation in front of the filters, correcting g by the step
       ratio after an AFE gain step moves the slicer levels by that ratio, and
       outer PAM-32 levels are decided wrongly until the AGC pulls g back.
     - decision
     - g is not changed by an AFE gain step. The compensation alone keeps the
       level at the filters and the slicer.
     - ``make top-loopagc`` (every beat bit-exact across the AFE steps with
       the model, which keeps g)
   * - L-12
     - PAM-4 with AGC_ON and g at half the gain that the signal needs. The
       levels reach the slicer at +-0.5 and +-1.5, all are decided as +-1, and
       the decision-directed sum of ``256 |q(s)| - |soft(s)|`` averages zero, so
       the AGC stays at half the gain and half the symbols are decided wrongly.
     - high
     - Fixed: the AGC compares ``|soft(s)|`` with the constellation's mean level
       2^(P+9) in Q7.8 in place of ``256 |q(s)|``.
     - ``make unit-loops`` (AGC sums for PAM-4 to PAM-32 against the
       reference); ``make top-loopagc`` (AGC from 6 dB low and 6 dB high)
   * - L-13
     - A port drops 16 blocks in a row after block k. Block k+17 has SEQ
       k+1 mod 16, the loop state's last SEQ (k) matches SEQ - 1, and the
       detector uses soft(7) and q(7) of block k, 17 blocks old, as symbol -1.
       A gain command of block k likewise holds off blocks k+17 and k+18.
     - medium
     - Fixed: every history-only job raises a per-port drop count (two bits,
       saturating at 3) beside the restart bits, and the next normal slot takes
       and clears it. Symbol -1 is used only with a count of 0 and the
       hold-off only with a count below 2. The last SEQ field left the loop
       state.
     - ``make model-test`` (runs of 1 to 33 drops); ``make unit-loops``
       (random runs of 16 to 20 drops against the reference); ``make
       top-loopdrop`` (a single dropped block 0)
   * - L-14
     - Data mode with the feedback filter adapting. The Mueller-Muller
       detector on the soft value has its zero at c(1) - b1 = c(-1), and b1
       follows c(1), so the detector loses its slope. On g z, or on the slicer
       input with b1 added back, the double model with a unit-cursor equalizer
       ran to the end of the phase range on four of five test loops, and with
       adapting precursor taps those detectors have no lock (the taps null
       c(-1) and the detector chases c(1) = 0).
     - high
     - Fixed: the detector correlates the slicer error of symbol s-1 with
       q(s), so its zero is c(-1) = 0 and no feedback tap enters. MODE.REF and
       MODE.HOLD hold the cursor and, with PLL_ON, the precursor taps in data
       mode, which leaves one lock. The bring-up learns those taps with the
       timing loop off.
     - ``make loop-run`` (lock over 20,480 blocks and return after steps of
       four phase steps, 45 cases per step); ``make model-test``;
       ``make top-loopphase`` (acquisition with a precursor equalizer);
       ``make top-bringup``, ``make top-longrun`` and ``make top-loopstep``
       (lock in data mode after the bring-up)
   * - L-15
     - Equalizer acquisition in data mode with the AGC on and every equalizer
       tap adapting. The equalizer and g trade gain along a line of equal
       MSE, and in the double model g ran down to its floor of 1 while the
       taps grew past 4.
     - high
     - Fixed: HOLD keeps the cursor f(REF) in every data-mode block, so g
       alone sets the gain.
     - ``make model-test`` (held taps); ``make loop-run``
   * - L-16
     - Data mode at PAM-16 on the 2 km loop, where g is near 77,000 (300 in
       real terms): the slicer error is g/256 times the error at z, so the
       canceller's loop gain is 300 times that of training at the same step, and the canceller diverged in
       every PAM-16 and PAM-32 run of the double model.
     - high
     - Bring-up rule: the data-mode echo step is 7 + round(log2(g / 256)).
       The hardware is unchanged.
     - ``make loop-run``; no RTL test uses data mode at these gains with the
       canceller adapting
   * - L-17
     - PAM-32 on the 2 km loop with the bring-up settings (GAIN 112,058 from
       its estimate, cursor 2^22). With 8 feedback taps the AGC reaches the
       clamp of g, 2^18 - 1, by the end of step 1 and stays within 1.5% of it
       in data mode. After a far-end step of -3 dB, g reads the clamp at every
       trace point from block 4,096 on and at the end of the run, with 0, 8
       and 16 feedback taps, so the slicer input stays about 3 dB below the
       levels. An AFE gain step cannot help, because the
       receive samples are scaled back to the gain at enable. At PAM-16 on
       the same loop g sits near 133,000, not the 77,000 given under L-16.
     - medium
     - Bring-up rule: step 1 writes f(REF) = 2^23 - 1 and halves GAIN when
       the estimate of GAIN with the unit cursor exceeds 2^16. The 2 km loop
       at PAM-32 then needs at most 142,470, 5.3 dB under the clamp, and z,
       the echo estimate, the echo taps and the equalizer taps stay 5.6 dB or
       more inside their formats. The hardware is unchanged. The interface
       document states the rule (Bring-up), and the testbench's bring-up
       follows it.
     - ``make loop-run LOOP_LIST=gain`` (every loop and PAM order at both
       cursors, and PAM-16 on the 1,200 m loop through a receive path 10 dB
       quiet, double model). ``make top-bringup``, ``make top-longrun``,
       ``make top-loopstep`` and their full-length targets check g and CLAMP
       in every block and LOCK_STATUS.CLAMP and SAT at the end, with the unit
       cursor on their loops. ``make top-bringupgain`` runs the larger cursor
       on the RTL, bit-exact against the model, with the quiet path above,
       because every loop and PAM order that needs the rule at the plant's
       own level makes decision errors. It fails (known issue), because echo
       training ends at 61 dB over APB short of the 63 dB that ends step 2,
       so no RTL test runs the larger cursor in data mode.
   * - L-18
     - The step figures of ``make loop-run`` judge recovery by the MSE of the
       soft value against the port's own decision, and that MSE can fall when
       the decisions go wrong. In the L-17 case the -3 dB step lowers the MSE
       from about 0.6 to 0.33 level² while g is pinned at its clamp, and
       ``loop_run`` reports the MSE within 1 dB from block 0, a pass.
     - medium
     - Fixed in the harness. ``loop_run`` counts the data-mode decisions
       against the far-end symbols, and the datapath figures now cover only
       the cases without decision errors (PAM-4 on all five loops, PAM-16 on
       the 300 m and 1,200 m loops).
     - ``make loop-run``
   * - L-19
     - The datapath text says the PAM-32 lock was shown on the 300 m, 1,200 m
       and 6 km loops, and calls the decisions poor where step 1 ends with an
       MSE of 0.2 to 0.6 level². With 0 and 16 feedback taps step 1 ends at
       0.40 level² on the 1,200 m loop and 0.20 to 0.24 on the 6 km loop,
       inside that range, and data mode stays at 0.27 to 0.39. For Gaussian
       errors 0.37 level² predicts about one wrong decision in ten.
     - low
     - Open. The datapath document (Data-mode figures) now states that PAM-32
       makes decision errors on every test loop, and the known issues list
       it. The 300 m loop makes them too in ``make top-bringuppam`` and in the
       double model, so no setting with right PAM-32 decisions is known.
     - ``loop_run`` on the five loops at ``--pam=3``, ``--nfb=0`` and 16,
       ``--step-phase=4`` (double model); ``make top-bringuppam`` (PAM-32 on
       the 300 m loop in data mode with the loops closed, outside CI, a known
       failure)
   * - L-20
     - Steady data mode at PAM-4 on the 1,200 m loop with 8 feedback taps for
       20,480 blocks. The lock lies about half way between two AFE phase steps
       (PHASE_POS means 0.00 to 1.00), so the detector's mean pushes the loop
       off whichever step it is on, and a command that took the whole
       threshold out of A let it step back after the same build-up. The RTL
       sent 45 phase commands against the 41 that one per 500 blocks allows.
       THRESH = 12 halves the commands but slows the return from a phase step
       of four to 1,792 blocks at PAM-4 and 1,536 at PAM-16 (``loop_run
       --thresh=12``).
     - medium
     - Fixed: a command takes 2^(THRESH-1) out of A, so a step back needs 1.5
       times the threshold and a further step the same way half of it. In
       ``make loop-run`` steady data mode sends 2 to 22 commands per 20,480
       blocks at PAM-4 (2 to 38 before). Of the 42 phase-step cases that the
       figures cover, the phase came back sooner in 25 and later in 4, and
       the MSE sooner in 16 and later in 8, all within the datapath figures
       except the 6 km case of L-24. The longer stays on each step raise the
       spread of the 4,096-block MSE means, up to 3.1 dB on the 3.5 km loop.
     - ``make model-test`` (hysteresis case worked by hand); ``make
       unit-loops``; ``make loop-run``; ``make longrun-full`` (30 phase
       commands in 20,480 data blocks, 41 allowed, where 45 were made before)
   * - L-21
     - The acquisition settings of ``make top-loopphase`` (KP 3, THRESH 8)
       with the hysteresis of L-20. After a command A keeps half the
       threshold, so once the loop sits on an exact lock, noise needs only
       half the threshold to step it past the lock and again half to step it
       a second step away. Run for 1,024 blocks (``+loop_blocks=1024``), port
       0 left the band of one step and was back within it only from block
       842, and in a bit-exact C run of the same settings (a harness that is
       not part of the project) the phase wandered two steps from the lock at
       an SNR of 25 and 30 dB, where it stayed within one step before.
       In the linear model of the acquisition the loop also passes the lock,
       by up to five steps, once the detector gain exceeds 175.
     - low
     - Accepted for the data-mode settings of the bring-up, whose loop gain is
       16 times lower: there the phase stayed on two adjacent steps in every
       ``make loop-run`` case that the figures cover, and on the 1,200 m loop
       at an SNR of 20 dB, where it reached two steps before. A hysteresis
       that keeps the direction of the last command and asks 1.5 times the
       threshold only to reverse would avoid it, but in ``loop_run`` it
       slowed the return from a PAM-16 phase step to 1,024 blocks against
       768.
     - ``make top-loopphase`` (256 blocks); not covered over longer runs
   * - L-22
     - ``make top-loopphase`` compared the AFE's phase at the end of the run
       with PHASE_POS of the last block. A command travels with the last
       symbol of the block two on, so a command of one of the last blocks
       had not reached the AFE when the traffic stopped, and the check failed
       (AFE moved 8 steps, PHASE_POS 9).
     - low
     - Fixed in the test: the commands of blocks whose carrying symbol was not
       yet sent are taken off PHASE_POS before the comparison.
     - ``make top-loopphase``
   * - L-23
     - A far-end rise of 3 dB on the 300 m loop at PAM-4, where echo and far
       end peak at 0.9 of full scale. About 6% of the blocks clip, and the MSE
       stays 1.6 dB above its level before the step (``make loop-run``, last
       10,240 blocks) and 1.58 dB in ``make loopstep-full`` (2.63 dB before
       the hysteresis of L-20). AFE_GAIN_ON in
       step 3 steps the AFE down twice, but the compensation scales the
       samples back to the gain at enable, where they clamp at full scale and
       mark the block CLIP as before (1,244 clipped blocks against 1,240 with
       ``loop_run --afe-gain=0,15``).
     - medium
     - Fixed for the clipping by step 0 of the bring-up (interface document,
       Bring-up). With both ends on, the AFE steps down while a block's raw
       peak reaches 0.6875 of full scale, until 256 blocks pass without a gain
       command, and the port is then enabled again, so the lower gain becomes
       the reference of the compensation. The hardware is unchanged. In the
       double model no block clips after the rise, and the MSE of the last
       10,240 blocks ends 0.6 to 0.9 dB above its level before (1.5 to 1.7 dB
       without step 0).
     - ``make loop-run LOOP_LIST=level`` (double model); ``make
       loopstep-full`` (no block clipped after the step; its MSE figures are
       in the verification document, Measured figures); ``make top-loopstep``
   * - L-24
     - The step figures of ``make loop-run`` on the 6 km and 3.5 km loops
       depend on the seed. On the 6 km loop at PAM-4 the detector has a second
       zero four to five steps late, and a phase step of four late did not
       come back in 3 of 6 seeds, with or without the hysteresis. A drop of
       3 dB met the 1,536-block MSE figure on the 3.5 km and 6 km loops in 10
       of 24 runs (12 of 24 before the hysteresis), because their steady
       4,096-block MSE means vary by up to 3.1 dB.
     - medium
     - Open. The datapath figures name these cases as not met. The capture
       range of the detector on long loops and an MSE measure that allows
       for the steady spread are not worked out.
     - ``loop_run`` with ``--seed=1`` to 6 on ``loop_g06_long.txt``
       (``--step-phase=4``) and seeds 1 to 4 on ``loop_g05_long.txt`` and
       ``loop_g06_long.txt`` (``--step-db=-3``), double model
   * - L-25
     - The phase window is specified in the documents and in ``cec_defs.vh``,
       but the RTL does not have it yet. The wider defines make ``make lint``
       fail on five Verilator warnings that the previous state did not give.
       In ``cec_ctrl_apb.v`` the shadow reset word has 194 bits for 216, the
       flag enables 5 for 6 and the IRQ_ENABLE read 6 for 7, and in
       ``cec_loops.v`` loop state bits 161 and 162 are neither driven nor
       used. LOCK at 0x2C answers with PSLVERR as an unmapped address,
       LOCK_STATUS reads zero, and the register header has neither.
     - high
     - The window's RTL (shadow register, loops, flag, interrupt bit and
       status word), both C models and the register header land together
       with the defines.
     - ``make lint``; ``make regs-test``; ``make top-commit`` (LOCK read,
       written and carried in the descriptor); ``make top-lockwin`` and
       ``make top-looplock``
   * - L-26
     - A port ran with CENTER = 6 and WINDOW = 2 and is brought up again
       with the same LOCK, which the bring-up never writes. The phase
       position restarts at zero at the enable, where the bring-up puts the
       lock, so d = -6. Every earlier command is refused up to position 4
       and every later one is sent below position 8. With the lock half a step early of
       position 0 (m = -Kd/2, rnd(-47, 4) = -3 a block at Kd = 95), the loop
       stays half a step late and refuses an earlier command about every
       340 blocks, each setting LOCK. A later step of the normal dither is
       sent and can never be taken back, so noise only moves the phase
       further from the lock. A window committed while the position lies
       outside it acts in the same way.
     - medium
     - The interface states that CENTER counts in the phase position of the
       current run, which restarts at every enable, so software commits an
       enable with LOCK = 0 and sets LOCK in data mode from PHASE_POS of the
       new run. Control does not refuse an enable with WINDOW set, so the
       rule is software's.
     - ``make unit-loops`` (a run started with CENTER = 6 and WINDOW = 2
       from position 0, so d = -6: earlier commands refused with LOCK up to
       position 4, later ones sent up to position 8, every block also
       through the loop part of the bit-exact model, and the same blocks
       with WINDOW = 0 sending the earlier commands); ``make top-relock``
       (ports stopped after acquiring six steps later and enabled again with
       their old LOCK, every beat against the model: the port whose AFE then
       samples three steps late refuses earlier commands in 152 of 160
       blocks and its AFE takes none, the port three steps early takes four
       later commands, one past its lock, and refuses the earlier command
       back in 89 of 160 blocks, and a port enabled with LOCK = 0 comes back
       to its lock with no refusal, seed 1)
   * - L-27
     - KP = 4, KI = 11, THRESH = 11, WINDOW = 2 and CENTER = 0, worked with a
       linear detector (Kd = 95) and the three-block command delay. The
       lock runs 20 steps late for 4,000 blocks, the runaway that the
       window is there to stop. The loop halts at position 2, where
       m = 1,710 and rnd(1,710, 11) = 1, so I climbs to 4,000 while A loses
       only H at each refusal. The lock then returns to 0. At position 2,
       m = -190 and rnd(-190, 11) = 0, so I never falls, A grows by 2,964 a
       block, and every block refuses a later command until the port is
       stopped. The text's claim that A never winds up holds only at
       KI = 31, where the same case is back at position 0 by block 4,446.
     - low
     - A refused later command stores I' = min(I1, 0) and a refused earlier
       one I' = max(I1, 0), where I1 = sat(I + rnd(m, KI), 32) is the value
       that A1 still adds, so the integrator never pushes past the edge. The
       same case is then back at 0 by block 4,722 with no refusal after the
       lock returns. After that it steps between 0 and 1, one command every
       1,029 blocks, because rnd(m, 11) is zero within ten steps of the lock
       and keeps the I = 3 left by the last refusal. The same run without a
       window ends stepping between 2 and 3, so this comes from KI and not
       from the window. Holding I only in the refusing blocks is not enough
       (I still reached 898 and the loop stayed at the edge).
     - ``make model-test`` (a refused later command with I1 positive and
       negative, a refused earlier one with I1 negative and positive, and sent
       commands, in both models); ``make unit-loops`` (the same cases against
       the model). The worked case was run on both models with the linear
       detector in a harness outside the project, because ``loop_run`` has no
       KI option.
   * - L-28
     - The interface suggests a WINDOW of a few steps, while the data-mode
       figures ask the loop to follow a phase step of four. With WINDOW = 3
       and CENTER at the lock, a step of four late stops the loop at
       CENTER - 3, one step late of the new lock. There m is about -Kd and
       rnd(-95, 4) = -6 a block, so an earlier command is refused
       and LOCK set about every 170 blocks (1.4 ms at 1 Mbaud) on a line that
       has not lost its lock.
     - low
     - The interface gives the figure: WINDOW at least 5 (the step of four
       plus one step of dither) wherever the data-mode phase figures must
       hold.
     - ``make loop-run LOOP_LIST=window5`` (double model, seed 1): with
       WINDOW = 5 a step of four late or early on the five loops with 0, 8
       and 16 feedback taps met both phase-step figures in all 30 cases with
       the bring-up's AGC step rule, with no refusal in data mode before or
       after the step. At seeds 4 to 6 the 6 km loop without feedback taps
       still runs away after a step late without a window (``make
       loop-window``). ``make loop-window`` runs
       WINDOW = 3, where the refusals are intended
   * - L-29
     - The level step proposed ahead of step 1 runs data mode with every
       filter frozen, AFE_GAIN_ON, RAW_LOW = 0 and RAW_HIGH = 11, and moves on
       after 64 blocks without a gain command, to leave 3 dB between the peak
       and full scale. 64 blocks are 512 samples, which give a quantile and
       not the peak. The rule was run on the plant of ``loop_run`` in NumPy (a
       harness that is not part of the project, 400 runs a case). On the
       300 m loop it stopped at n = 0 in 21 runs at PAM-16 and 59 at PAM-32,
       where the signal peaks at 0.87 and 0.85 of full scale over 1.6
       million samples (1.3 and 1.5 dB of headroom), and a far-end rise of
       3 dB then clips 0.41% and 0.17% of the blocks. PAM-4 reaches its peak
       of 0.9 often (0.83 at the 10^-3 quantile) and PAM-32 seldom (0.73), so
       the higher orders stop too early.
     - medium
     - The rule waits for 256 blocks without a gain command, and the claim
       is no clipping after a 3 dB far-end rise on the test loops, not 3 dB
       of headroom. In this review's harness 1,024 blocks (100 runs a case)
       never stopped at n = 0 and clipped no block after the rise. In the
       double model 256 blocks clipped no block after the rise on any loop
       or PAM order at seed 1, with the largest data-mode sample at 0.73 of
       full scale, and 64 blocks left the 6 km loop at PAM-8 at 0.85. 256
       blocks have not been run over many seeds, so a rare early stop is not
       excluded.
     - ``make loop-run LOOP_LIST=level`` (64 and 256 blocks, seed 1); ``make
       loopstep-full`` (the RTL bring-up with 256 blocks)
   * - L-30
     - The level step measures whatever reaches the AFE. With the far end
       not yet sending, the echo of the 300 m loop peaks at 0.29 of full
       scale, and the rule makes no gain command (100 of 100 runs at PAM-4
       and PAM-32 in the harness of L-29). Data mode then sees echo and far
       end at n = 0, where a rise of 3 dB clips 6.1% of the blocks, the case
       of L-23 unchanged. Software cannot check that the far end was on,
       because no status word shows the receive level in data mode
       (RES_POWER and EST_POWER run only in echo training).
     - medium
     - Fixed: the RX_LEVEL status word shows the largest raw peak and the
       sum of the raw peaks of the port's last complete group of 16 blocks,
       in the units of RAW_LOW and RAW_HIGH, in every mode. The interface
       text says how software checks it before it commits AFE_GAIN_ON for
       the level step. No run has measured yet which RX_LEVEL values tell
       a silent far end from a sending one on the test loops.
     - ``make loop-run LOOP_LIST=silent`` (double model, 300 m loop,
       PAM-4 to PAM-32, 8 feedback taps, seed 1). With the far end silent
       the level step makes no gain command at any PAM order (echo peak
       0.24 to 0.29 of full scale), and a far-end rise of 3 dB in data
       mode then puts a clipped sample into 1,240, 275, 81 and 34 of 20,480
       blocks (PAM-4 to PAM-32, without the CLIP hold), so 7,213, 1,836,
       563 and 238 blocks are clipped with the hold. With both ends on the
       step takes one or two gain steps and no block clips after the rise.
       ``make top-rxlevel`` (RX_LEVEL of four ports against the model in
       data mode and echo training, with reads aimed at the loop state
       writes, dropped blocks, a restart whose block 0 is dropped, and a
       reset in mid-traffic); ``make unit-loops`` (RX_LEVEL against the
       testbench's reference, including reads that meet the state write);
       ``a_level_write`` of the loops checker in every top-level test
   * - L-31
     - A signal at 3.0 of full scale at n = 0. The AFE steps down every third
       block, and at n = -8 (a quarter of the gain) the raw peak is 0.75 of
       full scale (peak 12). A step needs n above -8, so no command follows,
       64 quiet blocks pass and step 1 starts with 2.5 dB of headroom. An
       AFE whose own range ends before eight steps keeps clipping on the bus
       through the quiet blocks, and the rule moves on in the same way.
     - low
     - In part. The interface makes a level step that ends at n = -8 a
       failed port, and the testbench checks n above -8 at its end. The CLIP
       flag is not part of the rule, because the blocks just before and
       after each step clip and set it, and the rule would need its clear
       timed against the command delay and the six-block hold.
     - the check of n in the bring-up of ``make top-bringup``,
       ``make top-longrun`` and ``make top-loopstep``; no case reaches n = -8
   * - L-32
     - The level step ends with mode off, so the port's load and region are
       released when STOPPING clears, and the enable of step 1 is evaluated
       afresh. Take 46 ports at the reference load (U = 54,970) and ports A
       and B at PERIOD 1024 with L = 20 (u = 2,560). B's enable is refused
       as LOAD while A runs (60,090 against 58,982). Retried while A
       restarts, it is accepted, and A's enable for step 1 is then refused
       as LOAD. A region given away in that gap is refused as OVERLAP in the
       same way.
     - low
     - The interface states that the restart gives up the port's load and
       region, so no other port is committed between the mode-off commit and
       the enable. A commit that restarts n without a stop would close the
       gap, at the cost of RTL, and was not made.
     - ``make top-levelgap`` (the case above with port 0 as A and port 1 as
       B: B refused as LOAD while A runs its level step, B accepted once
       STOPPING has cleared and A's enable for step 1 then refused as LOAD,
       the gap taken again by B on A's region, so that A is refused as
       OVERLAP ahead of LOAD, and by a change of a reference port to a load
       of 3,584, so that A is refused as LOAD, and last the restart with
       nothing in between accepted, every beat against the model);
       ``make top-commit`` covers the LOAD and OVERLAP refusals on their own
   * - L-33
     - A clipping burst of 1 or 8 blocks in data mode. The burst's blocks are
       clipped, but the next three are not, although their equalizer windows
       and feedback decisions still hold it. Their errors adapt all three
       filters and update the AGC and the timing loop once each. On the 2 km
       loop at PAM-4 one such block took g from 22,000 to 6,400, and the port
       made 15,168 to 117,655 decision errors after the burst and in 3 of 6
       runs had not recovered 20,480 blocks later. The 3.5 km loop lost its
       decisions after every 8-block burst, and the 1,200 m and 6 km loops
       took 646 to 2,582 blocks to come back within 1 dB.
     - high
     - The AFE interface holds the CLIP mark for the six blocks after a
       block with a clipped sample, which covers the equalizer window of any
       Nff, so those blocks give no gradient and no loop update. With the
       hold the MSE is back within 1 dB within 128 blocks at PAM-4 on the
       300 m, 1,200 m and 2 km loops and at PAM-8 on the 300 m and 1,200 m
       loops, with no decision error after the held blocks.
     - ``make loop-run LOOP_LIST=burst`` (double model); ``make
       unit-afe_if`` (hold cases); ``make top-clipdata`` (a burst in data
       mode, bit-exact); ``make top-clip`` and ``make top-irq`` (CLIP set
       again by held blocks after a clear); ``make top-looptrain`` and ``make
       top-loopclamp`` (no step up from a held block, AGC held)
   * - L-34
     - The full-length bring-up, where two ports end data mode with their
       residual echo 38.70 dB (PAM-4, one phase command) and 37.62 dB
       (PAM-16, two commands) below the echo, against 40 dB. Each command
       moves the echo seen through the equalizer by 30 to 38 dB below that
       echo, and at the data-mode step 7 + G the canceller takes thousands
       of blocks to learn it again. In the double model the lowest 768
       blocks of data mode read 33.3 to 41.2 dB.
     - medium
     - Open. A larger echo step raises the canceller's floor by about 2 dB
       per shift and does not help. Moving the echo taps by
       c (h(i+1) - h(i-1)) / 128 after each command gained about 2 dB in the
       lowest 768 blocks on the 300 m and 3.5 km loops and 3 to 6 dB on the
       1,200 m and 6 km loops in the double model, but left the 300 m and
       3.5 km loops below 40 dB, and after a phase step that no command made
       the MSE took 6,400 blocks or more to come back on the 3.5 km and 6 km
       loops against at most 2,560. The engine does not have it. Holding the
       phase in software with a LOCK window of one step kept 44.7 dB or more
       over the lowest 768 blocks on every loop, but slowed the return from
       phase steps of four on the 3.5 km and 6 km loops past 1,024 blocks, so
       the bring-up does not use it either (datapath document, Residual echo
       after phase commands).
     - ``make bringup-full`` (failed once), ``make bringup-seeds``
       (seed 4 reads 39.52 dB with the AGC step rule, listed);
       ``make loop-run LOOP_LIST=hold`` (the phase-hold trial);
       ``make loop-run`` (double model, five loops, with the trial in its
       ``--echo-follow`` cases); ``loop_run --seed=1`` to 4 with and without
       ``--echo-follow``
   * - A-1
     - The scheduler's block counters sit in a 48 x 34 table that is written
       in the cycle after the issue decision. A stop of the port one, two,
       three or four cycles after the decision, the first in the write cycle,
       was followed by a re-enable from block 0. The stop clears the port's
       valid bit ahead of the write, so the first block after the re-enable
       reads a zero word. In the write cycle the table is also read for the
       pick one cycle old, which is often the issued port, and returns the old
       word. The decision that could take it falls in the port's cool-down,
       which lasts until ``post_done_valid``.
     - none
     - No change.
     - ``make unit-sched``, tests "stop at issue decision plus 1" to 4 (30
       stops each, FILL, SEQ, MOD3, GEAR_OFS and CFG_FIRST of the blocks after
       every re-enable checked by the model; a copy of the scheduler whose
       stop in the write cycle leaves the valid bit set fails the first);
       ``a_counter_write`` and ``a_no_cooling`` of the scheduler checker. The
       scheduler's formal tasks run with the table but check no counter field.
   * - A-2
     - The feedback-state read is requested from the scheduler's registered
       pick in the decision cycle, before the re-check, so a pick that the
       re-check refuses leaves a read, and that read can meet a write of the
       same word by a block exit or a history-only job. Its data is never taken, because ``fbs_valid``
       follows only an issued normal slot.
     - none
     - No change.
     - ``a_slot_read_ahead`` of the scheduler checker in ``make unit-sched``
       and the top-level tests; ``read_of_slot_port``, ``read_at_t0_plus_2``
       and ``read_only_after_slot`` of the feedback-state checker in the
       top-level tests. The feedback formal task requests the read only for an
       issued slot, so it does not reach the refused pick.
   * - C-1
     - Port 47 at PERIOD 48000 has block k waiting when block k+1, under
       PERIOD 1024, becomes ready, so block k is capped to cycle D, 128 cycles
       after that strobe. Port 46 holds a block with deadline D and L = 86,
       wins the tie and starts its slot at D - 2. A forced gap takes the
       boundary at the end of that slot, the pick that the gap leaves stale is
       skipped, and ports 0 to 45 each have a history-only job due first.
       Port 47's history-only job is decided, and reads its block buffer, at
       D + 179 (D + 180 when D is odd).
     - none
     - No change. Block k+2 becomes ready no earlier than three quarters of
       the new block period less 47 cycles after D, 337 cycles at PERIOD 1024,
       and its successor's first symbol, which refills block k's buffer, a
       frame later. So a third ready block or a refilled buffer cannot occur.
       No slot can start after D - 2, because every pick that sees the cap
       takes a port whose deadline is D or earlier. The port's previous block
       shares block k's PERIOD, so it was issued or dropped within about 230
       cycles of block k's ready cycle and its cool-down ends at least 200
       cycles before D. Even a whole cool-down of about 150 cycles added to the
       180 stays below 337. Under the deadline rule of C-4 the acceptance of
       the change in cycle A has already pulled block k in to A + 512, and
       block k+1, whose first symbol follows A, is ready no earlier than
       A + 401, so D lies at least 17 cycles after block k's deadline and the
       cap leaves it. The case now needs an AFE that sends faster than the
       PERIOD (C-5), and the bound above still holds for it.
     - Worked cycle by cycle in this review and run in a scheduler-only
       simulation that is not part of the project, which gave the cycles
       above. No project test runs this case at 48 ports. ``make formal``
       (``cec_sched_queue``) bounds every drop at 24 cycles after its deadline
       at two ports, with a period that may change at every block.
   * - C-2
     - Port 31 is changed from PERIOD 10,713 to PERIOD 1500 with the sink
       stalled, as in Interface, Overruns. A mode-off commit stops the port in
       the cycle of block 14's ready event, in the next cycle, where the cap
       is written, or in the cycle after. Block 13 is issued or dropped in the
       event cycle or in the next one. A second commit to the port is written
       while block 13 waits.
     - none
     - No change. A stop in the event cycle or the next cancels the push and
       with it the cap, and every stop discards the waiting blocks without a
       count. A pop in the event cycle turns the cap off, and a pop in the
       next cycle puts block 14 at the head with its own deadline. The cap
       changes only the head's deadline, so the block buffer read of a
       history-only job, a cycle before its decision, still reads block 13.
       The second commit is BUSY, because the change stays pending until block
       14 is issued or dropped, which is after block 13. Under the rule of C-4
       an acceptance while block 13 waits pulls it in first, and a stop
       discards a pulled block like any other (C-10).
     - Stops and pops in these cycles ran in the scheduler-only simulation of
       C-1. ``make unit-sched`` and the scheduler checker cover stops and
       push-and-pop cycles, and the unit test "rate increase while a block
       waits" runs this change with the credit held low, with the period read
       answered by its testbench. ``make top-rateup`` runs the change with the
       sink stalled.
   * - C-3
     - Port 31 at PERIOD 48000 has block k ready at cycle 60,000, so its
       deadline 84,000 wraps to 18,464 in the 16-bit timestamp, and block k+1
       under PERIOD 1024 is ready at 60,600.
     - none
     - No change. The waiting block's lead over the new block's ready cycle is
       taken modulo 2^16 and stays below 2^15 (at most about 24,000), and the
       cap offset is at most 6,000, so the sign test is exact. Under the rule
       of C-4, block k has a deadline of at most 60,711 before block k+1 is
       ready, either 512 cycles after its own ready cycle (a change accepted
       before it) or A + 512 with A at most 60,199 (a change accepted while it
       waits), so the cap leaves it. The pull's compare across the wrap is
       C-12.
     - The scheduler-only simulation of C-1. No project test crosses the wrap
       with a cap.
   * - C-4
     - Ports 0 to 10 run at PERIOD 4096 and ports 11 and 12 at PERIOD 48000,
       all with L = 86, and the sink takes every beat. Ports 11 and 12 are
       committed to PERIOD 1024 with the same lengths while their block k is
       being assembled. Both commits are accepted, with U = 52,288 and
       U + blocking + reserve = 65,088. All 13 blocks become ready in their
       own TDM slots at cycles 1968 to 1980, and the earliest-deadline order
       runs ports 0 to 10 first, because the slow blocks' deadlines lie 24,000
       cycles out. Block k+1 of ports 11 and 12 becomes ready 528 cycles
       later, at 2507 and 2508, and caps block k to 2635 and 2636. Port 6's
       slot, picked before the caps, runs from 2498, port 11 follows at 2586
       after a forced gap, and port 12's block k misses its cap and is dropped
       at 2672 as an overrun.
     - medium
     - Fixed. While a change is pending, control's period read answers with
       the smaller PERIOD of the port's two reserved entries, and the
       acceptance of a change in cycle A pulls every block that the port's
       queue holds in to A + PERIOD / 2 with the new PERIOD where that is
       earlier (Interface, Overruns). Block k of ports 11 and 12 then becomes
       ready with a deadline 512 cycles out and is issued right after the
       slot already picked, and no block is dropped (C-8). C-9 and C-11 give
       the limits of the rule.
     - ``make top-rateadmit`` (this case, every beat against the model and no
       overrun); ``make top-ratewait``; ``make unit-sched``; the scheduler's
       tasks of ``make formal``
   * - C-5
     - As in Interface, Overruns, port 31 is changed from PERIOD 10,713 to
       PERIOD 1500 with the sink stalled, but the commit is accepted after the
       first symbol of block 14, which the AFE already sends at the new rate.
       Block 14 keeps PERIOD 10,713 and caps block 13 only to 1,339 cycles
       after block 14's ready cycle. Block 15 becomes ready 720 cycles after
       block 14 while both still wait, and its push overwrites block 14's
       queue entry. Block 13 is dropped about 90 cycles after block 16's
       first symbol has been written to its buffer, block 14 is neither
       issued nor counted, and block 15 goes out as block 14. At the load of
       C-4, with the sink taking every beat and block k+1 ready 480 cycles
       after block k, the same offset loses block k+1 of port 12.
     - medium
     - Stated in Interface, Overruns. The rule that a port never has more
       than two ready blocks holds only while every block's symbols arrive no
       faster than the PERIOD under which it is assembled, so software commits
       a rate increase before the AFE sends at the new rate and a decrease
       after the AFE has slowed down. The engine does not detect a port whose
       symbols come faster. Under the rule of C-4 the case above loses no
       block, because block 14 becomes ready while the change is pending and
       takes PERIOD 1500, block 13 is capped at block 14's ready event, and
       every block is dropped at its deadline and counted. At the load of C-4
       the same offset drops nothing either. A block is still lost when the
       commit is accepted after block 14 is ready, with the AFE already at the
       new rate. Accepted 28 cycles after block 14's ready cycle, the change
       pulls blocks 13 and 14 both in to A + 750, block 15 becomes ready 10
       cycles before that, and its push overwrites block 14's entry.
     - None yet. The scheduler-only simulation of C-1 shows the lost entry,
       that of C-8 the lost entry under the rule of C-4, and the scheduler
       checker stops a run at the third ready block.
       ``make top-rateup`` changes the plant's rate with the first block under
       the new configuration and does not reach the case.
   * - C-6
     - The datapath document gave the command margin after a rate increase as
       three eighths of the new block period less 47 cycles, which is 145
       cycles at PERIOD 1024, and then as more than 330 cycles.
     - low
     - Fixed. The margin is three quarters of the new block period less 47
       cycles (3 PERIOD / 8 - 47 with the new PERIOD), 337 cycles at PERIOD
       1024.
     - Reading. The AFE interface checker asserts the command deadline in
       every top-level test, ``make top-rateup`` among them.
   * - C-7
     - The cap adds two paths at 96 MHz. The period read data
       (``per_rd_data``), an input that arrives 30% of the period late, pass a
       16-bit subtraction, a zero test and an AND, and then select the
       deadline of entry 0 in all 48 ports (768 flip-flops). The event's port
       (``rdy_port``), also an input, selects one of 48 head deadlines for a
       16-bit subtraction into ``rdy1_head_lead_reg``.
     - none
     - No change. The layout at the commit of the cap passes at both
       corners. Its worst setup path is the second one, from ``rdy_port`` into
       ``rdy1_head_lead_reg``, with 0.604 ns of slack at the slow corner
       (Physical design, Scheduler). The layout with the pull of C-4
       (edba2bc) also passes, with the same worst path at 0.074 ns, and
       control's period read is C-13.
     - ``make pnr UNIT=cec_sched`` at b208d29 and at edba2bc, and ``make
       pnr-check``.
   * - C-8
     - The case of C-4 under its rule, with F = 78,624 and the changes of
       ports 11 and 12 accepted at 60,740 and 60,782. Block 20 of ports 0 to
       10 and block 1 of ports 11 and 12 raise their ready events at F + 4 to
       F + 16. The period read answers 4096 for ports 0 to 10, and 1024 for
       ports 11 and 12, whose own entry holds 48,000 and whose other entry,
       live since the acceptance, holds 1024. From F + 6 + p the queues hold
       the deadlines F + 2048 + p and, for ports 11 and 12, F + 523 and
       F + 524. The decision at F + 11 takes port 0, the only block queued
       when its pick was sampled, for the slot from F + 12. The decisions at
       F + 97 and F + 183 take ports 11 and 12, and ports 1 to 4 follow from
       F + 270. Block 2 of ports 11 and 12 is ready at F + 539 and F + 540
       with the deadlines F + 1051 and F + 1052 and is issued at F + 614 and
       F + 700, which ends each change. Port 10's block 20 is issued last, at
       F + 1388. At each acceptance the pull found an empty queue and
       rewrote its stale entries, which the next push replaces.
     - low
     - No change in the RTL. No cap moves a deadline and no block is dropped.
       The example of Interface, Overruns has block 1 go ahead of the other
       ports' blocks of its frame, but port 0's block of that frame goes
       first, because it was picked before block 1 reached the queues. Open:
       the example names port 0.
     - ``make top-rateadmit``. The cycles above come from a scheduler-only
       simulation with control's reserved entries and port state, which is
       not part of the project. With the RTL before the rule it gives the
       drop of C-4, port 11 issued at F + 614 and port 12 dropped at F + 700.
   * - C-9
     - Port 11 of C-4 with its change accepted in cycle A after block 1's
       ready event, at F + 16 while block 1 waits behind port 0's slot and at
       later offsets up to F + 416, port 12 likewise 40 cycles later, and the
       AFE at PERIOD 1024 from the cycle after each acceptance. Block 2 is then ready as early as 7 PERIOD / 16 after the
       acceptance, less the TDM rounding (A + 475 in the port's slot when
       A = F + 16).
     - low
     - No change in the RTL. The pull gives block 1 the deadline A + 512.
       Block 2 is ready no earlier than A + 448 - 47, so its cap, S' + 128,
       lies at least 17 cycles after A + 512, and at every PERIOD from 1024 up
       9 PERIOD / 16 - 47 exceeds PERIOD / 2, so the cap never moves a
       deadline. The deadlines of blocks 1 and 2 lie only 7 PERIOD / 16 apart,
       less the TDM rounding, where admission's argument assumes a whole block
       period. Over the window from A to block 2's deadline the port needs 2L
       where its charge covers 15L / 8, a shortfall of L / 8 (11 cycles at
       L = 86) per changed port. That window is at least 15 PERIOD / 16 - 47
       cycles long, and admission leaves at least 0.78 (Lmax + 12) of it
       spare, which covers one change. Commits are evaluated one at a time, in
       more than 30 cycles each, and 400 random sets at the admission limit,
       each with one to ten such changes of unchanged slot length accepted at
       least 37 cycles apart, the sink taking every beat and forced gaps in
       half of them, dropped no block. The sentence of Interface,
       Overruns that each block has at most one charged block period from the
       moment the engine sees it, as the blocking term assumes, left this
       spacing out. It now states the shortfall and the spare that covers it.
     - Reading. The sweep of A and the random sets ran in the scheduler-only
       simulation of C-8.
   * - C-10
     - A change accepted in cycle A against a ready event of the same port in
       cycle A + d, for d from -6 to 6, with the sink stalled and the PERIOD
       going from 48000 to 1024. A pull held back by a ready event, a pull in
       the cycle of a pop, of a stop and of another port's push, a second
       acceptance while a pull waits, a pull on an empty queue (an enable, or
       a change with no block waiting), and a mode-off commit that cancels a
       pending change followed by a re-enable.
     - low
     - No change in the RTL. An event in cycle A or before reads the old
       entry only, reaches the queue by A + 1 and is pulled, at A + 2 when it
       is in the scheduler's second stage in A + 1. An event in A + 1 or
       later reads both entries. A port has at most one event in a frame, so
       a pull waits at most two cycles and fires by A + 3. A stop of the same
       port comes from a mode-off commit, whose evaluation puts
       ``stop_valid`` at A + 6 at the earliest, and the next accepted
       configuration comes more than 30 cycles after A, as
       ``a_formal_pull_apart`` of the scheduler checker asserts. In the cycle
       of a pop the pulled second entry moves to the head. At PERIOD 10,760
       with the sink stalled, block 1 was dropped in the pull cycle and block
       2 was pulled in to A + 512 and dropped there. Another port's push or
       stop touches only its own queue. A pull on an empty queue rewrites
       stale entries, which a push replaces as ``has_block`` rises. Mode off
       sends no ``chg_valid``, the stop discards the queue, and ready events
       of a port that is off are refused, so the two live entries of a
       cancelled change are never read. A re-enable at PERIOD 2048 after the
       release reads 2048. One difference from the documents remains. The
       period read goes out with ``rdy_valid``, 4 cycles after the strobe, so
       a block whose strobe comes 1 to 3 cycles before A takes
       S + PERIOD / 2 with the new PERIOD, 1 to 3 cycles earlier than the
       A + PERIOD / 2 of Interface, Overruns. The ports cannot show it,
       because a drop is issued at least 3 cycles after the scheduler's
       deadline and the interleave of ports is free. Interface, Overruns,
       now states it.
     - Reading. The sweep of d, the pull with a pop and with another port's
       push, the pulls on empty queues and the cancel and re-enable ran in the
       scheduler-only simulation of C-8 with the scheduler checker bound, and
       no assertion failed.
   * - C-11
     - Ports 1 to 6 run at PERIOD 1024 with L = 80, 80, 80, 80, 74 and 8, port
       40 at PERIOD 48000 with L = 86, and port 0 at PERIOD 1024 with L = 8,
       whose AFE already sends at PERIOD 48000. Port 0 is committed to PERIOD
       48000 with L = 86, a rate decrease with longer filters, and the change
       is accepted at 49,500, between blocks 1 and 2. With the larger u and L
       and the smaller PERIOD charged, U = 52,715 and U + blocking +
       reserve = 65,515, so every commit is accepted. Block 2, the first under
       the new configuration, is ready at F0 = 72,000 while the change is
       pending, so the period read answers 1024 and its deadline is F0 + 512.
       The blocks of ports 1 to 6 are ready at F0 + 1 to F0 + 6, and port 40's
       block, ready at F0 - 8, runs from F0 + 4. Port 0's 86-cycle slot goes
       first at F0 + 90, ports 1 to 5 follow, and port 6's block is dropped at
       F0 + 570 while the sink takes every beat. The mirror case, port 0 going
       from PERIOD 48000 with L = 86 to PERIOD 1024 with L = 8, accepted at
       62,000 while its block 2 is assembled, drops the same block, because
       block 2 keeps L = 86 and takes the deadline F0 + 512.
     - high
     - Fixed. A pending change is now charged u = ceil(Lmax x 2^17 / Pmin)
       over its two configurations, the load of the longer slot at the
       shorter PERIOD, which is what the rule gives its blocks, and the rest
       is released when the change lands. Both commits above are refused as
       LOAD (U = 62,699). The charge of C-4, whose lengths are equal, is
       unchanged. A period read that gave the smaller PERIOD only to blocks
       of the old generation would have mended the rate decrease but not the
       mirror case.
     - ``make top-ratelen`` (both cases refused as LOAD at this load, and
       accepted with ports 4 and 5 lighter, at the highest load the charge
       admits, with no overrun); the load sum of the control checker in
       every top-level test.
   * - C-12
     - The pull's compare across the 16-bit wrap, with deadlines up to 24,000
       cycles ahead. A port at PERIOD 48000 whose waiting block has the
       deadline 84,000 (18,464 in the timestamp) is changed to PERIOD 1024 at
       A = 60,100, and a port at PERIOD 1024 whose overdue block waits for its
       history-only job is changed to PERIOD 48000.
     - none
     - No change. A waiting block's deadline lies at most 24,000 cycles
       ahead, and while it waits to be dropped at most 256 cycles behind (the
       drop slack of the scheduler checker). The pulled deadline lies 512 to
       24,000 cycles after A and is at most 3 cycles old when it is compared.
       Their difference stays between -24,259 and 23,488, inside 2^15 either
       way, so the sign and zero tests of ``pull_lead0`` and ``pull_lead1``
       are exact. The first block is pulled in to 60,612, the second is left
       alone. Entries of an empty queue may compare either way, without effect
       (C-10).
     - Reading.
   * - C-13
     - Control's period read now passes the 96-way select twice, for the
       block's own entry and the other one, then a 16-bit compare and a
       2-to-1 multiplexer into ``per_rd_reg``, starting from ``per_rd_port``,
       an input of ``cec_ctrl_admit_entries`` that arrives 30% of the period
       late. The scheduler's pull selects one of 48 head and one of 48 tail
       deadlines by ``pull_port_reg``, subtracts ``pull_deadline_reg`` from
       each and drives the entry selects of all 48 ports, which ``rdy_valid``
       and ``rdy_port``, both inputs, also reach through ``pull_blocked``.
     - medium
     - The layout found a miss, which three layouts did not close.
       ``cec_ctrl_admit_entries`` misses setup at the slow corner on the period
       read from ``per_rd_port`` into ``per_rd_reg`` by 0.398 ns at 84c6ee5,
       by 0.214 ns at a609289, where each entry's charged PERIOD is formed
       beside it and the read passes one 96-way select, and by 0.026 ns at
       1b1bb5e, where that value sits in a register of each entry formed from
       the entries' next state. The scheduler at edba2bc passes with its worst
       path still the cap's (0.074 ns). The miss is listed (Physical design,
       Admission module). Before the layouts we
       estimated as follows. Yosys with ABC's two-input
       gates puts the period read at 27 levels, now the longest path of the
       block, against 14 for its longest path before. Mapped to library cells
       we expect 15 to 18 cells, roughly 4 ns at the slow corner, so the path
       ends near 7 ns of the 10.417 ns period. In the scheduler the pull's
       select and subtraction match the cap's worst path (C-7) but start from
       a register, 3.1 ns earlier, and the zero test, the AND and the fanout
       to about 1,500 deadline bits cost about 1.5 to 2 ns, so we expect about
       2 ns of slack. The path from ``rdy_port`` through the 6-bit compare of
       ``pull_blocked`` to the same selects is shorter. The pull adds an input
       to the multiplexer in front of each queue entry, about one cell on the
       path from ``per_rd_data`` into the entries, which had 1.121 ns of slack
       before the cap.
     - ``make pnr UNIT=cec_sched`` at edba2bc and ``make pnr
       UNIT=cec_ctrl_admit_entries`` at 84c6ee5, a609289 and 1b1bb5e, with
       ``make pnr-check``.
