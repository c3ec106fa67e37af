#!/bin/sh
# Closed-loop runs of the double model through the bring-up, one line per case
set -e
run=$1
list=${2:-steps}
status=0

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
            for hold in 0 3; do
              [ "$level" = 0 ] && [ "$hold" = 3 ] && continue
              one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 --level="$level" --clip-hold="$hold" "$burst"
            done
          done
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
