#!/usr/bin/env bash
# ============================================================================
# check_all.sh : lint, elab, proofs, tests, coverage and mutants tallied
# ============================================================================
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
summary="$build/check_summary.txt"
cov_build=$(cd "$build" && pwd)/cov
cov_dir=$cov_build/dat
export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}

# Seeds of the instrumented run: CHECK_SEEDS for every case, and
# CHECK_EXTRA_SEEDS as well for the CODED top-level cases (Makefile)
seed_vars=(SEEDS='$(CHECK_SEEDS)' EXTRA_SEEDS='$(CHECK_EXTRA_SEEDS)'
           EXTRA_SEED_CASES='$(CODED_TOP_CASES)')

# Steps in the order they start, the longest paths first. The top bench
# build and its cases lead the test step, and the mutant queue starts with
# the proof of the waived row and the baselines.
steps="test mutants formal-hst formal-sch formal-pil lint elab ram_check sta_selftest
       sdf_model syn_report runner coverage"

# ----------------------------------------------------------------------------
# One step: output in BUILD/NAME.out, exit status in BUILD/NAME.rc, wall time
# in BUILD/NAME.time
# ----------------------------------------------------------------------------
# Every make below joins the job server of the step make file, so that the
# Verilator builds, the test runner and the mutants share JOBS jobs.
run_step() {
  local name=$1 begin rc
  begin=$(date +%s)
  rm -f "$build/$name.rc"
  case $name in
    test)
      make --no-print-directory BUILD="$cov_build" JOBS="$jobs" COVERAGE_DIR="$cov_dir" \
        VL_EXTRA_FLAGS="--coverage-line --coverage-user -DMDT_COVERAGE" "${seed_vars[@]}" test ;;
    coverage)
      make --no-print-directory BUILD="$build" COVERAGE_DIR="$cov_dir" \
        COV_RESULTS="$cov_build/results" "${seed_vars[@]}" coverage-report ;;
    mutants) make --no-print-directory BUILD="$build" JOBS="$jobs" mutants ;;
    lint | elab | formal-*) make --no-print-directory BUILD="$build" "$name" ;;
    ram_check) make --no-print-directory BUILD="$build" ram-check ;;
    sta_selftest) make --no-print-directory BUILD="$build" sta-selftest ;;
    sdf_model) python3 dv/model/sdf_fixed.py --selftest ;;
    syn_report) python3 dv/tests/syn_report_test.py ;;
    runner) python3 dv/tests/run_tests_test.py ;;
    *) echo "unknown step $name"; false ;;
  esac > "$build/$name.out" 2>&1
  rc=$?
  echo $(($(date +%s) - begin)) > "$build/$name.time"
  echo $rc > "$build/$name.rc"
}

if [ "${1:-}" = --step ]; then
  run_step "$2"
  exit 0
fi

: > "$summary"
pass=0
fail=0
start=$(date +%s)

record() {
  local name=$1 rc=$2
  if [ "$rc" -eq 0 ]; then
    echo "PASS  $name" | tee -a "$summary"; pass=$((pass + 1))
  else
    echo "FAIL  $name" | tee -a "$summary"; fail=$((fail + 1))
  fi
}

# Exit status of a step; a step that left none failed
status_of() {
  local rc
  rc=$(cat "$build/$1.rc" 2> /dev/null)
  case $rc in
    '' | *[!0-9]*) echo 1 ;;
    *) echo "$rc" ;;
  esac
}

# Tools
for tool in verilator slang yosys python3 sta; do
  command -v "$tool" > /dev/null 2>&1
  record "tool $tool" $?
done

# One compiler cache for every Verilated build of the run, its counts
# cleared. Without ccache every build compiles all of its C++.
if command -v ccache > /dev/null 2>&1; then
  ccache --zero-stats > /dev/null 2>&1
else
  echo "no ccache: every Verilated build compiles all of its C++"
fi

# ----------------------------------------------------------------------------
# Every step under one job server
# ----------------------------------------------------------------------------
# The instrumented benches are built in their own folder, as by make
# coverage, because a bench binary does not follow the build flags and one
# left by a plain make test would be reused without coverage. The coverage
# report starts when the tests end.
rm -rf "$cov_dir"
mkdir -p "$cov_dir"
rm -f "$build"/*.rc "$build"/*.time
step_file="$build/check_steps.mk"
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all $(echo $steps)"
  echo "all: $(echo $steps)"
  echo "coverage: test"
  for name in $steps; do
    printf '%s:\n\t+@%s --step %s\n' "$name" "$0" "$name"
  done
} > "$step_file"
make --no-print-directory -j "$jobs" -f "$step_file" all

# ----------------------------------------------------------------------------
# Results, in the order of the checks
# ----------------------------------------------------------------------------
# Lint
grep -E '^LINT (PASS|FAIL)' "$build/lint.out"
record "make lint" "$(status_of lint)"

# Elaboration
grep -E '^ELAB (PASS|FAIL)' "$build/elab.out"
record "make elab" "$(status_of elab)"

# SRAM macro wrappers against the PDK macro models
grep -E '^RAM ' "$build/ram_check.out"
record "make ram-check" "$(status_of ram_check)"

# Formal proofs, one record per proof target
for target in formal-hst formal-sch formal-pil; do
  rc=$(status_of "$target")
  if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS' "$build/$target.out" && ! grep -q 'DONE (FAIL\|DONE (UNKNOWN\|DONE (ERROR' "$build/$target.out"; then
    rc=0
  else
    rc=1
    tail -20 "$build/$target.out"
  fi
  record "make $target" $rc
done

# Transforms model self-check (it judges the transform bench's dumps)
tail -1 "$build/sdf_model.out"
record "transforms model self-check" "$(status_of sdf_model)"

# Synthesis area report on the stat cases
grep -E '^SELFTEST FAIL' "$build/syn_report.out"
tail -1 "$build/syn_report.out"
record "synthesis report self-test" "$(status_of syn_report)"

# Timing checks of make sta on the small netlists
grep -E '^SELFTEST FAIL' "$build/sta_selftest.out"
tail -1 "$build/sta_selftest.out"
record "timing check self-test" "$(status_of sta_selftest)"

# Verdicts of the test runner and the coverage report's choice of files
grep -E '^SELFTEST FAIL' "$build/runner.out"
tail -1 "$build/runner.out"
record "test runner self-test" "$(status_of runner)"

# Tests, counted one by one, with line and cover-point coverage, seed 1 of
# the random initial state and seed 2 as well for the CODED top-level cases
rc=$(status_of test)
grep -E '^(PASS|FAIL|XFAIL) ' "$build/test.out"
tally=$(grep -E '^tests: [0-9]+ passed, [0-9]+ failed' "$build/test.out" | tail -1)
if [ -z "$tally" ]; then
  tail -30 "$build/test.out"
  record "make test (no tally: build or runner failure)" 1
else
  tp=$(echo "$tally" | sed -E 's/^tests: ([0-9]+) passed.*/\1/')
  tf=$(echo "$tally" | sed -E 's/^tests: [0-9]+ passed, ([0-9]+) failed.*/\1/')
  pass=$((pass + tp))
  fail=$((fail + tf))
  if [ "$rc" -ne 0 ] && [ "$tf" -eq 0 ]; then
    tail -30 "$build/test.out"
    record "make test (exit status)" 1
  fi
fi

# Coverage of the shipped RTL from the same runs
grep -E '^(FAIL|total|mdt_|common|transforms|cover|Cases merged)' "$build/coverage.out" | head -60
record "make coverage-report" "$(status_of coverage)"

# Mutants of the units whose own tests pass
rc=$(status_of mutants)
grep -E '^(KILLED|SURVIVED|WAIVED|ERROR) ' "$build/mutants.out"
mtally=$(grep -E '^mutants: [0-9]+ killed, [0-9]+ survived' "$build/mutants.out" | tail -1)
if [ -z "$mtally" ]; then
  tail -30 "$build/mutants.out"
  record "make mutants (no tally)" 1
else
  mk=$(echo "$mtally" | sed -E 's/^mutants: ([0-9]+) killed.*/\1/')
  ms=$(echo "$mtally" | sed -E 's/^mutants: [0-9]+ killed, ([0-9]+) survived.*/\1/')
  pass=$((pass + mk))
  fail=$((fail + ms))
  [ "$rc" -ne 0 ] && [ "$ms" -eq 0 ] && record "make mutants (exit status)" 1
fi

# Compiler cache use
if command -v ccache > /dev/null 2>&1; then
  ccache --print-stats 2> /dev/null | awk -F'\t' '
    $1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hits += $2 }
    $1 == "cache_miss" { misses = $2 }
    END { printf "compiler cache: %d hits, %d misses\n", hits, misses }'
fi

# Wall time of each step
echo "wall time (s):" \
  $(for name in $steps; do
      printf '%s %s ' "$name" "$(cat "$build/$name.time" 2> /dev/null || echo '?')"
    done) "check $(($(date +%s) - start))"

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
