`include "bz_defs.vh"

module bz_req_buffer_chk (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   init_done,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input logic [                  `BZ_REQ_W-1:0] in_flit,
    input logic                                   io_valid,
    input logic                                   io_ready,
    input logic [           `BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    input logic [                   `BZ_PL_W-1:0] io_payload,
    input logic                                   drain_valid,
    input logic                                   drain_ready,
    input logic [           `BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    input logic [                   `BZ_PL_W-1:0] drain_payload,
    input logic [                  `BZ_RECALL_N-1:0] recall_valid,
    input logic [ `BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic                                   recall_done_valid,
    input logic [               `BZ_RECALL_BITS-1:0] recall_done_idx,
    input logic                                   dispatch_valid,
    input logic                                   dispatch_ready,
    input logic [                   `BZ_RB_W-1:0] dispatch_idx,
    input logic [           `BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    input logic [                   `BZ_PL_W-1:0] dispatch_payload,
    input logic [    `BZ_TRK_GROUPS*`BZ_RB_W-1:0] dispatch_idx_group,
    input logic [`BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] dispatch_set_group,
    input logic [    `BZ_TRK_GROUPS*`BZ_PL_W-1:0] dispatch_payload_group,
    input logic                                   pop,
    input logic [                   `BZ_RB_W-1:0] front_idx,
    input logic                                   front_forward,
    input logic                                   rd_en,
    input logic [                   `BZ_RB_W-1:0] rd_addr,
    input logic                                   free_valid,
    input logic [                   `BZ_RB_W-1:0] free_idx,
    input logic                                   free_credit,
    input logic                                   credit_return_valid,
    input logic [                `BZ_AGENT_W-1:0] credit_return_agent,
    input logic [                            2:0] credit_return_count,
    input logic                                   credit_valid,
    input logic                                   credit_ready,
    input logic [                  `BZ_RSP_W-1:0] credit_flit,
    input logic                                   accept_valid,
    input logic [                   `BZ_RB_W-1:0] accept_idx,
    input logic [           `BZ_SLICE_ADDR_W-1:0] accept_slice_addr,
    input logic [                   `BZ_PL_W-1:0] accept_payload,
    input logic                                   queue_full,
    input logic [                   `BZ_RB_N-1:0] live,
    input logic                                   accept_chained,
    input logic                                   accept_blocked,
    input logic                                   credit_load,
    input logic [                `BZ_AGENT_W-1:0] credit_winner,
    input logic                                   credit_win_grant,
    input logic                                   pool_open
);

  localparam int N = `BZ_RB_N;
  localparam int A = `BZ_AGENTS;

  // shadow of the entries
  logic [N-1:0] shadow_live;
  logic [N-1:0] shadow_dispatched;
  logic [N-1:0] shadow_block;
  logic [`BZ_RECALL_BITS-1:0] shadow_block_idx[N];
  logic [`BZ_SLICE_ADDR_W-1:0] shadow_line[N];
  logic [`BZ_PL_W-1:0] shadow_payload[N];
  logic [N-1:0] shadow_older[N];
  logic [N-1:0] shadow_ready;
  logic [N-1:0] shadow_was_ready;
  int unsigned shadow_wait[N];
  int unsigned shadow_done[N];

  // shadow of the credits
  logic [A-1:0] shadow_reserved;
  logic [A-1:0] shadow_more;
  logic [A-1:0] shadow_rcred;
  int shadow_granted[A];
  int shadow_in_use[A];
  int shadow_pool;
  logic [N-1:0] shadow_owner_agent;
  logic [`BZ_AGENT_W-1:0] shadow_owner[N];

  logic dispatch_fire;
  logic credit_fire;
  logic req_fire;
  logic drain_fire;
  logic req_shared;
  logic [`BZ_AGENT_W-1:0] req_src;
  logic [`BZ_LA_W-1:0] req_la;
  logic [`BZ_AGENT_W-1:0] credit_node;
  logic [N-1:0] older_line;
  logic [N-1:0] accept_older;
  logic accept_recall_hit;
  logic [`BZ_RECALL_BITS-1:0] accept_recall_idx;

  // sources that are valid and have room, and how long each has waited
  logic mesh_want;
  logic io_want;
  logic drain_want;
  logic io_fire;
  logic io_room;
  logic init_done_q;
  int unsigned mesh_wait;
  int unsigned io_wait;
  int unsigned drain_wait;

  assign dispatch_fire   = dispatch_valid && dispatch_ready;
  assign credit_fire   = credit_valid && credit_ready;
  assign req_fire   = in_valid && in_ready;
  assign drain_fire   = drain_valid && drain_ready;
  assign req_shared = in_flit[`BZ_REQ_SHARED];
  assign req_src    = in_flit[`BZ_REQ_SRC];
  assign req_la     = in_flit[`BZ_REQ_LA];
  assign credit_node   = credit_flit[`BZ_RSP_NODE];
  assign io_fire    = io_valid && io_ready;
  // the readies rise one cycle after init_done, so no source can be taken, nor waits, before then
  assign mesh_want  = init_done && init_done_q && in_valid;
  assign io_room    = !(&live[`BZ_RB_IO_BASE+:`BZ_RB_IO_N]);
  assign io_want    = init_done && init_done_q && io_valid && io_room;
  assign drain_want   = init_done && init_done_q && drain_valid && pool_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      mesh_wait <= 0;
      io_wait <= 0;
      drain_wait <= 0;
    end else begin
      init_done_q <= init_done;
      mesh_wait <= (mesh_want && !req_fire) ? mesh_wait + 1 : 0;
      io_wait <= (io_want && !io_fire) ? io_wait + 1 : 0;
      drain_wait <= (drain_want && !drain_fire) ? drain_wait + 1 : 0;
    end
  end

  // older live entries of the dispatched line
  always_comb begin
    for (int i = 0; i < N; i++) begin
      older_line[i] = shadow_live[i] && shadow_older[i][dispatch_idx] && (shadow_line[i] == shadow_line[dispatch_idx]);
    end
  end

  // entries that stay live and share the accepted line
  always_comb begin
    accept_recall_hit = 1'b0;
    accept_recall_idx = '0;
    for (int i = 0; i < N; i++) begin
      accept_older[i] = shadow_live[i] && !(free_valid && int'(free_idx) == i) && (shadow_line[i] == accept_slice_addr);
    end
    for (int r = 0; r < `BZ_RECALL_N; r++) begin
      if (recall_valid[r] && !(recall_done_valid && int'(recall_done_idx) == r) &&
          recall_slice_addr[r*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] == accept_slice_addr) begin
        accept_recall_hit = 1'b1;
        accept_recall_idx = r[`BZ_RECALL_BITS-1:0];
      end
    end
  end

  // dispatch-ready: no older live entry of the line and no recall holding it
  always_comb begin
    for (int j = 0; j < N; j++) begin
      logic blocked_by_older;
      blocked_by_older = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (shadow_live[i] && shadow_older[i][j] && shadow_line[i] == shadow_line[j]) blocked_by_older = 1'b1;
      end
      shadow_ready[j] = shadow_live[j] && !shadow_dispatched[j] && !shadow_block[j] && !blocked_by_older;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= '0;
      shadow_dispatched <= '0;
      shadow_block <= '0;
      shadow_was_ready <= '0;
      for (int j = 0; j < N; j++) begin
        shadow_wait[j] <= 0;
        shadow_done[j] <= 0;
      end
    end else begin
      shadow_was_ready <= shadow_ready;
      for (int j = 0; j < N; j++) begin
        if (!shadow_ready[j]) shadow_wait[j] <= 0;
        else if (dispatch_fire && int'(dispatch_idx) != j) shadow_wait[j] <= shadow_wait[j] + 1;
        if (free_valid && int'(free_idx) != j && shadow_live[j] && !shadow_dispatched[j] && shadow_line[free_idx] == shadow_line[j])
          shadow_done[j] <= shadow_done[j] + 1;
      end
      if (free_valid) begin
        shadow_live[free_idx] <= 1'b0;
        shadow_dispatched[free_idx] <= 1'b0;
      end
      if (dispatch_fire) shadow_dispatched[dispatch_idx] <= 1'b1;
      if (recall_done_valid) begin
        for (int j = 0; j < N; j++) begin
          if (shadow_block[j] && shadow_block_idx[j] == recall_done_idx) shadow_block[j] <= 1'b0;
        end
      end
      if (accept_valid) begin
        shadow_live[accept_idx] <= 1'b1;
        shadow_dispatched[accept_idx] <= 1'b0;
        shadow_line[accept_idx] <= accept_slice_addr;
        shadow_payload[accept_idx] <= accept_payload;
        shadow_block[accept_idx] <= !(|accept_older) && accept_recall_hit;
        shadow_block_idx[accept_idx] <= accept_recall_idx;
        shadow_wait[accept_idx] <= 0;
        shadow_done[accept_idx] <= 0;
        for (int i = 0; i < N; i++)
        shadow_older[i][accept_idx] <= shadow_live[i] && !(free_valid && int'(free_idx) == i);
        shadow_older[accept_idx] <= '0;
      end
    end
  end

  // credit shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_reserved   <= '1;
      shadow_more  <= '0;
      shadow_rcred <= '0;
      shadow_pool  <= `BZ_RB_SH_N;
      for (int a = 0; a < A; a++) begin
        shadow_granted[a] <= 0;
        shadow_in_use[a]  <= 0;
      end
    end else begin
      automatic int pool = shadow_pool;
      automatic int granted[A] = shadow_granted;
      automatic int in_use[A] = shadow_in_use;
      if (credit_load && credit_win_grant) begin
        pool--;
        granted[credit_winner]++;
      end
      if (drain_fire) pool--;
      if (credit_return_valid) begin
        pool += int'(credit_return_count);
        granted[credit_return_agent] -= int'(credit_return_count);
      end
      if (credit_return_valid) shadow_more[credit_return_agent] <= 1'b0;
      if (req_fire) begin
        shadow_more[req_src] <= in_flit[`BZ_REQ_MORE];
        if (req_shared) begin
          granted[req_src]--;
          in_use[req_src]++;
        end else begin
          shadow_reserved[req_src] <= 1'b0;
        end
      end
      if (free_valid && free_idx >= `BZ_RB_SH_BASE) begin
        pool++;
        if (shadow_owner_agent[free_idx]) in_use[shadow_owner[free_idx]]--;
      end
      if (free_valid && int'(free_idx) < A) begin
        if (free_credit) shadow_rcred[free_idx[`BZ_AGENT_W-1:0]] <= 1'b1;
        else shadow_reserved[free_idx[`BZ_AGENT_W-1:0]] <= 1'b1;
      end
      if (credit_fire && credit_flit[`BZ_RSP_RCRED]) begin
        shadow_rcred[credit_node] <= 1'b0;
        shadow_reserved[credit_node]   <= 1'b1;
      end
      shadow_pool <= pool;
      shadow_granted <= granted;
      shadow_in_use <= in_use;
    end
  end

  // grant rotation: the agents eligible in every cycle since each agent's last grant and not
  // granted since then
  logic [A-1:0] shadow_eligible;
  logic [A-1:0] shadow_waiting  [A];

  always_comb begin
    for (int a = 0; a < A; a++)
    shadow_eligible[a] = shadow_more[a] && shadow_granted[a] + shadow_in_use[a] < `BZ_SH_MAX_PER_AGENT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a < A; a++) shadow_waiting[a] <= '0;
    end else begin
      for (int a = 0; a < A; a++) begin
        shadow_waiting[a] <= shadow_waiting[a] & shadow_eligible;
        if (credit_load && credit_win_grant) shadow_waiting[a][credit_winner] <= 1'b0;
      end
      if (credit_load && credit_win_grant) begin
        shadow_waiting[credit_winner] <= shadow_eligible & ~(A'(1) << credit_winner);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      shadow_owner_agent[accept_idx] <= req_fire && req_shared;
      shadow_owner[accept_idx] <= req_src;
    end
  end

  // per-line order: a request is dispatched only after every older request of its line completed
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_fire |-> !(|older_line));

  // one tracker per line at a time
  a_dispatch_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid |-> shadow_live[dispatch_idx] && !shadow_dispatched[dispatch_idx] && !shadow_block[dispatch_idx] &&
      dispatch_slice_addr == shadow_line[dispatch_idx] && dispatch_payload == shadow_payload[dispatch_idx]);

  // bounded dispatch: a request waits for at most N-1 completions of its line, then at most
  // N-1 other dispatches, and a request free to go is presented within two cycles
  generate
    for (genvar j = 0; j < N; j++) begin : g_bound
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) shadow_wait[j] < N);
      a_done_bound :
      assert property (@(posedge clk) disable iff (!rst_n) shadow_done[j] < N);
      a_ready_dispatches :
      assert property (@(posedge clk) disable iff (!rst_n) shadow_was_ready[j] && shadow_ready[j] |-> dispatch_valid);
    end
  endgenerate

  // line compare at acceptance
  a_live_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) live == shadow_live);
  a_chained :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |-> accept_chained == (|accept_older));
  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> accept_blocked == (!(|accept_older) && accept_recall_hit));

  a_free_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> shadow_live[free_idx] && shadow_dispatched[free_idx]);
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid |-> !shadow_live[accept_idx]);
  a_accept_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({req_fire, io_fire, drain_fire}));

  // the accepted index, line and payload are those of the source that transfers
  a_accept_fire :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid == (req_fire || io_fire || drain_fire));
  a_accept_mesh :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> accept_slice_addr == req_la[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] &&
      accept_payload[`BZ_PL_SRC] == req_src && accept_payload[`BZ_PL_TXN] == in_flit[`BZ_REQ_TXN] &&
      (req_shared ? accept_idx >= `BZ_RB_SH_BASE && accept_idx < `BZ_RB_N : accept_idx == `BZ_RB_W'(req_src)));
  a_accept_io :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_fire |-> accept_slice_addr == io_slice_addr && accept_payload == io_payload &&
      accept_idx >= `BZ_RB_IO_BASE && accept_idx < `BZ_RB_SH_BASE);
  a_accept_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_fire |-> accept_slice_addr == drain_slice_addr && accept_payload == drain_payload &&
      accept_idx >= `BZ_RB_SH_BASE && accept_idx < `BZ_RB_N);
  a_free_not_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid && free_valid |-> accept_idx != free_idx);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_full);

  // registered readies: exactly one source has the turn, the mesh whenever no other source
  // waited with room, and a ready never goes to a source without room
  a_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({in_ready, io_ready, drain_ready}));
  a_ready_any :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      init_done
  ) |-> $onehot(
      {in_ready, io_ready, drain_ready}
  ));
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      init_done
  ) && !($past(
      io_valid && !io_fire
  ) && io_room) && !($past(
      drain_valid && !drain_fire
  ) && pool_open) |-> in_ready);
  a_io_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) io_ready |-> io_room);
  a_drain_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ready |-> pool_open);

  // fair acceptance: a source that stays valid with room is taken within three cycles
  a_mesh_fair :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_want && mesh_wait >= 2 |-> req_fire);
  a_io_fair :
  assert property (@(posedge clk) disable iff (!rst_n) io_want && io_wait >= 2 |-> io_fire);
  a_drain_fair :
  assert property (@(posedge clk) disable iff (!rst_n) drain_want && drain_wait >= 2 |-> drain_fire);
  a_no_accept_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !accept_valid);

  // handshakes
  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(
      dispatch_idx
  ) && $stable(
      dispatch_slice_addr
  ) && $stable(
      dispatch_payload
  ) && $stable(
      dispatch_idx_group
  ) && $stable(
      dispatch_set_group
  ) && $stable(
      dispatch_payload_group
  ));

  // head copies equal the head register in every cycle out of reset
  generate
    for (genvar g = 0; g < `BZ_TRK_GROUPS; g++) begin : g_copy
      a_copy_idx :
      assert property (@(posedge clk) disable iff (!rst_n)
          dispatch_idx_group[g*`BZ_RB_W+:`BZ_RB_W] == dispatch_idx);
      a_copy_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          dispatch_set_group[g*`BZ_SET_BITS+:`BZ_SET_BITS] == dispatch_slice_addr[`BZ_SET_BITS-1:0]);
      a_copy_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
          dispatch_payload_group[g*`BZ_PL_W+:`BZ_PL_W] == dispatch_payload);
    end
  endgenerate

  // the queue pops only a front read in the previous cycle, or one accepted in the previous cycle
  // and held in the forward register
  a_pop_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> $past(
      rst_n
  ) && (front_forward ? $past(
      accept_valid
  ) && $past(
      accept_idx
  ) == front_idx : $past(
      rd_en
  ) && $past(
      rd_addr
  ) == front_idx));

  a_credit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid && !credit_ready |=> credit_valid && $stable(
      credit_flit
  ));
  a_credit_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> credit_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT &&
      (credit_flit[`BZ_RSP_RCRED] || credit_flit[`BZ_RSP_GRANT]));

  // credits
  a_req_reserved_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire && !req_shared |-> shadow_reserved[req_src]);
  a_req_shared_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire && req_shared |-> shadow_granted[req_src] > 0);
  a_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_return_valid |-> credit_return_count != 0 && shadow_granted[credit_return_agent] >= int'(credit_return_count));
  a_grant_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_load && credit_win_grant |-> shadow_more[credit_winner] && shadow_pool > int'(drain_valid) &&
      shadow_granted[credit_winner] + shadow_in_use[credit_winner] < `BZ_SH_MAX_PER_AGENT);
  a_grant_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_load && credit_win_grant |-> (shadow_waiting[credit_winner] & shadow_eligible) == '0);
  a_rcred_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_fire && credit_flit[`BZ_RSP_RCRED] |-> shadow_rcred[credit_node] && !shadow_reserved[credit_node]);
  a_free_credit_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid && free_credit |-> int'(free_idx) < A);
  a_pool_range :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_pool >= 0 && shadow_pool <= `BZ_RB_SH_N);
  a_drain_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_fire |-> shadow_pool > 0);

endmodule

bind bz_req_buffer bz_req_buffer_chk u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .in_valid              (in_valid),
    .in_ready              (in_ready),
    .in_flit               (in_flit),
    .io_valid              (io_valid),
    .io_ready              (io_ready),
    .io_slice_addr         (io_slice_addr),
    .io_payload            (io_payload),
    .drain_valid           (drain_valid),
    .drain_ready           (drain_ready),
    .drain_slice_addr      (drain_slice_addr),
    .drain_payload         (drain_payload),
    .recall_valid             (recall_valid),
    .recall_slice_addr        (recall_slice_addr),
    .recall_done_valid        (recall_done_valid),
    .recall_done_idx          (recall_done_idx),
    .dispatch_valid        (dispatch_valid),
    .dispatch_ready        (dispatch_ready),
    .dispatch_idx          (dispatch_idx),
    .dispatch_slice_addr   (dispatch_slice_addr),
    .dispatch_payload      (dispatch_payload),
    .dispatch_idx_group    (dispatch_idx_group),
    .dispatch_set_group    (dispatch_set_group),
    .dispatch_payload_group(dispatch_payload_group),
    .pop                   (u_dispatch.pop),
    .front_idx             (u_dispatch.front_idx),
    .front_forward             (u_dispatch.front_forward_reg),
    .rd_en                 (rd_en),
    .rd_addr               (rd_addr),
    .free_valid            (free_valid),
    .free_idx              (free_idx),
    .free_credit           (free_credit),
    .credit_return_valid      (credit_return_valid),
    .credit_return_agent      (credit_return_agent),
    .credit_return_count      (credit_return_count),
    .credit_valid          (credit_valid),
    .credit_ready          (credit_ready),
    .credit_flit           (credit_flit),
    .accept_valid             (accept_valid),
    .accept_idx               (accept_idx),
    .accept_slice_addr        (accept_slice_addr),
    .accept_payload           (accept_payload),
    .queue_full            (queue_full),
    .live                  (live),
    .accept_chained           (accept_chained),
    .accept_blocked           (accept_blocked),
    .credit_load           (u_credit.load),
    .credit_winner         (u_credit.winner),
    .credit_win_grant      (u_credit.win_grant),
    .pool_open             (u_credit.pool_open)
);
