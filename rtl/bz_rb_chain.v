`include "bz_defs.vh"

module bz_rb_chain #(
    parameter N        = `BZ_RB_N,
    parameter IDX_W    = `BZ_RB_W,
    parameter LINE_W   = `BZ_SLICE_ADDR_W,
    parameter RECALL_N = `BZ_RECALL_N,
    parameter RECALL_W = `BZ_RECALL_BITS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       accept_valid,
    input  wire [          IDX_W-1:0] accept_idx,
    input  wire [         LINE_W-1:0] accept_slice_addr,
    input  wire [       RECALL_N-1:0] recall_valid,
    input  wire [RECALL_N*LINE_W-1:0] recall_slice_addr,
    input  wire                       recall_done_valid,
    input  wire [       RECALL_W-1:0] recall_done_idx,
    input  wire                       free_valid,
    input  wire [          IDX_W-1:0] free_idx,
    output wire [              N-1:0] live,
    output wire [       N*LINE_W-1:0] line_flat,
    output wire                       accept_eligible,
    output wire                       accept_chained,
    output wire                       accept_blocked,
    output wire                       successor_valid,
    output wire [          IDX_W-1:0] successor_idx,
    output wire                       release_valid,
    output wire [          IDX_W-1:0] release_idx
);

  reg  [             N-1:0] live_reg;
  reg  [             N-1:0] tail_reg;
  reg  [      N*LINE_W-1:0] line_reg;
  reg  [       N*IDX_W-1:0] next_reg;
  reg  [      RECALL_N-1:0] block_valid_reg;
  reg  [RECALL_N*IDX_W-1:0] block_idx_reg;

  wire [             N-1:0] accept_hot;
  wire [             N-1:0] free_hot;
  wire [      RECALL_N-1:0] done_hot;
  wire [             N-1:0] tail_hit;
  wire [      RECALL_N-1:0] recall_hit;
  wire                      chain_hit;
  wire                      recall_any;
  wire [      RECALL_W-1:0] recall_idx;
  wire [             N-1:0] link_hot;
  wire [      RECALL_N-1:0] block_hot;

  function automatic [RECALL_W-1:0] encode_recall;
    input [RECALL_N-1:0] vector;
    integer k;
    begin
      encode_recall = {RECALL_W{1'b0}};
      for (k = 0; k < RECALL_N; k = k + 1) begin
        if (vector[k]) encode_recall = encode_recall | k[RECALL_W-1:0];
      end
    end
  endfunction

  assign accept_hot = accept_valid ? ({{(N - 1) {1'b0}}, 1'b1} << accept_idx) : {N{1'b0}};
  assign free_hot = free_valid ? ({{(N - 1) {1'b0}}, 1'b1} << free_idx) : {N{1'b0}};
  assign done_hot = recall_done_valid ? ({{(RECALL_N - 1) {1'b0}}, 1'b1} << recall_done_idx) : {RECALL_N{1'b0}};

  // line compare against live entries and recall entries
  // an entry that frees in this cycle is left out, so a request never links behind a finished tail,
  // and a recall entry that finishes in this cycle is left out for the same reason
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_cmp
      assign tail_hit[i] = live_reg[i] && tail_reg[i] && !free_hot[i] &&
          (line_reg[i*LINE_W+:LINE_W] == accept_slice_addr);
    end
    for (i = 0; i < RECALL_N; i = i + 1) begin : g_recall_cmp
      assign recall_hit[i] = recall_valid[i] && !done_hot[i] && (recall_slice_addr[i*LINE_W+:LINE_W] == accept_slice_addr);
    end
  endgenerate

  assign chain_hit = |tail_hit;
  assign recall_any = |recall_hit;
  assign recall_idx = encode_recall(recall_hit);

  assign accept_chained = accept_valid && chain_hit;
  assign accept_blocked = accept_valid && !chain_hit && recall_any;
  assign accept_eligible = accept_valid && !chain_hit && !recall_any;
  assign link_hot = accept_valid ? tail_hit : {N{1'b0}};
  assign block_hot   = accept_blocked ? ({{(RECALL_N - 1) {1'b0}}, 1'b1} << recall_idx) : {RECALL_N{1'b0}};

  // successor of a finished head and head released by a recall
  assign successor_valid = free_valid && !tail_reg[free_idx];
  assign successor_idx = next_reg[free_idx*IDX_W+:IDX_W];
  assign release_valid = recall_done_valid && block_valid_reg[recall_done_idx];
  assign release_idx = block_idx_reg[recall_done_idx*IDX_W+:IDX_W];

  // entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg        <= {N{1'b0}};
      tail_reg        <= {N{1'b0}};
      block_valid_reg <= {RECALL_N{1'b0}};
    end else begin
      live_reg        <= (live_reg & ~free_hot) | accept_hot;
      tail_reg        <= (tail_reg & ~link_hot) | accept_hot;
      block_valid_reg <= (block_valid_reg & ~done_hot) | block_hot;
    end
  end

  // line addresses and links
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < N; k = k + 1) begin
      if (accept_hot[k]) line_reg[k*LINE_W+:LINE_W] <= accept_slice_addr;
      if (link_hot[k]) next_reg[k*IDX_W+:IDX_W] <= accept_idx;
    end
    for (k = 0; k < RECALL_N; k = k + 1) begin
      if (block_hot[k]) block_idx_reg[k*IDX_W+:IDX_W] <= accept_idx;
    end
  end

  assign live      = live_reg;
  assign line_flat = line_reg;

endmodule
