# =============================================================================
# reset_timing.tcl : time reset recovery again once placement begins
# =============================================================================

set ::sta_recovery_removal_checks_enabled 1
