# Blocks stand in one row across the middle of the core, by instance name, with BLOCK_CHANNEL between
# them and at both ends, unmirrored so that their pins stay on the tracks they were placed on.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {round($::env(BLOCK_CHANNEL) * $dbu)}]

# pins of a block lie on the M4 and M5 tracks (pitch 48 nm), and rows are 270 nm high
set x_step [expr {round(0.432 * $dbu)}]
set y_step [expr {round(2.160 * $dbu)}]

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend names [list [$inst getName] $inst]
  }
}
set blocks {}
foreach pair [lsort -index 0 $names] {
  lappend blocks [lindex $pair 1]
}
if {$blocks eq ""} {
  error "block_row: the netlist has no block"
}

set x [expr {[$core xMin] + $channel}]
foreach inst $blocks {
  set master [$inst getMaster]
  set x [expr {(($x + $x_step - 1) / $x_step) * $x_step}]
  set y [expr {[$core yMin] + ([$core yMax] - [$core yMin] - [$master getHeight]) / 2}]
  set y [expr {($y / $y_step) * $y_step}]
  place_macro -macro_name [$inst getName] -orientation R0 \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  if {$x + [$master getWidth] > [$core xMax]} {
    error "block_row: the blocks do not fit in the core"
  }
  set x [expr {$x + [$master getWidth] + $channel}]
}
puts [format "block_row: %d blocks placed" [llength $blocks]]
