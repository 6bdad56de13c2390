#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run bench cases and count results
# ============================================================================
# Usage: run_tests.sh [--no-tally] BUILD "KNOWN_FAILURES" bench.case ...
#        run_tests.sh --tally BUILD bench.case ...
# SEEDS (default SEED, default 1) lists the seeds every case runs with.
# A case passes when its binary exits 0, prints "TEST PASSED" and never
# prints "TEST FAILED". A listed known failure is XFAIL only when every
# seed fails exactly as its signature in KNOWN_FAILURES_FILE (default
# dv/known_failures.txt) says, and FAIL otherwise, also when it passes.
# TEST_JOBS cases run at once; with STOP_AT_FAIL set, no case starts after
# a failure (a mutant is killed by its first failing case). Every result
# is also kept in BUILD/results, so that cases started one by one can be
# counted together with --tally, where a case without a result (its bench
# did not build) fails.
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
      PASS*) pass=$((pass + 1)) ;;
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
KNOWN_FAILURES_FILE=${KNOWN_FAILURES_FILE:-$(cd "$(dirname "$0")/.." && pwd)/dv/known_failures.txt}
export KNOWN_FAILURES_FILE

# Lines that report a failure. A listed case may print only those of its
# signature and, as its last three lines, the case end of its late failures:
# the $fatal that counts them, Verilator's $stop line of the same source
# line and its abort line.
export FAILURE_LINES='TEST FAILED|CHECK FAILED|%Error|%Fatal|Assertion failed|[Ww]atchdog|RUNNER TIME-OUT|Segmentation fault|core dumped|Aborted|terminate called|Traceback'
export CASE_END='^(\[[0-9]+\] )?%Fatal: ([^ ]*/)?mdt_dv_pkg\.sv:([0-9]+): Assertion failed in [^ ]*dv_case_end: ([0-9]+) late failures$'

# Signature of a listed case: the '#=' lines under its row
signature_of() {
  awk -v name="$1" '
    /^[^#[:space:]]/ { row = $1; next }
    /^#= / && row == name { print substr($0, 4) }
  ' "$KNOWN_FAILURES_FILE" 2> /dev/null
}
export -f signature_of

# Verdict of one seed of a listed case: "signature" or the reason it differs
judge_listed() {
  local log=$1 rc=$2 signature=$3 line count at_line failed
  local -a ending
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "passes"
    return
  fi
  while IFS= read -r line; do
    count=$(grep -cFx -- "$line" "$log")
    if [ "$count" -ne 1 ]; then
      echo "signature line printed $count times: $line"
      return
    fi
  done <<< "$signature"

  mapfile -t ending < <(tail -n 3 "$log")
  if [ ${#ending[@]} -ne 3 ] || ! [[ ${ending[0]} =~ $CASE_END ]]; then
    echo "no case end"
    return
  fi
  at_line=${BASH_REMATCH[3]}
  count=${BASH_REMATCH[4]}
  if ! [[ ${ending[1]} =~ ^%Error:\ ([^ ]*/)?mdt_dv_pkg\.sv:$at_line:\ Verilog\ \$stop$ ]] \
      || [ "${ending[2]}" != "Aborting..." ]; then
    echo "no case end"
    return
  fi
  while IFS= read -r line; do
    if ! grep -qFx -- "$line" <<< "$signature"; then
      echo "failure outside its signature: $line"
      return
    fi
  done < <(head -n -3 "$log" | grep -E -- "$FAILURE_LINES")
  failed=$(grep -c "TEST FAILED" "$log")
  if [ "$count" -ne "$failed" ]; then
    echo "case end counts $count late failures, the log $failed"
    return
  fi
  if [ "$rc" -ne 1 ]; then
    echo "exit status $rc"
    return
  fi
  echo "signature"
}
export -f judge_listed

run_case() {
  local build=$1 known=$2 name=$3
  local bench=${name%%.*}
  local case_name=${name#*.}
  local exe log rc result listed="" signature="" why="" matched=""
  exe=$(ls "$build/$bench"/V* 2> /dev/null | head -1)
  log="$build/logs/$name.log"
  rm -f "$build/results/$name"
  [[ "$known" == *" $name "* ]] && listed=1
  [ -n "$listed" ] && signature=$(signature_of "$name")
  rc=0
  if [ -z "$exe" ]; then
    echo "no binary for bench $bench" > "$log"
    rc=1
    why="no binary"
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
      if [ -n "$listed" ] && [ -n "$signature" ] && [ -z "$why" ]; then
        verdict=$(judge_listed "$seed_log" "$seed_rc" "$signature")
        if [ "$verdict" = signature ]; then
          matched="$matched $seed"
        else
          why="seed $seed: $verdict"
        fi
      fi
      if [ $seed_rc -ne 0 ] || ! grep -q "TEST PASSED" "$seed_log" || grep -q "TEST FAILED" "$seed_log"; then
        rc=1
        [ "$seed_log" != "$log" ] && cat "$seed_log" >> "$log"
      fi
    done
  fi

  # A listed case fails for its listed reason, never by the wall clock
  if grep -q "^RUNNER TIME-OUT" "$log" 2>/dev/null; then
    result="FAIL  $name  (time-out, log: $log)"
  elif [ -n "$listed" ] && [ -z "$signature" ]; then
    result="FAIL  $name  (listed as a known failure without a signature, log: $log)"
  elif [ -n "$listed" ] && [ -z "$why" ] && [ -n "$matched" ]; then
    result="XFAIL $name (signature matched, seeds$matched)"
  elif [ -n "$listed" ] && [[ $why == *": passes" ]]; then
    result="FAIL  $name  (listed as a known failure but passes with ${why%%:*}: remove its row, log: $log)"
  elif [ -n "$listed" ]; then
    result="FAIL  $name  (listed as a known failure, not its signature: $why, log: $log)"
  elif [ $rc -eq 0 ]; then
    result="PASS  $name"
  else
    result="FAIL  $name  (log: $log)"
  fi

  # The coverage report merges a known failure only with this line
  {
    echo "$result"
    [[ $result == XFAIL* ]] && echo "signature matched, seeds$matched"
  } > "$build/results/$name"
  echo "$result"
  if [[ $result == FAIL* ]]; then
    grep -m3 -E -- "$FAILURE_LINES" "$log" | sed 's/^/      /'
    # Status 255 makes xargs start no further case
    [ -n "${STOP_AT_FAIL:-}" ] && return 255
  fi
  return 0
}
export -f run_case

results="$build/logs/results.$$"
printf '%s\n' "$@" | xargs -P "${TEST_JOBS:-1}" -I{} bash -c 'run_case "$1" "$2" "$3"' _ "$build" "$known" {} |
  tee "$results"
pass=$(grep -c '^PASS' "$results")
fail=$(grep -c '^FAIL' "$results")
xfail=$(grep -c '^XFAIL' "$results")
rm -f "$results"
[ "$mode" = quiet ] && [ "$fail" -eq 0 ] && exit 0
[ "$mode" = quiet ] && exit 1
echo "tests: $pass passed, $fail failed, $xfail known failures"
[ "$fail" -eq 0 ]
