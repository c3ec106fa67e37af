Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show.
A second reading of the plan added cases R-1 to R-6. Each row gives the failing
case, its severity, the fix now in the design or the reason for none, and the
test or run that covers it. A test marked "not built" is in the test plan of
the verification document but cannot run until its unit exists.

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
       back; the same checker bound in every top-level test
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
     - Echo training freezes the equalizer at a unit cursor. The rule that Nec
       must cover the echo span plus Nff - 1 in data mode is stated for
       software.
     - ``make echo`` runs the 60 dB target with the equalizer frozen at a unit
       cursor at tap 0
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
       command is sent. Clipped and far-end blocks give no gradient.
     - The loops are not built, so no command is ever sent (``m_cmd_valid`` is
       held low). Clip marking: ``make top-clip``. Far-end marking: not built.
   * - DR-7
     - Mode off at cycle 2 and mode on with the same base at cycle 6 let the
       old slot append history and free the region while the port ran again.
     - high
     - After mode off the port is stopping, and every commit to it is BUSY,
       until its issued slot has left the feedback unit.
     - ``make top-disable`` (mode off mid-block, BUSY re-enable, another
       port's overlapping commit refused until release)
   * - DR-8
     - Five 1.5 Mbaud ports with L = 86, two short ones and a 32 kbaud port with
       L = 86 summed to 89.8% yet missed deadlines behind the long slot.
     - high
     - Admission also requires U + (Lmax + 8) / (8 Tmin) + 2/512 at or below
       100%, where the 8 cycles run from a block's last strobe to the first
       slot that can take it, and the EDF pick is taken only the tree depth
       before the slot boundary.
     - boundary simulation of ``make unit-sched`` (random admitted sets and
       three sets at the limit, two of them exactly, with the slow slot
       started just before a burst of fast blocks, no miss; the refused set
       misses);
       ``make top-commit`` (BLOCKING refusal); ``make top-slowfast`` (a 32 kbaud
       port with R = 43 among 1.5 Mbaud ports near the limit, no overrun)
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
     - not built (the loops unit sends no command yet)
   * - R-2
     - Block k+1 could read the gain before the loops unit had written block
       k's update, so a port's output depended on the other ports' load.
     - high
     - Cool-down lasts until every write of block k has landed, including the
       loops' and monitors' writes once they exist.
     - not built (no unit writes gain or marks after the feedback unit yet)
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
     - PENDING is implemented and read by every commit in the top-level
       tests, but no test yet freezes a running port, waits for PENDING and
       then writes its region
   * - R-5
     - With 48-cycle TDM frames a 1.5 Mbaud block takes 480 or 528 cycles, so
       dropping a block when the next is ready dropped it before its deadline.
     - medium
     - A block is dropped only at its own deadline, and the next block waits
       behind it in the three-block buffer.
     - ``make unit-sched`` (ready events only in each port's TDM slot of
       48-cycle frames; drops checked against the deadline)
   * - R-6
     - A change from L = 86 to L = 44 freed the old slot length for admission
       while old blocks still had to run.
     - high
     - While a change is pending the port is charged the larger load and slot
       length and the smaller period of its two configurations.
     - ``make top-review``
