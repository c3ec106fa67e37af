Physical design
===============

Crocus-EC is synthesized and laid out with the stock OpenROAD flow on IHP
SG13G2 at one 96 MHz core clock, from one configuration (``syn/config.mk``)
and one constraint file (``syn/constraint.sdc``). Synthesis takes the whole
engine or one unit. Layout takes one unit at a time, because the whole engine
of about 558,000 cells is far larger than the flow routes in a few hours. A
unit of up to 40,000 cells is laid out whole and a larger one as its own
submodules, each at the size and parameters its unit gives it.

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
script sets ``TMPDIR=/tmp``. ``SYNTH_HIERARCHICAL=1`` keeps the hierarchy, so
that the report gives every unit's share. A module can be synthesized at the
parameters it has inside its unit with the same ``PNR_PARAMS``,
``PNR_DEFINES`` and ``PNR_TAG`` as a layout run (see Layout), and the run then
works in ``build/synth/<module>.<tag>/``. For example, the narrow gradient sum
of the adaptation unit is measured by::

   make synth UNIT=cec_adapt_grad NUM_CORES=1 PNR_TAG=narrow PNR_PARAMS="REGR_W 6"

Constraints
-----------

Every port except ``clk`` gets a maximum and a minimum delay, and the same
budgets apply to every unit, so a path between two units is given the period
less two port budgets. In the engine every unit hangs on one balanced clock
tree, so a neighbouring unit's flops see the clock when the unit's own flops
do, and their data leaves and must be held from that moment. The port delays
are therefore counted from the clock's arrival at one of the unit's own
flip-flops (``-reference_pin``), the first flop clock pin in name order. That
arrival is taken at each corner and at each step of the flow, so the ports
follow the unit's own clock tree as it is built, estimated and extracted.
Before clock tree synthesis the clock is ideal, and the reference is the
clock edge itself.

================================= ==================== ==============================================
Constraint                        Value                Reason
================================= ==================== ==============================================
clock ``clk``                     10.417 ns            96 MHz core clock
port delay reference              clock at the first   a neighbour's flops are clocked like the
                                  flop of the unit     unit's own
input delay, maximum              3.125 ns             30% of the period for the sending unit
input delay, minimum              0.1 ns               a neighbouring flop drives the pin directly
output delay, maximum             3.125 ns             30% of the period for the receiving unit
output delay, minimum             -0.1 ns              hold time of the receiving flop
hold uncertainty on the SRAM      0.3 ns, repair only  covers the hold slack that extraction takes
macros' clock pins (``A_CLK``,                         from the macro data pins (see below)
``B_CLK``)
hold margin of the flow           0.2 ns               ``HOLD_SLACK_MARGIN``, the same in every unit
================================= ==================== ==============================================

The hold uncertainty on the macro clock pins is the only timing exception in
the constraint file. Hold is repaired on the global-route estimate, and the
extracted layout of the feedback state unit lost 0.33 ns of hold slack on the
macro data pins against that estimate, at the slow corner, where those pins
need 0.96 to 0.99 ns of hold. The estimate put 1.35 ns of clock latency on
the macro and 1.56 ns on the write register that drives it, and extraction
0.94 and 0.96 ns, so the 0.2 ns by which the register's clock came later,
which helps hold, was gone. The uncertainty makes repair aim 0.5 ns above the
hold time on the macro data pins, while every path between standard cells
keeps the flow's 0.2 ns. Like the flow's margin it is a target for repair,
so sign-off times the extracted layout without it. The only other exception
in the flow is the false path from ``rst`` in the timing before layout,
because the reset net is buffered only at placement. Layout times the reset
input like every other input.

The port budgets of 30% are our own assumption, not a figure of the
specification. The reference flop stands for the whole tree, and the spread
of clock arrival over the unit's flops is the error of that model. The
sign-off report gives the reference's clock arrival (the ``reference`` line,
earliest at the fast corner and latest at the slow corner), which is the
unit's clock insertion delay in the results table.

RAM macros
----------

The flow refuses any memory over 4,096 bits. Synthesis therefore reads
``syn/cec_ram_1p.v`` and ``syn/cec_ram_2p.v`` in place of the behavioral
wrappers in ``rtl/``. They have the same module names, ports and read
behaviour, and they build each array from the PDK's SRAM macros. An array of
4,096 bits or less stays in flip-flops. Simulation normally uses the behavioral
wrappers, so no RTL file depends on the macros.

The macros are placed in a grid of tiles. Columns are 32 or 64 bits wide, and
unused upper bits are tied off. When an array is deeper than one macro, the
upper address bits select the row of tiles, and a small register remembers
which row the last read went to, so the output holds until the next read as
the behavioral wrapper does. Port A of a two-port macro writes and port B
reads. The write mask goes to the macro's bit mask. The two-port macro has no
conflict handling, so a read of the word being written returns no defined
word, and no unit reads a word in the cycle it writes it (Datapath and unit
interfaces, Monitors).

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
512-word macros for two-port arrays, and never deeper ones. The figures are
the Liberty values at the smallest load and input slew.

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
the PDK by ``syn/config.mk``. The synthesis wrappers are simulated on our own
cycle models of the four macros in ``dv/macros/``, written from the PDK's
datasheets and behavioral Verilog. A read returns its word at the next clock
edge and the output holds until the next read, a write merges under the bit
mask, and the two-port model returns X for a read of the word the other port
writes in the same cycle. The models check that BIST is off and the delay
select is tied high, and they have no access or setup times. ``make
syn-unit-coef_store`` and ``make syn-top-NAME`` run the coefficient store
testbench and a top-level test on them (Verification, Tests on the synthesis
RAM wrappers).

Per-port state
--------------

The monitors, the output unit, the scheduler, control and the AFE interface
each keep state for every one of the 48 ports. Such state goes into a RAM when
it is read and written for one port at a time and the pipeline has a spare
cycle for the read. The synthesis wrapper builds an array of more than 4,096
bits (more than 85 bits a port) from macros and keeps a smaller one in
flip-flops. State that the earliest-deadline tree, the overlap comparators,
the length and period trees or the interrupt logic read for every port in the
same cycle stays in registers.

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
     - the issue stage, one port, in the block counter table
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
     - reserved entries (base, end, slot length, period, charged PERIOD), two a
       port
     - 2 x 58
     - the overlap comparators, the two trees and the period read, all entries
       at once, in registers (5,568 bits)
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
   * - cec_afe_if
     - block assembly and command state
     - 21
     - two writers can update a port in one cycle and a stop clears a port at
       once, in registers (1,008 bits)

The scheduler's block counters sit in a table (``u_block_ram``, a
``cec_ram_2p`` of 48 x 34) that is read every cycle at the port of the pick
one cycle old, so the word is there in the issue cycle. The issued port's
word is written back in the next cycle. The port cools down from its issue
until its block is done, so it cannot be issued again before the write lands,
and the checker asserts that no port is issued during its cool-down. A stop or
a reset clears a per-port valid bit, and a word without it reads as zero. The
table's 1,632 bits stay in flip-flops, and the gain is one set of
incrementers and one gear compare in place of 48 (30,688 cells against 41,425
with a slice of counters per port, ``SYNTH_HIERARCHICAL=1 make synth
UNIT=cec_sched``).

Some state stays in registers although it is read one port at a time:

* The overrun counters of the output unit are only 768 bits, so a RAM would
  stay in flip-flops, and an increment would need a read that shares the
  RAM's read port with the OVERRUNS register and a bypass for overruns two
  cycles apart. The gain would be 48 incrementers of 16 bits.
* The valid bits of the monitors and the written bits of control are cleared
  for every port by reset, which a RAM cannot do in one cycle.
* The port and excess tables of control (3,504 bits) are behind the wrapper,
  which keeps them in flip-flops. In macros they would take three two-port
  256 x 32 macros of 0.096 mm² each. The PDK's 64-word macro
  (``RM_IHPSG13_2P_64x32_c2``, 0.053 mm²) is not used, and we have no model
  of it.

Synthesis results
-----------------

The netlist is timed for setup at the slow corner (1.08 V, 125 C) and for hold
at the fast corner (1.32 V, -40 C), with an ideal clock and no wire load.
Port paths are reported in their own groups (``input`` and ``output``),
because they depend on the assumed budgets of the neighbouring units, and the
``clk`` group holds the paths between registers and macros inside the module.

ABC buffers the logic it maps in chains of small buffers, but it leaves flop
outputs unbuffered, so a valid or select flop that drives a thousand enables
shows 10 ns or more on its own output. Layout takes buffers out of failing
paths at floorplan and buffers high-fanout nets at placement. The second
timing run does both before layout, with ``remove_buffers`` and
``repair_design -pre_placement``, and it is the better estimate of what layout
will see. Hold before clock tree synthesis is not meaningful, because the
macros need up to 0.34 ns of hold at the fast corner, which a flop driving a
macro pin directly does not give with an ideal clock.

The figures below come from ``SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top``
on commit 361ef20, the release's RTL, with the port reference constraint. The
cell count includes the macros. The gate-level runs use this netlist.

================================== ==========================================
Figure                             Whole engine
================================== ==========================================
cells                              561,191
of which buffers                   88,787
of which flip-flops                56,356
SRAM macros                        65 (16 of 1P 512x32, 6 of 1P 512x64, 43 of 2P 256x32)
area                               14.51 mm², of which 6.32 mm² macros
setup slack as synthesized         +2.316 ns
setup slack rebuffered             +2.759 ns
hold slack                         -1.240 ns (ideal clock, see above)
run time                           27.8 min in Yosys, 4.44 GB peak
================================== ==========================================

The worst path as synthesized runs from ``free_ptr_reg`` of the loops unit to
``s1_m_p_reg`` of its update stage, with 2.316 ns to spare. In the run of commit
759c591 the worst paths were a stage of the feedback phase as synthesized and,
after rebuffering, a transmit history line macro into the window register of
the history store (``win_tx``), of which 6.31 ns was the macro's read access.
The worst hold path is an output driven straight from a flop, which the unit's
own clock latency covers once the clock is propagated. ABC used 29 delay cells
(``sg13g2_dlygate4sd1_1`` and ``sg13g2_dlygate4sd2_1``) as buffers, which
``scripts/synth_units.py`` lists with the latches, of which there are none.
Repeated runs of the same RTL differ by a few hundred cells.

The units' shares are summed over each unit's own submodules, and the area
includes the unit's macros. ``scripts/synth_units.py`` prints this table from
the ``synth_stat.txt`` of a run, with the macro areas taken from the PDK's
Liberty files.

============== ======= ========== =============== ==========
Unit           Cells   Area (mm²) Of which macros Flip-flops
============== ======= ========== =============== ==========
cec_ctrl       72,675  2.66       1.44            11,053
cec_ff_array   149,308 1.80       0               7,096
cec_mon        55,012  1.40       0.58            5,704
cec_coef_store 4,103   1.34       1.28            707
cec_adapt      96,497  1.29       0               6,752
cec_hist_store 18,960  1.24       0.90            3,099
cec_fb_slicer  75,107  1.07       0               6,649
cec_fb_state   1,645   1.00       0.96            548
cec_loops      16,993  0.92       0.58            3,881
cec_afe_if     15,938  0.86       0.58            2,643
cec_sched      33,013  0.54       0               4,592
cec_out_mon    21,220  0.37       0               3,577
cec_row_seq    720     0.01       0               55
cec_top        561,191 14.51      6.32            56,356
============== ======= ========== =============== ==========

The feed-forward array is the largest logic, with the longest logic in one
cycle, in the multiplier stages. The feedback unit's cells come mostly from
its two phases, each of which forms the non-recursive feedback products of up
to sixteen 18-bit taps with 6-bit decisions and the gain product g times z
once every two cycles. Control's two pipelined trees (period and length) are
about 20,000 of its cells, and its macros are more than half its area.

Timing fixes
------------

The fixes below were made in the RTL to meet timing, and none adds a timing
exception. They keep every latency at the engine's ports except that of a
pool access whose bank is idle and a status read of a loop or monitor word,
each of which takes one cycle more, the status read staying within
``CEC_STAT_ANSWER_MAX``. A layout slack in the first column is the miss that
the fix removes.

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
     - +0.06 ns on the fixed path after global routing (Layout results,
       History store)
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

After these fixes the stages of the feedback phase carry 27 or 28 logic cells,
a little above our limit of about 25, with at least 3.9 ns of slack after
rebuffering. Their 30-bit sums map to carry chains of alternating AOI and OAI
cells, so a shorter stage would need a faster adder structure rather than
another split of the logic.

Units laid out by submodules
----------------------------

A unit above 40,000 cells is laid out as its submodules, each at most 40,000
cells, from the same configuration and constraint file. Every submodule is a
module that the unit itself instantiates, so its layout carries the same
pipeline stages, operand widths and adder depths as the full unit, and only
the number of copies differs. A submodule that appears several times in its
unit (eight ``cec_ff_sum``, for example) is laid out once. The figures below
were measured by ``make synth UNIT=<submodule>`` with the buffers that ABC
inserts counted as cells. A worst slack is over all path groups, and in these
small modules it is usually a port path against the 30% budgets.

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
``z_phase`` through the load select of the estimate power into its square. In
the engine ``z_phase`` leaves a flop of the array, so the path has more time
there than the input budget gives it here.

The split leaves out only the parents' own small logic and the wiring between
the copies:

========================= =====================================================================
Unit                      Left out by the split
========================= =====================================================================
cec_ff_array              the control pipeline, the enable copies, the PAM code per phase and
                          the lane count
cec_fb_slicer             the cycle parity and the merge of the two phases' outputs
cec_adapt                 nothing but wiring (its logic is in ``cec_adapt_source`` and
                          ``cec_adapt_exit``)
cec_mon                   the state RAM, valid bits and status reads
cec_ctrl                  the status answer merge and the wiring
========================= =====================================================================

The parents' own logic can be laid out only with the submodules kept as
black boxes, which the stock flow does by laying each submodule out as a hard
macro first. The period tree alone has 1,632 inputs, so each tree would need
a die, pins and power grid of its own, and we have not done it.
``cec_fb_phase`` and ``cec_mon_phase`` are laid out at ``PHASE 0``, and
phase 1 differs only in the constant that its phase bit is compared with.
``cec_mon_phase`` holds ``cec_mon_power`` and ``cec_mon_square``, so its run
covers them. The regressor selects of ``cec_adapt_source`` feed the gradient
sums' first register without a register of their own, so in its layout the
path from the row bus inputs to ``regr_narrow`` and ``regr_wide`` is timed
between an input and an output budget, about 4.17 ns, where inside the unit
it has the period less one input budget.

Admission module
~~~~~~~~~~~~~~~~

``cec_ctrl_admit`` holds nearly all of control's logic and is laid out as its
six blocks, because synthesized flat, as layout takes it, it comes to 109,041
cells at 48 ports:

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
after ``remove_buffers`` and ``repair_design``, and global placement removes
the extra buffers in the same way. They come from the wire-load model of the
flow's ABC script (``buffer -c``, ``upsize -c`` and ``dnsize -c``). The
SG13G2 library picks the model from the area of the logic that ABC has just
mapped, and above 317,520 µm², which the module passes between 32 and 40
ports, it takes the 100k model, whose
wires are about three times heavier than those of the 50k model. ABC then
puts about one buffer on every two sinks of a net. Run without wire loads,
the 48-port module has 53,412 cells and 57,017 rebuffered (57,015 with them),
and after rebuffering both runs have 3.902 ns of slack, so the extra buffers cost
nothing in layout. The stock flow has no switch for ABC's wire loads, so we
keep it and read the rebuffered count.

The six blocks (evaluation, load, tables, ports, entries and the active
configuration copies) are each laid out at the engine's size. Five come to
under 30,000 cells at 48 ports, and the entries block to 41,171, which has no
submodule and was laid out whole (Admission module). The two trees between
them are laid out on their own at ``COUNT 96``.

Layout
------

``make pnr UNIT=<module>`` lays out one module with the stock OpenROAD flow,
and ``make pnr`` lays out the units of ``PNR_UNITS`` one after another. The
target calls ``syn/pnr.sh``, which copies the sources, the RAM wrappers and
the flow settings into ``build/pnr/<module>/`` and runs the flow from
synthesis to the finished layout with ``syn/pnr.mk``. That file includes
``syn/config.mk`` and ``syn/constraint.sdc`` unchanged and adds the layout
settings below. At the end the script times the final netlist with its
extracted parasitics at both corners and counts the signal nets without a
route and the hold delay cells (``pnr_signoff.rpt``). A run uses three threads
unless ``NUM_CORES`` says otherwise. The run record (``run.txt``) holds the
commit that the sources were copied from and whether ``rtl/`` or ``syn/``
differed from it (``clean`` or ``modified``).

``PNR_PARAMS`` gives a module's parameters as name and value pairs, which the
flow passes to synthesis (``VERILOG_TOP_PARAMS``), and ``PNR_TAG`` names the
run, whose folder is then ``build/pnr/<module>.<tag>``. A size that is a
define of ``cec_defs.vh`` rather than a parameter is set by ``PNR_DEFINES``,
which the flow passes to slang. Both settings are written to the run's
``sources.sha1``. The engine is laid out by these runs:

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Command
     - Covers
   * - cec_row_seq, cec_fb_state, cec_coef_store, cec_afe_if, cec_hist_store,
       cec_loops, cec_sched, cec_out_mon
     - ``make pnr UNIT=<unit>`` (``make pnr`` runs the list in ``PNR_UNITS``)
     - the whole unit
   * - cec_ff_array
     - ``make pnr UNIT=cec_ff_sum``
     - 8 summing modules
   * - cec_ff_array
     - ``make pnr UNIT=cec_ff_lane_group PNR_TAG=echo PNR_PARAMS="SAMPLE_W 6
       MULT_W 20 PROD_W 26 DROP 4 LO_W 10 KIND 1"``
     - 6 echo lane groups
   * - cec_ff_array
     - ``make pnr UNIT=cec_ff_lane_group PNR_TAG=equalizer``
     - 2 equalizer lane groups
   * - cec_fb_slicer
     - ``make pnr UNIT=cec_fb_phase``, ``make pnr UNIT=cec_fb_capture``
     - 2 phases, 2 capture bank sets
   * - cec_adapt
     - ``make pnr UNIT=cec_adapt_lane``, ``make pnr UNIT=cec_adapt_exit``,
       ``make pnr UNIT=cec_adapt_source``
     - 8 update lanes, the exit, the source
   * - cec_adapt
     - ``make pnr UNIT=cec_adapt_grad PNR_TAG=narrow PNR_PARAMS="REGR_W 6"``
       and ``PNR_TAG=wide PNR_PARAMS="REGR_W 16"``
     - 6 echo and 2 equalizer gradient sums
   * - cec_mon
     - ``make pnr UNIT=cec_mon_phase``
     - 2 phases
   * - cec_ctrl
     - ``make pnr UNIT=cec_ctrl_admit_eval``, and likewise
       ``cec_ctrl_admit_load``, ``cec_ctrl_admit_tables``,
       ``cec_ctrl_admit_ports``, ``cec_ctrl_admit_entries`` and
       ``cec_ctrl_admit_active``, ``make pnr UNIT=cec_ctrl_apb``
     - the six admission blocks at 48 ports, register access
   * - cec_ctrl
     - ``make pnr UNIT=cec_ctrl_tree PNR_TAG=period PNR_PARAMS="WIDTH 16
       COUNT 96 TAKE_MIN 1"`` and ``PNR_TAG=length PNR_PARAMS="WIDTH 7
       COUNT 96 TAKE_MIN 0"``
     - the period and length trees
   * - cec_ctrl
     - ``make pnr UNIT=cec_ctrl_div PNR_TAG=unit PNR_PARAMS="NUM_W 25 DEN_W
       16 QUO_W 17"``
     - 2 dividers

Some parameters are given although they are the module's defaults, so that
the run names what it lays out. ``COUNT 96`` of the trees is twice the 48
ports.

``make pnr-check`` runs ``scripts/pnr_check.py`` over every folder in
``build/pnr/``, or over the run folders and folders of runs given in
``PNR_RUNS``, so that runs made in several checkouts are read together. For each run it prints the commit, the parameters and defines,
and the figures of the sign-off report, the last violation count of the
detailed router in ``5_2_route.log``, the design area in ``6_report.log``, the
cell count in ``6_report.json``, the hold buffers that clock tree synthesis and
global routing inserted, and the clock arrival at the port reference flop. The
worst setup slack in the flow's own ``6_finish.rpt`` must agree with ours. A
missing file or section, a run record without a commit, a line it cannot
parse, a flow that stopped or was stopped early, an unrouted net, a DRC
violation or a negative setup or hold slack at either corner fails the run,
and the target fails if any run fails. A run whose hold delay cells are more
than a tenth of its cells is flagged for review, which is not a failure.

============================== ===================================================
Setting                        Value
============================== ===================================================
corners                        ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C)
hold margin                    0.2 ns (``HOLD_SLACK_MARGIN``) in every unit
core margin                    20 um, which holds the platform's power ring
die without macros             from the cell area at 40% core utilization
die with macros                fixed per unit in ``syn/pnr.mk`` (see Floorplans)
placement density              0.60
macro halo                     20 um, placement blockage 10 um
placement in macro units       not routability driven
fill cells                     ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only
============================== ===================================================

Decap cells are left out of the fill because two of them side by side are
known to break the Metal1 spacing rule M1.b of the PDK's KLayout DRC deck,
which the router does not check. In the macro units global placement is not
routability driven, because its congestion estimate sees the macro pin rows as
overflow, and in the coefficient store it inflated the cells again and again
for over 2,000 iterations.

Hold repair puts a buffer on nearly every macro data pin, because the macros
need up to 0.34 ns of hold at the fast corner and 0.86 to 0.98 ns at the slow
corner, with the clock arriving later at a macro than at the unit's pins. In a
small macro unit that is more buffers than the 20% of the design that
``repair_timing`` allows, so ``syn/pnr_repair.tcl`` raises the limit to the
whole design for the clock tree and global routing steps.

Floorplans
~~~~~~~~~~

Every signal pin of a macro sits on its lower edge, more than 100 signals and
as many tie-offs along 400 to 800 um. ``syn/pnr_macros.tcl`` therefore places
the macros in two stacks at the left and right core edges, all in the R0
orientation, with a channel below each macro for its own pins, and the logic
between the stacks. Standard cells may sit in the channels, up to 10 um from a
macro, so that the tie cells and buffers of a pin are placed beside it. The
flow's own macro placer put two pin edges into one channel and kept the
channels free of cells, and global routing overflowed there.

====================== ============ ============ ======= =========================================
Unit                   Die (um)     Channel (um) Macros  Reason for the size
====================== ============ ============ ======= =========================================
cec_fb_state           1760 x 1340  100          10
cec_coef_store         1800 x 2860  140          16      the 16 banks send two 192-bit rows to
                                                         the logic in the middle
cec_afe_if             2600 x 960   100          6       its logic took most of a 410 um middle
cec_hist_store         2600 x 960   100          6       its logic filled 74% of a 450 um middle
cec_loops              1900 x 960   100          6
cec_mon_state          1900 x 960   100          6       as the loops unit
cec_ctrl_admit_active  1600 x 1140  100          8       four macros a stack, 239 cells of logic
cec_ctrl_apb           1760 x 1100  100          7       four and three macros a stack
====================== ============ ============ ======= =========================================

Units without macros are sized from their cell area at 40% core utilization.

Power
~~~~~

The power grid (``syn/pnr_pdn.tcl``) is the platform's grid of Metal1 rails,
TopMetal1 and TopMetal2 stripes and a ring in the core margin, with a grid
over every SRAM macro added. The macro pins ``VDD!`` and ``VDDARRAY!`` are
joined to ``VDD`` and ``VSS!`` to ``VSS``. These pins are vertical Metal4
bars, ``VDD!`` over the lower 39 um of the macro and ``VDDARRAY!`` above it,
so horizontal Metal5 stripes every 15 um cross all three and are joined to
the Metal4 bars below them and to the TopMetal1 stripes above them. The grid
is checked for connectivity only (``check_power_grid`` on ``VDD`` and ``VSS``
in the sign-off report). The PDN step warns (PDN-0110) where a Metal5 stripe
only touches the end of a ``VDD!`` bar and no via fits.

Layout results
~~~~~~~~~~~~~~

Every figure was measured by ``make pnr`` and read by ``make pnr-check``. A
run that passes has every net routed, no DRC violation of the detailed router
and no negative slack at either corner, all after extraction of the routed
layout. The cell count is the final instance count without fill cells, with
buffers, tie cells and macros, and the area and utilization are those that
the flow reports for the finished layout (cells and macros over the core).
The delay cells are the hold delay cells of the final layout, where they were
counted. The constraint column names the port timing and hold rules of the
run:

============== ======================================================================
Constraint     Port delays and hold repair
============== ======================================================================
ideal edge     port delays from the ideal edge of ``clk``, hold margin 0.2 ns, 0.5 ns
               in the macro units
fixed 0.5 ns   port delays against ``clk_unit`` at a fixed 0.5 ns source latency, hold
               margin as above (commit 96583dc to before e749164)
unit flop      port delays from the clock at the unit's first flop, hold margin
               0.2 ns and 0.3 ns of hold uncertainty on the macro clock pins for
               repair only (see Constraints, commit a7bb1f9 on)
============== ======================================================================

A unit that has no passing layout has a row with its best figure, and the
sections after the table give the cause. Rows of a unit whose RTL has changed
since its run say so in the result.

.. list-table::
   :header-rows: 1
   :widths: 11 17 8 9 7 9 7 7 7 6 12

   * - Unit
     - Laid out
     - Commit
     - Constraint
     - Cells
     - Area (mm²), util.
     - Setup slow (ns)
     - Hold fast (ns)
     - Hold slow (ns)
     - Delay cells
     - Result
   * - cec_row_seq
     - whole
     - 4fa843a
     - ideal edge
     - 970
     - 0.011, 50%
     - 0.716
     - 0.194
     - 0.390
     -
     - pass
   * - cec_fb_state
     - whole, 10 macros
     - 1b8faf9
     - ideal edge
     - 8,317
     - 1.08, 48%
     - 0.713
     - 0.221
     - 0.377
     -
     - pass
   * - cec_coef_store
     - whole, 16 macros, die 1,800 x 2,860 um
     - a7bb1f9
     - unit flop (0.53, 1.11 ns)
     - 10,809
     - 1.42, 29%
     - 1.035
     - 0.061
     - 0.233
     - 1,347
     - pass, delay cells 12.5% of the cells (see Coefficient store)
   * - cec_afe_if
     - whole, 6 macros, die 2,600 x 960 um
     - 254f7b9
     - unit flop (0.47, 0.99 ns)
     - 20,673
     - 0.91, 39%
     - 1.142
     - 0.159
     - 0.222
     - 381
     - pass
   * - cec_hist_store
     - whole, 6 macros, die 2,600 x 960 um
     - a7bb1f9
     - unit flop (0.54, 1.09 ns)
     - 25,717
     - 1.31, 56%
     - 0.299
     - 0.138
     - 0.308
     - 1,243
     - pass
   * - cec_loops
     - whole, 6 macros, die 1,900 x 960 um
     - b34399f
     - unit flop (0.46, 0.91 ns)
     - 25,364
     - 1.01, 59%
     - 1.581
     - 0.175
     - 0.283
     - 2,453
     - pass
   * - cec_sched
     - whole
     - edba2bc
     - unit flop (0.45, 0.91 ns)
     - 43,177
     - 0.64, 41%
     - 0.074
     - 0.127
     - 0.334
     - 1,829
     - pass
   * - cec_out_mon
     - whole
     - da54bdd
     - ideal edge
     - 21,429
     - 0.38, 45%
     - 1.504
     - 0.197
     - 0.474
     -
     - pass
   * - cec_ff_array
     - ``cec_ff_sum``
     - before bbc9baf
     - ideal edge
     - 4,936
     - 0.059, 43%
     - 1.095
     - 0.191
     -
     -
     - pass
   * - cec_ff_array
     - ``cec_ff_lane_group``, echo
     - da54bdd
     - ideal edge
     - 9,733
     - 0.12, 43%
     - 3.789
     - 0.192
     - 0.469
     -
     - pass
   * - cec_ff_array
     - ``cec_ff_lane_group``, equalizer
     - 2b013ef
     - ideal edge
     - 23,904
     - 0.27, 34%
     - 1.005
     - 0.193
     - 0.468
     -
     - pass
   * - cec_fb_slicer
     - ``cec_fb_phase``
     - 6b3bcf0
     - unit flop (0.36, 0.74 ns)
     - 27,194
     - 0.36, 37%
     - 1.623
     - 0.161
     - 0.354
     - 665
     - pass
   * - cec_fb_slicer
     - ``cec_fb_capture``
     - 6b3bcf0
     - unit flop (0.29, 0.60 ns)
     - 10,817
     - 0.17, 52%
     - 2.298
     - 0.172
     - 0.388
     - 1,317
     - pass, delay cells 12.2% of the cells (see Feedback capture banks)
   * - cec_adapt
     - ``cec_adapt_lane``
     - 2b013ef
     - ideal edge
     - 2,806
     - 0.038, 47%
     - 1.011
     - 0.212
     - 0.443
     -
     - pass
   * - cec_adapt
     - ``cec_adapt_exit``
     - 2b013ef
     - ideal edge
     - 3,563
     - 0.077, 59%
     - 5.114
     - 0.192
     - 0.466
     -
     - pass
   * - cec_adapt
     - ``cec_adapt_grad``, narrow
     - 2b013ef
     - ideal edge
     - 5,522
     - 0.065, 41%
     - 1.857
     - 0.217
     - 0.514
     -
     - pass
   * - cec_adapt
     - ``cec_adapt_grad``, wide
     - 96583dc
     - fixed 0.5 ns
     - 13,389
     - 0.15, 40%
     - 0.595
     - 0.051
     - 0.482
     -
     - pass
   * - cec_adapt
     - ``cec_adapt_source``
     - 6b3bcf0
     - unit flop (0.33, 0.70 ns)
     - 21,420
     - 0.36, 51%
     - 0.039
     - 0.180
     - 0.369
     - 1,512
     - pass
   * - cec_mon
     - ``cec_mon_phase``
     - 6b3bcf0
     - unit flop (0.34, 0.72 ns)
     - 28,117
     - 0.41, 39%
     - 0.431
     - 0.143
     - 0.341
     - 544
     - pass
   * - cec_mon
     - ``cec_mon_state``, 6 macros, die 1,900 x 960 um
     - 3d6f3c2
     - unit flop (0.33, 0.65 ns)
     - 5,393
     - 0.64, 38%
     - 0.042
     - 0.194
     - 0.273
     - 617
     - pass, delay cells 11.4% of the cells (see Monitors' state block)
   * - cec_ctrl
     - ``cec_ctrl_apb``, 7 macros, die 1,760 x 1,100 um
     - 6b3bcf0
     - unit flop (0.39, 0.80 ns)
     - 10,182
     - 0.81, 45%
     - -0.162
     - 0.183
     - 0.442
     - 437
     - miss (setup, see Monitors and control's register access)
   * - cec_ctrl
     - ``cec_ctrl_tree``, length
     - 2b013ef
     - ideal edge
     - 6,616
     - 0.074, 48%
     - 2.638
     - 0.201
     - 0.389
     -
     - pass
   * - cec_ctrl
     - ``cec_ctrl_tree``, period
     - 96583dc
     - fixed 0.5 ns
     - 17,044
     - 0.19, 40%
     - 1.525
     - 0.081
     - 0.543
     -
     - pass
   * - cec_ctrl
     - ``cec_ctrl_div``, unit widths
     - 96583dc
     - fixed 0.5 ns
     - 951
     - 0.013, 50%
     - 5.335
     - 0.196
     - 0.391
     -
     - pass
   * - cec_ctrl
     - ``cec_ctrl_admit_entries``, 48 ports
     - 1b1bb5e
     - unit flop (0.48, 0.97 ns)
     - 45,376
     - 0.69, 43%
     - -0.026
     - 0.150
     - 0.467
     - 2,332
     - misses setup (see Admission module)
   * - cec_ctrl
     - ``cec_ctrl_admit_tables``, 48 ports
     - 6b3bcf0
     - unit flop (0.33, 0.72 ns)
     - 15,890
     - 0.34, 45%
     - 1.746
     - 0.140
     - 0.423
     - 56
     - pass
   * - cec_ctrl
     - ``cec_ctrl_admit_load``, 48 ports
     - 84c6ee5
     - unit flop (0.20, 0.45 ns)
     - 4,838
     - 0.066, 44%
     - 3.114
     - 0.178
     - 0.438
     - 83
     - pass
   * - cec_ctrl
     - ``cec_ctrl_admit_eval``, 48 ports
     - 6b3bcf0
     - unit flop (0.19, 0.41 ns)
     - 3,569
     - 0.053, 55%
     - 1.853
     - 0.181
     - 0.372
     - 303
     - pass
   * - cec_ctrl
     - ``cec_ctrl_admit_active``, 48 ports, 8 macros, die 1,600 x 1,140 um
     - 6b3bcf0
     - unit flop (0.48, 0.83 ns)
     - 4,209
     - 0.82, 48%
     - 2.738
     - 0.239
     - 0.443
     - 840
     - pass, delay cells 20% of the cells (see Admission module)
   * - cec_ctrl
     - ``cec_ctrl_admit_ports``, 48 ports
     - 6b3bcf0
     - unit flop (0.21, 0.46 ns)
     - 4,174
     - 0.062, 51%
     - 2.497
     - 0.192
     - 0.340
     - 328
     - pass

The parameters of each run are those of the command table above. The
sources of every passing run are those of the current RTL except where the
result says otherwise, and ``cec_ff_sum`` differs from them only in
formatting. Several passing runs have less fast-corner hold slack than the
0.2 ns that hold repair aims at, which is positive and passes. The runs under
the ideal edge and fixed 0.5 ns constraints are of modules whose RTL the
release left as it was, and they were not repeated. Their run folders are not
kept with the release's runs, so ``make pnr-check`` over the release's runs
does not read them, and they report no delay cells. The fast-corner setup
slack, which ``make pnr-check`` also prints, never came near zero.

Coefficient store
^^^^^^^^^^^^^^^^^

The store passes on a die of 1,800 x 2,860 um with 140 um channels below its
16 banks. The earlier die of 1,300 x 2,500 um with 100 um channels did not
route globally, with the bank rows of both stacks crossing a 390 um middle.
Hold repair adds 1,347 delay cells (all ``sg13g2_dlygate4sd3_1``) to the
store's 9,462 other cells, more than a tenth of them, so we traced them on
the final layout of the run in the results table (``make pnr
UNIT=cec_coef_store``, commit a7bb1f9). The layout was timed in OpenROAD with
its extracted parasitics and without the hold uncertainty of the macro clock
pins, as at sign-off. Each delay cell is counted at the endpoint of the worst
hold path through it. The slack without padding was measured on the same
layout with every delay cell cut out of its net, and the start of that path
decides the row of a register endpoint. The banks have 576 timed input pins
(24 data bits, 9 address bits and 3 enables each), because the bit mask and
the upper 8 data bits are tied off.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 12 19 19

   * - Endpoint
     - Timed pins
     - Delay cells
     - Failing without delay cells
     - Worst slack without delay cells, fast / slow (ns)
     - Worst slack of the padded pins at sign-off, fast / slow (ns)
   * - bank data (``A_DIN``)
     - 384
     - 661
     - 126
     - -0.166 / -0.428
     - 0.310 / 0.620
   * - bank address (``A_ADDR``)
     - 144
     - 63
     - 2
     - -0.277 / -0.348
     - 0.434 / 1.392
   * - bank enables (``A_MEN``, ``A_WEN``, ``A_REN``)
     - 48
     - 28
     - 2
     - -0.043 / 0.019
     - 0.350 / 1.107
   * - registers fed by input ports
     - 319
     - 397
     - 0
     - 0.106 / 0.199
     - 0.201 / 0.484
   * - registers fed by registers
     - 388
     - 160
     - 0
     - 0.110 / 0.277
     - 0.205 / 0.498
   * - output ports
     - 290
     - 38
     - 0
     - 0.019 / 0.232
     - 0.301 / 0.839

Only the bank pins need the cells. 130 of them fail hold without padding, by
up to 0.43 ns at the slow corner (``A_DIN[6]`` of bank 11, from
``wb_words_reg[78]``), and one cell on each of them would bring all to zero
except one address pin, which needs two. The cause is the macros' own hold
time. On that pin it is 0.88 ns at the slow corner, against 0.48 ns of
clock-to-output and bank steering from the register, and the clock reaches the
bank only 0.02 ns after the register. The clock tree is balanced, with the
clock at 0.46 to 0.61 ns at every macro and flop at the fast corner, so the
lag of the macro clock adds little. The other 620 or so cells at bank pins
meet the repair target of 0.5 ns there, which is the flow's margin plus the
uncertainty of the macro clock pins. Extraction took at least 0.19 ns of that
target in this unit, because the padded bank pin with least slack at sign-off
(0.31 ns) had at least 0.5 ns on the global-route estimate that repair worked
on.

The 595 cells at registers and output ports are margin only. Every one of
those paths meets hold at sign-off without them, by at least 0.11 ns at a
register and 0.02 ns at an output. Most sit between an input port and the
register that takes it (``wb_words_reg``, ``meta1_reg``, ``pool_wdata_reg``
and ``wb_addr_reg``), where the minimum input delay of 0.1 ns after the
reference flop's clock leaves 0.1 to 0.2 ns of hold. Most of the rest are in
the shift stages ``meta1_reg`` to ``meta3_reg``. No input port reaches a bank
pin except through a register. Repair uses only the one delay cell, which adds
0.26 ns at the fast corner and 0.62 ns at the slow corner, so a path 0.05 to
0.1 ns short of the 0.2 ns margin ends at 0.3 to 0.7 ns at the fast corner.
The worst hold slack at the fast corner (0.061 ns) is on the output
``row_fb_idx[11]``, which ``meta3_reg`` drives without padding, and repair saw
it above the margin on the global-route estimate.

History store
^^^^^^^^^^^^^

The store passes on a die of 2,600 x 960 um. On the earlier die of 2,100 x
960 um its logic filled 74% of the 450 um middle between the macro stacks, and
the worst path then ran from the receive line macro's read data through a weak
cell driving 0.35 pF into the window register ``win_rx``. The window is now
cut so that the macro output passes one cut multiplexer and two gates (see
Timing fixes). The worst setup path (+0.299 ns at the slow corner) still runs
from a line macro into the window. The unit addresses its line macros at cycle
0 from ``slot_valid`` and a 48-way select on the descriptor's port.

AFE interface
^^^^^^^^^^^^^

The interface passes on a die of 2,600 x 960 um. On the earlier die of 1,900 x
960 um its logic took most of the 410 um middle between the macro stacks,
global routing needed extra iterations to clear its overflow, and detailed
routing detoured enough nets that the extracted layout missed setup at the
slow corner by 1.581 ns. That path ran from ``tdm_rx_reg`` into
``part_mid_reg`` through size-1 cells driving up to 0.17 pF, where global
routing had estimated -0.024 ns. Hold repair adds 381 delay cells, 1.8% of the
cells. The interface drives its block buffer macro from registers only (see
Timing fixes), but ``bb_rd_data`` still leaves straight from the macro.

Scheduler
^^^^^^^^^

The scheduler passes whole with the pull of waiting blocks (edba2bc), at 41%
utilization on a die of 1,287 x 1,287 um, in 208 minutes of the flow while a
second layout shared the machine. At 43,177 cells it is above the 40,000 at
which we otherwise lay out submodules, but the whole run finished. Hold repair
adds 1,829 delay cells, 4.2% of its cells. The worst setup path (0.074 ns at
the slow corner) is still the deadline cap's, from the input ``rdy_port``
through the 48-way select of the head deadlines and the subtraction into
``rdy1_head_lead_reg``. Its slack fell from 0.604 ns because the die grew by
70 um a side and the port's fanout reaches further. The next paths end in the
queue entries at 0.41 ns. The worst hold path at the fast corner (0.127 ns)
runs from ``desc_cfg_reg`` to the output ``slot_desc``, below the flow's
0.2 ns margin. The run of the cap alone (b208d29, 38,587 cells) had 0.604 ns
of setup slack, and the run before the cap (b634ff8, 35,785 cells) 1.121 ns,
on the path from ``per_rd_data`` into a queue entry.

Feedback capture banks
^^^^^^^^^^^^^^^^^^^^^^

``cec_fb_capture`` passes with 2.298 ns of setup slack at the slow corner and
0.172 ns and 0.388 ns of hold slack at the fast and slow corners (``make pnr
UNIT=cec_fb_capture``, commit 6b3bcf0, 10,817 cells). Hold repair adds 1,317
delay cells (all ``sg13g2_dlygate4sd3_1``, 1,305 after clock tree synthesis
and 12 after global routing), 12.2% of the cells, so we traced them as in the
coefficient store. The final layout was timed in OpenROAD with its extracted
parasitics, as at sign-off, and again with every delay cell cut out of its
net. Each cell is counted on the worst hold path through it, and the start and
end of that path decide its row. The timing without cells gives the former
loads of a cell no wire, so it errs on the low side for hold.

.. list-table::
   :header-rows: 1
   :widths: 20 24 9 13 17 17

   * - Endpoint
     - Start
     - Delay cells
     - Below 0.2 ns without delay cells
     - Worst slack without delay cells, fast / slow (ns)
     - Worst slack of the padded endpoints at sign-off, fast / slow (ns)
   * - registers fed by input ports
     - ``z_values``
     - 1
     - 0 of 1,259
     - 0.212 / 0.388
     - 0.206 / 0.499
   * - registers fed by registers
     - ``bank_old_reg`` (183 cells), ``bank_info_reg``, ``bank_fill_reg``
     - 186
     - 191 of 1,259
     - 0.183 / 0.434
     - 0.272 / 0.546
   * - output ``bank_taps``
     - ``bank_taps_reg``
     - 573
     - 287 of 288
     - 0.055 / 0.371
     - 0.176 / 0.564
   * - output ``bank_z``
     - ``bank_z_reg``
     - 373
     - 191 of 192
     - 0.048 / 0.360
     - 0.174 / 0.559
   * - other outputs
     - ``bank_old_reg``, ``bank_gain_reg``, ``bank_info_reg``,
       ``bank_zsat_reg``, ``bank_ready_reg``, ``mark_exit_reg``
     - 184
     - 140 of 140
     - 0.052 / 0.373
     - 0.204 / 0.640

No delay cell is needed to pass sign-off. With all of them cut out, the worst
hold slack is still 0.048 ns at the fast corner (output ``bank_z[116]``) and
0.360 ns at the slow corner, so every cell only lifts a path to the 0.2 ns
repair margin. Most of them sit on the bank outputs. An output leaves a bank
register through the run bank multiplexer and the output buffer, and the
minimum output delay of -0.1 ns requires it to change no earlier than 0.1 ns
after the clock reaches the reference flop (``bank_fill_reg[0]``, 0.293 ns at
the fast corner). At ``bank_z[116]`` the register is clocked at 0.228 ns, and
clock-to-output (0.117 ns), the multiplexer (0.058 ns) and the buffer (0.038
ns) bring the data to the port only 0.148 ns after the reference clock. The
worst hold slack at sign-off (0.172 ns) is on ``bank_z[121]``, which repair
left without a cell. One cell after the multiplexer (0.25 ns at the fast
corner) would lift every output above the margin, but at 512 ports repair put
a second one on the output of one bank's register. The cells at registers fed
by registers sit on the enable loop of ``bank_old_reg``, whose output returns
through its enable logic to its own input with 0.18 to 0.2 ns of hold slack.

The input ports need no padding in this run. The worst hold path from an input
port keeps 0.212 ns at the fast corner without any cell. It runs from
``z_values[76]`` through the input buffer (0.041 ns) and the enable multiplexer
(0.067 ns) into ``bank_z_reg[268]``, which is clocked only 0.017 ns after the
reference flop and has a hold time of -0.020 ns. The clock reaches every flop
between 0.226 ns and 0.311 ns at the fast corner, so no capture register is
clocked much later than the reference. The one cell on an input path, before
the input buffer of ``z_values[53]``, is not needed either, since that path
keeps 0.229 ns without it.

``cec_fb_phase``, the other submodule of the feedback unit, passes at 37%
utilization with 1.623 ns of setup slack, and hold repair adds 665 delay cells,
2.4% of its cells.

Monitors and control's register access
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``cec_mon_phase`` passes at 39% utilization with 0.431 ns of setup slack, and
hold repair adds 544 delay cells, 1.9% of its cells. The monitors' own logic is
the module ``cec_mon_state``, laid out on its own (see Monitors' state block).

``cec_ctrl_apb`` misses setup at the slow corner by 0.162 ns on its die of
1,760 x 1,100 um, after 126 minutes, most of them in detailed routing, which
took many passes to clear its last violations. The worst path runs from the
input ``s_apb_paddr[9]``, at its maximum input delay of 0.3 of the period,
through the address decode to ``shadow_write`` and on to the enable pin
``A_MEN`` of a shadow configuration macro. That net carries a hold delay cell
(0.64 ns at the slow corner), because the input drives the macro pin without a
register and the macro needs its hold, and then a size-1 buffer driving
0.16 pF (0.86 ns) to the far macro column. ``s_apb_paddr`` and
``shadow_rd_port`` drive the macros' address and enable pins without a
register in the same way. Registering the shadow RAM's write request, at the
cost of a cycle of APB write latency, would take both the hold cell and the
input delay off that path. This is the module's first layout.

Monitors' state block
^^^^^^^^^^^^^^^^^^^^^

``cec_mon_state`` (1,619 cells and the six state RAM macros in ``make synth``)
holds the monitors' state RAM, its valid bits, the slot contexts that read it,
the select of the block-end write and the status reads. It passes on a die of
1,900 x 960 um at 38% utilization, with 0.042 ns of setup slack at the slow
corner and 0.194 ns and 0.273 ns of hold slack at the fast and slow corners
(``make pnr UNIT=cec_mon_state``, commit 3d6f3c2, whose RTL the release
shares). Hold repair adds 617 delay cells (all ``sg13g2_dlygate4sd3_1``, 595
after clock tree synthesis and 22 after global routing), 11.4% of its 5,393
cells, so ``make pnr-check`` flags it and we traced them as in the feedback
capture banks. The final layout was loaded in OpenROAD with ``load_design`` on
``6_final.odb`` and ``6_final.sdc`` and ``read_spef`` on ``6_final.spef``, and
the hold uncertainty of the macro clock pins was set to zero, which gives the
sign-off slacks again. ``find_timing_paths -path_delay min``, once with
``-scenes fast`` and once with ``-scenes slow``, then gave the worst hold path
through every delay cell and to every endpoint. The endpoints were timed again
after every delay cell had been cut out in the database, with its loads moved
to its input net and the cell deleted. A cell is counted in the row of the
pins that it reaches in the netlist, where a macro pin comes before an output
and an output before a register. The macros' write port has 205 timed pins (163 data bits, and 6
address bits and the enable of each macro), because the upper 29 data bits of
the last macro, the bit mask and the upper two address bits are tied off.

.. list-table::
   :header-rows: 1
   :widths: 20 24 9 13 17 17

   * - Endpoint
     - Start
     - Delay cells
     - Failing without delay cells
     - Worst slack without delay cells, fast / slow (ns)
     - Worst slack of the padded endpoints at sign-off, fast / slow (ns)
   * - write data (``A_DIN``)
     - ``phase_wr_state`` through the phase multiplexer
     - 497
     - 60 of 163
     - -0.141 / -0.589
     - 0.415 / 0.738
   * - write address and enable (``A_ADDR``, ``A_MEN``)
     - ``phase_wr_port``, ``phase_wr_valid``
     - 12
     - 0 of 42
     - 0.087 / 0.070
     - 0.521 / 1.114
   * - read address and enable (``B_ADDR``, ``B_MEN``)
     - ``read_port_reg``, ``read_en_reg``
     - 13
     - 6 of 42
     - -0.049 / -0.134
     - 0.455 / 1.077
   * - output ports
     - ``stat_rd_data`` (32 cells), ``issue_mon_reg`` (30), the other slot
       context registers and ``stat_rd_ack``
     - 74
     - 0 of 289
     - 0.041 / 0.219
     - 0.291 / 0.800
   * - registers
     - ``stat_bypass_value_reg`` (14 cells), ``slot_desc`` (5),
       ``stat_read_reg``, ``stat_answer_reg``
     - 21
     - 0 of 176
     - 0.182 / 0.328
     - 0.444 / 0.977

The write data pins need the cells, and the cause is in the RTL. The block-end
write reaches the state RAM from the input ports without a register:
``phase_wr_state`` passes an input buffer and the phase multiplexer
(``wr_state``) and goes straight to ``A_DIN``, and ``phase_wr_port`` and
``phase_wr_valid`` drive the write address and enable in the same way. This is
the case of the admission block of active copies. Take ``A_DIN[15]`` of the
first macro at the slow corner, on the layout without delay cells. The data
from ``phase_wr_state[15]`` reaches the pin 0.32 ns after the clock at the
reference flop (0.1 ns of minimum input delay, 0.07 ns in the input buffer and
0.15 ns in the multiplexer). The macro is clocked 0.115 ns before that flop and
needs the data held for 1.02 ns, so the pin misses hold by 0.58 ns. It would
pass only with a minimum input delay of about 0.7 ns, far more than a
neighbouring flop gives, so the port budget is not the cause. Nor is the macro
clock. It reaches the macros 0.24 to 0.28 ns after the edge at the fast corner
and 0.47 to 0.54 ns after it at the slow corner, 0.05 to 0.18 ns before the
reference flop (0.331 and 0.648 ns), which helps these paths. Registering the
block-end write would take the input ports off the macro pins and leave the
macros' hold to a register's clock-to-output and wiring, as in the coefficient
store, at the cost of a cycle of write latency that the check of a read meeting
the write and the status bypass would have to follow.

About 60 of the cells are needed at the write data. On each failing data pin,
the one cell that repair put after the multiplexer (about 0.6 ns at the slow
corner) would alone bring the pin to zero or above at both corners. Repair put
497 on the write data, two to five on the way to each of 152 pins, for two
reasons. Each input port starts its own hold path, so both inputs of the phase
multiplexer were padded. Of the 497 cells, 206 sit between a port and its input
buffer and 121 between the buffer and the multiplexer, and only 170 after the
multiplexer. Repair also aims 0.5 ns above the hold time at a macro pin (the
flow's margin and the 0.3 ns hold uncertainty of the macro clock pins), so 91
padded pins would pass without any cell, and at sign-off every padded pin keeps
at least 0.415 ns at the fast corner.

The cut gives the former loads of a cell no wire, so it errs on the low side
for hold. A second estimate, the sign-off slack of each pin less the delay of
the cells on its path, keeps those wires. It finds 70 data pins failing, 59 of
them among the 60 above, by up to 0.494 ns at the slow corner. It leaves the
read address pins 0.029 ns and 0.061 ns at the fast and slow corners, because
there the cell drove the wire from ``read_port_reg`` into the buffer tree to
all six macros, so the 13 cells at the read port may be needed in part. The
cells at the write address and enable, the outputs and the registers are margin
only. The outputs leave the slot context and status registers, and the minimum
output delay of -0.1 ns leaves them 0.04 to 0.2 ns of hold, as in the feedback
capture banks. The worst hold path at sign-off at the fast corner (0.194 ns)
runs from ``slot_desc[169]`` into ``issue_mon_reg``, and at the slow corner
(0.273 ns) from ``phase_wr_state[227]`` to a data pin of the third macro, both
without a delay cell.

Admission module
^^^^^^^^^^^^^^^^

``cec_ctrl_admit`` is laid out as its six blocks at 48 ports, each on the
release RTL. The tables, load, ports and evaluation blocks pass with at least
1.746 ns of setup slack and add 56 to 1,455 delay cells, at most 8.5% of their
cells.

``cec_ctrl_admit_entries`` misses setup at the slow corner by 0.026 ns in its
third layout at the period read (commit 1b1bb5e, 45,376 cells, 43% on a die of
1,312 x 1,312 um, 116 minutes of the flow). At 41,171 cells as synthesized it
is above the 40,000 at which we otherwise lay out submodules, but the whole run
finished, and the block has no submodule. The worst path runs from the input
``per_rd_port``, at its maximum input delay of 0.3 of the period, through the
decode of the port and generation and the 96-way select of the charged PERIODs
into ``per_rd_reg``. Its one-hot selects drive long wires from single-strength
cells (0.13 to 0.16 pF, slews up to 1.6 ns), which the repair after global
routing did not see. The next endpoints are the charged registers themselves,
at 0.04 ns. Their worst path at clock-tree synthesis ran from ``cand_period``
through the compare with the port's other entry, and the paths behind the
signed-off endpoints were not listed.

The three layouts at the period read were these. Each holds the same function,
proved equal to the first by a Yosys equivalence check of the module.

.. list-table::
   :header-rows: 1

   * - Commit
     - Period read
     - Cells
     - Setup slow (ns)
     - Worst path
   * - 84c6ee5
     - two 96-way selects (own and other entry), a 16-bit compare and a
       multiplexer after ``per_rd_port``
     - 33,915
     - -0.398
     - ``per_rd_port`` into ``per_rd_reg``
   * - a609289
     - each entry's charged PERIOD formed beside it, one 96-way select
     - 35,324
     - -0.214
     - ``per_rd_port`` into ``per_rd_reg``, on weak cells driving long wires
   * - 1b1bb5e
     - each entry's charged PERIOD in a register of its own, formed from the
       entries' next state, with the compares made for every possible fill
     - 45,376
     - -0.026
     - ``per_rd_port`` into ``per_rd_reg``

The first layout of the block, with one select and no compare (6b3bcf0, 27,221
cells), had 1.517 ns. Between the second and third layouts the pick of the
evaluated port's current entry also moved off ``eval_port``, which had come
within 0.01 ns at clock-tree synthesis. A period read that passes would need the
select split over two cycles, which changes the read's latency and the
scheduler with it.

``cec_ctrl_admit_active`` passes on its 1,600 x 1,140 um die, but hold repair
adds 840 delay cells, 20% of its 4,209 cells, because its own logic is small.
We counted them on the final netlist by the start of each delay chain. 507 sit
between the input ports and the macros' write and read pins (443 on
``cand_reg``, the rest on ``new_entry``, ``slot_len``, ``rows``,
``cfg_rd_port``, ``cfg_rd_gen`` and ``finish_config``). Those ports drive the
macro pins without a register, so the macros' hold of up to 0.98 ns at the slow
corner, with the repair margin of the macro clock pins, is met by the delay
cells alone, and before layout these paths had -1.24 ns of hold slack. The other
333 sit between ``cfg_rd_reg`` and the output ``cfg_rd_data``, where, as in
the feedback capture banks, a register output reaches the port less than the
0.2 ns margin after the reference clock. We did not time the layout with the
cells cut out, so how many of the 333 are needed is not known.

Adaptation source module
^^^^^^^^^^^^^^^^^^^^^^^^

``cec_adapt_source`` passes at 51% utilization with 0.039 ns of setup slack at
the slow corner and 0.180 ns and 0.369 ns of hold slack, and hold repair adds
1,512 delay cells, 7.1% of its cells. The output ``old_words``, driven straight
from a flop of the word pipeline through the output buffer, now meets hold,
because its minimum output delay counts from the clock at the unit's own
flops. Setup has little room, and we have not traced its worst path.

Loops unit
^^^^^^^^^^

The loops unit passes with the RX_LEVEL field in its state, at 59%
utilization of its 1,900 x 960 um die. Hold repair adds 2,453 delay cells,
9.7% of the cells, against 7,150 under the 0.5 ns margin that the macro units
used to have on every path. The worst hold path at the fast corner (0.175 ns)
lies below the flow's 0.2 ns margin.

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
``build/netlist``. The whole engine's netlist does not build in Verilator
within 12 GB (``make netlist-engine``), so the smoke test runs unit by unit.
For each of the thirteen units, ``scripts/netlist_unit.py`` cuts the unit's
modules out of the whole-engine netlist and gives the unit's module its RTL
name, and the testbench is built on the RTL top (with the synthesis RAM
wrappers) with that unit in gates. Every gate-level run thus checks a netlist
that the whole-engine target made and timed. The unit's own bound checker is
left out, because it looks at nets that the netlist no longer has, and the
other checkers stay in. Registers and macro words start random, as in the RTL
tests. The target prints one line per unit and fails if any unit fails, and
one unit runs alone by its own target, such as ``make netlist-unit-adapt``.

``make netlist-smoke NETLIST_JOBS=2`` builds and runs two units at a time,
largest first, and ``NETLIST_BUILD_JOBS`` (3 by default) sets the compile jobs
of each build. The largest build (``cec_ff_array``) peaked at 4.7 GB, so two
at a time need about 10 GB, and the flattened netlist takes 5.5 GB in Yosys.
The unit builds have no coverage counters and feed no ``make coverage``.

``make netlist-xcheck`` simulates the same netlist in Icarus with the PDK's
own cell models (``-gno-specify``), so every flop and macro word starts at X.
The testbench ``dv/netlist/cec_netlist_xcheck_tb.v`` holds ``rst`` for one
rising edge of ``clk``, which the interface document's Reset section specifies
as enough, and then checks ``m_axis_tvalid``, ``s_apb_pready``,
``s_apb_pslverr``, ``m_cmd_valid`` and ``irq`` in the middle of every cycle
from the first cycle after reset to cycle 700. These are every valid, ready and
error output of the engine. Any value other than 0 or 1 fails the run, which
prints the signal and the cycle. Meanwhile the TDM frame marker runs, the sink
is ready three cycles in four, and the testbench reads ID and STATUS, writes
IRQ_ENABLE, makes a misaligned read that must return PSLVERR and reads pool
word 0. That read waits for the 384-cycle pool clear and must return zero,
and STATUS.READY must then be set. ``+reset_cycles=N`` holds reset longer.
``make netlist-xcheck-fault`` runs the same check on a copy with a deliberate
test bug (Verification, Gate-level runs), which must fail it.

Both runs below were made on the netlist of commit 361ef20 (see Synthesis
results), whose ``rtl/`` is that of the release. Every unit's netlist ran the
same 9,605 checks as the RTL.

================================ ==============================================
Run                              Result
================================ ==============================================
``make netlist-xcheck``          passes, 701 cycles with every control output
                                 known, pool read done at cycle 389
``make netlist-xcheck-fault``    passes: the check fails with 701 unknown
                                 values in 701 cycles, ``m_axis_tvalid`` X
                                 from the first cycle after reset
``make netlist-smoke``           every one of the 13 units passes, 9,605 checks
                                 and 157,414 cycles each
================================ ==============================================

Known limits
------------

* Not every unit has a passing layout (Layout results), and no passing run has
  been repeated under the unit latency constraint.
* The parents' own logic of the units laid out by submodules is not laid out.
* No KLayout DRC or LVS has been run on the layouts, so the DRC figures are
  those of the detailed router. The power grid was checked for connectivity
  only, and no IR drop analysis was run.
* The timing before layout has an ideal clock and no wire load, and
  rebuffering before placement is an estimate, which on long nets builds
  buffer chains that placement will shorten.
* The fast-corner Liberty files of the macros are characterized at -55 C and
  those of the standard cells at -40 C. The PDK has no macro view at -40 C.
* ABC maps against the typical library, which is the flow default, and the
  netlist is then timed at the slow corner.
* The gate-level runs have no delays, the macro models have no access or
  setup times, and only the smoke test and the reset check run on the
  netlist.
