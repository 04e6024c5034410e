// proof size: 2 recall entries
`include "bz_defs_full.vh"
`undef BZ_RECALL_N
`define BZ_RECALL_N 2
`undef BZ_RECALL_BITS
`define BZ_RECALL_BITS 1
