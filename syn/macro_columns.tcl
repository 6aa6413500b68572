# =============================================================================
# macro_columns.tcl : SRAM macros in pairs along the left and right edges
# =============================================================================
# The macros have every pin on one long edge. Each pair puts its lower macro
# flipped and its upper one upright, so that both face the channel between
# them, which opens onto the logic in the middle of the die. Pairs go to the
# lower of the two columns, and no route has to cross a macro.

set halo      40.0
set channel   160.0

set block     [ord::get_db_block]
set core      [$block getCoreArea]
set dbu       [$block getDbUnitsPerMicron]
set core_x    [expr {[$core xMin] / double($dbu)}]
set core_y    [expr {[$core yMin] / double($dbu)}]
set core_xmax [expr {[$core xMax] / double($dbu)}]

proc compare_macros {a b} {
    set order [string compare [lindex $a 0] [lindex $b 0]]
    if {$order == 0} {
        set order [string compare [lindex $a 1] [lindex $b 1]]
    }
    return $order
}

proc size_of {block name dbu} {
    set master [[$block findInst $name] getMaster]
    return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# Macros by family, then by name
set macros {}
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
        lappend macros [list [$master getName] [$inst getName]]
    }
}
set macros [lsort -command compare_macros $macros]

# Pairs, each to the lower column
set column_y(left)  [expr {$core_y + $halo}]
set column_y(right) [expr {$core_y + $halo}]
for {set i 0} {$i < [llength $macros]} {incr i 2} {
    set side [expr {$column_y(right) < $column_y(left) ? "right" : "left"}]
    set y $column_y($side)
    set orient MX
    foreach entry [lrange $macros $i [expr {$i + 1}]] {
        set name [lindex $entry 1]
        lassign [size_of $block $name $dbu] width height
        if {$side eq "left"} {
            set x [expr {$core_x + $halo}]
        } else {
            set x [expr {$core_xmax - $halo - $width}]
        }
        place_macro -macro_name $name -location [list $x $y] -orientation $orient
        set y [expr {$y + $height + ($orient eq "MX" ? $channel : 2 * $halo)}]
        set orient R0
    }
    set column_y($side) $y
}
