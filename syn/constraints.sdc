# =============================================================================
# constraints.sdc : Crewel-HN tops at 400 MHz
# =============================================================================

current_design $::env(DESIGN_NAME)

set clk_period 2500
set io_delay   [expr {$clk_period * 0.2}]

# Minimum port delays are those of the fastest neighbouring flop at BC, from
# asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib. The input delay is the CLK to QN
# fall of DFFHQNx1_ASAP7_75t_R at 5 ps clock slew and 0.72 fF (32.2 ps). The
# output delay is minus the larger D hold_rising fall constraint of
# DFFHQNx1_ASAP7_75t_R and DFFASRHQNx1_ASAP7_75t_R at 20 ps data and clock
# slew (12.3 ps and 12.7 ps).
set input_delay_min   32
set output_delay_min -13

set port_driver       BUFx2_ASAP7_75t_R
set port_load         3

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period $clk_period [get_ports clk]

# =============================================================================
# Port delays
# =============================================================================

# Both limits are taken from the ideal clock edge at the port, so the unit's
# own clock insertion delay counts against input hold and output setup.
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
