#!/usr/bin/env bash
# ============================================================================
# sta_selftest.sh : timing checks of make sta on small netlists
# ============================================================================
set -u
out=${1:?usage: sta_selftest.sh OUT_DIR}
cases=dv/tests/cases/sta
fail=0
rm -rf "$out" && mkdir -p "$out"
out=$(cd "$out" && pwd)

waiver_file() {
  local path=$out/$1.waivers
  shift
  printf '%s\n' "$@" > "$path"
  echo "$path"
}

# Case name, expected exit status of sta_check.py, waiver list, text the
# report must hold, netlist files
run_case() {
  local name=$1 expect=$2 waivers=$3 text=$4
  shift 4
  local files=() dir=$out/$name
  for file in "$@"; do
    files+=("$PWD/$cases/$file")
  done
  mkdir -p "$dir"
  MDT_UNIT=mdt_top STA_CHECKS=1 STA_NETLIST="${files[*]}" STA_SDC=$PWD/syn/mdt_top.sdc \
    STA_CORNER=slow STA_OUT=$dir STA_MARGIN=3.0 \
    sta -no_init -no_splash -exit syn/sta.tcl > "$dir/slow.log" 2>&1
  if ! grep -q '^STA slow done' "$dir/slow.log"; then
    tail -5 "$dir/slow.log"
    echo "SELFTEST FAIL $name: sta did not finish"
    fail=1
    return
  fi
  python3 syn/sta_check.py "$dir" slow --waivers "$waivers" > "$dir/check.txt" 2>&1
  local rc=$?
  if [ "$rc" -ne "$expect" ] || ! grep -q -- "$text" "$dir/check.txt"; then
    cat "$dir/check.txt"
    echo "SELFTEST FAIL $name: exit $rc, expected $expect with '$text'"
    fail=1
  else
    echo "SELFTEST PASS $name: exit $rc, '$text'"
  fi
}

empty=$(waiver_file empty "# no waiver")
base=(rst_sync.v sch.v reg.v pk.v wr.v)
unclocked_pin=u_reg/reg_run_reg/CLK
unclocked_end=u_reg/reg_run_reg/D

run_case clean 0 "$empty" 'u_reg/sch_busy from u_sch/sch_busy_r_reg/Q .*no buffer or inverter: PASS' \
  "${base[@]}" top.v
run_case buffered 0 "$empty" 'u_reg/sch_busy from u_sch/sch_busy_r_reg/Q .*through buffers or inverters sch_busy_buf_cell: PASS' \
  "${base[@]}" top_buffered.v
run_case gated 2 "$empty" 'u_reg/sch_busy from sch_busy_gate/X (sg13g2_and2_1, top).*FAIL' \
  "${base[@]}" top_gated.v
run_case bus_gated 2 "$empty" 'u_wr/reg_ring_base\[1\] from reg_ring_base_gate/X (sg13g2_and2_1, top).*FAIL' \
  "${base[@]}" top_bus_gated.v
run_case tied 0 "$empty" 'u_wr/pk_rec_data: 2 bits, 1 from flip-flops of mdt_pk, 1 tied to a constant, 1 through buffers or inverters: PASS' \
  "${base[@]}" top_tied.v
run_case unread 0 "$empty" 'u_wr/sch_wr_frame: 2 bits, 1 from flip-flops of mdt_pk, 1 read by nothing in the unit, no buffer or inverter: PASS' \
  "${base[@]}" top.v
run_case inverted 0 "$empty" 'u_reg/sch_running from u_sch/sch_run_r_reg/Q_N .*through buffers or inverters u_sch/sch_run_inv: PASS' \
  rst_sync.v sch_inverted.v reg.v pk.v wr.v top.v
run_case unclocked 2 "$empty" "unclocked $unclocked_pin" \
  rst_sync.v sch.v reg_unclocked.v pk.v wr.v top.v
run_case loop 2 "$empty" 'loops 1 loop(s) through u_reg/reg_loop' \
  rst_sync.v sch.v reg_loop.v pk.v wr.v top.v
run_case raw_reset 2 "$empty" 'FAIL rst_n reaches u_reg/reg_run_reg/RESET_B' \
  "${base[@]}" top_raw_reset.v
run_case reset 0 "$empty" 'recovery at 15 reset pins: .*rule at least 3.0 ns: PASS' \
  "${base[@]}" top.v
run_case reset_delay 2 "$empty" 'recovery at 15 reset pins: .*rule at least 3.0 ns: FAIL 1 below' \
  "${base[@]}" top_reset_delay.v
run_case reset_other 2 "$empty" 'FAIL u_reg/reg_run_reg/RESET_B reset from psel' \
  "${base[@]}" top_data_reset.v
run_case waived 0 \
  "$(waiver_file waived "unclocked $unclocked_pin clocked by psel in this case" \
    "unconstrained $unclocked_end captured by the unclocked flop")" \
  'unclocked: 1 (1 waived)' rst_sync.v sch.v reg_unclocked.v pk.v wr.v top.v
run_case stale 2 \
  "$(waiver_file stale "unconstrained u_reg/no_such_reg/D left over from an older netlist")" \
  'FAIL stale waiver' "${base[@]}" top.v

# SRAM test inputs, waived by lib cell and pin name
sp=RM_IHPSG13_1P_256x8_c3_bm_bist
tp=RM_IHPSG13_2P_512x16_c2_bm_bist
bist=(
  "unconstrained sram:A_BIST_ADDR[*] test address, ignored while A_BIST_EN is tied low"
  "unconstrained sram:A_BIST_DIN[*] test write data, ignored while A_BIST_EN is tied low"
  "unconstrained sram:A_BIST_BM[*] test bit mask, ignored while A_BIST_EN is tied low"
  "unconstrained sram_2p:B_BIST_ADDR[*] test address, ignored while B_BIST_EN is tied low"
  "unconstrained sram_2p:B_BIST_DIN[*] test write data, ignored while B_BIST_EN is tied low"
  "unconstrained sram_2p:B_BIST_BM[*] test bit mask, ignored while B_BIST_EN is tied low"
)
ram=("${base[@]}" ram.v top_ram.v)

run_case bist_waived 0 \
  "$(waiver_file bist_waived "cells sram $sp $tp" "cells sram_2p $tp" "${bist[@]}")" \
  'unconstrained: 106 (106 waived)' "${ram[@]}"
run_case bist_other_cell 2 \
  "$(waiver_file bist_other_cell "cells sram $sp" "cells sram_2p $tp" "${bist[@]}")" \
  "unconstrained u_ram_tp/u_macro/A_BIST_ADDR\\[0\\]$" "${ram[@]}"
run_case bist_stale 2 \
  "$(waiver_file bist_stale "cells sram $sp $tp RM_IHPSG13_1P_1024x64_c2_bm_bist" \
    "cells sram_2p $tp" "${bist[@]}")" \
  'FAIL stale waiver .* matches no pin of RM_IHPSG13_1P_1024x64_c2_bm_bist' "${ram[@]}"
run_case wildcard 1 \
  "$(waiver_file wildcard "unconstrained *u_macro/A_BIST_ADDR[*] test address, ignored while A_BIST_EN is tied low")" \
  'names one item in full' "${ram[@]}"

if [ "$fail" -ne 0 ]; then
  echo "SELFTEST FAIL"
  exit 1
fi
echo "SELFTEST DONE"
