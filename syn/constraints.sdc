# =============================================================================
# constraints.sdc : Crewel-HN tops at 400 MHz
# =============================================================================

current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_delay   [expr {$clk_period * 0.2}]

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# =============================================================================
# Port delays
# =============================================================================

set_input_delay  $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================

# Reset recovery and removal are not timed. rst_n and the synchronized reset
# reach every flop unbuffered until placement builds their trees, so these
# checks mean nothing before then. The full top must contain its synchronizer,
# so an empty match there is an error rather than a silent gap.
set_false_path -from [get_ports rst_n]

if {$::env(DESIGN_NAME) eq "crw_hn_full"} {
  set reset_sync_flops [get_cells -hierarchical {*u_rst_sync.stages_q*}]
  if {[llength $reset_sync_flops] == 0} {
    error "constraints.sdc: reset synchronizer flops not found"
  }
  set_false_path -from $reset_sync_flops
}
