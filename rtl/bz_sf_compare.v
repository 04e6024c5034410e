`include "bz_defs.vh"

module bz_sf_compare (
    input  wire [        `BZ_SF_WAYS*`BZ_ENT_W-1:0] entries,
    input  wire [                    `BZ_TAG_W-1:0] tag,
    input  wire [             `BZ_SLICE_ADDR_W-1:0] slice_addr,
    input  wire [                 `BZ_RECALL_N-1:0] recall_valid,
    input  wire [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    output wire [                  `BZ_SF_WAYS-1:0] hit,
    output wire [        `BZ_SF_WAYS*`BZ_ECC_W-1:0] syndrome,
    output wire [                 `BZ_RECALL_N-1:0] recall_match
);

  localparam WAYS = `BZ_SF_WAYS;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam ECC_W = `BZ_ECC_W;
  localparam TAG_W = `BZ_TAG_W;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam RECALL_N = `BZ_RECALL_N;
  localparam TAG_LSB = `BZ_SHARERS_W + `BZ_ST_W;
  localparam STATE_LSB = `BZ_SHARERS_W;

  // raw tag compare beside the syndromes
  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire [ENTRY_W-1:0] entry;

      assign entry  = entries[w*ENTRY_W+:ENTRY_W];
      assign hit[w] = (entry[STATE_LSB+:`BZ_ST_W] != `BZ_ST_INV) && (entry[TAG_LSB+:TAG_W] == tag);

      bz_sf_ecc_dec u_dec (
          .entry   (entry),
          .syndrome(syndrome[w*ECC_W+:ECC_W])
      );
    end
  endgenerate

  // lines under recall
  genvar r;
  generate
    for (r = 0; r < RECALL_N; r = r + 1) begin : g_recall
      assign recall_match[r] = recall_valid[r] && (recall_slice_addr[r*SLICE_ADDR_W+:SLICE_ADDR_W] == slice_addr);
    end
  endgenerate

endmodule
