#!/bin/sh
# Closed-loop runs of the double model through the bring-up, one line per case
set -e
run=$1
list=${2:-steps}
status=0

# Phase window cases: a step of four late on the 6 km loop without and with a
# window of 3, and the same step past the window on the 300 m loop
if [ "$list" = window ]; then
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
one() {
  loop=$1
  shift
  echo "== $loop $*"
  "$run" "dv/tests/cases/loop_$loop.txt" --thresh=11 "$@" | grep -v '^  ' || status=1
}

loops="g04_short g05_medium g04_long g05_long g06_long"
case $list in
steps)
  for loop in $loops; do
    for pam in 0 2 3; do
      for nfb in 0 8 16; do
        for step in --step-phase=4 --step-phase=-4 --step-db=3 --step-db=-3; do
          one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 "$step"
        done
      done
    done
  done
  ;;
level)
  for loop in $loops; do
    for pam in 0 1 2 3; do
      for nfb in 0 8 16; do
        for level in --level=0 --level=11,64 --level=11,256; do
          for step in --step-db=3 --step-db=-3; do
            one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 "$level" "$step"
          done
        done
      done
    done
  done
  ;;
burst)
  for loop in $loops; do
    for pam in 0 1 2 3; do
      for nfb in 0 8 16; do
        for burst in --burst=1,6 --burst=8,6; do
          for level in 0 11,256; do
            for hold in 0 6; do
              one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 --level="$level" --clip-hold="$hold" "$burst"
            done
          done
        done
      done
    done
  done
  # PAM-4 over four seeds, and each run again with the burst off as its reference without clipping
  for loop in $loops; do
    for seed in 1 2 3 4; do
      for nfb in 0 8 16; do
        for burst in --burst=1,6 --burst=8,6 --burst=1,off --burst=8,off; do
          [ "$seed" = 1 ] && [ "${burst#*,}" = 6 ] && continue
          one "$loop" --pam=0 --nfb="$nfb" --noise-db=70 --level=11,256 --seed="$seed" "$burst"
        done
      done
    done
  done
  ;;
gain)
  for loop in $loops; do
    for pam in 0 1 2 3; do
      for nfb in 0 8 16; do
        for cursor in 4194304 8388607; do
          one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 --level=11,256 --cursor="$cursor"
        done
      done
    done
  done
  ;;
snr)
  for loop in $loops; do
    for pam in 0 1 2 3; do
      for nfb in 0 8 16; do
        for noise in --snr=25 --snr=30 --snr=35 --snr=40 --noise-db=70; do
          one "$loop" --pam="$pam" --nfb="$nfb" "$noise" --level=11,256 --cursor=auto
        done
      done
    done
  done
  ;;
*)
  echo "loop_run.sh: unknown list $list" >&2
  exit 2
  ;;
esac
exit $status
