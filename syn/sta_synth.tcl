# =============================================================================
# sta_synth.tcl : setup and hold timing of the synthesized netlist
# =============================================================================

set syn_dir [file dirname [file normalize [info script]]]

# =============================================================================
# Cells by unit
# =============================================================================

foreach depth {1 2} {
  exec python3 $syn_dir/cell_units.py --depth $depth $::env(REPORTS_DIR)/synth_stat.txt \
    > $::env(REPORTS_DIR)/synth_units_$depth.txt
}

source $::env(SCRIPTS_DIR)/load.tcl

# CRW_STA_MODULE times one module of the netlist as its own top, with the same
# SDC, so that a unit of the full top can be timed without the other copies.
if {[info exists ::env(CRW_STA_MODULE)]} {
  set stem_tag _$::env(CRW_STA_TAG)
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(CRW_STA_MODULE)
  set ::env(DESIGN_NAME) $::env(CRW_STA_MODULE)
  read_sdc $::env(SDC_FILE)
  source $::env(PLATFORM_DIR)/setRC.tcl
} else {
  set stem_tag ""
  load_design 1_synth.odb 1_synth.sdc
}

# Timing is reported twice. The first pass times the netlist as written,
# where every net is still unbuffered. The second follows the floorplan stage
# of the flow and resizes gates on failing setup paths without buffering and
# without wire delay, so that long logic stands out from high-fanout nets that
# the placement stages will buffer. Hold is reported at each corner with
# ideal clocks, which times the port delays and the direct flop-to-flop paths.

# =============================================================================
# Path summary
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

proc report_netlist_timing { stem title } {
  set out [open $::env(REPORTS_DIR)/$stem.rpt w]

  puts $out "$title"
  puts $out "corner            $::env(CORNER)"
  puts $out "clock period      [get_property [get_clocks clk] period]"
  puts $out "instances         [llength [get_cells -hierarchical *]]"
  puts $out "worst slack       [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd max]]]"
  puts $out "total neg slack   [format %.1f [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]"
  puts $out "failing endpoints [sta::endpoint_violation_count max]"
  foreach corner $::env(CORNERS) {
    puts $out [format "%-17s %.1f" "hold slack $corner" [sta::worst_slack -min -corner $corner]]
  }
  puts $out "hold failing      [sta::endpoint_violation_count min]"
  puts $out "endpoints         [llength [sta::endpoints]]"
  puts $out ""

  # Worst path to each of the twenty worst endpoints
  set paths [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -sort_by_slack]
  foreach path $paths {
    lassign [path_summary $path] levels units
    puts $out "slack [format %.1f [get_property $path slack]]\
levels $levels\
from [get_full_name [get_property $path startpoint]]\
to [get_full_name [get_property $path endpoint]]"
    puts $out "  units [join $units { -> }]"
  }
  close $out

  report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
    > $::env(REPORTS_DIR)/${stem}_paths.rpt
  report_checks -path_delay min -group_path_count 5 -fields {fanout cap slew} -digits 1 \
    > $::env(REPORTS_DIR)/${stem}_hold_paths.rpt
  puts [exec cat $::env(REPORTS_DIR)/$stem.rpt]
}

# =============================================================================
# Netlist as written
# =============================================================================

report_netlist_timing synth_timing$stem_tag "netlist as written"
report_checks -path_delay max -unconstrained -group_path_count 1 -digits 1 \
  > $::env(REPORTS_DIR)/synth_unconstrained$stem_tag.rpt

# =============================================================================
# After floorplan-stage sizing
# =============================================================================

if {[env_var_equals CRW_STA_RESIZE 0]} {
  puts "sta_synth.tcl: resizing skipped, CRW_STA_RESIZE is 0"
} else {
  repair_timing_helper -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap"
  report_netlist_timing synth_timing_sized$stem_tag "after floorplan-stage sizing, no buffering, no wire delay"
}
