#!/usr/bin/env bash
# ============================================================================
# mutants.sh : draw and run one-line RTL faults
# ============================================================================
# draw UNIT COUNT CLASS : append COUNT rows for UNIT (CLASS control or data)
# relocate              : follow rows whose line moved, retire rows whose line is gone
# run BUILD             : run every row of an enabled unit against its bench
set -u
table=dv/mutants/table.tsv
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

run_one() {
  local row=$1 build=$2
  IFS=$'\t' read -r id unit class file line_no old_text new_text target status <<< "$row"
  local work="$build/mutants/$id"
  local begin=$SECONDS
  rm -rf "$work"
  mkdir -p "$work"
  copy_tree "$work" "$build"
  if [ "$(sed -n "${line_no}p" "$work/$file")" != "$old_text" ]; then
    echo "ERROR $id $file:$line_no line changed since the draw"
    return
  fi
  python3 - "$work/$file" "$line_no" "$new_text" << 'PY'
import sys
path, line_no, new_text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line_no - 1] = new_text
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$work" --no-print-directory BUILD=build "bench-${target#test-}" > "$work/build.out" 2>&1; then
    echo "ERROR $id $unit $file:$line_no mutant does not build"
    return
  fi
  local built=$SECONDS
  if STOP_AT_FAIL=1 make -C "$work" --no-print-directory BUILD=build "$target" > "$work/run.out" 2>&1; then
    echo "SURVIVED $id $unit $file:$line_no ($((built - begin)) s build, $((SECONDS - built)) s run)"
  elif grep -m1 -E '^FAIL ' "$work/run.out" | grep -q '(time-out'; then
    # A wall-clock time-out of the runner is no kill, only the testbench's
    # cycle watchdog is
    echo "ERROR $id $unit $file:$line_no time-out of the runner, not a kill"
  else
    killer=$(grep -m1 -E '^FAIL ' "$work/run.out" | awk '{print $2}')
    echo "KILLED $id $unit $file:$line_no by $killer ($((built - begin)) s build, $((SECONDS - built)) s run)"
  fi
}

run() {
  local build=$1
  mkdir -p "$build/mutants"
  [ -f "$table" ] || { echo "no mutant table"; echo "mutants: 0 killed, 1 survived"; exit 1; }
  export -f copy_tree run_one
  # Rows with a status (equivalent or retired) are reported, not run
  grep -v '^#' "$table" | while IFS= read -r row; do
    unit=$(echo "$row" | cut -f2)
    status=$(echo "$row" | cut -f9)
    grep -qx "$unit" "$enabled" 2> /dev/null || continue
    case $status in
      equivalent*) echo "WAIVED $(echo "$row" | cut -f1) $unit $status" >&2 ;;
      retired*) echo "RETIRED $(echo "$row" | cut -f1) $unit $status" >&2 ;;
      *) echo "$row" ;;
    esac
  done > "$build/mutants/selected.tsv"
  : > "$build/mutants/results.txt"
  # Units with the slowest bench build and cases start first
  local unit
  for unit in $slow_units; do
    awk -F'\t' -v unit="$unit" '$2 == unit' "$build/mutants/selected.tsv"
  done > "$build/mutants/ordered.tsv"
  awk -F'\t' -v units=" $slow_units " 'index(units, " " $2 " ") == 0' \
    "$build/mutants/selected.tsv" >> "$build/mutants/ordered.tsv"
  while IFS= read -r row; do
    printf '%s\0' "$row"
  done < "$build/mutants/ordered.tsv" |
    xargs -0 -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_one "$1" "$2"' _ {} "$build" |
    tee -a "$build/mutants/results.txt"
  local killed survived errors
  killed=$(grep -c '^KILLED' "$build/mutants/results.txt")
  survived=$(grep -c '^SURVIVED' "$build/mutants/results.txt")
  errors=$(grep -c '^ERROR' "$build/mutants/results.txt")
  echo "mutants: $killed killed, $((survived + errors)) survived ($errors could not run)"
  [ $((survived + errors)) -eq 0 ]
}

# Rows whose line moved get the new file and line where the old text is
# found exactly once among the unit's files; rows whose text is gone are
# retired, as the table's rule allows
relocate() {
  local tmp
  tmp=$(mktemp)
  while IFS= read -r row; do
    case $row in
      \#*) printf '%s\n' "$row" >> "$tmp"; continue ;;
    esac
    IFS=$'\t' read -r id unit class file line_no old_text new_text target status <<< "$row"
    case $status in
      retired*) printf '%s\n' "$row" >> "$tmp"; continue ;;
    esac
    if [ "$(sed -n "${line_no}p" "$file" 2> /dev/null)" = "$old_text" ]; then
      printf '%s\n' "$row" >> "$tmp"
      continue
    fi
    hits=$(for f in $(unit_files "$unit"); do
      grep -nFx -- "$old_text" "$f" | sed "s|^|$f:|"
    done)
    count=$(printf '%s' "$hits" | grep -c .)
    if [ "$count" -eq 1 ]; then
      new_file=${hits%%:*}
      rest=${hits#*:}
      new_line=${rest%%:*}
      echo "MOVED $id $file:$line_no -> $new_file:$new_line" >&2
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s' "$id" "$unit" "$class" "$new_file" "$new_line" \
        "$old_text" "$new_text" "$target" >> "$tmp"
      if [ -n "$status" ]; then printf '\t%s\n' "$status" >> "$tmp"; else printf '\n' >> "$tmp"; fi
    else
      echo "RETIRED $id $file:$line_no ($count matches)" >&2
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line_no" \
        "$old_text" "$new_text" "$target" "retired: line rewritten by a later change" >> "$tmp"
    fi
  done < "$table"
  mv "$tmp" "$table"
}

case ${1:-} in
  draw) shift; draw "$@" ;;
  relocate) relocate ;;
  run) shift; run "${1:-build}" ;;
  *) echo "usage: mutants.sh draw UNIT COUNT CLASS | relocate | run BUILD" >&2; exit 2 ;;
esac
