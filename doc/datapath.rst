Datapath and unit interfaces
============================

Crocus-EC runs one port block per slot. A slot reads the port's coefficient
rows, one row per cycle, and the 64-lane array filters the block's eight
symbols while the adaptation unit updates the same rows and writes them back.
The block's eight z values then go to the feedback unit, which decides the
symbols, and the decisions leave on the output stream. Widths and fields are
named as in ``cec_defs.vh``.

Row format
----------

A port's coefficients occupy R rows of eight 24-bit words from its pool base.
Row c is pool words base + 8c to base + 8c + 7 and feeds cycle c of the slot
(cycles 4j and 4j+1 in the two-cycle mode below).

Words 0 to 5 of row c hold echo taps h(6c) to h(6c+5), and words 6 and 7 hold
equalizer taps f(2c) and f(2c+1). A word whose tap lies past the end of its
filter is free. The feedback taps b(1) to b(Nfb) fill the free words in order,
rows upward and words 0 to 7 within a row. Free words left over are padding,
which no filter uses and the engine never writes, and which reads as whatever
the pool holds.

.. code-block:: text

   R = max(ceil(Nec/6), ceil(Nff/2), ceil((Nec + Nff + Nfb)/8))

The third term makes room for the feedback taps. A region starts on a multiple
of 16 words and reserves 16 x ceil(R/2) words.

================ ==== ========= ==================================================
Lengths          R    Reserved  Placement
================ ==== ========= ==================================================
(80, 24, 8)      14   112       b1, b2 in row 12 words 6-7, b3-b8 in row 13 words 2-7
(16, 48, 0)      24   192       row 2 words 4-5 padding, rows 3-23 use words 6-7 only
(256, 8, 0)      43   352       rows 4-41 use words 0-5, row 42 words 4-5 padding
(48, 48, 16)     24   192       b1-b6 row 8, b7-b12 row 9, b13-b16 row 10 words 0-3
================ ==== ========= ==================================================

The reference layout (80, 24, 8) in full:

========= ======================= ===================
Row       Words 0-5               Words 6-7
========= ======================= ===================
0 to 11   h0 to h71               f0 to f23
12        h72 to h77              b1, b2
13        h78, h79, b3 to b6      b7, b8
========= ======================= ===================

The feedback tap index of a free word is the number of free words in all
earlier rows plus its rank among the free words of its own row. The row
sequencer keeps that count as a running sum, so no row needs a search.

Row cadence and slot length
---------------------------

The gradient decimation D (1, 2, 4 or 8) keeps the errors of symbols s with
s mod D = 0, which is 8/D errors per block. The 32 adaptation lanes handle
eight words times four errors in a cycle, so:

* at D of 2 or more, row c is read at slot cycle c,
* at D = 1, rows 2j and 2j+1 are read at slot cycles 4j and 4j+1, and the
  adaptation holds the second row for two cycles.

.. code-block:: text

   L = max(8, R) rounded up to even          (D >= 2)
   L = max(8, 2R) rounded up to even         (D = 1)

Slots start on even cycles, so row c is always read on a cycle whose parity
is c mod 2. The reference (80, 24, 8) at D = 2 has R = L = 14.

Coefficient banks
-----------------

Pool word A lives in bank A mod 16 at bank address A >> 4, so row c of a region
lies entirely in banks 0 to 7 (c even) or 8 to 15 (c odd). A row is written
back exactly WB_DELAY = 13 cycles after its read. WB_DELAY is odd, so a
write-back never uses the half that is read in the same cycle.

A pool access from APB is registered in the store and served in the first
cycle after its arrival in which its bank is neither read nor written. With an
idle bank the response comes 3 cycles after the request. Once an access has
waited 512 cycles, counting its arrival cycle, the store raises a gap request
and the scheduler keeps the next two cycles free of row reads before the next
slot.

After reset the store writes zero to all 384 addresses of every bank, all banks
in parallel, and raises clear-done after the last write. Commits and pool
accesses wait for clear-done.

Arithmetic
----------

All shifts of signed values are arithmetic. ``rnd(v, n)`` rounds half up,
(v + 2^(n-1)) >> n, with rnd(v, 0) = v. Only the coefficient update uses
``rnde(v, n)``, round half to even, which is
(v + 2^(n-1) - 1 + ((v >> n) & 1)) >> n with rnde(v, 0) = v. For example
rnde(24, 4) = 2, rnde(40, 4) = 2 and rnde(-8, 4) = 0. ``sat(v, w)`` clamps v to
the signed w-bit range and, when it clamps, sets the port's saturation flag.
Every sum below is formed exactly, so the order of additions does not matter.

==================== ======= ================ ===========================================
Value                Bits    Format           Notes
==================== ======= ================ ===========================================
receive sample r     16      Q0.15 of full    from the TDM bus
transmit level x     6       integer          odd, within +-(M-1)
echo tap word        24      Q0.23            full scale per 2^(P+1) levels
echo multiplicand    20      Q0.19            word >> 4
equalizer tap word   24      Q1.22            unit cursor is 2^22
equalizer operand    18      Q1.16            word >> 6
feedback tap word    24      Q1.22            in slicer levels per level
feedback operand     18      Q1.16            word >> 6
echo product         26      LSB 2^-(20+P)    x times echo operand
equalizer product    34      LSB 2^-31        r times equalizer operand
accumulators         40      as products      eight per filter, never wrap
z, echo estimate     24      Q3.20            of receive full scale
gain g               18      UQ10.8           1.0 is 256
y, error e           24      Q7.16            in slicer levels
soft value           16      Q7.8             rnd(y, 8), saturated
decision d           6       integer          odd level
gradient error eg    20      Q3.16            sat(e, 20)
gradient sum         40      exact            up to eight products
step, leakage        5       shift counts     leakage 0 means none
==================== ======= ================ ===========================================

P is the port's PAM code (0 for PAM-4 up to 3 for PAM-32). The echo words are
scaled to levels divided by 2^(P+1). This keeps every PAM order's echo taps at
the same resolution relative to the echo and makes the canceller's loop gain
independent of the constellation. For symbol n = 8k + s of block k:

.. code-block:: text

   ec_acc(s) = sum over i < Nec  of x(n-i) * (h_i >> 4)
   ff_acc(s) = sum over i < Nff  of r(n-i) * (f_i >> 6)
   est(s)    = sat(rnd(ec_acc(s), P), 24)
   z(s)      = sat(rnd(ff_acc(s), 11) - rnd(ec_acc(s), P), 24)

   gz(s)     = sat(rnd(g * z(s), 12), 24)
   y(s)      = sat(gz(s) - sum over 1 <= j <= Nfb of (b_j >> 6) * d(n-j), 24)
   q(s)      = 2 * (y(s) >> 17) + 1, clamped to [-(M-1), M-1]
   d(n)      = q(s) in data mode, 0 in echo training
   e(s)      = sat(y(s) - d(n) * 2^16, 24)
   eg(s)     = sat(e(s), 20)
   soft(s)   = sat(rnd(y(s), 8), 16)

The slicer output q goes to the output stream in both modes. The stored
decision d, which the feedback filter and the gradients use, is zero in echo
training. Samples, levels and decisions from before the port was enabled read
as zero.

The slot of block k updates each word with the errors of block k-1:

.. code-block:: text

   G        = sum over kept s of eg(s) * v(8(k-1) + s - i)
   delta    = rnde(G, shift)
   leak     = (leakage == 0) ? 0 : (c >> leakage)
   c'       = sat(c - leak + sign * delta, 24)

Here v is x for an echo tap, r for an equalizer tap and the stored decision d
for a feedback tap b_j (with i = j). The sign is +1 for echo and feedback taps
and -1 for equalizer taps. The delta is zero, while leakage still applies, in
the first slot after enable, in the first slot under a new configuration, and
when block k-1 was dropped, clipped or marked far-end. The words of a frozen
filter and padding words are not written.

The update rounds ties to even because, once the gear has reached a fine step,
most updates of a converged filter are a fraction of one word LSB, and a tie is
one of the few that move the word at all. Rounding every tie up would move
every small tap the same way, and the idle taps of a long canceller would drift
away from zero.

The shift is the filter's step for equalizer and feedback taps, and the step
plus P + 1 for echo taps, so it reaches 35 at most. Each filter's step is
min(final, start + gear), where gear is the port's gear offset. The offset is
zero at enable and grows by one after every ``interval`` blocks of the port,
dropped blocks included, up to 31. The port counts blocks since the last step
and steps when that count reaches the interval of the block just issued, so a
commit that shortens the interval steps at the next block. The block that
brings the count to the interval still uses the old offset, and the next block
uses the new one. An interval of zero holds the offset and the count. A
configuration change keeps both, and only an enable resets them.

Why 60 dB is reachable
~~~~~~~~~~~~~~~~~~~~~~

With the equalizer at a unit cursor, z is r minus the echo estimate in units of
2^-20 of full scale. An echo that peaks at 0.4 of full scale has an rms near
0.1. Without the PAM scaling the echo multiplicand would resolve 2^-19 of full
scale per level, and 80 taps carrying PAM-32 levels (rms 18.5) would leave a
quantization residual of 18.5 x sqrt(80) x 2^-19 / sqrt(12) = 9e-5 of full
scale, only 61 dB below that echo. With levels scaled by 2^-(P+1) the
multiplicand resolves 2^-(20+P) per level, which moves the residual to about
80 dB below the echo for every PAM order. With 256 taps it is 5 dB higher,
about 75 dB below the echo. The double-precision model has no such floor, so a
256-tap canceller ends further from that model than an 80-tap one on the same
path.

The four bits of each stored word below the multiplicand hold the small LMS
increments. The gradient error resolves 2^-16 of a level, so at g = 1 an error
60 dB below a 0.1 rms echo is still about 6 LSBs. The receive sample sets a
floor of 2^-15 / sqrt(12), about 75 dB below a 0.1 rms echo.

``make echo`` runs both models on generated echo paths and reports the
reduction reached by 60,000 symbols. The models document gives its table.

Ready events and stops
----------------------

The AFE interface raises ``rdy_valid`` exactly AFE_RDY_LAT = 4 cycles after the
strobe of a block's eighth symbol, in the cycle in which that symbol is written
to the block buffer, so a read requested with the event or later returns the
whole block. Two of the four cycles are the gain compensation multiply. The
scheduler timestamps the event with ``now``, reads the port's charged PERIOD
through the period read port of control (``per_rd_port``, ``per_rd_gen``,
``per_rd_data`` the next cycle) and sets the deadline to
now - AFE_RDY_LAT + PERIOD / 2, which is the interface's deadline. Control
answers from its reserved entries with the PERIOD of the block's generation, or
with the other generation's where that entry is live (a change is pending) and
its PERIOD is smaller.

When control accepts a configuration, it pulses ``chg_valid`` with the port and
the new PERIOD in the accept cycle. The scheduler takes A + PERIOD / 2 from its
``now`` in that cycle and moves in every entry of the port's queue whose
deadline is later. A block whose period read came before the acceptance is on
its way to the queue for up to two cycles, so the pull waits for the first cycle
in which the port has no ready event in the scheduler's two stages, and then
takes the queue as it stands, together with a pop of that cycle. The pulled
deadline lies almost half a block period ahead, so no due flag changes.
Control takes at least four cycles to evaluate a commit, so one pull waits at a
time.

When it queues a new block, the scheduler also caps the deadline of a block
that the port's queue held in the event cycle and did not pop then. That
block's deadline becomes now - AFE_RDY_LAT + PERIOD / 8, with the new block's
PERIOD, when this is earlier, as the interface document gives it (Overruns).
The cap lies more than 120 cycles ahead when it is written, so the entry's due
flag needs no update. Each port's queue has two entries, and with the cap a
third block never becomes ready while the first still waits.

The block then takes a fixed path to the earliest slot that can carry it:

=================== ======== ==================================================
Latency             Cycles   Path
=================== ======== ==================================================
AFE_RDY_LAT         4        last strobe to ``rdy_valid``, through the gain
                             compensation
SCHED_RDY_LAT       2        ``rdy_valid`` to the port queue, after the period read
PICK_LEAD           6        queue to ``slot_valid``, through the three-stage pick,
                             the configuration read and the issue decision
BLOCK_LEAD          12       the sum, last strobe to the earliest slot
=================== ======== ==================================================

An idle engine therefore starts a block 12 cycles after its last strobe, or 13
when that falls on an odd cycle. A slot picked in those cycles cannot see the
block, so behind a long slot just picked the block waits up to
Lmax + BLOCK_LEAD cycles before the earliest-deadline order reaches it. The
admission blocking term charges exactly that. ``CEC_BLOCK_LEAD`` is defined as
the sum of the three names, so a change to any of them moves the admission
rule with it.

When control accepts a mode-off commit, it drops ``port_run`` and pulses
``stop_valid``, and the AFE interface discards the partial block. The write
enable of a symbol is registered from the last stop check, so a symbol of the
port is not written to the block buffer when the stop comes in any cycle from
its strobe to the cycle before its write. A stop in the write cycle itself
comes too late for the symbol, and the scheduler then drops the ready event of
that cycle. The scheduler discards the port's ready blocks, ignores its later
ready events while ``port_run`` is low and clears its block counters. Control
waits STOP_SETTLE = 4 cycles and then until ``port_active`` of the port is low
before it releases the port's load and regions.

Slot timing
-----------

The scheduler presents a descriptor in the slot's first cycle t0, which is
always even. Cycles below are relative to t0.

=============================== ===========================================
Event                           Cycle
=============================== ===========================================
EDF pick samples the queues     -PICK_LEAD (-6)
history-only pick samples them  -4
configuration read address      -3
configuration word from control -1 (CFG_RD_LAT = 2 after the address)
issue decision and re-check     -1
state read request              -1
block buffer read request       -1, or -2 for a history-only job
descriptor, state reads         0
block buffer read (afe_if)      0, or -1 for a history-only job
row c read address              c, or 4j and 4j+1 at D = 1
row c and its windows at lanes  read cycle + ROW_LAT (3)
row c write-back                read cycle + WB_DELAY (13)
history append                  before cycle L
next slot                       L (or L + 2 after a gap request)
=============================== ===========================================

Control returns the picked port's configuration from a register, two cycles
after the scheduler's read at t0 - 3, so the issue decision at t0 - 1 works on
a pick made two cycles earlier. The decision re-checks the pick (queue,
cool-down, stop, generation and due state) and leaves the boundary empty when
the check fails.

The state read request (``slot_rd_valid``, ``slot_rd_port``,
``slot_rd_buf``) is made at t0 - 1 from the registered pick, before the
re-check. The feedback state store registers the address then and reads the
word at the end of cycle 0, and the data leaves at cycle 2. The loops unit and
the monitors read their state RAMs at cycle 0 from the same request. The
history store passes ``slot_rd_buf`` on as the slot's block buffer read
request, so the AFE interface also reads the block at cycle 0 from a
registered address. A pick that the re-check refuses leaves reads that nothing
takes, because ``fbs_valid`` follows only an issued slot.

A slot appends its own block to the history from the register that the windows
use, which holds it from cycle 2 to the next slot's cycle 1, so no line macro
takes its data straight from the block buffer macro.

A history-only job (HIST_ONLY set) lasts two cycles. The AFE interface
registers the read address, so the scheduler requests the job's block buffer
read at cycle -2 (``job_rd_valid``) from the pick that the issue decision will
take in the next cycle. The port's head block cannot change in between,
because queues pop only in decision cycles. The block is read at cycle -1,
sits in a register of the history store at cycle 0 and is appended to both
history lines at cycle 1. The job writes the port's feedback state for block k
as dropped (zero decisions, zero errors), takes no feedback phase and produces
no output. It makes no state read request, because no unit reads state for it.
Because the job is so short, its pop is not yet visible to the history-only
pick for the next boundary, and that pick leaves the port out. If the job is
not issued after all, for example because a forced gap took the boundary, the
pick that left the port out is not used either.

Block exits and history-only jobs pass through a write register in the
feedback state store, so the state RAM is written in the cycle of
``fbs_done_valid`` and no RAM pin of the store is driven from an input port.

Cool-down and state RAMs
------------------------

The feedback state store, the loops unit and the monitors each keep one state
word per port in a two-port SRAM. A normal slot's word is read at t0 from the
request at t0 - 1 (Slot timing), and each unit writes it once per block. The
loops unit and the monitors drive every pin of their state RAM from a register
of the unit.

A port cools down from the cycle its slot or history-only job issues until
``post_done_valid`` names it. The loops unit raises ``post_done_valid``
exactly CEC_POST_LAT = 14 cycles after every ``fbs_done_valid``, with the same
port, for slots and history-only jobs alike. The last write of a block is the monitors' block-end write, 13
cycles after ``fbs_done_valid``, and the SRAM macro returns no defined word for
a read in the cycle of a write to the same word, so CEC_POST_LAT must be at
least 14. By then the feedback state, the loop state and the monitor state of
the block have all been written, and the coefficient write-backs and the
history append landed earlier. The port's next slot therefore sees every write
of the previous block, even from a scheduler that issues it in the cycle in
which ``post_done_valid`` arrives. The loops unit and the monitors each assert
that their own write of a block comes in an earlier cycle than its
``post_done_valid``.

Because of the cool-down an issued slot's state read never meets its port's
write. A status read can, and so can a state read request that the scheduler
then refuses, so the loops unit and the monitors drop every RAM read that
meets the write of the same port.

The loops unit and the monitors answer status reads in the same way. The read
address register takes a status request (``stat_rd_valid``) in its own cycle,
or in the next cycle when the scheduler's state read request
(``slot_rd_valid``) comes in the same cycle, and the RAM is read in the cycle
after the load. ``stat_rd_ack`` with ``stat_rd_data`` follows two cycles after
the RAM read, so three cycles after the request, or four behind a state read
request. The scheduler requests only in its decision cycles, which are never
adjacent, so the answer is never later than ``CEC_STAT_ANSWER_MAX``. A status
read whose RAM read is dropped because it meets the port's write takes its
answer from the word being written. It returns the values after that block,
three or four cycles after the request as usual.

Descriptor
----------

The descriptor is the active configuration word (``CEC_CFG_*``) of the block's
configuration generation, with these per-block fields:

=========== ===================================================================
Field       Meaning
=========== ===================================================================
PORT        port number
BUF         block buffer index, 0 to 2
GEN         configuration generation bit of the block
PHASE       feedback phase, alternating over normal slots
HIST_ONLY   history-only job for a dropped block
CFG_FIRST   first block issued under this generation (no gradient)
FILL        blocks of the port since enable, saturating at 33 (0 means block 0)
SEQ         block number modulo 16
MOD3        block number modulo 3, selects the decision group
GEAR_OFS    gear offset for this block
CLIP        the block clips (a full-scale sample in it or in one of the six before it)
=========== ===================================================================

Array pipeline
--------------

A row spends seven register stages in the array, and its multiplies take the
first three. Each multiply is split in two. The coefficient operand is cut
into an unsigned low part and a signed high part, each lane forms the two
partial products in stage 2, and stage 3 adds the shifted high one to the low
one. Each stage then compresses half as many partial products as a whole
16 x 18 multiply would.

===== ======================= ===========================================================
Stage Registers               Work
===== ======================= ===========================================================
1     operands, windows       echo operand word >> 4, equalizer operand word >> 6, zero
                              for words of another kind
2     partial products        echo: x times operand bits 9:0 and times bits 19:10;
                              equalizer: r times operand bits 8:0 and times bits 17:9
3     products                high partial product shifted left by 10 (echo) or 9
                              (equalizer), plus the low one
4     row sums                per symbol, six echo products and two equalizer products
5     accumulators            the slot's first row loads, later rows add
6     final sums              after the last row: rnd(ff_acc, 11), ec_acc kept
7     z bundle                rnd(ec_acc, P), subtract, saturate, ``z_valid``
===== ======================= ===========================================================

Stages count cycles from the row at the lanes (read cycle + ROW_LAT), so
``z_valid`` rises 7 cycles after the slot's last row reaches the lanes.

Stages 1 to 3 of the eight lanes of one row word form ``cec_ff_lane_group``,
and stages 4 to 7 form ``cec_ff_sum``. Words 0 to 5 use the lane group with the
echo parameters (6-bit levels, a 20-bit operand from bit 4, a 10-bit low part),
and words 6 and 7 with the equalizer parameters (16-bit samples, an 18-bit
operand from bit 6, a 9-bit low part). Each group registers its own operand and
its own eight levels or samples of the window. Stage 1 loads on every cycle,
and stages 2 and 3 take a row only under their own enables, so ``row_valid``
gates no datapath register.

The load enables of stages 2 and 3 are kept as one register per row word, and
those of stages 4 to 7 and the accumulator's load or add select as one register
per symbol. All are loaded from the same control pipeline, and the array's
bound checker asserts that every copy equals the valid bit it stands for.

Feedback symbol pipeline
------------------------

A feedback phase issues one symbol every two cycles into a ten-stage
pipeline. The gain multiply takes the first three stages and is split as in
the array. The first forms g times the unsigned low 12 bits of z and g times
the signed high 12 bits, the second their sum, and the third the rounding and
saturation of gz. The DFE terms of b3 to b16, two half sums, the subtraction
from gz and the subtraction of the b2 term follow, and the last two stages form
the two-cycle decision loop (the term of b1, then the slicer).

The beat, the stored decision and the error of a symbol leave one cycle after
the slicer. The b2 term is formed in the stage before its subtraction, beside
the subtraction from gz, because decision n-2 is already in the block's
decision store while symbol n is in that stage. That leaves a plain 30-bit
subtraction for the stage after.

Each phase has its capture banks in ``cec_fb_capture`` beside it. A phase
decides the start of a block one cycle ahead, from the next state of its
capture banks, its step counter and the cycle parity, so the start leaves a
flop. The DFE terms select their decisions by symbol through two copies of the
symbol register, one per half sum. At bank release the taps, older decisions
and block fields load under three registered enables (taps b1 to b8, taps b9 to
b16, decisions and fields), which fire in the same cycle as the release.

In the adaptation unit the held rows, lane sources, regressor selects and
sideband pipeline sit in ``cec_adapt_source`` and the exit line in
``cec_adapt_exit``. The held-row select and the held-row load have four copies
each (words 0 to 3, words 4 to 7, the transmit window with the row fields, the
receive window), and each load is the row valid bit and its group's own
registered pairing flag. The gradient sums take one accumulate select per word.

Physical design, Timing fixes, gives the reasons for these copies and for those
of the phase start and of the capture banks' output select. Every copy has a
``keep`` attribute, and the bound checkers of the array, the feedback unit and
the adaptation unit assert that the copies agree.

Feedback state
--------------

Each port has one feedback-state word. Decision group g (bits 48g+47 to 48g)
holds the stored decisions of the last block whose number is g modulo 3, with
symbol s at bits 48g+6s+5 to 48g+6s. The error field holds eg(s) of the last
block at bits 144+20s+19 to 144+20s, and the three marks describe the last
block. At block exit the feedback unit writes one group, the errors and the
marks under a bit mask. A history-only job writes the same fields with zeros
and the dropped mark. FILL masks to zero the groups of blocks older than the
port's enable.

Monitors
--------

The monitors keep four running figures per port. These are the mean square
error at the slicer (MSE), the residual echo power and the echo estimate power
during echo training, and a convergence count. They also watch each training block for
far-end speech. All of it is computed from values the datapath already
produces, and the monitors change no decision, error or coefficient, with one
exception. The far-end mark is ORed into the FAREND mark of the block's
feedback state, so the adaptation skips that block's gradient as it does for a
clipped block.

Per-port state
~~~~~~~~~~~~~~

Each port has one state word in a two-port RAM. It is read when the port's
slot issues and written once when the block has left the feedback unit.

============ ==== =============================================================
Field        Bits Meaning
============ ==== =============================================================
mse_avg      48   MSE average, UQ32.16 in units of 2^-26 level²
res_avg      48   residual power average, UQ32.16 in units of 2^-34 of full scale²
est_avg      48   echo estimate power average, same units as res_avg
avg_count    5    training blocks averaged, 0 to 16, saturating
mse_seeded   1    the MSE average has taken at least one block
conv_below   1    the MSE average was below the threshold after the last update
conv_count   12   consecutive blocks with the MSE average below the threshold,
                  saturating at 4095
============ ==== =============================================================

The status words show the integer part of each average, bits 47:16.

Every job whose descriptor has FILL = 0 or CFG_FIRST set, history-only jobs
included, restarts its port's state. The block works from an all-zero state,
and the port's status words read zero from the cycle after the job's issue
until the port's next block-end write. An enable and every accepted commit
therefore start the averages, the far-end reference and the convergence count
afresh. After reset every port reads zero.

Block values
~~~~~~~~~~~~

For every block that the array filters, the monitors square its eight z values
and eight echo estimates exactly. At block exit they square the eight gradient
errors eg(s) of the feedback-state write (``fbw_err``). Each block value is the
sum of eight exact squares, shifted and saturated once:

.. code-block:: text

   R = min((sum over s of z(s)^2)   >> 9, 2^32 - 1)    residual power, 2^-34 full scale²
   E = min((sum over s of est(s)^2) >> 9, 2^32 - 1)    echo estimate power, same units
   M = min((sum over s of eg(s)^2)  >> 9, 2^32 - 1)    MSE, 2^-26 level²

The shift by 9 divides by eight for the mean and drops six fraction bits. With
z and est in Q3.20, a value of 2^32 in R or E is a quarter of full scale
squared (an rms of half full scale). The clamps set no flag.

Averages
~~~~~~~~

Each average is a power-of-two exponential average held with 16 fraction
bits. With block value B, state A and shift k (0 to 15):

.. code-block:: text

   first block after a restart:  A' = B << 16
   later blocks:                 A' = A + (((B << 16) - A) >>> k)

The difference is formed in 49 signed bits and shifted arithmetically, so it
rounds toward minus infinity. A' always lies between A and B << 16 and needs
no clamp, and for a constant B the integer part settles at B or B - 1. With
k = 0 the average is the last block value.

===================== ============ =========== ==============================================
Average               Value        Shift k     Updated by
===================== ============ =========== ==============================================
mse_avg               M            MSE_AVG     data-mode blocks that are not clipped
res_avg, est_avg      R, E         RES_AVG     echo-training blocks that are neither clipped
                                               nor marked far-end
===================== ============ =========== ==============================================

"First block after a restart" means mse_seeded = 0 for mse_avg and
avg_count = 0 for res_avg and est_avg. An update sets mse_seeded, or raises
avg_count by one up to 16. The shifts and the other MON fields are those of
the block's own descriptor, and a clipped block is one whose descriptor has
CLIP set. A dropped block (history-only job) updates nothing, and neither does
a block of the other mode, so the training averages keep their last values
through data mode and the MSE keeps its value through training.

Far-end detection
~~~~~~~~~~~~~~~~~

In echo training a block is marked far-end when all of these hold:

* FE_RATIO is not zero,
* the block is not clipped,
* avg_count is 16 (at least 16 training blocks averaged since the restart),
* R > (res_avg >> 16) << FE_RATIO, with both sides compared exactly in 48 bits.

FE_RATIO = r therefore marks a block whose residual power exceeds the average
by more than 3r dB. A marked block does not update res_avg, est_avg or
avg_count, so the reference stays at the level before the far end started and
every block stays marked until the far end stops. A lasting rise of the
residual for another reason, such as a changed echo path, keeps the blocks
marked as well, until a commit of the port restarts the state. The 16 blocks
give the echo path time to fill after an enable, because the first blocks of
training, whose residual still grows, would otherwise be marked and never
averaged. A data-mode block is never marked, and FE_RATIO = 0 (the reset value
of MON) turns the detector off.

Convergence
~~~~~~~~~~~

After each update of mse_avg, conv_below is set when mse_avg >> 16 is below
2^CONV_EXP. If it is, conv_count rises by one (saturating at 4095), and
otherwise it returns to zero. The block whose update raises conv_count from
CONV_BLOCKS - 1 to CONV_BLOCKS sets the port's sticky CONV flag. CONV_BLOCKS =
0 (the reset value) never sets the flag, although the count still runs. Blocks
that do not update mse_avg leave conv_below and conv_count as they are, so a
dropped block neither breaks nor extends a run.

For example, a PAM-16 port has a mean symbol power of 85 level². With
CONV_EXP = 23 the threshold is 2^23 x 2^-26 = 0.125 level², an SNR at the
slicer of 28.3 dB, and CONV_BLOCKS = 1000 sets the flag once the average has
stayed below it for 1000 data blocks in a row.

Timing
~~~~~~

The monitors keep the contexts of the two feedback phases apart and square
one symbol per cycle in each phase. Times count from the cycle in which
``z_valid`` is high (Z) and from the cycle of the block's ``fbw_valid`` (X).

=================================================== ===================================
Event                                               Cycle
=================================================== ===================================
state read request (``slot_rd_valid``)              slot issue - 1
state read                                          slot issue (``slot_valid``)
far-end mark ``fe_valid``, for every filtered block Z + CEC_FE_LAT (12)
FAREND flag set                                     Z + 13
block-end write and CONV event                      X + CEC_MON_WR_LAT (14)
CONV flag set, new values seen by a state RAM read  X + 15
=================================================== ===================================

``fe_valid`` is raised for every block that has a z bundle, with ``fe_mark``
low unless the block is marked, and ``fe_phase`` repeats ``z_phase``. Block
exit is never earlier than Z + 16, so by then the mark has reached the feedback
unit's capture bank and the monitors have finished the block's training
averages. ``fbs_done_valid`` follows ``fbw_valid`` by one cycle, so the
block-end write comes 13 cycles after ``fbs_done_valid``, one cycle before
``post_done_valid`` (Cool-down and state RAMs).

Status words
~~~~~~~~~~~~

The monitors answer status reads of words 0x14 to 0x20 of a port's status
block:

====== ========== ==================================================================
Word   Name       Contents
====== ========== ==================================================================
0x14   MSE        mse_avg >> 16
0x18   RES_POWER  res_avg >> 16
0x1C   EST_POWER  est_avg >> 16
0x20   CONV       [0] conv_below, [27:16] conv_count
====== ========== ==================================================================

Status reads are served as Cool-down and state RAMs describes. A status read
meets the block-end write when it is requested at X + 13, or at X + 12 behind a
state read request, and then returns the values after that block. For example,
a CONV read that meets the write of a block that ends a run of 1,000 blocks
below the threshold shows 1,000 and bit 0 set. ``a_no_read_on_write`` in the
monitors' checker asserts that no state RAM read meets the write of its word.

Echo reduction
~~~~~~~~~~~~~~

RES_POWER and EST_POWER are averaged over the same blocks with the same shift
and in the same units, so software takes the echo reduction as

.. code-block:: text

   reduction (dB) = 10 log10(EST_POWER / RES_POWER)

It compares the power of the echo the canceller subtracts with the power of
what is left at the summing point. With the far end silent and the canceller
converged, the estimate is close to the echo and the figure approaches the echo
return loss enhancement, limited by the noise at the receiver. For example, an
echo of 0.1 of full scale rms gives EST_POWER near 0.01 x 2^34 = 1.7e8, and a
residual of 1e-4 of full scale rms gives RES_POWER near 172, so the reduction
reads 60 dB. The figure means little while the far end speaks, which is why
marked blocks are left out of both averages.

Timing and gain loops
---------------------

Every port has a timing loop and two gain loops. The timing loop correlates
each slicer error with the next decision, which measures the first precursor at
the slicer, and a PI filter moves the AFE's sampling phase in steps of 1/64 of
the symbol period until that precursor is zero. The AGC trims the gain g in
front of the slicer. The AFE gain loop steps the analog gain by 2^(1/4) (about
1.5 dB) when the raw samples get too large or too small for the converter. All
three run once per block in data mode only, the first two from the block's
output beats and the third from its raw peak.

The card is the timing master, so a port's receive signal has no frequency
offset, and the integrator of the PI filter is usually left off (KI = 31).

AFE gain compensation
~~~~~~~~~~~~~~~~~~~~~

An AFE gain step would change every sample that the echo canceller and the
equalizer have been trained on. The AFE interface therefore keeps n, the net
AFE gain position of each port in steps since its enable (signed, -8 to +7),
and scales every receive sample back to the gain at enable before it enters
the block buffer:

.. code-block:: text

   r_comp = sat(rnd(r_raw * C[n], 14), 16)
   C[n]   = round(2^14 * 2^(-n/4))

============ ======= ======= ======= ======= ======= ======= ======= =======
n            -8      -7      -6      -5      -4      -3      -2      -1
C[n]         65536   55109   46341   38968   32768   27554   23170   19484
n            0       1       2       3       4       5       6       7
C[n]         16384   13777   11585   9742    8192    6889    5793    4871
============ ======= ======= ======= ======= ======= ======= ======= =======

C is a 17-bit unsigned constant, and r_raw * C is formed exactly. At n = 0 the
result equals r_raw, so a port that never steps its AFE gain sees exactly the
samples of the bus. The history, the filters and the slicer all see r_comp.

n starts at zero when the port is enabled and changes only when the interface
drives a gain command for the port (Interface, TDM bus). A command up adds one
and a command down subtracts one, from the next symbol of the port on, and the
sample that travels with the command still uses the old n. The interface
clamps n to -8 and +7, and the loops never ask past the clamp.

A block is clipped when one of its samples is at full scale on the bus
(r_raw = 32767 or -32768), or when the sat clamps one of its samples, that is
when rnd(r_raw * C[n], 14) lies outside -32768 to 32767. A value that lands on
full scale without a clamp does not count. A block is also clipped when any of
the port's CEC_CLIP_HOLD (6) blocks before it was clipped by one of its own
samples, because the equalizer windows (up to Nff - 1 = 47 samples) and the
feedback decisions of those blocks still hold the clipped samples. The blocks
are counted in block order, dropped blocks included, and the hold restarts at
zero when the port is enabled. A held block does not start a hold of its own,
so the hold ends six blocks after the last block with a clipped sample.

Every case has the same effect. The ready event and the descriptor carry CLIP,
the port's CLIP flag is set, TUSER bit 4 is set on every beat of the block, the
block's feedback-state marks carry CLIP, and the block gives no gradient and no
loop update. A clamp also raises a saturation event from the AFE interface to
the output unit, which sets the port's SAT flag but no TUSER bit 5.

We count a clamp as a clip because the compensation hides an overload that the
AFE gain loop has stepped away from. A signal at 1.1 of full scale clips the
bus at n = 0. After two steps down the bus is clean, but r_comp is clamped in
every block, and without the rule those blocks would adapt the filters on a
clamped signal that at n = 0 would have been skipped.

Block buffer word
~~~~~~~~~~~~~~~~~

The block buffer word is 192 bits (CEC_BB_W). Bits 175 to 0 hold the eight
symbols with r_comp in place of the bus sample, bits 179 to 176 hold the
block's raw peak, and bits 191 to 180 are zero:

.. code-block:: text

   peak = min(max over s = 0..7 of |r_raw(s)|, 32767) >> 11       (0 to 15)

The peak is written together with the eighth symbol.

Loop arithmetic
~~~~~~~~~~~~~~~

The loops use the soft value soft(s) (Q7.8) and the slicer decision q(s) of
each symbol as they appear on the output beats, and q is the slicer output in
both modes. ``rnd`` and ``sat`` are those of Arithmetic, P is the PAM code of
the block's configuration, and every sum is exact. The saturation of I and A
sets no flag. For block k of a port:

.. code-block:: text

   m  = sum over s = 0..7 of q(s) * (2^8 q(s-1) - soft(s-1))            (25 bits)
   a  = sum over s = 0..7 of 2^(P+9) - |soft(s)|                       (20 bits)

The bracket is minus the slicer error of symbol s-1 in Q7.8, so m correlates
that error with the next decision, and a negative m means that the AFE samples
late. Symbol -1 is the last symbol of the port's previous block, taken from the
loop state, when the block does not start afresh and no block of the port was
dropped since that one (see Blocks that do not update). Otherwise
soft(-1) = q(-1) = 0. Timing detector and lock point below describes the
detector, its lock point and the equalizer taps it needs held.

The AGC compares every soft value with 2^(P+1) = M/2 slicer levels, the mean
absolute level of PAM-M when the M levels are equally likely. In Q7.8 that is
2^(P+9), so 512 for PAM-4 and 4096 for PAM-32. We use this fixed reference and
not the decision, because a decision-directed AGC has a false lock at PAM-4. At
half the gain the levels sit at +-0.5 and +-1.5, all four are decided as +-1,
and the sum of ``|q(s)| - |soft(s)|`` averages zero. The fixed reference needs
the levels to be equally likely over the blocks that the AGC averages.

A data-mode block whose marks, as the feedback unit writes them at block exit
(``fbw_marks``), show neither CLIP nor FAREND is an update block:

.. code-block:: text

   PI filter (update block and PLL_ON):
     I1 = sat(I + rnd(m, KI), 32)
     A1 = sat(A + rnd(m, KP) + I1, 32)
     d  = (pos - CENTER) mod 2^16, as a signed 16-bit value
     if A1 >=  2^THRESH:
       if WINDOW > 0 and d >= WINDOW:  refused,   A' = A1 - H, I' = min(I1, 0)
       else:                           command 01 (later),   A' = A1 - H, I' = I1
     elif A1 <= -2^THRESH:
       if WINDOW > 0 and d <= -WINDOW: refused,   A' = A1 + H, I' = max(I1, 0)
       else:                           command 11 (earlier), A' = A1 + H, I' = I1
     else:                             no phase command,     A' = A1,     I' = I1
     where H = 2^(THRESH-1), or 1 at THRESH = 0
   otherwise I' = I, A' = A and no phase command.
   EDGE' = 1 if refused, 0 if a phase command is sent, EDGE otherwise.

   AGC (update block and AGC_ON):
     s  = g(k) + rnd(a, AGC_STEP)
     g' = min(max(s, 1), 2^18 - 1)
     CLAMP' = 1 if s < 1 or s > 2^18 - 1, else 0
   otherwise CLAMP' = CLAMP.

   AFE gain step (data-mode block without FAREND, AFE_GAIN_ON, not held off):
     if peak >= RAW_HIGH and n > -8:                 gain command 11 (down), n' = n - 1
     elif no CLIP and peak < RAW_LOW and n < 7:      gain command 01 (up),   n' = n + 1
     else:                                           no gain command
   otherwise no gain command.

Here n is the loop state's own n, pos its phase position, peak the block's raw
peak from the block buffer word, and WINDOW and CENTER the fields of the
block's LOCK register. KP, KI, AGC_STEP and THRESH are shift counts from 0 to
31. KI = 31 holds I, because rnd(m, 31) is zero for every 25-bit m. A1 never
reaches 2^31, so THRESH = 31 gives no later command, but it still gives an
earlier command once A1 has saturated at -2^31, so only PLL_ON turns the phase
commands off. A clipped data-mode block may still step the AFE gain down,
because a port that clips in every block would otherwise never leave clipping,
but it never steps the gain up.

A refused command takes H out of A exactly as a sent one does, so the
accumulator does not wind up against the window edge, and a loop pinned there
refuses again each time A crosses the threshold. A refusal also clears the
part of the integrator that pushes past the edge, because with KI below 31 the
integrator would otherwise keep growing while the loop is held and never
unwind once the lock comes back (design review L-27). Every refusal sets the
port's LOCK flag through ``loop_flag_lock``, and every AGC update that clamps
sets SAT through ``loop_flag_sat``. As an example, take CENTER = 0 and
WINDOW = 3 with the phase position at 3. A later command is refused (d = 3),
an earlier one is sent and leaves the position at 2, and a later command is
then sent again, to 3.

A command takes only half the threshold out of A, which gives the phase loop
its hysteresis. After a later command A holds about 2^(THRESH-1), so the next
later command needs another 2^(THRESH-1) and an earlier one needs A to fall by
1.5 x 2^THRESH. The lock rarely sits exactly on one of the AFE's phase steps,
so the detector's mean is not zero on either neighbouring step, and a loop that
took the whole threshold out would step back and forth between them at a rate
set by that mean. The hysteresis cuts that rate by about a third and lets a run
of steps the same way, as after a phase step of the line, go twice as fast
(Data-mode figures gives the command counts). For example, at THRESH = 11 a
later command at A1 = 2,100 leaves A' = 1,076. Another later command comes when
A reaches 2,048 again, while an earlier one waits for -2,048, 3,124 below.

The gain step is chosen from the raw peak only, and g is not changed by it. The
compensation keeps the signal at the filters and the slicer where it was, so a
correction of g by the step ratio would move the slicer levels instead.

Gain step hold-off
~~~~~~~~~~~~~~~~~~

A gain command of block k reaches the AFE from block k+3, so blocks k+1 and
k+2 were sampled at the old gain and would ask for the same step again. Such a
block is held off and makes no gain command, and its phase command is not
affected. The loop state keeps gain SEQ, the SEQ of the last block that made a
gain command, and a gain valid bit:

.. code-block:: text

   held off = gain valid and drops < 2 and (SEQ - gain SEQ) mod 16 is 1 or 2

   block makes a gain command:   gain SEQ' = SEQ, gain valid' = 1
   block is held off:            gain SEQ' = gain SEQ, gain valid' = 1
   any other block:              gain SEQ' = gain SEQ, gain valid' = 0

These rules apply to every block that reaches the loops, in either mode. drops
is the port's drop count (Blocks that do not update). After one dropped block
the SEQ difference is still exact, so when block k+1 is dropped, block k+2 is
held off and block k+3 is not. After two or more the last gain command is
already in effect, and a SEQ difference that has wrapped round to 1 or 2 never
holds a block off. For example, with RAW_LOW = 8, RAW_HIGH = 12 and a raw peak
of 25000 (peak 12), block k steps down, blocks k+1 and k+2 still read 12 and
are held off, and block k+3 reads about 21000 (peak 10), so the gain settles
after one step.

Gain of a block and start of a run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gain that block k hands to the feedback unit, and the g that it writes back
to the loop state, are:

.. code-block:: text

   g(k) = g of the loop state                 data mode, AGC_ON, not afresh
   g(k) = GAIN of the block's configuration   otherwise

   g' from the AGC                            update block with AGC_ON
   g' = g(k)                                  any other data-mode block
   g' = g of the loop state                   echo-training block

With AGC_ON clear the GAIN register sets the gain block by block, and echo
training always runs at GAIN. The gain that the AGC reached waits in the loop
state during training and is used again from the next data-mode block with
AGC_ON. For example, a port whose AGC has raised g to 1024 is committed to echo
training with AGC_ON still set. Its training blocks use GAIN (say 256), so the
echo gradients keep the scale the steps were set for, and its first data-mode
block after training uses 1024 again.

A new configuration does not restart the loops. A block starts afresh when it
is the first block of a run to reach the loops: block 0 after an enable
(FILL = 0), or, when block 0 was dropped, the port's next normal slot. The
history-only job of block 0 (FILL = 0) sets a restart bit of the port in the
loops unit, and the port's next normal slot starts afresh and clears it, as
does any normal slot with FILL = 0. A block that starts afresh uses the initial
state in place of the port's loop state word: g = GAIN of its configuration,
I = A = 0, n = 0, phase position and counts zero, no last symbol, and gain
valid, EDGE and CLAMP clear. Block 1 after a dropped block 0 thus starts
exactly as block 0 would have.

Blocks that do not update
~~~~~~~~~~~~~~~~~~~~~~~~~

* An echo-training block uses GAIN as g(k), keeps the loop state's g, I, A and
  n, sends no command and still stores its last symbol. With d = 0 its error
  is g(k) times z.
* A data-mode block marked CLIP or FAREND keeps g, I and A, sends no phase
  command and still stores its last symbol. A FAREND mark also blocks the gain
  step, and a CLIP mark allows only a step down.
* A dropped block never reaches the loops, but its history-only job raises the
  port's drop count by one, saturating at 3. The port's next normal slot takes
  the count at issue and clears it. A block with a count of 1 or more uses zero
  for symbol -1, and a block with a count of 2 or more is never held off, so
  no run of drops, 16 or more included, leaves a stale symbol -1 or a stale
  hold-off. The 48 counts are registers beside the restart bits and are cleared
  by reset.

Loop state
~~~~~~~~~~

Each port's loop state is one RAM word of 192 bits, read at slot issue (normal
slots only) and written once, after the block's last output beat. The 48
restart bits and the 48 drop counts of two bits are registers beside the RAM.

==================== ====== ======================================================
Field                Bits   Meaning
==================== ====== ======================================================
g                    18     g' of the block, UQ10.8
I                    32     integrator, signed
A                    32     phase accumulator, signed
n                    4      AFE gain position after every command sent so far
phase position       16     later commands minus earlier commands, wraps
phase steps          16     phase commands sent, wraps
gain steps           16     gain commands sent, wraps
last soft            16     soft(7) of the block
last decision        6      q(7) of the block
gain SEQ             4      SEQ of the last block that made a gain command
gain valid           1      gain SEQ can still hold off a block
EDGE                 1      the window refused a phase command since the last one sent
CLAMP                1      the last AGC update clamped g
level sum            8      sum of the raw peaks P of the current group
level top            4      largest P of the current group
level count          4      blocks of the current group so far
level mean           8      sum of P over the last complete group (RX_LEVEL MEAN)
level peak           4      largest P of the last complete group (RX_LEVEL PEAK)
level valid          1      a group of ``CEC_RX_LEVEL_BLOCKS`` has completed in this run
==================== ====== ======================================================

The level fields follow the interface document (Status block, RX_LEVEL). At
the 16th block of a group the sum and largest P move to mean and peak, and
sum, top and count start again from zero.

"Sent" means requested from the AFE interface. Every request reaches the AFE
unless the port is stopped first, and a stop ends the run of the loops too.

Commands
~~~~~~~~

A block makes at most one request, which carries the phase and the gain
command together, and only when one of them is not 00. The AFE interface keeps
two pending commands per port, one for even and one for odd block numbers. The
command of block k is driven with symbol 8(k+2)+7, the last symbol of block
k+2, and the AFE applies it from the first symbol of block k+3. The command
lines are registered, so the request must reach the interface at least two
cycles before the port's TDM slot that carries symbol 8(k+2)+7.

Block k is issued before its deadline, at most one block period after it is
ready. Symbols arrive only in the port's own TDM slot, so at an unchanged
PERIOD the slot of symbol 8(k+2)+7 comes no earlier than one block period minus
47 cycles after that deadline. At the shortest block period of 512 cycles the
request therefore has more than 460 cycles after the deadline, which covers the
longest slot (86 cycles), the feedback unit and the update stages several times
over. After a rate increase, block k issues before block k+1 is ready or before
its deadline capped a quarter of the new block period later (Ready events and
stops). The slot of symbol 8(k+2)+7 then still comes at least three quarters of
the new block period minus 47 cycles, more than 330 cycles, after the issue.
The AFE interface checker asserts that every request of a running port arrives
before its target block ends and is then driven with that block's last symbol.

A loop step therefore shows in block k+3 at the earliest. The loop state has
already counted it at the end of block k, so n in the loop state runs up to two
blocks ahead of the interface's n.

Unit timing
~~~~~~~~~~~

Relative to the slot's first cycle t0 and to the feedback unit's
``fbs_done_valid`` of the block:

=================================== =============================================
Event                               Cycle
=================================== =============================================
loop state read request             t0 - 1 (``slot_rd_valid``)
loop state read                     t0 (normal slots)
restart bit set                     t0 (history-only job with FILL = 0)
raw peak leaves the block buffer    t0 + 1
loop_gain_valid to the feedback     t0 + 2, with fbs_valid
unit
block's last beat                   fbs_done_valid - 1 in the feedback unit
loop state write, command request,  last beat + 8
loop flags
post_done_valid                     fbs_done_valid + CEC_POST_LAT (14)
=================================== =============================================

The read address register of the loop state RAM is loaded from the scheduler's
request (``slot_rd_valid``, ``slot_rd_port``) at t0 - 1 and from a status read
in any other cycle, and the write comes straight from the output registers of
the update stages. Status reads are served as Cool-down and state RAMs
describes. A read returns the state written by the port's last block, and zero
for a port that has not finished a block since reset. After an enable the words
keep the previous run's values until the first block of the new run has
written its state, even when that block starts afresh.

The update stages show the write a cycle ahead, so the unit drops a read that
would meet the write of the same word while it still registers the read
enable. A status read meets the write when it is requested at last beat + 7,
or + 6 behind a state read request. ``a_no_read_on_write`` and
``a_slot_ram_read`` in the loops checker assert both rules.

Timing detector and lock point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let c be the response from a far-end symbol to the slicer input, formed by the
line, the AFE phase, the equalizer and g, with c(0) = 1 at the cursor, c(-1)
the first precursor and c(1) the first post-cursor. The slicer error of symbol
n-1 holds c(-1) a(n), and the feedback filter does not touch it, because it
only subtracts terms of decisions older than the symbol it corrects. For
independent equally likely symbols and correct decisions the mean of m is
therefore

.. code-block:: text

   E[m] = -8 * 256 * E[q^2] * c(-1)

whatever the feedback taps are doing. The timing loop locks where c(-1) = 0,
the sampling phase at which the first precursor at the slicer input vanishes.
The equalizer taps before the cursor shape c(-1) as much as the phase does, so
while the timing loop runs they are held at the values that the equalizer
learned before (Equalizer reference tap), and the lock is then unique. The taps
after the cursor change c(-1) only through the second precursor of the line,
which is below 2% of the cursor on every test loop, and the feedback taps not
at all.

We do not use a Mueller-Muller detector. On the soft value it sees
c(1) - b1 - c(-1), so an adapting first feedback tap moves its zero. Its
unbiased forms (on g z, or on the slicer input with the term of b1 added back)
ran to the end of the phase range in the double model once the feedback filter
adapted, with the equalizer at a unit cursor (c(-1) up to 0.38 on the 2 km
loop), and had no lock at all with adapting precursor taps, which null c(-1)
and leave the detector chasing c(1) = 0.

Equalizer reference tap
~~~~~~~~~~~~~~~~~~~~~~~

MODE.REF names one equalizer tap f(REF) as the cursor, and MODE.HOLD keeps it.
In a data-mode block of a port with HOLD set, the adaptation unit writes back
neither the gradient nor the leakage of f(REF), and with PLL_ON also set it
holds f(0) to f(REF-1) in the same way. The words are read and used as usual,
and their write enables are cleared as for a frozen filter, so the held words
stay exactly as software wrote them or as the last adapting block left them.
Echo-training blocks and ports with HOLD clear are not affected, and a REF at
or past Nff holds nothing but the taps below it.

The held cursor leaves the gain to the AGC alone. When the cursor adapts, the
equalizer and g trade gain freely, and in the double model g ran down to its
floor of 1 while the equalizer taps grew. The held precursor taps remove the
family of equilibria between the equalizer and the phase. With REF = 0 only the
cursor is held, and the lock is the line's own zero of the precursor, which
lies 50 to 64 or more phase steps early on the test loops, so REF must leave
room for the precursor taps. We use REF = 3.

Timing loop acquisition
~~~~~~~~~~~~~~~~~~~~~~~

The detector gain Kd is the mean of -m per block for a sampling instant one
phase step late. With E[q^2] the mean square level (5 for PAM-4),

.. code-block:: text

   Kd = 8 * 256 * E[q^2] * (c(-1) at one step late - c(-1) at the lock)

A Nyquist (sinc) pulse at PAM-4 gives Kd = 160.

The acquisition test uses PAM-4 in data mode with no feedback taps, the AGC and
AFE gain loops off, and LOOP with PLL_ON, KP = 3, KI = 31 and THRESH = 8. The
equalizer is frozen with f(1) = 2^22 and f(0) = -2^22 p(-1) / p(0), where p is
the plant's far-end pulse at the reference phase, so that c(-1) is zero there
and the cursor is f(1). On the 300 m loop this gives Kd = 95. The AFE starts
eight phase steps late or early. The test passes when PHASE_POS reads -8 plus
or minus 1 (or +8 plus or minus 1) by block 64 after the enable and stays
within that range to the end of the run, and the plant's pulse gives a Kd
between 60 and 320.

We worked this loop block by block with a linear detector (m = -Kd times the
offset in steps) and the three-block delay of every command. Each command takes
128 out of A, so a run of commands the same way needs only 128 each. For Kd
from 60 to 170 the offset is within one step by block 30 (Kd = 60 is the
slowest, Kd = 95 takes 19 blocks), and it never passes zero. From Kd = 175 on,
the commands come faster than the delay lets the detector see their effect, and
the offset passes zero by up to five steps (at Kd = 320) before it is within
one step by block 32. The data-mode settings of the bring-up divide the loop
gain by 16 or more, so there the same holds for a Kd up to 2,800.

Bring-up
~~~~~~~~

Software brings a port up in four steps. A level step first sets the AFE gain
so that the receive samples have room to rise. The equalizer then learns, at
whatever phase the AFE has, with the timing loop off. The canceller is trained
through that equalizer with the far end silent, and the port goes to data mode
with every filter adapting and both loops on. No phase step comes between
training and data mode, because the lock is the phase at which the equalizer
was learned.

The compensation scales every sample back to the AFE gain at enable, so the
AFE gain loop cannot make room once the filters are learned, and step 0 makes
it before anything is learned. With both transmitters on, the port runs in
data mode with every filter frozen and only the AFE gain loop on:

============ ===================================================================
Setting      0. Level step
============ ===================================================================
line         far end on, own transmitter on
mode         data
MODE         freeze ec, ff and fb
LOOP         AFE_GAIN_ON, RAW_LOW = 0, RAW_HIGH = 11, PLL_ON and AGC_ON clear
length       until the gain step count of AFE_GAIN is unchanged for 256 blocks
then         commit mode off, wait until STOPPING clears, enable for step 1
============ ===================================================================

The AFE steps down by 1.5 dB after every block whose raw peak is 11 or more
(0.6875 of full scale), apart from the two blocks of hold-off after each step,
and never steps up. The enable of step 1 restarts n at zero, so the lower AFE
gain becomes the reference of the compensation, and p(0) and Pf below are
those at that gain, where every step down has divided p(0) by 2^(1/4).

The cursor C that step 1 writes to f(REF), and the GAIN that goes with it,
follow the cursor rule of Interface, Bring-up. Range of g gives its reason.

============ ============================== ================================ ================================
Setting      1. Equalizer acquisition       2. Echo training                 3. Data mode
============ ============================== ================================ ================================
line         far end on, own transmitter    far end silent, own transmitter  both on
             silent                         on
mode         data                           echo training                    data
TAPS         Nec at least the echo span     same                             same
             plus Nff - 1
pool         f(REF) = C, other equalizer    equalizer and feedback taps as   as left by step 2
             and feedback taps 0            step 1 left them
MODE         REF = 3, HOLD, freeze ec       REF = 3, HOLD, freeze ff and fb  REF = 3, HOLD, no freeze
STEP         ff start = final = Sf, fb      ec 2 to 7 (reset values)         ff Sf + 4, fb Sb + 4, ec 7 + G
             start = final = Sb
GEAR         interval 0, leakage 0          interval 1024                    interval 1024
GAIN         estimate of 2^30 (M-1) /       256                              g read from LIVE_GAIN
             (p(0) C)
LOOP         AGC_ON, AGC_STEP Sa            AGC_ON, AGC_STEP Sa, PLL_ON,     same as step 2
                                            KP = 4 + 2P, KI = 31,
                                            THRESH = 11
MON          CONV_BLOCKS and CONV_EXP of    RES_AVG = 6                      as the port needs
             Interface, Bring-up
length       until CONV, with the minimum   until 63 dB over APB, with the   from then on
             of Interface, Bring-up         minimum of Interface, Bring-up
============ ============================== ================================ ================================

Here P is the PAM code, G = round(log2(g / 256)), and Sa is the AGC step of the
bring-up rule of Interface, Bring-up, worked out from the GAIN of step 1 and
used in steps 1 to 3. Sf = round(9 + log2(16 Pf g Nff / 256)), where Pf is the
far-end power at the AFE in full scale squared, and Sb = 4 + 2P. Step 1 holds
the gear at zero so that step 2 starts its own gear shift. In step 2 the loops
are held by the mode, so PLL_ON takes effect from step 3. Interface, Bring-up
gives the condition that ends each step and its time-out.

The echo step of step 3 is raised by G because the slicer error is g times
larger than in training, where g is 256. Without it the canceller diverged in
every PAM-16 and PAM-32 run of the double model.

Phase steps and the echo path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase step moves the sampling instant of the echo as well as that of the
far-end signal, and unlike a gain step it is not compensated. Every echo tap
changes by about the step times the slope of the echo response at that tap.
For an echo whose energy lies below half the symbol rate the change is at most
pi/64 of the path, so one step can raise the residual echo of a canceller at
60 dB to about 26 dB below the echo until the data-mode adaptation has
followed. The bring-up therefore makes no phase step between training and data
mode, and in data mode the steps are rare (at most about one per 800 blocks at
THRESH = 11) and the canceller adapts through them (Residual echo after phase
commands). A port whose echo filter is frozen in data mode keeps PLL_ON clear.

Signals between units
---------------------

Every unit takes ``clk`` and ``rst``. A ``_valid`` signal is a one-cycle pulse
unless stated otherwise. Vectors of per-word or per-symbol values put index 0 in
the low bits.

Scheduler outputs (cec_sched)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== ====== ========================================================
Signal             Width  Meaning
================== ====== ========================================================
slot_valid         1      first cycle of a slot or history-only job
slot_desc          259    descriptor, from registers, held until the next slot_valid
slot_busy          1      a slot or job occupies this cycle (for the busy counter)
now                16     free-running timestamp
issue_valid        1      a block was issued or dropped (to control)
issue_port         6
issue_gen          1
overrun_valid      1      a block missed its deadline (to monitors)
overrun_port       6
port_active        48     per port: a ready block waits or a slot is cooling down
cfg_rd_port        6      configuration read (to control), data two cycles later
cfg_rd_gen         1
credit_take        1      reserves eight output beats (with slot_valid)
================== ====== ========================================================

Row sequencer (cec_row_seq), at read time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== ====== ========================================================
Signal             Width  Meaning
================== ====== ========================================================
seq_valid          1      a row is read this cycle
seq_first          1      first row of the slot
seq_last           1      last row of the slot
seq_phase          1      descriptor PHASE
seq_row            6      row index c
seq_addr           13     pool word address of word 0
seq_kind           16     two bits per word, CEC_KIND_*
seq_fb_idx         32     four bits per word, feedback tap index j-1 for FB words
================== ====== ========================================================

Row bus (cec_coef_store), ROW_LAT cycles after the read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row bus repeats every ``seq_*`` signal under the prefix ``row_`` with the row's
eight words in ``row_words`` (192 bits). The history store drives the windows
in the same cycle:

================== ====== ========================================================
Signal             Width  Meaning
================== ====== ========================================================
win_tx             78     W[m] = x(8k - 6c - 5 + m), m = 0 to 12
win_rx             144    V[m] = r(8k - 2c - 1 + m), m = 0 to 8
win_tx_grad        78     x(8(k-1) - 6c - 5 + m)
win_rx_grad        144    r(8(k-1) - 2c - 1 + m)
================== ====== ========================================================

Echo lane (j, s) multiplies W[s - j + 5] by word j, and equalizer lane
(j, s) multiplies V[s - j + 1] by word 6 + j. Entries from before the port's
enable are zero.

Coefficient store write-back port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== ====== ========================================================
Signal             Width  Meaning
================== ====== ========================================================
wb_valid           1      exactly WB_DELAY cycles after the row's read
wb_addr            13     same row address as the read
wb_words           192
wb_mask            8      word write enables
================== ====== ========================================================

Other links
~~~~~~~~~~~

========================= ============ =========== ================================================
Link                      From         To          Signals
========================= ============ =========== ================================================
block ready               afe_if       sched       rdy_valid, rdy_port, rdy_buf, rdy_gen, rdy_clip
block buffer read         hist_store   afe_if      bb_rd_en, bb_rd_port, bb_rd_buf, a cycle before the
                                                   read; bb_rd_data two cycles after the request,
                                                   also taken by loops (raw peak),
                                                   held until the next read
history-only job read     sched        hist_store  job_rd_valid, job_rd_port, job_rd_buf, two cycles
                                                   before the job's slot_valid
slot state read           sched        fb_state,   slot_rd_valid, slot_rd_port, slot_rd_buf, in the
                                       loops, mon, cycle before a normal slot's slot_valid
                                       hist_store
port run state            ctrl         afe_if,     port_run[47:0], port_gen[47:0]
                                       sched
port stop                 ctrl         afe_if,     stop_valid, stop_port
                                       sched
configuration read        sched        ctrl        cfg_rd_port, cfg_rd_gen; cfg_rd_data two cycles
                                                   later, from a register
period read               sched        ctrl        per_rd_port, per_rd_gen; per_rd_data next cycle
accepted change           ctrl         sched       chg_valid, chg_port, chg_period (new PERIOD)
pool access               ctrl         coef_store  pool_req_valid, pool_req_write, pool_req_addr,
                                                   pool_req_wdata; pool_resp_valid, pool_resp_rdata
                                                   from a register, two cycles after the bank access
gap request               coef_store   sched       gap_req (level until the gap starts), gap_ack
clear done                coef_store   ctrl        clear_done (level)
feedback-state read data  fb_state     fb, adapt   fbs_valid, fbs_phase, fbs_data (t0 + 2)
feedback-state write      fb_slicer    fb_state,   fbw_valid, fbw_port, fbw_mod3, fbw_dec, fbw_err,
                                       loops, mon  fbw_marks
feedback-state done       fb_state     loops       fbs_done_valid, fbs_done_port, in the cycle of the
                                                   state RAM write
post done                 loops        sched       post_done_valid, post_done_port (cool-down end)
z bundle                  ff_array     fb_slicer,  z_valid, z_phase, z_values, z_est, z_sat
                                       mon
far-end mark              mon          fb_slicer   fe_valid, fe_phase, fe_mark (Z + CEC_FE_LAT)
monitor flags             mon          out_mon     farend_valid, farend_port, conv_valid, conv_port
status read               ctrl         loops, mon  stat_rd_valid, stat_rd_port, stat_rd_word[3:0];
                                                   stat_rd_ack, stat_rd_data[31:0]
output beats              fb_slicer    out_mon,    beat_valid, beat_data (CEC_BEAT_W)
                                       loops
credit                    out_mon      sched       credit_ok (room for one more block)
saturation events         fb_slicer,   out_mon     ``*_sat_valid``, ``*_sat_port``
                          adapt,
                          afe_if
lane count                ff_array     ctrl        lane_count (productive lanes this cycle)
flags and counters        out_mon      ctrl        port_flags[287:0], overrun counts by port select
========================= ============ =========== ================================================

A beat is {user[7:0], last, port[5:0], decision[5:0], soft[15:0]} from bit 36
down to bit 0.

Loops, AFE interface and feedback capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== ======= ==================== ================================================================
Signal             Width   From, to             Meaning
================== ======= ==================== ================================================================
loop_gain_valid    1       loops to fb          gain of a normal slot, exactly t0 + 2 (with fbs_valid)
loop_gain_phase    1                            feedback phase of the slot (descriptor PHASE)
loop_gain          18                           g(k), UQ10.8
cmd_req_valid      1       loops to afe_if      a command for block cmd_req_seq + 2 of the port
cmd_req_port       6
cmd_req_seq        4                            SEQ of the block that made the command
cmd_req_phase      2                            00 none, 01 later, 11 earlier
cmd_req_gain       2                            00 none, 01 up, 11 down
afe_sat_valid      1       afe_if to out_mon    a compensated sample was clamped
afe_sat_port       6
loop_flag_valid    1       loops to out_mon     a block's loop update raised a flag, with the loop state write
loop_flag_port     6
loop_flag_lock     1                            the window refused the block's phase command (LOCK flag), zero
                                                without loop_flag_valid
loop_flag_sat      1                            the AGC clamped the block's g' (SAT flag), zero without
                                                loop_flag_valid
fe_valid           1       mon to fb            far-end decision of a block, exactly CEC_FE_LAT (12) cycles
                                                after the block's z_valid
fe_phase           1                            feedback phase of the block (z_phase)
fe_mark            1                            the block is far-end, ORed into FAREND of fbw_marks
stat_rd_valid      1       ctrl to loops, mon,  status read of the block at 0x2000 + 0x40 p (pulse)
                           afe_if
stat_rd_port       6
stat_rd_word       4                            word index, byte offset / 4
stat_rd_ack        1       loops to ctrl        answer for words 0 to 4, 9 and 11, three to five cycles later
stat_rd_data       32                           word value with stat_rd_ack, zero otherwise
================== ======= ==================== ================================================================

The feedback unit takes a block's gain from ``loop_gain``, captured by phase
into the slot's capture bank as ``fbs_data`` is, and not from the descriptor's
GAIN. The far-end mark is captured by phase as well. It belongs to the block
whose ``z_valid`` of that phase came last, because the z bundles of one phase
are at least 16 cycles apart, and it reaches ``fbw_marks`` at that block's
exit, never earlier than z_valid + 16.

The loops unit answers words 0 to 4, 9 and 11 and stays silent for the others.
The AFE interface answers word 10 (AFE_STATE) on the same link, as the
interface document gives it (Status block, AFE_STATE):

====== =========== ====================================================
Word   Name        Fields
====== =========== ====================================================
0      LIVE_GAIN   [17:0] g
1      AFE_GAIN    [3:0] n, signed; [31:16] gain steps
2      PHASE_POS   [15:0] phase position, signed; [31:16] phase steps
3      LOOP_INTEG  [31:0] I
4      LOOP_ACC    [31:0] A
9      LOCK_STATUS [0] EDGE; [1] CLAMP
11     RX_LEVEL    [3:0] level peak; [15:8] level mean; [19:16] level
                   count; [24] level valid
====== =========== ====================================================

Data-mode performance
---------------------

Data-mode figures
~~~~~~~~~~~~~~~~~

These figures come from ``make loop-run``, which runs the double-precision
model with its loops closed through a plant built like the testbench's. It
covers the five RLC loops of the test cases (300 m, 1,200 m, 2 km, 3.5 km and
6 km) at PAM-4, 16 and 32 with 0, 8 and 16 feedback taps, with the noise 70 dB
below the echo and the settings of Bring-up. Each figure holds for all three
feedback lengths. A step is applied after 20,480 blocks of data mode and
followed for 20,480 more. The phase figures count PHASE_POS in 256-block
means, and the MSE figures compare the mean over the next 4,096 blocks with the
mean over the 4,096 blocks before the step. The residual echo is taken as the
bring-up test takes it, with the echo and the residual both passed through the
equalizer taps that filtered each block. The AGC step Sa of these runs is one
step above the nearest one on the 300 m loop, at PAM-4 on the 2 km and 6 km
loops, and at PAM-16 and 32 on the 3.5 km loop, and the nearest one elsewhere.
The table's runs leave out step 0 of the bring-up (Far-end level steps gives
the difference). The cases that ``make loop-run`` runs with ``--echo-follow``
are a trial of the double model (Residual echo after phase commands) and give
none of the figures.

====================================== =========================================================================
Figure                                 Value
====================================== =========================================================================
steady data mode                       PHASE_POS stays within one step of the phase at the end of step 1 (two
                                       adjacent values) for 20,480 blocks, with at most one command per 500
                                       blocks on average
phase step of 4 late or early, PAM-4   back within one step by block 1,024, and the MSE within 1 dB from block
                                       2,816, on all five loops (on the 6 km loop not at every seed, see below)
phase step of 4 of the line (far end   back within one step by block 256 on three loops, by block 2,304 (early)
only), PAM-4, 8 feedback taps          and 5,120 (late) on the 3.5 km loop and by block 3,072 (early) and 256
                                       (late) on the 6 km loop, and the MSE within 1 dB from block 1,280 to
                                       1,792 (300 m), 768 (1,200 m) and 3,328 to 14,336 on the other three loops
phase step of 4, PAM-16                back within one step by block 1,280 and the MSE within 1 dB from block
                                       9,984 on the 300 m and 1,200 m loops
far-end level step of 3 dB             MSE within 1 dB from block 1,536 at PAM-4 on all five loops, up or down,
                                       and after a rise at PAM-16 from block 15,360 on the 300 m and 1,200 m
                                       loops (not met after a rise on the 300 m loop, or after a drop on the
                                       2 km, 3.5 km and 6 km loops, see below)
residual echo in data mode             40.1 to 47.5 dB below the echo over 20,480 blocks at PAM-4, and at PAM-16
                                       on the 300 m and 1,200 m loops, and 33.3 to 41.2 dB over the lowest 768
                                       blocks, set by the phase commands (see Residual echo after phase
                                       commands)
====================================== =========================================================================

The lock needs decisions that are right, so the figures cover only the cases
without decision errors. ``loop_run`` counts the decisions of data mode against
the far-end symbols. In 163,328 symbols of steady data mode there was no
decision error at PAM-4 on all five loops or at PAM-16 on the 300 m and 1,200 m
loops. PAM-16 on the 3.5 km and 6 km loops makes 2 to 9% decision errors, and
PAM-16 on the 2 km loop and PAM-32 on the four longer loops make 38% to 80%, so
their phase and MSE figures mean little. PAM-32 on the 300 m loop makes 0.2%,
against 1.6 to 1.9% at the nearest AGC step, so most of its errors there come
from the wander of g. PAM orders by loop and SNR gives the cases with step 0
and the cursor rule, and with the noise raised.

Steady data mode
^^^^^^^^^^^^^^^^

The MSE register (in 2^-26 level²) settles near

.. code-block:: text

   MSE = 2^26 * E[q^2] * (2.5 * 10^(-SNR/10) + F)

where SNR is the far-end power over the noise power at the AFE in dB and F is
the residual of the equalizer, the feedback filter and the canceller in steady
data mode. A port is within 2 dB of the formula. The runs gave these values of
F over 0, 8 and 16 feedback taps, from the MSE over the 20,480 blocks of steady
data mode:

=========== ================= =================
Loop        PAM-4             PAM-16
=========== ================= =================
300 m       1.8e-4            1.7e-4
1,200 m     2.5e-4 to 2.9e-4  2.4e-4 to 2.6e-4
2 km        2.2e-3 to 3.5e-3  (no lock)
3.5 km      8.0e-4 to 9.4e-4  (decision errors)
6 km        5.2e-4 to 6.4e-4  (decision errors)
=========== ================= =================

Step 0 steps the AFE down on the 300 m and 6 km loops, which raises GAIN and in
most of their cases lowers Sa by one. A port brought up through step 0
therefore has F = 2.6e-4 (PAM-4) and 3.0e-4 (PAM-16) on the 300 m loop and
7.6e-4 to 7.9e-4 at PAM-4 on the 6 km loop (the runs with step 0 of ``make
loop-run LOOP_LIST=level``). The CONV threshold of the bring-up is taken from
these.

On the 1,200 m loop with 8 feedback taps and the noise raised, the model gave
these MSE values:

========= ============ ============ ============ ============ ============
PAM       SNR 20 dB    25 dB        30 dB        35 dB        40 dB
========= ============ ============ ============ ============ ============
PAM-4     7.2e6        2.4e6        8.3e5        3.3e5        1.7e5
PAM-16    (no lock)    (no lock)    1.4e7        5.6e6        2.8e6
========= ============ ============ ============ ============ ============

Over 20,480 blocks of steady data mode the MSE averaged over 4,096 blocks stays
within 3.1 dB (PAM-4, 2.6 dB on all but the 3.5 km loop) and 2.2 dB (PAM-16,
300 m and 1,200 m) of its lowest value. The hysteresis of the timing loop
widens this spread (from 1.7 and 1.6 dB without it), because the loop stays
longer on each of the two steps either side of the lock and fewer visits fall
in one window. The slower AGC of the bring-up rule widened it again (from
1.8 dB), mostly on the 300 m and 6 km loops, while it lowered the means.

Over a few hundred blocks the MSE moves much more, and most of that comes from
the AGC. Its fixed reference sees the levels of only eight symbols a block, so
g wanders around its mean, and a gain error of x gives every symbol a an error
of x a. At PAM-16, where E[a²] is 85, an error of a few percent weighs as much
as F. On the 1,200 m loop at seed 29, for example, g fell from 25,500 to 24,400
over about 100 blocks while the timing loop made no command, and those blocks
had an MSE near 2 x 10^7.

The wander grows with the AGC's loop gain, so the bring-up rule of Interface,
Bring-up takes the larger of the two shifts around log2(2^(P+18) / GAIN) and
not the nearest. Where the rule lies one above the nearest step, F fell by
about half on the 300 m loop, from 3.7e-4 (PAM-4) and 3.4e-4 to 3.5e-4
(PAM-16), by about a third at PAM-4 on the 6 km loop, from 8.4e-4 to 9.9e-4,
and by a few percent at PAM-4 on the 2 km loop (``make loop-run``). The nearest
step also changes from 6 to 5 at GAIN = 2^14.5 (23,170) at PAM-16, between the
21,250 that ``loop_run`` estimates for the PAM-16 port of the 1,200 m loop and
the 24,258 of the bring-up test, so it gave the test's port twice the loop gain
of the double model's runs. The rule gives both Sa = 6.

``make loop-run LOOP_LIST=seeds`` runs the bring-up test's two 1,200 m ports
with 8 feedback taps through step 0 and the cursor rule, with step 1 ended on
CONV, at seeds 1 to 100. It compares the data-mode MSE with the formula
(F = 3.0e-4, as the test takes it) over the two windows that the test checks on
the port that enters data mode last, and over 4,096 blocks. The counts in
parentheses are the seeds more than 3 dB over the formula:

========= ============ =================== =================== ========== =================
PAM       AGC_STEP,    Blocks 768 to       Blocks 256 to       Seeds with 4,096-block
          steps 1 to 3 1,023 (dB)          1,023 (dB)          decision   means (dB)
                                                               errors
========= ============ =================== =================== ========== =================
PAM-4     6, 6         -6.27 to +3.72 (3)  -4.26 to +3.14 (1)  0          -2.29 to +1.43
PAM-16    6, 6         -7.61 to +6.28 (9)  -5.66 to +3.60 (5)  1          -2.01 to +1.60
PAM-16    5, 5         -3.73 to +8.03 (33) -2.38 to +4.92 (20) 27         +0.92 to +3.59
PAM-16    5, 6         -7.92 to +5.95 (8)  -6.12 to +3.54 (3)  0          -2.02 to +1.92
PAM-16    6, 8         -11.78 to +2.76 (0) -11.24 to +2.33 (0) 0          -7.42 to -1.81
========= ============ =================== =================== ========== =================

At the nearest step (5, 5) a third of the seeds miss the test's MSE check on
the PAM-16 port and a quarter make decision errors. The rule gives that port
Sa = 6, the second row.

The step-1 equalizer is not the cause of the misses. At PAM-16 step 1 first
reached CONV after 3,700 to 6,515 blocks over the same seeds (``--acquire=256``),
so every port had spent at least 1,677 blocks past that point when step 1 ended
at full length, after 8,192 to 8,654 blocks. In the runs we traced, the
equalizer stays near an MSE of 2.5 x 10^7 until shortly before CONV and then
falls within about 1,000 blocks to a floor 4 to 6 dB below the CONV threshold.
The misses arise in data mode, where the AGC wanders and a phase command adds
residual echo. In the PAM-16 run of seed 39 at Sa = 6, a phase command near
block 640 left the residual echo 38.6 dB below the echo over blocks 768 to
1,023 while g rose by about 5%, and two decisions went wrong.

Phase commands
^^^^^^^^^^^^^^

Every phase command moves the echo path seen through the equalizer, and the
residual echo comes back only as fast as the canceller adapts. At THRESH = 11
steady data mode makes 2 to 22 commands per 20,480 blocks at PAM-4 and 4 to 16
at PAM-16 on the 300 m and 1,200 m loops, as the loop steps between the two
phases either side of the lock, and 28 on the 1,200 m loop at an SNR of 25 dB.
Without the hysteresis it made 2 to 38 and 6 to 26, and 43 at that SNR, more
than the figure allows. The rate is highest when the lock lies half way between
two steps, where the detector's mean on either step is half its gain Kd.

On the 3.5 km and 6 km loops the data-mode MSE is four to six times that of
step 1 at PAM-4 and six to fifteen times at PAM-16. On the 6 km loop at PAM-16
most of the difference comes from the commands, because the MSE is 0.13 to
0.14 level² with the loop running and 0.023 to 0.024 with it open
(``loop_run --open``).

We keep THRESH = 11. A larger THRESH sends fewer commands but slows the return
from a phase step as much. At THRESH = 12 (``loop_run --thresh=12``, without
the hysteresis) a step of four at PAM-4 took up to 1,792 blocks to come back
within one step, and at PAM-16 on the 300 m and 1,200 m loops up to 1,536.

On the 6 km loop at PAM-4 the detector has a second zero four to five steps
late, past which it drives the phase further late. A step of four late leaves
the loop four or five steps from its lock, depending on which of its two steps
it was on, and it then either comes back or runs to the end of the phase range.
Without feedback taps it did not come back in 3 of 6 runs over seeds 1 to 6
(``make loop-window``), with and without the hysteresis and at the AGC step of
the bring-up rule as at the nearest one. At seed 1 it came back by block 1,024
under the rule, where it ran away at the nearest step, so ``make loop-run``
passes.

Far-end level steps
^^^^^^^^^^^^^^^^^^^

Step 0 of the bring-up is there for the rise. Without it a port whose samples
peak near full scale clips after a 3 dB rise, and its clipped blocks and the
six held after each give no gradient and no loop update while their own errors
stay in the MSE. The test loops put echo and far end together at a peak of 0.9
of full scale. On the 300 m loop at PAM-4 about 6% of the blocks then hold a
clipped sample after the rise (1,245 to 1,247 of 20,480 with
``--clip-hold=0``), so with the hold 7,194 to 7,209 blocks (35%) are clipped.
The figure of Data-mode figures for that case comes from the first 4,096-block
mean within 1 dB, while the mean over the last 10,240 blocks of the run stays 2.5 to 2.6 dB
above the level before the step. AFE_GAIN_ON in step 3 does not help, because
the compensation scales every sample back to the gain at enable, where it lies
past full scale as before (``loop_run --afe-gain=0,15`` clips 7,204 blocks with
8 feedback taps, as many as without it), so it stays off in step 3.

Step 0 removes the clipping. ``make loop-run LOOP_LIST=level`` runs the level
steps of 3 dB on all five loops at PAM-4, 8, 16 and 32 with 0, 8 and 16
feedback taps, with and without step 0, and the runs with step 0 see the same
symbols and noise from step 1 on. Only the 300 m loop clips, and only after the
rise:

========= ================ ============= ================ ============== ==========
PAM       Clipped blocks   With step 0   MSE, without     With step 0    AFE steps
          without step 0                 step 0
========= ================ ============= ================ ============== ==========
PAM-4     7,194 to 7,209   none          +2.5 to +2.6 dB  +0.6 to +0.9   -2
PAM-8     1,836            none          +0.2             +0.2           -1
PAM-16    556              none          +1.0 to +1.1     +1.0 to +1.1   -1
PAM-32    231              none          +1.2 to +1.5     +1.1 to +1.2   -1
========= ================ ============= ================ ============== ==========

The MSE columns compare the last 10,240 blocks after the rise with the last
10,240 blocks before it, and the AFE steps are those of step 0. At PAM-16 the
dB left is the slow PAM-16 recovery, and PAM-32 makes decision errors with or
without step 0. Step 0 also steps the 6 km loop down (two steps at PAM-4, one
at PAM-8 to PAM-32) and leaves the other loops where they are, where every
figure is the same as without it. It ends after 256 to 355 blocks.

Over the 20,480 blocks of steady data mode after step 0 the largest receive
sample was 0.73 of full scale (300 m loop at PAM-8, and 3.5 km loop at PAM-4,
where step 0 made no step), 2.8 dB below full scale, and 0.93 after the rise.
Without step 0 it was 0.90, and 1.0 after the rise. A window of blocks sees the
rare peaks of echo and far end together less often the higher the PAM order,
so step 0 cannot promise 3 dB. With 64 blocks in place of 256 the 6 km loop at
PAM-8 made no step and later peaked at 0.85 of full scale.

On the 3.5 km and 6 km loops at PAM-4 the 4,096-block MSE means of steady data
mode vary by up to 3.1 dB, so whether one window after a drop of 3 dB lies
within 1 dB is largely chance. Over seeds 1 to 4 (``loop_run --seed``) the drop
met the 1,536-block figure in 10 of 24 runs on those two loops (12 of 24
without the hysteresis).

We take the slow PAM-16 recovery to be the canceller's. A phase step changes
the echo path seen through the equalizer, and at PAM-16 the residual echo that
the step leaves weighs more against the smaller slicer error, so the MSE would
return only as fast as the canceller adapts at its data-mode step. The runs do
not separate this from the slow equalizer steps of data mode.

We do not slow the AGC in data mode. Two steps above Sa removed most of the
spread of the MSE and made steady data mode 3.4 to 4.1 dB lower on the 1,200 m
loop and 5.6 to 6.1 dB lower on the 300 m loop, but after a 3 dB level step the
PAM-4 MSE then came back within 1 dB only from block 1,024 to 2,304 on the
1,200 m loop, from block 6,144, 7,936 or never after a drop on the 6 km loop,
and never after a rise on the 300 m loop with feedback taps (``loop_run
--agc-track=+2``, PAM-4 and PAM-16 cases of the ``steps`` list, seed 1). One
step above Sa (``--agc-track=+1``) took 5,120 blocks against 256 after a drop
at PAM-16 on the 300 m loop. On the RTL, ``make bringup-full`` at seed 2 passed
with the data-mode AGC_STEP raised by one on a copy of the testbench, with the
PAM-16 port of the 1,200 m loop 1.85 dB above the formula. These trials took
Sa as the nearest step.

MSE after a far-end level step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the 300 m and 1,200 m loops the data-mode MSE follows the far-end level. A
rise of 3 dB raises it and a drop lowers it, by about half the step, and
``make loopstep-full`` misses its check of 1 dB for that reason. There the MSE
ends 1.51 dB higher after the rise on the 300 m loop and 1.28 dB lower after
the drop on the 1,200 m loop.

The cause is the AGC. Every update adds rnd(a, AGC_STEP) to g, an amount that
does not depend on g, while the g at which the AGC settles is inversely
proportional to the far-end amplitude. The share of g that an update moves,
which is the AGC's loop gain, therefore grows with the amplitude, by 1.5 dB for
a rise of 3 dB. The wander of g grows with the square root of the loop gain,
and at PAM-4 on these loops that wander makes up most of the MSE (Data-mode
figures). On the 300 m loop at PAM-4 with 8 feedback taps, for example, the rms
deviation of g from its mean was 1.48% before the step, 1.65% after a rise and
1.10% after a drop. A gain error of 1.48% alone gives 1.1 x 10^-3 level² at
PAM-4, where E[a²] is 5, and the MSE of that case was 1.15 x 10^-3 level².

The equalizer's effective step also grows with the amplitude, because its
gradient error is in slicer levels and its regressor is the receive sample, so
the step is proportional to g times the receive power. Two trials of the
double model, neither of them in the engine, tell the two causes apart.
``loop_run --ff-gain`` scales the equalizer gradient of every data-mode block
by g over its value at the start of data mode, which holds the equalizer's
effective step where data mode began, and ``loop_run --agc-gain`` scales the
AGC update in the same way. The table gives the MSE over the 4,096 blocks from
block 1,536 after the step, which is the window of the step test, less the same
window of a run with a step of 0 dB that sees the same symbols and noise. Each
range covers 0, 8 and 16 feedback taps, with step 0 of the bring-up (``make
loop-run LOOP_LIST=levelcause`` runs these cases on all five loops):

========= ======= ======= ================ ================ ================
Loop      PAM     Step    Engine (dB)      ``--ff-gain``    ``--agc-gain``
========= ======= ======= ================ ================ ================
300 m     PAM-4   +3 dB   +1.47 to +1.94   +1.47 to +1.93   -0.42 to +0.04
300 m     PAM-4   -3 dB   -1.79 to -1.40   -1.80 to -1.42   +0.06 to +0.21
1,200 m   PAM-4   +3 dB   +1.40 to +1.54   +1.41 to +1.54   -0.03 to +0.01
1,200 m   PAM-4   -3 dB   -1.30 to -0.84   -1.35 to -0.86   +0.03 to +0.21
300 m     PAM-16  +3 dB   +0.95 to +0.98   +0.95 to +0.98   -0.03 to -0.02
300 m     PAM-16  -3 dB   -0.94 to -0.88   -0.95 to -0.87   -0.01 to +0.05
1,200 m   PAM-16  +3 dB   +0.71 to +0.88   +0.73 to +0.87   -0.07 to +0.01
1,200 m   PAM-16  -3 dB   -0.84 to -0.80   -0.93 to -0.82   +0.08 to +0.10
========= ======= ======= ================ ================ ================

The equalizer trial moves no figure by more than 0.05 dB, so the equalizer's
step is not the cause and the engine keeps its gradient. With the AGC update
scaled by g the step moves the MSE by 0.42 dB at most. One AGC step more, which
halves the loop gain (``--agc-step=8`` on the 300 m loop and 7 on the 1,200 m
loop), does not remove the effect. The PAM-4 MSE still moved by +1.02 to
+1.92 dB after a rise and by -1.22 to +0.08 dB after a drop, and by 0.57 dB at
most with the AGC trial. At PAM-16 the steps cost 4 to 699 decision errors in
the 20,480 blocks after them in the engine, where the runs without a step made
at most one, and 19 to 563 with the AGC trial.

On the 2 km, 3.5 km and 6 km loops the MSE moves the other way. At PAM-4 it
rose by 0.9 to 3.2 dB after a drop and fell by 0.4 to 1.6 dB after a rise, and
with the AGC trial by 0.8 to 3.5 dB and 0.6 to 2.3 dB. These runs were not
taken apart. On these loops the noise and the residual echo weigh more against
the far-end signal, and neither moves with the level, which fits an MSE that
follows the SNR at the slicer.

The check of 1 dB between two 4,096-block windows is also tight against the
wander of the means alone. In the runs with a step of 0 dB the window from
block 1,536 lay 1.6 to 2.1 dB below the 4,096 blocks before it at PAM-4 on the
300 m and 1,200 m loops, and 2.5 to 3.2 dB above them at PAM-16, in the engine
and in the AGC trial alike. Even with the AGC changed, the step test's check
would pass or fail with the seed.

The engine keeps the additive AGC update. An update proportional to g
(``loop_run --agc-mult``) removes most of the effect (-0.42 to +0.20 dB at
PAM-4 and -0.10 to +0.08 dB at PAM-16 in the table's cases), but it made 1 to 6
decision errors in steady data mode on the 1,200 m loop at PAM-16, where it
runs at 1.6 times the loop gain of AGC_STEP 6. It would also need a multiply in
the loops unit and a new meaning of AGC_STEP and of its bring-up rule.

The runs are the PAM-4 and PAM-16 cases of ``make loop-run LOOP_LIST=level``
with step 0 (``--level=11,256``) at seed 1, with AGC_STEP =
round(log2(2^(P+18) / GAIN)), which is 7 on the 300 m loop and 6 on the
1,200 m loop at both PAM orders. Each case ran with ``--step-db=3``, ``-3`` and
``0``, and again with ``--ff-gain``, ``--agc-gain`` or ``--agc-mult``, and the
PAM-4 cases of the 300 m and 1,200 m loops once more at the larger AGC step.
``loop_run`` prints the window as "step MSE over blocks 1536 to 5631" and the
wander of g over the second half of each stage as "step g over the last 10240
blocks".

Range of g
~~~~~~~~~~

g brings the far-end cursor at the slicer to one level, so it grows with M - 1,
with the loss of the loop and with every AFE step of step 0. With the unit
cursor the 2 km loop at PAM-32 needs about 285,000, past the clamp of
2^18 - 1 = 262,143, and g sat at the clamp from the end of step 1, which left
the slicer input about 3 dB below the levels (design review L-17). The cursor
C = 2^23 - 1 of the bring-up halves every g and leaves the decisions alone.
``make loop-run LOOP_LIST=gain`` runs every loop, PAM order and feedback length
with both cursors. Of the 60 cases where g stayed off the clamp, 57 gave the
same decision errors at both cursors, and the other three came within 12%
because GAIN rounds differently. With the bring-up rule g keeps its 18 bits:

========= ======= ============ ========= ========= ===========
Loop      PAM     C            Estimate  g         Margin
========= ======= ============ ========= ========= ===========
300 m     4       2^22         2,084     2,223     41.4 dB
300 m     8       2^22         4,090     4,313     35.7 dB
300 m     16      2^22         8,764     9,393     28.9 dB
300 m     32      2^22         18,114    19,507    22.6 dB
1,200 m   4       2^22         4,250     5,842     33.0 dB
1,200 m   8       2^22         9,916     13,685    25.7 dB
1,200 m   16      2^22         21,250    29,050    19.1 dB
1,200 m   32      2^22         43,916    60,434    12.8 dB
2 km      4       2^22         15,491    26,820    19.8 dB
2 km      8       2^22         36,147    63,682    12.3 dB
2 km      16      2^23 - 1     77,460    71,672    11.3 dB
2 km      32      2^23 - 1     160,083   142,470   5.3 dB
3.5 km    4       2^22         11,153    14,341    25.2 dB
3.5 km    8       2^22         26,023    33,570    17.9 dB
3.5 km    16      2^22         55,766    71,205    11.3 dB
3.5 km    32      2^23 - 1     115,249   74,423    10.9 dB
6 km      4       2^22         9,850     11,785    26.9 dB
6 km      8       2^22         19,329    23,306    21.0 dB
6 km      16      2^22         41,420    49,585    14.5 dB
6 km      32      2^23 - 1     85,601    51,817    14.1 dB
========= ======= ============ ========= ========= ===========

The estimate is 256 (M - 1) / p(0) with the unit cursor, at the AFE gain of
step 0, and g is the largest value in step 1 and data mode over 0, 8 and 16
feedback taps. The margin is 20 log10 of the clamp over g. g ends 1.1 to 1.9
times the estimate for the unit cursor, because the equalizer's precursor taps
lower the cursor that the slicer sees. The threshold of 2^16 therefore keeps g
below about 121,000 with the unit cursor, and the larger cursor serves
estimates up to about 280,000.

Every case of the table where the rule applies makes decision errors (PAM
orders by loop and SNR), so the list also runs PAM-16 on the 1,200 m loop
through a receive path 10 dB quiet (``loop_run --rx-db=-10``, which scales far
end, echo and noise alike). Its estimate is 67,200 (76,754 by the testbench's
own estimate), so the rule applies. With 0, 8 and 16 feedback taps g peaked at
92,532 with the unit cursor and 46,266 with the larger one (15.1 dB under the
clamp), and both cursors gave the same decisions (1, 1 and 0 errors in 163,328
symbols). The path is kept no quieter than it must be, because every decibel
of it takes echo training closer to the rounding of the 16-bit receive
samples.

The larger cursor doubles what is in full scale at the equalizer's output,
that is z and the echo estimate, and with them the echo taps, which the
canceller learns through the equalizer. gz, y, e and the feedback taps are in
slicer levels and stay where they were, because g halves. The largest
magnitudes over the same runs, in acquisition, training and data mode:

================================ ========== ========= ============ ==========
Value                            Limit      C = 2^22  C = 2^23 - 1 Margin
================================ ========== ========= ============ ==========
z (Q3.20)                        8          0.53      1.07         17.5 dB
echo estimate (Q3.20)            8          0.44      0.87         19.2 dB
echo tap word (Q0.23)            1          0.21      0.42         7.6 dB
equalizer taps other than f(REF) 2          0.53      1.05         5.6 dB
sum of equalizer tap magnitudes  8          2.73      5.46         3.3 dB
y (Q7.16, levels)                128        52.3      52.3         7.8 dB
gz (levels)                      128        55.8      55.8         7.2 dB
feedback taps                    2          0.36      0.36         14.9 dB
================================ ========== ========= ============ ==========

The sum of the equalizer tap magnitudes bounds the equalizer's part of z for
any samples, so z cannot reach its limit through the equalizer on these loops
even with every sample at full scale.

We do not widen g by one bit (UQ11.8, clamp 2^19 - 1). It would give the 2 km
loop at PAM-32 the same 5.3 dB with the unit cursor, but it changes GAIN,
LIVE_GAIN, the loop state and the gain multiply, where the cursor rule changes
only the bring-up. At PAM-32 on the 2 km loop the decisions stay wrong with
either cursor (69% to 80% of them).

``make top-bringupgain`` brings the quiet case above up on the RTL with
C = 2^23 - 1, every beat checked against the bit-exact model. Its equalizer
learns with g well under the clamp, but its echo training does not reach the
63 dB that ends step 2 (Verification, Measured figures), so the larger cursor
has run on the RTL in steps 1 and 2 but not in data mode.

Clipping burst in data mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst of clipped samples does most of its harm after it ends. The blocks that
follow it are clean, but their equalizer windows (Nff - 1 = 23 symbols at
Nff = 24) and feedback decisions still hold the burst, so their errors are tens
to thousands of level². The engine therefore holds the CLIP mark for the six
blocks after a block with a clipped sample (AFE gain compensation), and those
blocks give no gradient, no loop update and no phase command. The AFE interface
does not know the port's Nff, so the hold is six blocks, which covers
ceil((Nff - 1) / 8) for every Nff up to 48. A port with a short equalizer gives
up a few more blocks of gradient than it needs (design review L-33).

After a clipping burst in data mode the MSE is back within 1 dB within 128
blocks of the burst's end, with no decision error after the held blocks. This
holds at PAM-4 on the 300 m, 1,200 m and 2 km loops and at PAM-8 on the 300 m
and 1,200 m loops, for a port brought up with all four steps of Bring-up. The
runs below came back within 73 blocks on these loops, and the figure leaves
room for the 16-block mean's own wander, which took up to 70 blocks on the
1,200 m loop with no burst at all.

``loop_run --burst=N,6`` adds twice full scale, with a random sign, to every
sample of N blocks after 20,480 blocks of data mode, so every sample of the
burst clips. ``make loop-run LOOP_LIST=burst`` runs bursts of 1 and 8 blocks on
every loop, PAM order and feedback length, with and without step 0, once with
the hold and once without it (``--clip-hold=0``). The recovery counts blocks
from the end of the burst to the first block from which the mean MSE of the
next 16 blocks is within 1 dB of the mean of the 4,096 blocks before the burst.
Decision errors are counted against the far-end symbols up to 20,480 blocks
from the start of the burst, and those before it over the 20,480 blocks of
steady data mode. With step 0, seed 1, 0, 8 and 16 feedback taps and both
burst lengths the runs gave:

========= ======= ============== ========== ==================== ==================
Loop      PAM     Recovery       Errors in  Errors after the     Errors before
                  (blocks)       the held   held blocks          the burst
                                 blocks
========= ======= ============== ========== ==================== ==================
300 m     PAM-4   1              2 to 3     none                 none
300 m     PAM-8   1              2 to 3     none                 none
300 m     PAM-16  1 to 80        3 to 4     0 or 1               none
300 m     PAM-32  1              4          1,420 to 1,504       1,769 to 1,865
1,200 m   PAM-4   2 to 38        3 to 5     none                 none
1,200 m   PAM-8   2              3 to 9     none                 none
1,200 m   PAM-16  3 to 94        8 to 11    0 or 1               none
1,200 m   PAM-32  1 to 2         23 to 34   58,478 to 63,621     61,337 to 66,920
2 km      PAM-4   3 to 15        7 to 16    none                 none
2 km      PAM-8   3 to 73        15 to 18   21 to 53             40 to 81
2 km      PAM-16  3              31 to 36   70,397 to 83,732     77,673 to 98,057
2 km      PAM-32  3 to 10        40 to 42   117,531 to 124,114   124,841 to 130,830
3.5 km    PAM-4   3              5 to 12    none                 none
3.5 km    PAM-8   2 to 3         11 to 14   0 to 7               0 to 4
3.5 km    PAM-16  1 to 842       14 to 21   5,435 to 9,304       8,494 to 14,111
3.5 km    PAM-32  2 to 13        28 to 41   57,209 to 103,272    67,371 to 120,908
6 km      PAM-4   1 to 48        3 to 6     none                 none
6 km      PAM-8   1 to 2         3 to 5     none                 0 or 1
6 km      PAM-16  1 to 1,077     5 to 11    1,713 to 2,930       6,996 to 10,906
6 km      PAM-32  1 to 2         5 to 32    60,270 to 66,453     73,454 to 80,168
========= ======= ============== ========== ==================== ==================

At PAM-4 the decision errors after the burst all fall in the first three held
blocks, most of them in the first. Where steady data mode already makes errors,
the port makes about as many after the burst as before it, and its recovery
means little. PAM-8 on the 6 km loop met the figure, but its steady data mode
makes an error in some runs, so the figure leaves it out. PAM-16 on the 300 m
and 1,200 m loops came back within 94 blocks, and 2 of its 12 runs made one
decision error, 4,733 and 9,355 blocks after the burst.

The list also runs PAM-4 on every loop at seeds 1 to 4, each run once more with
the burst off (``--burst=N,off``), which draws the same symbols and noise and
adds nothing. The recovery of that run shows how long the 16-block mean takes
to come within 1 dB when nothing has happened. Over 0, 8 and 16 feedback taps
and both burst lengths (24 runs a loop):

========= ============== ============== =============================
Loop      Recovery       Burst off      Errors after the held blocks
========= ============== ============== =============================
300 m     1 to 14        0              none
1,200 m   2 to 38        0 to 70        none
2 km      3 to 115       0 to 107       none
3.5 km    2 to 424       0 to 423       none
6 km      1 to 462       0 to 471       none
========= ============== ============== =============================

On the 3.5 km and 6 km loops the 16-block MSE wanders by more than 1 dB on its
own (their 4,096-block means of steady data mode already vary by up to 3.1 dB),
and 4 of the 24 runs on each loop took 182 to 462 blocks, as long as the same
runs with the burst off, give or take 55 blocks. The figure therefore leaves
these loops out, although no run on them made a decision error after the held
blocks. On the 1,200 m loop the runs with the burst off took 64 and 70 blocks
in 2 of 24 runs, so a test of the figure on that loop should look at the run
with the burst off when it misses.

The hold is needed. Without it (``--clip-hold=0``) the blocks after the burst
adapt all three filters and update both loops, and where g is large one such
block can pull it far off (from 22,000 to 6,400 on the 2 km loop at PAM-4, at
the nearest AGC step). At PAM-4 with step 0 and seed 1 the recovery then took
17 to 124 blocks on the 300 m loop, 646 to 2,582 on the 1,200 m loop and 919 to
2,259 on the 6 km loop. The 3.5 km loop did not recover after the 8-block
bursts, and the 2 km loop lost its decisions and left the phase range in 3 of 6
runs. PAM-8 on the 2 km and 3.5 km loops lost its decisions too, and PAM-16 on
the 1,200 m loop took up to 11,819 blocks. Holding only the loops, or only the gradients, was not enough (on the
2 km loop the lock was lost, or took 1,105 blocks and 1,840 errors).

PAM orders by loop and SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make loop-run LOOP_LIST=snr`` brings every loop up at every PAM order with
step 0 and the cursor rule, at an SNR of 25, 30, 35 and 40 dB and at the
default noise 70 dB below the echo, which is an SNR of 81.0, 74.9, 61.2, 60.3
and 57.9 dB on the five loops. SNR is the far-end power over the noise power at
the AFE. The table gives the lowest SNR from which no run made a decision error
in the 163,328 symbols of steady data mode, for 0, 8 and 16 feedback taps alike
unless the cell says otherwise. None means errors at every SNR run.

========= ====================== ====================== ================== ========
Loop      PAM-4                  PAM-8                  PAM-16             PAM-32
========= ====================== ====================== ================== ========
300 m     25 dB                  30 dB                  default (40 dB     none
                                                        with 8 feedback
                                                        taps)
1,200 m   25 dB (30 dB without   35 dB                  default            none
          feedback taps)
2 km      30 dB (40 dB without   none                   none               none
          feedback taps)
3.5 km    25 dB (30 dB without   default with 8 or 16   none               none
          feedback taps)         feedback taps, none
                                 without
6 km      25 dB                  35 dB with 16          none               none
                                 feedback taps, none
                                 with 0 or 8
========= ====================== ====================== ================== ========

At the default noise PAM-8 makes 40 to 81 errors on the 2 km loop, 0 to 4 on
the 3.5 km loop and 0 or 1 on the 6 km loop, and PAM-16 on the 300 m loop
makes 0 or 1 at 40 dB. PAM-16 on the three long loops and PAM-32 on every loop
make errors in 1% to 96% of the symbols at every SNR. At an SNR of 25 dB the
phase ran to the end of the plant's range at PAM-8 to PAM-32 on the 2 km loop
and at PAM-16 and PAM-32 on the 6 km loop, and at 30 dB at PAM-32 on the 6 km
loop, which fails the list.

Residual echo after phase commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In data mode the timing loop steps between the two phases either side of its
lock, and each step moves the echo that the canceller has learned. On the test
loops one step changes the echo seen through the equalizer by 30 to 38 dB
below that echo (``make loop-run`` prints it for every case). At its data-mode
step 7 + G the canceller takes thousands of blocks to learn the change again.
With the timing loop open and one lasting step on the 1,200 m loop at PAM-4,
the residual echo was 37.7 dB below the echo over the first 256 blocks,
46.8 dB after 2,048 blocks and 50.6 dB after 4,096 (``loop_run --open
--step-phase=1 --echo-trace``). The residual echo of data mode is therefore
set by the commands. With the timing loop open it is 61 dB on the 6 km loop at
PAM-16 (``loop_run --open``), and with the loop running it is 40.1 to 47.5 dB
over 20,480 blocks and as low as 33.3 dB over 768 blocks (``make loop-run``,
Data-mode figures). A window of the bring-up test that holds a command can
therefore read below 40 dB, as two ports of an earlier ``make bringup-full``
did (design review L-34). How far it falls depends on the loop and on where the command
lies in the window.

These figures take both the echo and the residual through the equalizer taps
that filtered each block, as the bring-up test does. The canceller subtracts
its estimate from the equalizer's output, so this is the echo that it has to
cancel. Taking the echo at the AFE against the same residual reads 0.6 to
5.5 dB more echo reduction in the same cases.

A larger echo step does not help. In data mode the echo gradient carries the
whole slicer error, so every shift of extra step raises the canceller's own
floor. With the timing loop open on the 1,200 m loop at PAM-4, the residual
echo over 20,480 blocks was 48.7 dB at the step 7 + G, and 47.5, 45.6 and
43.0 dB with the step one, two and three shifts larger (``loop_run --open
--ec-extra=-1`` to ``-3``). A step 1 to 3 shifts larger for only 64 to 256
blocks after each command gains at most 2.2 dB in the lowest 768 blocks and
loses up to 2.1 dB over 20,480 blocks (in a version of the double model that
the project does not keep), so the faster learning is lost to the higher
floor.

The remedy that works is to move the echo taps with each command. Sampling
1/64 symbol later changes echo tap h(i) by about 1/64 of the slope of the echo
response there, and (h(i+1) - h(i-1)) / 2 estimates that slope from the
symbol-spaced taps. With ``loop_run --echo-follow`` the double model adds
c (h(i+1) - h(i-1)) / 128 to every echo tap in the update after a command,
with c = +1 after a later command and -1 after an earlier one. The engine does
not have this rule. It would need a LOOP bit and a wider configuration word,
the phase part of each block's command kept in the loop state for the
adaptation unit, and the difference of neighbouring echo words in the
adaptation unit.

Over seeds 1 to 4 with 0, 8 and 16 feedback taps (``loop_run --seed=1`` to 4,
with and without ``--echo-follow``), the residual echo of 20,480 blocks of
data mode was, in dB below the echo:

========== ===== ============== ============== ============== ==============
Loop       PAM   lowest 768     lowest 768     20,480 blocks  20,480 blocks
                 blocks         blocks, trial                 trial
========== ===== ============== ============== ============== ==============
300 m      4     35.2 to 36.9   37.3 to 39.0   42.1 to 45.7   43.5 to 46.3
300 m      16    36.0 to 45.5   38.0 to 45.5   43.0 to 46.5   44.1 to 46.5
1,200 m    4     39.7 to 41.2   43.9 to 45.8   43.5 to 45.4   46.8 to 48.5
1,200 m    16    39.9 to 41.2   43.0 to 46.5   41.8 to 48.9   45.6 to 51.3
2 km       4     37.4 to 44.0   39.1 to 41.2   40.3 to 46.6   41.9 to 47.3
3.5 km     4     33.3 to 36.3   35.1 to 38.3   39.4 to 42.3   41.1 to 44.4
6 km       4     38.5 to 39.7   43.2 to 45.6   42.9 to 45.6   47.5 to 51.0
========== ===== ============== ============== ============== ==============

Run by run, the trial gained about 2 dB in the lowest 768 blocks on the 300 m
and 3.5 km loops (nothing in the runs without a command), 3 to 6 dB on the
1,200 m and 6 km loops, and between a loss of 4.3 dB and a gain of 2.9 dB on
the 2 km loop, where the runs part once their commands differ. It leaves the
300 m and 3.5 km loops and some runs of the 2 km loop below 40 dB. No run made
a decision error. The MSE fell by 1.0 to 1.6 dB on the 3.5 km loop and 2.4 to
3.0 dB on the 6 km loop, and changed by less than 0.6 dB elsewhere.

The trial has a cost. It assumes that the echo moves only with the port's own
commands. After a step of four of the sampling phase that no command made, the
commands that bring the phase back move the taps away from an echo that
returns by itself. In ``make loop-run`` at PAM-4 the MSE then came back within
1 dB from block 2,048 to 6,144 on the 2 km loop and from block 6,400 or later
on the 3.5 km and 6 km loops (not within the run in three of the twelve
cases), against at most 2,560 blocks without the trial where the
phase came back. After a step of the line, which moves the far-end signal
alone, the trial brought the phase back within one step by block 256 on all
five loops (5,120 blocks on the 3.5 km loop without it), and the MSE came back
from block 0 to 9,728 against 256 to 10,240. Until that trade-off is settled
the engine is built without the rule.

Holding the phase in software removes the commands instead. Once LOOP_ACC has
come half way to a step and the MSE is within 3 dB of its long-run mean, the
software commits a LOCK window of one step with the present position at its
edge, so the step that would start the dither is refused. Two refusals less
than 128 blocks apart, or two in a row with the MSE 10 dB above its mean,
restore the configured LOCK, and the hold is taken again after at least 1,024
blocks without a command for the last 128. With this hold the residual echo
over the lowest 768 blocks of data mode was 44.7 to 61.1 dB on every loop and
PAM order of the table above, seeds 1 to 4 with 0, 8 and 16 feedback taps, and
no run made a decision error (``make loop-run LOOP_LIST=hold``, which runs the
double model with ``--phase-hold``). After a step of four of the sampling phase
on the 3.5 km and 6 km loops the phase came back within one step only by block
2,304 and 3,328 in some runs, against 1,024, and after a phase step of four on
the 1,200 m loop at PAM-16, seed 4, the MSE did not come back within 1 dB.
The release waits for a second refusal, which is too slow, so the bring-up
does not use the hold.
