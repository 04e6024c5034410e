`include "bz_defs.vh"

module bz_sf_update (
    input  wire [            `BZ_ROW_W-1:0] row_in,
    input  wire [`BZ_SF_WAYS*`BZ_ENT_W-1:0] row_fixed,
    input  wire [          `BZ_SF_WAYS-1:0] keep_fixed,
    input  wire                             fix,
    input  wire                             hit,
    input  wire [            `BZ_WAY_W-1:0] hit_way,
    input  wire                             alloc,
    input  wire                             touch,
    input  wire [            `BZ_TAG_W-1:0] tag,
    input  wire [            `BZ_ECC_W-1:0] tag_check,
    input  wire [             `BZ_ST_W-1:0] new_state,
    input  wire [        `BZ_SHARERS_W-1:0] new_sharers,
    input  wire [            `BZ_ECC_W-1:0] inj_mask,
    input  wire [          `BZ_SF_WAYS-1:0] busy,
    output wire [            `BZ_ROW_W-1:0] row_out,
    output wire [            `BZ_WAY_W-1:0] way,
    output wire                             way_found,
    output wire                             evict_valid,
    output wire [            `BZ_TAG_W-1:0] victim_tag,
    output wire [             `BZ_ST_W-1:0] evict_state,
    output wire [        `BZ_SHARERS_W-1:0] evict_sharers
);

  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam PLRU_W = `BZ_PLRU_W;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam DATA_W = `BZ_ENT_DATA_W;
  localparam TAG_W = `BZ_TAG_W;
  localparam STATE_W = `BZ_ST_W;
  localparam SHARERS_W = `BZ_SHARERS_W;
  localparam ECC_W = `BZ_ECC_W;
  localparam STATE_LSB = SHARERS_W;
  localparam TAG_LSB = SHARERS_W + STATE_W;
  localparam ROW_BITS = WAYS * ENTRY_W;
  localparam PLRU_LSB = WAYS * ENTRY_W;

  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] touched;
    integer node;
    integer level;
    reg right;
    begin
      plru_touch = bits;
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        right = touched[WAY_W-1-level];
        plru_touch[node] = !right;
        node = 2 * node + 1 + (right ? 1 : 0);
      end
    end
  endfunction

  // way classes of the newest row
  wire [  WAYS-1:0] valid;
  wire [  WAYS-1:0] single;
  wire [PLRU_W-1:0] tree;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_class
      wire [STATE_W-1:0] state;
      wire               pointer1_valid;

      assign state = row_in[w*ENTRY_W+STATE_LSB+:STATE_W];
      assign pointer1_valid = row_in[w*ENTRY_W+`BZ_SHARERS_PTR1_V];
      assign valid[w] = (state != `BZ_ST_INV);
      assign single[w] = (state == `BZ_ST_UNIQUE) || ((state == `BZ_ST_PTR) && !pointer1_valid);
    end
  endgenerate

  assign tree = row_in[PLRU_LSB+:PLRU_W];

  // victim among the eligible ways
  wire [WAY_W-1:0] victim_way;

  bz_sf_victim u_victim (
      .valid   (valid),
      .single  (single),
      .eligible(~busy),
      .tree    (tree),
      .found   (way_found),
      .way     (victim_way)
  );

  assign way = hit ? hit_way : victim_way;

  wire [DATA_W-1:0] victim_entry;

  assign victim_entry = row_in[victim_way*ENTRY_W+:DATA_W];
  assign evict_valid = alloc && !hit && valid[victim_way];
  assign victim_tag = victim_entry[TAG_LSB+:TAG_W];
  assign evict_state = victim_entry[STATE_LSB+:STATE_W];
  assign evict_sharers = victim_entry[SHARERS_W-1:0];

  // new entry, with the tag's share of the check bits computed before F0
  wire [  ECC_W-1:0] rest_check;
  wire [ENTRY_W-1:0] new_entry;

  bz_sf_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data ({{TAG_W{1'b0}}, new_state, new_sharers}),
      .check(rest_check)
  );

  assign new_entry = {tag_check ^ rest_check ^ inj_mask, tag, new_state, new_sharers};

  // new row
  wire write_entry;
  wire [ROW_BITS-1:0] row_entries;
  wire [ROW_BITS-1:0] row_corrected;
  wire [ROW_BITS-1:0] row_kept;
  wire [WAYS-1:0] corrected_valid;
  wire [WAYS*WAYS-1:0] same_line;
  wire [WAYS-1:0] duplicate;

  assign write_entry = !fix && (hit || alloc);

  // A corrected entry that no newer access has rewritten is taken from the corrected row, because
  // the newest row still carries the error. The select sits on the data side of the entry mux, away
  // from the victim choice.
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_corrected
      assign row_corrected[w*ENTRY_W+:ENTRY_W] = keep_fixed[w] ? row_fixed[w*ENTRY_W+:ENTRY_W]
                                                               : row_in[w*ENTRY_W+:ENTRY_W];
      assign corrected_valid[w] = (row_corrected[w*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV);
    end
  endgenerate

  // valid entries of one tag
  genvar o;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_same
      assign same_line[w*WAYS+w] = 1'b0;
      for (o = w + 1; o < WAYS; o = o + 1) begin : g_other
        wire same;

        assign same = corrected_valid[w] && corrected_valid[o]
                   && (row_corrected[w*ENTRY_W+TAG_LSB+:TAG_W] == row_corrected[o*ENTRY_W+TAG_LSB+:TAG_W]);
        assign same_line[w*WAYS+o] = same;
        assign same_line[o*WAYS+w] = same;
      end
    end
  endgenerate

  // A correction that gives an entry the tag of another valid entry writes it Invalid, so the set
  // keeps one entry per line. The uncorrected entry stays, and of corrected ones the lowest way.
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_row
      wire [WAYS-1:0] corrected_above;

      assign corrected_above = keep_fixed & (({WAYS{1'b1}} << w) << 1);
      assign duplicate[w] = keep_fixed[w] && (|(same_line[w*WAYS+:WAYS] & ~corrected_above));
      assign row_kept[w*ENTRY_W+:ENTRY_W] = duplicate[w] ? {ENTRY_W{1'b0}} : row_corrected[w*ENTRY_W+:ENTRY_W];
      assign row_entries[w*ENTRY_W+:ENTRY_W] = (write_entry && (way == w)) ? new_entry
                                                                         : row_kept[w*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign row_out = {(!fix && touch) ? plru_touch(tree, way) : tree, row_entries};

endmodule
