# ============================================================================
# sta.tcl : OpenSTA timing of the synthesized netlist, one corner
# ============================================================================

proc env_or { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } {
    return $::env($name)
  }
  return $default
}

proc need_file { path } {
  if { ![file readable $path] } {
    error "missing file $path"
  }
}

set top     [env_or STA_TOP mdt_top]
set netlist [env_or STA_NETLIST ""]
set sdc     [env_or STA_SDC ""]
set corner  [env_or STA_CORNER slow]
set out_dir [env_or STA_OUT .]
set count   [env_or STA_COUNT 20]
set margin  [env_or STA_MARGIN 3.0]
set cap     [env_or STA_CAP 20000]

# ----------------------------------------------------------------------------
# Corner views
# ----------------------------------------------------------------------------
set cell_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
switch -- $corner {
  slow {
    set cell_lib  sg13g2_stdcell_slow_1p08V_125C.lib
    set sram_view slow_1p08V_125C
  }
  fast {
    set cell_lib  sg13g2_stdcell_fast_1p32V_m40C.lib
    set sram_view fast_1p32V_m55C
  }
  default {
    puts "STA FAIL unknown corner $corner"
    exit 1
  }
}

proc run_corner { } {
  global top netlist sdc corner out_dir count margin cap cell_dir cell_lib sram_dir sram_view

  need_file $netlist
  need_file $sdc
  need_file $cell_dir/$cell_lib
  file mkdir $out_dir

  read_liberty $cell_dir/$cell_lib

  # Macro views for every RAM cell the netlist instantiates
  set macros {}
  if { ![catch { exec grep -o -E {RM_IHPSG13_[0-9A-Za-z_]+} $netlist } found] } {
    set macros [lsort -unique $found]
  }
  foreach macro $macros {
    set lib $sram_dir/${macro}_${sram_view}.lib
    need_file $lib
    read_liberty $lib
  }
  puts "STA $corner macros [llength $macros]"

  read_verilog $netlist
  link_design $top
  read_sdc $sdc

  # Resets are unbuffered before placement, so recovery and removal wait for
  # the layout run and only data pins are timed here.
  set ::sta_recovery_removal_checks_enabled 0

  # Disjoint groups, the SRAM macros count as registers
  set registers [all_registers]
  group_path -name in2out -from [all_inputs] -to [all_outputs]
  group_path -name in2reg -from [all_inputs] -to $registers
  group_path -name reg2out -from $registers -to [all_outputs]
  group_path -name reg2reg -from $registers -to $registers

  set hier_file $out_dir/${corner}_hier.txt
  set fh [open $hier_file w]
  foreach cell [get_cells -hierarchical -filter "is_hierarchical==1" *] {
    puts $fh "[get_full_name $cell] [get_property $cell ref_name]"
  }
  close $fh

  # Worst endpoints
  report_checks -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack -format json > $out_dir/${corner}_setup_worst.json
  report_checks -path_delay min -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack -format json > $out_dir/${corner}_hold_worst.json
  foreach group {in2out in2reg reg2out reg2reg clk} {
    report_checks -path_delay max -path_group $group -group_path_count 1 \
      -format json > $out_dir/${corner}_setup_$group.json
  }

  # Register paths under the margin, one per endpoint
  report_checks -path_delay max -path_group reg2reg -group_path_count $cap \
    -endpoint_path_count 1 -slack_max $margin -sort_by_slack \
    -format json > $out_dir/${corner}_setup_margin.json

  # Endpoint counts
  set hold_ends [find_timing_paths -path_delay min -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0.0]
  set fh [open $out_dir/${corner}_counts.txt w]
  puts $fh "hold_endpoints_below_zero [llength $hold_ends]"
  close $fh

  report_checks -path_delay max -digits 3 -fields {fanout cap slew} \
    > $out_dir/${corner}_setup_worst.rpt
  report_checks -path_delay min -digits 3 > $out_dir/${corner}_hold_worst.rpt
  report_worst_slack -max -digits 3
  report_worst_slack -min -digits 3
  puts "STA $corner done"
}

if { [catch { run_corner } message] } {
  puts "STA FAIL $corner: $message"
  exit 1
}
exit 0
