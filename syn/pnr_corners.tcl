# Kaimai-PCC routed layout, slack per corner and unrouted nets

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Setup and hold slack per corner, recovery and removal included
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set ws [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
    set tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 2]
    puts $report "corner $corner $check worst_slack $ws tns $tns"
    puts "corners: $corner $check worst slack $ws ps, total negative slack $tns ps"
  }
}

# Slack of the paths into and out of each macro per corner
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set box [$inst getBBox]
  puts $report [format "macro %s placed %d %d %d %d halo_um %s" $name \
    [$box xMin] [$box yMin] [$box xMax] [$box yMax] $::env(MACRO_PLACE_HALO)]
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      foreach way {to from} {
        set paths [find_timing_paths -$way [get_cells $name] -path_delay $min_max \
          -scenes $corner -sort_by_slack]
        if {[llength $paths] == 0} {
          puts $report "macro $name corner $corner $check $way no_path"
          continue
        }
        set ws [sta::format_time [[lindex $paths 0] slack] 2]
        puts $report "macro $name corner $corner $check $way worst_slack $ws"
        puts "corners: macro $name $corner $check $way worst slack $ws ps"
      }
    }
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "corners: unrouted net [$net getName]"
    }
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted"
puts "corners: $signal_nets signal nets, $unrouted without a wire"
close $report
