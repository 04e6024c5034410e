`include "bz_defs.vh"

module bz_rb_progress_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  accept_valid,
    input logic [                  `BZ_RB_W-1:0] accept_idx,
    input logic [          `BZ_SLICE_ADDR_W-1:0] accept_slice_addr,
    input logic                                  accept_eligible,
    input logic                                  accept_chained,
    input logic [                 `BZ_RECALL_N-1:0] recall_valid,
    input logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic                                  recall_done_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    input logic                                  successor_valid,
    input logic [                  `BZ_RB_W-1:0] successor_idx,
    input logic                                  release_valid,
    input logic [                  `BZ_RB_W-1:0] release_idx,
    input logic                                  dispatch_valid,
    input logic                                  dispatch_ready,
    input logic [                  `BZ_RB_W-1:0] dispatch_idx,
    input logic                                  free_valid,
    input logic [                  `BZ_RB_W-1:0] free_idx
);

  localparam int N = `BZ_RB_N;
  localparam int RECALL_N = `BZ_RECALL_N;
  localparam int LINE_W = `BZ_SLICE_ADDR_W;

  // ghost of the entries: older live requests of the line still owed, recall holding the line
  logic [N-1:0] shadow_live;
  logic [N-1:0] shadow_dispatched;
  logic [N-1:0] shadow_block;
  logic [`BZ_RECALL_BITS-1:0] shadow_block_idx[N];
  logic [LINE_W-1:0] shadow_line[N];
  longint unsigned shadow_sequence[N];
  int shadow_predecessors[N];
  longint unsigned next_sequence;

  // ghost of the hand-over: resumed and not yet dispatched, and dispatch_ready cycles waited through
  logic [N-1:0] shadow_resumed;
  int shadow_grants[N];

  logic dispatch_fire;
  logic [N-1:0] shadow_ready;
  logic [N-1:0] successor_hot;
  logic [N-1:0] release_hot;
  logic [N-1:0] accept_hot;
  logic [N-1:0] dispatch_hot;
  logic [N-1:0] push_hot;
  logic push_distinct;
  int accept_older;
  logic accept_recall;
  logic grants_bounded;

  assign dispatch_fire = dispatch_valid && dispatch_ready;

  always_comb begin
    successor_hot = '0;
    release_hot = '0;
    accept_hot = '0;
    dispatch_hot = '0;
    if (successor_valid) successor_hot[successor_idx] = 1'b1;
    if (release_valid) release_hot[release_idx] = 1'b1;
    if (accept_eligible) accept_hot[accept_idx] = 1'b1;
    if (dispatch_fire) dispatch_hot[dispatch_idx] = 1'b1;
    push_hot = successor_hot | release_hot | accept_hot;
    push_distinct = (successor_hot & release_hot) == '0 && (successor_hot & accept_hot) == '0 && (release_hot & accept_hot) == '0;
  end

  always_comb begin
    accept_older = 0;
    accept_recall = 1'b0;
    grants_bounded = 1'b1;
    for (int i = 0; i < N; i++) begin
      shadow_ready[i] = shadow_live[i] && !shadow_dispatched[i] && !shadow_block[i] && shadow_predecessors[i] == 0;
      if (shadow_live[i] && !(free_valid && int'(free_idx) == i) && shadow_line[i] == accept_slice_addr)
        accept_older++;
      if (shadow_resumed[i] && shadow_grants[i] > N) grants_bounded = 1'b0;
    end
    for (int r = 0; r < RECALL_N; r++) begin
      if (recall_valid[r] && !(recall_done_valid && int'(recall_done_idx) == r) && recall_slice_addr[r*LINE_W+:LINE_W] == accept_slice_addr)
        accept_recall = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= '0;
      shadow_dispatched <= '0;
      shadow_block <= '0;
      shadow_resumed <= '0;
      next_sequence <= 0;
    end else begin
      shadow_resumed <= (shadow_resumed & ~dispatch_hot) | push_hot;
      for (int j = 0; j < N; j++) begin
        if (push_hot[j]) shadow_grants[j] <= 0;
        else if (shadow_resumed[j] && dispatch_ready && !dispatch_hot[j]) shadow_grants[j] <= shadow_grants[j] + 1;
        if (free_valid && int'(free_idx) != j && shadow_live[j] && shadow_line[free_idx] == shadow_line[j] &&
            shadow_sequence[free_idx] < shadow_sequence[j])
          shadow_predecessors[j] <= shadow_predecessors[j] - 1;
        if (recall_done_valid && shadow_block[j] && shadow_block_idx[j] == recall_done_idx) shadow_block[j] <= 1'b0;
      end
      if (free_valid) begin
        shadow_live[free_idx] <= 1'b0;
        shadow_dispatched[free_idx] <= 1'b0;
      end
      if (dispatch_fire) shadow_dispatched[dispatch_idx] <= 1'b1;
      if (accept_valid) begin
        shadow_live[accept_idx]  <= 1'b1;
        shadow_dispatched[accept_idx]  <= 1'b0;
        shadow_line[accept_idx]  <= accept_slice_addr;
        shadow_sequence[accept_idx]   <= next_sequence;
        shadow_predecessors[accept_idx]  <= accept_older;
        shadow_block[accept_idx] <= accept_older == 0 && accept_recall;
        for (int r = 0; r < RECALL_N; r++) begin
          if (recall_valid[r] && !(recall_done_valid && int'(recall_done_idx) == r) && recall_slice_addr[r*LINE_W+:LINE_W] == accept_slice_addr)
            shadow_block_idx[accept_idx] <= r[`BZ_RECALL_BITS-1:0];
        end
        next_sequence <= next_sequence + 1;
      end
    end
  end

  // properties of the request-buffer progress proof
  a_buffered_only_while_transient :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> accept_chained == (accept_older != 0) && accept_eligible == !(accept_older != 0 || accept_recall));
  a_stable_waiter_resumed :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_ready & ~shadow_resumed) == '0);
  a_oldest_waiter_resumed_only :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_resumed & ~shadow_ready) == '0);
  a_resumed_never_rebuffered :
  assert property (@(posedge clk) disable iff (!rst_n) push_distinct && (push_hot & (shadow_resumed | shadow_dispatched)) == '0);
  a_resumed_dispatched_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) grants_bounded);

endmodule

bind bz_req_buffer bz_rb_progress_chk u_progress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept_valid     (accept_valid),
    .accept_idx       (accept_idx),
    .accept_slice_addr(accept_slice_addr),
    .accept_eligible      (accept_eligible),
    .accept_chained   (accept_chained),
    .recall_valid     (recall_valid),
    .recall_slice_addr(recall_slice_addr),
    .recall_done_valid(recall_done_valid),
    .recall_done_idx  (recall_done_idx),
    .successor_valid     (successor_valid),
    .successor_idx       (successor_idx),
    .release_valid     (release_valid),
    .release_idx       (release_idx),
    .dispatch_valid(dispatch_valid),
    .dispatch_ready(dispatch_ready),
    .dispatch_idx  (dispatch_idx),
    .free_valid    (free_valid),
    .free_idx      (free_idx)
);
