# Timing repair of the layout flow: the port clock's latency and the repair limit

# clk_unit stands for the neighbouring units' flops, which the engine's one
# balanced tree clocks like the unit's own. Once the unit's clock is
# propagated, its source latency is set to the median clock arrival at the
# unit's flip-flops: early from the fast corner, late from the slow corner.
# The SRAM macros are left out, since a neighbour launches from flops.
# Each setting is logged to clk_unit_latency.txt in the run's reports.
proc set_unit_clock_latency {} {
  if {![get_property [get_clocks clk] is_propagated]} {
    return
  }
  set early {}
  set late {}
  foreach pin [all_registers -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match sg13g2_* [get_property $cell ref_name]]} {
      continue
    }
    lappend early [get_property $pin arrival_min_rise]
    lappend late [get_property $pin arrival_max_rise]
  }
  if {[llength $early] == 0} {
    error "set_unit_clock_latency: no flip-flop clock pins"
  }
  set flops [llength $early]
  set middle [expr {$flops / 2}]
  set early [lindex [lsort -real $early] $middle]
  set late [lindex [lsort -real $late] $middle]
  set_clock_latency -source -early $early [get_clocks clk_unit]
  set_clock_latency -source -late $late [get_clocks clk_unit]
  set log [open $::env(REPORTS_DIR)/clk_unit_latency.txt a]
  puts $log [format "clk_unit latency early %.3f late %.3f flops %d" $early $late $flops]
  close $log
}

# Hold repair needs a buffer on nearly every macro data pin, and in a unit of
# a thousand cells that is more than the 20% of the design that repair_timing
# allows by default, so the limit is raised to the whole design.
if { [info commands repair_timing_default] eq "" } {
  rename repair_timing repair_timing_default
  proc repair_timing { args } {
    set_unit_clock_latency
    repair_timing_default -max_buffer_percent 100 {*}$args
  }
}
