# The cells are placed in the order of the array, each in the middle of its own tile of the core,
# so that every cell sits next to the cells it passes operands and sums to. The macro placer
# scattered them over the core, which left neighbours a core width apart.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set cells [list]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]
      && [regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} [$inst getName] -> row column]} {
    lappend cells [list $row $column $inst]
  }
}
set dim [expr {int(round(sqrt([llength $cells])))}]
if {$dim * $dim != [llength $cells]} {
  error "[llength $cells] array cells do not form a square"
}

set tile_x [expr {double([$core dx]) / $dim}]
set tile_y [expr {double([$core dy]) / $dim}]
foreach entry $cells {
  lassign $entry row column inst
  set master [$inst getMaster]
  set x [expr {([$core xMin] + ($column + 0.5) * $tile_x - [$master getWidth] / 2.0) / $dbu}]
  set y [expr {([$core yMax] - ($row + 0.5) * $tile_y - [$master getHeight] / 2.0) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
