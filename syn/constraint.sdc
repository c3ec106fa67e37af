# Crocus-EC core clock and port budgets

set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# Port reference
# The neighbouring units' flops hang on the same balanced clock tree as the
# unit's own, so their data leaves, and must be held, when that tree reaches
# them. The port delays are therefore counted from the clock's arrival at one
# of the unit's own flip-flops, the first in name order, at each corner. Before
# clock tree synthesis the clock is ideal and that arrival is the clock edge.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match sg13g2_* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [list [get_full_name $pin] $pin]
  }
}
set port_reference [lindex [lsort -index 0 $flop_clock_pins] 0 1]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The neighbouring unit launches from its own flop, so its clock-to-out and wiring get 30% of the period
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk -reference_pin $port_reference $data_inputs

# The fastest neighbour is a flop driving the pin directly, about 0.1 ns after its clock
set_input_delay -min 0.1 -clock clk -reference_pin $port_reference $data_inputs

# The receiving unit needs 30% of the period for its own logic before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk -reference_pin $port_reference $data_outputs

# The receiving flop holds its input for 0.1 ns after its clock
set_output_delay -min -0.1 -clock clk -reference_pin $port_reference $data_outputs

# Repair margin on the SRAM macros' clock pins
# The macros' data pins need up to 0.98 ns of hold at the slow corner, and
# the extracted layout of the feedback state unit lost 0.33 ns of hold slack
# on those pins against the global-route estimate that hold repair works on.
# A hold uncertainty of 0.3 ns on the macro clock pins alone makes repair aim
# that much higher there, while the flow's 0.2 ns hold margin stays the margin
# of every other path. Sign-off times the extracted layout without it.
set macro_clock_pins [get_pins -quiet -hierarchical {*/A_CLK */B_CLK}]
if {[llength $macro_clock_pins] > 0} {
  set_clock_uncertainty -hold 0.3 $macro_clock_pins
}
