`include "bz_defs.vh"

module bz_trk_lookable (
    // only the operation, error and kind fields decide
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BZ_PL_W-1:0] payload,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                ok
);

  wire [`BZ_OP_W-1:0] op = payload[`BZ_PL_OP];
  wire supported = (op == `BZ_OP_RD_SHARED) || (op == `BZ_OP_RD_UNIQUE) || (op == `BZ_OP_UPGRADE) ||
                   (op == `BZ_OP_RD_ONCE) || (op == `BZ_OP_WRITEBACK) || (op == `BZ_OP_EVICT);

  assign ok = (payload[`BZ_PL_ERR] == `BZ_ERR_NONE) && (payload[`BZ_PL_KIND] == `BZ_KIND_AGENT) &&
              supported;

endmodule
