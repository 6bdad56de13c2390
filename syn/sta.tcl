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

# Follow a pin back through buffers and inverters to the output pin that
# drives it. A constant has no timing arc back to its tie cell and is given
# as 1'b0 or 1'b1.
proc trace_driver { sink } {
  set buffers {}
  for { set step 0 } { $step < 16 } { incr step } {
    set drivers {}
    foreach pin [get_fanin -to $sink -flat -pin_levels 1] {
      if { $pin ne $sink && [get_property $pin direction] ne "input" } {
        lappend drivers $pin
      }
    }
    if { [llength $drivers] == 0 } {
      set value [sta::pin_sim_logic_value $sink]
      if { $value eq "0" || $value eq "1" } {
        return [list 1 "1'b$value" constant $buffers]
      }
    }
    if { [llength $drivers] != 1 } {
      return [list [llength $drivers] "-" "-" $buffers]
    }
    set driver [lindex $drivers 0]
    set cell [get_cells -of_objects $driver]
    set lib_cell [get_lib_cells -of_objects $cell]
    if { ![get_property $lib_cell is_buffer] && ![get_property $lib_cell is_inverter] } {
      return [list 1 [get_full_name $driver] [get_property $cell ref_name] $buffers]
    }
    lappend buffers [get_full_name $cell]
    set sink [get_pins -of_objects $cell -filter "direction==input"]
  }
  error "buffer or inverter chain longer than 16 cells at [get_full_name $sink]"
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
          # A bit that nothing reads inside the unit has no timing path
          set inner [get_nets -quiet $name]
          if { [llength $inner] == 1 && [llength [get_pins -quiet -of_objects $inner]] == 0 } {
            puts $fh "input\t$name\t1\t-\tunloaded\t0\t-"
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

# ----------------------------------------------------------------------------
# Synchronized reset
# ----------------------------------------------------------------------------
# Clock pin and the clock-to-output delay and transition of a flip-flop
proc clock_to_output { q_pin } {
  set clock_pins [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set clock_pins [get_full_name $pin] 1
  }
  foreach edge [get_timing_edges -to $q_pin] {
    set from [get_property $edge from_pin]
    if { [dict exists $clock_pins [get_full_name $from]] } {
      return [list $from [get_property $edge delay_max_rise] [get_property $edge delay_max_fall] \
                [get_property $q_pin slew_max_rise] [get_property $q_pin slew_max_fall]]
    }
  }
  error "no clock-to-output arc at [get_full_name $q_pin]"
}

# Worst slack, checked endpoints and endpoints below a bound
proc reset_checks { kind delay ends margin } {
  set paths [find_timing_paths -path_delay $delay -to $ends -group_path_count 10000000 \
    -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return "$kind\t0\t-\t-\t0\t0"
  }
  set below_margin 0
  set below_zero 0
  foreach path $paths {
    set slack [get_property $path slack]
    if { $slack < $margin } {
      incr below_margin
    }
    if { $slack < 0.0 } {
      incr below_zero
    }
  }
  set worst [lindex $paths 0]
  set endpoint [get_full_name [get_property $worst endpoint]]
  return [format "%s\t%d\t%.3f\t%s\t%d\t%d" $kind [llength $paths] \
            [get_property $worst slack] $endpoint $below_margin $below_zero]
}

# Recovery and removal from the synchronizer output. The reset net has no
# buffer tree before placement and drives every reset pin, so its driver
# takes the delay and transition of the synchronizer's first flip-flop,
# the same cell with one load, and the net itself has no delay.
proc write_reset_timing { path report margin } {
  set instances {}
  foreach cell [get_cells -hierarchical -filter "is_hierarchical==1" *] {
    if { [cell_module $cell] eq "mdt_rst_sync" } {
      lappend instances [get_full_name $cell]
    }
  }
  if { [llength $instances] != 1 } {
    error "[llength $instances] instances of mdt_rst_sync"
  }
  set sync [lindex $instances 0]
  set register_outputs [dict create]
  foreach pin [all_registers -output_pins] {
    dict set register_outputs [get_full_name $pin] 1
  }

  # Output flip-flop and first flip-flop of the synchronizer
  lassign [trace_driver [get_pins $sync/rst_sync_n]] count driver ref_name buffers
  if { $count != 1 || $buffers ne "" || ![dict exists $register_outputs $driver] } {
    error "$sync/rst_sync_n is not driven straight from a flip-flop"
  }
  set driver_pin [get_pins $driver]
  set driver_cell [get_cells -of_objects $driver_pin]
  set first {}
  foreach pin [get_pins -of_objects $driver_cell -filter "direction==input"] {
    lassign [trace_driver $pin] count source source_ref buffers
    if { $count == 1 && [dict exists $register_outputs $source] && $source ne $driver } {
      set first $source
      set first_ref $source_ref
    }
  }
  if { $first eq "" || $first_ref ne $ref_name } {
    error "the synchronizer output $driver has no first flip-flop of the same cell"
  }

  # Ideal reset net
  set fh [open $path w]
  lassign [clock_to_output [get_pins $first]] first_clock delay_rise delay_fall slew_rise slew_fall
  lassign [clock_to_output $driver_pin] driver_clock
  set_assigned_delay -cell -rise -from $driver_clock -to $driver_pin $delay_rise
  set_assigned_delay -cell -fall -from $driver_clock -to $driver_pin $delay_fall
  set_assigned_transition -rise $slew_rise $driver_pin
  set_assigned_transition -fall $slew_fall $driver_pin
  puts $fh "margin\t$margin"

  # Where every asynchronous pin is driven from
  set reached [dict create]
  foreach pin [get_fanout -from $driver_pin -flat -endpoints_only] {
    dict set reached [get_full_name $pin] 1
  }
  puts $fh "synchronizer\t$sync\t$driver\t$ref_name"
  puts $fh [format "model\t%s\t%.4f\t%.4f\t%.4f\t%.4f" $first $delay_rise $delay_fall \
              $slew_rise $slew_fall]
  set clocked [dict create]
  foreach pin [all_registers -clock [all_clocks] -async_pins] {
    dict set clocked [get_full_name $pin] 1
  }
  set ends {}
  set counts [dict create synchronized 0 unclocked 0 synchronizer 0 tied 0 other 0]
  foreach pin [all_registers -async_pins] {
    set name [get_full_name $pin]
    if { [dict exists $reached $name] } {
      dict unset reached $name
      if { [dict exists $clocked $name] } {
        dict incr counts synchronized
        lappend ends $pin
      } else {
        dict incr counts unclocked
      }
    } elseif { [string first "$sync/" $name] == 0 } {
      dict incr counts synchronizer
    } elseif { [sta::pin_sim_logic_value $pin] eq "1" } {
      dict incr counts tied
    } else {
      dict incr counts other
      set sources {}
      foreach source [get_fanin -to $pin -flat -pin_levels 1] {
        if { [get_full_name $source] ne $name } {
          lappend sources [get_full_name $source]
        }
      }
      puts $fh "other\t$name\t[join $sources ,]"
    }
  }
  foreach name [lsort [dict keys $reached]] {
    puts $fh "data\t$name"
  }
  foreach kind {synchronized unclocked synchronizer tied other} {
    puts $fh "async\t$kind\t[dict get $counts $kind]"
  }

  # Cells between the synchronizer and the reset pins
  foreach pin [get_fanout -from $driver_pin -flat] {
    if { [get_property $pin is_hierarchical] || [get_property $pin direction] ne "output" } {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if { [get_full_name $pin] ne $driver } {
      puts $fh "cell\t[get_full_name $cell]\t[get_property $cell ref_name]"
    }
  }

  set ::sta_recovery_removal_checks_enabled 1
  if { [llength $ends] > 0 } {
    puts $fh [reset_checks recovery max $ends $margin]
    puts $fh [reset_checks removal min $ends $margin]
    report_checks -path_delay max -to $ends -digits 3 -fields {fanout cap slew} > ${report}_recovery.rpt
    report_checks -path_delay min -to $ends -digits 3 -fields {fanout cap slew} > ${report}_removal.rpt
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

  # Recovery and removal are timed after the data paths, on an ideal reset
  # net (write_reset_timing)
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

  # The data paths above are timed without the reset pins
  if { $checks } {
    write_reset_timing $out_dir/${corner}_reset.txt $out_dir/${corner} $margin
    puts "STA $corner reset written"
  }
  puts "STA $corner done"
}

if { [catch { run_corner } message] } {
  puts "STA FAIL $corner: $message"
  exit 1
}
exit 0
