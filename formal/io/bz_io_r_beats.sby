[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -DSYNTHESIS bz_ram_1r1w.v bz_ram_fifo.v bz_fifo.v bz_io_port_dec.v bz_io_port_beat.v bz_io_port_rd.v bz_io_r_beats_fv.sv --top bz_io_r_beats_fv
prep -top bz_io_r_beats_fv
setundef -undriven -anyseq

[files]
bz_defs.vh ../../rtl/include/bz_defs.vh
../../rtl/bz_ram_1r1w.v
../../rtl/bz_ram_fifo.v
../../rtl/bz_fifo.v
../../rtl/bz_io_port_dec.v
../../rtl/bz_io_port_beat.v
../../rtl/bz_io_port_rd.v
bz_io_r_beats_fv.sv
