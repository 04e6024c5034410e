[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. bz_recall.v bz_recall_entries_fv.sv --top bz_recall_entries_fv
prep -top bz_recall_entries_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/bz_recall.v
bz_recall_entries_fv.sv
