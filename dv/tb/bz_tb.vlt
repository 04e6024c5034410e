`verilator_config

// the tests widen int indices and sized constants into 64-bit line numbers and int arguments
lint_off -rule WIDTHEXPAND -file "*dv/tests/*.svh"
