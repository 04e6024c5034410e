`include "bz_defs.vh"

module bz_sf_alloc (
    input  wire [ `BZ_SF_WAYS-1:0] valid,
    input  wire [ `BZ_SF_WAYS-1:0] busy,
    input  wire                    older_same_set,
    input  wire                    younger_same_set,
    input  wire [`BZ_RECALL_N-1:0] recall_free,
    input  wire                    older_claim_f3,
    input  wire                    older_claim_f4,
    output wire                    invalid_certain,
    output wire                    way_certain,
    output wire                    recall_certain
);

  localparam WAYS = `BZ_SF_WAYS;
  localparam RECALL_N = `BZ_RECALL_N;
  localparam COUNT_W = `BZ_WAY_W + 1;
  localparam RECALL_COUNT_W = `BZ_RECALL_BITS + 1;

  function [COUNT_W-1:0] count_ways;
    input [WAYS-1:0] mask;
    integer i;
    begin
      count_ways = {COUNT_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        count_ways = count_ways + {{(COUNT_W - 1) {1'b0}}, mask[i]};
      end
    end
  endfunction

  function [RECALL_COUNT_W-1:0] count_recall;
    input [RECALL_N-1:0] mask;
    integer i;
    begin
      count_recall = {RECALL_COUNT_W{1'b0}};
      for (i = 0; i < RECALL_N; i = i + 1) begin
        count_recall = count_recall + {{(RECALL_COUNT_W - 1) {1'b0}}, mask[i]};
      end
    end
  endfunction

  // claims by older accesses and younger same-set hits
  wire [COUNT_W-1:0] invalid_free;
  wire [COUNT_W-1:0] any_free;
  wire [COUNT_W-1:0] older_ways;
  wire [COUNT_W-1:0] taken_ways;
  wire [RECALL_COUNT_W-1:0] recall_count;
  wire [RECALL_COUNT_W-1:0] recall_claims;

  assign invalid_free = count_ways(~valid & ~busy);
  assign any_free = count_ways(~busy);
  assign older_ways = {{(COUNT_W - 1) {1'b0}}, older_same_set};
  assign taken_ways = older_ways + {{(COUNT_W - 1) {1'b0}}, younger_same_set};
  assign recall_count = count_recall(recall_free);
  assign recall_claims      = {{(RECALL_COUNT_W - 1) {1'b0}}, older_claim_f3}
                         + {{(RECALL_COUNT_W - 1) {1'b0}}, older_claim_f4};

  assign invalid_certain = (invalid_free > older_ways);
  assign way_certain = (any_free > taken_ways);
  assign recall_certain = (recall_count > recall_claims);

endmodule
