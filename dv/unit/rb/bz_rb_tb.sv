`include "bz_defs.vh"

module bz_rb_tb;

  localparam int A = `BZ_AGENTS;
  localparam int N = `BZ_RB_N;
  localparam int TRACKER_MAX = 64;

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
    longint                      sequence_number;
    logic [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    logic [`BZ_PL_W-1:0]         payload;
    int                          kind;
    int                          agent;
    bit                          shared;
    bit                          blocked;
    int                          block;
    bit                          dispatched;
    int                          idx;
    int                          ready_count;
    longint                      accept_time;
  } record_t;

  // knobs
  int tracker_count;
  int latency_min;
  int latency_max;
  int dispatch_stall;
  int credit_stall;
  int send_percent;
  int free_credit_percent;
  bit io_on;
  bit drain_on;
  int io_percent;
  int drain_percent;
  bit recall_rand;
  bit hold_return;
  bit stimulus_on;
  bit io_inject;
  bit drain_inject;
  bit init_go;
  int recall_on_send;
  int line_count;
  logic [`BZ_SLICE_ADDR_W-1:0] line_base;

  // agent state
  bit reserved[A];
  int granted[A];
  int in_use[A];
  item_t pending_items[A][$];
  int txn_counter[A];
  int grants_received[A];
  int rcred_received[A];
  int rcred_owed[A];
  int send_pointer;

  // grant rotation model
  bit rotation_on;
  int rotation_grants;
  logic [A-1:0] rule_more;
  logic [A-1:0] rule_eligible;
  logic [A-1:0] rule_eligible_before;
  logic [A-1:0] rule_waiting[A];

  // recall state driven by tests
  bit recall_active[`BZ_RECALL_N];
  logic [`BZ_SLICE_ADDR_W-1:0] recall_line[`BZ_RECALL_N];
  int recall_done_req;
  int recall_left[`BZ_RECALL_N];

  // trackers
  bit tracker_busy[TRACKER_MAX];
  int tracker_idx[TRACKER_MAX];
  int tracker_left[TRACKER_MAX];

  // model
  record_t records[$];
  longint next_sequence;
  longint cycle;
  int errors;
  int accept_count;
  int dispatch_count;
  int free_count;
  int chained_count;
  int blocked_count;
  int grant_count;
  int rcred_count;
  int io_count;
  int drain_count;
  int io_tag;
  int drain_tag;
  int drain_out;
  int order_log[$];

  // source arbiter model: the source that held the turn goes to the back of mesh, i/o, drain
  int arbiter_last;
  bit arbiter_waited[3];
  bit arbiter_was_init;
  int arbiter_wait[3];
  int arbiter_wait_max[3];
  int arbiter_taken[3];

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("  error at cycle %0d: %s", cycle, message);
  endfunction

  function automatic void reset_model();
    for (int a = 0; a < A; a++) begin
      reserved[a] = 1'b1;
      granted[a] = 0;
      in_use[a] = 0;
      pending_items[a].delete();
      txn_counter[a] = 0;
      rcred_owed[a] = 0;
    end
    for (int t = 0; t < TRACKER_MAX; t++) tracker_busy[t] = 1'b0;
    for (int r = 0; r < `BZ_RECALL_N; r++) begin
      recall_active[r] = 1'b0;
      recall_left[r] = 0;
    end
    recall_done_req = -1;
    recall_on_send  = -1;
    records.delete();
    drain_out  = 0;
    rule_more = '0;
    rule_eligible = '0;
    rule_eligible_before = '0;
    for (int a = 0; a < A; a++) rule_waiting[a] = '0;
    arbiter_last   = 2;
    arbiter_was_init = 1'b0;
    for (int c = 0; c < 3; c++) begin
      arbiter_wait[c]   = 0;
      arbiter_waited[c] = 1'b0;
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
  // waiting sources take turns after the source that held the turn in the previous cycle, taken or
  // not, and the mesh has the turn when none waits.
  function automatic void check_arbiter();
    bit want[3];
    bit took[3];
    bit wait_room[3];
    bit ready[3];
    int io_live = 0;
    int predicted = -1;
    foreach (records[i]) if (records[i].kind == `BZ_KIND_IO) io_live++;
    want[0] = init_done && in_valid;
    want[1] = init_done && io_valid && (io_live < `BZ_RB_IO_N);
    want[2] = init_done && drain_valid && (pool_room() > 0);
    wait_room[0] = arbiter_waited[0];
    wait_room[1] = arbiter_waited[1] && (io_live < `BZ_RB_IO_N);
    wait_room[2] = arbiter_waited[2] && (pool_room() > 0);
    for (int s = 1; s <= 3 && predicted < 0; s++)
    if (wait_room[(arbiter_last+s)%3]) predicted = (arbiter_last + s) % 3;
    if (predicted < 0) predicted = 0;
    if (!arbiter_was_init) predicted = -1;
    ready[0] = in_ready;
    ready[1] = io_ready;
    ready[2] = drain_ready;
    took[0]  = in_valid && in_ready;
    took[1]  = io_valid && io_ready;
    took[2]  = drain_valid && drain_ready;
    for (int c = 0; c < 3; c++) begin
      if (ready[c] != (predicted == c))
        fail($sformatf(
             "ready of source %0d is %0d, model gives the turn to source %0d (waited %0d%0d%0d, last %0d)",
             c,
             ready[c],
             predicted,
             arbiter_waited[0],
             arbiter_waited[1],
             arbiter_waited[2],
             arbiter_last
             ));
    end
    if (predicted >= 0) arbiter_last = predicted;
    for (int c = 0; c < 3; c++) begin
      if (want[c] && !took[c]) arbiter_wait[c]++;
      else arbiter_wait[c] = 0;
      if (arbiter_wait[c] > arbiter_wait_max[c]) arbiter_wait_max[c] = arbiter_wait[c];
      if (took[c]) arbiter_taken[c]++;
    end
    arbiter_waited[0] = in_valid && !took[0];
    arbiter_waited[1] = io_valid && !took[1];
    arbiter_waited[2] = drain_valid && !took[2];
    arbiter_was_init = init_done;
  endfunction

  function automatic bit older_live(int k);
    for (int i = 0; i < records.size(); i++) begin
      if (i != k && records[i].slice_addr == records[k].slice_addr && records[i].sequence_number < records[k].sequence_number) return 1;
    end
    return 0;
  endfunction

  function automatic int find_record_payload(logic [`BZ_PL_W-1:0] payload);
    for (int i = 0; i < records.size(); i++) begin
      if (records[i].payload == payload && !records[i].dispatched) return i;
    end
    return -1;
  endfunction

  function automatic int find_record_idx(int idx);
    for (int i = 0; i < records.size(); i++) begin
      if (records[i].dispatched && records[i].idx == idx) return i;
    end
    return -1;
  endfunction

  function automatic int pool_used();
    int used = 0;
    for (int i = 0; i < records.size(); i++)
    if (records[i].kind != `BZ_KIND_IO && (records[i].shared || records[i].kind == `BZ_KIND_DRAIN)) used++;
    for (int a = 0; a < A; a++) used += granted[a];
    return used;
  endfunction

  // arrival of an accepted request
  function automatic void arrive(logic [`BZ_SLICE_ADDR_W-1:0] slice_addr, logic [`BZ_PL_W-1:0] payload,
                                 int kind, int agent, bit shared);
    record_t r;
    bit   chained = 1'b0;
    r.sequence_number = next_sequence++;
    r.slice_addr = slice_addr;
    r.payload = payload;
    r.kind = kind;
    r.agent = agent;
    r.shared = shared;
    r.dispatched = 1'b0;
    r.idx = -1;
    r.ready_count = 0;
    r.accept_time = cycle;
    r.blocked = 1'b0;
    r.block = -1;
    foreach (records[i]) if (records[i].slice_addr == slice_addr) chained = 1'b1;
    if (!chained) begin
      for (int q = 0; q < `BZ_RECALL_N; q++) begin
        if (recall_valid[q] && !(recall_done_valid && recall_done_idx == q) &&
            recall_slice_addr[q*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] == slice_addr) begin
          r.blocked = 1'b1;
          r.block   = q;
        end
      end
    end
    records.push_back(r);
    accept_count++;
    if (chained) chained_count++;
    if (r.blocked) blocked_count++;
    if (kind == `BZ_KIND_IO) io_count++;
    if (kind == `BZ_KIND_DRAIN) drain_count++;
  endfunction

  // grant rotation
  // rule_waiting[g] holds the agents that stayed eligible since the last grant to g and have had
  // no grant since, and the next grant to g must find it empty. A grant is seen one cycle after
  // the home decides it, so an agent counts as eligible only with room for one credit more than
  // it is known to hold, and only if it was eligible in both cycles before the grant.
  function automatic void check_rotation();
    logic [A-1:0] eligible;
    if (in_valid && in_ready) rule_more[in_flit[`BZ_REQ_SRC]] = in_flit[`BZ_REQ_MORE];
    if (credit_return_valid) rule_more[credit_return_agent] = 1'b0;
    for (int w = 0; w < A; w++) rule_waiting[w] &= rule_eligible;
    if (credit_valid && credit_ready && credit_flit[`BZ_RSP_GRANT]) begin
      automatic int g = int'(credit_flit[`BZ_RSP_NODE]);
      if (rotation_on) begin
        rotation_grants++;
        if (rule_waiting[g] != '0) begin
          automatic string passed = "";
          for (int b = 0; b < A; b++)
          if (rule_waiting[g][b]) passed = {passed, $sformatf(" %0d", b)};
          fail($sformatf(
               "agent %0d granted again before agents%s, eligible since its last grant", g, passed
               ));
        end
      end
      for (int w = 0; w < A; w++) rule_waiting[w][g] = 1'b0;
      rule_waiting[g] = rule_eligible & rule_eligible_before;
      rule_waiting[g][g] = 1'b0;
    end
    for (int a = 0; a < A; a++)
    eligible[a] = rule_more[a] && (granted[a] + in_use[a] + 1 < `BZ_SH_MAX_PER_AGENT);
    rule_eligible_before = rule_eligible;
    rule_eligible = eligible;
  endfunction

  function automatic logic [`BZ_SLICE_ADDR_W-1:0] pick_line();
    return line_base + `BZ_SLICE_ADDR_W'($urandom_range(0, line_count - 1));
  endfunction

  // reference model and drivers, one step per clock edge
  always @(posedge clk) begin
    cycle++;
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
      foreach (records[i]) begin
        if (records[i].ready_count >= 2 && !dispatch_valid)
          fail($sformatf("request seq %0d ready but nothing dispatched", records[i].sequence_number));
      end

      // frees, then arrivals, then recall completions
      if (free_valid) begin
        k = find_record_idx(int'(free_idx));
        if (k < 0) fail($sformatf("free of unknown entry %0d", free_idx));
        else begin
          if (records[k].kind == `BZ_KIND_AGENT) begin
            if (records[k].shared) in_use[records[k].agent]--;
            else if (free_credit) rcred_owed[records[k].agent]++;
            else reserved[records[k].agent] = 1'b1;
          end
          if (records[k].kind == `BZ_KIND_DRAIN) drain_out--;
          records.delete(k);
          free_count++;
        end
      end
      if (in_valid && in_ready) begin
        automatic logic [`BZ_PL_W-1:0] payload = '0;
        automatic logic [`BZ_LA_W-1:0] la = in_flit[`BZ_REQ_LA];
        payload[`BZ_PL_OP] = in_flit[`BZ_REQ_OP];
        payload[`BZ_PL_SRC] = in_flit[`BZ_REQ_SRC];
        payload[`BZ_PL_TXN] = in_flit[`BZ_REQ_TXN];
        payload[`BZ_PL_OFF] = in_flit[`BZ_REQ_OFF];
        payload[`BZ_PL_SHARED] = in_flit[`BZ_REQ_SHARED];
        payload[`BZ_PL_AOP] = in_flit[`BZ_REQ_AOP];
        payload[`BZ_PL_ASIZE] = in_flit[`BZ_REQ_ASIZE];
        payload[`BZ_PL_ERR] = in_err;
        payload[`BZ_PL_KIND] = `BZ_KIND_AGENT;
        arrive(la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W], payload, `BZ_KIND_AGENT,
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
        foreach (records[i])
        if (records[i].blocked && records[i].block == int'(recall_done_idx)) records[i].blocked = 1'b0;
      end

      // dispatch check
      if (dispatch_valid && dispatch_ready) begin
        k = find_record_payload(dispatch_payload);
        if (k < 0)
          fail($sformatf("dispatch of unknown payload %h idx %0d", dispatch_payload, dispatch_idx));
        else begin
          if (records[k].slice_addr != dispatch_slice_addr) fail("dispatch line mismatch");
          if (records[k].blocked) fail("dispatch of a request blocked on a recall");
          if (older_live(k))
            fail($sformatf("dispatch of seq %0d ahead of an older request of its line", records[k].sequence_number
                 ));
          if (find_record_idx(int'(dispatch_idx)) >= 0) fail("dispatch into an entry in use");
          if (records[k].kind == `BZ_KIND_AGENT && !records[k].shared && int'(dispatch_idx) != records[k].agent)
            fail("reserved request not in its agent entry");
          if ((records[k].shared || records[k].kind == `BZ_KIND_DRAIN) &&
              (dispatch_idx < `BZ_RB_SH_BASE || dispatch_idx >= `BZ_RB_SH_BASE + `BZ_RB_SH_N))
            fail("shared request outside the pool");
          if (records[k].kind == `BZ_KIND_IO && (dispatch_idx < `BZ_RB_IO_BASE || dispatch_idx >= `BZ_RB_SH_BASE))
            fail("i/o request outside the i/o entries");
          records[k].dispatched = 1'b1;
          records[k].idx  = int'(dispatch_idx);
          dispatch_count++;
          order_log.push_back(int'(records[k].sequence_number));
          begin
            automatic bit placed = 1'b0;
            for (int t = 0; t < TRACKER_MAX && !placed; t++) begin
              if (!tracker_busy[t]) begin
                tracker_busy[t] = 1'b1;
                tracker_idx[t] = int'(dispatch_idx);
                tracker_left[t] = $urandom_range(latency_min, latency_max);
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
          grants_received[a]++;
          grant_count++;
          if (pool_used() > `BZ_RB_SH_N) fail("pool over-granted");
        end
        if (credit_flit[`BZ_RSP_RCRED]) begin
          if (rcred_owed[a] == 0 || reserved[a])
            fail($sformatf("reserved credit to agent %0d not owed", a));
          else begin
            rcred_owed[a]--;
            reserved[a] = 1'b1;
            rcred_received[a]++;
            rcred_count++;
          end
        end
      end

      // ready counts for the dispatch-owed check
      foreach (records[i]) begin
        if (!records[i].dispatched && !records[i].blocked && !older_live(i)) records[i].ready_count++;
        else records[i].ready_count = 0;
      end

      // trackers
      free_valid  <= 1'b0;
      free_credit <= 1'b0;
      begin
        automatic bit freed = 1'b0;
        for (int t = 0; t < TRACKER_MAX; t++) begin
          if (tracker_busy[t]) begin
            if (tracker_left[t] > 0) tracker_left[t]--;
            else if (!freed) begin
              freed = 1'b1;
              tracker_busy[t] = 1'b0;
              free_valid <= 1'b1;
              free_idx <= `BZ_RB_W'(tracker_idx[t]);
              free_credit <= (tracker_idx[t] < A) && ($urandom_range(0, 99) < free_credit_percent);
            end
          end
        end
      end
      begin
        automatic int idle = 0;
        for (int t = 0; t < tracker_count; t++) if (!tracker_busy[t]) idle++;
        dispatch_ready <= (idle > 0) && ($urandom_range(0, 99) >= dispatch_stall);
      end
      credit_ready   <= ($urandom_range(0, 99) >= credit_stall);

      // recalls
      recall_done_valid <= 1'b0;
      if (recall_done_req >= 0) begin
        recall_done_valid <= 1'b1;
        recall_done_idx   <= `BZ_RECALL_BITS'(recall_done_req);
        recall_active[recall_done_req] = 1'b0;
        recall_done_req = -1;
      end else if (recall_rand) begin
        automatic bit done = 1'b0;
        for (int q = 0; q < `BZ_RECALL_N; q++) begin
          if (recall_active[q]) begin
            if (recall_left[q] > 0) recall_left[q]--;
            else if (!done) begin
              done = 1'b1;
              recall_done_valid <= 1'b1;
              recall_done_idx   <= `BZ_RECALL_BITS'(q);
              recall_active[q] = 1'b0;
            end
          end else if (stimulus_on && $urandom_range(0, 99) < 3) begin
            automatic logic [`BZ_SLICE_ADDR_W-1:0] l = pick_line();
            automatic bit duplicate = 1'b0;
            for (int p = 0; p < `BZ_RECALL_N; p++) if (recall_active[p] && recall_line[p] == l) duplicate = 1'b1;
            if (!duplicate) begin
              recall_active[q] = 1'b1;
              recall_line[q] = l;
              recall_left[q] = $urandom_range(1, 40);
            end
          end
        end
      end
      for (int q = 0; q < `BZ_RECALL_N; q++) begin
        recall_valid[q] <= recall_active[q];
        recall_slice_addr[q*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] <= recall_line[q];
      end

      // credit returns from idle agents
      credit_return_valid <= 1'b0;
      if (!hold_return) begin
        automatic bit sent = 1'b0;
        for (int a = 0; a < A && !sent; a++) begin
          if (pending_items[a].size() == 0 && granted[a] > 0) begin
            sent = 1'b1;
            credit_return_valid <= 1'b1;
            credit_return_agent <= `BZ_AGENT_W'(a);
            credit_return_count <= 3'(granted[a]);
            granted[a]   = 0;
            rule_more[a] = 1'b0;
          end
        end
      end

      // agent requests, one per cycle, held while not ready
      if (!in_valid || in_ready) in_valid <= 1'b0;
      if ((!in_valid || in_ready) && init_go && $urandom_range(0, 99) < send_percent) begin
        automatic bit sent = 1'b0;
        for (int s = 0; s < A && !sent; s++) begin
          automatic int a = (send_pointer + s) % A;
          if (pending_items[a].size() > 0 && (reserved[a] || granted[a] > 0)) begin
            automatic item_t it = pending_items[a].pop_front();
            automatic logic [`BZ_REQ_W-1:0] f = '0;
            automatic bit shared = !reserved[a];
            sent = 1'b1;
            send_pointer = (a + 1) % A;
            if (shared) begin
              granted[a]--;
              in_use[a]++;
            end else begin
              reserved[a] = 1'b0;
            end
            f[`BZ_REQ_OP] = it.op;
            f[`BZ_REQ_SRC] = `BZ_AGENT_W'(a);
            f[`BZ_REQ_TXN] = `BZ_TXN_W'(txn_counter[a]);
            txn_counter[a] = (txn_counter[a] + 1) % 16;
            f[`BZ_REQ_LA] = {it.slice_addr, 4'h0};
            f[`BZ_REQ_OFF] = it.off;
            f[`BZ_REQ_SHARED] = shared;
            f[`BZ_REQ_MORE] = (it.more >= 0) ? it.more[0] : (pending_items[a].size() > 0);
            f[`BZ_REQ_AOP] = `BZ_AOP_W'($urandom_range(0, 6));
            f[`BZ_REQ_ASIZE] = 1'($urandom_range(0, 1));
            in_valid <= 1'b1;
            in_flit  <= f;
            in_err   <= it.err;
            if (recall_on_send >= 0) begin
              recall_done_valid <= 1'b1;
              recall_done_idx   <= `BZ_RECALL_BITS'(recall_on_send);
              recall_active[recall_on_send] = 1'b0;
              recall_on_send = -1;
            end
          end
        end
      end

      // i/o and drain requests
      if ((!io_valid || io_ready) && (io_inject || (stimulus_on && io_on && $urandom_range(
              0, 99
          ) < io_percent))) begin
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
      if ((!drain_valid || drain_ready) && (drain_inject || (stimulus_on && drain_on && drain_out < 4 &&
                                                            $urandom_range(
              0, 99
          ) < drain_percent))) begin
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

      check_rotation();
    end
  end

  // monitor: cycle of each transfer, for the timing tests
  localparam int HANDOVER_CYCLES = 2;
  localparam int RELEASE_CYCLES = 2;
  longint monitor_cycle;
  bit source_pending[3];
  longint source_start[3];
  longint source_latency[3];
  longint source_take[3];
  longint accept_cycle[int];
  longint fire_cycle[$];
  int fire_idx[$];

  always @(posedge clk) begin
    bit valid[3];
    bit take [3];
    monitor_cycle++;
    if (rst_n) begin
      valid[0] = in_valid;
      valid[1] = io_valid;
      valid[2] = drain_valid;
      take[0]  = in_valid && in_ready;
      take[1]  = io_valid && io_ready;
      take[2]  = drain_valid && drain_ready;
      for (int c = 0; c < 3; c++) begin
        if (valid[c] && !source_pending[c]) begin
          source_pending[c]  = 1'b1;
          source_start[c] = monitor_cycle;
        end
        if (take[c]) begin
          source_pending[c] = 1'b0;
          source_latency[c]  = monitor_cycle - source_start[c];
          source_take[c] = monitor_cycle;
        end
      end
      if (take[0] && !in_flit[`BZ_REQ_SHARED]) accept_cycle[int'(in_flit[`BZ_REQ_SRC])] = monitor_cycle;
      if (dispatch_valid && dispatch_ready) begin
        fire_cycle.push_back(monitor_cycle);
        fire_idx.push_back(int'(dispatch_idx));
      end
    end else begin
      for (int c = 0; c < 3; c++) source_pending[c] = 1'b0;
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
    pending_items[a].push_back(it);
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
    tracker_count = 8;
    latency_min = 1;
    latency_max = 20;
    dispatch_stall = 0;
    credit_stall = 0;
    send_percent = 100;
    free_credit_percent = 50;
    io_on = 1'b0;
    drain_on = 1'b0;
    io_percent = 10;
    drain_percent = 5;
    recall_rand = 1'b0;
    hold_return = 1'b0;
    stimulus_on = 1'b1;
    io_inject = 1'b0;
    drain_inject = 1'b0;
    line_count = 4;
    line_base = 36'h0_1234_5600;
  endtask

  function automatic int pending_total();
    int n = records.size();
    for (int a = 0; a < A; a++) n += pending_items[a].size();
    return n;
  endfunction

  // let everything finish, then check that nothing is left
  task automatic drain_all(int limit);
    int waited = 0;
    stimulus_on = 1'b0;
    tracker_count = (tracker_count == 0) ? 8 : tracker_count;
    dispatch_stall = 0;
    while ((pending_total() > 0 || drain_valid || io_valid || (recall_active.or() != 0)) && waited < limit) begin
      if (!recall_rand) begin
        for (int q = 0; q < `BZ_RECALL_N; q++) if (recall_active[q] && recall_done_req < 0) recall_done_req = q;
      end
      cycles(1);
      waited++;
    end
    cycles(30);
    if (pending_total() > 0) fail($sformatf("%0d requests never completed", pending_total()));
    for (int a = 0; a < A; a++) begin
      if (!reserved[a] && rcred_owed[a] == 0) fail($sformatf("agent %0d lost its reserved credit", a));
      if (rcred_owed[a] != 0) fail($sformatf("agent %0d never got its reserved credit back", a));
    end
  endtask

  // tests
  task automatic test_first_access();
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

  task automatic test_credit_reserved();
    defaults();
    free_credit_percent = 100;
    do_reset(5);
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0010_0000 + a, 0);
    cycles(200);
    for (int a = 0; a < A; a++)
      if (rcred_received[a] != 1)
        fail($sformatf("agent %0d got %0d reserved credit flits", a, rcred_received[a]));
    free_credit_percent = 0;
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0020_0000 + a, 0);
    cycles(200);
    for (int a = 0; a < A; a++)
      if (rcred_received[a] != 1)
        fail($sformatf("agent %0d got a credit flit although its Comp carried it", a));
    for (int a = 0; a < A; a++)
      if (grants_received[a] != 0) fail($sformatf("agent %0d granted without asking", a));
    drain_all(2000);
  endtask

  task automatic test_credit_shared();
    int total;
    int extra;
    defaults();
    hold_return = 1'b1;
    do_reset(5);
    // ten agents each want six lines while no tracker is free
    tracker_count = 0;
    for (int a = 0; a < 10; a++)
      for (int j = 0; j < 6; j++) push_req(a, 36'h0_0030_0000 + a * 16 + j);
    cycles(200);
    total = 0;
    for (int a = 0; a < 10; a++) begin
      total += grants_received[a];
      if (grants_received[a] > `BZ_SH_MAX_PER_AGENT)
        fail($sformatf("agent %0d holds %0d shared credits", a, grants_received[a]));
      if (grants_received[a] < 2 || grants_received[a] > 3)
        fail($sformatf("agent %0d got %0d grants, round robin expects 2 or 3", a, grants_received[a]));
    end
    if (total != `BZ_RB_SH_N)
      fail($sformatf("pool granted %0d credits, expected %0d", total, `BZ_RB_SH_N));
    for (int a = 10; a < A; a++) if (grants_received[a] != 0) fail("grant to an agent that did not ask");
    // completions return entries to the pool, not to the agent
    tracker_count = 16;
    hold_return = 1'b0;
    cycles(600);
    if (pending_total() != 0) fail("shared requests did not complete");
    for (int a = 0; a < A; a++)
      if (granted[a] != 0) fail($sformatf("idle agent %0d kept %0d credits", a, granted[a]));
    // an agent holding four unused credits gets no fifth, and its return refills the pool
    for (int a = 0; a < A; a++) grants_received[a] = 0;
    hold_return = 1'b1;
    tracker_count = 0;
    push_req(20, 36'h0_0040_0000, 1);
    cycles(60);
    if (grants_received[20] != `BZ_SH_MAX_PER_AGENT)
      fail($sformatf("agent 20 got %0d grants, expected 4", grants_received[20]));
    for (int a = 30; a < 40; a++)
      for (int j = 0; j < 4; j++) push_req(a, 36'h0_0050_0000 + a * 16 + j);
    cycles(200);
    total = 0;
    for (int a = 30; a < 40; a++) total += grants_received[a];
    if (total != `BZ_RB_SH_N - 4)
      fail($sformatf("pool exhaustion: %0d grants with 4 held elsewhere, expected 20", total));
    hold_return = 1'b0;
    cycles(100);
    total = 0;
    for (int a = 30; a < 40; a++) total += grants_received[a];
    if (total != `BZ_RB_SH_N)
      fail($sformatf("credit return did not refill the pool (%0d grants)", total));
    // the return clears the wish for more, so agent 20 is not granted again
    extra = grants_received[20] - `BZ_SH_MAX_PER_AGENT;
    if (extra != 0) fail($sformatf("agent 20 granted %0d more credits after its return", extra));
    // until a new request with more = 1
    tracker_count = 16;
    cycles(600);
    if (pending_total() != 0) fail("requests did not complete before the second round");
    hold_return = 1'b1;
    push_req(20, 36'h0_0040_0010, 1);
    cycles(60);
    extra = grants_received[20] - `BZ_SH_MAX_PER_AGENT;
    if (extra != `BZ_SH_MAX_PER_AGENT)
      fail($sformatf("agent 20 got %0d grants after a new request, expected 4", extra));
    hold_return = 1'b0;
    drain_all(3000);
  endtask

  task automatic test_chain_one_line();
    defaults();
    tracker_count = 4;
    do_reset(5);
    for (int a = 0; a < 40; a++) push_req((a * 7) % A, 36'h0_0000_0abc);
    cycles(50);
    drain_all(5000);
    for (int i = 1; i < order_log.size(); i++)
      if (order_log[i] < order_log[i-1]) fail("one-line chain left arrival order");
    if (order_log.size() != 40) fail($sformatf("%0d of 40 dispatched", order_log.size()));
  endtask

  task automatic test_trackers_busy();
    defaults();
    do_reset(5);
    tracker_count = 0;
    // V then X on line L, with other lines in between, while no tracker is free
    push_req(1, 36'h0_0000_0100);
    cycles(2);
    push_req(2, 36'h0_0000_0200);
    push_req(3, 36'h0_0000_0100);
    push_req(4, 36'h0_0000_0300);
    cycles(20);
    if (dispatch_count != 0) fail("dispatch with no tracker free");
    // one tracker: V goes, Z arrives on L while X waits
    tracker_count   = 1;
    latency_min = 30;
    latency_max = 30;
    cycles(5);
    push_req(5, 36'h0_0000_0100);
    cycles(10);
    for (int a = 6; a < 30; a++) push_req(a, (a % 3 == 0) ? 36'h0_0000_0100 : 36'h0_0000_0400 + a);
    cycles(100);
    latency_min = 1;
    latency_max = 10;
    tracker_count   = 2;
    drain_all(10000);
  endtask

  task automatic test_recall_block();
    defaults();
    do_reset(5);
    recall_active[3] = 1'b1;
    recall_line[3] = 36'h0_0000_0555;
    cycles(2);
    push_req(10, 36'h0_0000_0555);
    push_req(11, 36'h0_0000_0555);
    push_req(12, 36'h0_0000_0666);
    cycles(40);
    if (dispatch_count != 1)
      fail($sformatf("%0d dispatched while the line is recalled, expected 1", dispatch_count));
    recall_done_req = 3;
    cycles(40);
    if (dispatch_count != 3) fail($sformatf("%0d dispatched after the recall ended, expected 3", dispatch_count));
    // a request in the cycle the recall finishes is not blocked
    recall_active[5] = 1'b1;
    recall_line[5] = 36'h0_0000_0777;
    cycles(5);
    recall_on_send = 5;
    push_req(13, 36'h0_0000_0777);
    cycles(40);
    if (dispatch_count != 4) fail("request arriving as its recall finished was lost");
    drain_all(2000);
  endtask

  task automatic test_interleaved();
    defaults();
    tracker_count = 6;
    do_reset(5);
    for (int j = 0; j < 6; j++)
      for (int a = 0; a < 24; a++) push_req(a, 36'h0_0000_0f00 + ((a + j) % 5));
    drain_all(20000);
    if (dispatch_count != 144) fail($sformatf("%0d of 144 dispatched", dispatch_count));
  endtask

  task automatic test_reset_mid();
    defaults();
    line_count = 6;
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

  task automatic test_fair();
    int quiet = 0;
    int window = 90;
    defaults();
    tracker_count = 24;
    latency_min = 1;
    latency_max = 6;
    line_count = 16;
    io_on = 1'b1;
    drain_on = 1'b1;
    io_percent = 100;
    drain_percent = 100;
    stimulus_on = 1'b0;
    do_reset(5);
    // one reserved request per agent keeps the mesh input valid through the window
    for (int a = 0; a < A; a++) push_req(a, 36'h0_0060_0000 + a, 0);
    cycles(3);
    @(negedge clk);
    for (int c = 0; c < 3; c++) begin
      arbiter_wait_max[c] = 0;
      arbiter_taken[c] = 0;
    end
    stimulus_on = 1'b1;
    for (int t = 0; t < window; t++) begin
      @(negedge clk);
      if (!in_valid) quiet++;
    end
    stimulus_on = 1'b0;
    if (quiet != 0) fail($sformatf("mesh input idle in %0d cycles of the window", quiet));
    $display("  window %0d cycles: mesh %0d, i/o %0d, drain %0d taken, longest waits %0d %0d %0d",
             window, arbiter_taken[0], arbiter_taken[1], arbiter_taken[2], arbiter_wait_max[0], arbiter_wait_max[1],
             arbiter_wait_max[2]);
    for (int c = 0; c < 3; c++)
      if (arbiter_wait_max[c] > 2)
        fail($sformatf("source %0d waited %0d cycles, the bound is 2", c, arbiter_wait_max[c]));
    if (arbiter_taken[1] < window / 3 - 1) fail("i/o requests took less than a third of the window");
    if (arbiter_taken[2] < 10) fail("too few drain requests to show fairness");
    if (arbiter_taken[0] < window / 3 - 1) fail("mesh requests took less than a third of the window");
    drain_all(3000);
  endtask

  task automatic test_random(int seed_cycles);
    defaults();
    tracker_count = 12;
    latency_min = 0;
    latency_max = 60;
    dispatch_stall = 20;
    credit_stall = 30;
    send_percent = 70;
    line_count = 10;
    io_on = 1'b1;
    drain_on = 1'b1;
    recall_rand = 1'b1;
    do_reset(5);
    for (int c = 0; c < seed_cycles; c += 50) begin
      for (int a = 0; a < A; a++) begin
        if (pending_items[a].size() < 3 && $urandom_range(0, 99) < 30) begin
          int n = $urandom_range(1, 5);
          for (int j = 0; j < n; j++)
          push_req(a, ($urandom_range(0, 3) == 0) ? 36'h0_0abc_0000 + $urandom_range(0, 4095
                   ) : pick_line());
        end
      end
      if ($urandom_range(0, 9) == 0) tracker_count = $urandom_range(0, 20);
      cycles(50);
    end
    drain_all(50000);
  endtask

  // cycles from the free of a head, or the end of its recall, to its successor at the head register
  task automatic event_gap(bit by_free, int from, int next, output int gap);
    int t = 0;
    int event_time = -1;
    gap = -1;
    while (gap < 0 && t < 1000) begin
      @(posedge clk);
      t++;
      if (event_time < 0 && by_free && free_valid && int'(free_idx) == from) event_time = t;
      if (event_time < 0 && !by_free && recall_done_valid && int'(recall_done_idx) == from) event_time = t;
      if (event_time >= 0 && dispatch_valid && int'(dispatch_idx) == next) gap = t - event_time;
    end
  endtask

  task automatic test_handover();
    int gap;
    int worst = 0;
    defaults();
    tracker_count   = 8;
    latency_min = 8;
    latency_max = 8;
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

  task automatic test_recall_release();
    int gap;
    defaults();
    tracker_count   = 8;
    latency_min = 8;
    latency_max = 8;
    do_reset(5);
    for (int r = 0; r < 4; r++) begin
      automatic int q = (3 * r + 2) % `BZ_RECALL_N;
      automatic logic [`BZ_SLICE_ADDR_W-1:0] l = 36'h0_0000_0e00 + r;
      recall_active[q] = 1'b1;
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
    longint previous = -1;
    int seen = 0;
    for (int i = 0; i < fire_idx.size(); i++) begin
      automatic int a = fire_idx[i];
      automatic longint expect_cycle;
      if (a < first_agent || a >= first_agent + count) continue;
      if (!accept_cycle.exists(a)) begin
        fail($sformatf("%s: entry %0d dispatched without an acceptance", what, a));
        continue;
      end
      expect_cycle = accept_cycle[a] + 1;
      if (previous >= 0 && previous + 1 > expect_cycle) expect_cycle = previous + 1;
      if (seen > 0 && fire_cycle[i] != expect_cycle)
        fail($sformatf(
             "%s: entry %0d dispatched at %0d, expected %0d", what, a, fire_cycle[i], expect_cycle));
      previous = fire_cycle[i];
      seen++;
    end
    if (seen != count) fail($sformatf("%s: %0d of %0d dispatched", what, seen, count));
  endtask

  task automatic test_dispatch_b2b();
    defaults();
    tracker_count   = 64;
    latency_min = 400;
    latency_max = 400;
    do_reset(5);
    // queue empty: every request goes through the bypass
    fire_cycle.delete();
    fire_idx.delete();
    for (int a = 0; a < 12; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(40);
    check_b2b("empty queue", 0, 12);
    // queue full of waiting requests, then trackers free
    tracker_count = 0;
    cycles(3);
    for (int a = 12; a < 24; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(40);
    fire_cycle.delete();
    fire_idx.delete();
    tracker_count = 64;
    cycles(40);
    check_b2b("non-empty queue", 12, 12);
    // queue draining while requests keep arriving, every other cycle, until the bypass takes over
    tracker_count = 0;
    cycles(3);
    for (int a = 24; a < 28; a++) push_req(a, 36'h0_0000_1000 + a);
    cycles(20);
    fire_cycle.delete();
    fire_idx.delete();
    tracker_count = 64;
    for (int a = 28; a < 40; a++) begin
      push_req(a, 36'h0_0000_1000 + a);
      cycles(2);
    end
    cycles(20);
    check_b2b("draining queue", 24, 16);
    // a request that reaches an empty queue behind a stalled head goes in the cycle after the head
    for (int r = 0; r < 4; r++) begin
      tracker_count = 0;
      cycles(3);
      push_req(40 + 2 * r, 36'h0_0000_2000 + r);
      cycles(10);
      fire_cycle.delete();
      fire_idx.delete();
      push_req(41 + 2 * r, 36'h0_0000_2100 + r);
      do
      @(negedge clk);
      while (!(in_valid && in_ready && int'(in_flit[`BZ_REQ_SRC]) == 41 + 2 * r));
      repeat (r) @(negedge clk);
      tracker_count = 64;
      cycles(10);
      check_b2b("behind a stalled head", 40 + 2 * r, 2);
    end
    drain_all(3000);
  endtask

  // the three sources arriving together in every combination at an idle buffer
  task automatic test_sources();
    int line = 0;
    defaults();
    tracker_count   = 16;
    latency_min = 2;
    latency_max = 6;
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
        if (mask[0]) push_req((pass * 8 + mask) % A, 36'h0_0000_3000 + line++);
        if (mask[1]) io_inject = 1'b1;
        if (mask[2]) drain_inject = 1'b1;
        cycles(12);
        // nothing waited before, so the mesh has the turn in the first cycle
        start = -1;
        for (int c = 0; c < 3; c++)
        if (mask[c] && (start < 0 || source_start[c] < start)) start = source_start[c];
        for (int c = 0; c < 3; c++)
        if (mask[c] && source_start[c] != start) fail($sformatf("source %0d valid late", c));
        pending = mask;
        turn = 0;
        for (int t = 0; pending != 0 && t < 10; t++) begin
          if (pending[turn]) begin
            expect_take[turn] = start + t;
            pending[turn] = 1'b0;
          end
          last = turn;
          turn = 0;
          for (int s = 1; s <= 3; s++) begin
            if (pending[(last+s)%3]) begin
              turn = (last + s) % 3;
              break;
            end
          end
        end
        for (int c = 0; c < 3; c++) begin
          if (mask[c] && source_take[c] != expect_take[c])
            fail($sformatf(
                 "sources %0b: source %0d taken after %0d cycles, expected %0d",
                 mask,
                 c,
                 source_take[c] - start,
                 expect_take[c] - start
                 ));
        end
        if (pass == 0 && mask == 2)
          $display("  i/o request at an idle buffer taken after %0d cycle", source_latency[1]);
        if (pass == 0 && mask == 4)
          $display("  drain request at an idle buffer taken after %0d cycle", source_latency[2]);
        if (pass == 0 && mask == 1)
          $display("  mesh request at an idle buffer taken after %0d cycles", source_latency[0]);
      end
    end
    drain_all(3000);
  endtask

  // a mesh request from an agent that holds its reserved credit and has nothing queued
  task automatic push_idle_agent(logic [`BZ_SLICE_ADDR_W-1:0] slice_addr);
    for (int s = 0; s < A; s++) begin
      automatic int a = (send_pointer + s) % A;
      if (reserved[a] && pending_items[a].size() == 0) begin
        push_req(a, slice_addr);
        return;
      end
    end
    fail("no agent holds its reserved credit");
  endtask

  // Each source is offered a request, or not, in each of four cycles, in every combination, and
  // a source taken in one cycle may come back in the next. A source that waits must be taken in
  // the third cycle of its wait at the latest. The first case is the I/O request offered while the
  // idle mesh holds the turn, after an I/O request was taken last, and followed by a drain request
  // in the same cycle and a mesh request in the next.
  task automatic test_source_waits();
    int line = 0;
    int worst[3] = '{0, 0, 0};
    defaults();
    tracker_count = 32;
    latency_min   = 1;
    latency_max   = 3;
    do_reset(5);
    cycles(10);
    @(negedge clk);
    io_inject = 1'b1;
    cycles(10);
    @(negedge clk);
    if (!in_ready || in_valid || io_valid || drain_valid)
      fail("buffer not idle with the turn at the mesh");
    io_inject = 1'b1;
    drain_inject = 1'b1;
    @(negedge clk);
    if (!io_valid || io_ready || !drain_valid || in_valid)
      fail("i/o and drain requests not waiting");
    push_idle_agent(36'h0_0000_4000);
    cycles(10);
    $display(
        "  i/o request behind drain and mesh requests taken after %0d cycles, drain %0d, mesh %0d",
        source_latency[1], source_latency[2], source_latency[0]);
    for (int c = 0; c < 3; c++) begin
      if (source_latency[c] > 2)
        fail($sformatf("source %0d taken after %0d cycles, the bound is 2", c, source_latency[c]));
      arbiter_wait_max[c] = 0;
    end
    for (int code = 0; code < 4096; code++) begin
      for (int k = 0; k < 4; k++) begin
        automatic int mask = (code >> (3 * k)) & 7;
        @(negedge clk);
        if (mask[0] && (!in_valid || in_ready)) push_idle_agent(36'h0_0000_5000 + line++);
        if (mask[1] && (!io_valid || io_ready)) io_inject = 1'b1;
        if (mask[2] && (!drain_valid || drain_ready)) drain_inject = 1'b1;
      end
      cycles(8);
      if (in_valid || io_valid || drain_valid)
        fail($sformatf("arrivals %04o: a request still waits", code));
      for (int c = 0; c < 3; c++) begin
        if (arbiter_wait_max[c] > 2)
          fail($sformatf(
               "arrivals %04o: source %0d waited %0d cycles, the bound is 2",
               code,
               c,
               arbiter_wait_max[c]
               ));
        if (arbiter_wait_max[c] > worst[c]) worst[c] = arbiter_wait_max[c];
        arbiter_wait_max[c] = 0;
      end
    end
    $display("  4096 arrival sequences: longest waits %0d %0d %0d", worst[0], worst[1], worst[2]);
    drain_all(3000);
  endtask

  // Twelve agents read eight lines each with a long tracker latency. The pool fills in the first
  // grants, reserved credits come back in Credit flits while it stays full, and grants resume as
  // pool entries free.
  task automatic test_credit_rotation();
    int agents[12] = '{3, 8, 11, 16, 20, 27, 31, 36, 42, 49, 55, 60};
    defaults();
    tracker_count = 64;
    latency_min = 2000;
    latency_max = 3000;
    free_credit_percent = 100;
    hold_return = 1'b1;
    do_reset(5);
    rotation_on = 1'b1;
    foreach (agents[i])
      for (int j = 0; j < 8; j++) push_req(agents[i], 36'h0_0070_0000 + agents[i] * 16 + j);
    while (pending_total() > 0 && cycle < 40000) cycles(100);
    rotation_on = 1'b0;
    $display("  rotation: %0d grants checked", rotation_grants);
    if (rotation_grants <= `BZ_RB_SH_N)
      fail($sformatf("only %0d grants, the pool never refilled", rotation_grants));
    hold_return = 1'b0;
    drain_all(20000);
  endtask

  string test;
  initial begin
    errors = 0;
    cycle = 0;
    next_sequence = 0;
    monitor_cycle = 0;
    send_pointer = 0;
    rotation_on = 1'b0;
    rotation_grants = 0;
    io_tag = 0;
    drain_tag = 0;
    accept_count = 0;
    dispatch_count = 0;
    free_count = 0;
    chained_count = 0;
    blocked_count = 0;
    grant_count = 0;
    rcred_count = 0;
    io_count = 0;
    drain_count = 0;
    for (int c = 0; c < 3; c++) begin
      arbiter_wait_max[c] = 0;
      arbiter_taken[c] = 0;
    end
    for (int a = 0; a < A; a++) begin
      grants_received[a] = 0;
      rcred_received[a]  = 0;
    end
    init_go = 1'b0;
    defaults();
    reset_model();
    if (!$value$plusargs("test=%s", test)) test = "random";
    case (test)
      "first_access": test_first_access();
      "credit_reserved": test_credit_reserved();
      "credit_shared": test_credit_shared();
      "credit_rotation": test_credit_rotation();
      "chain_one_line": test_chain_one_line();
      "trackers_busy": test_trackers_busy();
      "recall_block": test_recall_block();
      "interleaved": test_interleaved();
      "reset_mid": test_reset_mid();
      "fair": test_fair();
      "random": test_random(20000);
      "handover": test_handover();
      "recall_release": test_recall_release();
      "dispatch_b2b": test_dispatch_b2b();
      "sources": test_sources();
      "source_waits": test_source_waits();
      default: fail({"unknown test ", test});
    endcase
    $display(
        "  %s: %0d accepted (%0d chained, %0d behind a recall, %0d i/o, %0d drain), %0d dispatched, %0d freed",
        test, accept_count, chained_count, blocked_count, io_count, drain_count, dispatch_count, free_count);
    $display("  %0d grants, %0d reserved credit flits, %0d cycles", grant_count, rcred_count, cycle);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, errors);
    $finish;
  end

endmodule
