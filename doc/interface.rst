Interface
=========

Crocus-EC is one clock domain with one synchronous reset. It receives every
port's symbols on a 48-slot TDM bus, is configured over APB4, and delivers one
AXI4-Stream beat per decided symbol. This document specifies what is seen at
these ports and in the registers. The arithmetic of the filters is given in the
datapath document, which this one relies on for the output values.

Ports
-----

=================== ===== ====== ===============================================
Port                Dir   Width  Meaning
=================== ===== ====== ===============================================
clk                 in    1      core clock, 96 MHz
rst                 in    1      synchronous reset, active high
s_tdm_frame         in    1      this cycle carries TDM slot 0
s_tdm_strobe        in    1      this slot carries a new symbol for its port
s_tdm_rx            in    16     receive sample, two's complement Q0.15
s_tdm_tx            in    6      transmit level, two's complement integer, odd
                                 within +-(M-1) or 0 (see TDM bus)
m_cmd_valid         out   1      a command for the port of the current slot
m_cmd_phase         out   2      sampling phase step: 01 later, 11 earlier,
                                 00 none, 10 never driven
m_cmd_gain          out   2      AFE gain step: 01 up, 11 down, 00 none,
                                 10 never driven
s_apb_psel          in    1      APB4
s_apb_penable       in    1
s_apb_pwrite        in    1
s_apb_paddr         in    16     byte address
s_apb_pwdata        in    32
s_apb_pstrb         in    4      ignored, every write is a full word
s_apb_pprot         in    3      ignored
s_apb_pready        out   1
s_apb_prdata        out   32
s_apb_pslverr       out   1
m_axis_tvalid       out   1      AXI4-Stream
m_axis_tready       in    1
m_axis_tdata        out   32
m_axis_tdest        out   6      port number
m_axis_tlast        out   1      eighth symbol of a block
m_axis_tuser        out   8
irq                 out   1      level interrupt, active high
=================== ===== ====== ===============================================

Every output comes from a register. Only ``s_apb_pready``, ``s_apb_pslverr``
and ``irq`` pass through a gate after it, which holds them low while ``rst`` is
high, so ``rst`` is the only input with a combinational path to an output. In
particular ``s_apb_pready``, ``s_apb_prdata`` and ``s_apb_pslverr`` never
follow ``s_apb_psel``, ``s_apb_penable`` or ``s_apb_paddr`` within a cycle, and
``m_axis_tvalid`` and the beat never follow ``m_axis_tready``, so an integrator
can register or retime either bus without a loop through the engine.

The timing of every port but ``clk`` is counted from the clock as it arrives at
the engine's flops. An input must be valid at most 30% of the clock period
(3.125 ns) after the clock and must hold its value until 0.1 ns after it. An
output leaves 30% of the period to the receiver's logic before the next clock
and holds its value for 0.1 ns after the clock. Every unit of the engine is
laid out to these budgets (Physical design, Constraints).

Reset
-----

Reset is taken on a rising edge of ``clk`` while ``rst`` is high and resets the
whole engine, and one such edge is enough. ``s_apb_pready``,
``s_apb_pslverr`` and ``irq`` are low in every cycle in which ``rst`` is high.
``m_axis_tvalid`` and ``m_cmd_valid`` fall with the first reset edge, so they
can still be high in the cycle in which ``rst`` rises. The TDM bus is ignored
while ``rst`` is high, so no port accepts a transfer. After reset every port
is off, every shadow register holds its reset value, every flag and counter is clear and the
output FIFO is empty. The coefficient pool is then cleared to zero, which takes
384 cycles. Registers can be accessed from the first cycle after reset. Pool
accesses wait (``s_apb_pready`` low) until the clear has finished, and a commit
made before then is refused with the reason CLEARING. ``STATUS.READY`` shows the
end of the clear.

TDM bus
-------

The bus carries one slot per cycle. Slot i belongs to port i, and a frame is 48
cycles. ``s_tdm_frame`` marks slot 0. The engine counts slots from the marker
and wraps after slot 47 by itself, and a marker in any other slot restarts the
count at 0. A reset restarts the count with the first cycle after reset as slot
0, so the AFE marks slot 0 after every reset before a port is enabled. When
``s_tdm_strobe`` is high in slot i, the cycle carries the next receive sample
and transmit level of port i. Strobes of a port that is off or stopping are
ignored. Since the shortest symbol period is 64 cycles, a port has at most one
symbol per frame.

The transmit level is the symbol that the port's own transmitter sends, an odd
integer within +-(M-1) for PAM-M (-3 to 3 for PAM-4, -31 to 31 for PAM-32), or
0 while the transmitter is silent, as in step 1 of the bring-up. The engine
does not check it. Any other 6-bit value is used as the two's complement
integer it codes, in the history, the echo estimate and the echo gradient, and
raises no flag of its own. No product or sum wraps on such a value, although
the echo estimate can then saturate (SAT). The canceller's figures hold only
for the values above, and the testbench drives no others.

.. code-block:: text

   cycle        0    1    2    ...  47   48   49
   s_tdm_frame  1    0    0         0    1    0
   slot         0    1    2         47   0    1
   s_tdm_strobe s0   s1   s2        s47  s0   s1     (per port, when it has a symbol)
   m_cmd_valid  c0   c1   c2        c47  c0   c1     (commands in the port's own slot)

Symbols of a port are numbered from 0 at enable, and block k holds symbols 8k to
8k+7. A block is ready in the cycle its eighth symbol arrives, and it must be
issued before its deadline, eight symbol periods later unless a rate increase
brings it forward (see Overruns).
A block clips when any of its samples is 32767 or -32768 on the bus, or when
the gain compensation below clamps any of its samples. A block also counts as
clipped when one of the port's six blocks before it clipped that way, because
the filters of those blocks still hold the clipped samples (datapath document,
AFE gain compensation). A clipped block sets the port's CLIP flag whether it
is processed or dropped.

Commands for the AFE leave in the port's own slot. A command has a phase part
(01 samples later by 1/64 of the port's symbol period, 11 earlier) and a gain
part (01 raises the AFE gain by a factor of 2^(1/4), 11 lowers it), and either
part can be 00. A command caused by block k belongs to symbol 8(k+2)+7, the
last symbol of block k+2. The engine drives it in every slot of the port from
the one after symbol 8(k+2)+6 arrives up to and including the slot that carries
symbol 8(k+2)+7. The AFE takes a command only in a slot whose ``s_tdm_strobe``
is high, so it takes this one exactly once, with symbol 8(k+2)+7, and applies it
from symbol 8(k+3), the first symbol of block k+3. In every other cycle
``m_cmd_valid`` is low and both parts are 00.

.. code-block:: text

   slot of port p     ...  p      p      p      p      ...
   s_tdm_strobe            6             7      0          (symbol of block k+2, k+3)
   m_cmd_valid             0      1      1      0
   AFE gain position       n      n      n      n+1        (gain part 01)

The timing and gain loops make at most one command per block, only in data
mode, and none for a clipped or far-end block (a clipped block may still lower
the gain). The two blocks after a block whose command has a gain part send no
gain part, so the AFE sees at most one gain step in any three consecutive
blocks. The datapath document gives the rules. Blocks in echo training send
no command, but a command from an earlier data-mode block is still delivered.
After a commit from data mode to echo training, the commands of the last two
data-mode blocks can therefore take effect in the first three training blocks.
A gain step there is compensated like any other, while a phase step moves the
echo path that training has just started to learn.

The engine keeps n, the AFE gain position of each port in steps since its
enable. n is zero at enable and changes by one with every gain part that the
AFE takes, so it counts from the symbol after that command. Every receive
sample is multiplied by 2^(-n/4) in fixed point before it is used (datapath
document, AFE gain compensation), so the filters keep seeing the signal at the
gain the port was enabled with. CLIP is detected on the bus sample, and a
sample that the compensation clamps marks its block clipped in the same way
(CLIP flag, TUSER bit 4, no adaptation) and also sets the SAT flag.

Pending commands of a port are discarded when it stops, and none is driven for
a port that is off. A command already on the lines in the cycle of the stop can
still reach the AFE. At the next enable n and the loop state start from zero,
also when block 0 of the new run is dropped, so the gain and phase that the AFE
has then become the new reference. The coefficients are kept across a stop, but
they match the samples only while the AFE is at the gain and phase of the
enable they were trained under. The AFE_GAIN and PHASE_POS words count
requests, so after a stop they can be ahead of the AFE by the commands that
were still pending, two at most. A port whose AFE gain or phase has moved is
therefore trained again after it is enabled, rather than run in data mode on
its old coefficients. The AFE_STATE status word shows the interface's own n
and its pending commands, and after a stop it keeps them until the next
enable, so software can tell how far the AFE moved before it enables the port
again (see AFE_STATE).

The command lines are registered and follow the engine's own slot count, one
cycle ahead. A marker that restarts the count out of turn makes the command
lines of its own cycle and of the next one follow the old count, so the marker
must only move while every port is off.

APB4
----

A register access takes one wait state: ``s_apb_pready`` rises in the second
cycle of the access phase. Reads of the shadow registers take two wait states,
because the shadow RAM's output is registered before it is used. A read of a
served status word waits for the unit that serves it, which takes two to six
wait states (see Status block). A pool-window access holds ``s_apb_pready`` low
until its bank is free. With its bank idle, a pool access ends five cycles
after its first access cycle. Under full load the wait for the bank takes at
most 512 cycles plus one forced gap and one slot of 86 cycles, so at most 600
cycles, plus the 384-cycle clear right after reset. ``s_apb_pslverr`` is
raised, with ``s_apb_pready``, for:

* an address that maps to no register, including the per-port and status
  blocks of ports above 47,
* an address whose two low bits are not zero,
* a write to COMMIT while a commit is still being evaluated, or with a port
  number above 47.

An access that gets PSLVERR ends after one wait state, as a register access
does, and a read that gets it returns zero. Writes to read-only registers are
ignored and return no error.

AXI4-Stream
-----------

Each decided symbol leaves as one beat. ``m_axis_tvalid`` stays high with
stable data until ``m_axis_tready`` is high.

============ ======== ============================================================
Field        Bits     Meaning
============ ======== ============================================================
TDATA        15:0     soft value, Q7.8 slicer levels, two's complement
TDATA        21:16    slicer decision (odd level), two's complement, also in
                      echo training
TDATA        31:22    zero
TDEST        5:0      port
TLAST                 symbol 7 of the block
TUSER        3:0      block number modulo 16, counting dropped blocks
TUSER        4        the block clipped, or one of the six before it
TUSER        5        a value of this symbol saturated (z, echo estimate, gz, y, e, eg or soft)
TUSER        6        the block ran in echo training
TUSER        7        zero
============ ======== ============================================================

The beats of one port leave in symbol order, and its blocks in block order.
Beats of different ports may interleave in any way. A dropped block produces no
beat, so its number is missing from TUSER. The number counts modulo 16, so a
sink cannot tell 16 or more consecutive drops of one port from none, and
OVERRUNS counts them.

A slot issues only when the output FIFO has room for its eight beats and those
of every block in flight. When the sink stalls, slots stop issuing, blocks then
miss their deadlines and are dropped as overruns, and no beat already produced
is lost.

Interrupt
---------

``irq`` is high while any port flag is set whose cause is enabled in
IRQ_ENABLE, or while IRQ_STATUS.COMMIT is set and enabled. The port flags
OVERRUN, SAT, CLIP and FAREND (PORT_STATUS bits 0 to 3) are enabled by
IRQ_ENABLE bits 0 to 3, and CONV and LOCK (PORT_STATUS bits 4 and 5) by
IRQ_ENABLE bits 5 and 6, because bit 4 is COMMIT. Every port flag is sticky and is cleared by writing
one to its bit of PORT_STATUS. A flag that is set and cleared in the same cycle
stays set, so no event is lost.

A port flag is set by these events:

========= =====================================================================
Flag      Set when
========= =====================================================================
OVERRUN   a block of the port is dropped at its deadline
SAT       a value of a processed block saturates (any of those flagged in
          TUSER bit 5, a coefficient or leakage update, or the AGC's clamp
          of g), or the gain compensation of a receive sample clamps, also
          in a dropped block
CLIP      a block clips (a full-scale receive sample in it or in one of the six
          blocks before it), processed or dropped
FAREND    an echo-training block is marked far-end
CONV      the convergence count of the port reaches CONV_BLOCKS
LOCK      the phase window refuses a phase command of the port
========= =====================================================================

Monitors
--------

Each port keeps its MSE, residual echo power, echo estimate power and a
convergence count, which software reads from the port's status block. The
datapath document gives their arithmetic and timing in its Monitors section.
The MON register selects the averaging shifts, the far-end ratio and the
convergence threshold, and its reset value 0 turns the far-end detector and
the CONV flag off while the averages still run.

The figures restart from zero at an enable and at every accepted commit of the
port, and they keep their last values while the port is off. MSE is updated
only in data mode, and the residual and echo estimate powers only in echo
training, so after a switch from training to data they still show the end of
training. Clipped and dropped blocks are left out of every figure, and
far-end blocks out of the training powers.

The bring-up below trains the echo canceller with the far end silent and
reads the echo reduction as 10 log10(EST_POWER / RES_POWER) before the port
is switched to data mode. With FE_RATIO set, far-end
start-up during training sets FAREND and stops the echo adaptation on every
marked block, so software can wait or restart training. In data mode, CONV
tells software without polling that the slicer error has stayed below
2^CONV_EXP (in units of 2^-26 level²) for CONV_BLOCKS blocks in a row.

Bring-up
--------

Software brings a port up in four steps and moves it from one step to the
next on what it reads over APB, so a slow port takes longer rather than
entering data mode unlearned. The datapath document gives the register
values of every step (Timing and gain loops, Bring-up). Every step except
data mode has a time-out, and a port that reaches it has failed and is switched
off by software. A step's time-out and its minimum length are counted in block
periods (PERIOD / 2 cycles) from the first read of PORT_STATUS after the step's
commit that shows both PENDING and STOPPING clear. By then the first block
under the step's configuration has been issued or dropped, which after an
enable takes at most about two block periods (see Commit and admission). After
a reset, software waits for STATUS.READY before the first commit of step 0 (see
Reset). READY is set 384 cycles after the reset, and an engine that shows no
READY after 2,000 cycles has failed.

=========================== ===================================== ================================================== ========
Step                        Line                                  Ends when                                          Time-out
=========================== ===================================== ================================================== ========
0. Level                    own transmitter and far end on        the gain-step count of AFE_GAIN has not changed    1,024
                                                                  for 256 block periods, with n above -8
1. Equalizer acquisition    far end on, own transmitter silent    the count in the CONV status word has reached      16,384
                                                                  CONV_BLOCKS, and at least 8,192 block periods
                                                                  have passed
2. Echo training            own transmitter on, far end silent    10 log10(EST_POWER / RES_POWER) is at least 63 dB  15,000
                                                                  in 16 reads in a row, one every block period,
                                                                  and at least 7,500 block periods (60,000
                                                                  symbols) have passed
3. Data mode                both on
=========================== ===================================== ================================================== ========

Steps 1 and 2 end only once both their condition and their minimum length
are met, and the minimum lengths are part of the procedure. The short
top-level test (``make top-bringup``) ends the steps on their conditions alone
to keep its length, while ``make bringup-full`` and ``make bringup-seeds``
apply the minimum lengths. The bring-up test counts steps 0 and 1 from the
read of COMMIT_STATUS that shows their enable accepted, up to about two block
periods before PENDING clears. Its time-outs of those steps therefore come no
later than the ones above, but in the full runs its step 1 can end up to two
block periods short of the minimum.

Step 0 sets the AFE gain so that the receive samples have room to rise.
The port runs in data mode with every filter frozen and only the AFE gain
loop on, with RAW_LOW = 0 and RAW_HIGH = 11. The AFE therefore steps its gain
down while a block's raw peak is 11 or more (0.6875 of full scale) and never
steps it up. Once the count stands still, software commits mode off, waits
for PORT_STATUS.STOPPING to clear and enables the port again for step 1. It
waits at most 100,000 cycles. A port that is still stopping then has failed and
stays off, because every commit to it is refused as BUSY until STOPPING
clears. The enable of step 1 starts n at zero, so the AFE's new gain becomes
the reference of the gain compensation and the filters learn at it. Without
step 0, a port whose echo and far end peak near full scale clips after a
far-end rise of 3 dB, and the AFE gain loop cannot remove those clips later,
because the compensation scales every sample back to the gain at enable (see
TDM bus). On the test
loops of the datapath document no sample clips after a far-end rise of 3 dB
once step 0 has run, and the largest sample in data mode was 0.73 of full
scale. A quieter window than 256 blocks sees the rare peaks of echo and far
end together too seldom, most at the higher PAM orders. Step 0 needs both
ends on, so software starts it only once the far end sends, which it can
check with RX_LEVEL (see RX_LEVEL), and a port whose
AFE gain ends at n = -8 may still be clipping and has failed. The restart
between step 0 and step 1 gives up the port's load and region, so no other
port is committed in between.

The coefficients are kept across a stop, and echo training starts from the
echo taps that the region holds. Before the enable of step 0, software
therefore writes the whole region of the port: f(REF) = C of the cursor rule
below, worked out for the AFE gain of the enable, and zero in every other
word, echo taps and unused words included.
Step 0 freezes every filter, so the region still holds these words when the
port is off before step 1. Software then works the cursor rule out again for
the AFE gain that step 0 left and writes the region once more only if C has
changed.

Steps 1 to 3 follow each other by commits of the running port. After every
commit of the procedure, software waits for PENDING and STOPPING to clear
before it commits the port again, because a commit to a port that is still
pending or stopping is refused as BUSY. The bring-up test waits this way after
mode off and after each commit to a running port. It also writes each commit
of a running port just after one of its block starts, but only its scoreboard
needs that, and software need not align its commits with the port's blocks.

The engine has no hold on the line, so the line states of the table are a
requirement on the line card's software. Through its own line protocol with
the far end, and its own transmitter, it must make each step's line state
hold from the first block under the step's configuration. That is block 0
after an enable, and otherwise the first block whose first symbol arrives
after the commit is accepted (see Commit and admission). In particular, the far end must fall silent with the first block
of step 2 and send again from the first block of step 3. The bring-up test
switches its plant's line at exactly that block, so a line that changes
blocks early or late is not covered by the bring-up tests.

MON has MSE_AVG = 4 and FE_RATIO = 0 in every step, and RES_AVG = 4 in every
step but step 2. For step 1, MON also sets CONV_BLOCKS = 256 and CONV_EXP =
round(log2(MSE)) + 1, where MSE is the level that the datapath document gives
for steady data mode (Data-mode figures), so that the threshold lies 1.5 to
4.5 dB above it. For example, PAM-4 on a loop with F = 2.9e-4 and a far-end SNR of 75 dB gives MSE =
97,300, CONV_EXP = 18 and a threshold of 262,144. Software reads the count
rather than the sticky CONV flag, because the count shows that the MSE
average is below the threshold now, while the flag may have been set long
before. The flag can still serve as the interrupt that starts the polling.

Step 1 also sets the equalizer cursor and GAIN, because g must stay below its
clamp of 2^18 - 1 in every block. At the clamp the AGC can no longer bring the
slicer input up to the levels, and it sets LOCK_STATUS.CLAMP and SAT. Software
first works out E = 256 (M - 1) / p(0), the GAIN that the unit cursor would
need, where p(0) is the far-end cursor at the AFE in full scale after step 0.
The rule is:

======================== ============================ =====================
E                        f(REF) before the enable     GAIN
======================== ============================ =====================
at most 2^16             2^22 (1.0)                   E
above 2^16               2^23 - 1 (almost 2.0)        E 2^22 / (2^23 - 1)
======================== ============================ =====================

Every other equalizer and feedback tap is written as zero. The larger cursor
halves the g that the port needs, and GAIN is halved with it so that the
slicer levels stay where they were. For example, PAM-32 on the 2 km loop of
the datapath document has E = 160,083. With the unit cursor its g reached the
clamp by the end of step 1 and stayed there, and with the rule it peaked at
142,470, 5.3 dB under the clamp. With the rule, g stayed at least 5.3 dB under
the clamp on every test loop and PAM order in the double-precision model
(``make loop-run LOOP_LIST=gain``). The datapath document gives the range of
every case (Range of g).

Steps 1 to 3 run the AGC with AGC_STEP = Sa, the smallest shift for which
GAIN x 2^Sa is at least 2^(P+18), where P is the PAM code and GAIN is that of
step 1. A port whose g settles at GAIN then has each AGC update remove between
1/128 and 1/64 of the error of g, and less where g settles higher. The shift
is never rounded to the nearest step, because an estimate just past a rounding
step would then get twice the loop gain, and the wander of g that comes with
it. For example, PAM-16 with GAIN 24,258 gives Sa = 6, since 24,258 x 2^5 =
776,256 lies below 2^20 and 24,258 x 2^6 = 1,552,512 does not. The nearest
step would have been 5.

Step 2 runs with RES_AVG = 6. It asks for a 3 dB margin over the 60 dB
target and for 16 reads in a row because RES_POWER then averages only 64
blocks of a figure that is still falling, and at 60 dB it holds only tens of
counts (about 0.3 dB per count).

Every step, data mode included, is committed with LOCK = 0, so the phase
window stays off during the bring-up, and the bring-up test runs without it.
Software that wants the window commits it later in data mode (see LOCK).

No register gives p(0), the far-end power Pf that sets the equalizer step of
the datapath document, or the steady data-mode MSE, which depends on the
line's far-end SNR and its residual F. The line card's software must supply
them from its own line design, for example as a table of values per loop
class and PAM order taken at the AFE gain of the enable. After step 0, p(0)
is multiplied by 2^(n/4) and Pf by 2^(n/2), where n (zero or negative) is the
gain position that AFE_GAIN shows at the end of step 0. A wrong p(0) moves
GAIN, Sa and the margin of g under its clamp (datapath document, Range of g).
A CONV_EXP set too low keeps step 1 from ending before its time-out, and one
set too high ends it before the equalizer has learned. The bring-up test takes all three from its plant model.

Registers
---------

All registers are 32 bits at word-aligned byte addresses. Bits not listed read
as zero and are ignored on writes.

Global registers
~~~~~~~~~~~~~~~~

======= ================ ==== ============================================= ===========
Offset  Name             Type Fields                                        Reset
======= ================ ==== ============================================= ===========
0x000   ID               RO   0x0CEC0100                                    0x0CEC0100
0x004   STATUS           RO   [0] READY, pool clear finished; [1]           0
                              EVALUATING, a commit is in evaluation
0x008   LOAD             RO   [16:0] utilization U charged to all ports,    0
                              Q0.16
0x00C   BLOCKING         RO   [16:0] blocking term of the last evaluation   0
                              that reached the load checks, Q0.16
0x010   COMMIT           WO   [5:0] port; starts the commit of that port's  reads 0
                              shadow registers
0x014   COMMIT_STATUS    RO   [5:0] port; [9:8] result; [15:12] reason      0
0x020   IRQ_STATUS       RW   [0] OVERRUN, [1] SAT, [2] CLIP, [3] FAREND,   0
                              [5] CONV, [6] LOCK: OR over ports,
                              read-only; [4] COMMIT, write 1 to clear
0x024   IRQ_ENABLE       RW   [6:0] enables for the bits of IRQ_STATUS      0
0x028   IRQ_PORTS_LO     RO   [31:0] ports 0-31 with an enabled flag set    0
0x02C   IRQ_PORTS_HI     RO   [15:0] ports 32-47 with an enabled flag set   0
0x040   PERF_CYCLES      RO   cycles since reset or the last PERF_CLEAR     0, counting
0x044   PERF_BUSY        RO   cycles occupied by slots and history-only     0
                              jobs
0x048   PERF_LANES       RO   productive lane-cycles, one per lane per      0
                              cycle that multiplies an echo or equalizer
                              tap, 8 (Nec + Nff) per slot
0x04C   PERF_CLEAR       WO   any write clears the three counters           reads 0
======= ================ ==== ============================================= ===========

Every global register holds its reset value from the first cycle after a reset
edge, so COMMIT_STATUS reads port 0, result 0 and reason 0 until the first
commit. The commit result is 0 before the first commit, 1 while evaluating,
2 accepted and 3 refused. A read of COMMIT or PERF_CLEAR returns zero and has
no effect.

The performance counters are zero in the first cycle after a reset edge and in
the cycle after the first access cycle of a PERF_CLEAR write. PERF_CYCLES then
grows by one every cycle. A read of any of the three counters returns the value
that it holds in the read's first access cycle. A read of PERF_CYCLES that is
set up in the first cycle after reset has its first access cycle in the second
and returns 1. The counters wrap at 2^32.

Per-port registers
~~~~~~~~~~~~~~~~~~

Port p has 16 words at 0x1000 + 0x40 p. Ten of them (0x00 to 0x1C, 0x28 and
0x2C) are shadow registers. They are read and written freely and take effect only
through a commit. PORT_STATUS and OVERRUNS (0x20 and 0x24) are kept by the
engine. Words 0x30 to 0x3C map to no register, so an access to them gets
PSLVERR and a read returns zero (see APB4).

======= ============ ==== ============================================ =================
Offset  Name         Type Fields                                       Reset
======= ============ ==== ============================================ =================
0x00    PERIOD       RW   [15:0] symbol period, UQ12.4 core cycles      1536 (1 Mbaud)
0x04    TAPS         RW   [8:0] Nec; [21:16] Nff; [28:24] Nfb           80, 24, 8
0x08    POOL_BASE    RW   [12:0] first pool word of the region          0
0x0C    MODE         RW   [1:0] mode; [5:4] PAM; [9:8] decimation;      off, PAM-16, D = 2,
                          [12] freeze ec; [13] freeze ff; [14] freeze   no freeze, REF = 0,
                          fb; [21:16] REF; [22] HOLD                    HOLD = 0
0x10    STEP         RW   [4:0] ec start; [9:5] ec final; [14:10] ff    2, 7, 14, 18,
                          start; [19:15] ff final; [24:20] fb start;    10, 14
                          [29:25] fb final
0x14    GEAR         RW   [15:0] gear interval in blocks; [20:16]       1024, 0
                          leakage shift
0x18    GAIN         RW   [17:0] gain g, UQ10.8                         256
0x1C    LOOP         RW   [4:0] KP; [9:5] KI; [14:10] AGC_STEP;         0
                          [19:15] THRESH; [23:20] RAW_LOW;
                          [27:24] RAW_HIGH; [28] PLL_ON; [29] AGC_ON;
                          [30] AFE_GAIN_ON
0x20    PORT_STATUS  RW   [0] OVERRUN, [1] SAT, [2] CLIP, [3] FAREND,   0
                          [4] CONV, [5] LOCK, sticky, write 1 to
                          clear; [8] PENDING; [9] STOPPING; [11:10]
                          mode, read-only
0x24    OVERRUNS     RW   [15:0] overrun count, saturating; any write   0
                          clears it
0x28    MON          RW   [3:0] MSE_AVG; [7:4] RES_AVG; [11:8]          0
                          FE_RATIO; [23:12] CONV_BLOCKS; [28:24]
                          CONV_EXP
0x2C    LOCK         RW   [5:0] WINDOW, half-width in phase steps,      0
                          0 for none; [31:16] CENTER, signed phase
                          position
======= ============ ==== ============================================ =================

Mode is 0 off, 1 echo training, 2 data (3 is refused). PAM codes 0 to 3 select
PAM-4, 8, 16 and 32. Decimation codes 0 to 3 keep every first, second, fourth
or eighth error. PORT_STATUS.mode is the mode of the newest accepted
configuration, and reads off while the port is stopping.

REF names the equalizer's cursor tap f(REF). With HOLD set, a data-mode block
leaves f(REF) exactly as it is (no gradient and no leakage), and with PLL_ON
also set it leaves f(0) to f(REF-1) as well. The datapath document gives the
reason and the bring-up that uses it (Timing and gain loops).

LOOP configures the port's timing and gain loops, which the datapath document
specifies. The phase loop runs when PLL_ON is set. It is a PI filter of the
precursor error (the slicer error of one symbol times the next decision) with
the shifts KP and KI. It sends one phase step each time its accumulator reaches
2^THRESH either way and then takes 2^(THRESH-1) out of the accumulator, so a
step back needs 1.5 x 2^THRESH (hysteresis). The gain g follows the slicer levels
with the shift AGC_STEP when AGC_ON is set. With AFE_GAIN_ON the AFE gain steps
down when the block's raw peak P (the top four bits of the largest receive
magnitude) is at least RAW_HIGH, and up when P is below RAW_LOW. The reset value
0 keeps all three loops off.

LOCK bounds the phase loop in data mode. With WINDOW set, a phase command that
would take the phase position (PHASE_POS bits 15:0) further from CENTER than
WINDOW steps is not sent. The refusal sets the port's LOCK flag and the EDGE
bit of the LOCK_STATUS word, and the next phase command that is sent clears
EDGE. Commands towards CENTER are always sent, except an earlier command
32,768 steps from CENTER, which the 16-bit distance counts as past the window.
Software that has acquired the phase writes CENTER from PHASE_POS and a WINDOW
of at least five steps, so that the loop can still follow a phase step of four
of the line, and a loop that loses the lock stops at the window edge and
raises the interrupt instead of running away. CENTER counts in the phase
position of the current run, which restarts at zero at every enable, so an
enable is committed with LOCK at zero and LOCK is set again once the new run
is in data mode.

MON configures the monitors. MSE_AVG is the averaging shift of the MSE, and
RES_AVG that of the residual and echo-estimate powers in echo training. A block
is marked far-end when its residual power exceeds the running average shifted
left by FE_RATIO. CONV is set once the MSE average has stayed below 2^CONV_EXP
for CONV_BLOCKS consecutive blocks.

Status block
~~~~~~~~~~~~

Port p has 16 read-only words at 0x2000 + 0x40 p. Words 0x00 to 0x2C are kept
by the AFE interface, the timing and gain loops and the monitors, and words
0x30 to 0x3C read as zero. Writes are ignored and return no error.

======= ============ ================================================= =========
Offset  Name         Fields                                            Kept by
======= ============ ================================================= =========
0x00    LIVE_GAIN    [17:0] gain g in use, UQ10.8                      loops
0x04    AFE_GAIN     [3:0] net AFE gain steps n, signed; [31:16] gain  loops
                     steps sent, wrapping
0x08    PHASE_POS    [15:0] net phase steps, signed; [31:16] phase     loops
                     steps sent, wrapping
0x0C    LOOP_INTEG   [31:0] phase loop integrator I, signed            loops
0x10    LOOP_ACC     [31:0] phase accumulator A, signed                loops
0x14    MSE          [31:0] MSE average                                monitors
0x18    RES_POWER    [31:0] residual power average                     monitors
0x1C    EST_POWER    [31:0] echo-estimate power average                monitors
0x20    CONV         [0] MSE average below 2^CONV_EXP now; [27:16]     monitors
                     consecutive blocks below it
0x24    LOCK_STATUS  [0] EDGE, the window refused a phase command      loops
                     since the last one sent; [1] CLAMP, the last AGC
                     update clamped g
0x28    AFE_STATE    [3:0] gain position n of the AFE interface,       AFE
                     signed; [4] and [5] a command of an even or odd   interface
                     block is pending; [23:16] and [31:24] those
                     commands
0x2C    RX_LEVEL     [3:0] PEAK; [15:8] MEAN; [19:16] COUNT; [24]      loops
                     VALID
======= ============ ================================================= =========

Control forwards a read of words 0x00 to 0x2C to the unit that keeps the word,
and that unit answers within ``CEC_STAT_ANSWER_MAX`` = 4 cycles. The read
therefore ends two to six cycles after the first access cycle, and a word that
is not answered in time reads as zero. Words 0x30 to 0x3C have no unit behind
them and read as zero with one wait state, as the global registers do. Every
word reads zero after reset, also in the first cycle after it.

AFE_STATE
^^^^^^^^^

The AFE interface counts the gain steps that the AFE has taken, which gives the
n that compensates the receive samples (see TDM bus), and it holds the commands
that the loops have asked for and that have not yet gone out. AFE_GAIN and
PHASE_POS count a command when the loops make it, so the difference between
them and AFE_STATE is the commands still on their way.

====== ============ ====== ======================================================
Bits   Field        Reset  Meaning
====== ============ ====== ======================================================
3:0    N            0      gain position n of the interface, signed, -8 to 7
4      PEND_EVEN    0      the command of an even block is pending
5      PEND_ODD     0      the command of an odd block is pending
17:16  EVEN_PHASE   0      phase part of that even block's command
19:18  EVEN_GAIN    0      gain part of that even block's command
23:20  EVEN_BLOCK   0      number of that even block, modulo 16
25:24  ODD_PHASE    0      phase part of that odd block's command
27:26  ODD_GAIN     0      gain part of that odd block's command
31:28  ODD_BLOCK    0      number of that odd block, modulo 16
====== ============ ====== ======================================================

The parts are coded as on the command lines (01 later or up, 11 earlier or
down, 00 none), and the block number counts as TUSER bits 3:0 do, dropped
blocks included. The fields of a command that is not pending read as zero, and
so do bits 15:6. A block whose loops make no command, with both parts 00 as in
every training block, leaves nothing pending.

The command of block k is pending from the cycle in which the loops write the
state of block k, which is also the write from which AFE_GAIN and PHASE_POS
count it, until the strobe of symbol 8(k+2)+7 that carries it. That strobe
ends it, and N moves by its gain part with the same strobe. So while the port
runs, AFE_GAIN bits 3:0 equal N plus the gain parts of the pending commands,
and PHASE_POS bits 15:0 equal the AFE's phase position plus their phase parts.
At most two commands are pending, those of the two blocks before the block
being received, and the two are of different parity.

For example, the AFE gain loop steps the gain down after block 20, an even
block with number 4 modulo 16, at n = 0. From the loops' write of block 20's
state until the strobe of symbol 183, AFE_GAIN shows n = -1 while AFE_STATE
shows N = 0 with PEND_EVEN set, EVEN_GAIN = 11 and EVEN_BLOCK = 4. From that
strobe on, AFE_STATE shows N = -1 and PEND_EVEN clear.

Let A be the first access cycle of the read, the first cycle with
``s_apb_psel`` and ``s_apb_penable`` both high. The read shows every symbol
that the interface takes with a strobe in cycle A or earlier and none after
it, and every loop state write of cycle A + 1 or earlier and none after it.
It ends four cycles after A.

A stop freezes the word. From the cycle in which COMMIT_STATUS shows the
commit of mode off accepted, AFE_STATE keeps N and the pending commands as they
were. A command that the loops ask for later, for the block whose slot was
issued before the stop, is added as pending. None of these commands is driven
after the stop. A command whose symbol had its strobe in the cycle in which
COMMIT_STATUS first shows the stop, or in the cycle before it, may still have
reached the AFE, although the interface did not take that symbol and so still
shows the command. The word holds these values while the port is stopping and
off.

An enable clears the word. From the cycle in which COMMIT_STATUS shows the
enable accepted, AFE_STATE reads N = 0 and no command pending, because the
AFE's gain and phase at the enable become the new reference of the new run.
Software that wants to know how far the AFE moved in the last run therefore
reads AFE_STATE before it enables the port again. The AFE's gain has then moved
by N steps and its phase by PHASE_POS bits 15:0 less the phase parts of the
commands shown, and where a command is shown, the AFE may also have taken that
one in the cycle of the stop. With no command shown, AFE_GAIN and PHASE_POS
match the AFE exactly.

RX_LEVEL
^^^^^^^^

The loops measure the receive level of every block in the units of the level
step. P is the raw peak of the block, the top four bits of the largest receive
magnitude on the bus, min(abs(r), 32767) >> 11, which is the value that RAW_LOW
and RAW_HIGH are compared with. The blocks are counted in groups of
``CEC_RX_LEVEL_BLOCKS`` = 16, and at the end of each group RX_LEVEL takes the
largest P of the group and the sum of its 16 values of P, which is the mean P
in sixteenths.

====== ======= ====== ==========================================================
Bits   Field   Reset  Meaning
====== ======= ====== ==========================================================
3:0    PEAK    0      largest P of the last complete group
15:8   MEAN    0      sum of P over the last complete group, the mean P as UQ4.4
19:16  COUNT   0      blocks of the current group so far, 0 to 15
24     VALID   0      a group has completed in this run
====== ======= ====== ==========================================================

Every block that reaches the loops is counted, in echo training and in data
mode, clipped and far-end blocks included. Dropped blocks are not counted. The
first block of a run to reach the loops, the one that starts the loop state
afresh (datapath document, Timing and gain loops), starts the first group with
every field at zero, so after it COUNT reads 1. After an enable the word keeps
the previous run's values until that block has written its state, as the other
loop words do, and it reads zero for a port that has not finished a block
since reset. A read is answered like the other loop words. With A the first
access cycle, it shows every loop state write of cycle A + 2 or earlier and
none after it, and it ends five cycles after A. When the scheduler decides an
issue in cycle A + 1, the read waits a cycle, shows the writes of cycle A + 3
or earlier and ends six cycles after A (see Requests that meet).

For example, a group in which twelve blocks peak at P = 3 and four at P = 9
gives PEAK = 9 and MEAN = 72, a mean P of 4.5.

Software can check that the far end sends before it relies on the level step.
It enables the port for step 0 with AFE_GAIN_ON clear, waits for VALID and
compares PEAK and MEAN with the level of its own echo alone, and then commits
AFE_GAIN_ON, which starts the step. VALID is set once 16 blocks have reached
the loops, about 17 block periods after the enable when no block is dropped,
so software waits at most 32 block periods. A port without VALID by then, or
without the far end in its level, has failed and is switched off. The check
is optional. The bring-up test leaves it out and starts step 0 with
AFE_GAIN_ON set, because its far end sends from the enable, so no test runs
it.

Pool window
~~~~~~~~~~~

The pool window at 0x8000 + 4A, for A from 0 to 6143, reads and writes pool
word A in bits [23:0].

Commit and admission
--------------------

A write to COMMIT starts the evaluation of port p's shadow registers. Within 64
cycles COMMIT_STATUS shows accepted or refused, and IRQ_STATUS.COMMIT is set. A
refused commit changes nothing. The first failing check, in this order, gives
the reason:

=== ========== ===================================================================
#   Reason     Refused when
=== ========== ===================================================================
9   CLEARING   the pool clear after reset has not finished
8   BUSY       the port is stopping, or an accepted change is still pending
1   RANGE      PERIOD outside 1024 to 48000, Nec outside 16 to 256, Nff outside
               8 to 48, Nfb above 16, mode 3, or a start step above its final step
2   ALIGN      POOL_BASE is not a multiple of 16
3   POOL       the region runs past word 6143
5   INPLACE    the port is running, a tap length changes, and the new region
               overlaps the port's current region
4   OVERLAP    the region overlaps a region reserved by another port
6   LOAD       utilization would exceed 58982 (90%)
7   BLOCKING   utilization plus blocking plus gap reserve would exceed 65536
=== ========== ===================================================================

A commit of mode off skips every check but CLEARING and BUSY, and BUSY then
applies only to a stopping port, so a port can always be switched off. It also
cancels a pending change. A stopping port keeps the charge and both regions of
a change it cancelled until STOPPING clears. A commit of mode off to
a port that is off is accepted and changes nothing.

The load of one configuration is u = ceil(L x 2^17 / PERIOD) in units of
2^-16, which is L / (8T) rounded up. Utilization U is the sum of the charged
loads of all ports that are not off. The blocking term is
ceil((Lmax + 12) x 2^17 / Pmin), where Lmax is the longest charged slot and Pmin
the shortest charged PERIOD. The gap reserve is 256 (2 cycles in 512). A port
is charged its configuration's u, L and PERIOD. While a change is pending it is
charged the longer L and the shorter PERIOD of its old and new configurations,
and the u of that pair, because every block of the port then has the deadline
of the shorter PERIOD (Overruns). For example, a change from L = 86 at PERIOD
48000 to L = 8 at PERIOD 1024 is charged u = ceil(86 x 2^17 / 1024) = 11,008
while it is pending, and 1024 once it has landed. At the reference load (48 ports, PERIOD 1536, L = 14) each port
is charged 1195, U = 57360, the blocking term is 2219 and the sum is 59835.

The blocking term covers a long slot that starts just before a burst of blocks
becomes ready. Slots cannot be interrupted, and the earliest slot that can
take a block starts 12 cycles after the strobe of its last symbol (the block
lead of Datapath and unit interfaces, "Ready events and stops"), so a block can
wait up to Lmax + 12 cycles before the earliest-deadline order applies to it. Charging that wait once at
the shortest block period, on top of the utilization, is the usual sufficient
condition for non-preemptive earliest-deadline-first scheduling with each
deadline counted from the moment the engine sees the block.

A port reserves its region from acceptance until it is off again. While a
change is pending it reserves both its old and its new region.

An accepted change takes effect with the first block whose first symbol arrives
after the cycle in which the commit was accepted. Blocks started before keep the
old configuration. The change stays pending, with PORT_STATUS.PENDING set, until
the first block under the new configuration is issued or dropped. By then every
slot under the old configuration has written back, so software that wants to
write coefficients of a running port commits a freeze and waits for PENDING to
clear. The first slot under a new configuration applies no gradient.

Enabling a port (a commit of a mode other than off to a port that is off) starts
block 0 at the port's next symbol. An enable is pending like a change, with
PENDING set until block 0 is issued or dropped. History and decisions from before the enable
read as zero, and the coefficients are kept, so software writes the initial set
first.

Committing mode off stops the port at once. Its partial block and its ready
blocks are discarded without output and without counting as overruns, and a
slot already issued completes and delivers its output. PORT_STATUS.STOPPING is
set until that slot has left the feedback unit and the port's cool-down has
ended, so that the block's loop and monitor state are written too. Only then
are the port's load and regions released, and commits to the port are refused
as BUSY until then.

Overruns
--------

A block not issued before its deadline is dropped. The drop is counted in
OVERRUNS, sets the port's OVERRUN flag, and produces no output. The block's
symbols still enter the port's history through a history-only job, and the
block's stored decisions and errors are zero. The port's next slot therefore
applies no gradient, and its feedback filter sees zero decisions for the
dropped block.

Let S be the ready cycle of a block, the cycle of the strobe of its eighth
symbol. The block's deadline is S + PERIOD / 2 (eight symbol periods, rounded
down), where PERIOD is the one that admission charges the port when the block
becomes ready. That is the PERIOD under which the block was assembled, or the
smaller of the old and new PERIODs while a change of the port is pending. When a
commit to a running port is accepted in cycle A, every block that the port holds
then gets the deadline A + PERIOD / 2 with the new PERIOD, where that is
earlier. The engine reads the charged PERIOD 4 cycles after the strobe, so a
block whose strobe comes 1 to 3 cycles before A already takes the new PERIOD,
and its deadline lies up to 3 cycles before A + PERIOD / 2.

Each block thus has one charged block period from the moment the engine sees it
under the charged configuration, as admission's blocking term assumes (Commit
and admission), with one exception. After a rate increase the block that waited
at the acceptance and the port's next block can be due as little as 7/16 of
the new block period apart, when the AFE sends the next block's first symbol
right after A. The port then needs L / 8 more than its charge in that window
(11 cycles at L = 86), and admission leaves at least 0.78 (Lmax + 12) spare
there, which covers one such change at a time (design review C-9).

These deadlines hold as long as every block's symbols arrive no faster than the
PERIOD under which it is assembled, so software commits a rate increase before
the AFE sends at the new rate, and a rate decrease after the AFE has slowed
down. A port then never has more than two ready blocks, and none of its three
block buffers is written again while the block in it waits. As a second guard,
a block that still waits when the port's next block becomes ready gets the
earlier of its own deadline and S' + PERIOD' / 8 (rounded down), where S' and
PERIOD' are those of the next block. Under the rule above this cap never moves a
deadline. When a port's symbols come faster than its PERIOD, a block can still
be lost without a count (design review C-5).

For example, ports 11 and 12 run at PERIOD 48,000 beside ports 0 to 10 at
PERIOD 4096, and both are committed to PERIOD 1024 while their block 1 is
assembled. Block 1 becomes ready while the change is pending, so its deadline
lies 512 cycles after its ready cycle instead of 24,000. The earliest-deadline
order issues it right after port 0's block of the same frame, the only one
queued when that slot was picked, and ahead of ports 1 to 10. With the sink
stalled every block is still dropped at its deadline and counted.

Requests that meet
------------------

================================== ================================================
Case                               Outcome
================================== ================================================
APB pool write between a word's    the write-back overwrites the APB write; freeze
read and its write-back            the filter and wait for PENDING to clear first
APB pool read of a word in flight  returns the value in the bank in the serving cycle
Commit while a slot of the port    the slot keeps the configuration of its block;
is issued                          the change applies from the next started block
Two commits to one port            the second is BUSY until the first is no longer
                                   pending; a COMMIT write during evaluation gets
                                   PSLVERR
Mode off while a slot is issued    the slot completes and delivers its output;
                                   STOPPING until its cool-down has ended
Pool access under full load        served in the first idle cycle of its bank,
                                   at most 600 cycles
Block ready at the same cycle as   EDF order; equal deadlines go to the lower port
another port's block
Status read of a monitor or loop   returns the values after that block, taken
word whose state RAM read falls in from the state being written, three or four
the cycle of the port's block-end  cycles after the request as usual
state write
Status read of a monitor or loop   served one cycle later
word in the cycle of the issue
decision for a slot of any port
Status read of a word whose unit   zero, ``CEC_STAT_ANSWER_MAX`` cycles after the
does not answer                    request
AFE_STATE read and the strobe of   the symbol counts, with the command it carries,
a symbol of the port               when its strobe came in the read's first access
                                   cycle or earlier
AFE_STATE read and the loops'      the command shows as pending when the write
state write of a block with a      came in the cycle after the read's first access
command                            cycle or earlier
Shadow write and commit of the     the commit sees the write, because the COMMIT
same port back to back             access follows the write's last cycle
Shadow write to a port during the  the commit takes the shadow registers as they
evaluation of its commit           were at its COMMIT write, and the write counts
                                   for the next commit
================================== ================================================
