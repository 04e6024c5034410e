[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. bz_ram_1r1w.v bz_ram_1r1w_be.v bz_fifo.v bz_ram_fifo.v bz_db_grant.v bz_db_lines.v bz_data_buf.v bz_db_lines_fv.sv --top bz_db_lines_fv
prep -top bz_db_lines_fv
setundef -undriven -anyseq

[files]
bz_defs_full.vh ../../rtl/include/bz_defs.vh
bz_defs.vh
../lib/bz_ram_1r1w.v
../lib/bz_ram_1r1w_be.v
../../rtl/bz_fifo.v
../../rtl/bz_ram_fifo.v
../../rtl/bz_db_grant.v
../../rtl/bz_db_lines.v
../../rtl/bz_data_buf.v
bz_db_lines_fv.sv
