# =============================================================================
# synth.tcl : gatesyn synthesis with netlist, statistics and timing
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments, as name=value words
# -----------------------------------------------------------------------------
# Needed: top, out, sdc, libs (macros last) and lef.
array set opt {
    lists   {}
    files   {}
    include {}
    params  {}
    defines {}
    threads 1
    stages  0
}
foreach word $argv {
    if {![regexp {^([a-z]+)=(.*)$} $word -> key value]} {
        puts stderr "synth.tcl: argument not of the form name=value: $word"
        exit 2
    }
    set opt($key) $value
}
foreach key {top out sdc libs lef} {
    if {![info exists opt($key)] || $opt($key) eq ""} {
        puts stderr "synth.tcl: missing argument $key"
        exit 2
    }
}

# -----------------------------------------------------------------------------
# Sources from the file lists
# -----------------------------------------------------------------------------
set sources $opt(files)
set includes $opt(include)
foreach list $opt(lists) {
    set channel [open $list r]
    set text [read $channel]
    close $channel
    foreach line [split $text "\n"] {
        regsub {//.*$} $line {} line
        set line [string trim $line]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^\+incdir\+(.*?)\+?$} $line -> folder]} {
            lappend includes $folder
        } else {
            lappend sources $line
        }
    }
}

set rtl_options [list -top $opt(top)]
foreach folder $includes {
    lappend rtl_options -include $folder
}
foreach define $opt(defines) {
    lappend rtl_options -define $define
}
foreach param $opt(params) {
    lappend rtl_options -parameter $param
}

# -----------------------------------------------------------------------------
# Libraries, design and constraints
# -----------------------------------------------------------------------------
foreach lib $opt(libs) {
    read_liberty $lib
}
read_lef $opt(lef)
read_rtl {*}$rtl_options {*}$sources

set_thread_count $opt(threads)
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $opt(sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
file mkdir $opt(out)
set base [file join $opt(out) $opt(top)]
if {$opt(stages)} {
    file delete -force $base.stages
    synthesize -stages $base.stages
} else {
    synthesize
}

write_netlist $base.v
report_cell_usage > $base.stat
report_results > $base.results
report_estimate -path_count 4 > $base.estimate
report_checks -path_count 20 -format end > $base.paths
report_checks >> $base.paths

# -----------------------------------------------------------------------------
# Timing summary
# -----------------------------------------------------------------------------
proc read_text {path} {
    set channel [open $path r]
    set text [read $channel]
    close $channel
    return $text
}

# The estimate of the layout gives the sign-off slack of synthesis. Its
# latest path of each kind is listed, so the least slack among them counts.
set worst ""
foreach line [split [read_text $base.estimate] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> from to slack]} {
        if {$worst eq "" || $slack < $worst} {
            set worst $slack
            set worst_from $from
            set worst_to $to
        }
    }
}

set results [read_text $base.results]
if {$worst eq ""
    || ![regexp -line {^cells (\d+)$} $results -> cells]
    || ![regexp -line {^registers (\d+)$} $results -> registers]
    || ![regexp -line {^area ([0-9.]+)$} $results -> area]
    || ![regexp -line {^worst slack (\S+)$} $results -> ideal]} {
    puts stderr "synth.tcl: timing or area report incomplete, see $base.estimate and $base.results"
    exit 1
}

set macros [llength [get_cells -quiet -filter "is_macro==true" *]]
set channel [open $base.summary w]
puts $channel [format "%-22s %s" top $opt(top)]
puts $channel [format "%-22s %s" parameters [join $opt(params) " "]]
puts $channel [format "%-22s %s" cells $cells]
puts $channel [format "%-22s %s" registers $registers]
puts $channel [format "%-22s %s" macros $macros]
puts $channel [format "%-22s %s" area_um2 $area]
puts $channel [format "%-22s %s" period_ns [get_property [lindex [all_clocks] 0] period]]
puts $channel [format "%-22s %s" worst_slack_ns $worst]
puts $channel [format "%-22s %s" worst_slack_ideal_ns $ideal]
puts $channel [format "%-22s %s" critical_from $worst_from]
puts $channel [format "%-22s %s" critical_to $worst_to]
close $channel
puts [read_text $base.summary]
