Physical design
===============

Crocus-EC is synthesized with the OpenROAD flow on IHP SG13G2 at one 96 MHz
core clock. The flow takes the engine whole or one unit at a time, from one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Layout (``make pnr``) uses the same two files with
a few layout settings on top, and it takes one unit at a time, because the
whole engine is far larger than what routes in a working session.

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

Constraints
-----------

Every port except ``clk`` gets a maximum and a minimum delay against ``clk``.
The same budgets apply to every unit, so a path between two units is given
the period less two port budgets.

============================= ============ ==============================================
Constraint                    Value        Reason
============================= ============ ==============================================
clock ``clk``                 10.417 ns    96 MHz core clock
input delay, maximum          3.125 ns     30% of the period for the sending unit
input delay, minimum          0.1 ns       a neighbouring flop drives the pin directly
output delay, maximum         3.125 ns     30% of the period for the receiving unit
output delay, minimum         -0.1 ns      hold time of the receiving flop
============================= ============ ==============================================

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
``make syn-top-smoke`` the top-level smoke test on these models, each in its
own build folder, and ``make lint`` also lints this build with Verilator and
slang.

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
block buffer                   144 x 176     RM_IHPSG13_2P_256x32_c2_bm_bist  6
active configuration           96 x 200      RM_IHPSG13_2P_256x32_c2_bm_bist  7
shadow configuration           48 x 187      RM_IHPSG13_2P_256x32_c2_bm_bist  6
feedback state                 48 x 307      RM_IHPSG13_2P_256x32_c2_bm_bist  10
control port table             48 x 56       flip-flops                       
control excess table           48 x 17       flip-flops                       
output FIFO                    64 x 37       flip-flops                       
============================== ============= ================================ ======

The macros' LEF, GDS and slow, typical and fast Liberty files are taken from
the PDK by ``syn/config.mk``. The power grid for the macros (``VDD!``,
``VDDARRAY!`` and ``VSS!``) belongs to layout and is not configured yet.

Timing before layout
--------------------

The netlist is timed for setup at the slow corner (1.08 V, 125 C) and for
hold at the fast corner (1.32 V, -40 C). The clock is ideal and nets have no wire
load, because nothing is placed yet. Paths from ``rst`` are not timed here
because the reset net is buffered only at placement. Port paths are reported
in their own groups (``input`` and ``output``), because they depend on the
assumed budgets of the neighbouring units, and the ``clk`` group holds the
paths between registers and macros inside the module.

ABC buffers the logic it maps in chains of small buffers, often more buffers
than gates, but it leaves flop outputs unbuffered. A valid or select flop
that drives a thousand enables then shows 10 ns or more on its own output.
At floorplan the flow takes buffers out of failing paths, and at placement it
buffers high-fanout nets. The second timing run does both before layout, with
``remove_buffers`` and ``repair_design -pre_placement``, and it is the better
estimate of what layout will see. The run as synthesized is kept because it
needs no repair step to explain it. For example, the adaptation unit has
152,121 cells after synthesis, and 78,335 of them are buffers.

Hold slack before clock tree synthesis is not meaningful. The macros need up
to 0.34 ns of hold at the fast corner, which a flop driving a macro pin
directly does not give with an ideal clock. Hold is repaired after clock tree
synthesis with a margin of 0.2 ns (``HOLD_SLACK_MARGIN``).

Results
-------

Every figure below was measured by ``make synth UNIT=<unit>`` with the unit
named in the first column, on the RTL of the time the table was written. The
cell count includes the macros, and the area is that of the standard cells
alone. A slack is the worst over all path groups at the slow corner. The path
column gives the worst path inside the unit after rebuffering, with the
number of logic cells on it (buffers not counted).

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 16 9 9 34

   * - Unit
     - Cells
     - Area (mm²)
     - Macros
     - Slack as synthesized (ns)
     - Slack rebuffered (ns)
     - Worst internal path, rebuffered
   * - cec_ff_array
     - 206,200
     - 2.01
     - none
     - -17.87
     - 2.46
     - ``rx_window_reg`` to ``ff_product_reg``, 32 cells, 3.15 ns
   * - cec_adapt
     - 152,121
     - 1.64
     - none
     - -11.97
     - 2.95
     - ``u_grad.regr_reg`` to ``u_grad.g_lane[1].hi_q``, 33 cells, 2.95 ns
   * - cec_fb_slicer
     - 122,225
     - 1.47
     - none
     - -9.09
     - 1.76
     - ``u_phase.z1_reg`` to ``u_phase.gain_product_reg``, 39 cells, 1.76 ns
   * - cec_sched
     - 43,804
     - 0.61
     - none
     - 1.72
     - 3.29
     - ``u_port.gear_count_reg`` to ``u_port.gear_offset``, 16 cells, 5.64 ns
   * - cec_ctrl
     - 121,066
     - 1.63
     - 13 of 2P 256x32
     - 2.56
     - 3.61
     - shadow RAM macro to ``u_apb.shadow_data_reg``, 1 cell, 5.39 ns
   * - cec_coef_store
     - 3,907
     - 0.06
     - 16 of 1P 512x32
     - 0.39
     - 0.40
     - bank macro to ``row_words``, 3 cells, 3.50 ns
   * - cec_hist_store
     - 16,825
     - 0.31
     - 6 of 1P 512x64
     - 2.42
     - 2.61
     - transmit line macro to ``win_tx``, 7 cells, 2.61 ns
   * - cec_afe_if
     - 2,291
     - 0.04
     - 6 of 2P 256x32
     - 2.05
     - 2.05
     - ``slot_reg`` to ``buf_index_reg``, 9 cells, 7.37 ns
   * - cec_out_mon
     - 16,278
     - 0.33
     - none
     - 5.27
     - 5.34
     - ``rd_ptr_reg`` to the output FIFO, 6 cells, 7.79 ns

The feedback unit's cell count comes mostly from its two phases. Each phase
forms the non-recursive feedback products of up to sixteen 18-bit taps with
6-bit decisions and the gain product g times z once every two cycles, and keeps
two capture banks of taps, older decisions and z values. In the whole-engine run
below each phase is about 30,000 cells, of which about 8,000 are buffers that
the mapper inserted, and each capture bank set about 6,800. The 122,000 cells of
the unit run above count those buffers as well.

Control used to keep its per-port tables (taps, loads, excess, regions, slot
lengths, periods, modes and settle counters) as flat vectors written and read at
a port index computed at run time, which synthesis turns into shifters across
the whole vector, and it held the period table twice. We moved the tables read
one port at a time behind the RAM wrappers, gave the per-entry fields that the
overlap comparators and the trees need at once their own registers with decoded
write enables, and serve the scheduler's period read from those registers. The
unit went from 141,000 cells (1.74 mm²) to 121,066 cells (1.63 mm²), although
its configuration RAMs grew by the loop and monitor words. Of those cells,
66,053 are buffers that the rebuffering step removes and 10,749 are flops. In a
plain Yosys run of the unit the two pipelined trees are the largest logic left,
about 14,000 of its 41,000 generic cells.

The large negative slacks as synthesized all start at a single flop that
drives a whole array: ``valid_pipe_reg[3]`` in the feed-forward array (1,000
loads, 14.8 ns), ``first_pipe_reg[3]`` and ``hold2_valid_reg`` in the
adaptation unit (487 and 955 loads) and ``run_bank_reg`` in the feedback unit
(1,178 loads). Once these are buffered, every unit meets 96 MHz before layout.
The longest logic is in the multiplier stages of the feed-forward array, the
adaptation gradient and the feedback gain, with 32 to 39 cells in one cycle.

Where a port is the worst path, the unit hands out data late in the cycle.
In the runs above the coefficient store drove ``pool_resp_rdata`` from the
macros through two multiplexers without a register, so 6.9 ns of the cycle was
gone at the port (0.40 ns slack against the output budget). It now answers from
a register, one cycle later, which has not been synthesized yet. The block
buffer read data ``bb_rd_data`` leaves the AFE interface straight from the
macro at 5.2 ns. The history store registers it before any logic, but its
appends take it straight into the data pins of the line macros, a path with
no logic between two macros.
In
control, ``lane_count`` runs through 23 cells into the lane counter
(``perf_lanes_reg``), with 1.01 ns slack after its 30% input budget. Control
now registers the active configuration before ``cfg_rd_data`` leaves it, and
the scheduler registers the descriptor, so neither path starts at a macro.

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
route (``pnr_signoff.rpt``). Each run is niced and uses three threads, and we
run at most two at a time.

``make pnr-check`` runs ``scripts/pnr_check.py`` over every folder in
``build/pnr/``. For each run it reads the run record, our sign-off report, the
last violation count of the detailed router in ``5_2_route.log``, the design
area in ``6_report.log``, the cell count in ``6_report.json`` and the worst
setup slack in the flow's own ``6_finish.rpt``, which must agree with ours. A
missing file or section, a line it cannot parse, a flow that stopped or was
stopped early, an unrouted net, a DRC violation or a negative setup or hold
slack at either corner fails the run, and the target fails if any run fails.

============================== ===================================================
Setting                        Value
============================== ===================================================
corners                        ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C)
hold margin                    0.2 ns (``HOLD_SLACK_MARGIN``)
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
macros need up to 0.34 ns of hold at the fast corner. In a small macro unit
that is more buffers than the 20% of the design that ``repair_timing``
allows, and the flow stopped in clock tree synthesis. ``syn/pnr_repair.tcl``
raises the limit for the clock tree and global routing steps.

What is laid out
~~~~~~~~~~~~~~~~

A unit of 40,000 cells or fewer is laid out whole. A larger unit is to be
laid out as its own submodules, each at its full size and as the unit
instantiates it, so that every kind of path of the unit is kept, and what is
left out is named below. No unit of that size has been laid out yet.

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
     - n/a
     - n/a
     - n/a
     - n/a
     - n/a
     - n/a
     - n/a
     - n/a
     - not finished, final report running at the deadline

The miss in the feedback state unit is a port path. The input
``slot_desc`` reaches the address pins of the state macros through two
multiplexers and no register. The macros need up to 0.34 ns of hold, and
with the 0.1 ns minimum input delay and the 0.2 ns hold margin, hold repair
put four delay cells (about 2.3 ns) on that path, which then runs 1.2 mm to
the far macro stack. The path starts after the 3.125 ns input budget,
arrives at 12.44 ns and misses the macro's setup by 0.289 ns. Registering the read address in the unit,
with the extra cycle taken up by the state read, or a larger minimum delay
budget on this input would remove it. Neither was done here, so the unit is
listed as a miss. Its third run is the one in the table. The first two used
the flow's macro placer and were stopped in global routing, which still
overflowed in the channels after 30 extra iterations. The third stopped
after 7 minutes in clock tree synthesis at the buffer limit described above
and was started again with the limit raised, so its 47 minutes include that
segment.

The coefficient store was run three times. The first run, with the flow's
macro placer, overflowed in global routing like the feedback state unit and
was stopped. In the second, global placement with routability driven
inflation had not converged after 3,600 iterations and was stopped, and the
third run placed the macros as above with routability driven placement off.
That run finished detailed routing with no violation and no antenna
fault after three rounds of antenna repair, and it was still writing its
final report when these results were taken, so it has no sign-off figures. It counts as not
finished.

Units not laid out
~~~~~~~~~~~~~~~~~~

The units below have not been laid out yet. Each run on the shared machine
took much longer than the figures for an idle one (15 minutes for the 969
cells of the row sequencer, most of it in the router's pin access), and only
two runs were kept going at a time.

=============== ======== ================================================================
Unit            Cells    State
=============== ======== ================================================================
cec_afe_if      12,212   not finished, in detailed routing at the deadline
cec_hist_store  16,645   not run
cec_out_mon     20,879   not run
cec_loops       15,061   not run
cec_sched       41,228   not run, and above 40,000 cells, so it needs a reduced size
cec_mon         54,812   not run (its submodules are ``cec_mon_phase``, ``cec_mon_power``
                         and ``cec_mon_square``)
cec_ctrl        72,139   not run (``cec_ctrl_admit``, ``cec_ctrl_apb``, ``cec_ctrl_div``,
                         ``cec_ctrl_tree``)
cec_fb_slicer   75,078   not run (``cec_fb_phase``, about 30,000 cells each, and
                         ``cec_fb_capture``)
cec_adapt       96,568   not run (``cec_adapt_grad``, ``cec_adapt_lane``)
cec_ff_array    231,633  not run, it has no submodules to split it by yet
=============== ======== ================================================================

The scheduler is 3% over the limit, and its port count cannot be lowered by
a parameter today, because the ready scan and the EDF tree are written for
48 ports (six groups of eight, then 48 to 12 to 3 in the tree).

Every figure in the table was measured by ``make pnr UNIT=<unit>`` and read
by ``make pnr-check``. The cell count is the final instance count without
fill cells, with buffers, tie cells and macros. The area and utilization are
those that the flow reports for the finished layout (cells and macros over
the core). Setup slack is taken at the slow corner and hold slack at the fast
corner, both after extraction of the routed layout.

Known limits
------------

* Only three units have been laid out, and the feedback state unit misses
  setup at the slow corner on a port path. No KLayout DRC or LVS has been
  run on the layouts, so the DRC figures are those of the detailed router.
* The macro power grid was checked for connectivity only
  (``check_power_grid`` on ``VDD`` and ``VSS``). The PDN step also warns
  (PDN-0110) where a Metal5 stripe only touches the end of a ``VDD!`` bar and
  no via fits, and no IR drop analysis was run.
* A layout folder holds a snapshot of the sources but not the commit it came
  from.
* ``cec_top`` has not been synthesized, so the full-size figures of
  ``make synth`` are missing. On a shared machine the coarse passes took 15
  minutes, and ABC had not finished mapping the whole engine after 22 minutes
  when the run was stopped. The units in the table are the engine's large
  units, but their sum is not the engine.
* The timing before layout has an ideal clock and no wire load, and the port
  budgets of 30% are our own assumption, not a figure of the specification.
* Rebuffering before placement is an estimate. In control it built a chain of
  52 buffers on the worst path, which placement will shorten.
* The fast-corner Liberty files of the macros are characterized at -55 C and
  those of the standard cells at -40 C. The PDK has no macro view at -40 C.
* ABC maps against the typical library, which is the flow default, and the
  netlist is then timed at the slow corner.
* The macro models are cycle models without access or setup times, and only
  the coefficient store testbench and the top-level smoke test run on the
  synthesis wrappers.

Whole engine
------------

The whole engine is synthesized with its hierarchy kept, so that the report
gives every unit's share, by ``SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top``.
The run below used the RTL of this release before two removals of dead logic
(a default state word in the loops unit and a pending flag in the monitors).
It maps the engine to 642,137 cells in 14.64 mm², of which 6.12 mm² are SRAM
macros. At the slow corner, on data pins only, the worst setup slack is
-83.3 ns as synthesized, on single flops that drive whole lane arrays before
any buffering, and +2.28 ns after rebuffering (``sta_buffered.rpt``), which
added 63,393 buffers in 47,193 nets. The worst path after rebuffering runs from
the echo products to the echo sums of the array (``ec_product_reg`` to
``ec_sum_reg``), 7.93 ns. The hold figure of this step (-0.94 ns at the fast
corner) is taken with an ideal clock before placement and means little.

============== ======== ====================== ===================
Unit           Cells    Area with macros (mm²) Of which macros (mm²)
============== ======== ====================== ===================
cec_ctrl       72,139   2.44                   1.25
cec_ff_array   231,633  2.28                   0
cec_mon        54,812   1.39                   0.58
cec_coef_store 4,006    1.34                   1.28
cec_adapt      96,568   1.29                   0
cec_hist_store 16,645   1.21                   0.90
cec_fb_slicer  75,078   1.05                   0
cec_fb_state   1,086    0.99                   0.96
cec_loops      15,061   0.87                   0.58
cec_afe_if     12,212   0.80                   0.58
cec_sched      41,228   0.61                   0
cec_out_mon    20,879   0.37                   0
cec_row_seq    790      0.01                   0
cec_top        642,137  14.64                  6.12
============== ======== ====================== ===================

Two earlier runs covered older RTL. A flat run on the RTL at the start of this
release gave 772,990 cells and 13.2 mm² with -63.7 ns as synthesized, and its
rebuffering had not finished after ninety minutes. A hierarchical run on an RTL
with the loops but without the monitors and the pipelining changes gave 624,702
cells, 13.41 mm² and +1.10 ns after rebuffering. Control shrank from 125,464 to
72,139 cells between the two hierarchical runs, when its per-port tables moved
into RAMs.
