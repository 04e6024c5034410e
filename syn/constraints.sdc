set clk_period 1876

# a unit without a clock port is timed against a virtual clock
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clk_period [get_ports clk]
  set in_ports [delete_from_list [all_inputs] [get_ports clk]]
} else {
  create_clock -name clk -period $clk_period
  set in_ports [all_inputs]
}

set_input_delay -max [expr $clk_period * 0.30] -clock clk $in_ports
set_input_delay -min [expr $clk_period * 0.05] -clock clk $in_ports
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk [all_outputs]

# neighbouring unit or block on every port
# A BUFx2 drives each input. Each output drives a BUFx2 input (0.51 fF) through
# 20 um of signal wire at the platform's 0.173 fF/um.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load [expr {0.51 + 20 * 0.173}] [all_outputs]

# The ports are driven and captured by registers of neighbouring units and
# blocks on the same balanced clock tree, so after clock-tree synthesis
# syn/port_latency.tcl moves every port delay from the ideal edge to the clock
# arrival at the earliest or latest register of this unit, at each corner.
