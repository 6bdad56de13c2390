#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run bench cases and count results
# ============================================================================
# Usage: run_tests.sh BUILD "KNOWN_FAILURES" bench.case[:plusargs] ...
# A case passes when its binary exits 0 and its log holds "TEST PASSED" and
# no "TEST FAILED". A known failure that fails is reported, not counted.
set -u
build=$1; shift
known=" $1 "; shift
mkdir -p "$build/logs"
pass=0; fail=0; xfail=0; xpass=0
for spec in "$@"; do
  name=${spec%%:*}
  bench=${name%%.*}
  case_name=${name#*.}
  var="${name//./_}"
  exe=$(ls "$build/$bench"/V* 2>/dev/null | head -1)
  log="$build/logs/$name.log"
  args_file="$build/$bench/args.$case_name"
  args=""
  [ -f "$args_file" ] && args=$(cat "$args_file")
  if [ -z "$exe" ]; then
    echo "FAIL  $name (no binary)"; rc=1
  else
    (cd "$build/$bench" && timeout 900 "./$(basename "$exe")" +verilator+rand+reset+2 \
      +verilator+seed+${SEED:-1} +test=$case_name $args) > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
      rc=0
    else
      rc=1
    fi
  fi
  if [[ "$known" == *" $name "* ]]; then
    if [ $rc -eq 0 ]; then echo "XPASS $name (listed as known failure)"; xpass=$((xpass+1)); pass=$((pass+1))
    else echo "XFAIL $name (known issue)"; xfail=$((xfail+1)); fi
  elif [ $rc -eq 0 ]; then
    echo "PASS  $name"; pass=$((pass+1))
  else
    echo "FAIL  $name  (log: $log)"; tail -5 "$log" 2>/dev/null | sed 's/^/      /'
    fail=$((fail+1))
  fi
done
echo "tests: $pass passed, $fail failed, $xfail known failures"
[ $fail -eq 0 ]
