# =============================================================================
# cts_io.tcl : Port delays from the clock tree, then timing repair
# =============================================================================

# The flow's own repair after clock-tree synthesis is skipped
# (SKIP_CTS_REPAIR_TIMING), because the port delays must move to the built
# tree before hold is repaired. The steps below are those of the flow's CTS
# stage from its repair on.
source $::env(CRW_ROOT)/syn/io_timing.tcl

io_reference_delays
estimate_parasitics -placement
repair_timing_helper

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
