# Kaimai-PCC reset tree timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc

set report_file $::env(KPC_RESET_REPORT)
set detail_file $::env(KPC_RESET_DETAIL)
set max_paths 1000000

proc stop {message} {
  puts "reset_timing: ERROR $message"
  exit 1
}

proc fmt_ps {value} {
  return [format %.2f $value]
}

# Check recovery and removal, which make synth turns off. Nothing from the
# synchronizer is cut here.
set sta_recovery_removal_checks_enabled 1
puts "reset_timing: estimating parasitics from placement"
estimate_parasitics -placement

set clock [get_clocks clk]
if {[llength $clock] != 1 || ![get_property $clock is_propagated]} {
  stop "clock clk is missing or not propagated"
}

# Find the synchronizer's output flop, the one that the other flop feeds
# through buffers and inverters
proc driving_cell {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    return ""
  }
  set driver [get_pins -quiet -of_objects $net -filter "direction==output"]
  if {[llength $driver] != 1} {
    return ""
  }
  set inst [get_cells -of_objects $driver]
  if {[get_property $inst is_buffer] || [get_property $inst is_inverter]} {
    return [driving_cell [get_pins -of_objects $inst -filter "direction==input"]]
  }
  return $inst
}

set sync_cells {}
foreach cell [get_cells -hierarchical *u_rst_sync*] {
  if {[llength [get_pins -quiet -of_objects $cell -filter "is_register_clock==1"]]} {
    lappend sync_cells $cell
  }
}
if {[llength $sync_cells] != 2} {
  stop "expected the 2 flops of u_rst_sync, found [llength $sync_cells]"
}
set sync_flop ""
foreach cell $sync_cells {
  set source [driving_cell [get_pins [get_full_name $cell]/D]]
  foreach other $sync_cells {
    if {$other ne $cell && $source ne "" && [get_full_name $source] eq [get_full_name $other]} {
      set sync_flop $cell
    }
  }
}
if {$sync_flop eq ""} {
  stop "no flop of u_rst_sync is fed by the other"
}
set sync_name [get_full_name $sync_flop]
puts "reset_timing: synchronizer output flop $sync_name"

# List the pins of a cell that carry recovery checks
array set async_pins_of {}
proc async_pins {inst} {
  global async_pins_of
  set ref [get_property $inst ref_name]
  if {![info exists async_pins_of($ref)]} {
    set names {}
    foreach pin [get_pins -of_objects $inst -filter "direction==input"] {
      foreach edge [get_timing_edges -to $pin] {
        if {[$edge role] eq "recovery"} {
          lappend names [get_property $pin lib_pin_name]
          break
        }
      }
    }
    set async_pins_of($ref) $names
  }
  return $async_pins_of($ref)
}

proc is_tree_cell {inst} {
  return [expr {[get_property $inst is_buffer] || [get_property $inst is_inverter]}]
}

# Walk the tree through buffers and inverters from the flop's outputs
puts "reset_timing: walking the reset tree"
set frontier {}
foreach pin [get_pins -of_objects $sync_flop -filter "direction==output"] {
  lappend frontier [list $pin 0]
}
set tree_buffers 0
set tree_inverters 0
set tree_depth 0
set tree_sinks 0
set gated_loads 0
set port_loads 0
array set gated_refs {}
array set sinks_at {}
while {[llength $frontier]} {
  set next {}
  foreach item $frontier {
    lassign $item driver level
    set net [get_nets -quiet -of_objects $driver]
    if {$net eq ""} {
      continue
    }
    incr port_loads [llength [get_ports -quiet -of_objects $net -filter "direction==output"]]
    foreach load [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set inst [get_cells -of_objects $load]
      set pin_name [get_property $load lib_pin_name]
      if {$pin_name in [async_pins $inst]} {
        if {![info exists sinks_at($level)]} {
          set sinks_at($level) 0
        }
        incr sinks_at($level)
        incr tree_sinks
        set tree_depth [expr {max($tree_depth, $level)}]
      } elseif {[is_tree_cell $inst]} {
        if {[get_property $inst is_inverter]} {
          incr tree_inverters
        } else {
          incr tree_buffers
        }
        foreach out [get_pins -of_objects $inst -filter "direction==output"] {
          lappend next [list $out [expr {$level + 1}]]
        }
      } else {
        incr gated_loads
        set ref [get_property $inst ref_name]
        if {![info exists gated_refs($ref)]} {
          set gated_refs($ref) 0
        }
        incr gated_refs($ref)
      }
    }
  }
  set frontier $next
}
if {$tree_sinks == 0} {
  stop "no reset pin is reached from $sync_name through buffers and inverters"
}

# Collect the worst path to every endpoint the synchronizer reaches
array set worst {}
array set count {}
array set arrival {}
array set timed_sinks {}
array set outputs {}
set corners $::env(CORNERS)
set roles {recovery removal setup hold {output setup} {output hold}}
set detail [open $detail_file w]
close $detail
foreach corner $corners {
  foreach min_max {max min} {
    puts "reset_timing: $corner $min_max paths from $sync_name"
    set paths [find_timing_paths -from $sync_flop -path_delay $min_max -scenes $corner \
      -group_path_count $max_paths -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      set role [$path check_role]
      set key "$corner,$role"
      set slack [get_property $path slack]
      set end [get_full_name [get_property $path endpoint]]
      if {![info exists count($key)]} {
        set count($key) 0
        set worst($key) [list $slack $end]
      }
      incr count($key)
      if {$slack < [lindex $worst($key) 0]} {
        set worst($key) [list $slack $end]
      }
      if {$role in {{output setup} {output hold}}} {
        set outputs([regsub -all {\[[0-9]+\]} $end {}],$end) 1
      }
      if {$role in {recovery removal}} {
        set timed_sinks($corner,$role,$end) 1
        set at [sta::format_time [$path data_arrival_time] 6]
        if {![info exists arrival($key)]} {
          set arrival($key) [list $at $at]
        }
        lassign $arrival($key) low high
        set arrival($key) [list [expr {min($low, $at)}] [expr {max($high, $at)}]]
      }
    }
  }
}

# Report the worst path of every check in full
foreach corner $corners {
  foreach role $roles {
    set key "$corner,$role"
    if {[info exists worst($key)]} {
      set min_max [expr {$role in {removal hold {output hold}} ? "min" : "max"}]
      set end [lindex $worst($key) 1]
      set end_object [get_pins -quiet $end]
      if {$end_object eq ""} {
        set end_object [get_ports $end]
      }
      puts "reset_timing: worst $role path at $corner to $end"
      report_checks -from $sync_flop -to $end_object -path_delay $min_max -scenes $corner \
        -format full_clock_expanded -fields {fanout cap slew} -digits 2 >> $detail_file
    }
  }
}

# Sort every reset pin of the design: timed from the synchronizer, tied,
# the synchronizer's own, or left untimed
puts "reset_timing: checking every asynchronous pin"
set async_total 0
set async_tied 0
set async_sync 0
set untimed {}
set sync_names [lmap cell $sync_cells {get_full_name $cell}]
foreach inst [get_cells -hierarchical *] {
  set names [async_pins $inst]
  if {[llength $names] == 0} {
    continue
  }
  set inst_name [get_full_name $inst]
  foreach name $names {
    incr async_total
    set pin [get_pins $inst_name/$name]
    set pin_name [get_full_name $pin]
    if {$inst_name in $sync_names} {
      incr async_sync
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    set tied 0
    if {$net ne ""} {
      foreach driver [get_pins -quiet -of_objects $net -filter "direction==output"] {
        set driver_inst [get_cells -of_objects $driver]
        if {[llength [get_pins -quiet -of_objects $driver_inst -filter "direction==input"]] == 0} {
          set tied 1
        }
      }
    }
    if {$tied} {
      incr async_tied
      continue
    }
    foreach corner $corners {
      foreach role {recovery removal} {
        if {![info exists timed_sinks($corner,$role,$pin_name)]} {
          lappend untimed "$pin_name $corner $role"
        }
      }
    }
  }
}
set sink_count [expr {$async_total - $async_tied - $async_sync}]

# Write the report
set out [open $report_file w]
puts $out "== Reset tree"
puts $out [format "%-22s %s" synchronizer_flop $sync_name]
puts $out [format "%-22s %d" reset_sinks $sink_count]
puts $out [format "%-22s %d" sinks_through_tree $tree_sinks]
puts $out [format "%-22s %d" tree_buffers $tree_buffers]
puts $out [format "%-22s %d" tree_inverters $tree_inverters]
puts $out [format "%-22s %d" tree_depth $tree_depth]
puts $out [format "%-22s %d" gated_load_pins $gated_loads]
puts $out [format "%-22s %d" output_port_loads $port_loads]
puts $out [format "%-22s %d" async_pins $async_total]
puts $out [format "%-22s %d" async_pins_tied $async_tied]
puts $out [format "%-22s %d" async_pins_synchronizer $async_sync]
puts $out [format "%-22s %d" untimed_checks [llength $untimed]]
foreach line [lrange $untimed 0 19] {
  puts $out "untimed $line"
}
set refs {}
foreach ref [lsort [array names gated_refs]] {
  lappend refs "$ref:$gated_refs($ref)"
}
puts $out [format "%-22s %s" gated_load_cells [join $refs " "]]
set levels {}
foreach level [lsort -integer [array names sinks_at]] {
  lappend levels "$level:$sinks_at($level)"
}
puts $out [format "%-22s %s" sinks_at_depth [join $levels " "]]
array set bits {}
foreach key [array names outputs] {
  set port [lindex [split $key ,] 0]
  if {![info exists bits($port)]} {
    set bits($port) 0
  }
  incr bits($port)
}
set ports {}
foreach port [lsort [array names bits]] {
  lappend ports "$port:$bits($port)"
}
puts $out [format "%-22s %s" output_bits_reached [join $ports " "]]
puts $out ""

puts $out "== Reset arrival at the sinks (ps)"
foreach corner $corners {
  foreach role {recovery removal} {
    set key "$corner,$role"
    if {[info exists arrival($key)]} {
      lassign $arrival($key) low high
      puts $out [format "arrival %-4s %-9s %9s %9s" $corner $role [fmt_ps $low] [fmt_ps $high]]
    }
  }
}
puts $out ""

puts $out "== Worst slack of paths from $sync_name (ps)"
puts $out [format "%-6s %-4s %-13s %9s %9s  %s" slack corner check worst endpoints endpoint]
foreach corner $corners {
  foreach role $roles {
    set key "$corner,$role"
    set label [string map {" " _} $role]
    if {[info exists worst($key)]} {
      lassign $worst($key) slack end
      puts $out [format "%-6s %-4s %-13s %9s %9d  %s" slack $corner $label [fmt_ps $slack] \
        $count($key) $end]
    } else {
      puts $out [format "%-6s %-4s %-13s %9s %9d  %s" slack $corner $label none 0 -]
    }
  }
}
puts $out ""

# Add the worst paths of the whole design, which the verdict leaves out
puts $out "== Whole design (ps)"
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $min_max -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      puts $out [format "design %-4s %-5s %9s" $corner $check none]
      continue
    }
    puts $out [format "design %-4s %-5s %9s  %s -> %s" $corner $check \
      [fmt_ps [get_property $path slack]] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}
puts $out ""
puts $out "reset_timing_report complete"
close $out
puts "reset_timing: report in $report_file"
