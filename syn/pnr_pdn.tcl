# Crocus-EC power grid: the platform grid plus straps over the SRAM macros

# Global connections
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}

# The array supply has its own pin on the macro but shares the core supply.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# Macro grid
# The macro supply pins are vertical Metal4 bars (VDD! along the lower 39 um,
# VDDARRAY! above it, VSS! full height). Horizontal Metal5 pairs every 15 um
# cross all three and meet the TopMetal1 stripes of the core grid.
set sram_masters {}
foreach master [[ord::get_db_block] getInsts] {
  set name [[$master getMaster] getName]
  if { [string match RM_IHPSG13_* $name] && [lsearch $sram_masters $name] < 0 } {
    lappend sram_masters $name
  }
}
if { [llength $sram_masters] > 0 } {
  define_pdn_grid -macro -cells $sram_masters -name {sram_grid} -orient {R0 R180 MX MY} \
    -grid_over_boundary -voltage_domains {CORE} -halo {1 1}
  add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {15.0} \
    -offset {3.0} -starts_with POWER
  add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
}
