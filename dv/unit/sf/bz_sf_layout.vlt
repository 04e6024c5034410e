`verilator_config

// at layout size the directed tests still index full-size trackers and sets, and are compiled but not run
lint_off -rule SELRANGE -file "*dv/unit/sf/bz_sf_tb.sv"
