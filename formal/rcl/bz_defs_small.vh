// proof size: 2 recall entries
`include "bz_defs_full.vh"
`undef BZ_RCL_N
`define BZ_RCL_N 2
`undef BZ_RCL_BITS
`define BZ_RCL_BITS 1
