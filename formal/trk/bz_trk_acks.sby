[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I. bz_trk_issue.v bz_trk_entry.v bz_trk_acks_fv.sv --top bz_trk_acks_fv
prep -top bz_trk_acks_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/bz_trk_issue.v
../../rtl/bz_trk_entry.v
bz_trk_acks_fv.sv
