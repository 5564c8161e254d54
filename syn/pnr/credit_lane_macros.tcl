# Macro placement of the credit lane

# Place the 42 register files in a block of 7 columns and 6 rows in the
# middle of the core, with their pin edges facing channels of 6.9 um. The
# macro placer packs them against the die edge, where their pins and the
# unit's ports compete for the same tracks.
set names {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

set columns 7
set x0 [expr {2 + 1223 * 0.054}]
set y0 [expr {2 + 119 * 0.27}]
set x_pitch [expr {240 * 0.054}]
set y_pitch [expr {100 * 0.27}]
set index 0
foreach name $names {
  set x [expr {$x0 + ($index % $columns) * $x_pitch}]
  set y [expr {$y0 + ($index / $columns) * $y_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts "credit lane: placed $index macros"
