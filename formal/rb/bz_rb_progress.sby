[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. bz_rb_chain.v bz_rb_dispatch.v bz_rb_order_fv.sv bz_rb_progress_fv.sv --top bz_rb_progress_fv
prep -top bz_rb_progress_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/bz_rb_chain.v
../../rtl/bz_rb_dispatch.v
bz_rb_order_fv.sv
bz_rb_progress_fv.sv
