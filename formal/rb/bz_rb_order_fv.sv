module bz_rb_order_fv #(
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

  // reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // a free recall entry may start on any line, a busy one may finish
  reg [RECALL_N-1:0] recall_valid_reg;
  reg [RECALL_N-1:0] recall_slice_addr_reg;
  wire            recall_done_valid = rst_n && recall_done_req && (recall_done_pick < RECALL_N) && recall_valid_reg[recall_done_pick];

  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      recall_valid_reg <= {RECALL_N{1'b0}};
    end else begin
      if (recall_done_valid) recall_valid_reg[recall_done_pick] <= 1'b0;
      for (r = 0; r < RECALL_N; r = r + 1) begin
        if (recall_start[r] && !recall_valid_reg[r]) begin
          recall_valid_reg[r] <= 1'b1;
          recall_slice_addr_reg[r] <= recall_start_line[r];
        end
      end
    end
  end

  // ghost state
  reg [N-1:0] ghost_live;
  reg [N-1:0] ghost_dispatched;
  reg [N-1:0] ghost_block;
  reg [N-1:0] ghost_block_idx;
  reg [N-1:0] ghost_line;
  reg [N-1:0] ghost_older[0:N-1];
  reg [2:0] ghost_wait[0:N-1];
  reg [2:0] ghost_done[0:N-1];
  reg [N-1:0] ghost_was_ready;
  reg [N-1:0] ghost_ready;

  // environment: accept into an idle entry, free a dispatched one
  wire free_valid = rst_n && free_req && (free_pick < N) && ghost_live[free_pick] && ghost_dispatched[free_pick];
  wire         accept_valid = rst_n && accept_req && (accept_pick < N) && !ghost_live[accept_pick] &&
      !(free_valid && free_pick == accept_pick);

  wire [N-1:0] live;
  wire [N-1:0] line_flat;
  wire accept_eligible;
  wire accept_chained;
  wire accept_blocked;
  wire successor_valid;
  wire [IDX_W-1:0] successor_idx;
  wire release_valid;
  wire [IDX_W-1:0] release_idx;
  wire rd_en;
  wire [IDX_W-1:0] rd_addr;
  wire dispatch_valid;
  wire [IDX_W-1:0] dispatch_idx;
  wire dispatch_slice_addr;
  wire dispatch_payload;
  wire queue_full;
  reg rd_line_reg;

  // the line store, read one cycle after its address like the macro
  always @(posedge clk) begin
    if (rd_en) rd_line_reg <= line_flat[rd_addr];
  end

  bz_rb_chain #(
      .N     (N),
      .IDX_W (IDX_W),
      .LINE_W(1),
      .RECALL_N (RECALL_N),
      .RECALL_W (1)
  ) u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_valid     (accept_valid),
      .accept_idx       (accept_pick),
      .accept_slice_addr(accept_line),
      .recall_valid     (recall_valid_reg),
      .recall_slice_addr(recall_slice_addr_reg),
      .recall_done_valid(recall_done_valid),
      .recall_done_idx  (recall_done_pick),
      .free_valid    (free_valid),
      .free_idx      (free_pick),
      .live          (live),
      .line_flat     (line_flat),
      .accept_eligible      (accept_eligible),
      .accept_chained   (accept_chained),
      .accept_blocked   (accept_blocked),
      .successor_valid     (successor_valid),
      .successor_idx       (successor_idx),
      .release_valid     (release_valid),
      .release_idx       (release_idx)
  );

  bz_rb_dispatch #(
      .N     (N),
      .IDX_W (IDX_W),
      .LINE_W(1),
      .PAYLOAD_W  (1)
  ) u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .successor_valid           (successor_valid),
      .successor_idx             (successor_idx),
      .release_valid           (release_valid),
      .release_idx             (release_idx),
      .accept_valid               (accept_valid),
      .accept_eligible            (accept_eligible),
      .accept_idx             (accept_pick),
      .accept_slice_addr      (accept_line),
      .accept_payload         (1'b0),
      .rd_en               (rd_en),
      .rd_addr             (rd_addr),
      .rd_data             (1'b0),
      .rd_line             (rd_line_reg),
      .dispatch_valid      (dispatch_valid),
      .dispatch_ready      (dispatch_ready),
      .dispatch_idx        (dispatch_idx),
      .dispatch_slice_addr (dispatch_slice_addr),
      .dispatch_payload    (dispatch_payload),
      .head_load           (),
      .head_idx_next       (),
      .head_slice_addr_next(),
      .head_payload_next   (),
      .queue_full          (queue_full)
  );

  wire            dispatch_fire = dispatch_valid && dispatch_ready;

  // request j may go once no older request of its line is live and no recall holds it
  integer         i;
  integer         j;
  reg     [N-1:0] older_live;
  reg     [N-1:0] accept_older;
  reg             accept_recall;
  reg             accept_recall_idx;
  always @* begin
    for (j = 0; j < N; j = j + 1) begin
      older_live[j] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (ghost_live[i] && ghost_older[i][j] && ghost_line[i] == ghost_line[j]) older_live[j] = 1'b1;
      end
      ghost_ready[j] = ghost_live[j] && !ghost_dispatched[j] && !ghost_block[j] && !older_live[j];
    end
    for (i = 0; i < N; i = i + 1) begin
      accept_older[i] = ghost_live[i] && !(free_valid && free_pick == i) && ghost_line[i] == accept_line;
    end
    accept_recall = 1'b0;
    accept_recall_idx = 1'b0;
    for (i = 0; i < RECALL_N; i = i + 1) begin
      if (recall_valid_reg[i] && !(recall_done_valid && recall_done_pick == i) && recall_slice_addr_reg[i] == accept_line) begin
        accept_recall = 1'b1;
        accept_recall_idx = i;
      end
    end
  end

  integer p;
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_live <= {N{1'b0}};
      ghost_dispatched <= {N{1'b0}};
      ghost_block <= {N{1'b0}};
      ghost_was_ready <= {N{1'b0}};
      for (q = 0; q < N; q = q + 1) begin
        ghost_wait[q] <= 3'd0;
        ghost_done[q] <= 3'd0;
      end
    end else begin
      ghost_was_ready <= ghost_ready;
      for (q = 0; q < N; q = q + 1) begin
        if (!ghost_ready[q]) ghost_wait[q] <= 3'd0;
        else if (dispatch_fire && dispatch_idx != q && ghost_wait[q] != 3'd7)
          ghost_wait[q] <= ghost_wait[q] + 3'd1;
        if (free_valid && free_pick != q && ghost_live[q] && !ghost_dispatched[q] && ghost_line[free_pick] == ghost_line[q] &&
            ghost_done[q] != 3'd7)
          ghost_done[q] <= ghost_done[q] + 3'd1;
        if (recall_done_valid && ghost_block[q] && ghost_block_idx[q] == recall_done_pick) ghost_block[q] <= 1'b0;
      end
      if (free_valid) begin
        ghost_live[free_pick] <= 1'b0;
        ghost_dispatched[free_pick] <= 1'b0;
      end
      if (dispatch_fire) ghost_dispatched[dispatch_idx] <= 1'b1;
      if (accept_valid) begin
        ghost_live[accept_pick] <= 1'b1;
        ghost_dispatched[accept_pick] <= 1'b0;
        ghost_line[accept_pick] <= accept_line;
        ghost_block[accept_pick] <= !(|accept_older) && accept_recall;
        ghost_block_idx[accept_pick] <= accept_recall_idx;
        ghost_wait[accept_pick] <= 3'd0;
        ghost_done[accept_pick] <= 3'd0;
        for (p = 0; p < N; p = p + 1)
        ghost_older[p][accept_pick] <= ghost_live[p] && !(free_valid && free_pick == p);
        ghost_older[accept_pick] <= {N{1'b0}};
      end
    end
  end

  // properties
  integer k;
  reg     done_bounded;
  reg     wait_bounded;
  reg     ready_presented;
  always @* begin
    done_bounded = 1'b1;
    wait_bounded = 1'b1;
    ready_presented = 1'b1;
    for (k = 0; k < N; k = k + 1) begin
      if (ghost_done[k] >= N) done_bounded = 1'b0;
      if (ghost_wait[k] >= N) wait_bounded = 1'b0;
      if (ghost_was_ready[k] && ghost_ready[k] && !dispatch_valid) ready_presented = 1'b0;
    end
  end

  // bounded dispatch: at most N-1 completions of its line before a request may go,
  // then at most N-1 other dispatches, and the queue presents a request within two cycles
  always @* begin
    if (rst_n) begin
      arrival_order : assert (!dispatch_fire || !older_live[dispatch_idx]);
      dispatch_matches_request :
      assert (!dispatch_valid || (ghost_live[dispatch_idx] && !ghost_dispatched[dispatch_idx] && !ghost_block[dispatch_idx] &&
                             dispatch_slice_addr == ghost_line[dispatch_idx]));
      completions_bounded : assert (done_bounded);
      dispatches_bounded : assert (wait_bounded);
      ready_presented_in_two_cycles : assert (ready_presented);
      queue_never_full : assert (!queue_full);
    end
  end

  // inductive strengthening: the chain, blocked heads and queue agree with the ghost order
  wire [N-1:0] chain_live = u_chain.live_reg;
  wire [N-1:0] chain_tail = u_chain.tail_reg;
  wire [N-1:0] chain_line = u_chain.line_reg;
  wire [N*IDX_W-1:0] chain_next = u_chain.next_reg;
  wire [RECALL_N-1:0] chain_block_valid = u_chain.block_valid_reg;
  wire [RECALL_N*IDX_W-1:0] chain_block_idx = u_chain.block_idx_reg;
  wire [N*IDX_W-1:0] queue_slot = u_dispatch.slot_reg;
  wire [IDX_W-1:0] queue_rd_pointer = u_dispatch.rd_pointer_reg;
  wire [IDX_W-1:0] queue_wr_pointer = u_dispatch.wr_pointer_reg;
  wire [IDX_W:0] queue_count = u_dispatch.count_reg;
  wire queue_head_valid = u_dispatch.head_valid_reg;
  wire [IDX_W-1:0] queue_head = u_dispatch.head_idx_reg;
  wire queue_head_slice_addr = dispatch_slice_addr;

  reg [N-1:0] younger_live;
  reg [N-1:0] in_queue;
  reg [N-1:0] in_head;
  reg [IDX_W:0] ahead[0:N-1];
  reg [IDX_W:0] older_count[0:N-1];
  reg [IDX_W-1:0] slot_at[0:N-1];
  integer a;
  integer b;
  integer c;
  always @* begin
    for (a = 0; a < N; a = a + 1) begin
      slot_at[a] = queue_slot[((queue_rd_pointer+a)%N)*IDX_W+:IDX_W];
    end
    for (a = 0; a < N; a = a + 1) begin
      in_queue[a] = 1'b0;
      in_head[a] = queue_head_valid && queue_head == a;
      ahead[a] = {(IDX_W + 1) {1'b0}};
      older_count[a] = {(IDX_W + 1) {1'b0}};
      younger_live[a] = 1'b0;
      for (b = 0; b < N; b = b + 1) begin
        if (b != a && ghost_live[b] && ghost_older[a][b] && ghost_line[b] == ghost_line[a]) younger_live[a] = 1'b1;
        if (b < queue_count && slot_at[b] == a) begin
          in_queue[a] = 1'b1;
          ahead[a] = b + (queue_head_valid ? 1 : 0);
        end
        if (b != a && ghost_live[b] && ghost_older[b][a] && ghost_line[b] == ghost_line[a])
          older_count[a] = older_count[a] + 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      assert (chain_live == ghost_live);
      assert (queue_count <= N);
      assert (queue_wr_pointer == (queue_rd_pointer + queue_count) % N);
      if (queue_head_valid) assert (queue_head_slice_addr == ghost_line[queue_head]);
      for (a = 0; a < N; a = a + 1) begin
        assert (ghost_done[a] < N && ghost_wait[a] < N);
        if (ghost_live[a]) begin
          assert (!ghost_older[a][a]);
          assert (chain_line[a] == ghost_line[a]);
          assert (chain_tail[a] == !younger_live[a]);
          assert ((in_queue[a] || in_head[a]) == ghost_ready[a]);
          assert (!(in_queue[a] && in_head[a]));
          if (ghost_ready[a]) assert (ghost_wait[a] + ahead[a] < N);
          if (!ghost_dispatched[a]) assert (ghost_done[a] + older_count[a] < N);
          if (ghost_dispatched[a]) assert (!older_live[a] && !ghost_block[a]);
          if (ghost_block[a]) begin
            assert (!ghost_dispatched[a] && !older_live[a]);
            assert (chain_block_valid[ghost_block_idx[a]] && chain_block_idx[ghost_block_idx[a]*IDX_W+:IDX_W] == a);
            assert (recall_valid_reg[ghost_block_idx[a]] && recall_slice_addr_reg[ghost_block_idx[a]] == ghost_line[a]);
          end
          if (!chain_tail[a]) begin
            assert (ghost_live[chain_next[a*IDX_W+:IDX_W]] && ghost_line[chain_next[a*IDX_W+:IDX_W]] == ghost_line[a]);
            assert (ghost_older[a][chain_next[a*IDX_W+:IDX_W]] && chain_next[a*IDX_W+:IDX_W] != a);
          end
        end else begin
          assert (!in_queue[a] && !in_head[a] && !ghost_dispatched[a] && !ghost_block[a]);
        end
        for (b = 0; b < N; b = b + 1) begin
          if (a != b && ghost_live[a] && ghost_live[b]) assert (ghost_older[a][b] != ghost_older[b][a]);
          if (a != b && b < queue_count && a < queue_count) assert (slot_at[a] != slot_at[b]);
          if (!chain_tail[a] && ghost_live[a] && ghost_live[b] && b != a && ghost_line[b] == ghost_line[a] && ghost_older[a][b] &&
              b != chain_next[a*IDX_W+:IDX_W])
            assert (ghost_older[chain_next[a*IDX_W+:IDX_W]][b]);
          for (c = 0; c < N; c = c + 1) begin
            if (ghost_live[a] && ghost_live[b] && ghost_live[c] && ghost_older[a][b] && ghost_older[b][c])
              assert (ghost_older[a][c]);
          end
        end
      end
      for (a = 0; a < RECALL_N; a = a + 1) begin
        if (chain_block_valid[a]) begin
          assert (ghost_block[chain_block_idx[a*IDX_W+:IDX_W]] && ghost_block_idx[chain_block_idx[a*IDX_W+:IDX_W]] == a);
        end
      end
    end
  end

endmodule
