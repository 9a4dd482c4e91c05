# Slow-corner setup timing of synthesized units under the project SDC
# STA_UNITS holds "unit module" pairs, each linked and timed on its own.

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [concat [list $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
  [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz]]
foreach lib $libs {
  read_liberty $lib
}
set report [open $::env(STA_REPORT) w]
set path_count 5

# Cells on the path after the launch point
proc logic_depth { path_end } {
  set start [get_property $path_end startpoint]
  set start_inst ""
  if { ![$start is_top_level_port] } {
    set start_inst [get_full_name [$start instance]]
  }
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] || [get_property $pin direction] ne "output" } {
      continue
    }
    if { [get_full_name [$pin instance]] ne $start_inst } {
      incr depth
    }
  }
  return $depth
}

# The reader gives up its modules when one is linked, so the netlist is read
# again for every unit.
foreach {unit module} $::env(STA_UNITS) {
  read_verilog $::env(STA_NETLIST)
  link_design [string map {[ \\[ ] \\]} $module]
  read_sdc $::env(STA_SDC)

  # Data pins only
  # Recovery and removal checks stay off before placement, because the reset
  # tree is not buffered yet and its pins would dominate every report.
  sta::set_recovery_removal_checks_enabled 0

  set ends [find_timing_paths -path_delay max -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack]
  set ranked [lsort -real -index 0 [lmap path_end $ends {
    list [get_property $path_end slack] $path_end
  }]]

  puts $report "unit $unit module $module"
  if { [llength $ranked] > 0 } {
    puts $report [format "worst %.1f" [lindex $ranked 0 0]]
  }
  set rank 0
  foreach item [lrange $ranked 0 [expr { $path_count - 1 }]] {
    set path_end [lindex $item 1]
    incr rank
    puts $report [format "path %d %.1f %d %s %s" $rank [lindex $item 0] [logic_depth $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  puts $report "end $unit"
  flush $report
}
close $report
