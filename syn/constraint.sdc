# Crocus-EC core clock and port budgets

set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbouring units' flops hang on the same balanced clock tree as the
# unit's own, so their data leaves when the tree reaches them. clk_unit is
# that clock: a virtual clock in phase with clk. Before clock tree synthesis
# both clocks are ideal and clk_unit has no latency. After it, the layout
# flow (syn/pnr_repair.tcl) gives clk_unit a source latency equal to the
# unit's own clock insertion delay, early at the fast corner and late at the
# slow corner, and the written constraint of each later step keeps it.
create_clock -name clk_unit -period $clk_period

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The neighbouring unit launches from its own flop, so its clock-to-out and wiring get 30% of the period
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_unit $data_inputs

# The fastest neighbour is a flop driving the pin directly, about 0.1 ns after its clock
set_input_delay -min 0.1 -clock clk_unit $data_inputs

# The receiving unit needs 30% of the period for its own logic before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_unit $data_outputs

# The receiving flop holds its input for 0.1 ns after its clock
set_output_delay -min -0.1 -clock clk_unit $data_outputs

# Timing exception: hold uncertainty on the SRAM macros' clock pins only.
# The macros' data pins need up to 0.98 ns of hold at the slow corner, and
# the extracted layout of the feedback state unit lost 0.33 ns of hold slack
# on those pins against the global-route estimate that hold repair works on.
# The 0.3 ns here covers that loss at the macro pins alone, so that the flow's
# 0.2 ns hold margin stays the margin of every path between standard cells.
set macro_clock_pins [get_pins -quiet -hierarchical {*/A_CLK */B_CLK}]
if {[llength $macro_clock_pins] > 0} {
  set_clock_uncertainty -hold 0.3 $macro_clock_pins
}
