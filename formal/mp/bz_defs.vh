// proof size: 12-bit slice line addresses
`include "bz_defs_full.vh"
`undef BZ_SLICE_ADDR_W
`define BZ_SLICE_ADDR_W 12
`undef BZ_LA_W
`define BZ_LA_W 16
`undef BZ_PA_W
`define BZ_PA_W 22
