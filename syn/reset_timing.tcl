# =============================================================================
# reset_timing.tcl : Reset exceptions before clock-tree synthesis
# =============================================================================

# =============================================================================
# Synchronizer release stage
# =============================================================================

# The full top must contain its synchronizer, so an empty match there is an
# error rather than a silent gap. Only the last stage is returned, because the
# path from the first stage into it is timed like any other.
proc reset_release_flops {} {
  if {$::env(DESIGN_NAME) ne "crw_hn_full"} {
    return {}
  }

  set stages [dict create]
  foreach cell [get_cells -hierarchical {*u_rst_sync.stages_q*}] {
    set name [get_full_name $cell]
    if {![regexp {stages_q\[([0-9]+)\]} $name -> index]} {
      error "reset_timing.tcl: no stage index in $name"
    }
    dict lappend stages $index $cell
  }
  if {[dict size $stages] < 2} {
    error "reset_timing.tcl: reset synchronizer stages not found"
  }
  return [dict get $stages [lindex [lsort -integer [dict keys $stages]] end]]
}

# =============================================================================
# Exceptions
# =============================================================================

# COMMAND is set_false_path in constraints.sdc and unset_path_exceptions from
# clock-tree synthesis on, with the same arguments, so that exactly the
# exceptions that were set are removed.
proc reset_exceptions { command } {
  $command -from [get_ports rst_n]

  set release [reset_release_flops]
  if {[llength $release] > 0} {
    $command -from $release
  }
}
