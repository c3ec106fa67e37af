# Crocus-EC core clock and port budgets

set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The neighbouring unit launches from its own flop, so its clock-to-out and wiring get 30% of the period
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $data_inputs

# The fastest neighbour is a flop driving the pin directly, about 0.1 ns after the edge
set_input_delay -min 0.1 -clock clk $data_inputs

# The receiving unit needs 30% of the period for its own logic before its flop
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk $data_outputs

# The receiving flop holds its input for 0.1 ns after the edge
set_output_delay -min -0.1 -clock clk $data_outputs
