#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run bench cases and count results
# ============================================================================
# Usage: run_tests.sh [--no-tally] BUILD "KNOWN_FAILURES" bench.case ...
#        run_tests.sh --tally BUILD bench.case ...
# SEEDS (default SEED, default 1) lists the seeds every case runs with.
# A case passes when its binary exits 0, prints "TEST PASSED" and never
# prints "TEST FAILED". A listed known failure that fails is reported, not
# counted. TEST_JOBS cases run at once; with STOP_AT_FAIL set, no case
# starts after a failure (a mutant is killed by its first failing case).
# Every result line is also kept in BUILD/results, so that cases started
# one by one can be counted together with --tally, where a case without a
# result (its bench did not build) fails.
set -u
mode=run
case ${1:-} in
  --no-tally) mode=quiet; shift ;;
  --tally) mode=tally; shift ;;
esac
build=$1
shift
mkdir -p "$build/logs" "$build/results"

# Counting only
if [ "$mode" = tally ]; then
  pass=0
  fail=0
  xfail=0
  for name in "$@"; do
    result=$(head -1 "$build/results/$name" 2> /dev/null)
    case $result in
      PASS* | XPASS*) pass=$((pass + 1)) ;;
      XFAIL*) xfail=$((xfail + 1)) ;;
      FAIL*) fail=$((fail + 1)) ;;
      *)
        echo "FAIL  $name  (no result: its bench did not build or the run was cut)"
        fail=$((fail + 1)) ;;
    esac
  done
  echo "tests: $pass passed, $fail failed, $xfail known failures"
  [ "$fail" -eq 0 ]
  exit
fi

known=" $1 "
shift

run_case() {
  local build=$1 known=$2 name=$3
  local bench=${name%%.*}
  local case_name=${name#*.}
  local exe log rc result
  exe=$(ls "$build/$bench"/V* 2> /dev/null | head -1)
  log="$build/logs/$name.log"
  rm -f "$build/results/$name"
  rc=0
  if [ -z "$exe" ]; then
    echo "no binary for bench $bench" > "$log"
    rc=1
  else
    # Every seed changes the random initial state; the first seed's log keeps
    # the plain name, later ones get the seed as a suffix
    local seeds=${SEEDS:-${SEED:-1}}
    local first_seed=${seeds%% *}
    for seed in $seeds; do
      seed_log=$log
      [ "$seed" != "$first_seed" ] && seed_log="$build/logs/$name.seed$seed.log"
      # A stale coverage file would stand in for a run that wrote none
      cov_arg=""
      if [ -n "${COVERAGE_DIR:-}" ]; then
        rm -f "${COVERAGE_DIR}/${name}.seed${seed}.dat"
        cov_arg="+verilator+coverage+file+${COVERAGE_DIR}/${name}.seed${seed}.dat"
      fi
      (cd "$build/$bench" && timeout "${TEST_TIMEOUT:-1200}" "./$(basename "$exe")" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$case_name" $cov_arg) > "$seed_log" 2>&1
      seed_rc=$?
      # The runner's wall-clock limit is no verdict of the testbench
      [ $seed_rc -eq 124 ] && echo "RUNNER TIME-OUT after ${TEST_TIMEOUT:-1200} s" >> "$seed_log"
      if [ $seed_rc -ne 0 ] || ! grep -q "TEST PASSED" "$seed_log" || grep -q "TEST FAILED" "$seed_log"; then
        rc=1
        [ "$seed_log" != "$log" ] && cat "$seed_log" >> "$log"
      fi
    done
  fi
  # A listed case fails for its listed reason, never by the wall clock
  if grep -q "^RUNNER TIME-OUT" "$log" 2>/dev/null; then
    result="FAIL  $name  (time-out, log: $log)"
  elif [[ "$known" == *" $name "* ]]; then
    if [ $rc -eq 0 ]; then result="XPASS $name (listed as a known failure)"; else result="XFAIL $name (known issue)"; fi
  elif [ $rc -eq 0 ]; then
    result="PASS  $name"
  else
    result="FAIL  $name  (log: $log)"
  fi
  echo "$result" > "$build/results/$name"
  echo "$result"
  if [[ $result == FAIL* ]]; then
    grep -m3 "TEST FAILED\|Error\|%Fatal" "$log" | sed 's/^/      /'
    # Status 255 makes xargs start no further case
    [ -n "${STOP_AT_FAIL:-}" ] && return 255
  fi
  return 0
}
export -f run_case

results="$build/logs/results.$$"
printf '%s\n' "$@" | xargs -P "${TEST_JOBS:-1}" -I{} bash -c 'run_case "$1" "$2" "$3"' _ "$build" "$known" {} |
  tee "$results"
pass=$(grep -c '^PASS\|^XPASS' "$results")
fail=$(grep -c '^FAIL' "$results")
xfail=$(grep -c '^XFAIL' "$results")
rm -f "$results"
[ "$mode" = quiet ] && [ "$fail" -eq 0 ] && exit 0
[ "$mode" = quiet ] && exit 1
echo "tests: $pass passed, $fail failed, $xfail known failures"
[ "$fail" -eq 0 ]
