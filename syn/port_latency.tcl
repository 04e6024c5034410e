# port delays from the unit's own clock insertion, see constraints.sdc
rename repair_timing_helper bz_repair_timing_helper
proc repair_timing_helper {args} {
  set sinks [get_pins -quiet -hierarchical -filter "is_register_clock==1"]
  if {![llength [get_ports -quiet clk]] || ![llength $sinks]} {
    # The event decoder has no register, so it has only port-to-port paths.
    puts "port_latency: no register clock pin, port delays kept from the ideal clock edge"
  } else {
    # earliest register or macro clock pin at the fast corner
    set early_pin {}
    foreach pin $sinks {
      set arrival [get_property $pin arrival_min_rise]
      if {$early_pin eq {} || $arrival < $early} {
        set early_pin $pin
        set early $arrival
      }
    }
    if {$early <= 0} {
      error "port_latency: no propagated clock at the register clock pins"
    }

    # A source latency cannot differ by corner in this OpenSTA, while the
    # insertion delay at the slow corner is about twice that at the fast one.
    # A reference pin carries the arrival of each corner instead. OpenSTA
    # keeps one reference pin per port, so minimum and maximum share it.
    set period [get_property [get_clocks clk] period]
    set in_ports [delete_from_list [all_inputs] [get_ports clk]]
    set_input_delay -max [expr {$period * 0.30}] -clock clk -reference_pin $early_pin $in_ports
    set_input_delay -min [expr {$period * 0.05}] -clock clk -reference_pin $early_pin $in_ports
    set_output_delay -max [expr {$period * 0.30}] -clock clk -reference_pin $early_pin [all_outputs]
    set_output_delay -min [expr {$period * 0.05}] -clock clk -reference_pin $early_pin [all_outputs]
    puts [format "port_latency: %d sinks, earliest %s at %.1f ps (BC) and %.1f ps (WC), port delays taken from its clock" \
      [llength $sinks] [get_full_name $early_pin] $early [get_property $early_pin arrival_max_rise]]
  }

  # Register-file write ports behind the ports clock later than the earliest
  # register and hold for 50 ps, so their repair can still pass the default cap.
  bz_repair_timing_helper -max_buffer_percent 100 {*}$args
}
