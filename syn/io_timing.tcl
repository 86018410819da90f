# =============================================================================
# io_timing.tcl : Port delays taken from the unit's own clock tree
# =============================================================================

# A neighbouring unit's flops are clocked by a tree built like this one and
# balanced to it at the slice, so after clock-tree synthesis each port delay is
# moved from the ideal clock edge to the arrival of clk at one sink of this
# tree. Inputs take the earliest sink, which is the hardest case for hold into
# this unit, and outputs take the latest sink, the hardest case for hold out of
# it. The reference pin is propagated at every corner, so one SDC serves WC and
# BC. The skew margin of io_values.tcl stands for the difference between the
# trees of two units.

# =============================================================================
# Earliest and latest sinks
# =============================================================================

# The rise-to-rise section of the latency report names the sink of the minimum
# network latency and then the sink of the maximum. Any other layout of the
# report is an error, so a change of the tool cannot leave the ports unmoved.
proc io_clock_sinks { corner } {
  sta::redirect_string_begin
  report_clock_latency -clock clk -scenes $corner
  set text [sta::redirect_string_end]
  set section [lindex [split [string map {"rise -> rise" \x01} $text] \x01] 1]
  set sinks {}
  foreach line [split $section \n] {
    if {[regexp {^\s*[-0-9.]+\s+(?:[-0-9.]+\s+)?network latency\s+(\S+)\s*$} $line -> pin]} {
      lappend sinks $pin
    }
    if {[string match "*fall -> fall*" $line]} {
      break
    }
  }
  if {[llength $sinks] != 2} {
    error "io_timing.tcl: no earliest and latest sink of clk in:\n$text"
  }
  return $sinks
}

# =============================================================================
# Port delays
# =============================================================================

# The values are those of constraints.sdc, widened by the skew margin
proc io_reference_delays {} {
  global io_skew_margin io_delay input_delay_min output_delay_min
  source $::env(CRW_ROOT)/syn/io_values.tcl

  lassign [io_clock_sinks $::env(CORNER)] early late
  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]

  unset_input_delay -clock clk $inputs
  unset_output_delay -clock clk $outputs

  set_input_delay -max [expr {$io_delay + $io_skew_margin}] -clock clk \
    -reference_pin [get_pins $early] $inputs
  set_input_delay -min [expr {$input_delay_min - $io_skew_margin}] -clock clk \
    -reference_pin [get_pins $early] -add_delay $inputs
  set_output_delay -max [expr {$io_delay + $io_skew_margin}] -clock clk \
    -reference_pin [get_pins $late] $outputs
  set_output_delay -min [expr {$output_delay_min - $io_skew_margin}] -clock clk \
    -reference_pin [get_pins $late] -add_delay $outputs

  # A path from an input straight to an output runs between the flops of two
  # neighbouring units and touches no sink of this tree, so the two references
  # would charge it this tree's skew and both margins. Its hold is a matter of
  # the neighbours' trees and is timed on the assembled slice (slice_hold.tcl).
  set_false_path -hold -from $inputs -to $outputs

  puts "io_timing.tcl: inputs referenced to $early, outputs to $late"
}
