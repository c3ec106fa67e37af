#!/usr/bin/env bash
# Lay out one unit with the OpenROAD flow, as in: syn/pnr.sh cec_row_seq
set -euo pipefail

unit=${1:?unit}
root=$(cd "$(dirname "$0")/.." && pwd)
# PNR_PARAMS sets the unit's parameters (a Tcl dict), and such a run goes to a
# folder of its own, unit.PNR_TAG
out=$root/build/pnr/$unit${PNR_TAG:+.$PNR_TAG}
export TMPDIR=/tmp
source "$root/syn/flow_args.sh"

# Commit of the sources, and whether the work tree differed from it
commit=$(git -C "$root" rev-parse HEAD)
if [[ -z $(git -C "$root" status --porcelain -- rtl syn) ]]; then
  tree=clean
else
  tree=modified
fi

# Source snapshot
rm -rf "$out"
mkdir -p "$out/syn"
cp -r "$root/rtl" "$out/rtl"
cp -p "$root"/syn/cec_ram_*.v "$root"/syn/*.mk "$root"/syn/*.sdc "$root"/syn/pnr_*.tcl "$out/syn"
(date -u && echo "parameters ${PNR_PARAMS:-default} defines ${PNR_DEFINES:-none}" && cd "$out" && sha1sum -- rtl/* syn/*) >> "$out/sources.sha1"
unit_files "$unit" "$out"

# Sign-off figures per corner, read by scripts/pnr_check.py
cat > "$out/signoff.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# The hold uncertainty on the macro clock pins is a repair margin for the
# global-route estimate, so the extracted layout is timed without it.
set macro_clock_pins [get_pins -quiet -hierarchical {*/A_CLK */B_CLK}]
if {[llength $macro_clock_pins] > 0} {
  set_clock_uncertainty -hold 0 $macro_clock_pins
}

set report [open $::env(REPORTS_DIR)/pnr_signoff.rpt w]
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  foreach {check kind} {setup max hold min} {
    puts $report "$check $corner [sta::format_time [sta::worst_slack_scene $scene $kind] 3]"
  }
}

# Routing
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"

# Clock arrival at the port reference flop, early at the fast corner and late at the slow
set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
set sdc_text [read $sdc]
close $sdc
if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference]} {
  error "no port reference in 6_final.sdc"
}
set pin [get_pins $reference]
puts $report [format "reference %.3f %.3f" [get_property $pin arrival_min_rise] [get_property $pin arrival_max_rise]]

# Delay cells, which only hold repair inserts
set delay_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match sg13g2_dly* [[$inst getMaster] getName]] } {
    incr delay_cells
  }
}
puts $report "delay_cells $delay_cells"

# Size
set die [[ord::get_db_block] getDieArea]
puts $report "die [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]"

# Supply connectivity, macro supply pins included
foreach net {VDD VSS} {
  puts $report "power $net [check_power_grid -net $net]"
}
close $report
TCL

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/syn/pnr.mk" WORK_HOME="$out"
  DESIGN_NAME="$unit" VERILOG_FILES="${files[*]}" VERILOG_INCLUDE_DIRS="$out/rtl")
add_unit_args

start=$(date +%s)
status=0
echo "started $(date -u +%FT%TZ) stop finish" >> "$out/run.txt"
echo "commit $commit $tree" >> "$out/run.txt"
"${flow[@]}" finish > "$out/flow.log" 2>&1 || status=$?
echo "flow $status minutes $(( ($(date +%s) - start) / 60 ))" >> "$out/run.txt"
if ((status == 0)); then
  "${flow[@]}" RUN_SCRIPT="$out/signoff.tcl" RUN_LOG_NAME_STEM=signoff run >> "$out/flow.log" 2>&1 || status=$?
  echo "signoff $status" >> "$out/run.txt"
fi
exit $status
