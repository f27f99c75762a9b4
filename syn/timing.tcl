source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]

proc unit_of { name } {
  set index [string first "/" $name]
  if { $index < 0 } {
    return "top"
  }
  return [string range $name 0 [expr { $index - 1 }]]
}

# CELLS PER UNIT
set cells [dict create]
set area [dict create]
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  dict incr cells $unit
  set size [expr { [$master getWidth] * [$master getHeight] / 1.0e6 / 16.0 }]
  dict set area $unit [expr { [dict getdef $area $unit 0.0] + $size }]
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

# WORST SLACK
set out [open $report_dir/pv_slack.rpt w]
puts $out "== SLACK"
puts $out [format "worst_slack %.1f" [sta::worst_slack_corner [sta::find_corner WC] max]]
puts $out [format "tns %.1f" [sta::total_negative_slack_corner_cmd [sta::find_corner WC] max]]

# Failing endpoints are grouped by the unit of their startpoint and endpoint
puts $out "== PATHS"
set worst [dict create]
set count [dict create]
set path_ends [find_timing_paths -path_delay max -corner [sta::find_corner WC] \
  -group_path_count 100000 -endpoint_path_count 1 -slack_max 0.0]
foreach path_end $path_ends {
  set slack [$path_end slack]
  set end_pin [get_full_name [$path_end pin]]
  set start_pin [get_full_name [[$path_end path] start_path]]
  set key "[unit_of $start_pin]->[unit_of $end_pin]"
  dict incr count $key
  if { ![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0] } {
    dict set worst $key [list $slack $start_pin $end_pin]
  }
}
foreach key [lsort [dict keys $worst]] {
  lassign [dict get $worst $key] slack start_pin end_pin
  puts $out [format "path %s slack %.1f endpoints %d from %s to %s" $key [sta::time_sta_ui $slack] \
    [dict get $count $key] $start_pin $end_pin]
}
close $out

# WORST PATHS IN FULL
set out_file $report_dir/pv_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out_file
foreach key [lsort [dict keys $worst]] {
  lassign [dict get $worst $key] slack start_pin end_pin
  report_checks -path_delay max -corner WC -to $end_pin -fields {fanout} -digits 1 >> $out_file
}
