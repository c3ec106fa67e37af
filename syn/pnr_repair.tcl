# Timing repair limit for the small macro units

# Hold repair needs a buffer on nearly every macro data pin, and in a unit of
# a thousand cells that is more than the 20% of the design that repair_timing
# allows by default, so the limit is raised to the whole design.
if { [info commands repair_timing_default] eq "" } {
  rename repair_timing repair_timing_default
  proc repair_timing { args } {
    repair_timing_default -max_buffer_percent 100 {*}$args
  }
}
