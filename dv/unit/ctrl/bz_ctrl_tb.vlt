`verilator_config

// expect_eq compares flags, fields and words through one 64-bit argument pair, which zero-extends them
lint_off -rule WIDTHEXPAND -file "*dv/unit/ctrl/bz_ctrl_tb.sv" -match "*TASKREF 'expect_eq' expects 64 bits*"
