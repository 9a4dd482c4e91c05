# Cell, routing and per-corner timing summary of the finished layout
# The flow's own summary takes the worst slack over both corners and counts
# filler and tap cells, so we report setup and hold at each corner apart and
# count only logic cells.
proc corner_summary { file check scene } {
  set paths [find_timing_paths -path_delay $check -scenes $scene -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1]
  set worst ""
  set total 0.0
  set failing 0
  foreach path $paths {
    set slack [get_property $path slack]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr { $total + $slack }]
      incr failing
    }
  }
  if { $worst == "" } {
    puts $file "corner $scene $check paths none"
  } else {
    puts $file [format "corner %s %s worst %.2f total %.2f failing %d endpoints %d" \
      $scene $check $worst $total $failing [llength $paths]]
  }
}

# Worst hold path from an input port or to an output port at BC
proc port_hold_summary { file direction args } {
  set paths [find_timing_paths -path_delay min -scenes BC {*}$args -sort_by_slack \
    -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts $file "port BC min $direction none"
    return
  }
  set path [lindex $paths 0]
  puts $file [format "port BC min %s worst %.2f from %s to %s" $direction \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

set block [ord::get_db_block]
set report_name $::env(REPORTS_DIR)/6_checks.rpt
set report [open $report_name w]

# Logic cells
set cells 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "CORE" } {
    incr cells
    set area [expr { $area + [$master getWidth] * [$master getHeight] }]
  }
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $report [format "cells %d area %.1f core %.1f" $cells [expr { double($area) / $dbu / $dbu }] \
  $core_area]

# Signal nets with a wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] != "NULL" } {
    incr routed
  }
}
puts $report "nets $nets routed $routed"

corner_summary $report max WC
corner_summary $report min BC
corner_summary $report min WC
corner_summary $report max BC
port_hold_summary $report input -from [all_inputs -no_clocks]
port_hold_summary $report output -to [all_outputs]
close $report

# Worst paths in full
report_checks -path_delay max -scenes WC -group_path_count 5 -format full >> $report_name
report_checks -path_delay min -scenes BC -group_path_count 5 -format full >> $report_name
report_checks -path_delay min -scenes WC -group_path_count 5 -format full >> $report_name
report_checks -path_delay max -scenes BC -group_path_count 5 -format full >> $report_name
report_checks -path_delay min -scenes BC -from [all_inputs -no_clocks] -format full >> $report_name
report_checks -path_delay min -scenes BC -to [all_outputs] -format full >> $report_name
