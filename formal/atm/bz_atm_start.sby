[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. bz_ram_1r1w.v bz_atomic.v bz_atm_start_fv.sv --top bz_atm_start_fv
prep -top bz_atm_start_fv
setundef -undriven -anyseq

[files]
../../rtl/include/bz_defs.vh
../lib/bz_ram_1r1w.v
../../rtl/bz_atomic.v
bz_atm_start_fv.sv
