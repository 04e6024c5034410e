`include "bz_defs.vh"

module bz_rb_tb;

  localparam int A = `BZ_AGENTS;
  localparam int N = `BZ_RB_N;
  localparam int TRK_MAX = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [`BZ_REQ_W-1:0] in_flit = '0;
  logic [`BZ_ERR_W-1:0] in_err = '0;
  logic io_valid = 1'b0;
  logic io_ready;
  logic [`BZ_SLICE_ADDR_W-1:0] io_slice_addr = '0;
  logic [`BZ_PL_W-1:0] io_payload = '0;
  logic drain_valid = 1'b0;
  logic drain_ready;
  logic [`BZ_SLICE_ADDR_W-1:0] drain_slice_addr = '0;
  logic [`BZ_PL_W-1:0] drain_payload = '0;
  logic [`BZ_RECALL_N-1:0] recall_valid = '0;
  logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr = '0;
  logic recall_done_valid = 1'b0;
  logic [`BZ_RECALL_BITS-1:0] recall_done_idx = '0;
  logic dispatch_valid;
  logic dispatch_ready = 1'b0;
  logic [`BZ_RB_W-1:0] dispatch_idx;
  logic [`BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr;
  logic [`BZ_PL_W-1:0] dispatch_payload;
  logic [`BZ_TRK_GROUPS*`BZ_RB_W-1:0] dispatch_idx_group;
  logic [`BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] dispatch_set_group;
  logic [`BZ_TRK_GROUPS*`BZ_PL_W-1:0] dispatch_payload_group;
  logic free_valid = 1'b0;
  logic [`BZ_RB_W-1:0] free_idx = '0;
  logic free_credit = 1'b0;
  logic credit_return_valid = 1'b0;
  logic [`BZ_AGENT_W-1:0] credit_return_agent = '0;
  logic [2:0] credit_return_count = '0;
  logic credit_valid;
  logic credit_ready = 1'b0;
  logic [`BZ_RSP_W-1:0] credit_flit;
  logic [`BZ_RB_N-1:0] rb_live;

  always #5 clk = ~clk;

  bz_req_buffer u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .in_valid              (in_valid),
      .in_ready              (in_ready),
      .in_flit               (in_flit),
      .in_err                (in_err),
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
      .free_valid            (free_valid),
      .free_idx              (free_idx),
      .free_credit           (free_credit),
      .credit_return_valid   (credit_return_valid),
      .credit_return_agent   (credit_return_agent),
      .credit_return_count   (credit_return_count),
      .credit_valid          (credit_valid),
      .credit_ready          (credit_ready),
      .credit_flit           (credit_flit),
      .rb_live               (rb_live),
      .chain_append          ()
  );

  // stimulus items and reference model records
  typedef struct {
    logic [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    logic [`BZ_OP_W-1:0]         op;
    logic [5:0]                  off;
    logic [`BZ_ERR_W-1:0]        err;
    int                          more;
  } item_t;

  typedef struct {
    longint                      seq;
    logic [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    logic [`BZ_PL_W-1:0]         pl;
    int                          kind;
    int                          agent;
    bit                          shared;
    bit                          blocked;
    int                          block;
    bit                          disp;
    int                          idx;
    int                          ready_cnt;
    longint                      t_acc;
  } rec_t;

  // knobs
  int n_trk;
  int lat_min;
  int lat_max;
  int dispatch_stall;
  int credit_stall;
  int send_pct;
  int fc_pct;
  bit io_on;
  bit drain_on;
  int io_pct;
  int drain_pct;
  bit recall_rand;
  bit hold_return;
  bit stim_on;
  bit io_inject;
  bit drain_inject;
  bit init_go;
  int recall_on_send;
  int n_lines;
  logic [`BZ_SLICE_ADDR_W-1:0] line_base;

  // agent state
  bit res[A];
  int granted[A];
  int in_use[A];
  item_t pend[A][$];
  int txn_ctr[A];
  int grants_rx[A];
  int rcred_rx[A];
  int rcred_owed[A];
  int send_ptr;

  // recall state driven by tests
  bit recall_v[`BZ_RECALL_N];
  logic [`BZ_SLICE_ADDR_W-1:0] recall_line[`BZ_RECALL_N];
  int recall_done_req;
  int recall_left[`BZ_RECALL_N];

  // trackers
  bit trk_busy[TRK_MAX];
  int trk_idx[TRK_MAX];
  int trk_left[TRK_MAX];

  // model
  rec_t recs[$];
  longint seq_ctr;
  longint cyc;
  int errors;
  int n_acc;
  int n_disp;
  int n_free;
  int n_chained;
  int n_blocked;
  int n_grants;
  int n_rcred;
  int n_io;
  int n_drain;
  int io_tag;
  int drain_tag;
  int drain_out;
  int order_log[$];

  // source arbiter model: the source taken last goes to the back of mesh, i/o, drain
  int arb_last;
  bit arb_waited[3];
  bit arb_init_q;
  int arb_wait[3];
  int arb_wait_max[3];
  int arb_taken[3];

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("  error at cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void reset_model();
    for (int a = 0; a < A; a++) begin
      res[a] = 1'b1;
      granted[a] = 0;
      in_use[a] = 0;
      pend[a].delete();
      txn_ctr[a] = 0;
      rcred_owed[a] = 0;
    end
    for (int t = 0; t < TRK_MAX; t++) trk_busy[t] = 1'b0;
    for (int r = 0; r < `BZ_RECALL_N; r++) begin
      recall_v[r] = 1'b0;
      recall_left[r] = 0;
    end
    recall_done_req = -1;
    recall_on_send  = -1;
    recs.delete();
    drain_out  = 0;
    arb_last   = 2;
    arb_init_q = 1'b0;
    for (int c = 0; c < 3; c++) begin
      arb_wait[c]   = 0;
      arb_waited[c] = 1'b0;
    end
  endfunction

  // pool entries neither granted nor in use, as the home sees them in this cycle
  function automatic int pool_room();
    int room = `BZ_RB_SH_N - pool_used();
    if (in_valid && in_flit[`BZ_REQ_SHARED]) room--;
    if (credit_return_valid) room -= int'(credit_return_count);
    if (credit_valid && credit_flit[`BZ_RSP_GRANT]) room--;
    return room;
  endfunction

  // predict the source turn from the previous cycle and compare with the registered readies
  // A source that was valid and not taken in the previous cycle waits if it has room now. The
  // waiting sources take turns after the source taken last, and the mesh has the turn when none
  // waits.
  function automatic void check_arbiter();
    bit want[3];
    bit took[3];
    bit wait_room[3];
    bit ready[3];
    int io_live = 0;
    int pred = -1;
    foreach (recs[i]) if (recs[i].kind == `BZ_KIND_IO) io_live++;
    want[0] = init_done && in_valid;
    want[1] = init_done && io_valid && (io_live < `BZ_RB_IO_N);
    want[2] = init_done && drain_valid && (pool_room() > 0);
    wait_room[0] = arb_waited[0];
    wait_room[1] = arb_waited[1] && (io_live < `BZ_RB_IO_N);
    wait_room[2] = arb_waited[2] && (pool_room() > 0);
    for (int s = 1; s <= 3 && pred < 0; s++)
    if (wait_room[(arb_last+s)%3]) pred = (arb_last + s) % 3;
    if (pred < 0) pred = 0;
    if (!arb_init_q) pred = -1;
    ready[0] = in_ready;
    ready[1] = io_ready;
    ready[2] = drain_ready;
    took[0]  = in_valid && in_ready;
    took[1]  = io_valid && io_ready;
    took[2]  = drain_valid && drain_ready;
    for (int c = 0; c < 3; c++) begin
      if (ready[c] != (pred == c))
        fail($sformatf(
             "ready of source %0d is %0d, model gives the turn to source %0d (waited %0d%0d%0d, last %0d)",
             c,
             ready[c],
             pred,
             arb_waited[0],
             arb_waited[1],
             arb_waited[2],
             arb_last
             ));
    end
    for (int c = 0; c < 3; c++) begin
      if (took[c]) arb_last = c;
      if (want[c] && !took[c]) arb_wait[c]++;
      else arb_wait[c] = 0;
      if (arb_wait[c] > arb_wait_max[c]) arb_wait_max[c] = arb_wait[c];
      if (took[c]) arb_taken[c]++;
    end
    arb_waited[0] = in_valid && !took[0];
    arb_waited[1] = io_valid && !took[1];
    arb_waited[2] = drain_valid && !took[2];
    arb_init_q = init_done;
  endfunction

  function automatic bit older_live(int k);
    for (int i = 0; i < recs.size(); i++) begin
      if (i != k && recs[i].slice_addr == recs[k].slice_addr && recs[i].seq < recs[k].seq) return 1;
    end
    return 0;
  endfunction

  function automatic int find_rec_pl(logic [`BZ_PL_W-1:0] pl);
    for (int i = 0; i < recs.size(); i++) begin
      if (recs[i].pl == pl && !recs[i].disp) return i;
    end
    return -1;
  endfunction

  function automatic int find_rec_idx(int idx);
    for (int i = 0; i < recs.size(); i++) begin
      if (recs[i].disp && recs[i].idx == idx) return i;
    end
    return -1;
  endfunction

  function automatic int pool_used();
    int used = 0;
    for (int i = 0; i < recs.size(); i++)
    if (recs[i].kind != `BZ_KIND_IO && (recs[i].shared || recs[i].kind == `BZ_KIND_DRAIN)) used++;
    for (int a = 0; a < A; a++) used += granted[a];
    return used;
  endfunction

  // arrival of an accepted request
  function automatic void arrive(logic [`BZ_SLICE_ADDR_W-1:0] slice_addr, logic [`BZ_PL_W-1:0] pl,
                                 int kind, int agent, bit shared);
    rec_t r;
    bit   chained = 1'b0;
    r.seq = seq_ctr++;
    r.slice_addr = slice_addr;
    r.pl = pl;
    r.kind = kind;
    r.agent = agent;
    r.shared = shared;
    r.disp = 1'b0;
    r.idx = -1;
    r.ready_cnt = 0;
    r.t_acc = cyc;
    r.blocked = 1'b0;
    r.block = -1;
    foreach (recs[i]) if (recs[i].slice_addr == slice_addr) chained = 1'b1;
    if (!chained) begin
      for (int q = 0; q < `BZ_RECALL_N; q++) begin
        if (recall_valid[q] && !(recall_done_valid && recall_done_idx == q) &&
            recall_slice_addr[q*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] == slice_addr) begin
          r.blocked = 1'b1;
          r.block   = q;
        end
      end
    end
    recs.push_back(r);
    n_acc++;
    if (chained) n_chained++;
    if (r.blocked) n_blocked++;
    if (kind == `BZ_KIND_IO) n_io++;
    if (kind == `BZ_KIND_DRAIN) n_drain++;
  endfunction

  function automatic logic [`BZ_SLICE_ADDR_W-1:0] pick_line();
    return line_base + `BZ_SLICE_ADDR_W'($urandom_range(0, n_lines - 1));
  endfunction

  // reference model and drivers, one step per clock edge
  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      init_done <= 1'b0;
      in_valid <= 1'b0;
      io_valid <= 1'b0;
      drain_valid <= 1'b0;
      free_valid <= 1'b0;
      credit_return_valid <= 1'b0;
      recall_done_valid <= 1'b0;
      recall_valid <= '0;
      dispatch_ready <= 1'b0;
      credit_ready <= 1'b0;
    end else begin
      int k;
      check_arbiter();
      init_done <= init_go;
      // dispatch owed for two cycles
      foreach (recs[i]) begin
        if (recs[i].ready_cnt >= 2 && !dispatch_valid)
          fail($sformatf("request seq %0d ready but nothing dispatched", recs[i].seq));
      end

      // frees, then arrivals, then recall completions
      if (free_valid) begin
        k = find_rec_idx(int'(free_idx));
        if (k < 0) fail($sformatf("free of unknown entry %0d", free_idx));
        else begin
          if (recs[k].kind == `BZ_KIND_AGENT) begin
            if (recs[k].shared) in_use[recs[k].agent]--;
            else if (free_credit) rcred_owed[recs[k].agent]++;
            else res[recs[k].agent] = 1'b1;
          end
          if (recs[k].kind == `BZ_KIND_DRAIN) drain_out--;
          recs.delete(k);
          n_free++;
        end
      end
      if (in_valid && in_ready) begin
        automatic logic [`BZ_PL_W-1:0] pl = '0;
        automatic logic [`BZ_LA_W-1:0] la = in_flit[`BZ_REQ_LA];
        pl[`BZ_PL_OP] = in_flit[`BZ_REQ_OP];
        pl[`BZ_PL_SRC] = in_flit[`BZ_REQ_SRC];
        pl[`BZ_PL_TXN] = in_flit[`BZ_REQ_TXN];
        pl[`BZ_PL_OFF] = in_flit[`BZ_REQ_OFF];
        pl[`BZ_PL_SHARED] = in_flit[`BZ_REQ_SHARED];
        pl[`BZ_PL_AOP] = in_flit[`BZ_REQ_AOP];
        pl[`BZ_PL_ASIZE] = in_flit[`BZ_REQ_ASIZE];
        pl[`BZ_PL_ERR] = in_err;
        pl[`BZ_PL_KIND] = `BZ_KIND_AGENT;
        arrive(la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W], pl, `BZ_KIND_AGENT,
               int'(in_flit[`BZ_REQ_SRC]), in_flit[`BZ_REQ_SHARED]);
      end
      if (io_valid && io_ready) begin
        arrive(io_slice_addr, io_payload, `BZ_KIND_IO, -1, 1'b0);
        io_valid <= 1'b0;
      end
      if (drain_valid && drain_ready) begin
        arrive(drain_slice_addr, drain_payload, `BZ_KIND_DRAIN, -1, 1'b0);
        drain_valid <= 1'b0;
      end
      if (recall_done_valid) begin
        foreach (recs[i])
        if (recs[i].blocked && recs[i].block == int'(recall_done_idx)) recs[i].blocked = 1'b0;
      end

      // dispatch check
      if (dispatch_valid && dispatch_ready) begin
        k = find_rec_pl(dispatch_payload);
        if (k < 0)
          fail($sformatf("dispatch of unknown payload %h idx %0d", dispatch_payload, dispatch_idx));
        else begin
          if (recs[k].slice_addr != dispatch_slice_addr) fail("dispatch line mismatch");
          if (recs[k].blocked) fail("dispatch of a request blocked on a recall");
          if (older_live(k))
            fail($sformatf("dispatch of seq %0d ahead of an older request of its line", recs[k].seq
                 ));
          if (find_rec_idx(int'(dispatch_idx)) >= 0) fail("dispatch into an entry in use");
          if (recs[k].kind == `BZ_KIND_AGENT && !recs[k].shared && int'(dispatch_idx) != recs[k].agent)
            fail("reserved request not in its agent entry");
          if ((recs[k].shared || recs[k].kind == `BZ_KIND_DRAIN) &&
              (dispatch_idx < `BZ_RB_SH_BASE || dispatch_idx >= `BZ_RB_SH_BASE + `BZ_RB_SH_N))
            fail("shared request outside the pool");
          if (recs[k].kind == `BZ_KIND_IO && (dispatch_idx < `BZ_RB_IO_BASE || dispatch_idx >= `BZ_RB_SH_BASE))
            fail("i/o request outside the i/o entries");
          recs[k].disp = 1'b1;
          recs[k].idx  = int'(dispatch_idx);
          n_disp++;
          order_log.push_back(int'(recs[k].seq));
          begin
            automatic bit placed = 1'b0;
            for (int t = 0; t < TRK_MAX && !placed; t++) begin
              if (!trk_busy[t]) begin
                trk_busy[t] = 1'b1;
                trk_idx[t] = int'(dispatch_idx);
                trk_left[t] = $urandom_range(lat_min, lat_max);
                placed = 1'b1;
              end
            end
            if (!placed) fail("dispatch with no tracker model left");
          end
        end
      end

      // credit flits
      if (credit_valid && credit_ready) begin
        automatic int a = int'(credit_flit[`BZ_RSP_NODE]);
        if (credit_flit[`BZ_RSP_OP] != `BZ_RSP_CREDIT) fail("credit flit opcode");
        if (credit_flit[`BZ_RSP_GRANT]) begin
          if (granted[a] + in_use[a] >= `BZ_SH_MAX_PER_AGENT)
            fail($sformatf("agent %0d granted past its limit", a));
          granted[a]++;
          grants_rx[a]++;
          n_grants++;
          if (pool_used() > `BZ_RB_SH_N) fail("pool over-granted");
        end
        if (credit_flit[`BZ_RSP_RCRED]) begin
          if (rcred_owed[a] == 0 || res[a])
            fail($sformatf("reserved credit to agent %0d not owed", a));
          else begin
            rcred_owed[a]--;
            res[a] = 1'b1;
            rcred_rx[a]++;
            n_rcred++;
          end
        end
      end

      // ready counts for the dispatch-owed check
      foreach (recs[i]) begin
        if (!recs[i].disp && !recs[i].blocked && !older_live(i)) recs[i].ready_cnt++;
        else recs[i].ready_cnt = 0;
      end

      // trackers
      free_valid  <= 1'b0;
      free_credit <= 1'b0;
      begin
        automatic bit freed = 1'b0;
        for (int t = 0; t < TRK_MAX; t++) begin
          if (trk_busy[t]) begin
            if (trk_left[t] > 0) trk_left[t]--;
            else if (!freed) begin
              freed = 1'b1;
              trk_busy[t] = 1'b0;
              free_valid <= 1'b1;
              free_idx <= `BZ_RB_W'(trk_idx[t]);
              free_credit <= (trk_idx[t] < A) && ($urandom_range(0, 99) < fc_pct);
            end
          end
        end
      end
      begin
        automatic int idle = 0;
        for (int t = 0; t < n_trk; t++) if (!trk_busy[t]) idle++;
        dispatch_ready <= (idle > 0) && ($urandom_range(0, 99) >= dispatch_stall);
      end
      credit_ready   <= ($urandom_range(0, 99) >= credit_stall);

      // recalls
      recall_done_valid <= 1'b0;
      if (recall_done_req >= 0) begin
        recall_done_valid <= 1'b1;
        recall_done_idx   <= `BZ_RECALL_BITS'(recall_done_req);
        recall_v[recall_done_req] = 1'b0;
        recall_done_req = -1;
      end else if (recall_rand) begin
        automatic bit done = 1'b0;
        for (int q = 0; q < `BZ_RECALL_N; q++) begin
          if (recall_v[q]) begin
            if (recall_left[q] > 0) recall_left[q]--;
            else if (!done) begin
              done = 1'b1;
              recall_done_valid <= 1'b1;
              recall_done_idx   <= `BZ_RECALL_BITS'(q);
              recall_v[q] = 1'b0;
            end
          end else if (stim_on && $urandom_range(0, 99) < 3) begin
            automatic logic [`BZ_SLICE_ADDR_W-1:0] l = pick_line();
            automatic bit dup = 1'b0;
            for (int p = 0; p < `BZ_RECALL_N; p++) if (recall_v[p] && recall_line[p] == l) dup = 1'b1;
            if (!dup) begin
              recall_v[q] = 1'b1;
              recall_line[q] = l;
              recall_left[q] = $urandom_range(1, 40);
            end
          end
        end
      end
      for (int q = 0; q < `BZ_RECALL_N; q++) begin
        recall_valid[q] <= recall_v[q];
        recall_slice_addr[q*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] <= recall_line[q];
      end

      // credit returns from idle agents
      credit_return_valid <= 1'b0;
      if (!hold_return) begin
        automatic bit sent = 1'b0;
        for (int a = 0; a < A && !sent; a++) begin
          if (pend[a].size() == 0 && granted[a] > 0) begin
            sent = 1'b1;
            credit_return_valid <= 1'b1;
            credit_return_agent <= `BZ_AGENT_W'(a);
            credit_return_count <= 3'(granted[a]);
            granted[a] = 0;
          end
        end
      end

      // agent requests, one per cycle, held while not ready
      if (!in_valid || in_ready) in_valid <= 1'b0;
      if ((!in_valid || in_ready) && init_go && $urandom_range(0, 99) < send_pct) begin
        automatic bit sent = 1'b0;
        for (int s = 0; s < A && !sent; s++) begin
          automatic int a = (send_ptr + s) % A;
          if (pend[a].size() > 0 && (res[a] || granted[a] > 0)) begin
            automatic item_t it = pend[a].pop_front();
            automatic logic [`BZ_REQ_W-1:0] f = '0;
            automatic bit sh = !res[a];
            sent = 1'b1;
            send_ptr = (a + 1) % A;
            if (sh) begin
              granted[a]--;
              in_use[a]++;
            end else begin
              res[a] = 1'b0;
            end
            f[`BZ_REQ_OP] = it.op;
            f[`BZ_REQ_SRC] = `BZ_AGENT_W'(a);
            f[`BZ_REQ_TXN] = `BZ_TXN_W'(txn_ctr[a]);
            txn_ctr[a] = (txn_ctr[a] + 1) % 16;
            f[`BZ_REQ_LA] = {it.slice_addr, 4'h0};
            f[`BZ_REQ_OFF] = it.off;
            f[`BZ_REQ_SHARED] = sh;
            f[`BZ_REQ_MORE] = (it.more >= 0) ? it.more[0] : (pend[a].size() > 0);
            f[`BZ_REQ_AOP] = `BZ_AOP_W'($urandom_range(0, 6));
            f[`BZ_REQ_ASIZE] = 1'($urandom_range(0, 1));
            in_valid <= 1'b1;
            in_flit  <= f;
            in_err   <= it.err;
            if (recall_on_send >= 0) begin
              recall_done_valid <= 1'b1;
              recall_done_idx   <= `BZ_RECALL_BITS'(recall_on_send);
              recall_v[recall_on_send] = 1'b0;
              recall_on_send = -1;
            end
          end
        end
      end

      // i/o and drain requests
      if ((!io_valid || io_ready) && (io_inject || (stim_on && io_on && $urandom_range(
              0, 99
          ) < io_pct))) begin
        automatic logic [`BZ_PL_W-1:0] p = '0;
        io_inject = 1'b0;
        p[`BZ_PL_OP] = `BZ_OP_IO_READ;
        p[`BZ_PL_SRC] = `BZ_AGENT_W'(io_tag);
        p[`BZ_PL_KIND] = `BZ_KIND_IO;
        io_tag = (io_tag + 1) % 64;
        io_valid <= 1'b1;
        io_slice_addr <= pick_line();
        io_payload <= p;
      end
      if ((!drain_valid || drain_ready) && (drain_inject || (stim_on && drain_on && drain_out < 4 &&
                                                            $urandom_range(
              0, 99
          ) < drain_pct))) begin
        automatic logic [`BZ_PL_W-1:0] p = '0;
        drain_inject = 1'b0;
        p[`BZ_PL_OP] = `BZ_OP_DRAIN;
        p[`BZ_PL_SRC] = `BZ_AGENT_W'(drain_tag);
        p[`BZ_PL_KIND] = `BZ_KIND_DRAIN;
        drain_tag = (drain_tag + 1) % 64;
        drain_out++;
        drain_valid <= 1'b1;
        drain_slice_addr <= pick_line();
        drain_payload <= p;
      end
    end
  end

  // monitor: cycle of each transfer, for the timing tests
  localparam int HANDOVER_CYCLES = 2;
  localparam int RELEASE_CYCLES = 2;
  longint mon_cyc;
  bit src_pend[3];
  longint src_start[3];
  longint src_lat[3];
  longint src_take[3];
  longint acc_cyc[int];
  longint fire_cyc[$];
  int fire_idx[$];

  always @(posedge clk) begin
    bit valid[3];
    bit take [3];
    mon_cyc++;
    if (rst_n) begin
      valid[0] = in_valid;
      valid[1] = io_valid;
      valid[2] = drain_valid;
      take[0]  = in_valid && in_ready;
      take[1]  = io_valid && io_ready;
      take[2]  = drain_valid && drain_ready;
      for (int c = 0; c < 3; c++) begin
        if (valid[c] && !src_pend[c]) begin
          src_pend[c]  = 1'b1;
          src_start[c] = mon_cyc;
        end
        if (take[c]) begin
          src_pend[c] = 1'b0;
          src_lat[c]  = mon_cyc - src_start[c];
          src_take[c] = mon_cyc;
        end
      end
      if (take[0] && !in_flit[`BZ_REQ_SHARED]) acc_cyc[int'(in_flit[`BZ_REQ_SRC])] = mon_cyc;
      if (dispatch_valid && dispatch_ready) begin
        fire_cyc.push_back(mon_cyc);
        fire_idx.push_back(int'(dispatch_idx));
      end
    end else begin
      for (int c = 0; c < 3; c++) src_pend[c] = 1'b0;
    end
  end

  // test helpers
  task automatic push_req(int a, logic [`BZ_SLICE_ADDR_W-1:0] slice_addr, int more = -1);
    item_t it;
    it.slice_addr = slice_addr;
    it.op = `BZ_OP_W'($urandom_range(0, 6));
    it.off = 6'($urandom_range(0, 63));
    it.err = ($urandom_range(0, 9) == 0) ? `BZ_ERR_SLICE : `BZ_ERR_NONE;
    it.more = more;
    pend[a].push_back(it);
  endtask

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int init_cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    init_go = 1'b0;
    reset_model();
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(init_cycles);
    @(negedge clk);
    init_go = 1'b1;
  endtask

  task automatic defaults();
    n_trk = 8;
    lat_min = 1;
    lat_max = 20;
    dispatch_stall = 0;
    credit_stall = 0;
    send_pct = 100;
    fc_pct = 50;
    io_on = 1'b0;
    drain_on = 1'b0;
    io_pct = 10;
    drain_pct = 5;
    recall_rand = 1'b0;
    hold_return = 1'b0;
    stim_on = 1'b1;
    io_inject = 1'b0;
    drain_inject = 1'b0;
    n_lines = 4;
    line_base = 36'h0_1234_5600;
  endtask

  function automatic int pending_total();
    int n = recs.size();
    for (int a = 0; a < A; a++) n += pend[a].size();
    return n;
  endfunction

  // let everything finish, then check that nothing is left
  task automatic drain_all(int limit);
    int waited = 0;
    stim_on = 1'b0;
    n_trk = (n_trk == 0) ? 8 : n_trk;
    dispatch_stall = 0;
    while ((pending_total() > 0 || drain_valid || io_valid || (recall_v.or() != 0)) && waited < limit) begin
      if (!recall_rand) begin
        for (int q = 0; q < `BZ_RECALL_N; q++) if (recall_v[q] && recall_done_req < 0) recall_done_req = q;
      end
      cycles(1);
      waited++;
    end
    cycles(30);
    if (pending_total() > 0) fail($sformatf("%0d requests never completed", pending_total()));
    for (int a = 0; a < A; a++) begin
      if (!res[a] && rcred_owed[a] == 0) fail($sformatf("agent %0d lost its reserved credit", a));
      if (rcred_owed[a] != 0) fail($sformatf("agent %0d never got its reserved credit back", a));
    end
  endtask

  // tests
  task automatic t_first_access();
    defaults();
    do_reset(20);
    // request in the first cycle of init_done
    push_req(3, 36'h0_0000_0042);
    do @(negedge clk); while (!(in_valid && in_ready));
    @(negedge clk);
    if (!dispatch_valid) fail("first request not presented one cycle after acceptance");
    else if (dispatch_idx != 3 || dispatch_slice_addr != 36'h0_0000_0042)
      fail("first request presented with wrong entry or line");
    cycles(5);
    // unloaded latency with an idle buffer
    push_req(9, 36'h0_0000_0077);
    @(posedge clk);
    while (!in_valid) @(posedge clk);
    @(negedge clk);
    if (!dispatch_valid || dispatch_idx != 9)
      fail("unloaded request not at dispatch in the cycle after acceptance");
    drain_all(2000);
  endtask

  task automatic t_credit_reserved();
    defaults();
    fc_pct = 100;
    do_reset(5);
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0010_0000 + a, 0);
    cycles(200);
    for (int a = 0; a < A; a++)
      if (rcred_rx[a] != 1)
        fail($sformatf("agent %0d got %0d reserved credit flits", a, rcred_rx[a]));
    fc_pct = 0;
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0020_0000 + a, 0);
    cycles(200);
    for (int a = 0; a < A; a++)
      if (rcred_rx[a] != 1)
        fail($sformatf("agent %0d got a credit flit although its Comp carried it", a));
    for (int a = 0; a < A; a++)
      if (grants_rx[a] != 0) fail($sformatf("agent %0d granted without asking", a));
    drain_all(2000);
  endtask

  task automatic t_credit_shared();
    int total;
    int extra;
    defaults();
    hold_return = 1'b1;
    do_reset(5);
    // ten agents each want six lines while no tracker is free
    n_trk = 0;
    for (int a = 0; a < 10; a++)
      for (int j = 0; j < 6; j++) push_req(a, 36'h0_0030_0000 + a * 16 + j);
    cycles(200);
    total = 0;
    for (int a = 0; a < 10; a++) begin
      total += grants_rx[a];
      if (grants_rx[a] > `BZ_SH_MAX_PER_AGENT)
        fail($sformatf("agent %0d holds %0d shared credits", a, grants_rx[a]));
      if (grants_rx[a] < 2 || grants_rx[a] > 3)
        fail($sformatf("agent %0d got %0d grants, round robin expects 2 or 3", a, grants_rx[a]));
    end
    if (total != `BZ_RB_SH_N)
      fail($sformatf("pool granted %0d credits, expected %0d", total, `BZ_RB_SH_N));
    for (int a = 10; a < A; a++) if (grants_rx[a] != 0) fail("grant to an agent that did not ask");
    // completions return entries to the pool, not to the agent
    n_trk = 16;
    hold_return = 1'b0;
    cycles(600);
    if (pending_total() != 0) fail("shared requests did not complete");
    for (int a = 0; a < A; a++)
      if (granted[a] != 0) fail($sformatf("idle agent %0d kept %0d credits", a, granted[a]));
    // an agent holding four unused credits gets no fifth, and its return refills the pool
    for (int a = 0; a < A; a++) grants_rx[a] = 0;
    hold_return = 1'b1;
    n_trk = 0;
    push_req(20, 36'h0_0040_0000, 1);
    cycles(60);
    if (grants_rx[20] != `BZ_SH_MAX_PER_AGENT)
      fail($sformatf("agent 20 got %0d grants, expected 4", grants_rx[20]));
    for (int a = 30; a < 40; a++)
      for (int j = 0; j < 4; j++) push_req(a, 36'h0_0050_0000 + a * 16 + j);
    cycles(200);
    total = 0;
    for (int a = 30; a < 40; a++) total += grants_rx[a];
    if (total != `BZ_RB_SH_N - 4)
      fail($sformatf("pool exhaustion: %0d grants with 4 held elsewhere, expected 20", total));
    hold_return = 1'b0;
    cycles(100);
    total = 0;
    for (int a = 30; a < 40; a++) total += grants_rx[a];
    if (total != `BZ_RB_SH_N)
      fail($sformatf("credit return did not refill the pool (%0d grants)", total));
    // the return clears the wish for more, so agent 20 is not granted again
    extra = grants_rx[20] - `BZ_SH_MAX_PER_AGENT;
    if (extra != 0) fail($sformatf("agent 20 granted %0d more credits after its return", extra));
    // until a new request with more = 1
    n_trk = 16;
    cycles(600);
    if (pending_total() != 0) fail("requests did not complete before the second round");
    hold_return = 1'b1;
    push_req(20, 36'h0_0040_0010, 1);
    cycles(60);
    extra = grants_rx[20] - `BZ_SH_MAX_PER_AGENT;
    if (extra != `BZ_SH_MAX_PER_AGENT)
      fail($sformatf("agent 20 got %0d grants after a new request, expected 4", extra));
    hold_return = 1'b0;
    drain_all(3000);
  endtask

  task automatic t_chain_one_line();
    defaults();
    n_trk = 4;
    do_reset(5);
    for (int a = 0; a < 40; a++) push_req((a * 7) % A, 36'h0_0000_0abc);
    cycles(50);
    drain_all(5000);
    for (int i = 1; i < order_log.size(); i++)
      if (order_log[i] < order_log[i-1]) fail("one-line chain left arrival order");
    if (order_log.size() != 40) fail($sformatf("%0d of 40 dispatched", order_log.size()));
  endtask

  task automatic t_trackers_busy();
    defaults();
    do_reset(5);
    n_trk = 0;
    // V then X on line L, with other lines in between, while no tracker is free
    push_req(1, 36'h0_0000_0100);
    cycles(2);
    push_req(2, 36'h0_0000_0200);
    push_req(3, 36'h0_0000_0100);
    push_req(4, 36'h0_0000_0300);
    cycles(20);
    if (n_disp != 0) fail("dispatch with no tracker free");
    // one tracker: V goes, Z arrives on L while X waits
    n_trk   = 1;
    lat_min = 30;
    lat_max = 30;
    cycles(5);
    push_req(5, 36'h0_0000_0100);
    cycles(10);
    for (int a = 6; a < 30; a++) push_req(a, (a % 3 == 0) ? 36'h0_0000_0100 : 36'h0_0000_0400 + a);
    cycles(100);
    lat_min = 1;
    lat_max = 10;
    n_trk   = 2;
    drain_all(10000);
  endtask

  task automatic t_recall_block();
    defaults();
    do_reset(5);
    recall_v[3] = 1'b1;
    recall_line[3] = 36'h0_0000_0555;
    cycles(2);
    push_req(10, 36'h0_0000_0555);
    push_req(11, 36'h0_0000_0555);
    push_req(12, 36'h0_0000_0666);
    cycles(40);
    if (n_disp != 1)
      fail($sformatf("%0d dispatched while the line is recalled, expected 1", n_disp));
    recall_done_req = 3;
    cycles(40);
    if (n_disp != 3) fail($sformatf("%0d dispatched after the recall ended, expected 3", n_disp));
    // a request in the cycle the recall finishes is not blocked
    recall_v[5] = 1'b1;
    recall_line[5] = 36'h0_0000_0777;
    cycles(5);
    recall_on_send = 5;
    push_req(13, 36'h0_0000_0777);
    cycles(40);
    if (n_disp != 4) fail("request arriving as its recall finished was lost");
    drain_all(2000);
  endtask

  task automatic t_interleaved();
    defaults();
    n_trk = 6;
    do_reset(5);
    for (int j = 0; j < 6; j++)
      for (int a = 0; a < 24; a++) push_req(a, 36'h0_0000_0f00 + ((a + j) % 5));
    drain_all(20000);
    if (n_disp != 144) fail($sformatf("%0d of 144 dispatched", n_disp));
  endtask

  task automatic t_reset_mid();
    defaults();
    n_lines = 6;
    io_on = 1'b1;
    recall_rand = 1'b1;
    do_reset(5);
    for (int a = 0; a < A; a++) for (int j = 0; j < 3; j++) push_req(a, pick_line());
    cycles(157);
    do_reset(40);
    // access in the first cycle after init
    push_req(0, 36'h0_0000_0999);
    do @(negedge clk); while (!(in_valid && in_ready));
    @(negedge clk);
    if (!dispatch_valid || dispatch_idx != 0) fail("no dispatch right after reset and init");
    for (int a = 0; a < A; a++) for (int j = 0; j < 2; j++) push_req(a, pick_line());
    drain_all(20000);
  endtask

  task automatic t_fair();
    int quiet = 0;
    int window = 90;
    defaults();
    n_trk = 24;
    lat_min = 1;
    lat_max = 6;
    n_lines = 16;
    io_on = 1'b1;
    drain_on = 1'b1;
    io_pct = 100;
    drain_pct = 100;
    stim_on = 1'b0;
    do_reset(5);
    // one reserved request per agent keeps the mesh input valid through the window
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0060_0000 + a, 0);
    cycles(3);
    @(negedge clk);
    for (int c = 0; c < 3; c++) begin
      arb_wait_max[c] = 0;
      arb_taken[c] = 0;
    end
    stim_on = 1'b1;
    for (int t = 0; t < window; t++) begin
      @(negedge clk);
      if (!in_valid) quiet++;
    end
    stim_on = 1'b0;
    if (quiet != 0) fail($sformatf("mesh input idle in %0d cycles of the window", quiet));
    $display("  window %0d cycles: mesh %0d, i/o %0d, drain %0d taken, longest waits %0d %0d %0d",
             window, arb_taken[0], arb_taken[1], arb_taken[2], arb_wait_max[0], arb_wait_max[1],
             arb_wait_max[2]);
    for (int c = 0; c < 3; c++)
      if (arb_wait_max[c] > 2)
        fail($sformatf("source %0d waited %0d cycles, the bound is 2", c, arb_wait_max[c]));
    if (arb_taken[1] < window / 3 - 1) fail("i/o requests took less than a third of the window");
    if (arb_taken[2] < 10) fail("too few drain requests to show fairness");
    if (arb_taken[0] < window / 3 - 1) fail("mesh requests took less than a third of the window");
    drain_all(3000);
  endtask

  task automatic t_random(int seed_cycles);
    defaults();
    n_trk = 12;
    lat_min = 0;
    lat_max = 60;
    dispatch_stall = 20;
    credit_stall = 30;
    send_pct = 70;
    n_lines = 10;
    io_on = 1'b1;
    drain_on = 1'b1;
    recall_rand = 1'b1;
    do_reset(5);
    for (int c = 0; c < seed_cycles; c += 50) begin
      for (int a = 0; a < A; a++) begin
        if (pend[a].size() < 3 && $urandom_range(0, 99) < 30) begin
          int n = $urandom_range(1, 5);
          for (int j = 0; j < n; j++)
          push_req(a, ($urandom_range(0, 3) == 0) ? 36'h0_0abc_0000 + $urandom_range(0, 4095
                   ) : pick_line());
        end
      end
      if ($urandom_range(0, 9) == 0) n_trk = $urandom_range(0, 20);
      cycles(50);
    end
    drain_all(50000);
  endtask

  // cycles from the free of a head, or the end of its recall, to its successor at the head register
  task automatic event_gap(bit by_free, int from, int next, output int gap);
    int t = 0;
    int t_event = -1;
    gap = -1;
    while (gap < 0 && t < 1000) begin
      @(posedge clk);
      t++;
      if (t_event < 0 && by_free && free_valid && int'(free_idx) == from) t_event = t;
      if (t_event < 0 && !by_free && recall_done_valid && int'(recall_done_idx) == from) t_event = t;
      if (t_event >= 0 && dispatch_valid && int'(dispatch_idx) == next) gap = t - t_event;
    end
  endtask

  task automatic t_handover();
    int gap;
    int worst = 0;
    defaults();
    n_trk   = 8;
    lat_min = 8;
    lat_max = 8;
    do_reset(5);
    for (int r = 0; r < 6; r++) begin
      automatic int head = 2 * r + 1;
      automatic int next = 2 * r + 2;
      push_req(head, 36'h0_0000_0c00 + r);
      cycles(3);
      push_req(next, 36'h0_0000_0c00 + r);
      // in odd rounds a request of another line arrives behind the pair
      if (r % 2 == 1) push_req(40 + r, 36'h0_0000_0d00 + r);
      event_gap(1'b1, head, next, gap);
      if (gap != HANDOVER_CYCLES)
        fail($sformatf(
             "successor at the head %0d cycles after the free, expected %0d", gap, HANDOVER_CYCLES
             ));
      if (gap > worst) worst = gap;
      cycles(20);
    end
    $display("  hand-over: successor at the head %0d cycles after the free of its predecessor",
             worst);
    drain_all(2000);
  endtask

  task automatic t_recall_release();
    int gap;
    defaults();
    n_trk   = 8;
    lat_min = 8;
    lat_max = 8;
    do_reset(5);
    for (int r = 0; r < 4; r++) begin
      automatic int q = (3 * r + 2) % `BZ_RECALL_N;
      automatic logic [`BZ_SLICE_ADDR_W-1:0] l = 36'h0_0000_0e00 + r;
      recall_v[q] = 1'b1;
      recall_line[q] = l;
      cycles(3);
      push_req(10 + r, l);
      cycles(3);
      push_req(20 + r, l);
      cycles(30);
      if (dispatch_valid && int'(dispatch_idx) == 10 + r)
        fail("head presented while its line is recalled");
      @(negedge clk);
      recall_done_req = q;
      event_gap(1'b0, q, 10 + r, gap);
      if (gap != RELEASE_CYCLES)
        fail($sformatf(
             "released head at the head register %0d cycles after the recall ended, expected %0d",
             gap,
             RELEASE_CYCLES
             ));
      // its successor follows as a normal hand-over
      event_gap(1'b1, 10 + r, 20 + r, gap);
      if (gap != HANDOVER_CYCLES)
        fail($sformatf(
             "successor of a released head %0d cycles after the free, expected %0d",
             gap,
             HANDOVER_CYCLES
             ));
      cycles(20);
    end
    $display("  recall release: head at the head register %0d cycles after the recall ended",
             RELEASE_CYCLES);
    drain_all(2000);
  endtask

  // every request of distinct lines goes in the cycle after its acceptance or in the cycle after
  // the dispatch ahead of it, whichever is later
  task automatic check_b2b(string what, int first_agent, int count);
    longint prev = -1;
    int seen = 0;
    for (int i = 0; i < fire_idx.size(); i++) begin
      automatic int a = fire_idx[i];
      automatic longint expect_cyc;
      if (a < first_agent || a >= first_agent + count) continue;
      if (!acc_cyc.exists(a)) begin
        fail($sformatf("%s: entry %0d dispatched without an acceptance", what, a));
        continue;
      end
      expect_cyc = acc_cyc[a] + 1;
      if (prev >= 0 && prev + 1 > expect_cyc) expect_cyc = prev + 1;
      if (seen > 0 && fire_cyc[i] != expect_cyc)
        fail($sformatf(
             "%s: entry %0d dispatched at %0d, expected %0d", what, a, fire_cyc[i], expect_cyc));
      prev = fire_cyc[i];
      seen++;
    end
    if (seen != count) fail($sformatf("%s: %0d of %0d dispatched", what, seen, count));
  endtask

  task automatic t_dispatch_b2b();
    defaults();
    n_trk   = 64;
    lat_min = 400;
    lat_max = 400;
    do_reset(5);
    // queue empty: every request goes through the bypass
    fire_cyc.delete();
    fire_idx.delete();
    for (int a = 0; a < 12; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(40);
    check_b2b("empty queue", 0, 12);
    // queue full of waiting requests, then trackers free
    n_trk = 0;
    cycles(3);
    for (int a = 12; a < 24; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(40);
    fire_cyc.delete();
    fire_idx.delete();
    n_trk = 64;
    cycles(40);
    check_b2b("non-empty queue", 12, 12);
    // queue draining while requests keep arriving, every other cycle, until the bypass takes over
    n_trk = 0;
    cycles(3);
    for (int a = 24; a < 28; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(20);
    fire_cyc.delete();
    fire_idx.delete();
    n_trk = 64;
    for (int a = 28; a < 40; a++) begin
      push_req(a, 36'h0_0000_1000 + a);
      cycles(2);
    end
    cycles(20);
    check_b2b("draining queue", 24, 16);
    // a request that reaches an empty queue behind a stalled head goes in the cycle after the head
    for (int r = 0; r < 4; r++) begin
      n_trk = 0;
      cycles(3);
      push_req(40 + 2 * r, 36'h0_0000_2000 + r);
      cycles(10);
      fire_cyc.delete();
      fire_idx.delete();
      push_req(41 + 2 * r, 36'h0_0000_2100 + r);
      do
      @(negedge clk);
      while (!(in_valid && in_ready && int'(in_flit[`BZ_REQ_SRC]) == 41 + 2 * r));
      repeat (r) @(negedge clk);
      n_trk = 64;
      cycles(10);
      check_b2b("behind a stalled head", 40 + 2 * r, 2);
    end
    drain_all(3000);
  endtask

  // the three sources arriving together in every combination at an idle buffer
  task automatic t_sources();
    int line = 0;
    defaults();
    n_trk   = 16;
    lat_min = 2;
    lat_max = 6;
    do_reset(5);
    for (int pass = 0; pass < 3; pass++) begin
      for (int mask = 1; mask < 8; mask++) begin
        int last;
        int turn;
        int pending;
        longint expect_take[3];
        longint start;
        cycles(30);
        @(negedge clk);
        last = arb_last;
        if (mask[0]) push_req((pass * 8 + mask) % A, 36'h0_0000_3000 + line++);
        if (mask[1]) io_inject = 1'b1;
        if (mask[2]) drain_inject = 1'b1;
        cycles(12);
        // nothing waited before, so the mesh has the turn in the first cycle
        start = -1;
        for (int c = 0; c < 3; c++)
        if (mask[c] && (start < 0 || src_start[c] < start)) start = src_start[c];
        for (int c = 0; c < 3; c++)
        if (mask[c] && src_start[c] != start) fail($sformatf("source %0d valid late", c));
        pending = mask;
        turn = 0;
        for (int t = 0; pending != 0 && t < 10; t++) begin
          if (pending[turn]) begin
            expect_take[turn] = start + t;
            pending[turn] = 1'b0;
            last = turn;
          end
          turn = 0;
          for (int s = 1; s <= 3; s++) begin
            if (pending[(last+s)%3]) begin
              turn = (last + s) % 3;
              break;
            end
          end
        end
        for (int c = 0; c < 3; c++) begin
          if (mask[c] && src_take[c] != expect_take[c])
            fail($sformatf(
                 "sources %0b: source %0d taken after %0d cycles, expected %0d",
                 mask,
                 c,
                 src_take[c] - start,
                 expect_take[c] - start
                 ));
        end
        if (pass == 0 && mask == 2)
          $display("  i/o request at an idle buffer taken after %0d cycle", src_lat[1]);
        if (pass == 0 && mask == 4)
          $display("  drain request at an idle buffer taken after %0d cycle", src_lat[2]);
        if (pass == 0 && mask == 1)
          $display("  mesh request at an idle buffer taken after %0d cycles", src_lat[0]);
      end
    end
    drain_all(3000);
  endtask

  string test;
  initial begin
    errors = 0;
    cyc = 0;
    seq_ctr = 0;
    mon_cyc = 0;
    send_ptr = 0;
    io_tag = 0;
    drain_tag = 0;
    n_acc = 0;
    n_disp = 0;
    n_free = 0;
    n_chained = 0;
    n_blocked = 0;
    n_grants = 0;
    n_rcred = 0;
    n_io = 0;
    n_drain = 0;
    for (int c = 0; c < 3; c++) begin
      arb_wait_max[c] = 0;
      arb_taken[c] = 0;
    end
    for (int a = 0; a < A; a++) begin
      grants_rx[a] = 0;
      rcred_rx[a]  = 0;
    end
    init_go = 1'b0;
    defaults();
    reset_model();
    if (!$value$plusargs("test=%s", test)) test = "random";
    case (test)
      "first_access": t_first_access();
      "credit_reserved": t_credit_reserved();
      "credit_shared": t_credit_shared();
      "chain_one_line": t_chain_one_line();
      "trackers_busy": t_trackers_busy();
      "recall_block": t_recall_block();
      "interleaved": t_interleaved();
      "reset_mid": t_reset_mid();
      "fair": t_fair();
      "random": t_random(20000);
      "handover": t_handover();
      "recall_release": t_recall_release();
      "dispatch_b2b": t_dispatch_b2b();
      "sources": t_sources();
      default: fail({"unknown test ", test});
    endcase
    $display(
        "  %s: %0d accepted (%0d chained, %0d behind a recall, %0d i/o, %0d drain), %0d dispatched, %0d freed",
        test, n_acc, n_chained, n_blocked, n_io, n_drain, n_disp, n_free);
    $display("  %0d grants, %0d reserved credit flits, %0d cycles", n_grants, n_rcred, cyc);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, errors);
    $finish;
  end

endmodule
