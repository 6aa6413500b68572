# =============================================================================
# macro_place.tcl : SRAM macros in one row per bank
# =============================================================================
# Bank 0 lies at the bottom flipped, bank 1 above it upright, so the pins of
# both rows face the channel between them.

set halo      40.0
set channel   160.0

set block     [ord::get_db_block]
set core      [$block getCoreArea]
set dbu       [$block getDbUnitsPerMicron]
set core_x    [expr {[$core xMin] / double($dbu)}]
set core_y    [expr {[$core yMin] / double($dbu)}]

# Macros by bank
array set banks {}
foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }
    set name [$inst getName]
    if {![regexp {g_bank\\?\[(\d+)\\?\]} $name -> bank]} {
        set bank 0
    }
    lappend banks($bank) $name
}

# Rows
set row_y [expr {$core_y + $halo}]
foreach bank [lsort -integer [array names banks]] {
    set orient [expr {$bank % 2 == 0 ? "MX" : "R0"}]
    set x [expr {$core_x + $halo}]
    set height 0.0
    foreach name [lsort $banks($bank)] {
        set master [[$block findInst $name] getMaster]
        set width  [expr {[$master getWidth] / double($dbu)}]
        set height [expr {max($height, [$master getHeight] / double($dbu))}]
        place_macro -macro_name $name -location [list $x $row_y] -orientation $orient
        set x [expr {$x + $width + $halo}]
    }
    set row_y [expr {$row_y + $height + $channel}]
}
