#!/usr/bin/env bash
# Run every SymbiYosys proof in dv/formal and fail unless every task ends in PASS
set -uo pipefail

# sby takes job slots from a parent make's job server, where its tasks would
# wait with their wall-clock limits running while other targets hold the slots
unset MAKEFLAGS MFLAGS
build=build/formal
limit=${FORMAL_TIMEOUT:?set by make formal}
mkdir -p "$build"

for tool in sby yosys yosys-abc yosys-smtbmc; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found" >&2; exit 1; }
done

shopt -s nullglob
found=(dv/formal/*.sby)
if [ ${#found[@]} -eq 0 ]; then
  echo "formal: no proofs in dv/formal" >&2
  exit 1
fi

# The longest proofs start first
configs=()
for name in cec_sched admit_load cec_fb; do
  [ -f "dv/formal/$name.sby" ] && configs+=("dv/formal/$name.sby")
done
for config in "${found[@]}"; do
  case " ${configs[*]} " in *" $config "*) ;; *) configs+=("$config") ;; esac
done

# One run per task, each in its own work folder and under its own time limit,
# as many at once as there are cores. Only a status line of PASS counts; an
# error, a time-out or UNKNOWN fails.
workers=${FORMAL_WORKERS:-$(nproc)}
TIMEFORMAT='%0U %0S'

run_task() {
  local config=$1 task=$2 name work code seconds took status start user=0 system=0
  local args=()
  name=$(basename "$config" .sby)
  if [ "$task" = "-" ]; then
    work="$build/$name"
  else
    work="$build/${name}_$task"
    args=("$task")
  fi
  rm -rf "$work"
  start=$(date +%s)
  { time timeout "$limit" sby -f -d "$work" "$config" "${args[@]}" >"$work.log" 2>&1; } 2>"$work.cpu"
  code=$?
  seconds=$(($(date +%s) - start))
  read -r user system <"$work.cpu"
  took="$seconds s, $((user + system)) s cpu"
  status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
  if [ $code -eq 124 ]; then
    echo "formal: ${work##*/} TIMEOUT after ${limit} s" | tee "$work.result"
  elif [ $code -eq 0 ] && [ "$status" = "PASS" ]; then
    echo "formal: ${work##*/} PASS in ${took}" | tee "$work.result"
  else
    echo "formal: ${work##*/} ${status:-ERROR} (rc $code) in ${took}, see $work.log" | tee "$work.result"
  fi
}

results=()
for config in "${configs[@]}"; do
  name=$(basename "$config" .sby)
  tasks=$(sby --dumptasks "$config" 2>/dev/null) || tasks=""
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    while [ "$(jobs -rp | wc -l)" -ge "$workers" ]; do
      wait -n
    done
    if [ "$task" = "-" ]; then
      results+=("$build/$name.result")
    else
      results+=("$build/${name}_$task.result")
    fi
    rm -f "${results[-1]}"
    run_task "$config" "$task" &
  done
done
wait

failed=0
for result in "${results[@]}"; do
  if ! grep -q " PASS in " "$result" 2>/dev/null; then
    failed=1
  fi
done
exit $failed
