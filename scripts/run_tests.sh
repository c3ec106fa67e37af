#!/usr/bin/env bash
# Build every testbench once, then run the self-checking tests in parallel
#
# Each entry is a make target whose build is the target NAME-build (all
# top-level tests share tb-build). A test whose build fails is not run and
# counts as failed. A test listed in dv/known_failures.txt still runs and is
# reported, but its failure does not fail the suite.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=${TMPDIR:-/tmp}
logs=build/logs
known=dv/known_failures.txt
workers=${TEST_WORKERS:-$(nproc)}
test_timeout=${TEST_TIMEOUT:-1800}
mkdir -p "$logs"
rm -f "$logs"/*.result

# Longest first, so the slowest tests do not start last
tests=(unit-sched unit-adapt unit-coef_store model-test echo regs-test)
if [ -f dv/tests/top_tests.txt ]; then
  while read -r name _; do
    case "$name" in '' | \#*) continue ;; esac
    tests+=("top-$name")
  done < dv/tests/top_tests.txt
fi

build_of() {
  case "$1" in
    top-*) echo tb-build ;;
    *) echo "$1-build" ;;
  esac
}

# Start a job once fewer than $workers are running
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$workers" ]; do
    wait -n
  done
}

# Builds
builds=()
for t in "${tests[@]}"; do
  b=$(build_of "$t")
  case " ${builds[*]} " in *" $b "*) ;; *) builds+=("$b") ;; esac
done

build_jobs=$(( workers > 1 ? 2 : 1 ))
for b in "${builds[@]}"; do
  throttle
  (
    start=$(date +%s)
    if make --no-print-directory JOBS=$build_jobs "$b" >"$logs/$b.log" 2>&1; then
      echo "ok $(( $(date +%s) - start ))" >"$logs/$b.result"
    else
      echo "fail $(( $(date +%s) - start ))" >"$logs/$b.result"
    fi
  ) &
done
wait

for b in "${builds[@]}"; do
  status=fail seconds=0
  read -r status seconds <"$logs/$b.result"
  printf '%-36s %-5s %4ss\n' "build $b" "$status" "$seconds"
  [ "$status" = ok ] || tail -n 30 "$logs/$b.log"
done

# Tests
for t in "${tests[@]}"; do
  b=$(build_of "$t")
  status=fail
  read -r status _ <"$logs/$b.result"
  if [ "$status" != ok ]; then
    echo "fail 0 build failed" >"$logs/$t.result"
    continue
  fi
  throttle
  (
    start=$(date +%s)
    timeout "$test_timeout" make --no-print-directory "$t" >"$logs/$t.log" 2>&1
    code=$?
    note=""
    [ "$code" -eq 124 ] && note="timed out after ${test_timeout}s"
    result=pass
    [ "$code" -eq 0 ] || result=fail
    echo "$result $(( $(date +%s) - start )) $note" >"$logs/$t.result"
  ) &
done
wait

passed=0
failed=0
known_failed=0
for t in "${tests[@]}"; do
  status=fail seconds=0 note="no result"
  read -r status seconds note <"$logs/$t.result"
  if [ "$status" = pass ]; then
    result=pass
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -q "^$t " "$known"; then
    result="known failure ($(grep "^$t " "$known" | cut -d' ' -f2-))"
    known_failed=$((known_failed + 1))
  else
    result="FAIL${note:+ ($note)}"
    failed=$((failed + 1))
    [ -f "$logs/$t.log" ] && tail -n 30 "$logs/$t.log"
  fi
  printf '%-36s %-5s %4ss\n' "$t" "$result" "$seconds"
done

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
