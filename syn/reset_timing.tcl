# =============================================================================
# reset_timing.tcl : time reset recovery and clear arcs once placement begins
# =============================================================================

set ::sta_recovery_removal_checks_enabled 1

# clear and preset arcs
# The reset asserts just after an edge, so the paths from the clear and preset
# arcs to the ports and to registers without a reset are timed and repaired.
# A register that the reset clears or presets ignores its data pin while the
# reset is asserted, so the paths through the arcs into that pin are false.
# The register's data pins as the timer lists them include its clear pin,
# which is left out to keep the recovery and removal checks.
set ::sta_preset_clear_arcs_enabled 1

set reset_pins [all_registers -async_pins]
foreach pin $reset_pins {
    set name [get_full_name $pin]
    set reset_pin($name) 1
    set reset_register([string range $name 0 [expr {[string last / $name] - 1}]]) 1
}
set held_data_pins {}
foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if {[info exists reset_pin($name)]} {
        continue
    }
    if {[info exists reset_register([string range $name 0 [expr {[string last / $name] - 1}]])]} {
        lappend held_data_pins $pin
    }
}
if {[llength $reset_pins] > 0 && [llength $held_data_pins] > 0} {
    set_false_path -through $reset_pins -to $held_data_pins
}
