#!/usr/bin/env bash
# Run every self-checking test and print one summary line
#
# Each entry is a make target. A test listed in dv/known_failures.txt still
# runs and is reported, but its failure does not fail the suite.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/logs
known=dv/known_failures.txt

tests=(model-test echo-default echo-256 regs-test unit-coef_store unit-sched unit-adapt unit-loops unit-mon)
if [ -f dv/tests/top_tests.txt ]; then
  while read -r name _; do
    case "$name" in ''|\#*) continue ;; esac
    tests+=("top-$name")
  done < dv/tests/top_tests.txt
fi

passed=0
failed=0
known_failed=0
for t in "${tests[@]}"; do
  log=build/logs/$t.log
  start=$(date +%s)
  if make --no-print-directory "$t" >"$log" 2>&1; then
    result=pass
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -q "^$t " "$known"; then
    result="known failure ($(grep "^$t " "$known" | cut -d' ' -f2-))"
    known_failed=$((known_failed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
    tail -n 30 "$log"
  fi
  printf '%-36s %-5s %4ss\n' "$t" "$result" "$(( $(date +%s) - start ))"
done

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
