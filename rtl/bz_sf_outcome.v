`include "bz_defs.vh"

module bz_sf_outcome (
    // access in F2
    input wire [`BZ_SLICE_ADDR_W-1:0] slice_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the state fields are read
    input wire [       `BZ_ROW_W-1:0] row,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        any_err,
    input wire                        hit_any,
    input wire                        keep,
    input wire                        waiter,
    input wire                        way_block,
    input wire                        recall_block,
    input wire [     `BZ_SF_WAYS-1:0] busy_f1,
    input wire                        younger_same_set,

    // recall entries and victims of older accesses
    input wire [    `BZ_RECALL_N-1:0] recall_match,
    input wire [    `BZ_RECALL_N-1:0] recall_free,
    input wire                        f4_victim_valid,
    input wire [ `BZ_RECALL_BITS-1:0] f4_victim_idx,
    input wire [`BZ_SLICE_ADDR_W-1:0] f4_victim_slice_addr,
    input wire                        f5_victim_valid,
    input wire [ `BZ_RECALL_BITS-1:0] f5_victim_idx,
    input wire [`BZ_SLICE_ADDR_W-1:0] f5_victim_slice_addr,

    // ways held or claimed by older accesses
    input wire                    f3_valid,
    input wire                    f3_held,
    input wire                    f3_alloc,
    input wire [   `BZ_WAY_W-1:0] f3_hit_way,
    input wire [`BZ_SET_BITS-1:0] f3_set,
    input wire                    f4_alloc,
    input wire [   `BZ_WAY_W-1:0] f4_way,
    input wire [`BZ_SET_BITS-1:0] f4_set,

    output reg  [     `BZ_SFST_W-1:0] status,
    output reg  [`BZ_RECALL_BITS-1:0] recall_idx,
    output wire [    `BZ_SF_WAYS-1:0] busy,
    output wire                       alloc_need,
    output wire                       line_match
);

  localparam SET_BITS = `BZ_SET_BITS;
  localparam WAYS = `BZ_SF_WAYS;
  localparam RECALL_N = `BZ_RECALL_N;
  localparam RECALL_BITS = `BZ_RECALL_BITS;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam STATE_W = `BZ_ST_W;
  localparam STATE_LSB = `BZ_SHARERS_W;

  wire [SET_BITS-1:0] set;

  assign set = slice_addr[SET_BITS-1:0];

  // lines under recall, including victims not yet in the recall entries
  wire                      f4_victim_match;
  wire                      f5_victim_match;
  reg     [RECALL_BITS-1:0] recall_match_idx;
  integer                   match_index;

  assign f4_victim_match = f4_victim_valid && (f4_victim_slice_addr == slice_addr);
  assign f5_victim_match = f5_victim_valid && (f5_victim_slice_addr == slice_addr);
  assign line_match = (|recall_match) || f4_victim_match || f5_victim_match;

  always @* begin
    recall_match_idx = {RECALL_BITS{1'b0}};
    for (match_index = RECALL_N - 1; match_index >= 0; match_index = match_index - 1) begin
      if (recall_match[match_index]) begin
        recall_match_idx = match_index[RECALL_BITS-1:0];
      end
    end
  end

  // can-allocate check; a release in the last cycle still counts as busy
  wire [WAYS-1:0] f3_hold_bit;
  wire [WAYS-1:0] f4_hold_bit;
  wire [WAYS-1:0] valid;
  wire            invalid_certain;
  wire            way_certain;
  wire            recall_certain;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_valid
      assign valid[w] = (row[w*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV);
    end
  endgenerate

  assign alloc_need = !hit_any && keep;
  assign f3_hold_bit = {{(WAYS - 1) {1'b0}}, f3_valid && f3_held} << f3_hit_way;
  assign f4_hold_bit = {{(WAYS - 1) {1'b0}}, f4_alloc} << f4_way;
  assign busy        = busy_f1 | ((f3_set == set) ? f3_hold_bit : {WAYS{1'b0}})
                     | ((f4_set == set) ? f4_hold_bit : {WAYS{1'b0}});

  bz_sf_alloc u_alloc (
      .valid           (valid),
      .busy            (busy),
      .older_same_set  (f3_valid && f3_alloc && (f3_set == set)),
      .younger_same_set(younger_same_set),
      .recall_free     (recall_free),
      .older_claim_f3  (f3_valid && f3_alloc),
      .older_claim_f4  (f4_victim_valid),
      .invalid_certain (invalid_certain),
      .way_certain     (way_certain),
      .recall_certain  (recall_certain)
  );

  // outcome
  wire block_way;
  wire block_recall;

  assign block_way = !waiter && way_block;
  assign block_recall = !waiter && recall_block;

  always @* begin
    recall_idx = recall_match_idx;
    if (any_err) begin
      status = `BZ_SFST_RETRY;
    end else if (line_match) begin
      status = `BZ_SFST_WAIT_RECALL_LINE;
      if (!(|recall_match)) begin
        recall_idx = f4_victim_match ? f4_victim_idx : f5_victim_idx;
      end
    end else if (alloc_need && (block_way || (!invalid_certain && !way_certain))) begin
      status = `BZ_SFST_WAIT_WAY;
    end else if (alloc_need && !invalid_certain && (!recall_certain || block_recall)) begin
      status = `BZ_SFST_WAIT_RECALL_ANY;
    end else begin
      status = `BZ_SFST_OK;
    end
  end

endmodule
