define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(BZ_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
set results $::env(BZ_RESULTS)
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# every signal net with two or more pins carries wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[lsearch {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire eq "NULL" || $wire eq ""} {
    incr unrouted
  }
}
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts "placed instances: $cells"
puts "routed nets: [expr {$nets - $unrouted}] of $nets"

foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -endpoint_path_count 1 -digits 1
  report_checks -path_delay min -scenes $corner -group_path_count 5 -endpoint_path_count 1 -digits 1
}
report_design_area
foreach {delay name} {max setup min hold} {
  foreach corner {WC BC} {
    puts "worst $name slack $corner: [format %.1f [sta::worst_slack -scene $corner -$delay]]"
    puts "total negative $name slack $corner: [format %.1f [sta::total_negative_slack -scene $corner -$delay]]"
  }
}
