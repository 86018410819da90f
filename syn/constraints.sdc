# =============================================================================
# constraints.sdc : one slice at 400 MHz
# =============================================================================

current_design crw_slice_layout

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

# Reset recovery and removal are not timed. rst_n reaches every flop
# unbuffered until placement builds its tree, so these checks mean nothing
# before then.
set_false_path -from [get_ports rst_n]
