module bz_rb_progress_fv #(
    parameter N     = 4,
    parameter IDX_W = 2,
    parameter RECALL_N = 2
) (
    input wire             clk,
    input wire             acc_req,
    input wire [IDX_W-1:0] acc_pick,
    input wire             acc_line,
    input wire [RECALL_N-1:0] recall_start,
    input wire [RECALL_N-1:0] recall_start_line,
    input wire             recall_done_req,
    input wire             recall_done_pick,
    input wire             free_req,
    input wire [IDX_W-1:0] free_pick,
    input wire             dispatch_ready
);

  localparam CNT_W = 4;

  // the order proof's environment, ghost order and strengthening
  bz_rb_order_fv #(
      .N    (N),
      .IDX_W(IDX_W),
      .RECALL_N(RECALL_N)
  ) u_order (
      .clk           (clk),
      .acc_req       (acc_req),
      .acc_pick      (acc_pick),
      .acc_line      (acc_line),
      .recall_start     (recall_start),
      .recall_start_line(recall_start_line),
      .recall_done_req  (recall_done_req),
      .recall_done_pick (recall_done_pick),
      .free_req      (free_req),
      .free_pick     (free_pick),
      .dispatch_ready(dispatch_ready)
  );

  wire rst_n = u_order.rst_n;
  wire acc_valid = u_order.acc_valid;
  wire acc_elig = u_order.acc_elig;
  wire acc_chained = u_order.acc_chained;
  wire [N-1:0] acc_older = u_order.acc_older;
  wire acc_recall = u_order.acc_recall;
  wire suc_valid = u_order.suc_valid;
  wire [IDX_W-1:0] suc_idx = u_order.suc_idx;
  wire rel_valid = u_order.rel_valid;
  wire [IDX_W-1:0] rel_idx = u_order.rel_idx;
  wire dispatch_valid = u_order.dispatch_valid;
  wire [IDX_W-1:0] dispatch_idx = u_order.dispatch_idx;
  wire dispatch_fire = dispatch_valid && dispatch_ready;
  wire [N-1:0] g_ready = u_order.g_ready;
  wire [N-1:0] g_disp = u_order.g_disp;

  // requests handed to the dispatch queue by the chains, and taken out by dispatch
  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};
  wire [N-1:0] suc_hot = suc_valid ? one << suc_idx : {N{1'b0}};
  wire [N-1:0] rel_hot = rel_valid ? one << rel_idx : {N{1'b0}};
  wire [N-1:0] acc_hot = acc_elig ? one << acc_pick : {N{1'b0}};
  wire [N-1:0] dispatch_hot = dispatch_fire ? one << dispatch_idx : {N{1'b0}};
  wire [N-1:0] push_hot = suc_hot | rel_hot | acc_hot;
  wire push_distinct = (suc_hot & rel_hot) == 0 && (suc_hot & acc_hot) == 0 && (rel_hot & acc_hot) == 0;

  // ghost: resumed and not yet dispatched, and the tracker grants it has waited through
  reg [N-1:0] g_resumed;
  reg [CNT_W-1:0] g_grants[0:N-1];
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      g_resumed <= {N{1'b0}};
      for (q = 0; q < N; q = q + 1) g_grants[q] <= {CNT_W{1'b0}};
    end else begin
      g_resumed <= (g_resumed & ~dispatch_hot) | push_hot;
      for (q = 0; q < N; q = q + 1) begin
        if (push_hot[q]) g_grants[q] <= {CNT_W{1'b0}};
        else if (g_resumed[q] && dispatch_ready && !dispatch_hot[q] && g_grants[q] != {CNT_W{1'b1}})
          g_grants[q] <= g_grants[q] + 1'b1;
      end
    end
  end

  reg grants_bounded;
  integer k;
  always @* begin
    grants_bounded = 1'b1;
    for (k = 0; k < N; k = k + 1) begin
      if (g_resumed[k] && g_grants[k] > N) grants_bounded = 1'b0;
    end
  end

  // properties
  // Eager Wake-up: a request waits in a chain only while an older request or a recall holds its
  // line, the oldest waiter is handed to dispatch in the cycle its line becomes stable and no
  // other waiter before it, a handed-over request is never handed over again, and it leaves
  // after at most N cycles with dispatch_ready in which another request or nothing leaves.
  always @* begin
    if (rst_n) begin
      buffered_only_while_transient :
      assert (!acc_valid || (acc_chained == (|acc_older) && acc_elig == !((|acc_older) || acc_recall)));
      stable_waiter_resumed : assert ((g_ready & ~g_resumed) == 0);
      oldest_waiter_resumed_only : assert ((g_resumed & ~g_ready) == 0);
      resumed_never_rebuffered : assert (push_distinct && (push_hot & (g_resumed | g_disp)) == 0);
      resumed_dispatched_in_bound : assert (grants_bounded);
    end
  end

  // inductive strengthening: the resumed requests are those in the queue or its head, and each
  // has at most N grants left to wait through
  wire [N-1:0] in_queue = u_order.in_queue;
  wire [N-1:0] in_head = u_order.in_head;
  wire head_valid = u_order.q_head_v;
  reg [IDX_W:0] left[0:N-1];
  integer a;
  always @* begin
    for (a = 0; a < N; a = a + 1) begin
      left[a] = in_head[a] ? {(IDX_W + 1) {1'b0}} : u_order.ahead[a] + (head_valid ? 1'b0 : 1'b1);
    end
  end

  always @* begin
    if (rst_n) begin
      assert (g_resumed == (in_queue | in_head));
      for (a = 0; a < N; a = a + 1) begin
        if (g_resumed[a]) assert ({1'b0, g_grants[a]} + left[a] <= N);
      end
    end
  end

endmodule
