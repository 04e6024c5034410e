set clk_period 1876

# a unit without a clock port is timed against a virtual clock
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clk_period [get_ports clk]
  set in_ports [delete_from_list [all_inputs] [get_ports clk]]
} else {
  create_clock -name clk -period $clk_period
  set in_ports [all_inputs]
}

# ports face registers of the neighbouring mesh stop, memory controller and apb bridge
set_input_delay -max [expr $clk_period * 0.30] -clock clk $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock clk $in_ports
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# A unit input that another unit drives is launched by a register whose clock
# comes from the same block clock tree, which brings it at about the insertion
# delay of this unit's own registers. After clock-tree synthesis,
# syn/unit_inputs.tcl therefore raises the minimum delay of such inputs to the
# earliest clock arrival inside the unit, and never lowers it below 5%. The
# inputs of bz_home keep the delays above.
