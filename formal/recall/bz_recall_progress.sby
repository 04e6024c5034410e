[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. bz_recall.v bz_recall_entries_fv.sv bz_recall_progress_fv.sv --top bz_recall_progress_fv
prep -top bz_recall_progress_fv

[files]
bz_defs_full.vh ../../rtl/include/bz_defs.vh
bz_defs.vh bz_defs_small.vh
../../rtl/bz_recall.v
bz_recall_entries_fv.sv
bz_recall_progress_fv.sv
