#!/usr/bin/env bash
# Elaborate the whole design in Yosys and fail on latches, loops, undriven or multiply driven nets
set -euo pipefail
filelist=$1
top=$2
log=build/elab/yosys.log
mkdir -p build/elab
command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }

# check -assert stops on multiple drivers, undriven used nets and logic loops.
# Latches are found by cell type after proc, because proc only warns about them.
yosys -q -l "$log" -p "
  read_slang -f $filelist --top $top
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*
  check -assert
  stat
" >/dev/null || {
  grep -E "^(ERROR|Warning)" "$log" | head -n 40 >&2
  echo "elab: $top failed, see $log" >&2
  exit 1
}

cells=$(awk '/^ +[0-9]+ cells$/ {n=$1} END {print n}' "$log")
if [ -z "$cells" ]; then
  echo "elab: no cell count in $log" >&2
  exit 1
fi
echo "elab: $top elaborated, $cells cells before synthesis, no latch, loop, undriven or multiply driven net"
