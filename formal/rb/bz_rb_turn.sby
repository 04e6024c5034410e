[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. bz_req_buffer.v bz_rb_chain.v bz_rb_dispatch.v bz_rb_head_copy.v bz_rb_credit.v bz_ram_1r1w.v bz_rb_turn_fv.sv --top bz_rb_turn_fv --blackboxed-module bz_rb_chain --blackboxed-module bz_rb_dispatch --blackboxed-module bz_rb_head_copy --blackboxed-module bz_rb_credit --blackboxed-module bz_ram_1r1w
prep -top bz_rb_turn_fv
cutpoint -blackbox
flatten
opt_clean

[files]
../../rtl/include/bz_defs.vh
../../rtl/bz_req_buffer.v
../../rtl/bz_rb_chain.v
../../rtl/bz_rb_dispatch.v
../../rtl/bz_rb_head_copy.v
../../rtl/bz_rb_credit.v
../../rtl/bz_ram_1r1w.v
bz_rb_turn_fv.sv
