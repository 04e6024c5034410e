`verilator_config

// the macro stubs hold ports only, five modules in one file, so their inputs are unused and their outputs undriven
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macro_stubs.v"
lint_off -rule UNDRIVEN -file "*syn/asap7_macro_stubs.v"
lint_off -rule DECLFILENAME -file "*syn/asap7_macro_stubs.v"
