#!/usr/bin/env bash
# Synthesize one unit and time it before layout, as in: syn/synth.sh cec_adapt
set -euo pipefail

unit=${1:-cec_top}
root=$(cd "$(dirname "$0")/.." && pwd)
# PNR_PARAMS, PNR_DEFINES and PNR_TAG work as in a layout run, so that run's
# synthesis can be measured on its own, in build/synth/unit.PNR_TAG
out=$root/build/synth/$unit${PNR_TAG:+.$PNR_TAG}
export TMPDIR=/tmp

# Source snapshot
rm -rf "$out"
mkdir -p "$out/syn"
cp -r "$root/rtl" "$out/rtl"
cp "$root"/syn/cec_ram_*.v "$out/syn"
(date -u && cd "$out" && sha1sum -- rtl/* syn/*) > "$out/sources.sha1"
echo "parameters ${PNR_PARAMS:-default} defines ${PNR_DEFINES:-none}" > "$out/parameters.txt"

# Unit file list
source "$root/syn/flow_args.sh"
unit_files "$unit" "$out"

# Pre-layout timing script
cat > "$out/sta.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered until placement, so only data paths are timed here.
set reset_ports [get_ports -quiet rst]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

# Port paths depend on the assumed neighbour budgets, so they get their own groups.
group_path -name input -from [all_inputs -no_clocks]
group_path -name output -to [all_outputs]

proc report_timing_to { report } {
  report_worst_slack -max -digits 3 > $report
  report_tns -max -digits 3 >> $report
  report_worst_slack -min -digits 3 >> $report
  report_checks -path_delay max -scenes slow -group_path_count 1 -fields {fanout cap slew} \
    -digits 3 >> $report
  report_checks -path_delay max -scenes slow -group_path_count 20 -endpoint_path_count 1 \
    -format end >> $report
  report_checks -path_delay min -scenes fast -digits 3 >> $report
}

report_timing_to $::env(REPORTS_DIR)/sta_synth.rpt

# ABC chains buffers through the logic but leaves flop outputs unbuffered, so a
# select driving a thousand pins swamps everything else. Rebuffer the netlist as
# floorplan and placement would, then time it again.
remove_buffers
repair_design -pre_placement
report_timing_to $::env(REPORTS_DIR)/sta_buffered.rpt
EOF

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out"
  DESIGN_NAME="$unit" VERILOG_FILES="${files[*]}" VERILOG_INCLUDE_DIRS="$out/rtl")
add_unit_args

"${flow[@]}" synth
"${flow[@]}" RUN_SCRIPT="$out/sta.tcl" RUN_LOG_NAME_STEM=sta run

echo "synth.sh: $out/reports/ihp-sg13g2/$unit/base/synth_stat.txt"
echo "synth.sh: $out/reports/ihp-sg13g2/$unit/base/sta_synth.rpt"
echo "synth.sh: $out/reports/ihp-sg13g2/$unit/base/sta_buffered.rpt"
