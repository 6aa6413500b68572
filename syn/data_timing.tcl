# =============================================================================
# data_timing.tcl : leave reset recovery checks out before placement
# =============================================================================

set ::sta_recovery_removal_checks_enabled 0
