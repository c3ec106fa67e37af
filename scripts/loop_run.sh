#!/bin/sh
# Closed-loop runs of the double model through the bring-up, one line per case
set -e
run=$1
status=0
for loop in g04_short g05_medium g04_long g05_long g06_long; do
  for pam in 0 2 3; do
    for nfb in 0 8 16; do
      for step in --step-phase=4 --step-phase=-4 --step-db=3 --step-db=-3; do
        echo "== $loop PAM code $pam Nfb $nfb $step"
        "$run" "dv/tests/cases/loop_$loop.txt" --pam="$pam" --nfb="$nfb" --noise-db=70 --thresh=11 "$step" |
          grep -v '^  ' || status=1
      done
    done
  done
done

# Phase steps of the line, which move the far-end signal and not the echo
for loop in g04_short g05_medium g04_long g05_long g06_long; do
  for step in 4 -4; do
    echo "== $loop PAM code 0 Nfb 8 --step-phase=$step --line-step"
    "$run" "dv/tests/cases/loop_$loop.txt" --pam=0 --nfb=8 --noise-db=70 --thresh=11 --step-phase="$step" --line-step |
      grep -v '^  ' || status=1
  done
done
exit $status
