[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I. bz_sf_ecc_enc.v bz_sf_ecc_dec.v bz_sf_compare.v bz_sf_decide.v bz_sf_victim.v bz_sf_update.v bz_sf_entries_fv.sv --top bz_sf_entries_fv
prep -top bz_sf_entries_fv

[files]
bz_defs_full.vh ../../rtl/include/bz_defs.vh
bz_defs.vh
../../rtl/bz_sf_ecc_enc.v
../../rtl/bz_sf_ecc_dec.v
../../rtl/bz_sf_compare.v
../../rtl/bz_sf_decide.v
../../rtl/bz_sf_victim.v
../../rtl/bz_sf_update.v
bz_sf_entries_fv.sv
