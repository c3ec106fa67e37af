#!/bin/bash
# Closed-loop runs of the double model through the bring-up, one line per case
set -o pipefail
run=$1
list=$2
cases=dv/tests/cases/loop_run_$list.txt
failed=()

# A failed case is listed with its reason, which the known-failures list matches. loop_run exits 1 when the phase
# leaves the plant's range and 2 on a bad case.
reason_of() {
  case $1 in
    1) echo "phase left the plant's range" ;;
    *) echo "exit status $1" ;;
  esac
}

one() {
  local loop=$1 status
  shift
  echo "== $loop $*"
  "$run" "dv/tests/cases/loop_$loop.txt" "$@" | grep -v '^  '
  status=("${PIPESTATUS[@]}")
  if [ "${status[0]}" != 0 ]; then
    failed+=("$loop $*: $(reason_of "${status[0]}")")
  elif [ "${status[1]}" != 0 ]; then
    failed+=("$loop $*: no output")
  fi
}

# A window-0 run may leave the range, which is what the window is there to stop, so these cases check the status
# of each run itself.
window_case() {
  local loop=$1 expect_refusal=$2 out rc=0 reason=""
  shift 2
  echo "== $loop $*"
  out=$("$run" "dv/tests/cases/loop_$loop.txt" "$@") || rc=$?
  printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final' || reason="no figures in the output"
  if [ "$rc" = 1 ]; then
    echo "phase left the plant's range"
    case " $* " in *" --window=0 "*) ;; *) reason+="${reason:+, }phase left the plant's range" ;; esac
  elif [ "$rc" != 0 ]; then
    reason+="${reason:+, }$(reason_of "$rc")"
  fi
  if [ "$expect_refusal" = 1 ] && ! printf '%s\n' "$out" | grep -Eq '^step +LOCK: [1-9]'; then
    echo "no refusal counted after the step"
    reason+="${reason:+, }no refusal counted after the step"
  fi
  [ -z "$reason" ] || failed+=("$loop $*: $reason")
}

# Without the CLIP hold a burst can drive the phase out of the range (design review L-33). These runs show that
# fault, so leaving the range is reported and does not fail the list.
unheld() {
  local loop=$1 status
  shift
  echo "== $loop $*"
  "$run" "dv/tests/cases/loop_$loop.txt" "$@" | grep -v '^  '
  status=("${PIPESTATUS[@]}")
  [ "${status[0]}" = 1 ] && echo "phase left the plant's range"
  if [ "${status[0]}" -gt 1 ]; then
    failed+=("$loop $*: $(reason_of "${status[0]}")")
  elif [ "${status[1]}" != 0 ]; then
    failed+=("$loop $*: no output")
  fi
}

# A phase step with WINDOW 5 against the same case without a window. The window case fails when it misses a
# data-mode figure (back within one step by block 1,024, MSE within 1 dB from block 2,816) that the case without
# a window meets.
window_pair() {
  local loop=$1 out rc window phase mse refused
  local -A back
  shift
  for window in 0 5; do
    echo "== $loop $* --window=$window"
    rc=0
    out=$("$run" "dv/tests/cases/loop_$loop.txt" "$@" --window=$window) || rc=$?
    printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final'
    phase=$(printf '%s\n' "$out" | sed -n 's/^step of .*phase within one step from block \(-\?[0-9]*\),.*/\1/p')
    mse=$(printf '%s\n' "$out" | sed -n 's/^step of .*within 1 dB from block \(-\?[0-9]*\)$/\1/p')
    refused=$(printf '%s\n' "$out" | sed -n 's/^step \+LOCK: \([0-9]*\) .*/\1/p')
    if [ -z "$phase" ] || [ -z "$mse" ] || { [ "$window" = 5 ] && [ -z "$refused" ]; }; then
      echo "no step figures in the output"
      failed+=("$loop $* --window=$window: no step figures in the output")
      continue
    fi
    [ "$rc" != 0 ] && echo "phase left the plant's range"
    back[$window]=$(( rc == 0 && phase >= 0 && phase <= 1024 ? 1 : 0 ))$(( rc == 0 && mse >= 0 && mse <= 2816 ? 1 : 0 ))
    echo "figures met (phase, MSE): ${back[$window]}${refused:+, $refused refused after the step}"
  done
  if { [ "${back[0]:0:1}" = 1 ] && [ "${back[5]:0:1}" != 1 ]; } || { [ "${back[0]:1:1}" = 1 ] && [ "${back[5]:1:1}" != 1 ]; }; then
    failed+=("$loop $* --window=5: misses a figure that the case without a window meets")
  fi
}

# The level step (design review L-30), then a far-end rise of 3 dB in data mode. With both ends on no block may
# clip after the rise. With the far end off the 300 m loop's echo alone stays below RAW_HIGH, so the step must
# make no gain command. The clipped blocks after the rise are printed, which without the CLIP hold counts only
# the blocks with a clipped sample of their own.
level_step() {
  local loop=$1 out steps clipped
  shift
  echo "== $loop $*"
  out=$("$run" "dv/tests/cases/loop_$loop.txt" "$@") || { failed+=("$loop $*: $(reason_of $?)"); return; }
  printf '%s\n' "$out" | grep -E '^level|^step +(blocks +0 |largest receive)|^final'
  steps=$(printf '%s\n' "$out" | sed -n 's/^level .* blocks, \([0-9]*\) gain steps down.*/\1/p')
  clipped=$(printf '%s\n' "$out" | sed -n 's/^step \+blocks \+0 to .* \([0-9]*\) clipped blocks$/\1/p')
  if [ -z "$steps" ] || [ -z "$clipped" ]; then
    echo "no level or step figures in the output"
    failed+=("$loop $*: no level or step figures in the output")
  elif [[ " $* " != *" --level-far-end-off "* ]] && [ "$clipped" != 0 ]; then
    echo "blocks clipped after the rise with both ends on in the level step"
    failed+=("$loop $*: blocks clipped after the rise with both ends on in the level step")
  elif [[ " $* " == *" --level-far-end-off "* ]] && [ "$loop" = g04_short ] && [ "$steps" != 0 ]; then
    echo "gain steps in the level step with the far end silent"
    failed+=("$loop $*: gain steps in the level step with the far end silent")
  fi
}

# One case at seeds 1 to 100, then the spread of its MSE figures and the seeds that miss the bring-up test's checks
seeds() {
  local loop=$1 out seed
  shift
  out=$(mktemp)
  for seed in $(seq 1 100); do
    one "$loop" "$@" --seed="$seed" >> "$out"
  done
  grep -E '^(== |acquire  CONV|enter    MSE|data MSE of 4096-block means .*formula)' "$out"
  awk -v args="$loop $*" '
    function range(name, value) {
      if (!(name in low) || value < low[name]) low[name] = value
      if (!(name in high) || value > high[name]) high[name] = value
    }
    /^enter    MSE .* units/ { errors += $(NF - 10) > 0; runs++ }
    /^enter    MSE .*formula/ { range("late", $3 + 0); range("whole", $10 + 0); late += $3 > 3; whole += $10 > 3 }
    /^data MSE of 4096-block means .*formula/ { range("means", $6 + 0); range("means", $8 + 0) }
    END {
      printf "seeds %s: %d runs; MSE from the formula over blocks 768 to 1023 %+.2f to %+.2f dB, more than 3 dB over in %d; over blocks 256 to 1023 %+.2f to %+.2f dB, more than 3 dB over in %d; decision errors from block 256 in %d; 4096-block means %+.2f to %+.2f dB\n",
        args, runs, low["late"], high["late"], late, low["whole"], high["whole"], whole, errors, low["means"],
        high["means"]
    }' "$out"
  rm -f "$out"
}

if [ ! -f "$cases" ]; then
  echo "loop_run.sh: unknown list $list" >&2
  exit 2
fi

# A case line is the check, the loop and the runner's options
count=0
while read -r -u 3 kind loop options; do
  case $kind in '' | \#*) continue ;; esac
  read -r -a options <<<"$options"
  case $kind in
    run) one "$loop" "${options[@]}" ;;
    unheld) unheld "$loop" "${options[@]}" ;;
    window) window_case "$loop" 0 "${options[@]}" ;;
    window-refusal) window_case "$loop" 1 "${options[@]}" ;;
    window-pair) window_pair "$loop" "${options[@]}" ;;
    level-step) level_step "$loop" "${options[@]}" ;;
    seeds) seeds "$loop" "${options[@]}" ;;
    *)
      echo "loop_run.sh: $cases: unknown check $kind" >&2
      exit 2
      ;;
  esac
  count=$((count + 1))
done 3<"$cases"

if [ "$count" = 0 ]; then
  echo "loop_run.sh: no cases in $cases" >&2
  exit 2
fi
if [ ${#failed[@]} -gt 0 ]; then
  echo "loop_run.sh $list: ${#failed[@]} cases failed:"
  printf '  %s\n' "${failed[@]}"
  exit 1
fi
echo "loop_run.sh $list: all cases passed"
