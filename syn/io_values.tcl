# =============================================================================
# io_values.tcl : Clock period and port delay values
# =============================================================================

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

# Widening of every port delay once it is taken from a clock-tree sink
# (io_timing.tcl), for the skew between the trees of two units
set io_skew_margin    20

set port_driver       BUFx2_ASAP7_75t_R
set port_load         3
