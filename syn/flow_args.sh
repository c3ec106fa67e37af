# Unit file list, parameters and defines of a synthesis or layout run, for the flow's make command in the array flow

# Files of the unit and every module below it in the snapshot OUT, macro
# wrappers in place of the behavioral RAMs
unit_files() {
  local module file pending=("$1") out=$2
  files=()
  while ((${#pending[@]})); do
    module=${pending[0]}
    pending=("${pending[@]:1}")
    case $module in
      cec_ram_1p | cec_ram_2p) file=$out/syn/$module.v ;;
      *) file=$out/rtl/$module.v ;;
    esac
    [[ " ${files[*]} " == *" $file "* ]] && continue
    if [[ ! -f $file ]]; then
      echo "${0##*/}: no source for module $module" >&2
      exit 1
    fi
    files+=("$file")
    pending+=($(grep -oE '^\s*cec_[a-z0-9_]+' "$file" | tr -d ' \t' | sort -u || true))
  done
}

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
