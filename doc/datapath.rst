Datapath and unit interfaces
============================

Crocus-EC runs one port block per slot. A slot reads the port's coefficient
rows, one row per cycle, and the 64-lane array filters the block's eight
symbols while the adaptation unit updates the same rows and writes them back.
The block's eight z values then go to the feedback unit, which decides the
symbols, and the decisions leave on the output stream. This document gives the
row format, the arithmetic of every value, the slot timing and the signals
between units. The names of widths and fields are those of ``cec_defs.vh``.

Row format
----------

A port's coefficients occupy R rows of eight 24-bit words, starting at its pool
base. Row c sits at pool words base + 8c to base + 8c + 7, and it feeds cycle c
of the slot (or cycles 4j and 4j+1 in the two-cycle mode below).

Words 0 to 5 of row c hold echo taps h(6c) to h(6c+5), and words 6 and 7 hold
equalizer taps f(2c) and f(2c+1). A word whose tap lies past the end of its
filter is free. Free words take the feedback taps b(1) to b(Nfb) in order,
scanning rows upward and words 0 to 7 within a row, until all are placed. The
free words left over are padding. Padding reads as whatever the pool holds, is
never used by any filter and is never written by the engine.

.. code-block:: text

   R = max(ceil(Nec/6), ceil(Nff/2), ceil((Nec + Nff + Nfb)/8))

The third term guarantees room for the feedback taps. A region starts on a
multiple of 16 words and reserves 16 x ceil(R/2) words.

================ ==== ========= ==================================================
Lengths          R    Reserved  Placement
================ ==== ========= ==================================================
(80, 24, 8)      14   112       b1, b2 in row 12 words 6-7, b3-b8 in row 13 words 2-7
(16, 48, 0)      24   192       row 2 words 4-5 padding, rows 3-23 use words 6-7 only
(256, 8, 0)      43   352       rows 4-41 use words 0-5, row 42 words 4-5 padding
(48, 48, 16)     24   192       b1-b6 row 8, b7-b12 row 9, b13-b16 row 10 words 0-3
================ ==== ========= ==================================================

The reference layout in full:

========= ======================= ===================
Row       Words 0-5               Words 6-7
========= ======================= ===================
0 to 11   h0 to h71               f0 to f23
12        h72 to h77              b1, b2
13        h78, h79, b3 to b6      b7, b8
========= ======================= ===================

In a row, the feedback tap index of a free word is the number of free words in
all earlier rows plus its rank among the free words of its own row. The row
sequencer keeps that count as a running sum, so no row needs a search.

Row cadence and slot length
---------------------------

The gradient decimation D (1, 2, 4 or 8) keeps the errors of symbols s with
s mod D = 0, so it keeps 8/D errors per block. The 32 adaptation lanes handle
eight words times four errors in a cycle.

* D of 2 or more: row c is read at slot cycle c.
* D = 1: rows 2j and 2j+1 are read at slot cycles 4j and 4j+1. The adaptation
  holds the second row for two cycles.

.. code-block:: text

   L = max(8, R) rounded up to even          (D >= 2)
   L = max(8, 2R) rounded up to even         (D = 1)

Every row c is read on a cycle whose parity equals c mod 2, because slots start
on even cycles. The reference (80, 24, 8) at D = 2 has R = L = 14.

Coefficient banks
-----------------

Pool word A lives in bank A mod 16 at bank address A >> 4. Row c of a region is
entirely in banks 0 to 7 (c even) or 8 to 15 (c odd). A row is written back
exactly WB_DELAY = 13 cycles after it was read. Because WB_DELAY is odd, a
write-back never uses the half that is read in the same cycle. A pool access
from APB is served in the first cycle in which its bank is neither read nor
written. If it has waited 512 cycles, the store raises a gap request and the
scheduler leaves the next two cycles free of row reads before the next slot.

After reset the store writes zero to all 384 addresses of every bank, all banks
in parallel, and raises clear-done after the last write. Commits and pool
accesses wait for clear-done.

Arithmetic
----------

All shifts of signed values are arithmetic. ``rnd(v, n)`` is round half up,
(v + 2^(n-1)) >> n, and rnd(v, 0) = v. ``sat(v, w)`` clamps v to the signed
w-bit range and, when it clamps, sets the port's saturation flag. Every sum
below is formed exactly, so the order of additions never matters.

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
scaled to levels divided by 2^(P+1), which keeps every PAM order's echo taps at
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

The decision q is the slicer output and goes to the output stream in both
modes. The stored decision d, used by the feedback filter and the gradients,
is zero in echo training. Samples, levels and decisions from before the port
was enabled read as zero.

The slot of block k updates each word with the errors of block k-1:

.. code-block:: text

   G        = sum over kept s of eg(s) * v(8(k-1) + s - i)
   delta    = rnd(G, shift)
   leak     = (leakage == 0) ? 0 : (c >> leakage)
   c'       = sat(c - leak + sign * delta, 24)

Here v is x for an echo tap, r for an equalizer tap and the stored decision d
for a feedback tap b_j (with i = j), and sign is +1 for echo and feedback taps
and -1 for equalizer taps. The delta is zero, and leakage still applies, in the
first slot after enable, in the first slot under a new configuration, and when
block k-1 was dropped, clipped or marked far-end. A frozen filter's words and
padding words are not written.

The shift is the filter's step for equalizer and feedback taps, and the step
plus P + 1 for echo taps, so it reaches 35 at most. Each filter's step is
min(final, start + gear), where gear is the port's gear offset. The gear offset starts at zero at enable and grows by one after every
``interval`` blocks of the port, dropped blocks included, up to 31. The port
counts blocks since the last step and steps when that count reaches the
interval of the block just issued, so a commit that shortens the interval
steps at the next block. An interval of zero holds the offset and the count
where they are. A configuration change keeps the offset and the count, and only
an enable resets them.

Why 60 dB is reachable
~~~~~~~~~~~~~~~~~~~~~~

With the equalizer at a unit cursor, z is r minus the echo estimate, in units of
2^-20 of full scale. An echo that peaks at 0.4 of full scale has an rms near 0.1.
Without the PAM scaling, the echo multiplicand would resolve 2^-19 of full scale
per level, and 80 taps carrying PAM-32 levels (rms 18.5) would leave a
quantization residual of 18.5 x sqrt(80) x 2^-19 / sqrt(12) = 9e-5 of full
scale, only 61 dB below that echo. With levels scaled by 2^-(P+1) the
multiplicand resolves 2^-(20+P) per level, which moves the residual to about 80
dB below the echo for every PAM order. The four bits of each stored word below
the multiplicand hold the small LMS increments. The gradient error resolves
2^-16 of a level, so at g = 1 an error 60 dB below a 0.1 rms echo is still about
6 LSBs. The receive sample limits the floor at 2^-15 / sqrt(12), about 75 dB
below a 0.1 rms echo.

``make echo`` runs both models on generated echo paths and reports the
reduction reached by 60,000 symbols. The models document gives its table.

Slot timing
-----------

The scheduler presents a descriptor in the slot's first cycle t0 (always an
even cycle). Cycle numbers below are relative to t0.

=============================== ===========================================
Event                           Cycle
=============================== ===========================================
descriptor, feedback-state read 0
block buffer read (hist store)  0
row c read address              c, or 4j and 4j+1 at D = 1
row c and its windows at lanes  read cycle + ROW_LAT (3)
row c write-back                read cycle + WB_DELAY (13)
history append                  before cycle L
next slot                       L (or L + 2 after a gap request)
=============================== ===========================================

A history-only job (HIST_ONLY set) lasts two cycles. It reads the block buffer
at cycle 0, appends the block to both history lines at cycle 1, and writes the
port's feedback state for block k as dropped (zero decisions, zero errors). It
takes no feedback phase and produces no output.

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
CLIP        the block holds a full-scale receive sample
=========== ===================================================================

Feedback state
--------------

Each port has one feedback-state word. Decision group g (bits 48g+47 to 48g)
holds the stored decisions of the last block whose number is g modulo 3, symbol
s at bits 48g+6s+5 to 48g+6s. The error field holds eg(s) of the last block at
bits 144+20s+19 to 144+20s, and the three marks describe the last block. At
block exit the feedback unit writes one group, the errors and the marks, with a
bit mask. A history-only job writes the same fields with zeros and the dropped
mark. Groups of blocks older than the port's enable are masked to zero by FILL.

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
slot_desc          170    descriptor, held until the next slot_valid
slot_busy          1      a slot or job occupies this cycle (for the busy counter)
now                16     free-running timestamp
issue_valid        1      a block was issued or dropped (to control)
issue_port         6
issue_gen          1
overrun_valid      1      a block missed its deadline (to monitors)
overrun_port       6
port_active        48     per port: a ready block waits or a slot is cooling down
cfg_rd_port        6      configuration read (to control), data the next cycle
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
block buffer read         hist_store   afe_if      bb_rd_en, bb_rd_port, bb_rd_buf; bb_rd_data next cycle,
                                                   held until the next read
port run state            ctrl         afe_if,     port_run[47:0], port_gen[47:0]
                                       sched
port stop                 ctrl         afe_if,     stop_valid, stop_port
                                       sched
configuration read        sched        ctrl        cfg_rd_port, cfg_rd_gen; cfg_rd_data next cycle
period read               sched        ctrl        per_rd_port, per_rd_gen; per_rd_data next cycle
pool access               ctrl         coef_store  pool_req_valid, pool_req_write, pool_req_addr,
                                                   pool_req_wdata; pool_resp_valid, pool_resp_rdata
                                                   from a register, two cycles after the bank access
gap request               coef_store   sched       gap_req (level until the gap starts), gap_ack
clear done                coef_store   ctrl        clear_done (level)
feedback-state read data  fb_state     fb, adapt   fbs_valid, fbs_phase, fbs_data (t0 + 2)
feedback-state write      fb_slicer    fb_state    fbw_valid, fbw_port, fbw_mod3, fbw_dec, fbw_err,
                                                   fbw_marks
feedback-state done       fb_state     sched       fbs_done_valid, fbs_done_port
z bundle                  ff_array     fb_slicer   z_valid, z_phase, z_values, z_est, z_sat
output beats              fb_slicer    out_mon     beat_valid, beat_data (CEC_BEAT_W)
credit                    out_mon      sched       credit_ok (room for one more block)
saturation events         ff_array,    out_mon     *_sat_valid, *_sat_port
                          fb_slicer,
                          adapt
lane count                ff_array     ctrl        lane_count (productive lanes this cycle)
flags and counters        out_mon      ctrl        port_flags[191:0], overrun counts by port select
========================= ============ =========== ================================================

A beat is {user[7:0], last, port[5:0], decision[5:0], soft[15:0]} from bit 36
down to bit 0.

Ready events and stops
----------------------

The AFE interface raises ``rdy_valid`` exactly AFE_RDY_LAT = 2 cycles after the
strobe of a block's eighth symbol, once the symbol is in the block buffer. The
scheduler timestamps the event with ``now`` and sets the deadline to
now - AFE_RDY_LAT + PERIOD / 2, which is the interface's deadline. It reads the
block's PERIOD through the period read port of control (``per_rd_port``,
``per_rd_gen``, ``per_rd_data`` the next cycle).

The block then takes a fixed path to the earliest slot that can carry it:

=================== ======== ==================================================
Latency             Cycles   Path
=================== ======== ==================================================
AFE_RDY_LAT         2        last strobe to ``rdy_valid``
SCHED_RDY_LAT       2        ``rdy_valid`` to the port queue, after the period read
PICK_LEAD           4        queue to ``slot_valid``, through the three-stage pick
                             and the issue decision
BLOCK_LEAD          8        the sum, last strobe to the earliest slot
=================== ======== ==================================================

An idle engine therefore starts a block 8 cycles after its last strobe, or 9
when that falls on an odd cycle. A slot picked in those cycles cannot see the
block, so with a long slot just picked the block waits up to Lmax + BLOCK_LEAD
cycles before the earliest-deadline order reaches it. The admission blocking
term charges exactly that, and ``CEC_BLOCK_LEAD`` is defined as the sum of the
three names, so a change to any of them moves the admission rule with it.

When control accepts a mode-off commit, it drops ``port_run`` and pulses
``stop_valid``. The AFE interface discards the partial block, and the scheduler
discards the port's ready blocks, ignores its later ready events while
``port_run`` is low, and clears its block counters. Control waits
STOP_SETTLE = 4 cycles and then until ``port_active`` of the port is low before
it releases the port's load and regions.

Cool-down
---------

A port cools down from the cycle its slot or history-only job issues until its
feedback-state write has landed (``fbs_done_valid``). The coefficient
write-backs and the history append of a slot always land before its block
leaves the feedback unit, so every read of a port's state in its next slot sees
the previous block's writes. Once the timing and gain loops and the far-end
monitor exist, cool-down also waits for their writes of the block's gain, loop
state and marks, so that block k+1 always uses them.

Timing and gain loops
---------------------

The loops unit is not built yet. Two rules bind it when it is. First, an AFE
gain step must not undo the echo cancellation: from the first symbol received
at a new AFE gain, the receive path scales samples back to the gain used in
training, before the history and the filters, and the AFE step itself is
chosen from the raw sample level. Second, cool-down covers its writes, as
described above, so block k+1 always uses the gain and loop state that block k
produced.
