#!/usr/bin/env bash
# Build every testbench once, then run the self-checking tests in parallel
#
# Each entry is a make target whose build is the target NAME-build (all
# top-level tests share tb-build). A test whose build fails is not run and
# counts as failed. A test in dv/known_failures.txt that fails on its listed
# checks alone is a known failure and does not fail the suite. Every simulation
# writes its coverage data to build/cov, which make coverage reads with the results.
set -u
cd "$(dirname "$0")/.."
logs=build/logs
workers=${TEST_WORKERS:-$(nproc)}
test_timeout=1800
mkdir -p "$logs" build/cov
rm -f "$logs"/*.result "$logs"/*.result.part "$logs"/*.cpu "$logs"/tests.txt build/cov/*.dat

# A list that cannot be read would excuse nothing or anything, so it stops the run
if ! scripts/known_failures.py check; then
  echo "run_tests.sh: dv/known_failures.txt cannot be read"
  exit 1
fi

# Test lists
tests=()
add_tests() {
  local list=$1 prefix=$2 name
  if [ ! -f "$list" ]; then
    echo "run_tests.sh: no test list $list" >&2
    exit 1
  fi
  while read -r name _; do
    case "$name" in '' | \#*) continue ;; esac
    tests+=("$prefix$name")
  done <"$list"
}
add_tests dv/tests/cases/unit_tests.txt ""
add_tests dv/tests/cases/syn_top_tests.txt syn-top-
add_tests dv/tests/top_tests.txt top-

# The longest tests start first and their builds are made first, so that no
# worker is left alone with a long test at the end
longest=(top-bringup top-loopstep top-longrun top-sweep unit-sched top-echo top-random top-refload top-freeze)
ordered=()
for t in "${longest[@]}"; do
  case " ${tests[*]} " in *" $t "*) ordered+=("$t") ;; esac
done
for t in "${tests[@]}"; do
  case " ${ordered[*]} " in *" $t "*) ;; *) ordered+=("$t") ;; esac
done
tests=("${ordered[@]}")

# The test list of this run, read by make coverage with the results and the data
printf '%s\n' "${tests[@]}" >"$logs/tests.txt"

build_of() {
  case "$1" in
    top-*) echo tb-build ;;
    syn-top-*) echo syn-tb-build ;;
    echo-*) echo echo-build ;;
    *) echo "$1-build" ;;
  esac
}

running() {
  jobs -rp | wc -l
}

# CPU seconds of each job (user and system, its children included) go to NAME.cpu
TIMEFORMAT='%0U %0S'

build_one() {
  local start
  start=$(date +%s)
  if { time make --no-print-directory JOBS="$build_jobs" "$1" >"$logs/$1.log" 2>&1; } 2>"$logs/$1.cpu"; then
    echo "ok $(($(date +%s) - start))" >"$logs/$1.result.part"
  else
    echo "fail $(($(date +%s) - start))" >"$logs/$1.result.part"
  fi
  mv "$logs/$1.result.part" "$logs/$1.result"
}

# The verdict is pass, known (failed on its listed checks alone) or fail, with a note
test_one() {
  local start code verdict
  start=$(date +%s)
  { time timeout "$test_timeout" make --no-print-directory "$1" >"$logs/$1.log" 2>&1; } 2>"$logs/$1.cpu"
  code=$?
  verdict=$(scripts/known_failures.py judge "$1" "$logs/$1.log" "$code") || true
  [ "$code" -eq 124 ] && verdict="fail timed out after ${test_timeout}s"
  case "$verdict" in pass | known | "fail "*) ;; *) verdict="fail no verdict" ;; esac
  echo "${verdict%% *} $(($(date +%s) - start)) $(echo "$verdict" | cut -s -d' ' -f2-)" >"$logs/$1.result.part"
  mv "$logs/$1.result.part" "$logs/$1.result"
}

# One pool for builds and tests, each build placed just before its first test.
# A test starts once its build has finished, so the long tests start as soon
# as the top-level build is done, and a waiting test lets later jobs go ahead.
builds=()
pending=()
for t in "${tests[@]}"; do
  b=$(build_of "$t")
  case " ${builds[*]} " in
    *" $b "*) ;;
    *)
      builds+=("$b")
      pending+=("build:$b")
      ;;
  esac
  pending+=("test:$t")
done
build_jobs=$((workers > 1 ? 2 : 1))
# The free workers are counted once per pass, so jobs start strictly in list
# order and a later job never takes a worker ahead of an earlier one.
while [ ${#pending[@]} -gt 0 ]; do
  rest=()
  free=$((workers - $(running)))
  for job in "${pending[@]}"; do
    name=${job#*:}
    if [ "$free" -le 0 ]; then
      rest+=("$job")
      continue
    fi
    if [ "${job%%:*}" = build ]; then
      build_one "$name" &
      free=$((free - 1))
      continue
    fi
    b=$(build_of "$name")
    if [ ! -f "$logs/$b.result" ]; then
      rest+=("$job")
      continue
    fi
    status=fail
    read -r status _ <"$logs/$b.result"
    if [ "$status" = ok ]; then
      test_one "$name" &
      free=$((free - 1))
    else
      echo "fail 0 build failed" >"$logs/$name.result"
    fi
  done
  pending=("${rest[@]+"${rest[@]}"}")
  [ ${#pending[@]} -gt 0 ] && wait -n
done
wait

cpu_of() {
  local user=0 system=0
  read -r user system <"$logs/$1.cpu" 2>/dev/null
  echo "$((user + system))"
}

for b in "${builds[@]}"; do
  status=fail seconds=0
  read -r status seconds <"$logs/$b.result"
  printf '%-36s %-5s %4ss %5ss cpu\n' "build $b" "$status" "$seconds" "$(cpu_of "$b")"
  [ "$status" = ok ] || tail -n 30 "$logs/$b.log"
done

passed=0
failed=0
known_failed=0
for t in "${tests[@]}"; do
  status=fail seconds=0 note="no result"
  read -r status seconds note <"$logs/$t.result"
  if [ "$status" = pass ]; then
    result=pass
    passed=$((passed + 1))
  elif [ "$status" = known ]; then
    result="known failure"
    known_failed=$((known_failed + 1))
  else
    result="FAIL${note:+ ($note)}"
    failed=$((failed + 1))
    [ -f "$logs/$t.log" ] && tail -n 30 "$logs/$t.log"
  fi
  printf '%-36s %-5s %4ss %5ss cpu\n' "$t" "$result" "$seconds" "$(cpu_of "$t")"
done

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
