# =============================================================================
# macro_rows.tcl : SRAM macros in facing pairs of rows
# =============================================================================
# The macros have every pin on one long edge. Rows go up from the bottom of
# the core in pairs, the lower row flipped and the upper one upright, so the
# pins of each pair face the channel between them.

set halo      40.0
set channel   160.0

set block     [ord::get_db_block]
set core      [$block getCoreArea]
set dbu       [$block getDbUnitsPerMicron]
set core_x    [expr {[$core xMin] / double($dbu)}]
set core_y    [expr {[$core yMin] / double($dbu)}]
set core_xmax [expr {[$core xMax] / double($dbu)}]

# Macros by family, then by name
proc compare_macros {a b} {
    set order [string compare [lindex $a 0] [lindex $b 0]]
    if {$order == 0} {
        set order [string compare [lindex $a 1] [lindex $b 1]]
    }
    return $order
}

set macros {}
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
        lappend macros [list [$master getName] [$inst getName]]
    }
}
set macros [lsort -command compare_macros $macros]

# Rows, filled left to right
set rows {}
set row {}
set x [expr {$core_x + $halo}]
foreach entry $macros {
    set master [[$block findInst [lindex $entry 1]] getMaster]
    set width  [expr {[$master getWidth] / double($dbu)}]
    if {[llength $row] > 0 && $x + $width + $halo > $core_xmax} {
        lappend rows $row
        set row {}
        set x [expr {$core_x + $halo}]
    }
    lappend row [lindex $entry 1]
    set x [expr {$x + $width + $halo}]
}
if {[llength $row] > 0} {
    lappend rows $row
}

# Placement
set row_y [expr {$core_y + $halo}]
set index 0
foreach row $rows {
    set orient [expr {$index % 2 == 0 ? "MX" : "R0"}]
    set x [expr {$core_x + $halo}]
    set height 0.0
    foreach name $row {
        set master [[$block findInst $name] getMaster]
        set width  [expr {[$master getWidth] / double($dbu)}]
        set height [expr {max($height, [$master getHeight] / double($dbu))}]
        place_macro -macro_name $name -location [list $x $row_y] -orientation $orient
        set x [expr {$x + $width + $halo}]
    }
    set gap [expr {$index % 2 == 0 ? $channel : 2 * $halo}]
    set row_y [expr {$row_y + $height + $gap}]
    incr index
}
