# each corner needs libraries of its own, else its figures would be those of the other corner
foreach corner {WC BC} {
  if {![info exists ::env(BZ_${corner}_LIBS)] || [llength $::env(BZ_${corner}_LIBS)] == 0} {
    error "no liberty files for corner $corner (BZ_${corner}_LIBS)"
  }
}
if {[lsort $::env(BZ_WC_LIBS)] eq [lsort $::env(BZ_BC_LIBS)]} {
  error "the WC and BC corners read the same liberty files"
}
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(BZ_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(BZ_NETLIST)
link_design bz_home
read_sdc [file dirname [info script]]/constraints.sdc

# The reset net is buffered at placement, so before placement only data paths are timed.
set_false_path -from [get_ports rst_n]

# flip-flops outside macros by unit and by instance below it
set unit_flops [dict create]
set unit_cells [dict create]
set block_flops [dict create]
set macros 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {[string match fake* $ref]} {
    incr macros
    continue
  }
  set path [split [get_full_name $cell] /.]
  set unit [lindex $path 0]
  if {![string match u_* $unit]} {
    set unit bz_home
  }
  dict incr unit_cells $unit
  if {![string match DFF* $ref]} {
    continue
  }
  dict incr unit_flops $unit
  if {[llength $path] > 2} {
    regsub -all {\[[0-9]+\]} [lindex $path 1] {[*]} block
    dict incr block_flops "$unit/$block"
  }
}

set report [open $::env(BZ_REPORT) w]
set total 0
puts $report "flip-flops by unit"
foreach unit [lsort [dict keys $unit_flops]] {
  set count [dict get $unit_flops $unit]
  incr total $count
  puts $report [format "  %-28s %7d" $unit $count]
}
puts $report [format "  %-28s %7d" total $total]
puts $report "macros: $macros"
puts $report "\ncells by unit"
set cell_total 0
foreach unit [lsort [dict keys $unit_cells]] {
  set count [dict get $unit_cells $unit]
  incr cell_total $count
  puts $report [format "  %-28s %7d" $unit $count]
}
puts $report [format "  %-28s %7d" total $cell_total]
puts $report "\nflip-flops by instance (over 200)"
foreach block [lsort [dict keys $block_flops]] {
  set count [dict get $block_flops $block]
  if {$count > 200} {
    puts $report [format "  %-48s %7d" $block $count]
  }
}
close $report
puts "flip-flops outside macros: $total, macros: $macros"

# setup and hold at the slow and fast corners
set digits 1
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits $digits >> $::env(BZ_REPORT)
  report_checks -path_delay min -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
    -digits $digits >> $::env(BZ_REPORT)
}
# A corner without a timed path reports a worst slack of about 1e42, which would read as a pass,
# so the run fails instead.
foreach {delay name} {max setup min hold} {
  foreach corner {WC BC} {
    set worst [sta::worst_slack -scene $corner -$delay]
    if {abs($worst) >= 1e20} {
      error "no $name path timed at corner $corner (worst slack $worst)"
    }
    puts "worst $name slack $corner: [format %.1f $worst]"
    puts "total negative $name slack $corner: [format %.1f [sta::total_negative_slack -scene $corner -$delay]]"
  }
}
