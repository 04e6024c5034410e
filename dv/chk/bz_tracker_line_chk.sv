`include "bz_defs.vh"

module bz_tracker_line_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dispatch_valid,
    input logic                        dispatch_ready,
    input logic [        `BZ_RB_W-1:0] dispatch_idx,
    input logic [`BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    input logic                        free_valid,
    input logic [        `BZ_RB_W-1:0] free_idx
);

  // requests handed to a tracker and not yet freed, with their lines
  logic [        `BZ_RB_N-1:0] held;
  logic [`BZ_SLICE_ADDR_W-1:0] line      [`BZ_RB_N];
  logic                        line_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (free_valid) held[free_idx] <= 1'b0;
      if (dispatch_valid && dispatch_ready) begin
        held[dispatch_idx] <= 1'b1;
        line[dispatch_idx] <= dispatch_slice_addr;
      end
    end
  end

  always_comb begin
    line_held = 1'b0;
    for (int i = 0; i < `BZ_RB_N; i++) begin
      if (held[i] && !(free_valid && int'(free_idx) == i) && line[i] == dispatch_slice_addr)
        line_held = 1'b1;
    end
  end

  // one tracker at a time holds a line, from the dispatch of its request to the free
  a_line_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && dispatch_ready |-> !line_held);

endmodule

bind bz_tracker bz_tracker_line_chk u_tracker_line_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dispatch_valid     (dispatch_valid),
    .dispatch_ready     (dispatch_ready),
    .dispatch_idx       (dispatch_idx),
    .dispatch_slice_addr(dispatch_slice_addr),
    .free_valid         (free_valid),
    .free_idx           (free_idx)
);
