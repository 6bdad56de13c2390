#!/usr/bin/env bash
# ============================================================================
# mutants.sh : draw and run one-line RTL faults
# ============================================================================
# draw UNIT COUNT CLASS : append COUNT rows for UNIT (CLASS control or data)
# relocate              : follow rows through moved and edited lines, retire
#                         rows whose mutated text is gone
# run BUILD             : run every row of an enabled unit against its cases
#                         in dv/mutants/cases.tsv, after a baseline run of
#                         those cases on an unmutated copy
set -u
table=dv/mutants/table.tsv
cases_file=dv/mutants/cases.tsv
enabled=dv/mutants/enabled_units.txt
slow_units="pk pil sdf"

unit_files() {
  case $1 in
    tdc) echo rtl/mdt_tdc.v rtl/mdt_tdc_chan.v ;;
    seq) echo rtl/mdt_seq.v ;;
    hst) echo rtl/mdt_hst.v rtl/mdt_hst_eng.v rtl/mdt_hst_rd.v ;;
    sch) echo rtl/mdt_sch.v rtl/mdt_sch_feed.v ;;
    pil) echo rtl/mdt_pil.v ;;
    fir) echo rtl/mdt_fir.v ;;
    sdf) echo rtl/mdt_ffw.v rtl/mdt_ffw_ctl.v rtl/mdt_fiv.v rtl/mdt_fiv_ctl.v rtl/mdt_xsp.v $(ls rtl/mdt_sdf_*.v | grep -v mdt_sdf_dly) ;;
    pk) ls rtl/mdt_pk*.v ;;
    reg) echo rtl/mdt_reg.v ;;
    wr) echo rtl/mdt_wr.v ;;
    *) echo "unknown unit $1" >&2; exit 2 ;;
  esac
}

# Fixed operator list: pattern, replacement, class
operators() {
  cat << 'OPS'
 == 	 != 	control
 != 	 == 	control
 && 	 || 	control
 || 	 && 	control
(!	(	control
1'b1	1'b0	control
 + 	 - 	data
 - 	 + 	data
 >> 	 << 	data
 ^ 	 & 	data
OPS
}

draw() {
  local unit=$1 count=$2 class=$3 seed=${4:-mdt}
  local next
  next=$(($(grep -vc '^#' "$table" 2> /dev/null || true) + 1))
  for file in $(unit_files "$unit"); do
    [ -f "$file" ] || { echo "missing $file" >&2; exit 2; }
  done
  # Candidate lines: code lines holding an operator of the class
  local candidates
  candidates=$(for file in $(unit_files "$unit"); do
    # Skip comments, resets, loops, declarations, port hookups and replications
    grep -n '' "$file" | grep -v '^[0-9]*:\s*//' |
      grep -Ev 'rst_n|for \(|localparam|parameter|^[0-9]+:\s*\.[A-Za-z_]+\s*\(|\{\(|\$clog2' |
      while IFS= read -r entry; do
      line_no=${entry%%:*}
      text=${entry#*:}
      while IFS=$'\t' read -r pattern replacement op_class; do
        [ "$op_class" = "$class" ] || continue
        case $text in
          *"$pattern"*) printf '%s\t%s\n' "$file" "$line_no"; break ;;
        esac
      done < <(operators)
    done
  done)
  echo "$candidates" | grep . | shuf -n "$count" --random-source=<(yes "$seed") |
    while IFS=$'\t' read -r file line_no; do
      text=$(sed -n "${line_no}p" "$file")
      while IFS=$'\t' read -r pattern replacement op_class; do
        [ "$op_class" = "$class" ] || continue
        case $text in
          *"$pattern"*)
            new_text=${text/"$pattern"/"$replacement"}
            printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$class" "$file" \
              "$line_no" "$text" "$new_text" "test-$unit" >> "$table"
            next=$((next + 1))
            break ;;
        esac
      done < <(operators)
    done
}

# Copy of the source tree into $1. Outside a git checkout (an archive)
# every file is copied except the build folder $2 and the build_* folders.
copy_tree() {
  local work=$1 build=$2 files
  if files=$(git ls-files 2> /dev/null) && [ -n "$files" ]; then
    printf '%s\n' "$files" | tar -cf - -T - | tar -xf - -C "$work"
  else
    tar -cf - --exclude="./$(realpath -m --relative-to=. "$build")" \
      --exclude=./build --exclude='./build_*' . | tar -xf - -C "$work"
  fi
}

# Row applied to the copy in $1; fails when the line no longer holds the
# old text
patch_row() {
  local work=$1 file=$2 line_no=$3 old_text=$4 new_text=$5
  [ "$(sed -n "${line_no}p" "$work/$file")" = "$old_text" ] || return 1
  python3 - "$work/$file" "$line_no" "$new_text" << 'PY'
import sys
path, line_no, new_text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line_no - 1] = new_text
open(path, "w").write("\n".join(lines))
PY
}

# ----------------------------------------------------------------------------
# Baseline: the unit's bench built and run on an unmutated copy
# ----------------------------------------------------------------------------
# The folder gets "verdict" (PASS or FAIL with its reason) and "passed",
# the cases that passed. Only the cases that the unit's rows list run.
run_base() {
  local unit=$1 build=$2
  local work="$build/mutants/base-$unit" begin=$SECONDS built
  local cases
  cases=$(tr "\n" " " < "$build/mutants/base-$unit.cases" 2> /dev/null)
  rm -rf "$work"
  mkdir -p "$work"
  : > "$work/passed"
  if [ -z "$cases" ]; then
    echo "FAIL no row of the unit lists a case in $cases_file" > "$work/verdict"
    echo "BASELINE $unit FAIL no cases listed"
    return
  fi
  copy_tree "$work" "$build"
  if ! make -C "$work" --no-print-directory BUILD=build "bench-$unit" > "$work/build.out" 2>&1; then
    echo "FAIL bench-$unit does not build on the unmutated copy" > "$work/verdict"
    echo "BASELINE $unit FAIL bench-$unit does not build ($((SECONDS - begin)) s)"
    return
  fi
  built=$SECONDS
  make -C "$work" --no-print-directory BUILD=build TEST_LIST="$cases" "test-$unit" > "$work/run.out" 2>&1
  local rc=$? failed
  awk '$1 == "PASS" { print $2 }' "$work/run.out" > "$work/passed"
  failed=$(awk '$1 == "FAIL" { printf " %s", $2 }' "$work/run.out")
  if [ $rc -ne 0 ] || [ -n "$failed" ] || [ ! -s "$work/passed" ]; then
    echo "FAIL test-$unit fails on the unmutated copy:${failed:- exit status $rc}" > "$work/verdict"
    echo "BASELINE $unit FAIL${failed:- exit status $rc} ($((built - begin)) s build, $((SECONDS - built)) s run)"
  else
    echo "PASS" > "$work/verdict"
    echo "BASELINE $unit PASS $(wc -l < "$work/passed") cases ($((built - begin)) s build, $((SECONDS - built)) s run)"
  fi
}

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
# The folder gets "outcome": error with a reason, survived, time-out,
# failed with the first failing case, or nocase (the target failed and
# named no case). Only the row's cases of cases.tsv run, in their order. A
# mutant starts after its unit's baseline, so that its build takes every
# object whose C++ the fault leaves unchanged from the compiler cache, and
# a mutant whose baseline failed is not run.

run_one() {
  local row=$1 build=$2
  IFS=$'\t' read -r id unit class file line_no old_text new_text target status <<< "$row"
  local work="$build/mutants/$id" base="$build/mutants/base-$unit"
  local begin=$SECONDS built cases
  rm -rf "$work"
  mkdir -p "$work"
  case $(cat "$base/verdict" 2> /dev/null) in
    FAIL*)
      echo "error baseline: $(cat "$base/verdict")" > "$work/outcome"
      return ;;
  esac
  cases=$(tr "\n" " " < "$build/mutants/$id.cases" 2> /dev/null)
  if [ -z "$cases" ]; then
    echo "error no case of its bench listed in $cases_file" > "$work/outcome"
    echo "ran $id $unit: no cases listed"
    return
  fi
  copy_tree "$work" "$build"
  if ! patch_row "$work" "$file" "$line_no" "$old_text" "$new_text"; then
    echo "error line changed since the draw" > "$work/outcome"
    echo "ran $id $unit: line changed since the draw"
    return
  fi
  if ! make -C "$work" --no-print-directory BUILD=build "bench-${target#test-}" > "$work/build.out" 2>&1; then
    echo "error mutant does not build" > "$work/outcome"
    echo "ran $id $unit: does not build"
    return
  fi
  built=$SECONDS
  local first outcome
  if STOP_AT_FAIL=1 make -C "$work" --no-print-directory BUILD=build TEST_LIST="$cases" "$target" \
      > "$work/run.out" 2>&1; then
    outcome=survived
  else
    first=$(grep -m1 -E '^FAIL ' "$work/run.out")
    case $first in
      '') outcome=nocase ;;
      *'(time-out'*) outcome="time-out $(echo "$first" | awk '{print $2}')" ;;
      *) outcome="failed $(echo "$first" | awk '{print $2}')" ;;
    esac
  fi
  echo "$outcome ($((built - begin)) s build, $((SECONDS - built)) s run)" > "$work/outcome"
  echo "ran $id $unit: $outcome ($((built - begin)) s build, $((SECONDS - built)) s run)"
}

# ----------------------------------------------------------------------------
# Equivalence proof of a waived row on its own mutated copy
# ----------------------------------------------------------------------------
# Yosys pairs the nets and registers of the original (gold) and mutated
# (gate) unit by name. Every paired net of the gate reads the gold value,
# so both run from the gold state, and an assertion compares each pair.
# The net assigned on the mutated line is left unpaired. SBY proves the
# assertions by k-induction from the cycle equiv_warm_up + 1 after reset on,
# because stages without a reset hold arbitrary data until the first input
# has passed the pipeline.
equiv_warm_up=16
equiv_depth=20

equiv_one() {
  local row=$1 build=$2
  IFS=$'\t' read -r id unit class file line_no old_text new_text target status <<< "$row"
  local work root begin=$SECONDS module wire
  work=$(cd "$build" && pwd)/mutants/$id
  root=$(pwd)
  rm -rf "$work"
  mkdir -p "$work/gate"
  copy_tree "$work/gate" "$build"
  if ! patch_row "$work/gate" "$file" "$line_no" "$old_text" "$new_text"; then
    echo "error line changed since the draw" > "$work/outcome"
    return
  fi
  module=$(basename "$file" .v)
  wire=$(echo "$old_text" | sed -nE 's/^\s*(wire|reg|assign)?\s*(signed\s*)?(\[[^]]*\]\s*)?([A-Za-z_][A-Za-z0-9_]*)\s*(<=|=)[^=].*/\4/p')
  if [ -z "$wire" ]; then
    echo "error no assigned name found on the line" > "$work/outcome"
    return
  fi
  echo "$wire" > "$work/blacklist"

  # Gold and gate modules, flattened, memories and enables as plain logic
  local side dir
  {
    for side in gold gate; do
      dir=$root
      [ "$side" = gate ] && dir=$work/gate
      echo "read_slang -DMDT_RAM_MODEL -I$dir/rtl/include --top $module $(ls "$dir"/rtl/*.v "$dir"/rtl/common/*.v | tr '\n' ' ')"
      echo "prep -flatten -top $module"
      echo "memory_map"
      echo "opt -fast"
      echo "dffunmap"
      echo "opt_clean"
      echo "rename $module $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make -blacklist $work/blacklist gold gate equiv"
    echo "hierarchy -top equiv"
    echo "write_rtlil $work/equiv.il"
  } > "$work/equiv.ys"
  if ! yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null 2>&1; then
    echo "error yosys could not pair the designs (equiv.log)" > "$work/outcome"
    return
  fi

  # Each $equiv cell becomes an assertion, and its output the gold value
  python3 - "$work/equiv.il" "$work/equiv_assert.il" << 'PY'
import re
import sys

text = open(sys.argv[1]).read()
wires = []


def to_assert(match):
    ports = dict(re.findall(r"connect \\(\w+) (.*)", match.group(2)))
    index = len(wires) + 1
    wires.append(f"  wire \\equiv_same_{index}\n")
    return (f"  cell $eqx \\equiv_cmp_{index}\n"
            "    parameter \\A_SIGNED 0\n    parameter \\B_SIGNED 0\n"
            "    parameter \\A_WIDTH 1\n    parameter \\B_WIDTH 1\n    parameter \\Y_WIDTH 1\n"
            f"    connect \\A {ports['A']}\n    connect \\B {ports['B']}\n"
            f"    connect \\Y \\equiv_same_{index}\n  end\n"
            f"  cell $assert \\equiv_check_{index}\n"
            f"    connect \\A \\equiv_same_{index}\n    connect \\EN 1'1\n  end\n"
            f"  connect {ports['Y']} {ports['A']}\n")


text = re.sub(r"  cell \$equiv (\S+)\n(.*?)\n  end\n", to_assert, text, flags=re.S)
if not wires:
    sys.exit("no paired nets")
text = text.replace("module \\equiv\n", "module \\equiv\n" + "".join(wires), 1)
open(sys.argv[2], "w").write(text)
PY
  if [ ! -s "$work/equiv_assert.il" ]; then
    echo "error no paired nets in equiv.il" > "$work/outcome"
    return
  fi

  cat > "$work/prove.ys" << YS
read_rtlil $work/equiv_assert.il
read_verilog $root/dv/mutants/equiv_top.v
hierarchy -top equiv_top
proc
flatten
setundef -undriven -anyseq
chformal -assert -skip $((equiv_warm_up + 1))
opt_clean
write_rtlil $work/prove.il
YS
  if ! yosys -q -l "$work/prove.log" "$work/prove.ys" > /dev/null 2>&1; then
    echo "error yosys could not build the proof (prove.log)" > "$work/outcome"
    return
  fi
  cat > "$work/proof.sby" << SBY
[options]
mode prove
depth $equiv_depth

[engines]
smtbmc yices

[script]
read_rtlil prove.il
prep -top equiv_top

[files]
$work/prove.il
SBY
  local pairs result
  pairs=$(grep -c 'cell \$assert' "$work/equiv_assert.il")
  sby -f -d "$work/proof" "$work/proof.sby" > "$work/proof.out" 2>&1
  result=$(grep -oE 'DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)' "$work/proof.out" | tail -1 | sed 's/DONE (//')
  if [ "$result" = PASS ] && grep -q 'successful proof by k-induction' "$work/proof.out"; then
    echo "proved $pairs nets and registers equal from cycle $((equiv_warm_up + 1)) after reset ($((SECONDS - begin)) s)" > "$work/outcome"
  else
    echo "error equivalence proof ${result:-did not finish} ($((SECONDS - begin)) s, proof.out)" > "$work/outcome"
  fi
  echo "ran $id $unit: $(cat "$work/outcome")"
}

# A row of the mutant list: a waived row gets its proof, another row its run
run_row() {
  case $1 in
    BASE$'\t'*) run_base "$(echo "$1" | cut -f2)" "$2"; return ;;
  esac
  case $(echo "$1" | cut -f9) in
    equivalent*) equiv_one "$1" "$2" ;;
    *) run_one "$1" "$2" ;;
  esac
}

# Verdict of a row from its outcome and its unit's baseline. A kill counts
# only when a case is named, it is no runner time-out, and the same case
# passed on the unmutated copy. A waived row stands only with its proof.
judge() {
  local row=$1 build=$2
  IFS=$'\t' read -r id unit class file line_no old_text new_text target status <<< "$row"
  local where="$id $unit $file:$line_no" outcome word rest killer
  outcome=$(cat "$build/mutants/$id/outcome" 2> /dev/null)
  case $status in
    equivalent*) ;;
    *)
      local verdict
      verdict=$(cat "$build/mutants/base-$unit/verdict" 2> /dev/null)
      if [ "$verdict" != PASS ]; then
        echo "ERROR $where baseline: ${verdict:-no baseline run}"
        return
      fi ;;
  esac
  word=${outcome%% *}
  rest=${outcome#* }
  case $word in
    proved) echo "WAIVED $where proved equivalent: $rest" ;;
    survived) echo "SURVIVED $where $rest" ;;
    error) echo "ERROR $where $rest" ;;
    time-out) echo "ERROR $where time-out of the runner in ${rest%% *}, not a kill" ;;
    nocase) echo "ERROR $where test target failed without a failing case, not a kill" ;;
    failed)
      killer=${rest%% *}
      if [ -z "$killer" ]; then
        echo "ERROR $where failing case not named, not a kill"
      elif ! grep -qxF -- "$killer" "$build/mutants/base-$unit/passed"; then
        echo "ERROR $where $killer failed, but it did not pass on the unmutated copy"
      else
        echo "KILLED $where by $killer ${rest#* }"
      fi ;;
    *) echo "ERROR $where no outcome (the run was cut)" ;;
  esac
}

run() {
  local build=$1 jobs=${MUTANT_JOBS:-$(nproc)}
  [ -f "$table" ] || { echo "no mutant table"; echo "mutants: 0 killed, 1 survived"; exit 1; }
  export -f copy_tree patch_row run_base run_one equiv_one run_row
  export equiv_warm_up equiv_depth cases_file

  # Folders of an earlier run are removed, so that no outcome or baseline
  # of it is read. Every copy builds with the compiler cache of the build
  # folder.
  rm -rf "$build/mutants"
  mkdir -p "$build/mutants"
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}

  # MUTANT_UNITS replaces the enabled units, for a run of a few units by hand
  local units
  units=$(grep -v '^#' "$enabled" 2> /dev/null)
  [ -n "${MUTANT_UNITS:-}" ] && units=$(printf '%s\n' $MUTANT_UNITS)

  # Retired rows are listed, not run; waived rows get their proof
  local retired=0 row unit status
  : > "$build/mutants/waived.tsv"
  : > "$build/mutants/selected.tsv"
  while IFS= read -r row; do
    unit=$(echo "$row" | cut -f2)
    status=$(echo "$row" | cut -f9)
    grep -qx "$unit" <<< "$units" || continue
    case $status in
      equivalent*) echo "$row" >> "$build/mutants/waived.tsv" ;;
      retired*) echo "RETIRED $(echo "$row" | cut -f1) $unit $status"; retired=$((retired + 1)) ;;
      *) echo "$row" >> "$build/mutants/selected.tsv" ;;
    esac
  done < <(grep -v '^#' "$table")
  : > "$build/mutants/results.txt"

  # Units with the slowest bench build and cases start first
  for unit in $slow_units; do
    awk -F'\t' -v unit="$unit" '$2 == unit' "$build/mutants/selected.tsv"
  done > "$build/mutants/ordered.tsv"
  awk -F'\t' -v units=" $slow_units " 'index(units, " " $2 " ") == 0' \
    "$build/mutants/selected.tsv" >> "$build/mutants/ordered.tsv"

  # Cases of each row from cases.tsv, each a case of the row's bench. The
  # baseline of a unit runs every case that one of its rows lists.
  local tests id target bench listed case_name
  tests=" $(make --no-print-directory list | tr '\n' ' ') "
  while IFS= read -r row; do
    IFS=$'\t' read -r id unit _ _ _ _ _ target _ <<< "$row"
    bench=${target#test-}
    listed=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$cases_file" 2> /dev/null)
    : > "$build/mutants/$id.cases"
    for case_name in $listed; do
      if [[ $tests != *" $case_name "* ]] || [ "${case_name%%.*}" != "$bench" ]; then
        echo "MUTANT CASES $id lists $case_name, which is no case of bench $bench"
        : > "$build/mutants/$id.cases"
        break
      fi
      echo "$case_name" >> "$build/mutants/$id.cases"
    done
    cat "$build/mutants/$id.cases" >> "$build/mutants/base-$unit.cases"
  done < "$build/mutants/ordered.tsv"
  for unit in $(cut -f2 "$build/mutants/ordered.tsv" | sort -u); do
    awk '!seen[$0]++' "$build/mutants/base-$unit.cases" > "$build/mutants/base-$unit.list"
    mv "$build/mutants/base-$unit.list" "$build/mutants/base-$unit.cases"
  done

  # One queue under make: the proofs, the baselines, then the mutants, each
  # mutant after its unit's baseline. Under a caller's job server the queue
  # joins it, and otherwise it gets MUTANT_JOBS jobs. Rows are judged after
  # the queue.
  local queue="$build/mutants/queue.mk" number=0 name all=""
  {
    echo "SHELL := /bin/bash"
    while IFS= read -r row; do
      number=$((number + 1))
      case $row in
        BASE$'\t'*) name=base-$(echo "$row" | cut -f2) ;;
        *) name=row-$(echo "$row" | cut -f1) ;;
      esac
      all="$all $name"
      printf '%s\n' "$row" > "$build/mutants/$name.row"
      if [[ $name == row-* ]] && [[ $(echo "$row" | cut -f9) != equivalent* ]]; then
        echo "$name: base-$(echo "$row" | cut -f2)"
      fi
      printf '%s:\n\t+@run_row "$$(cat %s)" %s || true\n' "$name" \
        "$build/mutants/$name.row" "$build"
    done < <(
      cat "$build/mutants/waived.tsv"
      awk -F'\t' '!seen[$2]++ { print "BASE\t" $2 }' "$build/mutants/ordered.tsv"
      cat "$build/mutants/ordered.tsv")
    echo ".PHONY: all$all"
    echo "all:$all"
  } > "$queue.body"
  { echo ".DEFAULT_GOAL := all"; cat "$queue.body"; } > "$queue"
  rm -f "$queue.body"
  local job_flag="-j $jobs"
  [[ ${MAKEFLAGS:-} == *jobserver* ]] && job_flag=""
  make --no-print-directory $job_flag -f "$queue" all | tee "$build/mutants/progress.txt"
  grep '^BASELINE' "$build/mutants/progress.txt" >> "$build/mutants/results.txt"
  cat "$build/mutants/waived.tsv" "$build/mutants/selected.tsv" | while IFS= read -r row; do
    judge "$row" "$build"
  done | tee -a "$build/mutants/results.txt"

  local killed survived errors waived
  killed=$(grep -c '^KILLED' "$build/mutants/results.txt")
  survived=$(grep -c '^SURVIVED' "$build/mutants/results.txt")
  errors=$(grep -c '^ERROR' "$build/mutants/results.txt")
  waived=$(grep -c '^WAIVED' "$build/mutants/results.txt")
  echo "mutants: $killed killed, $((survived + errors)) survived ($errors could not run), $waived waived, $retired retired"
  [ $((survived + errors)) -eq 0 ]
}

# ----------------------------------------------------------------------------
# Relocate: rows follow their lines through later edits
# ----------------------------------------------------------------------------
# A row whose line moved gets its new line number. A row whose line was
# edited but still holds the mutated text (the changed tokens and their
# neighbours) is rewritten onto the edited line. A row is retired only when
# the mutated text is gone from the unit's files; an ambiguous row is left
# as it is and fails the step.
relocate() {
  local map unit file
  map=$(mktemp)
  for unit in $(grep -v '^#' "$table" | cut -f2 | sort -u); do
    for file in $(unit_files "$unit"); do
      printf '%s\t%s\n' "$unit" "$file"
    done
  done > "$map"
  python3 - "$table" "$map" << 'PY'
import re
import sys

table, file_map = sys.argv[1], sys.argv[2]

# Verilog tokens: sized literals, names, numbers, multi-character operators
TOKEN = re.compile(
    r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\$?[A-Za-z_][A-Za-z0-9_$]*|\d[\d_]*"
    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|~&|~\||~\^|\^~|\S")


NAME = re.compile(r"\$?[A-Za-z_][A-Za-z0-9_$]*")


def tokens(text):
    return [(m.group(), m.start(), m.end()) for m in TOKEN.finditer(text)]


unit_files = {}
for entry in open(file_map):
    unit, path = entry.rstrip("\n").split("\t")
    unit_files.setdefault(unit, []).append(path)

sources = {}


def lines_of(path):
    if path not in sources:
        try:
            sources[path] = open(path).read().split("\n")
        except OSError:
            sources[path] = []
    return sources[path]


def changed_tokens(old, new):
    """Tokens of old that the row changes and the text that replaces them."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    toks = tokens(old)
    end = len(old) - suffix
    hit = [i for i, (_, s, e) in enumerate(toks) if s < end and e > prefix]
    if not hit:
        # pure insertion: the token in front of it
        hit = [max([i for i, (_, s, _e) in enumerate(toks) if s <= prefix] or [0])]
    first, last = hit[0], hit[-1]
    start, stop = toks[first][1], toks[last][2]
    return toks, first, last, new[start:len(new) - (len(old) - stop)]


def places_of(unit, pattern, offset):
    places = []
    for path in unit_files.get(unit, []):
        for number, text in enumerate(lines_of(path), 1):
            if text.lstrip().startswith("//"):
                continue
            line_toks = tokens(text)
            line_names = [t[0] for t in line_toks]
            for i in range(len(line_names) - len(pattern) + 1):
                if line_names[i:i + len(pattern)] == pattern:
                    places.append((path, number, text, line_toks, i + offset))
    return places


def find_site(unit, toks, first, last):
    """Places of the mutated text: the changed tokens with n neighbours
    (split in any way between the two sides), for the smallest n that gives
    exactly one place. No place for n = 2 means the text is gone, several
    places mean the row is ambiguous."""
    names = [t[0] for t in toks]
    found = []
    for n in range(2, len(toks) + 1):
        unique, several = set(), []
        splits = sorted(range(n + 1), key=lambda left: abs(2 * left - n))
        windows = {(max(0, first - left), min(len(toks), last + 1 + n - left)) for left in splits}
        # A window of brackets and numbers alone matches unrelated lines
        windows = {(low, high) for low, high in windows
                   if any(NAME.fullmatch(names[i]) for i in range(low, high) if not first <= i <= last)}
        if not windows:
            continue
        for low, high in windows:
            places = places_of(unit, names[low:high], first - low)
            if len(places) == 1:
                unique.add(places[0][:2])
                hit = places
            elif places:
                several = places
        if len(unique) == 1:
            return hit
        if len(unique) > 1:
            return several or hit + hit
        if not several:
            return found
        found = several
    return found


out = []
moved = rewritten = retired_now = unresolved = kept = 0
retired_rows = []
for row in open(table).read().split("\n"):
    if row == "" or row.startswith("#"):
        out.append(row)
        continue
    fields = row.split("\t")
    ident, unit, _cls, path, number, old, new, _target = fields[:8]
    status = fields[8] if len(fields) > 8 else ""
    number = int(number)
    toks, first, last, replacement = changed_tokens(old, new)

    if status.startswith("retired"):
        places = find_site(unit, toks, first, last)
        still = ""
        if len(places) == 1:
            still = f", mutated text still at {places[0][0]}:{places[0][1]}"
        elif places:
            still = f", mutated text at {len(places)} places, none of them unique"
        retired_rows.append(f"{ident} {path}:{number} {status}{still}")
        out.append(row)
        continue

    current = lines_of(path)
    if number <= len(current) and current[number - 1] == old:
        kept += 1
        out.append(row)
        continue

    exact = [(p, n) for p in unit_files.get(unit, [])
             for n, text in enumerate(lines_of(p), 1) if text == old]
    if len(exact) == 1:
        fields[3], fields[4] = exact[0][0], str(exact[0][1])
        print(f"MOVED {ident} {path}:{number} -> {fields[3]}:{fields[4]}")
        moved += 1
        out.append("\t".join(fields))
        continue

    places = find_site(unit, toks, first, last) if len(exact) == 0 else exact
    if len(places) == 1:
        place_path, place_number, text, line_toks, at = places[0]
        start = line_toks[at][1]
        stop = line_toks[at + last - first][2]
        fields[3], fields[4] = place_path, str(place_number)
        fields[5], fields[6] = text, text[:start] + replacement + text[stop:]
        print(f"REWRITTEN {ident} {path}:{number} -> {place_path}:{place_number}, line edited, mutation kept")
        print(f"  old {fields[5].strip()}")
        print(f"  new {fields[6].strip()}")
        if status:
            print(f"  {ident} keeps its status, which was given for the old line: {status}")
        rewritten += 1
        out.append("\t".join(fields))
    elif not places:
        fields = fields[:8] + ["retired: mutated text gone from the unit's files"]
        print(f"RETIRED {ident} {path}:{number} mutated text gone from the unit's files")
        retired_now += 1
        retired_rows.append(f"{ident} {path}:{number} {fields[8]}")
        out.append("\t".join(fields))
    else:
        where = ", ".join(f"{p[0]}:{p[1]}" for p in places)
        print(f"UNRESOLVED {ident} {path}:{number} mutated text found at {where}, row left as it is")
        unresolved += 1
        out.append(row)

open(table, "w").write("\n".join(out))
if retired_rows:
    print("retired rows, never run:")
for entry in retired_rows:
    print(f"  {entry}")
print(f"relocate: {kept} in place, {moved} moved, {rewritten} rewritten, "
      f"{retired_now} retired now, {len(retired_rows)} retired in all, {unresolved} unresolved")
sys.exit(1 if unresolved else 0)
PY
  local rc=$?
  rm -f "$map"
  return $rc
}

case ${1:-} in
  draw) shift; draw "$@" ;;
  relocate) relocate ;;
  run) shift; run "${1:-build}" ;;
  *) echo "usage: mutants.sh draw UNIT COUNT CLASS | relocate | run BUILD" >&2; exit 2 ;;
esac
