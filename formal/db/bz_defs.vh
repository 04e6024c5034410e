// proof size: 8 lines, the last 2 set aside
`include "bz_defs_full.vh"
`undef BZ_DB_N
`define BZ_DB_N 8
`undef BZ_DB_W
`define BZ_DB_W 3
`undef BZ_DB_IO_BASE
`define BZ_DB_IO_BASE 6
