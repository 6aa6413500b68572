# =============================================================================
# corner_slack.tcl : laypnr setup, hold, reset and clear arc slack per corner
# =============================================================================
# Run as `laypnr -exit corner_slack.tcl` with CORNER_LOGS and CORNER_RESULTS
# naming the flow's log and result folders of one layout, CORNER_OUT the file
# to write, and CORNER_LIBS_<corner> the Liberty files of each corner. The
# flow's final report gives only the worst slack over all corners, so the
# routed design is timed again here one corner at a time.

foreach name {CORNER_LOGS CORNER_RESULTS CORNER_OUT} {
    if {![info exists ::env($name)]} {
        puts stderr "corner_slack.tcl: $name not set"
        exit 2
    }
}
set logs    $::env(CORNER_LOGS)
set results $::env(CORNER_RESULTS)

# -----------------------------------------------------------------------------
# Libraries, the same as the flow's final report read
# -----------------------------------------------------------------------------
set channel [open [file join $logs 6_report.log] r]
set text [read $channel]
close $channel

set corners {}
foreach {line corner lib} [regexp -all -inline -line {^read_liberty -corner (\S+) (\S+)$} $text] {
    if {[lsearch -exact $corners $corner] < 0} {
        lappend corners $corner
    }
    lappend flow_libs($corner) [file normalize $lib]
}
if {[llength $corners] == 0} {
    puts stderr "corner_slack.tcl: no corner libraries in $logs/6_report.log"
    exit 1
}

# A layout repaired against other libraries than the given ones fails here.
foreach corner $corners {
    if {![info exists ::env(CORNER_LIBS_$corner)]} {
        puts stderr "corner_slack.tcl: CORNER_LIBS_$corner not set"
        exit 2
    }
    set libs($corner) {}
    foreach lib $::env(CORNER_LIBS_$corner) {
        lappend libs($corner) [file normalize $lib]
    }
    if {[lsort $libs($corner)] ne [lsort $flow_libs($corner)]} {
        puts stderr "corner_slack.tcl: the flow read other $corner libraries than given"
        puts stderr "  flow:  [join [lsort $flow_libs($corner)] "\n         "]"
        puts stderr "  given: [join [lsort $libs($corner)] "\n         "]"
        exit 1
    }
}

define_corners {*}$corners
foreach corner $corners {
    foreach lib $libs($corner) {
        puts "corner $corner library $lib"
        read_liberty -corner $corner $lib
    }
}

# -----------------------------------------------------------------------------
# Routed design with its extracted parasitics
# -----------------------------------------------------------------------------
read_db  [file join $results 6_final.odb]
read_sdc [file join $results 6_final.sdc]
read_spef [file join $results 6_final.spef]

# The flow's constraints may carry settings that leave out recovery and
# removal or take in clear and preset arcs, so both are set after them.
set ::sta_recovery_removal_checks_enabled 1
set ::sta_preset_clear_arcs_enabled 0

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

set channel [open $::env(CORNER_OUT) w]
puts $channel [format "%-28s %.1f" die_width_um  [expr {[$die dx] / double($dbu)}]]
puts $channel [format "%-28s %.1f" die_height_um [expr {[$die dy] / double($dbu)}]]
foreach corner $corners {
    puts $channel [format "%-28s %.3f" setup_$corner [worst_slack -max -corner $corner]]
    puts $channel [format "%-28s %.3f" hold_$corner  [worst_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Reset recovery and removal at each corner
# -----------------------------------------------------------------------------
# These checks form the asynchronous path group. A layout without one fails,
# because its reset would go untimed. Each check gives its least slack, the
# number of pins it times and the pins of its worst path.
if {![sta::is_path_group_name asynchronous]} {
    puts stderr "corner_slack.tcl: no recovery or removal check in the design"
    exit 1
}
foreach corner $corners {
    foreach {check delay} {recovery max removal min} {
        set ends [find_timing_paths -path_group asynchronous -path_delay $delay \
                      -corner $corner -group_path_count 10000000 \
                      -endpoint_path_count 1 -sort_by_slack]
        if {[llength $ends] == 0} {
            puts stderr "corner_slack.tcl: no $check check at the $corner corner"
            exit 1
        }
        set worst [lindex $ends 0]
        puts $channel [format "%-28s %.3f" ${check}_$corner [get_property $worst slack]]
        puts $channel [format "%-28s %d" ${check}_pins_$corner [llength $ends]]
        puts $channel [format "%-28s %s" ${check}_from_$corner \
                           [get_full_name [get_property $worst startpoint]]]
        puts $channel [format "%-28s %s" ${check}_to_$corner \
                           [get_full_name [get_property $worst endpoint]]]
    }
}

# -----------------------------------------------------------------------------
# Paths through clear and preset arcs at each corner
# -----------------------------------------------------------------------------
# The reset asserts just after an edge, so the clear and preset arcs of the
# reset registers start paths to the ports and to other registers. The timer
# skips these arcs unless told, so they are turned on only here, after the
# figures above. Ends at an asynchronous pin are the recovery and removal
# checks and are left out. Ports (port) and registers or macros without a
# clear or preset pin (data) must meet setup and hold. A register with one
# (held) is cleared by the same reset, which overrides its data pin, so its
# ends are reported only.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
    puts stderr "corner_slack.tcl: no register with a clear or preset pin"
    exit 1
}
foreach pin $async_pins {
    set name [get_full_name $pin]
    set is_async($name) 1
    set has_async([string range $name 0 [expr {[string last / $name] - 1}]]) 1
}
set ::sta_preset_clear_arcs_enabled 1

foreach corner $corners {
    foreach {check delay} {setup max hold min} {
        set ends [find_timing_paths -through $async_pins -path_delay $delay \
                      -corner $corner -group_path_count 10000000 \
                      -endpoint_path_count 1 -sort_by_slack]
        foreach kind {port data held} {
            set first($kind) {}
            set hits($kind) 0
        }
        foreach end $ends {
            set pin [get_property $end endpoint]
            set name [get_full_name $pin]
            if {[info exists is_async($name)]} {
                continue
            }
            if {[$pin is_top_level_port]} {
                set kind port
            } elseif {[info exists has_async([string range $name 0 [expr {[string last / $name] - 1}]])]} {
                set kind held
            } else {
                set kind data
            }
            if {$first($kind) eq {}} {
                set first($kind) $end
            }
            incr hits($kind)
        }
        if {$hits(port) + $hits(data) + $hits(held) == 0} {
            puts stderr "corner_slack.tcl: no path through a clear arc at the $corner corner ($check)"
            exit 1
        }
        foreach kind {port data held} {
            set key clear_${check}_${kind}
            puts $channel [format "%-28s %d" ${key}_ends_$corner $hits($kind)]
            if {$hits($kind) == 0} {
                continue
            }
            set end $first($kind)
            puts $channel [format "%-28s %.3f" ${key}_$corner [get_property $end slack]]
            puts $channel [format "%-28s %s" ${key}_from_$corner \
                               [get_full_name [get_property $end startpoint]]]
            puts $channel [format "%-28s %s" ${key}_to_$corner \
                               [get_full_name [get_property $end endpoint]]]
        }
    }
}
close $channel
exit
