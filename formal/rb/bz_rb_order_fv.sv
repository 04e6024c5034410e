module bz_rb_order_fv #(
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
  reg [N-1:0] g_live;
  reg [N-1:0] g_disp;
  reg [N-1:0] g_block;
  reg [N-1:0] g_block_idx;
  reg [N-1:0] g_line;
  reg [N-1:0] g_older[0:N-1];
  reg [2:0] g_wait[0:N-1];
  reg [2:0] g_done[0:N-1];
  reg [N-1:0] g_ready_q;
  reg [N-1:0] g_ready;

  // environment: accept into an idle entry, free a dispatched one
  wire free_valid = rst_n && free_req && (free_pick < N) && g_live[free_pick] && g_disp[free_pick];
  wire         acc_valid = rst_n && acc_req && (acc_pick < N) && !g_live[acc_pick] &&
      !(free_valid && free_pick == acc_pick);

  wire [N-1:0] live;
  wire [N-1:0] line_flat;
  wire acc_elig;
  wire acc_chained;
  wire acc_blocked;
  wire suc_valid;
  wire [IDX_W-1:0] suc_idx;
  wire rel_valid;
  wire [IDX_W-1:0] rel_idx;
  wire rd_en;
  wire [IDX_W-1:0] rd_addr;
  wire dispatch_valid;
  wire [IDX_W-1:0] dispatch_idx;
  wire dispatch_slice_addr;
  wire dispatch_payload;
  wire queue_full;
  reg rd_line_q;

  // the line store, read one cycle after its address like the macro
  always @(posedge clk) begin
    if (rd_en) rd_line_q <= line_flat[rd_addr];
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
      .acc_valid     (acc_valid),
      .acc_idx       (acc_pick),
      .acc_slice_addr(acc_line),
      .recall_valid     (recall_valid_reg),
      .recall_slice_addr(recall_slice_addr_reg),
      .recall_done_valid(recall_done_valid),
      .recall_done_idx  (recall_done_pick),
      .free_valid    (free_valid),
      .free_idx      (free_pick),
      .live          (live),
      .line_flat     (line_flat),
      .acc_elig      (acc_elig),
      .acc_chained   (acc_chained),
      .acc_blocked   (acc_blocked),
      .suc_valid     (suc_valid),
      .suc_idx       (suc_idx),
      .rel_valid     (rel_valid),
      .rel_idx       (rel_idx)
  );

  bz_rb_dispatch #(
      .N     (N),
      .IDX_W (IDX_W),
      .LINE_W(1),
      .PL_W  (1)
  ) u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .suc_valid           (suc_valid),
      .suc_idx             (suc_idx),
      .rel_valid           (rel_valid),
      .rel_idx             (rel_idx),
      .acc_elig            (acc_elig),
      .acc_idx             (acc_pick),
      .acc_slice_addr      (acc_line),
      .acc_payload         (1'b0),
      .rd_en               (rd_en),
      .rd_addr             (rd_addr),
      .rd_data             (1'b0),
      .rd_line             (rd_line_q),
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
  reg     [N-1:0] acc_older;
  reg             acc_recall;
  reg             acc_recall_idx;
  always @* begin
    for (j = 0; j < N; j = j + 1) begin
      older_live[j] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (g_live[i] && g_older[i][j] && g_line[i] == g_line[j]) older_live[j] = 1'b1;
      end
      g_ready[j] = g_live[j] && !g_disp[j] && !g_block[j] && !older_live[j];
    end
    for (i = 0; i < N; i = i + 1) begin
      acc_older[i] = g_live[i] && !(free_valid && free_pick == i) && g_line[i] == acc_line;
    end
    acc_recall = 1'b0;
    acc_recall_idx = 1'b0;
    for (i = 0; i < RECALL_N; i = i + 1) begin
      if (recall_valid_reg[i] && !(recall_done_valid && recall_done_pick == i) && recall_slice_addr_reg[i] == acc_line) begin
        acc_recall = 1'b1;
        acc_recall_idx = i;
      end
    end
  end

  integer p;
  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      g_live <= {N{1'b0}};
      g_disp <= {N{1'b0}};
      g_block <= {N{1'b0}};
      g_ready_q <= {N{1'b0}};
      for (q = 0; q < N; q = q + 1) begin
        g_wait[q] <= 3'd0;
        g_done[q] <= 3'd0;
      end
    end else begin
      g_ready_q <= g_ready;
      for (q = 0; q < N; q = q + 1) begin
        if (!g_ready[q]) g_wait[q] <= 3'd0;
        else if (dispatch_fire && dispatch_idx != q && g_wait[q] != 3'd7)
          g_wait[q] <= g_wait[q] + 3'd1;
        if (free_valid && free_pick != q && g_live[q] && !g_disp[q] && g_line[free_pick] == g_line[q] &&
            g_done[q] != 3'd7)
          g_done[q] <= g_done[q] + 3'd1;
        if (recall_done_valid && g_block[q] && g_block_idx[q] == recall_done_pick) g_block[q] <= 1'b0;
      end
      if (free_valid) begin
        g_live[free_pick] <= 1'b0;
        g_disp[free_pick] <= 1'b0;
      end
      if (dispatch_fire) g_disp[dispatch_idx] <= 1'b1;
      if (acc_valid) begin
        g_live[acc_pick] <= 1'b1;
        g_disp[acc_pick] <= 1'b0;
        g_line[acc_pick] <= acc_line;
        g_block[acc_pick] <= !(|acc_older) && acc_recall;
        g_block_idx[acc_pick] <= acc_recall_idx;
        g_wait[acc_pick] <= 3'd0;
        g_done[acc_pick] <= 3'd0;
        for (p = 0; p < N; p = p + 1)
        g_older[p][acc_pick] <= g_live[p] && !(free_valid && free_pick == p);
        g_older[acc_pick] <= {N{1'b0}};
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
      if (g_done[k] >= N) done_bounded = 1'b0;
      if (g_wait[k] >= N) wait_bounded = 1'b0;
      if (g_ready_q[k] && g_ready[k] && !dispatch_valid) ready_presented = 1'b0;
    end
  end

  // bounded dispatch: at most N-1 completions of its line before a request may go,
  // then at most N-1 other dispatches, and the queue presents a request within two cycles
  always @* begin
    if (rst_n) begin
      arrival_order : assert (!dispatch_fire || !older_live[dispatch_idx]);
      dispatch_matches_request :
      assert (!dispatch_valid || (g_live[dispatch_idx] && !g_disp[dispatch_idx] && !g_block[dispatch_idx] &&
                             dispatch_slice_addr == g_line[dispatch_idx]));
      completions_bounded : assert (done_bounded);
      dispatches_bounded : assert (wait_bounded);
      ready_presented_in_two_cycles : assert (ready_presented);
      queue_never_full : assert (!queue_full);
    end
  end

  // inductive strengthening: the chain, blocked heads and queue agree with the ghost order
  wire [N-1:0] c_live = u_chain.live_reg;
  wire [N-1:0] c_tail = u_chain.tail_reg;
  wire [N-1:0] c_line = u_chain.line_reg;
  wire [N*IDX_W-1:0] c_next = u_chain.next_reg;
  wire [RECALL_N-1:0] c_block_v = u_chain.block_valid_reg;
  wire [RECALL_N*IDX_W-1:0] c_block_idx = u_chain.block_idx_reg;
  wire [N*IDX_W-1:0] q_slot = u_dispatch.slot_reg;
  wire [IDX_W-1:0] q_rd = u_dispatch.rd_ptr_reg;
  wire [IDX_W-1:0] q_wr = u_dispatch.wr_ptr_reg;
  wire [IDX_W:0] q_count = u_dispatch.count_reg;
  wire q_head_v = u_dispatch.head_valid_reg;
  wire [IDX_W-1:0] q_head = u_dispatch.head_idx_reg;
  wire q_head_slice_addr = dispatch_slice_addr;

  reg [N-1:0] younger_live;
  reg [N-1:0] in_queue;
  reg [N-1:0] in_head;
  reg [IDX_W:0] ahead[0:N-1];
  reg [IDX_W:0] older_cnt[0:N-1];
  reg [IDX_W-1:0] slot_at[0:N-1];
  integer a;
  integer b;
  integer c;
  always @* begin
    for (a = 0; a < N; a = a + 1) begin
      slot_at[a] = q_slot[((q_rd+a)%N)*IDX_W+:IDX_W];
    end
    for (a = 0; a < N; a = a + 1) begin
      in_queue[a] = 1'b0;
      in_head[a] = q_head_v && q_head == a;
      ahead[a] = {(IDX_W + 1) {1'b0}};
      older_cnt[a] = {(IDX_W + 1) {1'b0}};
      younger_live[a] = 1'b0;
      for (b = 0; b < N; b = b + 1) begin
        if (b != a && g_live[b] && g_older[a][b] && g_line[b] == g_line[a]) younger_live[a] = 1'b1;
        if (b < q_count && slot_at[b] == a) begin
          in_queue[a] = 1'b1;
          ahead[a] = b + (q_head_v ? 1 : 0);
        end
        if (b != a && g_live[b] && g_older[b][a] && g_line[b] == g_line[a])
          older_cnt[a] = older_cnt[a] + 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      assert (c_live == g_live);
      assert (q_count <= N);
      assert (q_wr == (q_rd + q_count) % N);
      if (q_head_v) assert (q_head_slice_addr == g_line[q_head]);
      for (a = 0; a < N; a = a + 1) begin
        assert (g_done[a] < N && g_wait[a] < N);
        if (g_live[a]) begin
          assert (!g_older[a][a]);
          assert (c_line[a] == g_line[a]);
          assert (c_tail[a] == !younger_live[a]);
          assert ((in_queue[a] || in_head[a]) == g_ready[a]);
          assert (!(in_queue[a] && in_head[a]));
          if (g_ready[a]) assert (g_wait[a] + ahead[a] < N);
          if (!g_disp[a]) assert (g_done[a] + older_cnt[a] < N);
          if (g_disp[a]) assert (!older_live[a] && !g_block[a]);
          if (g_block[a]) begin
            assert (!g_disp[a] && !older_live[a]);
            assert (c_block_v[g_block_idx[a]] && c_block_idx[g_block_idx[a]*IDX_W+:IDX_W] == a);
            assert (recall_valid_reg[g_block_idx[a]] && recall_slice_addr_reg[g_block_idx[a]] == g_line[a]);
          end
          if (!c_tail[a]) begin
            assert (g_live[c_next[a*IDX_W+:IDX_W]] && g_line[c_next[a*IDX_W+:IDX_W]] == g_line[a]);
            assert (g_older[a][c_next[a*IDX_W+:IDX_W]] && c_next[a*IDX_W+:IDX_W] != a);
          end
        end else begin
          assert (!in_queue[a] && !in_head[a] && !g_disp[a] && !g_block[a]);
        end
        for (b = 0; b < N; b = b + 1) begin
          if (a != b && g_live[a] && g_live[b]) assert (g_older[a][b] != g_older[b][a]);
          if (a != b && b < q_count && a < q_count) assert (slot_at[a] != slot_at[b]);
          if (!c_tail[a] && g_live[a] && g_live[b] && b != a && g_line[b] == g_line[a] && g_older[a][b] &&
              b != c_next[a*IDX_W+:IDX_W])
            assert (g_older[c_next[a*IDX_W+:IDX_W]][b]);
          for (c = 0; c < N; c = c + 1) begin
            if (g_live[a] && g_live[b] && g_live[c] && g_older[a][b] && g_older[b][c])
              assert (g_older[a][c]);
          end
        end
      end
      for (a = 0; a < RECALL_N; a = a + 1) begin
        if (c_block_v[a]) begin
          assert (g_block[c_block_idx[a*IDX_W+:IDX_W]] && g_block_idx[c_block_idx[a*IDX_W+:IDX_W]] == a);
        end
      end
    end
  end

endmodule
