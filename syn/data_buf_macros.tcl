# register files of the data buffer in centred rows, one row per RAM
set block [ord::get_db_block]
set rows [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    regsub -all {\\?\[[0-9]+\\?\]} [$inst getName] {} row
    dict lappend rows $row $inst
  }
}

set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# Every macro keeps its pins on its left side and a channel there, and the
# rows stay clear of the core edges, where the pin placer puts the ports. The
# channel is two M5 strap pitches wide, because after the 2 um halos an 8 um
# channel could fall between two straps and leave its standard-cell rows
# without a ground connection.
set gap_x 10.8
set gap_y 18
set row_height 0
foreach row [dict keys $rows] {
  set master [[lindex [dict get $rows $row] 0] getMaster]
  set row_height [expr {max($row_height, [ord::dbu_to_microns [$master getHeight]])}]
}
set count [dict size $rows]
set height [expr {$count * $row_height + ($count - 1) * $gap_y}]
set y [expr {($core_ly + $core_uy + $height) / 2 - $row_height}]
foreach row [lsort [dict keys $rows]] {
  set insts [lsort -dictionary [lmap inst [dict get $rows $row] {$inst getName}]]
  set width [ord::dbu_to_microns [[[$block findInst [lindex $insts 0]] getMaster] getWidth]]
  set span [expr {[llength $insts] * ($width + $gap_x) - $gap_x}]
  set x [expr {($core_lx + $core_ux - $span) / 2}]
  foreach name $insts {
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
  }
  puts [format "data_buf_macros: %d macros of %s at y %.1f um" [llength $insts] $row $y]
  set y [expr {$y - $row_height - $gap_y}]
}
