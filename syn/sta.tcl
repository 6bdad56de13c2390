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
set unit    [env_or MDT_UNIT mdt_top]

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
# Reset tree
# ----------------------------------------------------------------------------
proc name_set { pins } {
  set names [dict create]
  foreach pin $pins {
    dict set names [get_full_name $pin] 1
  }
  return $names
}

# Clock pin and the clock-to-output delay and transition of a flip-flop
proc clock_to_output { q_pin } {
  if { ![info exists ::clock_pins] } {
    set ::clock_pins [name_set [all_registers -clock_pins]]
  }
  foreach edge [get_timing_edges -to $q_pin] {
    set from [get_property $edge from_pin]
    if { [dict exists $::clock_pins [get_full_name $from]] } {
      return [list $from [get_property $edge delay_max_rise] [get_property $edge delay_max_fall] \
                [get_property $q_pin slew_max_rise] [get_property $q_pin slew_max_fall]]
    }
  }
  error "no clock-to-output arc at [get_full_name $q_pin]"
}

# Origin of a pin back through buffers and inverters, as a name and a pin:
# an output pin, an input port, a constant (1'b0 or 1'b1, no pin) or the
# drivers of a net with more than one
proc pin_source { sink } {
  for { set step 0 } { $step < 16 } { incr step } {
    set drivers {}
    foreach pin [get_fanin -to $sink -flat -pin_levels 1] {
      if { [get_full_name $pin] ne [get_full_name $sink]
           && ([get_property $pin is_port] || [get_property $pin direction] ne "input") } {
        lappend drivers $pin
      }
    }
    if { [llength $drivers] == 0 } {
      set value [sta::pin_sim_logic_value $sink]
      if { $value eq "0" || $value eq "1" } {
        return [list "1'b$value" {}]
      }
      return [list "an undriven net" {}]
    }
    if { [llength $drivers] > 1 } {
      return [list [join [lsort [lmap pin $drivers { get_full_name $pin }]] " and "] {}]
    }
    set driver [lindex $drivers 0]
    if { [get_property $driver is_port] } {
      return [list [get_full_name $driver] $driver]
    }
    set cell [get_cells -of_objects $driver]
    set lib_cell [get_lib_cells -of_objects $cell]
    if { ![get_property $lib_cell is_buffer] && ![get_property $lib_cell is_inverter] } {
      return [list [get_full_name $driver] $driver]
    }
    set sink [get_pins -of_objects $cell -filter "direction==input"]
  }
  error "buffer or inverter chain longer than 16 cells at [get_full_name $sink]"
}

proc lib_pin_of { cell lib_pin } {
  foreach pin [get_pins -of_objects $cell] {
    if { [get_property $pin lib_pin_name] eq $lib_pin } {
      return $pin
    }
  }
  return {}
}

# Pin of the flip-flop of a lib cell with the smallest load on it, the
# reference of an ideal net when the synchronizer has no flop of that cell
proc light_reference { lib_cell lib_pin } {
  set key $lib_cell/$lib_pin
  if { [info exists ::light_reference($key)] } {
    return $::light_reference($key)
  }
  set scene [sta::cmd_scene]
  set best {}
  set best_load 0.0
  foreach cell [all_registers -edge_triggered] {
    if { [get_property $cell ref_name] ne $lib_cell } {
      continue
    }
    set pin [lib_pin_of $cell $lib_pin]
    if { $pin eq "" } {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    set load 0.0
    if { [llength $net] == 1 } {
      set load [$net capacitance $scene max]
    }
    if { $best eq "" || $load < $best_load } {
      set best $pin
      set best_load $load
    }
  }
  if { $best eq "" } {
    error "no flip-flop of $lib_cell with a pin $lib_pin to model an ideal reset net"
  }
  set ::light_reference($key) $best
  return $best
}

# Worst slack, checked endpoints and endpoints below a bound, from one source
proc reset_checks { kind delay group source from ends margin } {
  if { [llength $ends] == 0 } {
    return "$kind\t$group\t$source\t0\t0\t-\t-\t0\t0"
  }
  set paths [find_timing_paths -path_delay $delay -from $from -to $ends \
    -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return "$kind\t$group\t$source\t[llength $ends]\t0\t-\t-\t0\t0"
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
  return [format "%s\t%s\t%s\t%d\t%d\t%.3f\t%s\t%d\t%d" $kind $group $source [llength $ends] \
            [llength $paths] [get_property $worst slack] $endpoint $below_margin $below_zero]
}

# Level of every timed reset pin with each source output held at the
# value of the reset asserted (0) or released (1). Q_N of a stage holds the
# inverse. A pin whose level differs from the expected one is written as a
# row of the given kind.
proc write_reset_levels { fh kind released outputs root timed origin } {
  set held {}
  foreach {label from} $outputs {
    set value $released
    if { $label ne $root && [string match "*N" [get_property $from lib_pin_name]] } {
      set value [expr { 1 - $released }]
    }
    set_case_analysis $value $from
    lappend held $from
  }
  foreach pin $timed {
    set expected $released
    if { ![string match "*B" [get_property $pin lib_pin_name]]
         && ![string match "*N" [get_property $pin lib_pin_name]] } {
      set expected [expr { 1 - $released }]
    }
    set value [sta::pin_sim_logic_value $pin]
    if { $value ne $expected } {
      set name [get_full_name $pin]
      puts $fh "$kind\t$name\t[lindex [dict get $origin $name] 0]\t$value\t$expected"
    }
  }
  foreach from $held {
    unset_case_analysis $from
  }
}

# Root of the reset tree: the output flip-flop of the synchronizer at the
# top, the rst_n port in a unit run
proc reset_root { fh unit } {
  set instances {}
  foreach cell [get_cells -hierarchical -filter "is_hierarchical==1" *] {
    if { [cell_module $cell] eq "mdt_rst_sync" } {
      lappend instances [get_full_name $cell]
    }
  }
  if { $unit ne "mdt_top" } {
    if { [llength $instances] != 0 } {
      error "the unit $unit holds [llength $instances] instances of mdt_rst_sync"
    }
    set port [get_ports -quiet rst_n]
    if { [llength $port] != 1 } {
      error "the unit $unit has no port rst_n"
    }
    puts $fh "root\tport\trst_n\t$unit"
    return [list rst_n $port $port {} ""]
  }
  if { [llength $instances] != 1 } {
    error "[llength $instances] instances of mdt_rst_sync"
  }
  set sync [lindex $instances 0]
  set register_outputs [name_set [all_registers -output_pins]]

  # Output flip-flop and first flip-flop of the synchronizer
  lassign [trace_driver [get_pins $sync/rst_sync_n]] count driver ref_name buffers
  if { $count != 1 || $buffers ne "" || ![dict exists $register_outputs $driver] } {
    error "$sync/rst_sync_n is not driven straight from a flip-flop"
  }
  set driver_pin [get_pins $driver]
  set driver_cell [get_cells -of_objects $driver_pin]
  set first {}
  foreach pin [get_pins -of_objects $driver_cell -filter "direction==input"] {
    lassign [pin_source $pin] source source_pin
    if { $source_pin ne "" && [dict exists $register_outputs $source] && $source ne $driver } {
      set first [get_cells -of_objects $source_pin]
    }
  }
  if { $first eq "" || [get_property $first ref_name] ne $ref_name } {
    error "the synchronizer output $driver has no first flip-flop of the same cell"
  }
  puts $fh "root\tsynchronizer\t$sync\t$driver\t$ref_name"
  lassign [clock_to_output $driver_pin] clock
  return [list $driver $driver_pin $clock $first "$sync/"]
}

# Recovery and removal of every reset pin, from the root of the reset tree
# to the pins it reaches directly and from each unit reset stage to the pins
# behind it. Before placement a reset net has no buffer tree, so the
# flip-flop that drives it takes the clock-to-output delay and transition of
# a lightly loaded flip-flop of the same lib cell, and the net itself has no
# delay. A unit reset stage is a clocked flip-flop reset from the root whose
# output reaches other reset pins.
proc write_reset_timing { path report margin unit } {
  set fh [open $path w]
  puts $fh "margin\t$margin"
  lassign [reset_root $fh $unit] root root_pin root_from first sync_prefix

  set async_pins [all_registers -async_pins]
  set async [name_set $async_pins]
  set clocked [name_set [all_registers -clock [all_clocks] -async_pins]]
  set data_pins [name_set [all_registers -data_pins]]
  set register_outputs [name_set [all_registers -output_pins]]

  # Sources of every reached reset pin, the root first
  set origin [dict create]
  set data [dict create]
  set root_ends [get_fanout -from $root_pin -flat -endpoints_only]
  foreach pin $root_ends {
    set name [get_full_name $pin]
    if { [dict exists $async $name] } {
      dict lappend origin $name $root
    } else {
      dict set data $name 1
    }
  }

  # Unit reset stages, flip-flops only: a latch on the tree would pass the
  # reset through while open
  set stages [dict create]
  set stage_of [dict create]
  set outputs [list $root $root_pin]
  set flops [name_set [all_registers -edge_triggered]]
  foreach pin $root_ends {
    if { ![dict exists $clocked [get_full_name $pin]]
         || ![dict exists $flops [get_full_name [get_cells -of_objects $pin]]] } {
      continue
    }
    set cell [get_cells -of_objects $pin]
    set cell_name [get_full_name $cell]
    if { [dict exists $stages $cell_name] } {
      continue
    }
    foreach output [get_pins -of_objects $cell -filter "direction==output"] {
      set ends [get_fanout -from $output -flat -endpoints_only]
      set reset_ends {}
      foreach end $ends {
        if { [dict exists $async [get_full_name $end]] } {
          lappend reset_ends $end
        }
      }
      if { [llength $reset_ends] == 0 } {
        continue
      }
      set label [get_full_name $output]
      dict lappend stages $cell_name $output
      dict set stage_of $label $cell_name
      lappend outputs $label $output
      foreach end $ends {
        set name [get_full_name $end]
        if { [dict exists $async $name] } {
          dict lappend origin $name $label
        } else {
          dict set data $name 1
        }
      }
    }
  }

  # Data input of each stage
  foreach cell_name [dict keys $stages] {
    set cell [get_cells -of_objects [lindex [dict get $stages $cell_name] 0]]
    set data_source "1'b1"
    foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
      set name [get_full_name $pin]
      if { [dict exists $data_pins $name] && ![dict exists $async $name]
           && [sta::pin_sim_logic_value $pin] ne "1" } {
        set data_source [lindex [pin_source $pin] 0]
        break
      }
    }
    set names [lmap output [dict get $stages $cell_name] { get_full_name $output }]
    puts $fh "stage\t$cell_name\t[get_property $cell ref_name]\t[join $names ,]\t$data_source"
  }

  # A stage must be cleared by the root, so that its Q is 0 in reset. A set
  # pin from the root would leave the unit released.
  foreach cell_name [dict keys $stages] {
    set cell [get_cells -of_objects [lindex [dict get $stages $cell_name] 0]]
    foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
      set name [get_full_name $pin]
      if { [dict exists $origin $name] && [lsearch -exact [dict get $origin $name] $root] >= 0
           && ![string match "*RESET*" [get_property $pin lib_pin_name]] } {
        puts $fh "preset\t$cell_name\t$name"
      }
    }
  }

  # Cells between each source and its reset pins. An input of such a cell
  # from outside the reset tree is one more source of every pin behind it.
  set tree [dict create]
  foreach {label from} $outputs {
    foreach pin [get_fanout -from $from -flat] {
      dict set tree [get_full_name $pin] 1
    }
  }
  set listed [dict create]
  foreach {label from} $outputs {
    foreach pin [get_fanout -from $from -flat] {
      if { [get_property $pin is_port] || [get_property $pin is_hierarchical]
           || [get_property $pin direction] ne "output" || [get_full_name $pin] eq $label } {
        continue
      }
      set cell [get_cells -of_objects $pin]
      set cell_name [get_full_name $cell]
      if { [dict exists $listed $cell_name] } {
        continue
      }
      dict set listed $cell_name 1
      puts $fh "cell\t$cell_name\t[get_property $cell ref_name]\t$label"
      foreach input [get_pins -of_objects $cell -filter "direction==input"] {
        if { [dict exists $tree [get_full_name $input]] } {
          continue
        }
        set value [sta::pin_sim_logic_value $input]
        if { $value eq "0" || $value eq "1" } {
          continue
        }
        set foreign [lindex [pin_source $input] 0]
        foreach end [get_fanout -from $pin -flat -endpoints_only] {
          set name [get_full_name $end]
          if { [dict exists $async $name] } {
            dict lappend origin $name $foreign
          }
        }
      }
    }
  }
  foreach name [lsort [dict keys $data]] {
    puts $fh "data\t$name"
  }

  # Every asynchronous pin by its source
  set counts [dict create direct 0 behind 0 unclocked 0 synchronizer 0 tied 0 other 0]
  set direct_ends {}
  set behind_ends [dict create]
  foreach pin $async_pins {
    set name [get_full_name $pin]
    if { [dict exists $origin $name] } {
      set labels [lsort -unique [dict get $origin $name]]
      if { [llength $labels] > 1 } {
        dict incr counts other
        puts $fh "two\t$name\t[join $labels ,]"
      } elseif { ![dict exists $clocked $name] } {
        dict incr counts unclocked
      } elseif { [lindex $labels 0] eq $root } {
        dict incr counts direct
        lappend direct_ends $pin
      } elseif { [dict exists $stage_of [lindex $labels 0]] } {
        dict incr counts behind
        dict lappend behind_ends [dict get $stage_of [lindex $labels 0]] $pin
      } else {
        dict incr counts other
        puts $fh "other\t$name\t[lindex $labels 0]"
      }
    } elseif { $sync_prefix ne "" && [string first $sync_prefix $name] == 0 } {
      dict incr counts synchronizer
    } elseif { [sta::pin_sim_logic_value $pin] eq "1" } {
      dict incr counts tied
    } else {
      # A flip-flop reset from a stage that drives reset pins is a second
      # stage in a row
      dict incr counts other
      lassign [pin_source $pin] source source_pin
      set first_stage ""
      if { $source_pin ne "" && [dict exists $register_outputs $source] } {
        foreach reset [get_pins -of_objects [get_cells -of_objects $source_pin]] {
          set reset_name [get_full_name $reset]
          if { [dict exists $origin $reset_name] } {
            set labels [lsort -unique [dict get $origin $reset_name]]
            if { [llength $labels] == 1 && [dict exists $stage_of [lindex $labels 0]] } {
              set first_stage [dict get $stage_of [lindex $labels 0]]
            }
          }
        }
      }
      if { $first_stage ne "" } {
        puts $fh "second\t$name\t$source\t$first_stage"
      } else {
        puts $fh "other\t$name\t$source"
      }
    }
  }
  foreach kind {direct behind unclocked synchronizer tied other} {
    puts $fh "async\t$kind\t[dict get $counts $kind]"
  }

  # Sense of every timed pin. With each source held asserted the pins it
  # drives must be asserted, and with each source released they must be
  # released: an inverted path would free a unit while its source still
  # holds it in reset, and a pin that never releases keeps the unit in reset.
  set timed [concat $direct_ends {*}[dict values $behind_ends]]
  write_reset_levels $fh sense 0 $outputs $root $timed $origin
  write_reset_levels $fh release 1 $outputs $root $timed $origin

  # Pins behind each stage, for the check that a stage resets its own unit
  dict for {cell_name pins} $behind_ends {
    foreach pin $pins {
      puts $fh "behind\t$cell_name\t[get_full_name $pin]"
    }
  }

  # Ideal nets, every reference is timed before any value is assigned
  set models {}
  if { $first ne "" } {
    lappend models $root_pin [lib_pin_of $first [get_property $root_pin lib_pin_name]]
  }
  foreach {label output} [lrange $outputs 2 end] {
    set cell [get_cells -of_objects $output]
    set lib_cell [get_property $cell ref_name]
    set lib_pin [get_property $output lib_pin_name]
    if { $first ne "" && [get_property $first ref_name] eq $lib_cell } {
      set reference [lib_pin_of $first $lib_pin]
    } else {
      set reference [light_reference $lib_cell $lib_pin]
    }
    lappend models $output $reference
  }
  set values {}
  foreach {pin reference} $models {
    if { $reference eq "" } {
      error "no reference pin for the ideal net at [get_full_name $pin]"
    }
    lappend values [lrange [clock_to_output $reference] 1 end]
  }
  foreach {pin reference} $models value $values {
    lassign $value delay_rise delay_fall slew_rise slew_fall
    lassign [clock_to_output $pin] clock
    set_assigned_delay -cell -rise -from $clock -to $pin $delay_rise
    set_assigned_delay -cell -fall -from $clock -to $pin $delay_fall
    set_assigned_transition -rise $slew_rise $pin
    set_assigned_transition -fall $slew_fall $pin
    puts $fh [format "model\t%s\t%s\t%.4f\t%.4f\t%.4f\t%.4f" [get_full_name $pin] \
                [get_full_name $reference] $delay_rise $delay_fall $slew_rise $slew_fall]
  }

  # One search per source and check
  set ::sta_recovery_removal_checks_enabled 1
  set stage_clocks {}
  set stage_ends {}
  foreach cell_name [dict keys $stages] {
    lassign [clock_to_output [lindex [dict get $stages $cell_name] 0]] clock
    lappend stage_clocks $cell_name $clock
  }
  foreach {kind delay} {recovery max removal min} {
    puts $fh [reset_checks $kind $delay root $root $root_from $direct_ends $margin]
    foreach {cell_name clock} $stage_clocks {
      set ends {}
      if { [dict exists $behind_ends $cell_name] } {
        set ends [dict get $behind_ends $cell_name]
      }
      puts $fh [reset_checks $kind $delay stage $cell_name $clock $ends $margin]
    }
  }
  if { [llength $direct_ends] > 0 } {
    report_checks -path_delay max -from $root_from -to $direct_ends -digits 3 \
      -fields {fanout cap slew} > ${report}_recovery.rpt
    report_checks -path_delay min -from $root_from -to $direct_ends -digits 3 \
      -fields {fanout cap slew} > ${report}_removal.rpt
  }
  set ends [concat {*}[dict values $behind_ends]]
  if { [llength $ends] > 0 } {
    set clocks [lmap {cell_name clock} $stage_clocks { set clock }]
    report_checks -path_delay max -from $clocks -to $ends -digits 3 \
      -fields {fanout cap slew} > ${report}_recovery_stages.rpt
    report_checks -path_delay min -from $clocks -to $ends -digits 3 \
      -fields {fanout cap slew} > ${report}_removal_stages.rpt
  }
  close $fh
}

proc run_corner { } {
  global top netlist sdc corner out_dir count margin cap checks unit cell_dir cell_lib sram_dir \
    sram_view

  # A unit run times the netlist of that unit alone, its rst_n is the root
  # of the reset tree and the drivers of its inputs are outside
  if { $checks && $unit ne "mdt_top" && $top ne $unit } {
    error "the checks of a unit run need STA_TOP $top to be the unit $unit"
  }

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

  # Recovery and removal are timed after the data paths, on ideal reset
  # nets (write_reset_timing)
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
    if { $unit eq "mdt_top" } {
      write_flop_inputs $out_dir/${corner}_flop_inputs.txt
      write_reset_loads $out_dir/${corner}_reset_loads.txt
    } else {
      foreach name {flop_inputs reset_loads} {
        set fh [open $out_dir/${corner}_$name.txt w]
        puts $fh "unit\t$unit"
        close $fh
      }
    }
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
    write_reset_timing $out_dir/${corner}_reset.txt $out_dir/${corner} $margin $unit
    puts "STA $corner reset written"
  }
  puts "STA $corner done"
}

if { [catch { run_corner } message] } {
  puts "STA FAIL $corner: $message"
  exit 1
}
exit 0
