# =============================================================================
# data_timing.tcl : leave reset checks and clear arcs out before placement
# =============================================================================

set ::sta_recovery_removal_checks_enabled 0
set ::sta_preset_clear_arcs_enabled       0
