// proof size: 4 ways, 3-bit tags
`include "bz_defs_full.vh"
`undef BZ_SF_WAYS
`define BZ_SF_WAYS 4
`undef BZ_WAY_W
`define BZ_WAY_W 2
`undef BZ_PLRU_W
`define BZ_PLRU_W 3
`undef BZ_TAG_W
`define BZ_TAG_W 3
