`verilator_config

// the macro stubs hold ports only, five modules in one file, so their inputs are unused and their outputs undriven
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macro_stubs.v"
lint_off -rule UNDRIVEN -file "*syn/asap7_macro_stubs.v"
lint_off -rule DECLFILENAME -file "*syn/asap7_macro_stubs.v"

// the flip-flop form of the register-file wrapper takes the write ports directly, so its wide write buses are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_ram_asap7_1r1w.v" -match "*wide_wdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_ram_asap7_1r1w.v" -match "*wide_wmask*"
