#!/usr/bin/env bash
# ============================================================================
# check_all.sh : lint, elab, proofs, tests, coverage and mutants tallied
# ============================================================================
set -u
build=${BUILD:-build}
mkdir -p "$build"
summary="$build/check_summary.txt"
: > "$summary"
pass=0
fail=0

record() {
  local name=$1 rc=$2
  if [ "$rc" -eq 0 ]; then
    echo "PASS  $name" | tee -a "$summary"; pass=$((pass + 1))
  else
    echo "FAIL  $name" | tee -a "$summary"; fail=$((fail + 1))
  fi
}

# Tools
for tool in verilator slang yosys python3; do
  command -v "$tool" > /dev/null 2>&1
  record "tool $tool" $?
done

# Lint
make --no-print-directory BUILD="$build" lint > "$build/lint.out" 2>&1
rc=$?
grep -E '^LINT (PASS|FAIL)' "$build/lint.out"
record "make lint" $rc

# Elaboration
make --no-print-directory BUILD="$build" elab > "$build/elab.out" 2>&1
rc=$?
grep -E '^ELAB (PASS|FAIL)' "$build/elab.out"
record "make elab" $rc

# Formal proofs, one record per proof target
for target in formal-hst formal-sch formal-pil; do
  make --no-print-directory BUILD="$build" "$target" > "$build/$target.out" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$build/$target.out" && ! grep -q 'DONE (FAIL\|DONE (UNKNOWN\|DONE (ERROR' "$build/$target.out"; then
    rc=0
  else
    rc=1
    tail -20 "$build/$target.out"
  fi
  record "make $target" $rc
done

# Transforms model self-check (it judges the transform bench's dumps)
python3 dv/model/sdf_fixed.py --selftest > "$build/sdf_model.out" 2>&1
rc=$?
tail -1 "$build/sdf_model.out"
record "transforms model self-check" $rc

# Tests, counted one by one, with line and cover-point coverage and two
# seeds of the random initial state per case
cov_dir=$(cd "$build" && pwd)/cov/dat
rm -rf "$cov_dir"
mkdir -p "$cov_dir"
COVERAGE_DIR="$cov_dir" SEEDS="1 2" make --no-print-directory -j 3 BUILD="$build" \
  VL_EXTRA_FLAGS="--coverage-line --coverage-user" test > "$build/test.out" 2>&1
rc=$?
grep -E '^(PASS|FAIL|XFAIL|XPASS) ' "$build/test.out"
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
make --no-print-directory BUILD="$build" COVERAGE_DIR="$cov_dir" coverage-report \
  > "$build/coverage.out" 2>&1
rc=$?
grep -E '^(FAIL|SKIP|total|mdt_|common|transforms|cover)' "$build/coverage.out" | head -60
record "make coverage-report" $rc

# Mutants of the units whose own tests pass
make --no-print-directory BUILD="$build" mutants > "$build/mutants.out" 2>&1
rc=$?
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

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
