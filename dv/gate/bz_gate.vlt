`verilator_config

// the netlist is written by yosys from the liberty functions of the cells
lint_off -file "*/bz_home_cells.v"
lint_off -rule UNOPTFLAT
