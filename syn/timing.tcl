source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]

# A slash escaped with a backslash is part of a name that synthesis
# flattened, not a level of the hierarchy.
proc unit_of { name } {
  if { [regexp {^((?:[^/\\]|\\.)*)/} $name -> unit] } {
    return $unit
  }
  return "top"
}

proc unit_of_pin { name } {
  if { ![regexp {^(.*[^\\])/[^/]*$} $name -> inst] } {
    return "port"
  }
  return [unit_of $inst]
}

# CELLS PER UNIT
set cells [dict create]
set area [dict create]
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  if { ![dict exists $cells $unit] } {
    dict set cells $unit 0
    dict set area $unit 0.0
  }
  dict incr cells $unit
  set size [expr { [$master getWidth] * [$master getHeight] / 1.0e6 }]
  dict set area $unit [expr { [dict get $area $unit] + $size }]
  if { [$master isBlock] } {
    incr macros
  }
}

set out [open $report_dir/pv_cells.rpt w]
puts $out "== CELLS"
foreach unit [lsort [dict keys $cells]] {
  puts $out [format "unit %s cells %d area %.1f" $unit [dict get $cells $unit] [dict get $area $unit]]
}
puts $out [format "total cells %d macros %d" [llength [$block getInsts]] $macros]
close $out

# SLOW CORNER SETUP
# Every failing endpoint is listed once, grouped by the units of its
# startpoint and endpoint.
# Each search frees the path ends of the one before, so the worst slack is
# read out before the failing endpoints are searched.
set worst_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 1 \
  -endpoint_path_count 1]

set worst_slack ""
foreach path_end $worst_ends {
  set slack [sta::time_sta_ui [$path_end slack]]
  if { $worst_slack == "" || $slack < $worst_slack } {
    set worst_slack $slack
  }
}
if { $worst_slack == "" } {
  error "no constrained path found at the slow corner"
}

# Port to port, the part of a path that only crosses this design. It matters
# for a unit timed alone, whose ports meet other units' logic in the chip.
set through_ends [find_timing_paths -path_delay max -scenes WC -from [all_inputs -no_clocks] \
  -to [all_outputs] -group_path_count 1 -endpoint_path_count 1]
set through ""
foreach path_end $through_ends {
  set arrival [sta::time_sta_ui [$path_end data_arrival_time]]
  if { $through == "" || $arrival > [lindex $through 0] } {
    set through [list $arrival [get_full_name [[[$path_end path] start_path] pin]] \
      [get_full_name [$path_end pin]]]
  }
}

# PORT BUDGETS
# For a module timed alone, the worst slack from an input bus is the time
# that logic in front of it in another unit may take, and the worst slack to
# an output bus the time left for the logic behind it.
set budgets {}
if { $::env(DESIGN_NAME) ni {pv_vpu_a pv_vpu_e} } {
  set buses [dict create]
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set name [get_full_name $port]
    regsub {\[.*$} $name {} bus
    if { $bus == "rst_i" } {
      continue
    }
    dict lappend buses $bus $port
  }
  foreach bus [lsort [dict keys $buses]] {
    set ports [dict get $buses $bus]
    if { [get_property [lindex $ports 0] direction] == "input" } {
      set bus_ends [find_timing_paths -path_delay max -scenes WC -from $ports \
        -group_path_count 1 -endpoint_path_count 1]
      set kind input
    } else {
      set bus_ends [find_timing_paths -path_delay max -scenes WC -to $ports \
        -group_path_count 1 -endpoint_path_count 1]
      set kind output
    }
    set bus_slack ""
    foreach path_end $bus_ends {
      set slack [sta::time_sta_ui [$path_end slack]]
      if { $bus_slack == "" || $slack < $bus_slack } {
        set bus_slack $slack
      }
    }
    if { $bus_slack == "" } {
      lappend budgets [format "%s %s unconstrained" $kind $bus]
    } else {
      lappend budgets [format "%s %s slack %.1f" $kind $bus $bus_slack]
    }
  }
}

set path_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0.0]

set tns 0.0
set worst [dict create]
set count [dict create]
foreach path_end $path_ends {
  set slack [sta::time_sta_ui [$path_end slack]]
  set tns [expr { $tns + $slack }]
  set end_pin [get_full_name [$path_end pin]]
  set start_pin [get_full_name [[[$path_end path] start_path] pin]]
  set key "[unit_of_pin $start_pin]->[unit_of_pin $end_pin]"
  if { ![dict exists $count $key] } {
    dict set count $key 0
  }
  dict incr count $key
  if { ![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0] } {
    dict set worst $key [list $slack $start_pin $end_pin [$path_end pin]]
  }
}

set out [open $report_dir/pv_slack.rpt w]
puts $out "== SLACK"
puts $out [format "worst_slack %.1f" $worst_slack]
puts $out [format "tns %.1f" $tns]
if { $through == "" } {
  puts $out "through none"
} else {
  puts $out [format "through %.1f from %s to %s" {*}$through]
}
puts $out "== PORTS"
foreach line $budgets {
  puts $out $line
}
puts $out "== PATHS"
foreach key [lsort [dict keys $worst]] {
  lassign [dict get $worst $key] slack start_pin end_pin end_object
  puts $out [format "path %s slack %.1f endpoints %d from %s to %s" $key $slack \
    [dict get $count $key] $start_pin $end_pin]
}
close $out

# WORST PATHS IN FULL
set out_file $report_dir/pv_paths.rpt
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out_file
foreach key [lsort [dict keys $worst]] {
  lassign [dict get $worst $key] slack start_pin end_pin end_object
  report_checks -path_delay max -scenes WC -to $end_object -fields {fanout} -digits 1 >> $out_file
}
