`include "bz_defs.vh"

module bz_sf_victim (
    input  wire [`BZ_SF_WAYS-1:0] valid,
    input  wire [`BZ_SF_WAYS-1:0] single,
    input  wire [`BZ_SF_WAYS-1:0] eligible,
    input  wire [ `BZ_PLRU_W-1:0] tree,
    output wire                   found,
    output wire [  `BZ_WAY_W-1:0] way
);

  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam PLRU_W = `BZ_PLRU_W;
  localparam NODES = 2 * WAYS - 1;

  function [WAY_W-1:0] plru_pick;
    input [PLRU_W-1:0] bits;
    input [WAYS-1:0] mask;
    reg [NODES-1:0] available;
    integer node;
    integer level;
    reg right;
    begin
      available = {NODES{1'b0}};
      for (node = 0; node < WAYS; node = node + 1) begin
        available[PLRU_W+node] = mask[node];
      end
      for (node = PLRU_W - 1; node >= 0; node = node - 1) begin
        available[node] = available[2*node+1] | available[2*node+2];
      end
      node = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        right = bits[node];
        if (right && !available[2*node+2]) begin
          right = 1'b0;
        end else if (!right && !available[2*node+1]) begin
          right = 1'b1;
        end
        node = 2 * node + 1 + (right ? 1 : 0);
      end
      plru_pick = node[WAY_W-1:0] - PLRU_W[WAY_W-1:0];
    end
  endfunction

  // invalid ways first, then single holders, then any
  wire [ WAYS-1:0] tier_invalid;
  wire [ WAYS-1:0] tier_single;
  wire [WAY_W-1:0] way_invalid;
  wire [WAY_W-1:0] way_single;
  wire [WAY_W-1:0] way_any;

  assign tier_invalid = eligible & ~valid;
  assign tier_single  = eligible & valid & single;
  assign way_invalid  = plru_pick(tree, tier_invalid);
  assign way_single   = plru_pick(tree, tier_single);
  assign way_any      = plru_pick(tree, eligible);

  assign found        = |eligible;
  assign way          = (|tier_invalid) ? way_invalid : (|tier_single) ? way_single : way_any;

endmodule
