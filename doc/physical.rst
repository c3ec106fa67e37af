Physical design
===============

Crocus-EC is synthesized with the OpenROAD flow on IHP SG13G2 at one 96 MHz
core clock. The flow takes the engine whole or one unit at a time, from one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Layout (``make pnr``) uses the same two files with
a few layout settings on top, and it takes one unit at a time, because the
whole engine, about 550,000 cells, is far larger than the flow routes in a
few hours on our build machines.

Running synthesis
-----------------

``make synth UNIT=<module>`` synthesizes one module and its submodules, and
``cec_top`` is the default. The target calls ``syn/synth.sh``, which works in
``build/synth/<module>/`` and does the following:

1. It copies ``rtl/`` and the synthesis RAM wrappers into the build folder and
   records a SHA-1 of every copied file, so a result can always be traced to
   the sources it came from.
2. It collects the module's files by following its ``cec_*`` instances.
3. It runs the flow's ``synth`` step. Yosys reads the sources through slang,
   the coarse passes run with ``-noabc`` so adders keep their fast structure,
   and ABC maps the result to the standard cells.
4. It times the netlist in OpenROAD twice, as synthesized
   (``sta_synth.rpt``) and after buffering (``sta_buffered.rpt``), beside the
   flow's ``synth_stat.txt`` in ``reports/ihp-sg13g2/<module>/base/``.

Yosys must run with a short ``TMPDIR`` because ABC can hang otherwise, so the
script sets ``TMPDIR=/tmp``.

A module can be synthesized at the parameters it has inside its unit with
the same ``PNR_PARAMS``, ``PNR_DEFINES`` and ``PNR_TAG`` as a layout run (see
Layout), and the run then works in ``build/synth/<module>.<tag>/``. For example, the narrow
gradient sum of the adaptation unit is measured by::

   make synth UNIT=cec_adapt_grad NUM_CORES=1 PNR_TAG=narrow PNR_PARAMS="REGR_W 6"

Constraints
-----------

Every port except ``clk`` gets a maximum and a minimum delay. The same
budgets apply to every unit, so a path between two units is given the period
less two port budgets.

The delays are not counted from the ideal edge of ``clk``. In the engine the
neighbouring unit's flops hang on the same clock tree as the unit's own, so
their data cannot leave before that tree has reached them. The port delays are
therefore given against ``clk_unit``, a virtual clock of the same period whose
source latency stands for the clock latency of a neighbouring unit's flops.
A source latency is kept when the flow propagates the clocks after clock tree
synthesis, so the same file serves synthesis, layout and sign-off.

============================= ============ ==============================================
Constraint                    Value        Reason
============================= ============ ==============================================
clock ``clk``                 10.417 ns    96 MHz core clock
``clk_unit`` source latency   0.5 ns       the clock latency at the end of the worst hold
                                           path of the loops unit's first layout
                                           (0.58 ns), rounded down
input delay, maximum          3.125 ns     30% of the period for the sending unit
input delay, minimum          0.1 ns       a neighbouring flop drives the pin directly
output delay, maximum         3.125 ns     30% of the period for the receiving unit
output delay, minimum         -0.1 ns      hold time of the receiving flop
============================= ============ ==============================================

The latency of ``clk_unit`` is a single value, the same at both corners and
for setup and hold, and it is a model of the engine's clock tree, not a
measurement of it. A neighbour whose flops see the clock later than 0.5 ns
leaves an input path less setup time than the check gives it, and one whose
flops see it earlier leaves the path less hold time. A
path from an input straight to an output sees the latency at both ends, so
it keeps the whole period less the two budgets. Before clock tree synthesis
the unit's own clock is ideal, so an output driven straight from a flop shows
up to 0.5 ns of negative hold slack in ``make synth``, which the propagated
clock removes in layout. The layouts made before commit 96583dc counted the
port delays from the ideal edge of ``clk``, and the tables below say which
constraint each run used.

There are no timing exceptions in the constraint file. Layout reads the same
file, and there the reset input is timed like every other input.

RAM macros
----------

The flow refuses any memory over 4,096 bits. Synthesis therefore reads
``syn/cec_ram_1p.v`` and ``syn/cec_ram_2p.v`` in place of the behavioral
wrappers in ``rtl/``. They have the same module names, ports and read
behaviour, and they build each array from the PDK's SRAM macros. An array of
4,096 bits or less stays in flip-flops. Simulation normally uses the behavioral
wrappers, so no RTL file depends on the macros.

The synthesis wrappers are simulated on our own cycle models of the four
macros in ``dv/macros/``, written from the PDK's datasheets and behavioral
Verilog. A read returns its word at the next clock edge and the output holds
until the next read, a write merges under the bit mask, and the two-port model
returns X for a read of the word the other port writes in the same cycle,
because the macro has no conflict handling. The models check that BIST is off
and the delay select is tied high. Access and setup times are not modelled.
``make syn-unit-coef_store`` runs the coefficient store testbench and
``make syn-top-NAME`` a top-level test on these models, each in its own build
folder, and ``make lint`` also lints this build with Verilator and slang. The
verification document lists the top-level tests that ``make test`` runs on
them and the two that fail there.

The macros are placed in a grid of tiles. Columns are 32 or 64 bits wide, and
unused upper bits are tied off. When an array is deeper than one macro, the
upper address bits select the row of tiles, and a small register remembers
which row the last read went to, so the output holds until the next read as
the behavioral wrapper does. Port A of a two-port macro writes and port B
reads. The write mask goes to the macro's bit mask.

The read access time of a macro grows quickly with depth, and at the slow
corner the deeper macros use up most of the cycle:

========================== =========================================
Macro depth                Clock to read data, slow corner
========================== =========================================
256 words                  5.1 to 5.4 ns
512 words                  6.3 to 6.7 ns
1,024 words                7.1 to 7.5 ns
2,048 words                9.0 to 9.1 ns
========================== =========================================

We therefore use 512-word macros for single-port arrays and 256-word or
512-word macros for two-port arrays, and we never use deeper ones. The
figures are the Liberty values at the smallest load and input slew.

============================== ============= ================================ ======
Instance                       Array         Macro                            Count
============================== ============= ================================ ======
coefficient bank (each of 16)  384 x 24      RM_IHPSG13_1P_512x32_c2_bm_bist  1
transmit history line          1,584 x 48    RM_IHPSG13_1P_512x64_c2_bm_bist  4
receive history line           336 x 128     RM_IHPSG13_1P_512x64_c2_bm_bist  2
block buffer                   144 x 192     RM_IHPSG13_2P_256x32_c2_bm_bist  6
active configuration           96 x 229      RM_IHPSG13_2P_256x32_c2_bm_bist  8
shadow configuration           48 x 216      RM_IHPSG13_2P_256x32_c2_bm_bist  7
feedback state                 48 x 307      RM_IHPSG13_2P_256x32_c2_bm_bist  10
control port table             48 x 56       flip-flops                       
control excess table           48 x 17       flip-flops                       
scheduler block counters       48 x 34       flip-flops                       
output FIFO                    64 x 37       flip-flops                       
============================== ============= ================================ ======

The macros' LEF, GDS and slow, typical and fast Liberty files are taken from
the PDK by ``syn/config.mk``. The power grid for the macros (``VDD!``,
``VDDARRAY!`` and ``VSS!``) belongs to layout and is set up in
``syn/pnr_pdn.tcl`` (see Macros and power).

Timing before layout
--------------------

The netlist is timed for setup at the slow corner (1.08 V, 125 C) and for
hold at the fast corner (1.32 V, -40 C). The clock is ideal and nets have no wire
load, because nothing is placed yet. Paths from ``rst`` are not timed here
because the reset net is buffered only at placement. Port paths are reported
in their own groups (``input`` and ``output``), because they depend on the
assumed budgets of the neighbouring units, and the ``clk`` group holds the
paths between registers and macros inside the module.

ABC buffers the logic it maps in chains of small buffers, but it leaves flop
outputs unbuffered. A valid or select flop that drives a thousand enables
then shows 10 ns or more on its own output.
At floorplan the flow takes buffers out of failing paths, and at placement it
buffers high-fanout nets. The second timing run does both before layout, with
``remove_buffers`` and ``repair_design -pre_placement``, and it is the better
estimate of what layout will see. The run as synthesized is kept because it
needs no repair step to explain it. In the whole engine 86,085 of the 550,000
cells are buffers after synthesis.

Hold slack before clock tree synthesis is not meaningful. The macros need up
to 0.34 ns of hold at the fast corner, which a flop driving a macro pin
directly does not give with an ideal clock. Hold is repaired after clock tree
synthesis with a margin of 0.2 ns (``HOLD_SLACK_MARGIN``), and of 0.5 ns in
the macro units.

Results
-------

The whole engine is synthesized with its hierarchy kept, so that the report
gives every unit's share, by ``SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top``.
Every figure in this section comes from that run on the RTL of commit 759c591,
which is the RTL of this release, with the port delays against ``clk_unit``
(see Constraints). The cell count includes the macros. A setup slack is the
worst over all path groups at the slow corner, on data pins only and with an
ideal clock.

================================== ==========================================
Figure                             Whole engine
================================== ==========================================
cells                              557,803
of which buffers                   87,512
of which flip-flops                55,586
SRAM macros                        65 (16 of 1P 512x32, 6 of 1P 512x64, 43 of 2P 256x32)
area                               14.40 mm², of which 6.32 mm² macros
setup slack as synthesized         +1.53 ns
setup slack rebuffered             +2.77 ns (63,479 buffers added in 45,261 nets)
hold slack                         -0.73 ns (ideal clock, see above)
run time                           33.8 min, 4.41 GB peak in Yosys
================================== ==========================================

The worst path as synthesized is still a stage of the feedback phase, from
``terms4_reg`` to ``low_half5_reg`` of phase 0, through 32 logic cells and 24
buffers, arriving at 8.70 ns. After rebuffering the worst path runs from a
transmit history line macro to the window register of the history store
(``win_tx``), arriving at 7.45 ns, of which 6.31 ns is the macro's read
access. The rest is the window multiplexer (three cells), two gates and the
register's load enable. The worst hold path is an output driven straight from
a flop, which the unit's own clock latency covers once the clock is
propagated. Of the run time, Yosys took 23 min 6 s at a peak of 4.41 GB, and
the two timing runs in OpenROAD about 10 minutes. The run shared an
eight-core machine with two layout runs and a CI run, and the
flow does not record the peak memory of the timing runs. ABC used 32 delay
cells (``sg13g2_dlygate4sd2_1``) as buffers, one in each update lane of the
adaptation unit, which ``scripts/synth_units.py`` lists with the latches, of
which there are none.

Against the run of commit 1b8faf9 (550,000 cells, 14.21 mm², +1.88 ns as
synthesized and +2.44 ns rebuffered), the engine has 7,803 more cells and one
more two-port macro, in control. The largest changes are control (+3,235
cells), the scheduler (+2,362), the history store (+1,927), the loops unit
(+1,262) and the AFE interface (+1,141), and the feedback unit (-1,186) and
output unit (-1,098) became smaller. The RTL changes since include registered
macro pins in the history store, the AFE interface, the monitors and the
coefficient store. We have not measured the share of each change.

The same target run on commit 96583dc, which differs only in the monitors' and
loops unit's status reads, gave 557,021 cells with the same worst paths and
slacks. Its counts of the control unit, the scheduler, the AFE interface and
the adaptation unit differ from this run's by 68 to 232 cells, although their
RTL is the same, so a few hundred cells of difference between runs is noise
of the synthesis and not a change of the design.

The figures below compare the run before that, on commit 50d5b0d, with the
run of commit 1b8faf9, and explain the large drop between them. The engine
had 92,331 fewer cells (550,000 against 642,331) and 0.43 mm² less area
(14.21 against 14.64 mm²). As synthesized, the worst setup slack went from
-83.30 ns to +1.88 ns, and rebuffered from +2.28 ns to +2.44 ns. Most of the
change comes from the following:

* The feed-forward array went from 231,633 to 146,667 cells. Its buffers went from 119,354
  to 26,080, while its other cells grew by about 8,300. The array has since
  been split into lane groups and summing modules, which ABC maps one module
  at a time, and ``row_valid`` no longer enables its datapath registers (see
  Timing fixes). The old worst path started at ``valid_pipe_reg[0]`` of the
  array, a single flop that drove 3,468 pins and took 64.2 ns on its own
  output, and no such path is left. We have not measured the share of each
  change.
* The scheduler went from 41,197 to 30,609 cells when its block counters
  moved into a table (see Per-port state).
* MODE.REF and HOLD widened the shadow configuration to 194 bits, which added
  one two-port macro to control (64 in all, 0.10 mm²).
* The feedback state unit went from 328 to 548 flip-flops with its read
  address and write port registered (see Timing fixes).

The units' shares below are summed over each unit's own submodules. The area
includes the unit's macros. ``scripts/synth_units.py`` prints this table and
the whole engine's counts from the ``synth_stat.txt`` of a run, with the macro
areas taken from the PDK's Liberty files.

============== ======= ========== =============== ==========
Unit           Cells   Area (mm²) Of which macros Flip-flops
============== ======= ========== =============== ==========
cec_ctrl       75,699  2.66       1.44            10,957
cec_ff_array   146,693 1.77       0               7,096
cec_mon        55,209  1.40       0.58            5,704
cec_coef_store 4,103   1.34       1.28            707
cec_adapt      96,816  1.31       0               6,752
cec_hist_store 19,292  1.23       0.90            3,099
cec_fb_slicer  74,943  1.06       0               6,647
cec_fb_state   1,645   1.00       0.96            548
cec_loops      15,754  0.89       0.58            3,533
cec_afe_if     13,306  0.81       0.58            2,319
cec_sched      32,971  0.54       0               4,592
cec_out_mon    20,652  0.38       0               3,577
cec_row_seq    720     0.01       0               55
cec_top        557,803 14.40      6.32            55,586
============== ======= ========== =============== ==========

The feed-forward array is the largest logic, with the longest logic in one
cycle, in the multiplier stages. Its six echo lane groups are 9,091 cells
each, its two equalizer lane groups 27,988 each and its eight summing modules
4,491 each. The feedback unit's cells come mostly from its two phases, about
30,500 cells each, and their capture bank sets, about 6,800 each. Each phase
forms the non-recursive feedback products of up to sixteen 18-bit taps with
6-bit decisions and the gain product g times z once every two cycles.

Control keeps its per-port tables that are read one port at a time behind the
RAM wrappers, and the per-entry fields that the overlap comparators and the
trees need at once in their own registers with decoded write enables. Its two
pipelined trees (period and length) are about 20,000 of its cells, and its
macros are more than half its area.

Per-unit slack is not given by this run. The unit runs that gave it
(``make synth UNIT=<unit>``) were made on older RTL and have not been
repeated, except for the loops unit (see Timing fixes).

Per-port state
--------------

The monitors, the output unit, the scheduler and control each keep state for
every one of the 48 ports. Such state can go into a RAM when it is read and
written for one port at a time and the pipeline has a spare cycle for the
read. The synthesis wrapper builds an array of more than 4,096 bits (more than
85 bits a port) from macros and keeps a smaller one in flip-flops, where the
gain is only the logic that each port no longer needs of its own. State
that the earliest-deadline tree, the overlap comparators, the length and period
trees or the interrupt logic read for every port in the same cycle stays in
registers. The table lists the per-port state of these units and how it is
read.

.. list-table::
   :header-rows: 1
   :widths: 12 40 10 38

   * - Unit
     - State
     - Bits a port
     - Read by, and where it is kept
   * - cec_sched
     - ready queue, two entries of deadline, buffer, generation and clip
     - 40
     - the EDF tree and the drop scan, all ports at once, in registers
   * - cec_sched
     - due flags of the two entries
     - 2
     - compared with now + 2 every cycle, in registers
   * - cec_sched
     - block count and cool-down
     - 3
     - candidate masks, all ports at once, in registers
   * - cec_sched
     - fill, sequence, mod-3, last generation, gear offset and gear count
     - 34
     - the issue stage, one port, now in the block counter table
   * - cec_mon
     - MSE, residual and estimate powers, far-end count, convergence count
     - 163
     - slot issue and status reads, one port, in the state RAM (6 macros)
   * - cec_mon
     - state valid bit
     - 1
     - one port, but cleared for all ports by reset, in registers
   * - cec_out_mon
     - sticky flags
     - 6
     - the interrupt and the port status, all ports at once, in registers
   * - cec_out_mon
     - overrun counter
     - 16
     - the OVERRUNS register and its own increment, one port, in registers
   * - cec_ctrl
     - shadow configuration
     - 216
     - APB and commit, one port, in the shadow RAM (7 macros)
   * - cec_ctrl
     - active configuration, two copies
     - 2 x 229
     - the scheduler's pick, one entry, in the active RAM (8 macros)
   * - cec_ctrl
     - port table (region, load, taps) and excess table
     - 56 + 17
     - commit, release and issue, one port, in the RAM wrapper, which keeps
       these 3,504 bits in flip-flops
   * - cec_ctrl
     - reserved entries (base, end, slot length, period), two a port
     - 2 x 42
     - the overlap comparators and the two trees, all entries at once, in
       registers (4,032 bits)
   * - cec_ctrl
     - run state (run, stopping, pending, generation, data mode, excess, settle
       count)
     - 9
     - the scheduler, the AFE interface and the status, all ports at once, in
       registers
   * - cec_ctrl
     - written bits of the shadow registers
     - 9
     - one port, but cleared for all ports by reset, in registers

What dominates each unit:

* In the scheduler the 48 port slices were 30,613 of its 41,425 cells and
  0.463 of its 0.603 mm² before the move below. Each slice held 79 flip-flops,
  34 of them block counters, and most of its logic was the counters' own
  incrementers and the gear compare. The EDF tree is 8,012 cells.
* In the monitors the two phases hold 2,775 flip-flop bits each of the unit's
  5,689 (plain Yosys, ``proc``, ``opt`` and ``memory``). A phase keeps four
  contexts of about 250 bits (the 163-bit state, the 47-bit far-end
  threshold and the MON register), three block-power units of 388 bits whose
  shift registers hold seven values each, and the exit and write-back copies
  of the state. The only per-port registers are the 48 valid bits.
* In the output unit the 64 x 37 output FIFO is 2,368 of its 3,529 flip-flops.
  It sits behind the RAM wrapper, which keeps it in flip-flops by the 4,096-bit
  rule. The overrun counters take 768 and the flags 240.
* In control, ``cec_ctrl_admit`` holds 10,076 of the unit's 10,940 flip-flop
  bits (plain Yosys): the reserved entries (4,032), the port and excess tables
  (3,504) and the two trees (1,056). The trees are about 21,000 of its cells
  and the 14 macros more than half its area.

The block counters of the scheduler have moved into a table in ``cec_sched``
(``u_block_ram``, a ``cec_ram_2p`` of 48 x 34). The issue stage decides on the
pick made two cycles before, so the table is read every cycle at the port of
the pick one cycle old, and the word is there in the issue cycle. The issued
port's word is written back in the next cycle, when that block's gear interval
is in the descriptor. The port cools down from its issue until its block is
done, so it cannot be issued again before the write lands, and the checker
asserts that no port is issued during its cool-down. A stop or a reset
clears a per-port valid bit, and a word without it reads as zero, as the
counters did after a stop. Every descriptor field and its timing are
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - ``SYNTH_HIERARCHICAL=1 make synth UNIT=cec_sched``
     - Before
     - After
   * - cells
     - 41,425
     - 30,688
   * - of which the 48 port slices
     - 30,613
     - 10,896
   * - of which the block counter table
     - none
     - 9,072
   * - of which the EDF tree
     - 8,012
     - 7,898
   * - of which the parent
     - 2,800
     - 2,822
   * - flip-flops
     - 4,472
     - 4,570
   * - area
     - 0.603 mm²
     - 0.518 mm²
   * - setup slack rebuffered, slow corner
     - +3.53 ns
     - +3.54 ns

The table's 1,632 bits are below the wrapper's limit, so they stay in
flip-flops, and the gain comes from one set of incrementers and one gear
compare in place of 48. The flip-flop count grows by 98, the table's read
register, the valid bits and the held gear count. Both runs time the
scheduler before placement, and the worst path of both is the input
``per_rd_data`` into the queue entries.

Some state stays where it is:

* The overrun counters of the output unit are read and counted one port at a
  time. They are only 768 bits, so a RAM would stay in flip-flops, and an
  increment would need a read that shares the RAM's read port with the
  OVERRUNS register and a bypass for overruns two cycles apart. The gain
  would be 48 incrementers of 16 bits, and we left them in registers.
* The valid bits of the monitors and the written bits of control are cleared
  for every port by reset, which a RAM cannot do in one cycle.
* The port and excess tables of control are already behind the wrapper. At
  3,504 bits they stay in flip-flops, and in macros they would take three
  two-port 256 x 32 macros of 0.096 mm² each. The wrapper uses no 64-word
  macro, although the PDK has one (``RM_IHPSG13_2P_64x32_c2``, 0.053 mm²), and
  we have no model of it.

Gate-level simulation
---------------------

Two runs check the synthesized netlist of ``build/synth/cec_top`` in
simulation, outside CI. Both first compare the SHA-1 list that ``syn/synth.sh``
recorded with the current ``rtl/`` and synthesis wrappers, and stop if the
netlist was made from other sources. A missing netlist is synthesized first,
with its hierarchy kept. The macros are our cycle models from ``dv/macros``,
whose module names match the macro instances of the netlist.

``make netlist-smoke`` runs the top-level smoke test in Verilator with
synthesized logic in place of the RTL. Yosys reads the cells' behaviour from
the PDK's typical Liberty file (``read_liberty -ignore_miss_func``), flattens
the cells into the netlist's modules and writes the result to
``build/netlist``. The units stay separate modules, because the flow marks them
to be kept. We tried the whole engine first (``make netlist-engine``), but
Verilator had grown past 13 GB after 11 minutes, before writing any C++, and we
stopped it. The smoke test therefore runs unit by unit. For each of the
thirteen units, ``scripts/netlist_unit.py`` cuts the unit's modules out of the
whole-engine netlist and gives the unit's module its RTL name, and the
testbench is built on the RTL top (with the synthesis RAM wrappers) with that
unit in gates. We take each unit from the whole-engine netlist rather than
from a run of the unit alone, so every gate-level run checks a netlist that
the whole-engine target made and timed. The unit's own bound checker is left out, because
it looks at nets that the netlist no longer has, and the other checkers stay
in. Registers and macro words start random, as in the RTL tests. The target
prints one line per unit and fails if any unit fails. One unit runs alone by
its own target, such as ``make netlist-unit-adapt``.

A large unit takes 20 minutes to an hour to build on a shared machine, so
``make netlist-smoke NETLIST_JOBS=2`` builds and runs two units at a time,
largest first, and ``NETLIST_BUILD_JOBS`` (3 by default) sets the compile jobs
of each build. The largest build (``cec_ff_array``) peaked at 4.7 GB, so two
at a time need about 10 GB. The flattened netlist is written once before the
units start, which takes 5 to 10 minutes and 5.5 GB in Yosys.
The unit builds have no coverage counters, which come to tens of thousands on
a gate netlist (the C++ of ``cec_ctrl`` referred to them about 198,000 times),
and no netlist run feeds ``make coverage``. Verilator also exits before the
C++ is compiled, because it keeps 2.5 to 4.6 GB that the compilers can use.
With coverage on and Verilator waiting for its own compile, the build of
``cec_ctrl`` peaked at 7.7 GB.

``make netlist-xcheck`` simulates the same netlist in Icarus with the PDK's
own cell models (``-gno-specify``), so every flop and macro word starts at X.
The testbench ``dv/netlist/cec_netlist_xcheck_tb.v`` holds ``rst`` for one
rising edge of ``clk``, which the interface document's Reset section specifies
as enough, and then checks ``m_axis_tvalid``, ``s_apb_pready``,
``s_apb_pslverr``, ``m_cmd_valid`` and ``irq`` in the middle of every cycle
from the first cycle after reset to cycle 700. These are every valid, ready and
error output of the engine. Any value other than 0 or 1 fails the run, which
prints the signal and the cycle.
Meanwhile the TDM frame marker runs, the sink is ready three cycles in four,
and the testbench reads ID and STATUS, writes IRQ_ENABLE, makes a misaligned
read that must return PSLVERR and reads pool word 0. That read waits for the
384-cycle pool clear and must return zero, and STATUS.READY must then be set.
``+reset_cycles=N`` holds reset longer.

The runs below were made on the netlist of the whole-engine run of this
release's RTL (commit 759c591, see Results), on an eight-core machine shared
with two layout runs. ``make netlist-smoke`` ran with ``NETLIST_JOBS=2`` and
``NETLIST_BUILD_JOBS=2``, largest unit first, and the two reset checks ran
after it. The peak of a reset check is that of its largest process. The time
of a unit is from the start of its netlist cut to the end of its build, then
its run, read from the files' times.

================================ ============================================== ==================
Run                              Result                                         Time
================================ ============================================== ==================
``make netlist-xcheck``          passes, 701 cycles with every control output   1.4 min, 5.5 GB
                                 known, pool read done at cycle 389
``make netlist-xcheck-fault``    passes: the check fails with 701 unknown       2.0 min, 5.5 GB
                                 values in 701 cycles, ``m_axis_tvalid`` X
                                 from the first cycle after reset
``make netlist-smoke``           every unit passes; flattened netlist written   26.6 min; 2.7 min
``make netlist-unit-ff_array``   smoke passes, 9,605 checks, 157,414 cycles     7.7 min, 0.3 min
``make netlist-unit-adapt``      smoke passes, 9,605 checks, 157,414 cycles     5.8 min, 0.6 min
``make netlist-unit-fb_slicer``  smoke passes, 9,605 checks, 157,414 cycles     6.1 min, 0.3 min
``make netlist-unit-ctrl``       smoke passes, 9,605 checks, 157,414 cycles     7.5 min, 0.2 min
``make netlist-unit-mon``        smoke passes, 9,605 checks, 157,414 cycles     3.3 min, 0.2 min
``make netlist-unit-sched``      smoke passes, 9,605 checks, 157,414 cycles     2.1 min, 0.2 min
``make netlist-unit-out_mon``    smoke passes, 9,605 checks, 157,414 cycles     2.4 min, 0.2 min
``make netlist-unit-hist_store`` smoke passes, 9,605 checks, 157,414 cycles     2.6 min, 0.1 min
``make netlist-unit-afe_if``     smoke passes, 9,605 checks, 157,414 cycles     2.1 min, 0.1 min
``make netlist-unit-loops``      smoke passes, 9,605 checks, 157,414 cycles     1.5 min, 0.1 min
``make netlist-unit-coef_store`` smoke passes, 9,605 checks, 157,414 cycles     1.1 min, 0.1 min
``make netlist-unit-fb_state``   smoke passes, 9,605 checks, 157,414 cycles     0.9 min, 0.1 min
``make netlist-unit-row_seq``    smoke passes, 9,605 checks, 157,414 cycles     0.8 min, 0.1 min
================================ ============================================== ==================

The same runs on the netlist of commit 96583dc, before the status read fix
of the monitors and the loops unit, also passed, with the smoke test of that
commit (44 min for ``make netlist-smoke`` on a machine shared with two
layout runs and test builds).

The smoke test is the top-level smoke test of commit 759c591, so every
unit's netlist ran the same 9,605 checks as the RTL. On the earlier netlists of
commits 50d5b0d and 94fc55d every one of the thirteen units had passed, and
on that of commit 1b8faf9 the two reset checks and the two largest units.
The gate-level runs have no cell delays, so they check the mapping of the
logic and the reset, not its timing.

Units laid out by submodules
----------------------------

A unit above 40,000 cells is laid out as its submodules, each at most 40,000
cells, from the same configuration and constraint file. Every submodule is a
module that the unit itself instantiates, so a submodule's layout carries the
same pipeline stages, operand widths and adder depths as the full unit, and
only the number of copies differs. The figures below were measured by
``make synth UNIT=<submodule>`` on the RTL of this release, with the buffers
that ABC inserts counted as cells.

.. list-table::
   :header-rows: 1
   :widths: 16 24 8 9 10 10 23

   * - Unit
     - Submodule
     - Copies
     - Cells
     - Slack as synthesized (ns)
     - Slack rebuffered (ns)
     - Worst internal path, rebuffered
   * - cec_ff_array
     - ``cec_ff_lane_group`` at the echo parameters, one echo word over eight
       symbols (stages 1 to 3)
     - 6
     - 9,091
     - 5.95
     - 6.13
     - ``operand_reg`` to ``part_lo``, 16 cells
   * - cec_ff_array
     - ``cec_ff_lane_group`` at its default (equalizer) parameters, one
       equalizer word over eight symbols (stages 1 to 3)
     - 2
     - 27,988
     - 3.33
     - 4.23
     - ``samples_reg`` to ``part_lo``, 25 cells
   * - cec_ff_array
     - ``cec_ff_sum``, adder trees, accumulators, final sums and z of one
       symbol (stages 4 to 7)
     - 8
     - 4,641
     - 2.84
     - 2.98
     - ``ec_final_reg`` to ``z_value``, 18 cells
   * - cec_fb_slicer
     - ``cec_fb_phase``, block sequencing and the ten-stage symbol pipeline
     - 2
     - 30,566
     - 3.00
     - 3.95
     - ``s3_high_reg`` to ``terms4_reg``, 28 cells
   * - cec_fb_slicer
     - ``cec_fb_capture``, the two capture banks of one phase
     - 2
     - 6,815
     - 3.22
     - 3.28
     - ``capture_bank_reg`` to ``bank_old_reg``, 4 cells
   * - cec_adapt
     - ``cec_adapt_grad``, gradient sum of one word (default 16-bit
       regressor, as in words 6 and 7)
     - 2
     - 13,295
     - 1.25
     - 1.20
     - ``regr_reg`` to ``lo_q``, 30 cells, 3.90 ns
   * - cec_adapt
     - ``cec_adapt_grad`` at ``REGR_W 6``, gradient sum of one echo word (words
       0 to 5)
     - 6
     - 5,474
     - 3.12
     - 3.29
     - ``pair_reg`` to ``grad_reg``, 18 cells
   * - cec_adapt
     - ``cec_adapt_lane``, update of one word
     - 8
     - 2,477
     - 3.21
     - 3.43
     - ``negate_delay_reg`` to ``sum_reg``, 17 cells, 6.01 ns
   * - cec_adapt
     - ``cec_adapt_source``, slot context, held rows, lane sources, regressor
       selects and the sideband pipeline
     - 1
     - 14,718
     - 1.59
     - 1.65
     - ``decim_reg`` to ``lane_err``, 15 cells, 2.62 ns
   * - cec_adapt
     - ``cec_adapt_exit``, write-back fields and exit line
     - 1
     - 1,398
     - 6.54
     - 6.54
     - ``done_pipe_reg`` to ``wb_words``, 8 cells, 1.46 ns
   * - cec_mon
     - ``cec_mon_phase``, context queue, block powers, averages, far-end mark
       and MSE of one phase
     - 2
     - 29,759
     - 0.58
     - 1.27
     - into ``high_square_reg`` of the error square, 26 cells
   * - cec_ctrl
     - ``cec_ctrl_admit`` at ``CEC_NUM_PORTS=24``, commit evaluation, entries,
       tables, trees and dividers
     - 1
     - 37,074
     - 3.42
     - 3.86
     - active configuration macro to ``cfg_rd_reg``, 2 cells
   * - cec_ctrl
     - ``cec_ctrl_apb``, register access, shadow configuration and status
     - 1
     - 5,627
     - 4.10
     - 4.17
     - shadow configuration macro to ``shadow_data_reg``, 3 cells
   * - cec_ctrl
     - ``cec_ctrl_tree`` at ``WIDTH 16 COUNT 96 TAKE_MIN 1``, shortest period
     - 1
     - 16,422
     - 3.38
     - 3.30
     - between two tree stages, 14 cells
   * - cec_ctrl
     - ``cec_ctrl_tree`` at ``WIDTH 7 COUNT 96 TAKE_MIN 0``, longest slot
     - 1
     - 5,572
     - 4.16
     - 4.29
     - between two tree stages, 13 cells
   * - cec_ctrl
     - ``cec_ctrl_div`` at ``NUM_W 25 DEN_W 16 QUO_W 17``, load and blocking
       dividers
     - 2
     - 723
     - 6.16
     - 6.50
     - ``rem_reg`` to ``quotient``, 11 cells

The worst path of ``cec_mon_phase`` is a port path, from the input
``z_phase`` through the load select of the estimate power into its square
(26 logic cells, 1.27 ns of slack rebuffered). In the engine ``z_phase``
leaves a flop of the array, so the path has more time there than the input
budget gives it here, but hold delay cells on that input would eat into the
slack of this run.

A worst slack is over all path groups, and in these small modules it is
usually a port path against the 30% budgets. The echo and equalizer lane
groups were two modules when these figures were taken. They are now one
module, ``cec_ff_lane_group``, whose parameters give the sample width, the
operand width and drop, the width of the low partial product and the word
kind, and the logic at each parameter set is the same as before.

The parents keep little of their own. ``cec_ff_array`` holds the control
pipeline, the enable copies and the lane count, and ``cec_fb_slicer`` holds
the cycle parity and the merge of the two phases' outputs. Neither parent has
been synthesized on its own.

The adaptation unit's own logic used to sit in ``cec_adapt`` itself, about
17,082 of its 96,149 cells in ``SYNTH_HIERARCHICAL=1 make synth
UNIT=cec_adapt``, a run made before the held-row pairing flags became plain
vectors (as an array, synthesis had merged their eight flops into two). It
now sits in two submodules, and ``cec_adapt`` only
connects them to the gradient sums and word updates:

* ``cec_adapt_source`` holds each phase's slot context, errors and decisions,
  the held rows with their select and load copies, the lane pass select, the
  error lanes, the regressor selects of every word and the sideband pipeline
  of stored words, steps and leakage up to the word updates.
* ``cec_adapt_exit`` holds the write-back fields of each pass (address, write
  mask, port, exit delay and the last-pass flag) for the seven stages up to
  the updates, and the exit line.

The regressor selects feed the gradient sums' first register without a
register of their own, so in the layout of ``cec_adapt_source`` the path from
the row bus inputs to the ``regr_narrow`` and ``regr_wide`` outputs is timed
between an input and an output budget, about 4.17 ns, where inside the unit it
has the period less one input budget. Before layout that path takes 2.51 ns
of logic (``row_phase`` to ``regr_wide``) and has 1.65 ns of slack after
rebuffering. The two rows of the new submodules were measured on the RTL of
this change, and the 14,718 cells of ``cec_adapt_source`` (2,640 of them
buffers) are fewer than the 17,082 of the hierarchical run. That run was made
on older RTL and inside the whole unit, and we have not traced the
difference.

The stages of the feedback phase now all carry 27 or 28 logic cells, a
little above our limit of about 25, with at least 3.9 ns of slack after
rebuffering. Their 30-bit sums map to carry chains of alternating AOI and OAI
cells, so a shorter stage would need a faster adder structure rather than
another split of the logic.

Before this split the array was one module of about 232,000 cells in the
whole-engine run, and each feedback phase held its capture banks, so
``make synth UNIT=cec_fb_phase`` gave 41,423 cells (11,904 of them buffers).
A first summing module that took all eight symbols came to 40,940 cells, so
it now takes one symbol and is placed eight times.

Planned runs
~~~~~~~~~~~~

The runs below are still to be made, largest first. The admission module at
24 ports, ``cec_adapt_source``, the period tree, the wide gradient sum and
the divider at the unit's widths have been made since (see What is laid
out). Each module is laid out at the parameters that its unit gives
it, and the cells are those of ``make synth`` with the same ``UNIT``,
``PNR_TAG``, ``PNR_PARAMS`` and ``PNR_DEFINES`` on the RTL of this release
(``NUM_CORES=1``), with buffers and macros. The time is our estimate from the
table of runs below, where the echo lane group (9,733 cells) took 26 minutes
and the output unit (21,429 cells) 49 minutes, the dense adders of
``cec_ff_sum`` and ``cec_fb_capture`` took two hours or more, and a macro unit
took one to three hours.

.. list-table::
   :header-rows: 1
   :widths: 12 50 9 9 8 12

   * - Unit
     - Command
     - Cells
     - Flip-flops
     - Macros
     - Estimated time
   * - cec_fb_slicer
     - ``make pnr UNIT=cec_fb_phase NUM_CORES=2``
     - 30,566
     - 2,064
     - 0
     - 1.5 to 3 h
   * - cec_mon
     - ``make pnr UNIT=cec_mon_phase NUM_CORES=2``
     - 29,759
     - 2,757
     - 0
     - 1.5 to 3 h
   * - cec_ctrl
     - ``make pnr UNIT=cec_ctrl_apb NUM_CORES=2``
     - 5,627
     - 938
     - 7
     - 1 to 1.5 h

Some parameters are given although they are the module's defaults, so that
the run names what it lays out: ``REGR_W 16`` of
the wide gradient sum, and the length and period trees' ``COUNT 96``, which
is twice the 48 ports. The two gradient runs differ in the multiplier, which
is split into two partial products at 16 bits and is a single product at 6
bits. The two trees differ in width and in the sense of the compare, so the
length tree can be left out if time is short. ``cec_fb_phase`` and
``cec_mon_phase`` are laid out at ``PHASE 0``, and phase 1 differs only in
the constant that its phase bit is compared with. The divider's run at the
unit's 25-bit numerator, which passes, replaces the pass at 24 bits.

Control's own logic is nearly all in ``cec_ctrl_admit`` and ``cec_ctrl_apb``,
and the rest of ``cec_ctrl`` (the status answer merge and the wiring) is left
out by the split. In a run of ``SYNTH_HIERARCHICAL=1 make synth
UNIT=cec_ctrl_admit PNR_TAG=hier`` the admission module comes to 70,832
cells: 25,786 of its own, 16,399 and 5,295 in the period and length trees,
723 in each divider, and 17,348 and 4,548 in the port and excess tables,
which the RAM wrapper keeps in flip-flops. Without the two tables these add
up to 48,926, close to the 47,551 of the whole-engine run, which therefore
leaves the tables out. Synthesized flat, as layout takes it, the module is
larger still, because ABC inserts far more buffers:

========================= ======== ======== =================== =========
``PNR_DEFINES``           Cells    Buffers  Cells rebuffered    Entries
========================= ======== ======== =================== =========
none (48 ports)           109,041  59,455   57,015              96
``CEC_NUM_PORTS=40``      95,657   52,064   50,069              80
``CEC_NUM_PORTS=32``      47,670   13,401   39,363              64
``CEC_NUM_PORTS=28``      43,876   12,215   36,335              56
``CEC_NUM_PORTS=24``      37,074   10,239   30,685              48
========================= ======== ======== =================== =========

The rebuffered count is that of the second timing run of ``make synth``,
after ``remove_buffers`` and ``repair_design``. Global placement removes the
ABC buffers in the same way, because placement is timing driven, so that
count is nearer to what is placed. At 40 and 48 ports more than half the
cells are buffers, against 28% at 24 to 32 ports and at most 29% in the other
modules of the table above.

The jump comes from the wire-load model that ABC uses, not from any one part
of the logic. The flow's ABC script (the speed script, because ``ABC_AREA`` is
0) buffers and sizes with wire loads (``buffer -c``, ``upsize -c`` and
``dnsize -c``), and the SG13G2 library picks the model from the area of the
logic that ABC has just mapped, flip-flops and macros not included. Up to
317,520 µm² this is the 50k model, and above it the 100k model, whose wires are
about three times heavier (44 fF against 14 fF at fanout one, 267 fF against
85 fF at fanout five). ABC's own report shows 32 ports just under the step:

======== =================== ===========
Ports    Mapped logic (µm²)  Wire load
======== =================== ===========
48       446,316             100k
40       387,750             100k
32       312,795             50k
28       280,318             50k
24       241,536             50k
======== =================== ===========

Under the 100k model ABC puts about one buffer on every two sinks of a net,
whatever the fanout, and a buffer on 19,152 of the 31,809 nets that have a single sink.
Under the 50k model at 32 ports there is one buffer for every 6.5 to 6.8 sinks
from fanout 8 up, and none on a net with a single sink. No select, entry
register, tree stage or decoder stands out. Counted by the net that the buffers
split, every group is buffered about equally densely at 48 ports (a sink is a
cell pin that the net reaches through its buffers):

================================== ======== ============ ======== ============
Net driven by                      32 ports              48 ports
---------------------------------- --------------------- ---------------------
\                                  Buffers  Sinks/buffer Buffers  Sinks/buffer
================================== ======== ============ ======== ============
Gates                              5,504    4.4          39,946   1.6
Entry registers                    2,877    4.0          7,879    2.3
Candidate and region registers     880      6.8          3,455    2.1
Port and excess tables             2,336    2.0          3,504    2.0
Port state, trees, dividers, reset 1,804    4.0          4,671    2.1
================================== ======== ============ ======== ============

Two experiments confirm the cause. In the first, we ran ABC alone on the
flow's own ABC input (kept by ``abc -nocleanup``) with a copy of the library in
which one row of the selection table was changed. The 32-port logic then takes
41,050 buffers under the 100k model against 13,261 under its own 50k model,
and the 48-port logic 19,313 under the 50k model against 59,251. With the
run's other cells, 48 ports would come to 69,027 cells with 28% buffers, as at
24 to 32 ports. In the second, ``make synth`` was given a copy of the flow's
scripts folder as ``SCRIPTS_DIR``, in which the speed script runs those three
commands and ``stime`` without ``-c``:

==================== ======== ======== ================= ================
Run                  Cells    Buffers  Cells rebuffered  Synthesis slack
==================== ======== ======== ================= ================
48 ports             109,041  59,455   57,015            2.870 ns
48, no wire loads    53,412   3,905    57,017            3.534 ns
32 ports             47,670   13,401   39,363            3.423 ns
32, no wire loads    36,801   2,537    39,363            3.531 ns
==================== ======== ======== ================= ================

The slack is the worst setup slack of ``sta_synth.rpt``, and after
rebuffering both 48-port runs come to 3.902 ns. The extra buffers therefore
cost nothing in layout, where global placement removes them.
They inflate the flat count of ``make synth`` at 40 and 48 ports and make its
first timing report pessimistic, and the planned layout at 24 ports is under
the step. The stock flow has no switch for ABC's wire loads, so a fix in
``syn/`` would need a copy of the flow's scripts, which we do not want to
carry, or ``SYNTH_HIERARCHICAL=1`` for this unit, which maps each module on its
own at the cost of optimization across module boundaries. The smaller areas
are likely why the hierarchical run above comes to 70,832 cells, although its
models were not logged. An RTL change would have to cut the mapped logic by
29% at 48 ports to get under the step, which a cell count does not justify, so
we keep the stock flow and read the rebuffered count.

The figures come from ``make synth UNIT=cec_ctrl_admit PNR_TAG=ports48`` and
``make synth UNIT=cec_ctrl_admit PNR_TAG=ports32
PNR_DEFINES="CEC_NUM_PORTS=32"``, and likewise at 40, 28 and 24 ports. The
model and the mapped area were read from ``1_2_yosys.log`` of the same runs
with ``YOSYS_FLAGS`` set empty, so that ABC's output is logged, and with
``SCRIPTS_DIR`` set to a copy of the flow's scripts whose speed script has an
extra ``stime -c`` ahead of the first ``buffer -c``, which changes no cell.
The buffers were counted from ``1_2_yosys.v`` by a short script, not kept in
the project, that follows each buffer chain back to the net that it splits.

The module has no parameters, and its size follows ``CEC_NUM_PORTS``, which
``cec_defs.vh`` lets the command line set (the formal proofs of admission
run at three ports). ``PNR_DEFINES`` passes such a define to synthesis. At 24
ports the module keeps every kind of path of the full size. The port index
stays 6 bits wide, every entry still has its overlap comparators and tree
leaves, each register stage of the trees still holds two compare levels, and
the active configuration of 48 x 229 bits still takes eight 256 x 32
macros, the same as at 96 entries. What shrinks is the depth, not the kind.
The trees have one register stage fewer (three in place of four), the
per-port selects and the period read of the entries are one multiplexer
level shallower, and the candidate's region registers drive 48 comparators
in place of 96. The full-size trees are covered by the two runs of
``cec_ctrl_tree`` at ``COUNT 96``, whose leaves are input ports. A run at 32
ports would come closer in fanout, but its 47,670 cells are over the limit as
we count it.

We did not try to lay out the module's own logic with the trees and dividers
as black boxes. The stock flow does that by laying out each block as a hard
macro first and reading its abstract (LEF and a Liberty model) in the
parent. The period tree alone has 1,632 inputs, so each tree would need a
die, pins and power grid of its own, and the paths from the entry registers
into the first tree stage would be cut at the macro boundary.

The two macro runs of control get fixed dies in ``syn/pnr.mk``, with the
macros placed as in the other macro units, four of them in each stack for
``cec_ctrl_admit`` and four and three for ``cec_ctrl_apb``. Each stack of four
ends 968 um above the die edge. ``cec_ctrl_admit`` has 2,400 x 1,140 um, which
leaves 894 um for the logic between the stacks, and its synthesized cells and
macros (1.38 mm²) fill 53% of the core. ``cec_ctrl_apb`` has 1,760 x 1,100 um,
the width of the feedback state unit, with its cells and macros (0.77 mm²)
at 42% of the core. The other runs are sized from their cell area at the
usual 40% core utilization. No floorplan of these settings has been run.

Both control runs carry a path that cost other macro units their setup
slack. The inputs ``cfg_rd_port`` and ``cfg_rd_gen`` of ``cec_ctrl_admit``
drive the read address of the active configuration macros, and
``s_apb_paddr`` and ``shadow_rd_port`` of ``cec_ctrl_apb`` drive the address
pins of the shadow configuration macros, each without a register in the
module. Hold repair is expected to put delay cells on these inputs, as it did
on ``pool_req_addr`` of the coefficient store.

The run of ``cec_mon_phase`` that was stopped in synthesis after 46 minutes
could not be repeated as slow. On the RTL of this release ``make synth
UNIT=cec_mon_phase`` took Yosys 1 min 53 s (52 s of CPU, 82% of it in ABC),
and the same synthesis with the layout settings (``syn/pnr.mk``, niced as
``syn/pnr.sh`` does) took 2 min 35 s, with the same cells. Nothing in the
Yosys log of either run is out of the ordinary, and the settings that reach
synthesis are the same in both configurations. The stopped run's folder was
not kept, so its log could not be read. On a machine at a load of 30 on six
cores a process niced by 10 gets a few percent of a core, which would account
for the 46 minutes, but we have not shown that this was the cause, and no
flow setting was changed for it.

Timing fixes
------------

The fixes below keep every latency at the engine's ports except that of a
pool access whose bank is idle and a status read of a loop or monitor word,
each of which takes one cycle more, the status read staying within
``CEC_STAT_ANSWER_MAX``.
No timing exception was added. The only exception in the flow is the false
path from ``rst`` in the timing script before layout, because the reset net is
only buffered at placement. The feedback figures come from
``make synth UNIT=cec_fb_phase`` with a report of the worst path into each
stage's registers after rebuffering.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Path
     - Fix
     - Figure after the fix
   * - Feedback phase, stage of the second feedback tap (about 36 logic cells
       in the whole-engine run)
     - The b2 term is formed one stage earlier, beside the subtraction from
       gz, since decision n-2 is in the decision store by then. The stage
       itself is now a plain subtraction.
     - term stage 28 cells and 5.85 ns, subtraction stage 28 cells and
       5.77 ns, both rebuffered
   * - Array operands, enabled by ``row_valid``
     - Stage 1 loads on every cycle. Stages 2 and 3 take a row only under
       their own group copies, so ``row_valid`` gates no datapath register.
     - no enable left
   * - Feedback phase start (``bank_ready`` and the step counter, about 220
       loads)
     - The start is decided a cycle ahead from the next state of the capture
       banks, the step counter and the parity, and leaves a flop with three
       copies (z symbols 0 to 3, z symbols 4 to 7, the gain).
     - ``start_reg``, asserted equal to the old start in the unit's checker
   * - ``run_bank_reg`` in the capture banks (about 600 select loads)
     - Six copies, one per group of bank outputs (gain and fields, taps b1 to
       b8, taps b9 to b16, older decisions, z symbols 0 to 3, z symbols 4 to
       7), from 34 to 144 selects each by the RTL.
     - worst capture path 4 cells
   * - ``hold1_valid_next`` in the adaptation unit (about 480 loads)
     - Four held-row loads, each the row valid bit and its group's own
       registered pairing flag.
     - four loads of about 120 registers each, by the RTL
   * - Register copies of the enables
     - Every copy sits in its own always block with a ``keep`` attribute,
       because Yosys merges flops with the same inputs.
     - every copy is a flop of its own in the synthesized ``cec_fb_phase``
       and ``cec_fb_capture``
   * - ``bb_rd_data`` into the line macros' data pins
     - A slot appends from the history store's block register. A
       history-only job reads the block buffer a cycle early, in the cycle of
       the scheduler's issue decision, and appends from a register of its
       own in its second cycle, as before.
     - register to macro only
   * - ``slot_desc`` into the feedback state macros (read address directly,
       write address, mask and enable through two multiplexers), -0.289 ns
       at the slow corner in the layout
     - The scheduler requests the read in its decision cycle from the
       registered pick (``slot_rd_valid``, ``slot_rd_port``) and the store
       registers the address. Block exits and history-only jobs go through a
       write register, and ``fbs_done_valid`` now marks the write itself.
       ``fbs_valid`` stays at t0 + 2.
     - every state macro pin driven from a flop of the unit
   * - ``pool_req_addr`` into the enables of the coefficient banks through
       the bank select, -0.480 ns at the slow corner in the layout
     - The store registers the pool request and decides the serve from the
       copy. The copy is dropped in the response cycle, because control
       holds the request through it, and the arrival cycle counts toward the
       gap timeout, so the bound of the access does not move.
     - every bank pin driven from a flop of the unit
   * - Line macro read data into the history windows (``win_rx``), -4.281 ns
       at the slow corner in the layout
     - The window is cut twice, from the registered ring words with the
       bypassed word left zero and from the RAM output alone, and a mask of
       registered selects joins the two. The RAM output now passes one cut
       multiplexer, an AND and an OR to the window register. A Yosys
       equivalence run of the old and new module, with both line RAM outputs
       as free inputs, proved every output unchanged.
     - see the history store's second run (What is laid out)
   * - ``slot_desc`` and the status read into the loop state macros (read
       address and enable through two multiplexers)
     - The loops unit registers its read address from the same request, and
       from a status read in a cycle without one. A status read is answered
       three cycles after the request instead of two, or four instead of three
       when it meets a request. The writes already came from the output
       registers of the update stages. ``loop_gain_valid`` stays at t0 + 2.
     - every read and write pin of the state macros driven from a flop of
       the unit. Worst setup slack +4.32 ns as synthesized, from the
       descriptor's port through the restart bit select, and +4.48 ns
       rebuffered, from a state macro into a queue entry
       (``make synth UNIT=cec_loops``, RTL of commit 2e54cd2)
   * - ``bb_rd_port`` and ``bb_rd_buf`` into the block buffer's read
       address through the adder of port x 3 + buffer, and ``stop_valid``
       into its write enable, in the AFE interface
     - The interface registers the read address and enable. The history
       store therefore passes on the scheduler's requests a cycle ahead of
       the read, the slot's from the state read request (now with
       ``slot_rd_buf``) and a history-only job's from the cycle before its
       issue decision. The write moves into a stage of its own, a cycle
       later, with the enable registered from the last stop check, so a
       stop keeps out exactly the symbols it kept out before. ``rdy_valid``
       keeps its cycle, which is now that of the write, and a slot's block
       still leaves the buffer at t0 + 1.
     - every block buffer pin driven from a flop of the unit, not laid out.
       Worst setup slack +4.86 ns as synthesized, from the slot count into
       the command lines, and +5.06 ns rebuffered, into the compensation's
       output register, with no macro pin among the 20 worst endpoints. The
       output ``bb_rd_data`` still leaves straight from the macro, at
       +2.05 ns (``make synth UNIT=cec_afe_if``, RTL of commit c3ae459)
   * - ``slot_valid``, the descriptor's port and the status read into the
       monitor state RAM (read address and enable through two multiplexers)
     - As in the loops unit, the monitors register the read address from the
       scheduler's request and from a status read in a cycle without one. A
       status read of a monitor word is answered three cycles after the
       request instead of two, or four instead of three behind a request.
       The writes already came from the phases' output registers through a
       two-way select. The read enable was later gated by a compare of the
       read and write ports, which drops a read that meets the block-end
       write of the same word, because the macro returns no defined word
       for it (Datapath and unit interfaces, "Monitors").
     - every state RAM pin driven from a flop of the unit or a two-way
       select of them, except the read enable, which also passes the 6-bit
       compare and an AND. Not laid out. Worst setup slack +0.69 ns
       rebuffered, from the input ``z_phase`` into a squarer register, and
       +3.60 ns between registers, into a phase's residual difference, with
       no macro pin among the 20 worst endpoints. The read enables (B_MEN)
       have +7.91 ns of setup, from a phase's ``wr_valid``, and +0.11 ns of
       hold at the fast corner, in a report to those pins on the same
       rebuffered netlist that is not kept in the tree. As synthesized, the
       input ``z_phase`` leaves -7.15 ns (``make synth UNIT=cec_mon``, RTL of
       commit a813398)

Layout
------

``make pnr UNIT=<module>`` lays out one module with the stock OpenROAD flow,
and ``make pnr`` lays out the units of ``PNR_UNITS`` one after another. The
target calls ``syn/pnr.sh``, which works like the synthesis script in
``build/pnr/<module>/``. It copies the sources, the RAM wrappers and the flow
settings into that folder, collects the module's files, and runs the flow
from synthesis to the finished layout with ``syn/pnr.mk``. That file includes
``syn/config.mk`` and ``syn/constraint.sdc`` unchanged and adds the layout
settings below. At the end the script times the final netlist with its
extracted parasitics at both corners and counts the signal nets without a
route (``pnr_signoff.rpt``). Each run is niced and uses three threads unless
``NUM_CORES`` says otherwise. The run record (``run.txt``) holds the commit
that the sources were copied from and whether ``rtl/`` or ``syn/`` differed
from it (``clean`` or ``modified``), so a layout can always be traced to its
RTL.

A module can also be laid out at parameters other than its defaults.
``PNR_PARAMS`` gives them as name and value pairs, which the flow passes to
synthesis (``VERILOG_TOP_PARAMS``), and ``PNR_TAG`` names the run, whose
folder is then ``build/pnr/<module>.<tag>``. The echo lane group, for example,
is laid out by::

   make pnr UNIT=cec_ff_lane_group NUM_CORES=2 PNR_TAG=echo \
       PNR_PARAMS="SAMPLE_W 6 MULT_W 20 PROD_W 26 DROP 4 LO_W 10 KIND 1"

The values are those that ``cec_ff_array`` gives its echo groups. A size
that is a define of ``cec_defs.vh`` rather than a parameter is set by
``PNR_DEFINES``, such as ``PNR_DEFINES="CEC_NUM_PORTS=24"``, which the flow
passes to slang (``VERILOG_DEFINES``). Both settings are written to the run's
``sources.sha1``.

``make pnr-check`` runs ``scripts/pnr_check.py`` over every folder in
``build/pnr/``. For each run it prints the commit from the run record and
reads the rest of that record, our sign-off report, the
last violation count of the detailed router in ``5_2_route.log``, the design
area in ``6_report.log``, the cell count in ``6_report.json`` and the worst
setup slack in the flow's own ``6_finish.rpt``, which must agree with ours. A
missing file or section, a run record without a commit, a line it cannot
parse, a flow that stopped or was
stopped early, an unrouted net, a DRC violation or a negative setup or hold
slack at either corner fails the run, and the target fails if any run fails.

============================== ===================================================
Setting                        Value
============================== ===================================================
corners                        ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C)
hold margin                    0.2 ns (``HOLD_SLACK_MARGIN``), 0.5 ns for the macro units
core margin                    20 um, which holds the platform's power ring
die without macros             from the cell area at 40% core utilization
die with macros                fixed per unit in ``syn/pnr.mk``
placement density              0.60
macro halo                     20 um, placement blockage 10 um
fill cells                     ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only
============================== ===================================================

Decap cells are left out of the fill because two of them side by side are
known to break the Metal1 spacing rule M1.b of the PDK's KLayout DRC deck,
which the router does not check. We have not run that deck ourselves.

Macros and power
~~~~~~~~~~~~~~~~

The power grid (``syn/pnr_pdn.tcl``) is the platform's grid of Metal1 rails,
TopMetal1 and TopMetal2 stripes and a ring in the core margin, with a grid
over every SRAM macro added. The macro pins ``VDD!`` and ``VDDARRAY!`` are
joined to ``VDD`` and ``VSS!`` to ``VSS``. These pins are vertical Metal4
bars, ``VDD!`` over the lower 39 um of the macro and ``VDDARRAY!`` above it,
so horizontal Metal5 stripes every 15 um cross all three and are joined to
the Metal4 bars below them and to the TopMetal1 stripes above them.

Every signal pin of a macro sits on its lower edge, more than 100 signals and
as many tie-offs along 400 to 800 um. ``syn/pnr_macros.tcl`` therefore
places the macros in two stacks at the left and right core edges, all in
the R0 orientation, with a 100 um channel below each macro for its own pins,
and the logic between the stacks. Standard cells may sit in the channels, up
to 10 um from a macro, so that the tie cells and buffers of a pin are placed
beside it. We first let the flow's macro placer arrange the feedback state
unit. It put two pin edges into one channel and kept the channels free of
cells, and global routing still overflowed there after 30 extra iterations,
with 40 um and with 100 um channels.

Hold repair puts a buffer on nearly every macro data pin, because the
macros need up to 0.34 ns of hold at the fast corner and 0.86 to 0.98 ns at
the slow corner, with the clock arriving about 0.95 ns later at a macro than
at the unit's pins. In a small macro unit
that is more buffers than the 20% of the design that ``repair_timing``
allows, and the flow stopped in clock tree synthesis. ``syn/pnr_repair.tcl``
raises the limit for the clock tree and global routing steps.

What is laid out
~~~~~~~~~~~~~~~~

A unit of 40,000 cells or fewer is laid out whole. A larger unit is laid out
as its own submodules, each at its full size and as the unit instantiates it,
so that every kind of path of the unit is kept, and what is left out is named
below. A submodule row names its unit and the submodule. Each submodule is
laid out once, although the unit holds several copies.

The runs below are of the current RTL, each from a clean tree at the commit
given, and each unit's sources are the same at its commit as in this
release, except the loops unit's. After its second run the unit gained a
3-bit valid pipe and a 32-bit answer register, so that a status read never
meets the state write, which has not been laid out.
Every run used ``NUM_CORES=2`` on a machine shared with other layout runs,
syntheses and simulations. The AFE interface and row sequencer ran at a load
average of 30 to 38 on six cores, the feedback state unit and coefficient
store at 10 to 13 on eight, the scheduler at 10 to 16 on eight and
``cec_fb_capture`` at 10 to 19 on eight. The runs of commit 96583dc and later
time their ports against ``clk_unit`` (see Constraints) and used
``NUM_CORES=3``, two runs at a time on eight cores at a load of 11 to 21,
except the wide gradient sum, which ran alone with ``NUM_CORES=8``. The
earlier runs counted the port delays from the ideal clock edge.

.. list-table::
   :header-rows: 1
   :widths: 13 13 8 8 8 6 8 8 8 5 7 6 18

   * - Unit
     - Laid out
     - Commit
     - Cells
     - Area (mm²)
     - Util.
     - Setup slow (ns)
     - Hold fast (ns)
     - Hold slow (ns)
     - DRC
     - Unrouted
     - Time (min)
     - Result
   * - cec_fb_state
     - whole, 10 macros
     - 1b8faf9
     - 8,317
     - 1.08
     - 48%
     - 0.713
     - 0.221
     - 0.377
     - 0
     - 0
     - 60
     - pass
   * - cec_ff_array
     - ``cec_ff_lane_group`` at the echo parameters (one of 6)
     - da54bdd
     - 9,733
     - 0.12
     - 43%
     - 3.789
     - 0.192
     - 0.469
     - 0
     - 0
     - 26
     - pass, hold fast below the 0.2 ns margin
   * - cec_ff_array
     - ``cec_ff_lane_group`` at the equalizer parameters (one of 2)
     - 2b013ef
     - 23,904
     - 0.27
     - 34%
     - 1.005
     - 0.193
     - 0.468
     - 0
     - 0
     - 47
     - pass, hold fast below the 0.2 ns margin
   * - cec_adapt
     - ``cec_adapt_lane`` (one of 8)
     - 2b013ef
     - 2,806
     - 0.038
     - 47%
     - 1.011
     - 0.212
     - 0.443
     - 0
     - 0
     - 7
     - pass
   * - cec_adapt
     - ``cec_adapt_exit``
     - 2b013ef
     - 3,563
     - 0.077
     - 59%
     - 5.114
     - 0.192
     - 0.466
     - 0
     - 0
     - 3
     - pass, hold fast below the 0.2 ns margin
   * - cec_adapt
     - ``cec_adapt_grad`` at ``REGR_W 6`` (one of 6)
     - 2b013ef
     - 5,522
     - 0.065
     - 41%
     - 1.857
     - 0.217
     - 0.514
     - 0
     - 0
     - 10
     - pass
   * - cec_ctrl
     - ``cec_ctrl_tree`` at ``WIDTH 7 COUNT 96 TAKE_MIN 0``, the longest-slot
       tree
     - 2b013ef
     - 6,616
     - 0.074
     - 48%
     - 2.638
     - 0.201
     - 0.389
     - 0
     - 0
     - 12
     - pass
   * - cec_out_mon
     - whole
     - da54bdd
     - 21,429
     - 0.38
     - 45%
     - 1.504
     - 0.197
     - 0.474
     - 0
     - 0
     - 49
     - pass, hold fast below the 0.2 ns margin
   * - cec_coef_store
     - whole, 16 macros
     - 861cc1b
     -
     -
     -
     -
     -
     -
     -
     -
     - 8 to 24 each
     - not finished in three attempts, each stopped in global routing (GRT-0183 at a density of 0.60, an overflow of 8 at 0.58, and GRT-0232 at 0.58 with ``-allow_congestion``)
   * - cec_coef_store
     - whole, 16 macros
     - 3ebf38a
     - 11,923
     - 1.44
     - 47%
     - -0.480
     - 0.314
     - 0.457
     - 0
     - 0
     - 62
     - miss, setup at the slow corner from the input ``pool_req_addr`` into a bank enable, which the registered pool request of 861cc1b removes
   * - cec_loops
     - whole, 6 macros
     - 7cfb833
     - 28,429
     - 1.06
     - 62%
     - -0.041
     - 0.227
     - 0.403
     - 0
     - 0
     - 93
     - miss, setup at the slow corner from the input ``slot_desc`` through 11 hold delay cells into the context queue
   * - cec_loops
     - whole, 6 macros, port delays against ``clk_unit``
     - 96583dc
     - 28,081
     - 1.05
     - 62%
     - 0.733
     - 0.098
     - 0.520
     - 0
     - 0
     - 87
     - pass
   * - cec_ctrl
     - ``cec_ctrl_admit`` at ``CEC_NUM_PORTS=24``, 8 macros, port delays against ``clk_unit``
     - 96583dc
     - 49,347
     - 1.56
     - 60%
     - -0.068
     - 0.093
     - 0.549
     - 0
     - 0
     - 142
     - miss, setup at the slow corner from the input ``port_active`` through nine hold delay cells into the release pick
   * - cec_ctrl
     - ``cec_ctrl_div`` at ``PNR_TAG=unit PNR_PARAMS="NUM_W 25 DEN_W 16 QUO_W 17"``, as the unit has it, port delays against ``clk_unit``
     - 96583dc
     - 951
     - 0.013
     - 50%
     - 5.335
     - 0.196
     - 0.391
     - 0
     - 0
     - 4
     - pass (fast hold below the 0.2 ns margin)
   * - cec_adapt
     - ``cec_adapt_source``, port delays against ``clk_unit``
     - 96583dc
     - 21,989
     - 0.37
     - 52%
     - 0.109
     - -0.063
     - 0.318
     - 0
     - 0
     - 79
     - miss, hold at the fast corner on the output ``old_words``, driven straight from a flop whose clock arrives 0.35 ns after the source
   * - cec_ctrl
     - ``cec_ctrl_tree`` at ``PNR_TAG=period PNR_PARAMS="WIDTH 16 COUNT 96 TAKE_MIN 1"``, the tree of the shortest period, port delays against ``clk_unit``
     - 96583dc
     - 17,044
     - 0.19
     - 40%
     - 1.525
     - 0.081
     - 0.543
     - 0
     - 0
     - 52
     - pass (fast hold below the 0.2 ns margin)
   * - cec_adapt
     - ``cec_adapt_grad`` at ``PNR_TAG=wide PNR_PARAMS="REGR_W 16"``, one of its two equalizer gradient sums, port delays against ``clk_unit``
     - 96583dc
     - 13,389
     - 0.15
     - 40%
     - 0.595
     - 0.051
     - 0.482
     - 0
     - 0
     - 13
     - pass (fast hold below the 0.2 ns margin)
   * - cec_hist_store
     - whole, 6 macros
     - ff8d066
     -
     -
     -
     -
     -
     -
     -
     -
     - 170
     - not finished, stopped in detailed routing with 838 violations after ten iterations
   * - cec_hist_store
     - whole, 6 macros
     - 3ebf38a
     - 30,694
     - 1.40
     - 74%
     - -4.281
     - 0.273
     - 0.479
     - 0
     - 0
     - 156
     - miss, setup at the slow corner from the receive line macro into ``win_rx``
   * - cec_coef_store
     - whole, 16 macros
     - 1b8faf9
     -
     -
     -
     -
     -
     -
     -
     -
     - 63
     - not finished, stopped in the detailed router's pin access
   * - cec_afe_if
     - whole, 6 macros
     - 8b04130
     -
     -
     -
     -
     -
     -
     -
     -
     - 179
     - not finished, stopped in the detailed router's pin access
   * - cec_sched
     - whole
     - 1b8faf9
     -
     -
     -
     -
     -
     -
     -
     -
     - 127
     - not finished, stopped in detailed routing
   * - cec_row_seq
     - whole
     - 4fa843a
     - 970
     - 0.011
     - 50%
     - 0.716
     - 0.194
     - 0.390
     - 0
     - 0
     - 36
     - pass
   * - cec_fb_slicer
     - ``cec_fb_capture`` (one of 2)
     - 1b8faf9
     -
     -
     -
     -
     -
     -
     -
     -
     - 134
     - not finished, stopped in antenna repair after detailed routing
       reached no violation

The second run of ``cec_fb_capture`` reached detailed routing after 29
minutes. The router left 11,377 violations after its first iteration, most of
them Metal2 shorts and spacing, and 6,239, 5,654 and 1,574 after the next
three, each of which took 15 to 20 minutes. The later iterations were quick,
and the tenth left no violation. The antenna check then found two antenna
violations, and we stopped the run at the deadline in the repair that
follows, so it has no sign-off figures and ``make pnr-check`` fails it. Global routing had used 15% of the
routing resources with no overflow and reported a setup slack of 0.64 ns.
Synthesis gave 8,073 cells, and hold repair at clock tree synthesis added
1,212 buffers for 1,080 endpoints, which raised the utilization from 44% to
52%. Of these buffers, 507 are in chains that start at an input port. The
inputs have a minimum delay of 0.1 ns against a clock that reaches the flops
about 0.5 ns later, so each registered input bit needs a delay of its own in
this run. Inside the feedback unit the driving flops sit on the same clock
tree, so we expect most of these buffers to be left out there, but no layout
of the whole unit has shown it.

The runs below were made on the RTL before the slot descriptor and the
configuration word grew by seven bits, and before the feedback state fix.
They are kept for their figures and do not count for the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 9 7 8 8 6 8 7 20

   * - Unit
     - Laid out
     - Cells
     - Area (mm²)
     - Util.
     - Setup slow (ns)
     - Hold fast (ns)
     - DRC
     - Unrouted
     - Time (min)
     - Result
   * - cec_row_seq
     - whole
     - 969
     - 0.011
     - 50%
     - 0.745
     - 0.195
     - 0
     - 0
     - 15
     - pass
   * - cec_fb_state
     - whole, 10 macros
     - 6,043
     - 1.04
     - 47%
     - -0.289
     - 0.205
     - 0
     - 0
     - 47
     - miss, setup at the slow corner
   * - cec_coef_store
     - whole, 16 macros
     - 10,600
     - 1.42
     - 46%
     - 0.424
     - 0.059
     - 0
     - 0
     - 65
     - pass, hold below the 0.2 ns margin
   * - cec_ff_array
     - ``cec_ff_sum`` (one of 8)
     - 4,936
     - 0.059
     - 43%
     - 1.095
     - 0.191
     - 0
     - 0
     - 117
     - pass, hold below the 0.2 ns margin
   * - cec_ctrl
     - ``cec_ctrl_div`` alone, 24-bit numerator (25 in the unit)
     - 967
     - 0.014
     - 52%
     - 4.709
     - 0.202
     - 0
     - 0
     - 18
     - pass

Feedback state unit
^^^^^^^^^^^^^^^^^^^

The earlier layout missed setup by 0.289 ns at the slow corner on the input
``slot_desc``, which reached the address pins of the state macros through
two multiplexers and no register. The macros need up to 0.34 ns of hold at
the fast corner, so hold repair put four delay cells (about 2.3 ns) on that
path, which then ran 1.2 mm to the far macro stack. The read address is now
registered in the unit from the scheduler's request a cycle ahead, and writes
pass through a register (see Timing fixes), so no macro pin is driven from a
port.

The first layout of this RTL (commit 4fa843a, 7,228 cells, 141 minutes at a
load of 30 to 38) met setup but missed hold at the slow corner by 0.124 ns,
from the write register to the data pins of the state macros, whose hold
time there is 0.96 to 0.99 ns in these runs against at most 0.34 ns at the
fast corner. Hold repair had left a worst hold slack
of 0.205 ns after global routing, and the extracted layout lost 0.33 ns of
that at the slow corner. ``syn/pnr.mk`` therefore raises the hold margin of
the macro units to 0.5 ns, and the run in the table is the first with that
margin. It passes at both corners, and its worst hold paths are the same
kind as before, from the write register to a macro data pin (0.377 ns, slow
corner) and from the read port register to a macro read address (0.221 ns,
fast corner).

Hold repair does work on the slow corner. We timed this run's databases by
hand at both corners, with the parasitics that each step uses. After clock
tree synthesis (``4_1_cts.odb``, placement parasitics) the worst hold slack
was 0.525 ns at the slow corner and 0.499 ns at the fast corner, both at the
margin. After global routing (``5_1_grt.odb``) it was 0.716 and 0.499 ns,
against 0.377 and 0.221 ns in the extracted layout. Most of
the loss is in the clock tree. On the worst slow-corner path of each, the
estimate put 1.35 ns of clock latency on the macro and 1.56 ns on the write
register, and the extracted layout 0.94 and 0.96 ns, so the 0.2 ns by which
the register's clock came later, which helps hold, is gone. The data path
from the register's clock pin to the macro pin also shrank, from 1.50 to
1.32 ns. The global-route estimate gives the long wires of this unit more
capacitance than extraction finds, and on a macro pin this is optimistic for
hold. A margin of 0.5 ns covers it here with 0.38 ns left.

Setup is met with 0.713 ns of slack at the slow corner, against 0.355 ns in
the first run. The worst path is still the input ``fbw_valid`` into the
write register, and it carries four hold delay cells (3.8 ns). The inputs'
minimum delay of 0.1 ns assumes a sending flop with no clock latency, while
the unit's registers see 0.5 to 0.95 ns of clock latency (fast and slow
corner), so hold repair delays every input path into a register. Whether a layout of the engine, where both flops sit
on one clock tree, would need these cells was not measured.

Before the read address was registered, the unit was run three times. The
first two used the flow's macro placer and were stopped in global routing, which still overflowed in
the channels after 30 extra iterations. The third stopped after 7 minutes in
clock tree synthesis at the buffer limit described above and was started
again with the limit raised, so its 47 minutes include that segment.

Coefficient store
^^^^^^^^^^^^^^^^^

The coefficient store was run three times on the earlier RTL. The first run,
with the flow's macro placer, overflowed in global routing like the feedback
state unit and was stopped. In the second, global placement with routability
driven inflation had not converged after 3,600 iterations and was stopped,
and the third run placed the macros as above with routability driven
placement off. That run finished detailed routing with no violation and no
antenna fault after three rounds of antenna repair. Its sign-off timing has
no negative slack at either corner, but the worst hold slack at the fast
corner (0.059 ns) is below the 0.2 ns margin that hold repair aims at.

The run on the current RTL, with the 0.5 ns hold margin, reached detailed
routing. After clock tree synthesis hold repair found 1,243 endpoints below
the margin and put in 3,078 delay cells. Most of the endpoints that its log
lists are the registers that take inputs (``wb_words_reg`` for the
write-back words, ``meta1_reg`` for the read requests), for the reason given
for the feedback state unit, and the rest are macro address and data pins.
Global routing had no overflow, and its
repair resized one driver of a bank's ``A_MEN`` pin, which was 0.103 ns
short of setup, and added two hold buffers. On the global-route database
(11,836 cells, 1.44 mm², 47% utilization) we timed by hand 0.323 ns of
worst setup slack at the slow corner and 0.721 and 0.482 ns of worst hold
slack at the slow and fast corners. Global routing took 35 of the run's 63
minutes, most of it in pin access, and we stopped the run after about 10
minutes in the detailed router's own pin access, because it could not have
finished by our deadline. It has no sign-off figures and counts as not
finished. The feedback state unit's extracted layout lost 0.34 ns of hold
slack at the slow corner and 0.28 ns at the fast corner against the same
estimate. A like loss here would leave about 0.2 ns at both corners, but
that was not measured.

A later run, also with the 0.5 ns margin, routed with no DRC violation and
met hold, but missed setup at the slow corner by 0.480 ns. The path came
from the input ``pool_req_addr[1]`` (3.125 ns of input delay), through five
hold delay cells of about 4 ns in all and the bank select, to ``A_REN`` of
bank 15. Hold repair put those cells there because the input's minimum delay
of 0.1 ns arrives before the clock tree reaches the macros. The pool request
is now registered in the store (see Timing fixes). The row reads and
write-backs were already registered on the way in, so no bank pin is driven
from a port any more. The fixed RTL has not been laid out yet.

AFE interface
^^^^^^^^^^^^^

The first run of the AFE interface was stopped in detailed routing at a
deadline, because runs on the shared machine take several times as long as on
an idle one, most of it in the router's pin access. The second run, with the
same settings on the RTL of that time, passed global routing with no overflow
and 0.07 ns of setup slack at the slow corner. Its worst path runs from a
block buffer macro to the output ``bb_rd_data``, which leaves the unit
straight from the macro: 1.08 ns of clock latency at the macro, 5.45 ns of
read access and 0.7 ns of wire and buffers against the 3.125 ns output
budget. We stopped the run after 179 minutes, still in the detailed router's
pin access, because it could not have finished in the time left. It counts
as not finished. Both runs addressed the block buffer from the input ports,
and the RTL with registered block buffer pins has no layout yet.

History store
^^^^^^^^^^^^^

The first run of the history store routed with no DRC violation but missed
setup at the slow corner by 4.281 ns, from the receive line macro's read data
into the window register ``win_rx`` through the zero gate, the bypass, the ring
select and the cut. The window is now cut so that the macro output passes one
cut multiplexer and two gates (see Timing fixes). The second run, on that RTL,
reached global routing with +0.01 ns of worst setup slack at the slow corner,
on the feed-through from the input ``slot_valid`` to the output ``bb_rd_en``,
which the registered block buffer request has since replaced by the
scheduler's request a cycle ahead. The worst path between registers was the
fixed one, from a transmit line macro into ``win_tx``, with 0.06 ns of slack:
6.58 ns of read access, four buffers, the cut multiplexer, two more
multiplexers, two gates and a hold delay cell. Hold repair had put 7,500 delay
cells into the 18,453 cells of synthesis. Detailed routing came down from
33,308 violations to 838 in ten iterations and was stopped there, still
routing, when we had to close the release after 170 minutes, so the run counts
as not finished. It is the unit's second attempt, and the unit stays a miss
with the first run's -4.281 ns as its only routed figure.

Loops unit
^^^^^^^^^^

The loops unit's first run routed with no DRC violation and met hold at both
corners, but missed setup at the slow corner by 0.041 ns. The worst path runs
from the input ``slot_desc[49]`` (3.125 ns of input delay) through six logic
cells and eleven hold delay cells (6.8 ns of the 8.2 ns) into an entry of the
context queue (``ctx_reg``). Synthesis gave 15,365 cells and hold repair
after clock tree synthesis put in 5,585 delay cells, which we did not count
by where they sit. The RTL between the port and the queue is a short
decode, so the delay cells and not the logic make the path.

The same pattern cost the coefficient store its setup slack and filled the
scheduler's and ``cec_fb_capture``'s runs with delay cells. The minimum input
delay of 0.1 ns was counted from the ideal clock edge, while the capturing
flops see the propagated clock about 0.9 ns later at the fast corner. In the
engine the sending unit's flop hangs on the same clock tree, so its data
cannot arrive before that tree's insertion delay. The constraint now times the
ports against ``clk_unit``, which is 0.5 ns late (see Constraints).

The second run, on commit 96583dc with that constraint, passes: setup +0.733
ns at the slow corner and hold +0.098 ns at the fast corner, with no DRC
violation, in 87 minutes. The worst setup path is still the input
``slot_desc`` into the context queue, now with 0.73 ns to spare. Hold repair
still inserted 7,150 delay cells at 3,622 endpoints, against 5,585 at 3,590
in the first run. We counted the cell that drives the first delay cell of
each chain in the clock tree step's database: a flip-flop for 3,240 of them,
a logic cell for 2,876, and an input port or its buffer for 314. So the
delay cells now sit mostly on paths between the unit's own registers, which
the 0.5 ns hold margin of the macro units (see Layout) asks to hold 0.5 ns
beyond the flop's own hold time, on top of the clock skew. That margin was set
for the macro data pins, whose hold time at the slow corner is up to 0.98 ns.
Giving the extra margin to the macro pins alone, for example by a hold
uncertainty on their clock pins, would leave the other paths at the usual
0.2 ns. We have not tried it. The worst hold path at the fast corner is the
output ``stat_rd_data``, driven straight from a flop, at +0.098 ns.

Admission module
^^^^^^^^^^^^^^^^

The first run of ``cec_ctrl_admit`` at 24 ports (``make pnr
UNIT=cec_ctrl_admit NUM_CORES=3 PNR_TAG=ports24
PNR_DEFINES="CEC_NUM_PORTS=24"``, with the port delays against ``clk_unit``)
routed with no DRC violation and met hold at both corners, but missed setup at
the slow corner by 0.068 ns. The worst path runs from the input
``port_active[6]`` through eight logic cells of the release pick into
``release_port``, and nine hold delay cells make 6.0 ns of its 7.9 ns. Hold
repair inserted 9,240 delay cells at 5,494 endpoints into the 37,074 cells of
synthesis, and the run ended at 49,347 cells. This is the pattern of the loops
unit's second run: the 0.5 ns hold margin of the macro units applies to
every path, and where a short and a long path share a net, the delay cells
on it delay both. After clock tree synthesis the setup slack was +0.28 ns, and
routing took the rest. The inputs that drive the active configuration
macros' read address without a register (``cfg_rd_port`` and ``cfg_rd_gen``)
are not on the worst paths. A second run with the extra hold margin given to
the macro pins alone is the next step, and it has not been made.

Adaptation source module
^^^^^^^^^^^^^^^^^^^^^^^^

The first run of ``cec_adapt_source`` met setup by 0.109 ns but missed hold
at the fast corner by 0.063 ns on the output ``old_words[7]``. The output is
driven straight from a flop of the word pipeline through the flow's output
buffer, and it arrives 0.54 ns after the clock source, because the unit's
own clock tree is short (0.35 ns to that flop at the fast corner). The
constraint asks it to hold until 0.6 ns, the 0.5 ns latency of ``clk_unit``
and the 0.1 ns hold time of the receiving flop. So a single latency for
every neighbour is too large for a small unit without macros, whose tree is
shorter than that, where it was too small for the macro units. Hold repair
left this path alone. We have not found out why, and a second run has not been
made. The other runs of this commit with few or no macros (``cec_ctrl_div``)
passed, and the earlier passing runs counted the port delays from the ideal
edge, so they have not been checked against this constraint.

Units not laid out
~~~~~~~~~~~~~~~~~~

The units below have no passing layout on the current RTL, or only in part.
A macro unit took one to three hours on the shared machine, depending on its
load. The cells are those of the whole-engine synthesis (see Results), except
the scheduler's, which is that of its layout run.

=============== ======== ================================================================
Unit            Cells    State
=============== ======== ================================================================
cec_afe_if      13,306   not finished before the CLIP hold, not run since its registered
                         block buffer pins, see AFE interface above
cec_coef_store  4,103    missed setup before the registered pool request, not finished in
                         three attempts since (table above)
cec_hist_store  19,292   missed setup by 4.281 ns, second run not finished (table above)
cec_loops       15,754   passes at commit 96583dc, before the status read fix (above)
cec_sched       33,602   whole, not finished in two runs, see below
cec_mon         55,209   ``cec_mon_phase`` stopped in synthesis, the others not run (its
                         submodules are ``cec_mon_phase``, ``cec_mon_power`` and
                         ``cec_mon_square``)
cec_ctrl        75,699   ``cec_ctrl_div`` and both trees pass, ``cec_ctrl_admit`` at 24
                         ports missed setup by 0.068 ns in its first run (above),
                         ``cec_ctrl_apb`` not run
cec_fb_slicer   74,943   in part, see below
cec_adapt       96,816   the lanes, the exit module and both gradient sums pass,
                         ``cec_adapt_source`` missed hold by 0.063 ns in its first run
                         (above)
cec_ff_array    146,693  every submodule passes, its own control pipeline is not laid out
=============== ======== ================================================================

The history store has the same kind of port path as the feedback state unit
had. It addresses its line macros at cycle 0 from ``slot_valid`` and a 48-way
select on the descriptor's port. Whether this misses was not measured. The
AFE interface, the monitors and the loops unit had such paths too, and they
now drive every macro pin from registers of their own (see Timing fixes),
except the monitors' read enable. That enable is gated by a 6-bit compare of
the read and write ports, so that no read meets a write of the same word. Of
these three units only the loops unit has been laid out since (below).

The scheduler was 3% over the limit until its block counters moved into a
table (see Per-port state), and it now fits the limit whole. Its cell count
above is that of the second layout run's own synthesis, which flattens the
unit. Neither of its two runs (``make pnr UNIT=cec_sched NUM_CORES=2``)
finished. The first was stopped in the pin access of detailed routing after
2 h 17 min, at a load of about 30 on six cores.

The second run, at commit 1b8faf9, placed the unit at 43% utilization on a
design area of 0.557 mm² (35,490 cells after global routing) and routed it
globally with no overflow. The flow then reported +0.14 ns of setup slack
and +0.20 ns of hold slack. The worst path runs from the input
``per_rd_data[3]`` into a queue entry (``g_port[39].u_port.entry0_reg[19]``)
through 15 logic cells, three buffers and five delay cells of about 3.3 ns
in all. Hold
repair put those delay cells there because the input's minimum delay of
0.1 ns arrives about 1.2 ns ahead of the propagated clock at the queue
flops. The worst path between registers has 1.10 ns of slack. Pin access
took 32 minutes in global routing, and detailed routing ran it again from
the start, which took 53 minutes. We stopped the run after 127 minutes, when
the first iteration of detailed routing had reached 10% with no violation,
because it could not have finished by the deadline. It has no sign-off
figures, and ``make pnr-check`` fails it because its flow stopped. It fails
the ``cec_mon_phase`` run as not finished at step ``1_2_yosys``.
The output unit was not run, because layouts run one at a time and the
scheduler's run took the time we had.

The monitors and control are to be laid out as their submodules, each as the
unit instantiates it. ``cec_mon_phase`` holds ``cec_mon_power`` and
``cec_mon_square``, so its run covers them too. Control's ``cec_ctrl_div``
and ``cec_ctrl_tree`` have no macros, while ``cec_ctrl_admit`` holds eight
macros and ``cec_ctrl_apb`` seven, and each has a die of its own in
``syn/pnr.mk``. ``cec_ctrl_admit`` comes to 109,041 cells when synthesized
alone and is to be laid out at 24 ports (see Planned runs, which gives every
planned run of these units with its cells). The parents' own logic (the monitor state RAM, valid bits and
status reads of ``cec_mon``, and the status multiplexer of ``cec_ctrl``) is not
a module of its own, so it can be laid out only with the submodules kept as
black boxes. The one run of ``cec_mon_phase`` was stopped in synthesis after
46 minutes, to give the machine to the scheduler's run, and no other run of
these units was made except that of ``cec_ctrl_div``
(``make pnr UNIT=cec_ctrl_div NUM_CORES=2``), at its default numerator width,
one bit narrower than in the unit.

The three largest logic units are laid out by their submodules. The table
gives each unit's submodules by state, and what the split leaves out, which
is only the parent's own small logic and the wiring between the copies.
A submodule that appears several times in its unit (eight ``cec_ff_sum``, for
example) is laid out once, because every copy is the same module with the
same parameters.

.. list-table::
   :header-rows: 1
   :widths: 14 24 34 28

   * - Unit
     - Laid out
     - Not laid out yet
     - Left out by the split
   * - cec_ff_array
     - ``cec_ff_sum`` (pass), ``cec_ff_lane_group`` at the echo parameters
       (pass) and at the equalizer parameters (pass)
     - nothing
     - the control pipeline, the enable copies, the PAM code per phase and the
       lane count of ``cec_ff_array``
   * - cec_fb_slicer
     - nothing
     - ``cec_fb_capture`` (about 6,800 cells), stopped twice, in detailed
       routing and in antenna repair, and ``cec_fb_phase`` (about 30,500 cells), not run for lack of
       machine time
     - the cycle parity and the merge of the two phases' outputs in
       ``cec_fb_slicer``
   * - cec_adapt
     - ``cec_adapt_lane``, ``cec_adapt_exit`` and ``cec_adapt_grad`` at
       ``PNR_PARAMS="REGR_W 6"`` (the six narrow words), all pass
     - ``cec_adapt_grad`` at its default 16-bit regressor (the two wide
       words) and ``cec_adapt_source``, not run for lack of machine time
     - nothing but wiring, since ``cec_adapt`` holds no logic of its own

The first run of ``cec_fb_capture`` was stopped after 84 minutes, 60% through
the first iteration of detailed routing with 4,568 violations, on a machine
whose load average stayed between 23 and 43 on six cores. The second run is in
the table of runs below. ``cec_ff_sum`` took 117 minutes on that machine, of
which an hour was detailed routing (five iterations, from 2,493 violations to
none). The other submodules have not been started for lack of machine time.

Every figure in the table was measured by ``make pnr UNIT=<unit>`` and read
by ``make pnr-check``. The cell count is the final instance count without
fill cells, with buffers, tie cells and macros. The area and utilization are
those that the flow reports for the finished layout (cells and macros over
the core). Setup slack is taken at the slow corner and hold slack at both
corners, all after extraction of the routed layout. The fast-corner setup
slack, which ``make pnr-check`` also prints, never came near zero. The time
is the flow's wall time, without the sign-off report.

Known limits
------------

* On the current RTL the row sequencer, the feedback state unit and one
  submodule of the array (``cec_ff_sum``) pass. The coefficient store passed
  on the earlier RTL only, and its run on the current RTL was stopped in
  detailed routing. No KLayout DRC or LVS has been run on the
  layouts, so the DRC figures are those of the detailed router.
* The macro power grid was checked for connectivity only
  (``check_power_grid`` on ``VDD`` and ``VSS``). The PDN step also warns
  (PDN-0110) where a Metal5 stripe only touches the end of a ``VDD!`` bar and
  no via fits, and no IR drop analysis was run.
* The timing before layout has an ideal clock and no wire load, and the port
  budgets of 30% are our own assumption, not a figure of the specification.
* Rebuffering before placement is an estimate, and on long nets it builds
  buffer chains that placement will shorten.
* The fast-corner Liberty files of the macros are characterized at -55 C and
  those of the standard cells at -40 C. The PDK has no macro view at -40 C.
* ABC maps against the typical library, which is the flow default, and the
  netlist is then timed at the slow corner.
* The gate-level runs have no delays, and the macro models have no access or
  setup times. Only the smoke test runs on the netlist.
