#!/bin/bash
# Closed-loop runs of the double model through the bring-up, one line per case
set -o pipefail
run=$1
list=${2:-steps}
failed=()

# loop_run exits nonzero when the phase leaves the plant's range, so its status, not grep's, decides the case.
one() {
  local loop=$1
  shift
  echo "== $loop $*"
  "$run" "dv/tests/cases/loop_$loop.txt" --thresh=11 "$@" | grep -v '^  ' || failed+=("$loop $*")
}

# A window-0 run may leave the range, which is what the window is there to stop, so this list checks the status
# of each run itself.
window_case() {
  local loop=$1 expect_refusal=$2 out rc=0 ok=1
  shift 2
  echo "== $loop $*"
  out=$("$run" "dv/tests/cases/loop_$loop.txt" --pam=0 --noise-db=70 --thresh=11 --step-phase=4 "$@") || rc=$?
  printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final' || ok=0
  if [ "$rc" != 0 ]; then
    echo "phase left the plant's range"
    case " $* " in *" --window=0 "*) ;; *) ok=0 ;; esac
  fi
  if [ "$expect_refusal" = 1 ] && ! printf '%s\n' "$out" | grep -Eq '^step +LOCK: [1-9]'; then
    echo "no refusal counted after the step"
    ok=0
  fi
  [ "$ok" = 1 ] || failed+=("$loop $*")
}

# Without the CLIP hold a burst can drive the phase out of the range (design review L-33). These runs show that
# fault, so leaving the range is reported and does not fail the list.
unheld() {
  local loop=$1 status
  shift
  echo "== $loop $*"
  "$run" "dv/tests/cases/loop_$loop.txt" --thresh=11 "$@" | grep -v '^  '
  status=("${PIPESTATUS[@]}")
  [ "${status[0]}" = 1 ] && echo "phase left the plant's range"
  if [ "${status[0]}" -gt 1 ] || [ "${status[1]}" != 0 ]; then
    failed+=("$loop $*")
  fi
}

# A phase step of four with WINDOW 5 against the same case without a window. The window case fails when it
# misses a data-mode figure (back within one step by block 1,024, MSE within 1 dB from block 2,816) that the
# case without a window meets.
wide_window() {
  local loop=$1 out rc window phase mse refused
  local -A back
  shift
  for window in 0 5; do
    echo "== $loop $* --window=$window"
    rc=0
    out=$("$run" "dv/tests/cases/loop_$loop.txt" --pam=0 --noise-db=70 --thresh=11 --window=$window "$@") || rc=$?
    printf '%s\n' "$out" | grep -E '^(data|step) +LOCK|^step of|^final'
    phase=$(printf '%s\n' "$out" | sed -n 's/^step of .*phase within one step from block \(-\?[0-9]*\),.*/\1/p')
    mse=$(printf '%s\n' "$out" | sed -n 's/^step of .*within 1 dB from block \(-\?[0-9]*\)$/\1/p')
    refused=$(printf '%s\n' "$out" | sed -n 's/^step \+LOCK: \([0-9]*\) .*/\1/p')
    if [ -z "$phase" ] || [ -z "$mse" ] || { [ "$window" = 5 ] && [ -z "$refused" ]; }; then
      echo "no step figures in the output"
      failed+=("$loop $* --window=$window")
      continue
    fi
    [ "$rc" != 0 ] && echo "phase left the plant's range"
    back[$window]=$(( rc == 0 && phase >= 0 && phase <= 1024 ? 1 : 0 ))$(( rc == 0 && mse >= 0 && mse <= 2816 ? 1 : 0 ))
    echo "figures met (phase, MSE): ${back[$window]}${refused:+, $refused refused after the step}"
  done
  if { [ "${back[0]:0:1}" = 1 ] && [ "${back[5]:0:1}" != 1 ]; } || { [ "${back[0]:1:1}" = 1 ] && [ "${back[5]:1:1}" != 1 ]; }; then
    failed+=("$loop $* --window=5")
  fi
}

# The level step with the far end silent (design review L-30), beside the same step with both ends on, then a
# far-end rise of 3 dB in data mode. With both ends on no block may clip after the rise. With the far end off
# the 300 m loop's echo alone stays below RAW_HIGH, so the step must make no gain command. The clipped blocks
# after the rise are printed, once with the CLIP hold and once without it, which counts only the blocks with a
# clipped sample of their own.
silent_level() {
  local loop=$1 out steps clipped level hold
  shift
  for level in "" --level-far-end-off; do
    for hold in 6 0; do
      echo "== $loop $* --level=11,256 $level --clip-hold=$hold --step-db=3"
      out=$("$run" "dv/tests/cases/loop_$loop.txt" --noise-db=70 --thresh=11 --level=11,256 $level \
        --clip-hold=$hold --step-db=3 "$@") || { failed+=("$loop $* $level --clip-hold=$hold"); continue; }
      printf '%s\n' "$out" | grep -E '^level|^step +(blocks +0 |largest receive)|^final'
      steps=$(printf '%s\n' "$out" | sed -n 's/^level .* blocks, \([0-9]*\) gain steps down.*/\1/p')
      clipped=$(printf '%s\n' "$out" | sed -n 's/^step \+blocks \+0 to .* \([0-9]*\) clipped blocks$/\1/p')
      if [ -z "$steps" ] || [ -z "$clipped" ]; then
        echo "no level or step figures in the output"
        failed+=("$loop $* $level --clip-hold=$hold")
      elif [ -z "$level" ] && [ "$clipped" != 0 ]; then
        echo "blocks clipped after the rise with both ends on in the level step"
        failed+=("$loop $* --clip-hold=$hold")
      elif [ -n "$level" ] && [ "$loop" = g04_short ] && [ "$steps" != 0 ]; then
        echo "gain steps in the level step with the far end silent"
        failed+=("$loop $* $level --clip-hold=$hold")
      fi
    done
  done
}

loops="g04_short g05_medium g04_long g05_long g06_long"
case $list in
steps)
  # The engine as built
  for loop in $loops; do
    for pam in 0 2 3; do
      for nfb in 0 8 16; do
        for step in --step-phase=4 --step-phase=-4 --step-db=3 --step-db=-3; do
          one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 "$step"
        done
      done
    done
  done

  # Phase steps of the line, which move the far-end signal and not the echo
  for loop in $loops; do
    for step in 4 -4; do
      one "$loop" --pam=0 --nfb=8 --noise-db=70 --step-phase="$step" --line-step
    done
  done

  # Echo taps that follow the phase commands, a trial in the double model only
  for loop in $loops; do
    for nfb in 0 8 16; do
      for step in 4 -4; do
        one "$loop" --pam=0 --nfb="$nfb" --noise-db=70 --step-phase="$step" --echo-follow
      done
    done
    for step in 4 -4; do
      one "$loop" --pam=0 --nfb=8 --noise-db=70 --step-phase="$step" --line-step --echo-follow
    done
  done
  ;;
window)
  # A step of four late on the 6 km loop without and with a window of 3, and the same step past the window on
  # the 300 m loop
  for nfb in 0 8 16; do
    for seed in 1 2 3 4 5 6; do
      for window in 0 3; do
        window_case g06_long 0 --nfb="$nfb" --seed="$seed" --window="$window"
      done
    done
  done
  for nfb in 0 8 16; do
    window_case g04_short 1 --nfb="$nfb" --window=3
  done
  ;;
window5)
  # A step of four late and early with WINDOW 5 on every loop (design review L-28)
  for loop in $loops; do
    for nfb in 0 8 16; do
      for step in 4 -4; do
        wide_window "$loop" --nfb="$nfb" --step-phase="$step"
      done
    done
  done
  ;;
silent)
  for pam in 0 1 2 3; do
    silent_level g04_short --pam="$pam" --nfb=8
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
            unheld "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 --level="$level" --clip-hold=0 "$burst"
            one "$loop" --pam="$pam" --nfb="$nfb" --noise-db=70 --level="$level" --clip-hold=6 "$burst"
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

  # PAM-16 on the 1,200 m loop through a receive path 10 dB quiet, where the rule applies and the decisions are right
  for nfb in 0 8 16; do
    for cursor in 4194304 8388607; do
      one g05_medium --pam=2 --nfb="$nfb" --noise-db=70 --level=11,256 --cursor="$cursor" --rx-db=-10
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
seeds)
  # The bring-up test's 1,200 m ports with 8 feedback taps, step 1 ended on CONV, at seeds 1 to 100. PAM-16 also
  # runs at the AGC step that the testbench's gain estimate gives it (5 in place of 6) and with a slower AGC in
  # data mode.
  for args in "--pam=0" "--pam=2" "--pam=2 --agc-step=5" "--pam=2 --agc-step=5 --agc-track=+1" \
    "--pam=2 --agc-track=+2"; do
    out=$(mktemp)
    for seed in $(seq 1 100); do
      one g05_medium $args --nfb=8 --noise-db=70 --level=11,256 --cursor=auto --conv=auto --residual=3e-4 \
        --data=4096 --seed="$seed" >> "$out"
    done
    grep -E '^(== |acquire  CONV|enter    MSE|data MSE of 4096-block means .*formula)' "$out"
    awk -v args="$args" '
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
  done
  ;;
*)
  echo "loop_run.sh: unknown list $list" >&2
  exit 2
  ;;
esac

if [ ${#failed[@]} -gt 0 ]; then
  echo "loop_run.sh $list: ${#failed[@]} cases failed:"
  printf '  %s\n' "${failed[@]}"
  exit 1
fi
echo "loop_run.sh $list: all cases passed"
