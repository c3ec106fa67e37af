#!/bin/bash
# Closed-loop runs of the double model through the bring-up, one line per case
set -o pipefail
run=$1
failed=()

# loop_run exits nonzero when the phase leaves the plant's range, so its status, not grep's, decides the case.
one() {
  local loop=$1 pam=$2 nfb=$3
  shift 3
  echo "== $loop PAM code $pam Nfb $nfb $*"
  "$run" "dv/tests/cases/loop_$loop.txt" --pam="$pam" --nfb="$nfb" --noise-db=70 --thresh=11 "$@" |
    grep -v '^  ' || failed+=("$loop PAM code $pam Nfb $nfb $*")
}

# The engine as built
for loop in g04_short g05_medium g04_long g05_long g06_long; do
  for pam in 0 2 3; do
    for nfb in 0 8 16; do
      for step in --step-phase=4 --step-phase=-4 --step-db=3 --step-db=-3; do
        one "$loop" "$pam" "$nfb" "$step"
      done
    done
  done
done

# Phase steps of the line, which move the far-end signal and not the echo
for loop in g04_short g05_medium g04_long g05_long g06_long; do
  for step in 4 -4; do
    one "$loop" 0 8 --step-phase="$step" --line-step
  done
done

# Echo taps that follow the phase commands, a trial in the double model only
for loop in g04_short g05_medium g04_long g05_long g06_long; do
  for nfb in 0 8 16; do
    for step in 4 -4; do
      one "$loop" 0 "$nfb" --step-phase="$step" --echo-follow
    done
  done
  for step in 4 -4; do
    one "$loop" 0 8 --step-phase="$step" --line-step --echo-follow
  done
done

if [ ${#failed[@]} -gt 0 ]; then
  echo "loop-run: ${#failed[@]} cases failed:"
  printf '  %s\n' "${failed[@]}"
  exit 1
fi
echo "loop-run: all cases passed"
