[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -DSYNTHESIS bz_ram_1r1w.v bz_fifo.v bz_ram_fifo.v bz_mp_write.v bz_mp_w_order_fv.sv --top bz_mp_w_order_fv
prep -top bz_mp_w_order_fv
setundef -undriven -anyseq

[files]
bz_defs.vh ../../rtl/include/bz_defs.vh
../../rtl/bz_ram_1r1w.v
../../rtl/bz_fifo.v
../../rtl/bz_ram_fifo.v
../../rtl/bz_mp_write.v
bz_mp_w_order_fv.sv
