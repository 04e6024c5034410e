// proof size: 4 slots on each side, 4 AXI ids
`include "bz_defs_full.vh"
`undef BZ_IO_SLOTS
`define BZ_IO_SLOTS 4
`undef BZ_IO_SLOT_W
`define BZ_IO_SLOT_W 2
`undef BZ_IOID_W
`define BZ_IOID_W 2
