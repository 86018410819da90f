# =============================================================================
# slice_hold.tcl : Setup and hold between the layout units of one slice
# =============================================================================

set corner   $::env(SLICE_HOLD_CORNER)
set partial  [expr {[info exists ::env(SLICE_HOLD_PARTIAL)] && $::env(SLICE_HOLD_PARTIAL) eq "1"}]
set netlists $::env(SLICE_NETLIST_DIR)

file mkdir $::env(REPORTS_DIR)
set report_file $::env(REPORTS_DIR)/slice_hold_$corner.rpt
set out [open $report_file w]
set failures {}

proc figure { name value } {
  global out
  puts $out [format "%-48s %s" $name $value]
}

proc require { condition message } {
  global failures
  if {!$condition} {
    lappend failures $message
  }
}

# =============================================================================
# Libraries and netlists
# =============================================================================

# One corner per run, because the clock model below differs by corner and the
# constraints are shared by every corner of a run
define_corners $corner
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}

read_verilog $netlists/crw_slice_layout.v
figure "corner" $corner
figure "mode" [expr {$partial ? "partial" : "routed"}]

set units {}
set kinds [dict create]
set unit_results [dict create]
foreach entry $::env(SLICE_UNIT_BUILDS) {
  lassign [split $entry =] unit build
  lappend units $unit
  set results $build/results/asap7/crw_${unit}_layout/base
  dict set unit_results $unit $results
  if {[file exists $results/6_final.v] && [file exists $results/6_final.spef]} {
    dict set kinds $unit routed
    read_verilog $results/6_final.v
  } elseif {$partial && [file exists $results/1_2_yosys.v]} {
    dict set kinds $unit synthesized
    read_verilog $results/1_2_yosys.v
  } else {
    dict set kinds $unit absent
    read_verilog $netlists/unit_stubs/crw_${unit}_layout.v
    if {!$partial} {
      lappend failures "$unit has no routed result (6_final.v and 6_final.spef in $results)"
    }
  }
  figure "unit $unit" "[dict get $kinds $unit] $results"
}

link_design crw_slice_layout

# Every wrapper port bit must be a pin of the unit's netlist and no more
set expected [dict create]
set handle [open $netlists/unit_ports.txt r]
foreach line [split [read $handle] \n] {
  if {[llength $line] == 3} {
    dict lappend expected [lindex $line 0] u_[lindex $line 0]/[lindex $line 1]
  }
}
close $handle
foreach unit $units {
  if {![dict exists $expected $unit]} {
    lappend failures "$unit is not a unit of the generated slice netlist"
    continue
  }
  set found [lsort [lmap pin [get_pins u_$unit/*] {get_full_name $pin}]]
  set wanted [lsort [dict get $expected $unit]]
  require [expr {$found eq $wanted}] \
    "$unit netlist pins differ from its wrapper ([llength $found] against [llength $wanted])"
}

foreach unit $units {
  if {[dict get $kinds $unit] eq "routed"} {
    read_spef -path u_$unit [dict get $unit_results $unit]/6_final.spef
  }
}

# A net between two units has the parasitics of its driver's side only, and a
# net driven from outside a unit has none, because each unit was extracted alone
sta::redirect_string_begin
report_parasitic_annotation
set annotation [sta::redirect_string_end]
foreach {label pattern} {"drivers without parasitics" {Found ([0-9]+) unannotated drivers}
                         "drivers with partial parasitics" {Found ([0-9]+) partially unannotated}} {
  if {[regexp $pattern $annotation -> count]} {
    figure $label $count
  } else {
    lappend failures "no count of $label in the annotation report"
  }
}

# =============================================================================
# Constraints and clocks
# =============================================================================

# The slice's own port delays, drivers and loads, and clk at its port
source $::env(SDC_FILE)
set period [get_property [get_clocks clk] period]

# A routed unit's tree is a clock of its own from the root buffer, so that the
# slice tree above it can be given as one source latency per unit
foreach unit $units {
  if {[dict get $kinds $unit] ne "routed"} {
    continue
  }
  set roots [get_pins -of_objects [get_nets u_$unit/clk]]
  set hierarchical 0
  foreach root $roots {
    incr hierarchical [get_property $root is_hierarchical]
  }
  require [expr {[llength $roots] > 0 && $hierarchical == 0}] \
    "$unit clk does not end at leaf pins of its clock tree"
  create_clock -name clk_$unit -period $period $roots
  set_sense -type clock -stop_propagation -clocks [get_clocks clk] $roots
}
set_propagated_clock [all_clocks]

# Sink latency of each routed unit. A tree that ends at no register cannot be
# balanced, so it fails.
proc median { values } {
  set sorted [lsort -real $values]
  set count [llength $sorted]
  if {$count % 2} {
    return [lindex $sorted [expr {$count / 2}]]
  }
  return [expr {([lindex $sorted [expr {$count / 2 - 1}]] + [lindex $sorted [expr {$count / 2}]]) / 2.0}]
}

set unit_median [dict create]
foreach unit $units {
  if {[dict get $kinds $unit] ne "routed"} {
    continue
  }
  set sinks [all_registers -clock clk_$unit -clock_pins]
  set latencies {}
  foreach sink $sinks {
    lappend latencies [get_property $sink arrival_max_rise]
  }
  if {[llength $latencies] == 0} {
    lappend failures "$unit has no register on clk_$unit"
    continue
  }
  set latencies [lsort -real $latencies]
  dict set unit_median $unit [median $latencies]
  figure "$unit sinks" [llength $latencies]
  figure "$unit sink latency min/median/max (ps)" [format "%.1f / %.1f / %.1f" \
    [lindex $latencies 0] [median $latencies] [lindex $latencies end]]

  # clk must stop at the root of the unit's own tree
  set clk_sinks [lmap pin [all_registers -clock clk -clock_pins] {get_full_name $pin}]
  set leaked [lsearch -all -inline -glob $clk_sinks u_$unit/*]
  require [expr {[llength $leaked] == 0}] "clk reaches [llength $leaked] sinks of $unit past its root"
}

# The slice tree is taken to balance the units: each routed unit's median sink
# arrives at the latest median of this corner, as do the glue flops, the units
# without a tree and the clock edge of the slice port delays
set target 0.0
dict for {unit value} $unit_median {
  set target [expr {max($target, $value)}]
}
set_clock_latency -source $target [get_clocks clk]
dict for {unit value} $unit_median {
  set_clock_latency -source [expr {$target - $value}] [get_clocks clk_$unit]
  figure "$unit slice tree latency (ps)" [format %.1f [expr {$target - $value}]]
}
figure "balanced sink latency (ps)" [format %.1f $target]

# =============================================================================
# Paths across unit boundaries
# =============================================================================

# Port paths go to groups of their own, so that a worse port path cannot hide
# the worst path between units at the same endpoint
group_path -name slice_inputs -from [all_inputs -no_clocks]
group_path -name slice_outputs -to [all_outputs]

set boundary {}
foreach unit $units {
  if {[dict get $kinds $unit] eq "absent"} {
    continue
  }
  foreach pin [get_pins u_$unit/*] {
    if {[get_full_name $pin] ne "u_$unit/clk"} {
      lappend boundary $pin
    }
  }
}
figure "unit boundary pins" [llength $boundary]
require [expr {[llength $boundary] > 0}] "no unit with a netlist"

proc unit_of { pin } {
  set name [get_full_name $pin]
  if {[regexp {^u_([a-z_]+)/} $name -> unit]} {
    return $unit
  }
  if {[string first / $name] < 0} {
    return port
  }
  return glue
}

foreach {min_max check} {max setup min hold} {
  set worst [dict create between none ports none]
  set tns [dict create between 0.0 ports 0.0]
  set violations [dict create between 0 ports 0]
  set pairs [dict create]
  set paths [find_timing_paths -path_delay $min_max -through $boundary -group_path_count 1000000 \
               -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set slack [get_property $path slack]
    set from [unit_of [get_property $path startpoint]]
    set to [unit_of [get_property $path endpoint]]
    set kind [expr {($from eq "port" || $to eq "port") ? "ports" : "between"}]
    if {[dict get $worst $kind] eq "none" || $slack < [dict get $worst $kind]} {
      dict set worst $kind $slack
    }
    if {$kind eq "between" && (![dict exists $pairs "$from -> $to"]
                               || $slack < [lindex [dict get $pairs "$from -> $to"] 0])} {
      set count [expr {[dict exists $pairs "$from -> $to"] ? [lindex [dict get $pairs "$from -> $to"] 1] : 0}]
      dict set pairs "$from -> $to" [list $slack $count]
    }
    if {$slack < 0} {
      dict set tns $kind [expr {[dict get $tns $kind] + $slack}]
      dict incr violations $kind
      if {$kind eq "between"} {
        dict set pairs "$from -> $to" [list [lindex [dict get $pairs "$from -> $to"] 0] \
                                          [expr {[lindex [dict get $pairs "$from -> $to"] 1] + 1}]]
      }
    }
  }

  foreach {kind label} {between "between units" ports "slice ports to units"} {
    set wns [dict get $worst $kind]
    if {$wns eq "none"} {
      figure "$check WNS $label (ps)" "no timed path"
    } else {
      figure "$check WNS $label (ps)" [format %.1f $wns]
    }
    figure "$check TNS $label (ps)" [format %.1f [dict get $tns $kind]]
    figure "$check failing endpoints $label" [dict get $violations $kind]
  }
  # Unit pairs of the worst path at each endpoint, worst first
  set ranked [lsort -real -index 1 [lmap {pair value} $pairs {list $pair [lindex $value 0] [lindex $value 1]}]]
  foreach entry [lrange $ranked 0 11] {
    lassign $entry pair slack count
    figure "  $check $pair (ps, failing)" [format "%.1f, %d" $slack $count]
  }

  set wns [dict get $worst between]
  require [expr {$wns ne "none"}] "$check has no timed path between units"
  if {$wns ne "none"} {
    require [expr {$wns >= 0}] "$check WNS between units [format %.1f $wns] ps"
  }

  report_checks -path_delay $min_max -through $boundary -group_path_count 5 -endpoint_path_count 1 \
    -format full_clock_expanded -fields {fanout cap slew} -digits 1 \
    > $::env(REPORTS_DIR)/slice_hold_${corner}_$check.rpt
}

# =============================================================================
# Verdict
# =============================================================================

# Slice port paths follow from the port delays of constraints.sdc against the
# balanced edge, so they are reported but are not part of the verdict
foreach kind {routed synthesized absent} {
  set names [lmap unit $units {expr {[dict get $kinds $unit] eq $kind ? $unit : [continue]}}]
  figure "$kind units" [expr {[llength $names] ? [join $names] : "none"}]
}
foreach failure $failures {
  puts $out "FAIL $failure"
}
if {$partial} {
  puts $out "PARTIAL run: synthesized units have an ideal clock and no parasitics, absent units are not timed"
}
close $out
puts [exec cat $report_file]

if {[llength $failures] > 0} {
  puts "slice_hold $corner: FAIL"
} elseif {$partial} {
  puts "slice_hold $corner: PARTIAL"
} else {
  puts "slice_hold $corner: PASS"
}
