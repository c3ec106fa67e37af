# SRAM macro placement in two columns at the left and right core edges

# Every macro keeps its pins on its lower edge (R0), and a channel below it
# takes only its own pins. When two pin edges faced one channel, as the
# automatic placer arranges them, global routing overflowed there.
set channel [expr {double($::env(MACRO_CHANNEL))}]
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set half [expr { ([llength $macros] + 1) / 2 }]

set index 0
set y_left [expr { $core_ly + $channel }]
set y_right $y_left
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  if { $index < $half } {
    set x [expr { $core_lx + $halo_x }]
    set y $y_left
    set y_left [expr { $y_left + $height + $channel }]
  } else {
    set x [expr { $core_ux - $halo_x - $width }]
    set y $y_right
    set y_right [expr { $y_right + $height + $channel }]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
