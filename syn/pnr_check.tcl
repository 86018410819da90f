# =============================================================================
# pnr_check.tcl : sign-off checks of a routed layout unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set report_file $::env(REPORTS_DIR)/pnr_check.rpt
set out [open $report_file w]
set failures {}

proc figure { name value } {
  global out
  puts $out [format "%-28s %s" $name $value]
}

proc require { condition message } {
  global failures
  if {!$condition} {
    lappend failures $message
  }
}

# =============================================================================
# Routed design
# =============================================================================

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$name]} {
    puts "pnr_check.tcl: missing $::env(RESULTS_DIR)/$name"
    puts "pnr_check: FAIL"
    exit 1
  }
}

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# The routed SDC is written after clock-tree synthesis, which drops the reset
# exceptions. Any that a later stage put back are removed here as well.
source $::env(CRW_ROOT)/syn/reset_timing.tcl
reset_exceptions unset_path_exceptions
sta::set_recovery_removal_checks_enabled 1

set block [ord::get_db_block]
figure "design" [$block getName]
figure "clock period (ps)" [format %.0f [get_property [get_clocks clk] period]]

# =============================================================================
# Cells and macros
# =============================================================================

set std_cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && ![$master isEndCap]
            && [$master getType] ne "CORE_WELLTAP"} {
    incr std_cells
  }
}
figure "standard cells" $std_cells
figure "macros" $macros

# =============================================================================
# Routing
# =============================================================================

# A signal net counts as routed once it has wires. Nets with fewer than two
# pins carry no connection and are left out.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
figure "signal nets" $signal_nets
figure "unrouted nets" $unrouted_nets
require [expr {$signal_nets > 0}] "no signal nets"
require [expr {$unrouted_nets == 0}] "$unrouted_nets unrouted nets"

# The router writes one entry per violation to its report and the final count
# to its metrics. Either one is enough, and where both exist they must agree.
set drc_counts {}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  lappend drc_counts [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
}
set route_metrics $::env(LOG_DIR)/5_2_route.json
if {[file exists $route_metrics]} {
  set handle [open $route_metrics r]
  if {[regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} [read $handle] -> count]} {
    lappend drc_counts $count
  }
  close $handle
}
if {[llength $drc_counts] == 0} {
  figure "router DRC violations" "no report"
  lappend failures "no DRC count in $drc_file or $route_metrics"
} else {
  set drc_count [lindex $drc_counts 0]
  figure "router DRC violations" [join $drc_counts " / "]
  require [expr {[llength [lsort -unique $drc_counts]] == 1}] "DRC counts disagree: $drc_counts"
  require [expr {$drc_count == 0}] "$drc_count router DRC violations"
}

# =============================================================================
# Constraints
# =============================================================================

# Every port but the clock needs a delay, and every endpoint a check
set constraint_file $::env(REPORTS_DIR)/pnr_check_setup.rpt
sta::check_setup -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -verbose > $constraint_file
set handle [open $constraint_file r]
set constraint_text [string trim [read $handle]]
close $handle
figure "constraint warnings" [expr {$constraint_text eq "" ? 0 : [llength [split $constraint_text \n]]}]
require [expr {$constraint_text eq ""}] "constraint warnings in $constraint_file"

# Every port delay of the routed SDC must be taken from a sink of the unit's
# clock tree (io_timing.tcl), never from the ideal clock edge
set handle [open $::env(RESULTS_DIR)/6_final.sdc r]
set sdc_lines [split [read $handle] \n]
close $handle
set port_delays [lsearch -all -regexp $sdc_lines {^set_(input|output)_delay }]
set unreferenced [lsearch -all -regexp -not [lmap i $port_delays {lindex $sdc_lines $i}] {-reference_pin }]
figure "port delays" [llength $port_delays]
figure "port delays without sink" [llength $unreferenced]
require [expr {[llength $port_delays] > 0}] "no port delays in 6_final.sdc"
require [expr {[llength $unreferenced] == 0}] \
  "[llength $unreferenced] port delays of 6_final.sdc not taken from a clock-tree sink"

set endpoint_count [llength [sta::endpoints]]
figure "timing endpoints" $endpoint_count
require [expr {$endpoint_count > 0}] "no timing endpoints"

# =============================================================================
# Slack at each corner
# =============================================================================

# The worst path of each path group is sorted by its check. Recovery and
# removal are reported apart from setup and hold, and a check with no timed
# path fails, as an empty path set would otherwise read as a huge slack.
foreach corner $::env(CORNERS) {
  foreach {min_max data_check reset_check} {max setup recovery min hold removal} {
    set worst [dict create]
    foreach path [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 \
                    -endpoint_path_count 1 -sort_by_slack] {
      set check [expr {[$path check_role] in {recovery removal} ? $reset_check : $data_check}]
      set slack [get_property $path slack]
      if {![dict exists $worst $check] || $slack < [dict get $worst $check]} {
        dict set worst $check $slack
      }
    }

    foreach check [list $data_check $reset_check] {
      if {![dict exists $worst $check]} {
        figure "$corner $check WNS (ps)" "no timed path"
        lappend failures "$corner $check has no timed path"
        continue
      }
      set wns [dict get $worst $check]
      figure "$corner $check WNS (ps)" [format %.1f $wns]
      require [expr {abs($wns) < 1e6}] "$corner $check has no timed path"
      require [expr {$wns >= 0}] "$corner $check WNS [format %.1f $wns] ps"
    }

    set tns [sta::total_negative_slack -$min_max -corner $corner]
    figure "$corner $min_max TNS (ps)" [format %.1f $tns]

    report_checks -path_delay $min_max -corner $corner -group_path_count 3 \
      -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/pnr_check_${corner}_$data_check.rpt
    report_checks -path_delay $min_max -corner $corner -to [all_registers -async_pins] \
      -group_path_count 3 -fields {fanout cap slew} -digits 1 \
      > $::env(REPORTS_DIR)/pnr_check_${corner}_$reset_check.rpt
  }

  # A recovery and a removal check from each reset source show that no reset
  # exception is left
  set reset_sources [list rst_n [get_ports rst_n]]
  foreach cell [reset_release_flops] {
    lappend reset_sources [get_full_name $cell] $cell
  }
  foreach {name source} $reset_sources {
    set checks {}
    foreach path [find_timing_paths -from $source -path_delay min_max -scenes $corner \
                    -group_path_count 1] {
      lappend checks [$path check_role]
    }
    require [expr {"recovery" in $checks && "removal" in $checks}] \
      "$corner has no recovery and removal check from $name"
  }
}

# =============================================================================
# Verdict
# =============================================================================

foreach failure $failures {
  puts $out "FAIL $failure"
}
close $out
puts [exec cat $report_file]

if {[llength $failures] > 0} {
  puts "pnr_check: FAIL"
  exit 1
}
puts "pnr_check: PASS"
