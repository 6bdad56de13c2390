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
set checks  [env_or STA_CHECKS 0]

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

proc cell_module { cell } {
  return [lindex [split [string trimleft [get_property $cell ref_name] "\\"] "\$"] 0]
}

# Follow a pin back through buffers to the output pin that drives it
proc trace_driver { sink } {
  set buffers {}
  for { set step 0 } { $step < 16 } { incr step } {
    set drivers {}
    foreach pin [get_fanin -to $sink -flat -pin_levels 1] {
      if { $pin ne $sink && [get_property $pin direction] ne "input" } {
        lappend drivers $pin
      }
    }
    if { [llength $drivers] != 1 } {
      return [list [llength $drivers] "-" "-" $buffers]
    }
    set driver [lindex $drivers 0]
    set cell [get_cells -of_objects $driver]
    set lib_cell [get_lib_cells -of_objects $cell]
    if { ![get_property $lib_cell is_buffer] } {
      return [list 1 [get_full_name $driver] [get_property $cell ref_name] $buffers]
    }
    lappend buffers [get_full_name $cell]
    set sink [get_pins -of_objects $cell -filter "direction==input"]
  }
  error "buffer chain longer than 16 cells at [get_full_name $sink]"
}

# Flop-driven unit inputs named by flop_inputs() in the SDC
proc write_flop_inputs { path } {
  if { ![array exists ::flop_inputs] } {
    error "the SDC defines no flop_inputs"
  }
  set flop_outputs [dict create]
  foreach pin [all_registers -clock [all_clocks] -edge_triggered -output_pins] {
    dict set flop_outputs [get_full_name $pin] 1
  }
  set fh [open $path w]
  foreach unit [lsort [array names ::flop_inputs]] {
    set instances {}
    foreach cell [get_cells -hierarchical -filter "is_hierarchical==1" *] {
      if { [cell_module $cell] eq $unit } {
        lappend instances [get_full_name $cell]
      }
    }
    puts $fh "class\t$unit\t[llength $instances]\t[join $::flop_inputs($unit) ,]"
    foreach instance [lsort $instances] {
      foreach port $::flop_inputs($unit) {
        # A bus port gives one row per bit
        set pins [get_pins -quiet $instance/$port]
        if { [llength $pins] == 0 } {
          puts $fh "input\t$instance/$port\t0\t-\t-\t0\t-"
          continue
        }
        foreach pin $pins {
          set name [get_full_name $pin]
          if { [get_property $pin direction] ne "input" } {
            puts $fh "input\t$name\t0\t-\t-\t0\t-"
            continue
          }
          lassign [trace_driver $pin] count driver ref_name buffers
          set flop [dict exists $flop_outputs $driver]
          if { $buffers eq "" } {
            set buffers "-"
          }
          puts $fh "input\t$name\t$count\t$driver\t$ref_name\t$flop\t[join $buffers ,]"
        }
      }
    }
  }
  close $fh
}

# Lib cell and lib pin of every pin that check_setup lists, for the waivers
# that name lib cells
proc write_item_cells { report path } {
  set in [open $report r]
  set fh [open $path w]
  while { [gets $in line] >= 0 } {
    if { ![string match "  *" $line] } {
      continue
    }
    set name [string trim $line]
    set pin [get_pins -quiet $name]
    if { [llength $pin] != 1 } {
      continue
    }
    set cell [get_cells -of_objects $pin]
    puts $fh "$name\t[get_property $cell ref_name]\t[get_property $pin lib_pin_name]"
  }
  close $in
  close $fh
}

# Loads of rst_n, whose paths the SDC declares false
proc write_reset_loads { path } {
  set async_pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set port [get_ports rst_n]
  if { [llength $port] != 1 } {
    error "no port rst_n"
  }
  set fh [open $path w]
  foreach pin [get_fanout -from $port -flat -pin_levels 1] {
    set name [get_full_name $pin]
    if { [string first / $name] > 0 } {
      puts $fh "$name\t[dict exists $async_pins $name]"
    }
  }
  close $fh
}

proc run_corner { } {
  global top netlist sdc corner out_dir count margin cap checks cell_dir cell_lib sram_dir sram_view

  foreach file $netlist {
    need_file $file
  }
  need_file $sdc
  need_file $cell_dir/$cell_lib
  file mkdir $out_dir

  read_liberty $cell_dir/$cell_lib

  # Macro views for every RAM cell the netlist instantiates
  set macros {}
  if { ![catch { exec grep -h -o -E {RM_IHPSG13_[0-9A-Za-z_]+} {*}$netlist } found] } {
    set macros [lsort -unique $found]
  }
  foreach macro $macros {
    set lib $sram_dir/${macro}_${sram_view}.lib
    need_file $lib
    read_liberty $lib
  }
  puts "STA $corner macros [llength $macros]"

  foreach file $netlist {
    read_verilog $file
  }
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

  # Unconstrained endpoints, unclocked registers and loops
  if { $checks } {
    check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
      -multiple_clock -no_clock -loops -generated_clocks > $out_dir/${corner}_check_setup.txt
    write_item_cells $out_dir/${corner}_check_setup.txt $out_dir/${corner}_item_cells.txt
    set fh [open $out_dir/${corner}_endpoints.txt w]
    puts $fh "register_data_pins [llength [all_registers -data_pins]]"
    puts $fh "input_ports [llength [all_inputs]]"
    puts $fh "output_ports [llength [all_outputs]]"
    close $fh
    write_flop_inputs $out_dir/${corner}_flop_inputs.txt
    write_reset_loads $out_dir/${corner}_reset_loads.txt
    puts "STA $corner checks written"
  }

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
