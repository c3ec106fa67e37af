# Crocus-EC core clock and port budgets

set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbouring units' flops are clocked by the same tree, which reaches
# them some time after the clock source. clk_unit is that clock: a virtual
# clock in phase with clk and late by about the clock latency at the end of the
# loops unit's worst hold path. Source latency is kept when the flow propagates
# clocks.
set unit_clock_latency 0.5
create_clock -name clk_unit -period $clk_period
set_clock_latency -source $unit_clock_latency [get_clocks clk_unit]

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
