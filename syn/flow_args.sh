# Unit parameters and defines of a synthesis or layout run, added to the flow's make command in the array flow

# PNR_DEFINES overrides sizes of cec_defs.vh, such as CEC_NUM_PORTS=24, for a
# module whose size is not a parameter
add_unit_args() {
  local define defines=()
  if [[ -n ${PNR_PARAMS:-} ]]; then
    flow+=(VERILOG_TOP_PARAMS="$PNR_PARAMS")
  fi
  if [[ -n ${PNR_DEFINES:-} ]]; then
    for define in $PNR_DEFINES; do
      defines+=("-D$define")
    done
    flow+=(VERILOG_DEFINES="${defines[*]}")
  fi
}
