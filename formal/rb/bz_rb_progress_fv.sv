module bz_rb_progress_fv #(
    parameter N     = 4,
    parameter IDX_W = 2,
    parameter RECALL_N = 2
) (
    input wire             clk,
    input wire             accept_req,
    input wire [IDX_W-1:0] accept_pick,
    input wire             accept_line,
    input wire [RECALL_N-1:0] recall_start,
    input wire [RECALL_N-1:0] recall_start_line,
    input wire             recall_done_req,
    input wire             recall_done_pick,
    input wire             free_req,
    input wire [IDX_W-1:0] free_pick,
    input wire             dispatch_ready
);

  localparam COUNT_W = 4;

  // the order proof's environment, ghost order and strengthening
  bz_rb_order_fv #(
      .N    (N),
      .IDX_W(IDX_W),
      .RECALL_N(RECALL_N)
  ) u_order (
      .clk           (clk),
      .accept_req       (accept_req),
      .accept_pick      (accept_pick),
      .accept_line      (accept_line),
      .recall_start     (recall_start),
      .recall_start_line(recall_start_line),
      .recall_done_req  (recall_done_req),
      .recall_done_pick (recall_done_pick),
      .free_req      (free_req),
      .free_pick     (free_pick),
      .dispatch_ready(dispatch_ready)
  );

  wire rst_n = u_order.rst_n;
  wire accept_valid = u_order.accept_valid;
  wire accept_eligible = u_order.accept_eligible;
  wire accept_chained = u_order.accept_chained;
  wire [N-1:0] accept_older = u_order.accept_older;
  wire accept_recall = u_order.accept_recall;
  wire successor_valid = u_order.successor_valid;
  wire [IDX_W-1:0] successor_idx = u_order.successor_idx;
  wire release_valid = u_order.release_valid;
  wire [IDX_W-1:0] release_idx = u_order.release_idx;
  wire dispatch_valid = u_order.dispatch_valid;
  wire [IDX_W-1:0] dispatch_idx = u_order.dispatch_idx;
  wire dispatch_fire = dispatch_valid && dispatch_ready;
  wire [N-1:0] ghost_ready = u_order.ghost_ready;
  wire [N-1:0] ghost_dispatched = u_order.ghost_dispatched;

  // requests handed to the dispatch queue by the chains, and taken out by dispatch
  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};
  wire [N-1:0] successor_hot = successor_valid ? one << successor_idx : {N{1'b0}};
  wire [N-1:0] release_hot = release_valid ? one << release_idx : {N{1'b0}};
  wire [N-1:0] accept_hot = accept_eligible ? one << accept_pick : {N{1'b0}};
  wire [N-1:0] dispatch_hot = dispatch_fire ? one << dispatch_idx : {N{1'b0}};
  wire [N-1:0] push_hot = successor_hot | release_hot | accept_hot;
  wire push_distinct = (successor_hot & release_hot) == 0 && (successor_hot & accept_hot) == 0 && (release_hot & accept_hot) == 0;

  // ghost: resumed and not yet dispatched, and the tracker grants it has waited through
  reg [N-1:0] ghost_resumed;
  reg [COUNT_W-1:0] ghost_grants[0:N-1];
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_resumed <= {N{1'b0}};
      for (q = 0; q < N; q = q + 1) ghost_grants[q] <= {COUNT_W{1'b0}};
    end else begin
      ghost_resumed <= (ghost_resumed & ~dispatch_hot) | push_hot;
      for (q = 0; q < N; q = q + 1) begin
        if (push_hot[q]) ghost_grants[q] <= {COUNT_W{1'b0}};
        else if (ghost_resumed[q] && dispatch_ready && !dispatch_hot[q] && ghost_grants[q] != {COUNT_W{1'b1}})
          ghost_grants[q] <= ghost_grants[q] + 1'b1;
      end
    end
  end

  reg grants_bounded;
  integer k;
  always @* begin
    grants_bounded = 1'b1;
    for (k = 0; k < N; k = k + 1) begin
      if (ghost_resumed[k] && ghost_grants[k] > N) grants_bounded = 1'b0;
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
      assert (!accept_valid || (accept_chained == (|accept_older) && accept_eligible == !((|accept_older) || accept_recall)));
      stable_waiter_resumed : assert ((ghost_ready & ~ghost_resumed) == 0);
      oldest_waiter_resumed_only : assert ((ghost_resumed & ~ghost_ready) == 0);
      resumed_never_rebuffered : assert (push_distinct && (push_hot & (ghost_resumed | ghost_dispatched)) == 0);
      resumed_dispatched_in_bound : assert (grants_bounded);
    end
  end

  // inductive strengthening: the resumed requests are those in the queue or its head, and each
  // has at most N grants left to wait through
  wire [N-1:0] in_queue = u_order.in_queue;
  wire [N-1:0] in_head = u_order.in_head;
  wire head_valid = u_order.queue_head_valid;
  reg [IDX_W:0] left[0:N-1];
  integer a;
  always @* begin
    for (a = 0; a < N; a = a + 1) begin
      left[a] = in_head[a] ? {(IDX_W + 1) {1'b0}} : u_order.ahead[a] + (head_valid ? 1'b0 : 1'b1);
    end
  end

  always @* begin
    if (rst_n) begin
      assert (ghost_resumed == (in_queue | in_head));
      for (a = 0; a < N; a = a + 1) begin
        if (ghost_resumed[a]) assert ({1'b0, ghost_grants[a]} + left[a] <= N);
      end
    end
  end

endmodule
