# =============================================================================
# constraints.sdc : Crewel-HN tops at 400 MHz
# =============================================================================

current_design $::env(DESIGN_NAME)

source $::env(CRW_ROOT)/syn/io_values.tcl

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# =============================================================================
# Port delays
# =============================================================================

# Both limits are taken from the ideal clock edge until clock-tree synthesis,
# after which io_timing.tcl takes them from sinks of the unit's own tree.
set_input_delay  -max $io_delay         -clock clk [all_inputs -no_clocks]
set_input_delay  -min $input_delay_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay         -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================

# Recovery and removal are not timed before clock-tree synthesis, because
# rst_n and the synchronized reset reach every flop unbuffered until placement
# builds their trees. cts_reset.tcl removes both exceptions before CTS, and
# pnr_check.tcl checks at sign-off that they are gone.
source $::env(CRW_ROOT)/syn/reset_timing.tcl

reset_exceptions set_false_path
