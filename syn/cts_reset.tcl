# =============================================================================
# cts_reset.tcl : Time reset recovery and removal from CTS on
# =============================================================================

# Placement has buffered the reset nets by now. The stage SDC files written
# after this hook no longer hold the reset exceptions, so clock-tree synthesis,
# global route and every later stage repair and report recovery and removal.
source $::env(CRW_ROOT)/syn/reset_timing.tcl

reset_exceptions unset_path_exceptions
sta::set_recovery_removal_checks_enabled 1
