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

# Every line of the expected text must match a line of the report. An empty
# line would match anything, so it fails the case.
report_holds() {
  local report=$1 text=$2 line
  while IFS= read -r line; do
    [ -n "$line" ] || return 1
    grep -q -- "$line" "$report" || return 1
  done <<< "$text"
}

# Top (mdt_top, or the unit of a unit run), case name, expected exit status
# of sta_check.py, waiver list, text the report must hold, netlist files
run_netlist() {
  local top=$1 name=$2 expect=$3 waivers=$4 text=$5
  shift 5
  local files=() dir=$out/$name top_env=(-u STA_TOP)
  for file in "$@"; do
    files+=("$PWD/$cases/$file")
  done
  if [ "$top" != mdt_top ]; then
    top_env=(STA_TOP="$top")
  fi
  mkdir -p "$dir"
  env "${top_env[@]}" MDT_UNIT="$top" STA_CHECKS=1 STA_NETLIST="${files[*]}" \
    STA_SDC=$PWD/syn/mdt_top.sdc STA_CORNER=slow STA_OUT=$dir STA_MARGIN=3.0 \
    sta -no_init -no_splash -exit syn/sta.tcl > "$dir/slow.log" 2>&1
  if ! grep -q '^STA slow done' "$dir/slow.log"; then
    tail -5 "$dir/slow.log"
    echo "SELFTEST FAIL $name: sta did not finish"
    fail=1
    return
  fi
  python3 syn/sta_check.py "$dir" slow --waivers "$waivers" > "$dir/check.txt" 2>&1
  local rc=$?
  local shown=${text//$'\n'/"' and '"}
  if [ "$rc" -ne "$expect" ] || ! report_holds "$dir/check.txt" "$text"; then
    cat "$dir/check.txt"
    echo "SELFTEST FAIL $name: exit $rc, expected $expect with '$shown'"
    fail=1
  else
    echo "SELFTEST PASS $name: exit $rc, '$shown'"
  fi
}

# Case name, expected exit, waiver list, expected text, netlist files
run_case() {
  run_netlist mdt_top "$@"
}

# Same for a unit read alone as the top, its rst_n port as the reset root
run_unit_case() {
  local name=$1 unit=$2
  shift 2
  run_netlist "$unit" "$name" "$@"
}

# Expected text of several lines, one argument each
lines() {
  printf '%s\n' "$@"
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
run_case reset 0 "$empty" 'recovery at 15 reset pins from u_rst_sync: .*rule at least 3.0 ns: PASS' \
  "${base[@]}" top.v
run_case reset_delay 2 "$empty" 'recovery at 15 reset pins from u_rst_sync: .*rule at least 3.0 ns: FAIL 1 below' \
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

# Unit reset stages. A stage is a flop reset from the root with its data
# input tied high, and its output resets the unit's own flops.
stage=u_rst_stage_rst_stage_r_reg
worst='worst [-0-9.]* ns at'
rule='rule at least 3.0 ns'
removal='[0-9]* below 0 ns (listed, no rule before placement)$'
pins() {
  echo "asynchronous pins: $1 from $2 directly, $3 of them unit reset stages, $4 behind the stages, $5 more on unclocked registers, $6 inside the synchronizer, $7 tied inactive, $8 from elsewhere$"
}

run_case reset_no_stage 0 "$empty" "$(lines \
  "$(pins 15 u_rst_sync 0 0 0 2 0 0)" \
  'recovery at 0 reset pins behind 0 unit reset stages: none$')" \
  "${base[@]}" top.v
run_case stage 0 "$empty" "$(lines \
  "$(pins 15 u_rst_sync 1 1 0 2 0 0)" \
  "unit reset stage u_reg/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 1 reset pins$" \
  "recovery at 15 reset pins from u_rst_sync: $worst [^ ]*, $rule: PASS$" \
  "recovery at 1 reset pins behind 1 unit reset stages: $worst u_reg/reg_run_reg/RESET_B, $rule: PASS$" \
  "removal at 1 reset pins behind 1 unit reset stages: $worst u_reg/reg_run_reg/RESET_B, $removal")" \
  rst_sync.v sch.v reg_stage.v pk.v wr.v top.v
run_case stage_q 0 "$empty" "$(lines \
  "$(pins 15 u_rst_sync 1 1 0 2 0 0)" \
  "unit reset stage u_reg/$stage (sg13g2_dfrbpq_1): reset from u_rst_sync, drives 1 reset pins$" \
  "recovery at 1 reset pins behind 1 unit reset stages: $worst u_reg/reg_run_reg/RESET_B, $rule: PASS$")" \
  rst_sync.v sch.v reg_stage_q.v pk.v wr.v top.v
run_case stage_every_unit 0 "$empty" "$(lines \
  "$(pins 4 u_rst_sync 4 15 0 2 0 0)" \
  "unit reset stage u_sch/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 3 reset pins$" \
  "unit reset stage u_reg/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 1 reset pins$" \
  "unit reset stage u_pk/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 10 reset pins$" \
  "unit reset stage u_wr/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 1 reset pins$" \
  "recovery at 4 reset pins from u_rst_sync: $worst u_[a-z]*/$stage/RESET_B, $rule: PASS$" \
  "recovery at 15 reset pins behind 4 unit reset stages: $worst [^ ]*, $rule: PASS$" \
  "removal at 15 reset pins behind 4 unit reset stages: $worst [^ ]*, $removal")" \
  rst_sync.v sch_stage.v reg_stage.v pk_stage.v wr_stage.v top.v
run_case stage_inverted 0 "$empty" "$(lines \
  "$(pins 13 u_rst_sync 1 3 0 2 0 0)" \
  "unit reset stage u_sch/$stage (sg13g2_dfrbp_1): reset from u_rst_sync, drives 3 reset pins$" \
  "recovery at 3 reset pins behind 1 unit reset stages: $worst u_sch/[^ ]*, $rule: PASS$")" \
  rst_sync.v sch_stage_inverted.v reg.v pk.v wr.v top.v
run_case stage_qn 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/$stage/Q_N with inverted sense, 1 while the source is asserted, 0 expected$" \
  rst_sync.v sch.v reg_stage_qn.v pk.v wr.v top.v
run_case stage_q_inverted 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/$stage/Q with inverted sense, 1 while the source is asserted, 0 expected$" \
  rst_sync.v sch.v reg_stage_q_inv.v pk.v wr.v top.v
run_case stage_set 2 "$empty" \
  "FAIL unit reset stage u_reg/$stage is set, not cleared, by u_rst_sync at u_reg/$stage/SET_B$" \
  rst_sync.v sch.v reg_stage_set.v pk.v wr.v top.v
run_case stage_held 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B stays asserted when u_reg/$stage/Q releases, 0 where 1 is inactive$" \
  rst_sync.v sch.v reg_stage_held.v pk.v wr.v top.v
run_case stage_latch 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/$stage/Q, not from u_rst_sync or a unit reset stage$" \
  rst_sync.v sch.v reg_stage_latch.v pk.v wr.v top.v
run_case stage_cross 2 "$empty" \
  "FAIL u_sch/sch_busy_r_reg/RESET_B reset from the stage u_reg/$stage of another unit$" \
  rst_sync.v sch.v reg_stage_export.v pk.v wr.v top_stage_cross.v
run_case stage_glue 2 "$empty" \
  "FAIL unit reset stage glue_stage_reg lies in no unit$" \
  rst_sync.v sch.v reg.v pk.v wr.v top_stage_glue.v
run_case stage_chain 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/u_rst_again_rst_stage_r_reg[^,]*, a second stage behind u_reg/$stage\b" \
  rst_sync.v sch.v reg_stage_chain.v pk.v wr.v top.v
run_case stage_data 2 "$empty" \
  "FAIL unit reset stage u_reg/$stage has its data input from .*, not tied high$" \
  rst_sync.v sch.v reg_stage_data.v pk.v wr.v top.v
run_case stage_low 2 "$empty" \
  "FAIL unit reset stage u_reg/$stage has its data input from .*, not tied high$" \
  rst_sync.v sch.v reg_stage_low.v pk.v wr.v top.v
run_case stage_two_sources 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from two sources, \(u_rst_sync[^,]* and u_reg/$stage\|u_reg/$stage[^,]* and u_rst_sync\)" \
  rst_sync.v sch.v reg_stage_two.v pk.v wr.v top.v
run_case stage_pair 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from two sources, \(u_reg/u_rst_second_rst_stage_r_reg[^,]* and u_reg/$stage\|u_reg/$stage[^,]* and u_reg/u_rst_second_rst_stage_r_reg\)" \
  rst_sync.v sch.v reg_stage_pair.v pk.v wr.v top.v
run_case stage_delay 2 "$empty" "$(lines \
  "recovery at 15 reset pins from u_rst_sync: $worst [^ ]*, $rule: PASS$" \
  "recovery at 1 reset pins behind 1 unit reset stages: $worst u_reg/reg_run_reg/RESET_B, $rule: FAIL 1 below$")" \
  rst_sync.v sch.v reg_stage_delay.v pk.v wr.v top.v
run_case flop_reset 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/reg_rst_free_reg[^,]*, not from u_rst_sync or a unit reset stage$" \
  rst_sync.v sch.v reg_flop_reset.v pk.v wr.v top.v
run_case stage_unclocked 2 "$empty" \
  "FAIL u_reg/reg_run_reg/RESET_B reset from u_reg/$stage[^,]*, not from u_rst_sync or a unit reset stage$" \
  rst_sync.v sch.v reg_stage_unclocked.v pk.v wr.v top.v

# One unit read alone, rst_n as the reset root
unit_run=(
  'flop-driven inputs: not checked in a unit run, the drivers lie outside the netlist$'
  'rst_n is the reset root of the unit (timed, no false path)$'
)
run_unit_case unit_stage mdt_reg 0 "$empty" "$(lines "${unit_run[@]}" \
  "$(pins 1 rst_n 1 1 0 0 0 0)" \
  "unit reset stage $stage (sg13g2_dfrbp_1): reset from rst_n, drives 1 reset pins$" \
  "recovery at 1 reset pins from rst_n: $worst $stage/RESET_B, $rule: PASS$" \
  "recovery at 1 reset pins behind 1 unit reset stages: $worst reg_run_reg/RESET_B, $rule: PASS$")" \
  reg_stage.v
run_unit_case unit_no_stage mdt_reg 0 "$empty" "$(lines "${unit_run[@]}" \
  "$(pins 1 rst_n 0 0 0 0 0 0)" \
  "recovery at 1 reset pins from rst_n: $worst reg_run_reg/RESET_B, $rule: PASS$" \
  'recovery at 0 reset pins behind 0 unit reset stages: none$')" \
  reg.v
run_unit_case unit_stage_chain mdt_reg 2 "$empty" \
  "FAIL reg_run_reg/RESET_B reset from u_rst_again_rst_stage_r_reg[^,]*, a second stage behind $stage\b" \
  reg_stage_chain.v
run_unit_case unit_port_reset mdt_reg 2 "$empty" \
  'FAIL reg_sel_reg/RESET_B reset from psel, not from rst_n or a unit reset stage$' \
  reg_port_reset.v
run_unit_case unit_two_sources mdt_reg 2 "$empty" \
  "FAIL reg_run_reg/RESET_B reset from two sources, \(rst_n[^,]* and $stage\|$stage[^,]* and rst_n\)" \
  reg_stage_two.v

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
