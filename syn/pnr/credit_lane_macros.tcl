# Macro placement of the credit lane

# Place the 42 register files in a block of 9 columns and 5 rows in the
# middle of the core, with their pin edges facing channels of 6.9 um and
# rows 10.2 um apart. The macro placer packs them against the die edge,
# where their pins and the unit's ports compete for the same tracks.
set block [ord::get_db_block]
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

# Center the block on the core, on the site and row grid
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]
set site_w 0.054
set row_h 0.27
set columns 9
set rows [expr {([llength $names] + $columns - 1) / $columns}]
set x_pitch [expr {240 * $site_w}]
set y_pitch [expr {100 * $row_h}]
set macro_w 6.08
set macro_h 16.8
set block_w [expr {($columns - 1) * $x_pitch + $macro_w}]
set block_h [expr {($rows - 1) * $y_pitch + $macro_h}]
set x0 [expr {$core_x + round(($core_w - $block_w) / 2 / $site_w) * $site_w}]
set y0 [expr {$core_y + round(($core_h - $block_h) / 2 / $row_h) * $row_h}]

set index 0
foreach name $names {
  set x [expr {$x0 + ($index % $columns) * $x_pitch}]
  set y [expr {$y0 + ($index / $columns) * $y_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts "credit lane: placed $index macros from ($x0, $y0)"
