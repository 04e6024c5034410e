[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I. bz_ram_1r1w.v bz_trk_surrender.v bz_trk_surrender_fv.sv --top bz_trk_surrender_fv
prep -top bz_trk_surrender_fv
setundef -undriven -anyseq

[files]
../../rtl/include/bz_defs.vh
../lib/bz_ram_1r1w.v
../../rtl/bz_trk_surrender.v
bz_trk_surrender_fv.sv
