`include "bz_defs.vh"

module bz_rb_progress_chk (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  acc_valid,
    input logic [                  `BZ_RB_W-1:0] acc_idx,
    input logic [          `BZ_SLICE_ADDR_W-1:0] acc_slice_addr,
    input logic                                  acc_elig,
    input logic                                  acc_chained,
    input logic [                 `BZ_RECALL_N-1:0] recall_valid,
    input logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic                                  recall_done_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    input logic                                  suc_valid,
    input logic [                  `BZ_RB_W-1:0] suc_idx,
    input logic                                  rel_valid,
    input logic [                  `BZ_RB_W-1:0] rel_idx,
    input logic                                  dispatch_valid,
    input logic                                  dispatch_ready,
    input logic [                  `BZ_RB_W-1:0] dispatch_idx,
    input logic                                  free_valid,
    input logic [                  `BZ_RB_W-1:0] free_idx
);

  localparam int N = `BZ_RB_N;
  localparam int RN = `BZ_RECALL_N;
  localparam int SW = `BZ_SLICE_ADDR_W;

  // ghost of the entries: older live requests of the line still owed, recall holding the line
  logic [N-1:0] s_live;
  logic [N-1:0] s_disp;
  logic [N-1:0] s_block;
  logic [`BZ_RECALL_BITS-1:0] s_block_idx[N];
  logic [SW-1:0] s_line[N];
  longint unsigned s_seq[N];
  int s_pred[N];
  longint unsigned seq;

  // ghost of the hand-over: resumed and not yet dispatched, and dispatch_ready cycles waited through
  logic [N-1:0] s_resumed;
  int s_grants[N];

  logic dispatch_fire;
  logic [N-1:0] s_ready;
  logic [N-1:0] suc_hot;
  logic [N-1:0] rel_hot;
  logic [N-1:0] acc_hot;
  logic [N-1:0] dispatch_hot;
  logic [N-1:0] push_hot;
  logic push_distinct;
  int acc_older;
  logic acc_recall;
  logic grants_bounded;

  assign dispatch_fire = dispatch_valid && dispatch_ready;

  always_comb begin
    suc_hot = '0;
    rel_hot = '0;
    acc_hot = '0;
    dispatch_hot = '0;
    if (suc_valid) suc_hot[suc_idx] = 1'b1;
    if (rel_valid) rel_hot[rel_idx] = 1'b1;
    if (acc_elig) acc_hot[acc_idx] = 1'b1;
    if (dispatch_fire) dispatch_hot[dispatch_idx] = 1'b1;
    push_hot = suc_hot | rel_hot | acc_hot;
    push_distinct = (suc_hot & rel_hot) == '0 && (suc_hot & acc_hot) == '0 && (rel_hot & acc_hot) == '0;
  end

  always_comb begin
    acc_older = 0;
    acc_recall = 1'b0;
    grants_bounded = 1'b1;
    for (int i = 0; i < N; i++) begin
      s_ready[i] = s_live[i] && !s_disp[i] && !s_block[i] && s_pred[i] == 0;
      if (s_live[i] && !(free_valid && int'(free_idx) == i) && s_line[i] == acc_slice_addr)
        acc_older++;
      if (s_resumed[i] && s_grants[i] > N) grants_bounded = 1'b0;
    end
    for (int r = 0; r < RN; r++) begin
      if (recall_valid[r] && !(recall_done_valid && int'(recall_done_idx) == r) && recall_slice_addr[r*SW+:SW] == acc_slice_addr)
        acc_recall = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_live <= '0;
      s_disp <= '0;
      s_block <= '0;
      s_resumed <= '0;
      seq <= 0;
    end else begin
      s_resumed <= (s_resumed & ~dispatch_hot) | push_hot;
      for (int j = 0; j < N; j++) begin
        if (push_hot[j]) s_grants[j] <= 0;
        else if (s_resumed[j] && dispatch_ready && !dispatch_hot[j]) s_grants[j] <= s_grants[j] + 1;
        if (free_valid && int'(free_idx) != j && s_live[j] && s_line[free_idx] == s_line[j] &&
            s_seq[free_idx] < s_seq[j])
          s_pred[j] <= s_pred[j] - 1;
        if (recall_done_valid && s_block[j] && s_block_idx[j] == recall_done_idx) s_block[j] <= 1'b0;
      end
      if (free_valid) begin
        s_live[free_idx] <= 1'b0;
        s_disp[free_idx] <= 1'b0;
      end
      if (dispatch_fire) s_disp[dispatch_idx] <= 1'b1;
      if (acc_valid) begin
        s_live[acc_idx]  <= 1'b1;
        s_disp[acc_idx]  <= 1'b0;
        s_line[acc_idx]  <= acc_slice_addr;
        s_seq[acc_idx]   <= seq;
        s_pred[acc_idx]  <= acc_older;
        s_block[acc_idx] <= acc_older == 0 && acc_recall;
        for (int r = 0; r < RN; r++) begin
          if (recall_valid[r] && !(recall_done_valid && int'(recall_done_idx) == r) && recall_slice_addr[r*SW+:SW] == acc_slice_addr)
            s_block_idx[acc_idx] <= r[`BZ_RECALL_BITS-1:0];
        end
        seq <= seq + 1;
      end
    end
  end

  // properties of the request-buffer progress proof
  a_buffered_only_while_transient :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> acc_chained == (acc_older != 0) && acc_elig == !(acc_older != 0 || acc_recall));
  a_stable_waiter_resumed :
  assert property (@(posedge clk) disable iff (!rst_n) (s_ready & ~s_resumed) == '0);
  a_oldest_waiter_resumed_only :
  assert property (@(posedge clk) disable iff (!rst_n) (s_resumed & ~s_ready) == '0);
  a_resumed_never_rebuffered :
  assert property (@(posedge clk) disable iff (!rst_n) push_distinct && (push_hot & (s_resumed | s_disp)) == '0);
  a_resumed_dispatched_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) grants_bounded);

endmodule

bind bz_req_buffer bz_rb_progress_chk u_progress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .acc_valid     (acc_valid),
    .acc_idx       (acc_idx),
    .acc_slice_addr(acc_slice_addr),
    .acc_elig      (acc_elig),
    .acc_chained   (acc_chained),
    .recall_valid     (recall_valid),
    .recall_slice_addr(recall_slice_addr),
    .recall_done_valid(recall_done_valid),
    .recall_done_idx  (recall_done_idx),
    .suc_valid     (suc_valid),
    .suc_idx       (suc_idx),
    .rel_valid     (rel_valid),
    .rel_idx       (rel_idx),
    .dispatch_valid(dispatch_valid),
    .dispatch_ready(dispatch_ready),
    .dispatch_idx  (dispatch_idx),
    .free_valid    (free_valid),
    .free_idx      (free_idx)
);
