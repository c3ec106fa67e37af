#!/bin/sh
# Closed-loop runs of the double model through the bring-up, one line per case
set -e
run=$1
status=0

# Phase window cases: a step of four late on the 6 km loop without and with a
# window of 3, and the same step past the window on the 300 m loop
if [ "$2" = window ]; then
  for nfb in 0 8 16; do
    for seed in 1 2 3 4 5 6; do
      for window in 0 3; do
        echo "== g06_long PAM code 0 Nfb $nfb seed $seed window $window"
        rc=0
        out=$("$run" dv/tests/cases/loop_g06_long.txt --pam=0 --nfb="$nfb" --noise-db=70 --thresh=11 \
          --step-phase=4 --seed="$seed" --window="$window") || rc=$?
        printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final' || status=1
        if [ "$rc" != 0 ]; then
          echo "phase left the plant's range"
          [ "$window" = 0 ] || status=1
        fi
      done
    done
  done
  for nfb in 0 8 16; do
    echo "== g04_short PAM code 0 Nfb $nfb window 3"
    rc=0
    out=$("$run" dv/tests/cases/loop_g04_short.txt --pam=0 --nfb="$nfb" --noise-db=70 --thresh=11 \
      --step-phase=4 --window=3) || rc=$?
    printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final' || status=1
    [ "$rc" = 0 ] || { echo "phase left the plant's range"; status=1; }
    printf '%s\n' "$out" | grep -Eq '^step +LOCK: [1-9]' || { echo "no refusal counted after the step"; status=1; }
  done
  exit $status
fi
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
exit $status
