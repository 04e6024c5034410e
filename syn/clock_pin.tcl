# clock pin within 1 um of the middle of the bottom edge
set block [ord::get_db_block]
if {[$block findBTerm clk] ne "NULL"} {
  set die [$block getDieArea]
  set middle [ord::dbu_to_microns [expr {([$die xMin] + [$die xMax]) / 2}]]
  set_io_pin_constraint -pin_names clk -region [format "bottom:%.3f-%.3f" [expr {$middle - 1}] [expr {$middle + 1}]]
  puts [format "clock_pin: clk at %.1f um of the bottom edge" $middle]
}
