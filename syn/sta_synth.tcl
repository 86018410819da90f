# =============================================================================
# sta_synth.tcl : setup timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt
set out [open $report w]

# =============================================================================
# Summary
# =============================================================================

set worst     [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns       [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing   [sta::endpoint_violation_count max]
set endpoints [llength [sta::endpoints]]

puts $out "corner            $::env(CORNER)"
puts $out "clock period      [get_property [get_clocks clk] period]"
puts $out "worst slack       [format %.1f $worst]"
puts $out "total neg slack   [format %.1f $tns]"
puts $out "failing endpoints $failing"
puts $out "endpoints         $endpoints"
puts $out ""

# =============================================================================
# Worst paths
# =============================================================================

# Logic levels count the cells between the launching and capturing pins, and
# units are the hierarchy prefixes of every cell on the path.
proc cell_of { pin_name } {
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return ""
  }
  return [string range $pin_name 0 [expr {$slash - 1}]]
}

proc path_summary { path } {
  set start_cell [cell_of [get_full_name [get_property $path startpoint]]]
  set end_cell   [cell_of [get_full_name [get_property $path endpoint]]]
  set cells {}
  set units {}
  foreach point [get_property $path points] {
    set name [cell_of [get_full_name [get_property $point pin]]]
    if {$name eq ""} {
      continue
    }
    set unit [join [lrange [split $name /] 0 end-1] /]
    if {$unit eq ""} {
      set unit "(top)"
    }
    if {[lsearch -exact $units $unit] < 0} {
      lappend units $unit
    }
    if {$name ne $start_cell && $name ne $end_cell && [lsearch -exact $cells $name] < 0} {
      lappend cells $name
    }
  }
  return [list [llength $cells] $units]
}

set paths [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  lassign [path_summary $path] levels units
  puts $out "slack [format %.1f [get_property $path slack]]\
levels $levels\
from [get_full_name [get_property $path startpoint]]\
to [get_full_name [get_property $path endpoint]]"
  puts $out "  units [join $units { -> }]"
}
puts $out ""
close $out

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > $::env(REPORTS_DIR)/synth_paths.rpt
report_checks -path_delay max -unconstrained -group_path_count 1 -digits 1 \
  > $::env(REPORTS_DIR)/synth_unconstrained.rpt

puts [exec cat $report]
