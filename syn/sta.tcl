# Kaimai-PCC timing of the synthesized netlist

set netlist $::env(KPC_NETLIST)
set sdc     $::env(KPC_SDC)
set report  $::env(KPC_REPORT)
set detail  $::env(KPC_DETAIL)
set top     kpc_top

# Load the slow corner and the netlist
puts "sta: reading [llength $::env(KPC_LIBS)] Liberty files"
foreach lib $::env(KPC_LIBS) {
  read_liberty $lib
}
puts "sta: linking $netlist"
read_verilog $netlist
link_design $top
read_sdc $sdc

# Time data pins only, and nothing from the synchronized reset. Before placement
# that reset is one unbuffered net to every flop, so its delay means nothing yet.
# make reset-timing builds and times that net on the placed reduced top. The
# unit layouts time rst_ni only as an input port.
set sta_recovery_removal_checks_enabled 0
set reset_regs [get_cells -hierarchical u_rst_sync*q_o*]
if {[llength $reset_regs] == 0} {
  puts "sta: ERROR no synchronized reset register found"
  exit 1
}
set_false_path -from $reset_regs

# Name the unit of a pin or instance by the first u_ level in its path
proc unit_of {name {outside port}} {
  if {[regexp {(?:^|[/.])u_([A-Za-z0-9_]+)} $name -> unit]} {
    return $unit
  }
  if {[string first / $name] < 0} {
    return $outside
  }
  return top
}

# Name the wrapper module a cell sits in, or nothing. Small wrappers are
# flattened into their unit, so they are found by instance name.
proc wrapper_of {name} {
  set levels [split $name {/.}]
  if {[lsearch -exact $levels u_rst_sync] >= 0} {
    return kpc_rst_sync
  }
  if {[lsearch -exact $levels u_sync] >= 0} {
    return kpc_sync
  }
  if {[lsearch -exact $levels u_ring] >= 0 || [lsearch -exact $levels u_counters] >= 0} {
    return kpc_ram_sp
  }
  return ""
}

# Format seconds, or a path slack already in picoseconds
proc fmt_ps {value} {
  return [format %.1f [expr {$value * 1e12}]]
}

proc fmt_path_ps {value} {
  return [format %.1f $value]
}


set out [open $report a]
set failed 0

# Check the constraints cover every register, port and endpoint
puts "sta: checking constraints"
set check_file $detail.check
set clean [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops -multiple_clock -generated_clocks > $check_file]
puts $out "== Constraint checks"
if {$clean} {
  puts $out "No unclocked register, port without delay, unconstrained endpoint or loop"
} else {
  set failed 1
  set check_in [open $check_file r]
  set lines [split [read $check_in] \n]
  close $check_in
  puts $out [join [lrange $lines 0 39] \n]
}
file delete $check_file
puts $out ""

# Summary
puts "sta: summary"
set wns [sta::worst_slack_cmd max]
set tns [sta::total_negative_slack_cmd max]
set endpoint_count [sta::endpoint_count]
set violations [sta::endpoint_violation_count max]
if {$endpoint_count == 0} {
  puts "sta: ERROR no timed endpoint"
  exit 1
}
puts $out "== Summary"
puts $out [format "%-28s %s ps" "Worst setup slack" [fmt_ps $wns]]
puts $out [format "%-28s %s ps" "Total negative slack" [fmt_ps $tns]]
puts $out [format "%-28s %d of %d" "Violating endpoints" $violations $endpoint_count]
puts $out ""

# Collect the worst path to every endpoint
puts "sta: collecting the worst path to each of $endpoint_count endpoints"
set paths [find_timing_paths -path_delay max -group_path_count $endpoint_count \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  puts "sta: ERROR no path found"
  exit 1
}
set rows {}
foreach path $paths {
  set start_pin [get_property $path startpoint]
  set end_pin [get_property $path endpoint]
  set start [get_full_name $start_pin]
  set end [get_full_name $end_pin]
  set slack [get_property $path slack]
  set depth [expr {[llength [get_property $path points]] / 2}]
  lappend rows [list $slack [unit_of $start] [unit_of $end] $start $end $depth $start_pin $end_pin]
}
set rows [lsort -real -index 0 $rows]

# List the worst paths, one per endpoint register with bit indices dropped
puts $out "== Worst 20 paths, one per endpoint register"
puts $out [format "%9s %-12s %-12s %5s  %s" slack_ps from_unit to_unit depth "startpoint -> endpoint"]
array set seen {}
set listed 0
foreach row $rows {
  lassign $row slack from to start end depth
  set key [regsub -all {\[[0-9]+\]} $end {}]
  if {[info exists seen($key)]} {
    continue
  }
  set seen($key) 1
  puts $out [format "%9s %-12s %-12s %5d  %s -> %s" [fmt_path_ps $slack] $from $to $depth $start $end]
  if {[incr listed] == 20} {
    break
  }
}
puts $out ""

# Keep the worst path of each unit pair
set pair_rows {}
array unset seen
array set seen {}
foreach row $rows {
  set key "[lindex $row 1]>[lindex $row 2]"
  if {![info exists seen($key)]} {
    set seen($key) 1
    lappend pair_rows $row
  }
}
puts $out "== Worst path per start and end unit, worst 20 pairs"
puts $out [format "%9s %-12s %-12s %5s  %s" slack_ps from_unit to_unit depth "startpoint -> endpoint"]
foreach row [lrange $pair_rows 0 19] {
  lassign $row slack from to start end depth
  puts $out [format "%9s %-12s %-12s %5d  %s -> %s" [fmt_path_ps $slack] $from $to $depth $start $end]
}
puts $out ""

# Report the worst path into each unit in full
set detail_out [open $detail w]
close $detail_out
array unset seen
array set seen {}
foreach row $rows {
  lassign $row slack from to start end depth start_pin end_pin
  if {[info exists seen($to)]} {
    continue
  }
  set seen($to) 1
  report_checks -path_delay max -through $start_pin -to $end_pin \
    -format full -fields {fanout net} -digits 1 >> $detail
}

# Count cells per unit, with the wrappers apart
puts "sta: counting cells"
array set cells {}
array set flops {}
array set area {}
set total 0
set total_flops 0
set total_area 0.0
array set cell_area {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set ref [get_property $inst ref_name]
  if {![info exists cell_area($ref)]} {
    set cell_area($ref) [get_property [lindex [get_lib_cells */$ref] 0] area]
  }
  set name [get_full_name $inst]
  set row [wrapper_of $name]
  if {$row eq ""} {
    set row [unit_of $name top]
  }
  if {![info exists cells($row)]} {
    set cells($row) 0
    set flops($row) 0
    set area($row) 0.0
  }
  incr cells($row)
  incr total
  set area($row) [expr {$area($row) + $cell_area($ref)}]
  set total_area [expr {$total_area + $cell_area($ref)}]
  if {[regexp {^(DFF|ASYNC_DFF|SDF|DHL|DLL)} $ref]} {
    incr flops($row)
    incr total_flops
  }
}
if {$total == 0} {
  puts "sta: ERROR no standard cell found"
  exit 1
}

# Units first, then the wrappers, then the cells of kpc_top itself
set units {}
set wrappers {}
foreach row [lsort [array names cells]] {
  if {[string match kpc_* $row]} {
    lappend wrappers $row
  } elseif {$row ne "top"} {
    lappend units $row
  }
}
set order [concat $units $wrappers]
if {[info exists cells(top)]} {
  lappend order top
}
puts $out "== Cells per unit"
puts $out "| Unit | Cells | Flops | Area (um2) |"
puts $out "| --- | ---: | ---: | ---: |"
foreach row $order {
  set label $row
  if {[string match kpc_* $row]} {
    set label "$row (wrapper)"
  } elseif {$row eq "top"} {
    set label "kpc_top (glue)"
  }
  puts $out [format "| %s | %d | %d | %.1f |" $label $cells($row) $flops($row) $area($row)]
}
puts $out [format "| Total | %d | %d | %.1f |" $total $total_flops $total_area]
puts $out ""
close $out

puts "sta: worst setup slack [fmt_ps $wns] ps, $violations violating endpoints"
if {$failed} {
  puts "sta: ERROR constraint checks failed"
  exit 1
}
exit 0
