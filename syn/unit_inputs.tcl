# minimum delay of unit inputs driven by other units, see constraints.sdc
set ::bz_block_inputs {rst_n slice_id s_req_* s_rsp_* s_dat_* snp_credit m_rsp_credit m_dat_credit \
  m_axi_* s_axi_* s_apb_*}

rename repair_timing_helper bz_repair_timing_helper
proc repair_timing_helper {args} {
  set inputs {}
  if {$::env(DESIGN_NAME) ne "bz_home"} {
    foreach port [all_inputs] {
      set name [get_full_name $port]
      if {$name eq "clk"} {
        continue
      }
      set block 0
      foreach pattern $::bz_block_inputs {
        if {[string match $pattern $name]} {
          set block 1
        }
      }
      if {!$block} {
        lappend inputs $port
      }
    }
  }

  # earliest clock arrival at a register or macro clock pin
  set sinks [get_pins -quiet -hierarchical -filter "is_register_clock==1"]
  if {[llength $inputs] && ![llength $sinks]} {
    # A unit without registers (the event decoder) has only port-to-port paths,
    # so its inputs keep the stated delays.
    puts "unit_inputs: [llength $inputs] ports driven by other units, no register, minimum input delays unchanged"
  } elseif {[llength $inputs]} {
    set insertion 1e30
    foreach pin $sinks {
      set insertion [expr {min($insertion, [get_property $pin arrival_min_rise])}]
    }
    if {$insertion <= 0} {
      error "unit_inputs: no propagated clock at the register clock pins"
    }
    set floor [expr {[get_property [get_clocks clk] period] * 0.05}]
    set delay [expr {max($insertion, $floor)}]
    set_input_delay -min $delay -clock clk $inputs
    puts [format "unit_inputs: %d ports driven by other units, clock insertion %.1f ps at %d sinks,\
      minimum input delay %.1f ps" [llength $inputs] $insertion [llength $sinks] $delay]
  }
  # The block inputs of the mesh ingress reach registers and register files
  # whose clock arrives up to 70 ps after the stated minimum input delay, and
  # their hold repair needs far more buffers than the default cap allows.
  bz_repair_timing_helper -max_buffer_percent 100 {*}$args
}
