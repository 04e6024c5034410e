`include "bz_defs.vh"

// the model works in int and compares with the narrow encodings of the design
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module bz_sf_tb;

  localparam int SET_BITS = `BZ_SET_BITS;
  localparam int BANK_BITS = `BZ_BANK_BITS;
  localparam int SETS = 1 << SET_BITS;
  localparam int WAYS = `BZ_SF_WAYS;
  localparam int TAG_W = `BZ_TAG_W;
  localparam int SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam int HID_W = `BZ_HID_W;
  localparam int TRK_N = `BZ_TRK_N;
  localparam int RECALL_N = `BZ_RECALL_N;
  localparam int ENT_W = `BZ_ENT_W;
  localparam int DATA_W = `BZ_ENT_DATA_W;
  localparam int ROW_W = `BZ_ROW_W;
  localparam int SHARERS_W = `BZ_SHARERS_W;
  localparam int ST_INV = 0;
  localparam int ST_UNIQUE = 1;
  localparam int ST_PTR = 2;
  localparam int ST_COARSE = 3;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int set_count = SETS;
  bit trace = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // device under test
  logic                       init_done;
  logic                       lookup_valid = 1'b0;
  logic                       lookup_ready;
  logic [   `BZ_SFOP_W-1:0]   lookup_op = '0;
  logic [        HID_W-1:0]   lookup_hid = '0;
  logic [        SLICE_ADDR_W-1:0]   lookup_slice_addr = '0;
  logic [     `BZ_OP_W-1:0]   lookup_req_op = '0;
  logic [  `BZ_AGENT_W-1:0]   lookup_agent = '0;
  logic [   `BZ_KIND_W-1:0]   lookup_kind = '0;
  logic                       lookup_waiter = 1'b0;
  logic                       f1_valid;
  logic [        HID_W-1:0]   f1_hid;
  logic [     SET_BITS-1:0]   f1_set;
  logic                       f1_way_block = 1'b0;
  logic                       f1_recall_block = 1'b0;
  logic                       f2_valid;
  logic [        HID_W-1:0]   f2_hid;
  logic [     SET_BITS-1:0]   f2_set;
  logic                       f3_valid;
  logic [        HID_W-1:0]   f3_hid;
  logic [   `BZ_SFST_W-1:0]   f3_status;
  logic [ `BZ_RECALL_BITS-1:0]   f3_recall_idx;
  logic [    `BZ_ACT_W-1:0]   f3_action;
  logic [  `BZ_GRANT_W-1:0]   f3_grant;
  logic [     `BZ_ST_W-1:0]   f3_state;
  logic [  `BZ_AGENT_W-1:0]   f3_owner;
  logic [  `BZ_AGENT_W-1:0]   f3_pointer1;
  logic                       f3_pointer1_valid;
  logic [   `BZ_GROUPS-1:0]   f3_vector;
  logic [ `BZ_SNPCNT_W-1:0]   f3_snp_count;
  logic [     SET_BITS-1:0]   f3_set;
  logic [    `BZ_WAY_W-1:0]   f3_way;
  logic                       f3_alloc;
  logic                       lookup_held;
  logic [`BZ_TRK_GROUPS*`BZ_SFST_W-1:0]   f3_status_group;
  logic [`BZ_TRK_GROUPS*`BZ_RECALL_BITS-1:0] f3_recall_idx_group;
  logic [`BZ_TRK_GROUPS*`BZ_ACT_W-1:0]    f3_action_group;
  logic [`BZ_TRK_GROUPS*`BZ_GRANT_W-1:0]  f3_grant_group;
  logic [`BZ_TRK_GROUPS*`BZ_SNPCNT_W-1:0] f3_snp_count_group;
  logic [`BZ_TRK_GROUPS-1:0]              f3_alloc_group;
  logic                       release_valid = 1'b0;
  logic [        HID_W-1:0]   release_hid = '0;
  logic [        RECALL_N-1:0]   recall_free;
  logic [        RECALL_N-1:0]   recall_valid;
  logic [RECALL_N*SLICE_ADDR_W-1:0]     recall_slice_addr;
  logic                       victim_valid;
  logic [ `BZ_RECALL_BITS-1:0]   victim_idx;
  logic [        SLICE_ADDR_W-1:0]   victim_slice_addr;
  logic [     `BZ_ST_W-1:0]   victim_state;
  logic [        SHARERS_W-1:0]   victim_sharers;
  logic                       ecc_valid;
  logic                       ecc_double;
  logic [     SET_BITS-1:0]   ecc_set;
  logic [    `BZ_WAY_W-1:0]   ecc_way;
  logic                       inj_valid = 1'b0;
  logic [    `BZ_ECC_W-1:0]   inj_mask = '0;
  logic                       inj_done;
  logic                       scrub_enable = 1'b0;
  logic [             15:0]   scrub_interval = '0;
  logic [     SET_BITS-1:0]   scrub_set;
  logic                       scrub_pass;
  logic                       drain_active = 1'b0;
  logic [   `BZ_GROUPS-1:0]   drain_mask = '0;
  logic                       walk_start = 1'b0;
  logic                       walk_end;
  logic [     SET_BITS-1:0]   walk_set;
  logic                       walk_hit_valid;
  logic                       walk_hit_ready = 1'b0;
  logic [        SLICE_ADDR_W-1:0]   walk_hit_slice_addr;
  logic                       coarse_evt;
  logic                       hit_evt;
  logic                       miss_evt;
  logic                       wait_way_evt;
  logic                       wait_recall_evt;

  bz_sf_pipe dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .lookup_valid      (lookup_valid),
      .lookup_ready      (lookup_ready),
      .lookup_op         (lookup_op),
      .lookup_hid        (lookup_hid),
      .lookup_slice_addr        (lookup_slice_addr),
      .lookup_req_op     (lookup_req_op),
      .lookup_agent      (lookup_agent),
      .lookup_kind       (lookup_kind),
      .lookup_waiter     (lookup_waiter),
      .f1_valid      (f1_valid),
      .f1_hid        (f1_hid),
      .f1_set        (f1_set),
      .f1_way_block  (f1_way_block),
      .f1_recall_block  (f1_recall_block),
      .f2_valid      (f2_valid),
      .f2_hid        (f2_hid),
      .f2_set        (f2_set),
      .f3_valid      (f3_valid),
      .f3_hid        (f3_hid),
      .f3_status     (f3_status),
      .f3_recall_idx    (f3_recall_idx),
      .f3_action     (f3_action),
      .f3_grant      (f3_grant),
      .f3_state      (f3_state),
      .f3_owner      (f3_owner),
      .f3_pointer1   (f3_pointer1),
      .f3_pointer1_valid(f3_pointer1_valid),
      .f3_vector     (f3_vector),
      .f3_snp_count  (f3_snp_count),
      .f3_set        (f3_set),
      .f3_way        (f3_way),
      .f3_alloc      (f3_alloc),
      .lookup_held   (lookup_held),
      .f3_status_group(f3_status_group),
      .f3_recall_idx_group(f3_recall_idx_group),
      .f3_action_group(f3_action_group),
      .f3_grant_group(f3_grant_group),
      .f3_snp_count_group(f3_snp_count_group),
      .f3_alloc_group(f3_alloc_group),
      .release_valid (release_valid),
      .release_hid   (release_hid),
      .recall_free      (recall_free),
      .recall_valid     (recall_valid),
      .recall_slice_addr       (recall_slice_addr),
      .victim_valid     (victim_valid),
      .victim_idx       (victim_idx),
      .victim_slice_addr       (victim_slice_addr),
      .victim_state     (victim_state),
      .victim_sharers       (victim_sharers),
      .ecc_valid     (ecc_valid),
      .ecc_double    (ecc_double),
      .ecc_set       (ecc_set),
      .ecc_way       (ecc_way),
      .inj_valid     (inj_valid),
      .inj_mask      (inj_mask),
      .inj_done      (inj_done),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_set     (scrub_set),
      .scrub_pass    (scrub_pass),
      .drain_active  (drain_active),
      .drain_mask    (drain_mask),
      .walk_start    (walk_start),
      .walk_end      (walk_end),
      .walk_set      (walk_set),
      .walk_hit_valid(walk_hit_valid),
      .walk_hit_ready(walk_hit_ready),
      .walk_hit_slice_addr  (walk_hit_slice_addr),
      .coarse_evt    (coarse_evt),
      .hit_evt       (hit_evt),
      .miss_evt      (miss_evt),
      .wait_way_evt  (wait_way_evt),
      .wait_recall_evt  (wait_recall_evt)
  );

  // error bookkeeping
  int errors = 0;
  int test_errors = 0;
  int passed = 0;
  int failed = 0;

  function automatic void fail(string msg);
    if (test_errors < 8) $display("  error at cycle %0d: %s", cycle, msg);
    test_errors++;
  endfunction

  // reference model: filter contents
  int          model_state [SETS][WAYS];
  logic [TAG_W-1:0] model_tag [SETS][WAYS];
  logic [SHARERS_W-1:0] model_sharers [SETS][WAYS];
  logic [14:0] model_plru  [SETS];
  bit          model_touched[SETS];

  // reference model: ways held by trackers
  bit          model_hold_valid  [TRK_N];
  int          model_hold_set[TRK_N];
  int          model_hold_way[TRK_N];

  // recall entries, played by the testbench
  bit          recall_entry_busy  [RECALL_N];
  logic [SLICE_ADDR_W-1:0] recall_entry_slice_addr [RECALL_N];
  int          recall_entry_timer [RECALL_N];
  int          recall_min_time = 4;
  int          recall_max_time = 30;

  // the model updates them at the rising edge, the design sees them from the falling edge
  always @(negedge clk) begin
    for (int r = 0; r < RECALL_N; r++) begin
      recall_free[r] = !recall_entry_busy[r];
      recall_valid[r] = recall_entry_busy[r];
      recall_slice_addr[r*SLICE_ADDR_W+:SLICE_ADDR_W] = recall_entry_slice_addr[r];
    end
  end

  // ecc errors the testbench has made
  bit          error_pending;
  int          error_set;
  int          error_way;
  bit          error_double;
  int          error_flip = -1;
  int          error_from = 0;
  int          error_fix_cycle = -10;
  int          scrub_fixes;
  int          drained_errs;
  int          error_fix_set;
  int          ecc_pulses;
  bit          ecc_last_double;
  int          ecc_last_set;
  int          ecc_last_way;
  bit          model_inj_done;
  bit          model_inj_last;
  int          inj_pulses;

  // injection arm kept as the control block keeps it: set by a register write, dropped after inj_done
  bit          inj_wr = 0;
  logic [`BZ_ECC_W-1:0] inj_wr_mask = '0;

  always @(posedge clk) begin
    if (!rst_n) inj_valid <= 1'b0;
    else if (inj_wr) begin
      inj_valid <= 1'b1;
      inj_mask  <= inj_wr_mask;
    end else if (inj_done) inj_valid <= 1'b0;
  end

  task automatic arm_inject(logic [`BZ_ECC_W-1:0] mask);
    @(negedge clk);
    inj_wr = 1;
    inj_wr_mask = mask;
    @(negedge clk);
    inj_wr = 0;
  endtask

  // scrub progress seen at the ports
  int          scrub_reads;
  int          scrub_passes;
  int          scrub_last;
  int          scrub_min_gap;
  int          scrub_max_gap;
  int          scrub_prev_set;
  int          scrub_gap;
  int          scrub_wrap_cycle;
  int          scrub_wrap_reads;

  // no lookup runs before the init walk ends, so no lookup event either
  always @(posedge clk) begin
    if (rst_n && !init_done && (hit_evt || miss_evt || wait_way_evt || wait_recall_evt || coarse_evt))
      fail("filter event before init_done");
  end

  always @(posedge clk) begin
    if (!rst_n) scrub_prev_set <= 0;
    else begin
      if (scrub_set != scrub_prev_set[SET_BITS-1:0]) begin
        scrub_gap = cycle - scrub_last;
        if (scrub_set != SET_BITS'(scrub_prev_set + 1))
          fail($sformatf("scrub set %0d after %0d", scrub_set, scrub_prev_set));
        if (!init_done) fail("scrub before init_done");
        if (scrub_reads > 0) begin
          if (scrub_gap < scrub_min_gap) scrub_min_gap = scrub_gap;
          if (scrub_gap > scrub_max_gap) scrub_max_gap = scrub_gap;
        end
        scrub_reads++;
        scrub_last = cycle;
        if (scrub_set == 0) begin
          scrub_wrap_cycle = cycle;
          if (scrub_wrap_reads == 0) scrub_wrap_reads = scrub_reads;
        end
      end
      // the pass ends when the read of the last set reaches F3
      if (scrub_pass) begin
        scrub_passes++;
        if (cycle - scrub_wrap_cycle != 3) fail("scrub pass pulse not three cycles after the wrap");
      end
      scrub_prev_set <= scrub_set;
    end
  end

  // pipeline records
  typedef struct {
    bit valid;
    int hid;
    logic [SLICE_ADDR_W-1:0] slice_addr;
    int set;
    logic [TAG_W-1:0] tag;
    int op;
    int req_op;
    int agent;
    int kind;
    bit waiter;
    bit drained;
    bit way_block;
    bit recall_block;
    bit recall_match;
    int recall_idx;
    int status;
    bit ok;
    bit err;
    bit hit;
    int hit_way;
    bit alloc_need;
    bit keep;
    bit touch;
    bit write;
    int new_state;
    logic [SHARERS_W-1:0] new_sharers;
    bit victim;
    logic [SLICE_ADDR_W-1:0] victim_slice_addr;
    int victim_state;
    logic [SHARERS_W-1:0] victim_sharers;
    int way;
    logic [WAYS-1:0] busy;
    logic [WAYS-1:0] f2_busy;
  } stage_record_t;

  stage_record_t f1_record, f2_record, f3_record, f4_record;
  stage_record_t empty_rec;

  // row as F2 sees it: the set before the F3 step of the previous cycle
  int          f2_view_time = -10;
  int          f2_view_set;
  int          f2_view_state[WAYS];
  logic [TAG_W-1:0] f2_view_tag[WAYS];

  // victim handed off in the previous cycle
  bit          last_victim_valid;
  logic [SLICE_ADDR_W-1:0] last_victim_slice_addr;
  int          last_victim_idx;

  // transaction table, written from the specification
  typedef struct {
    int action;
    int grant;
    int snoop_count;
    int state;
    logic [SHARERS_W-1:0] sharers;
    int out_state;
    logic [SHARERS_W-1:0] out_sharers;
  } decision_t;

  function automatic int group_of(int a);
    return a / 4;
  endfunction

  function automatic int count_ones16(logic [15:0] v);
    int n = 0;
    for (int i = 0; i < 16; i++) n += v[i];
    return n;
  endfunction

  function automatic logic [SHARERS_W-1:0] sharers_pointers(int pointer0, int pointer1, bit pointer1_valid);
    logic [SHARERS_W-1:0] s = '0;
    s[5:0] = pointer0[5:0];
    if (pointer1_valid) begin
      s[11:6] = pointer1[5:0];
      s[12] = 1'b1;
    end
    return s;
  endfunction

  function automatic logic [SHARERS_W-1:0] sharers_vector(logic [15:0] v);
    logic [SHARERS_W-1:0] s = '0;
    s[15:0] = v;
    return s;
  endfunction

  // agents that an invalidation or recall of the entry snoops: every pointer (the second only in
  // SharedPtr) or every agent of a marked group, each once, without the requester when excluded
  function automatic int snoop_targets(int st, logic [SHARERS_W-1:0] sharers, bit exclude, int r);
    bit snooped[64];
    int n = 0;
    for (int a = 0; a < 64; a++) snooped[a] = 0;
    if (st == ST_COARSE) begin
      for (int a = 0; a < 64; a++) snooped[a] = sharers[group_of(a)];
    end else if (st == ST_UNIQUE || st == ST_PTR) begin
      snooped[sharers[5:0]] = 1;
      if (st == ST_PTR && sharers[12]) snooped[sharers[11:6]] = 1;
    end
    if (exclude) snooped[r] = 0;
    foreach (snooped[a]) n += snooped[a];
    return n;
  endfunction

  function automatic decision_t decide(int op, int req_op, int kind, int r, bit hit, int st,
                                  logic [SHARERS_W-1:0] sharers, bit drained = 0);
    decision_t d;
    int pointer0 = sharers[5:0];
    int pointer1 = sharers[11:6];
    bit pointer1_valid = sharers[12];
    logic [15:0] vec = sharers[15:0];
    bit agent_req = (kind == `BZ_KIND_AGENT);
    int count_all = 0;
    int count_others = 0;
    int add_state;
    logic [SHARERS_W-1:0] add_sharers;
    int remove_state;
    logic [SHARERS_W-1:0] rem_sharers;
    if (!hit) begin
      st  = ST_INV;
      sharers = '0;
    end
    // snoop counts, one ack for each agent snooped
    count_all = snoop_targets(st, sharers, 0, r);
    count_others = snoop_targets(st, sharers, agent_req, r);
    // requester added
    add_state  = st;
    add_sharers = sharers;
    if (st == ST_UNIQUE && pointer0 != r) begin
      add_state  = ST_PTR;
      add_sharers = sharers_pointers(pointer0, r, 1);
    end else if (st == ST_PTR && !(pointer0 == r || (pointer1_valid && pointer1 == r))) begin
      if (!pointer1_valid) add_sharers = sharers_pointers(pointer0, r, 1);
      else begin
        logic [15:0] new_vector = '0;
        new_vector[group_of(pointer0)] = 1'b1;
        new_vector[group_of(pointer1)] = 1'b1;
        new_vector[group_of(r)]  = 1'b1;
        add_state  = ST_COARSE;
        add_sharers = sharers_vector(new_vector);
      end
    end else if (st == ST_COARSE) begin
      logic [15:0] new_vector = vec;
      new_vector[group_of(r)] = 1'b1;
      add_sharers = sharers_vector(new_vector);
    end
    // requester removed where precise
    remove_state  = st;
    rem_sharers = sharers;
    if (st == ST_UNIQUE && pointer0 == r) begin
      remove_state  = ST_INV;
      rem_sharers = '0;
    end else if (st == ST_PTR && pointer0 == r) begin
      if (pointer1_valid) rem_sharers = sharers_pointers(pointer1, 0, 0);
      else begin
        remove_state  = ST_INV;
        rem_sharers = '0;
      end
    end else if (st == ST_PTR && pointer1_valid && pointer1 == r) begin
      rem_sharers = sharers_pointers(pointer0, 0, 0);
    end
    d.action   = `BZ_ACT_ERR;
    d.grant = `BZ_GRANT_COPY;
    d.snoop_count   = 0;
    d.state = st;
    d.sharers   = sharers;
    d.out_state   = st;
    d.out_sharers  = sharers;
    if (op == `BZ_SFOP_REMOVE) begin
      d.action   = `BZ_ACT_NONE;
      d.state = remove_state;
      d.sharers   = rem_sharers;
      return d;
    end
    // copy request of a drained agent: error, no change
    if (drained) return d;
    case (req_op)
      `BZ_OP_RD_SHARED: begin
        if (st == ST_UNIQUE && pointer0 != r) begin
          d.action = `BZ_ACT_FWD; d.grant = `BZ_GRANT_S; d.snoop_count = 1;
          d.state = add_state; d.sharers = add_sharers;
        end else if (st == ST_PTR || st == ST_COARSE) begin
          d.action = `BZ_ACT_RD; d.grant = `BZ_GRANT_S;
          d.state = add_state; d.sharers = add_sharers;
        end else begin
          d.action = `BZ_ACT_RD; d.grant = `BZ_GRANT_E;
          d.state = ST_UNIQUE; d.sharers = sharers_pointers(r, 0, 0);
        end
      end
      `BZ_OP_RD_UNIQUE, `BZ_OP_UPGRADE: begin
        d.grant = `BZ_GRANT_E;
        d.state = ST_UNIQUE;
        d.sharers   = sharers_pointers(r, 0, 0);
        if (st == ST_UNIQUE && pointer0 != r) begin
          d.action = `BZ_ACT_FWD; d.snoop_count = 1;
        end else if (req_op == `BZ_OP_UPGRADE && st == ST_PTR && (pointer0 == r || (pointer1_valid && pointer1 == r))) begin
          d.action = `BZ_ACT_INV_COMP; d.snoop_count = count_others;
        end else if (st == ST_PTR || st == ST_COARSE) begin
          d.action = `BZ_ACT_INV_RD; d.snoop_count = count_others;
        end else begin
          d.action = `BZ_ACT_RD;
        end
      end
      `BZ_OP_RD_ONCE: begin
        if (st == ST_UNIQUE && pointer0 != r) begin
          d.action = `BZ_ACT_FWD; d.snoop_count = 1;
        end else d.action = `BZ_ACT_RD;
      end
      `BZ_OP_WRITEBACK: begin
        if (st == ST_UNIQUE && pointer0 == r) begin
          d.action = `BZ_ACT_SEND_DATA; d.state = ST_INV; d.sharers = '0;
        end else begin
          d.action = `BZ_ACT_COMP; d.state = remove_state; d.sharers = rem_sharers;
        end
      end
      `BZ_OP_EVICT: begin
        d.action = `BZ_ACT_COMP; d.state = remove_state; d.sharers = rem_sharers;
      end
      // a sync request and a sync cancel are decided like an atomic
      `BZ_OP_ATOMIC, `BZ_OP_SYNC, `BZ_OP_SYNC_CANCEL: begin
        d.action = `BZ_ACT_RECALL_RD; d.snoop_count = count_all; d.state = ST_INV; d.sharers = '0;
      end
      `BZ_OP_IO_READ: begin
        if (st == ST_UNIQUE) begin
          d.action = `BZ_ACT_COPY; d.snoop_count = 1;
        end else d.action = `BZ_ACT_RD;
      end
      `BZ_OP_IO_WRITE, `BZ_OP_IO_WRITE_PART: begin
        d.action = `BZ_ACT_INV_WR; d.snoop_count = count_all; d.state = ST_INV; d.sharers = '0;
      end
      // drain: snoop the masked holders, keep the others
      `BZ_OP_DRAIN: begin
        int held[$];
        int left[$];
        d.action = `BZ_ACT_NONE;
        if (st == ST_UNIQUE || st == ST_PTR) begin
          held.push_back(pointer0);
          if (st == ST_PTR && pointer1_valid) held.push_back(pointer1);
          foreach (held[i]) if (!drain_mask[group_of(held[i])]) left.push_back(held[i]);
          if (left.size() != held.size()) begin
            int snooped[$];
            foreach (held[i]) if (drain_mask[group_of(held[i])]) snooped.push_back(held[i]);
            d.action = `BZ_ACT_DRAIN;
            d.snoop_count = (snooped.size() == 2 && snooped[0] == snooped[1]) ? 1 : snooped.size();
            d.out_sharers = sharers_pointers(snooped[0], snooped.size() > 1 ? snooped[1] : 0, snooped.size() > 1);
            if (left.size() == 0) begin
              d.state = ST_INV; d.sharers = '0;
            end else begin
              d.state = st; d.sharers = sharers_pointers(left[0], 0, 0);
            end
          end
        end else if (st == ST_COARSE && (vec & drain_mask) != 0) begin
          d.action = `BZ_ACT_DRAIN;
          d.snoop_count = 4 * count_ones16(vec & drain_mask);
          d.out_sharers = sharers_vector(vec & drain_mask);
          if ((vec & ~drain_mask) == 0) begin
            d.state = ST_INV; d.sharers = '0;
          end else d.sharers = sharers_vector(vec & ~drain_mask);
        end
      end
      default: d.action = `BZ_ACT_ERR;
    endcase
    return d;
  endfunction

  // tree pseudo-LRU: node n has children 2n+1 and 2n+2, bit 1 goes right
  function automatic int plru_pick(logic [14:0] tree, logic [WAYS-1:0] mask);
    int lo = 0;
    int hi = WAYS;
    int node = 0;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      bit left_any = 0;
      bit right_any = 0;
      bit go_right;
      for (int w = lo; w < mid; w++) left_any |= mask[w];
      for (int w = mid; w < hi; w++) right_any |= mask[w];
      go_right = tree[node];
      if (go_right && !right_any) go_right = 0;
      if (!go_right && !left_any) go_right = 1;
      if (go_right) begin
        lo = mid;
        node = 2 * node + 2;
      end else begin
        hi = mid;
        node = 2 * node + 1;
      end
    end
    return lo;
  endfunction

  function automatic logic [14:0] plru_touch(logic [14:0] tree, int way);
    int lo = 0;
    int hi = WAYS;
    int node = 0;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      if (way >= mid) begin
        tree[node] = 1'b0;
        lo = mid;
        node = 2 * node + 2;
      end else begin
        tree[node] = 1'b1;
        hi = mid;
        node = 2 * node + 1;
      end
    end
    return tree;
  endfunction

  function automatic int model_find(int set, logic [TAG_W-1:0] tag);
    for (int w = 0; w < WAYS; w++) begin
      if (model_state[set][w] != ST_INV && model_tag[set][w] == tag) return w;
    end
    return -1;
  endfunction

  function automatic logic [WAYS-1:0] model_busy(int set);
    logic [WAYS-1:0] b = '0;
    for (int t = 0; t < TRK_N; t++) begin
      if (model_hold_valid[t] && model_hold_set[t] == set) b[model_hold_way[t]] = 1'b1;
    end
    return b;
  endfunction

  // extended Hamming code of the specification, written independently
  function automatic logic [6:0] reference_check(logic [DATA_W-1:0] d);
    logic [6:0] c = '0;
    int k = 0;
    int pos = 1;
    while (k < DATA_W) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int i = 0; i < 6; i++) if (pos[i]) c[i] ^= d[k];
        k++;
      end
      pos++;
    end
    c[6] = ^{d, c[5:0]};
    return c;
  endfunction

  // ram access for checks and error injection
  function automatic logic [ROW_W-1:0] ram_row(int set);
`ifdef BZ_SIZE_LAYOUT
    return dut.u_bank.g_one.u_ram.peek_row(set);
`else
    int a = set >> BANK_BITS;
    case (set % 16)
      0: return dut.u_bank.g_multi.g_bank[0].u_ram.peek_row(a);
      1: return dut.u_bank.g_multi.g_bank[1].u_ram.peek_row(a);
      2: return dut.u_bank.g_multi.g_bank[2].u_ram.peek_row(a);
      3: return dut.u_bank.g_multi.g_bank[3].u_ram.peek_row(a);
      4: return dut.u_bank.g_multi.g_bank[4].u_ram.peek_row(a);
      5: return dut.u_bank.g_multi.g_bank[5].u_ram.peek_row(a);
      6: return dut.u_bank.g_multi.g_bank[6].u_ram.peek_row(a);
      7: return dut.u_bank.g_multi.g_bank[7].u_ram.peek_row(a);
      8: return dut.u_bank.g_multi.g_bank[8].u_ram.peek_row(a);
      9: return dut.u_bank.g_multi.g_bank[9].u_ram.peek_row(a);
      10: return dut.u_bank.g_multi.g_bank[10].u_ram.peek_row(a);
      11: return dut.u_bank.g_multi.g_bank[11].u_ram.peek_row(a);
      12: return dut.u_bank.g_multi.g_bank[12].u_ram.peek_row(a);
      13: return dut.u_bank.g_multi.g_bank[13].u_ram.peek_row(a);
      14: return dut.u_bank.g_multi.g_bank[14].u_ram.peek_row(a);
      default: return dut.u_bank.g_multi.g_bank[15].u_ram.peek_row(a);
    endcase
`endif
  endfunction

  task automatic ram_flip(int set, int index);
`ifdef BZ_SIZE_LAYOUT
    dut.u_bank.g_one.u_ram.flip_bit(set, index);
`else
    int a = set >> BANK_BITS;
    case (set % 16)
      0: dut.u_bank.g_multi.g_bank[0].u_ram.flip_bit(a, index);
      1: dut.u_bank.g_multi.g_bank[1].u_ram.flip_bit(a, index);
      2: dut.u_bank.g_multi.g_bank[2].u_ram.flip_bit(a, index);
      3: dut.u_bank.g_multi.g_bank[3].u_ram.flip_bit(a, index);
      4: dut.u_bank.g_multi.g_bank[4].u_ram.flip_bit(a, index);
      5: dut.u_bank.g_multi.g_bank[5].u_ram.flip_bit(a, index);
      6: dut.u_bank.g_multi.g_bank[6].u_ram.flip_bit(a, index);
      7: dut.u_bank.g_multi.g_bank[7].u_ram.flip_bit(a, index);
      8: dut.u_bank.g_multi.g_bank[8].u_ram.flip_bit(a, index);
      9: dut.u_bank.g_multi.g_bank[9].u_ram.flip_bit(a, index);
      10: dut.u_bank.g_multi.g_bank[10].u_ram.flip_bit(a, index);
      11: dut.u_bank.g_multi.g_bank[11].u_ram.flip_bit(a, index);
      12: dut.u_bank.g_multi.g_bank[12].u_ram.flip_bit(a, index);
      13: dut.u_bank.g_multi.g_bank[13].u_ram.flip_bit(a, index);
      14: dut.u_bank.g_multi.g_bank[14].u_ram.flip_bit(a, index);
      default: dut.u_bank.g_multi.g_bank[15].u_ram.flip_bit(a, index);
    endcase
`endif
  endtask

  // the whole ram against the model, with every check word
  task automatic check_ram();
    for (int s = 0; s < set_count; s++) begin
      logic [ROW_W-1:0] row = ram_row(s);
      for (int w = 0; w < WAYS; w++) begin
        logic [ENT_W-1:0] e = row[w*ENT_W+:ENT_W];
        int st = e[SHARERS_W+:2];
        if (e[ENT_W-1:DATA_W] != reference_check(e[DATA_W-1:0]))
          fail($sformatf("set %0d way %0d check bits %h, expected %h", s, w, e[ENT_W-1:DATA_W],
                         reference_check(e[DATA_W-1:0])));
        if (st != model_state[s][w]) fail($sformatf("set %0d way %0d state %0d, model %0d", s, w, st,
                                                model_state[s][w]));
        else if (st != ST_INV && (e[SHARERS_W+2+:TAG_W] != model_tag[s][w] || e[SHARERS_W-1:0] != model_sharers[s][w]))
          fail($sformatf("set %0d way %0d entry differs from the model", s, w));
      end
      if (row[ROW_W-1-:15] != model_plru[s])
        fail($sformatf("set %0d tree %h, model %h", s, row[ROW_W-1-:15], model_plru[s]));
    end
  endtask

  // lookup jobs
  typedef struct {
    int hid;
    logic [SLICE_ADDR_W-1:0] slice_addr;
    int op;
    int req_op;
    int agent;
    int kind;
    bit waiter;
    int hold;
    int not_before;
    int gap;
  } job_t;

  // hold value of a job whose tracker releases while the lookup is in F3
  localparam int REL_F3 = -2;

  job_t q[$];
  bit drv_busy = 0;
  job_t drv_job;
  int next_issue = 0;
  bit auto_retry = 0;
  int retry_max = 12;
  int block_pct = 0;
  int issued = 0;
  int completed = 0;
  int status_count[8];

  // tracker state seen by the testbench
  bit tracker_active[TRK_N];
  job_t tracker_job[TRK_N];
  int tracker_status[TRK_N];
  int tracker_action[TRK_N];
  bit tracker_alloc[TRK_N];
  int tracker_recall_idx[TRK_N];
  int tracker_release_at[TRK_N];
  int tracker_victim_state[TRK_N];
  bit tracker_victim[TRK_N];
  int tracker_way[TRK_N];

  function automatic logic [SLICE_ADDR_W-1:0] make_slice_addr(int set, int tag);
    logic [SLICE_ADDR_W-1:0] s;
    s[SET_BITS-1:0] = set[SET_BITS-1:0];
    s[SLICE_ADDR_W-1:SET_BITS] = TAG_W'(tag);
    return s;
  endfunction

  task automatic lookup(int hid, logic [SLICE_ADDR_W-1:0] slice_addr, int req_op, int agent, int hold = -1,
                        int gap = 1, int op = `BZ_SFOP_LOOKUP, int kind = `BZ_KIND_AGENT);
    job_t j;
    j.hid = hid;
    j.slice_addr = slice_addr;
    j.op = op;
    j.req_op = req_op;
    j.agent = agent;
    j.kind = kind;
    j.waiter = 0;
    j.hold = hold;
    j.not_before = 0;
    j.gap = gap;
    tracker_active[hid] = 1;
    tracker_job[hid] = j;
    tracker_status[hid] = -1;
    q.push_back(j);
  endtask

  task automatic free_way(int hid);
    tracker_release_at[hid] = cycle + 1;
  endtask

  // driver: lookups, releases and recall entries change at the falling edge
  always @(negedge clk) begin
    if (!drv_busy) begin
      for (int i = 0; i < q.size(); i++) begin
        if (q[i].not_before <= cycle + 1 && cycle + 1 >= next_issue) begin
          drv_job = q[i];
          q.delete(i);
          drv_busy = 1;
          break;
        end
      end
    end
    lookup_valid  = drv_busy;
    lookup_op     = drv_job.op[`BZ_SFOP_W-1:0];
    lookup_hid    = drv_job.hid[HID_W-1:0];
    lookup_slice_addr    = drv_job.slice_addr;
    lookup_req_op = drv_job.req_op[`BZ_OP_W-1:0];
    lookup_agent  = drv_job.agent[5:0];
    lookup_kind   = drv_job.kind[1:0];
    lookup_waiter = drv_job.waiter;
    f1_way_block = ($urandom % 100) < block_pct;
    f1_recall_block = ($urandom % 100) < block_pct;
    release_valid = 1'b0;
    for (int t = 0; t < TRK_N; t++) begin
      if (tracker_release_at[t] >= 0 && tracker_release_at[t] <= cycle + 1) begin
        release_valid = 1'b1;
        release_hid = t[HID_W-1:0];
        tracker_release_at[t] = -1;
        break;
      end
    end
  end

  // the model follows the pipeline at the rising edge
  always @(posedge clk) begin
    if (rst_n) model_step();
  end

  // cycles of the last F3 step and the last release of each hid, and the decision the design
  // gave at F3, for the directed tests
  int f3_at[TRK_N];
  int release_at[TRK_N];
  int dut_action[TRK_N];
  int dut_snoops[TRK_N];
  int dut_status[TRK_N];
  bit dut_alloc[TRK_N];
  int dut_way[TRK_N];

  always @(posedge clk) begin
    if (f3_valid) begin
      dut_action[f3_hid] <= int'(f3_action);
      dut_snoops[f3_hid] <= int'(f3_snp_count);
      dut_status[f3_hid] <= int'(f3_status);
      dut_alloc[f3_hid]  <= f3_alloc;
    end
    if (dut.f3_valid_reg && dut.f3_alloc_reg && !dut.f3_hit_reg) dut_way[dut.f3_hid_reg] <= int'(dut.f3_chosen_way);
  end

  // the F2 decision, checked at the result registers one cycle later
  bit   x3_valid = 0;
  stage_record_t x3_a;
  decision_t x3_d;
  int   x3_line_idx;

  task automatic f3_check();
    stage_record_t a = x3_a;
    decision_t d = x3_d;
    if (!x3_valid) return;
    x3_valid = 0;
    if (!f3_valid) fail("f3_valid missing");
    else begin
      if (f3_hid != a.hid[HID_W-1:0]) fail($sformatf("f3_hid %0d, expected %0d", f3_hid, a.hid));
      if (f3_status != a.status[2:0])
        fail($sformatf("hid %0d set %0d status %0d, expected %0d", a.hid, a.set, f3_status,
                       a.status));
      else if (a.status == `BZ_SFST_WAIT_RECALL_LINE && f3_recall_idx != x3_line_idx[2:0])
        fail($sformatf("recall index %0d, expected %0d", f3_recall_idx, x3_line_idx));
      else if (a.ok) begin
        if (f3_action != d.action[3:0]) fail($sformatf("hid %0d act %0d, expected %0d", a.hid, f3_action,
                                                 d.action));
        if (f3_grant != d.grant[1:0]) fail($sformatf("grant %0d, expected %0d", f3_grant, d.grant));
        if (f3_snp_count != d.snoop_count[6:0]) fail($sformatf("snoop count %0d, expected %0d", f3_snp_count,
                                                     d.snoop_count));
        if (f3_state != d.out_state[1:0]) fail($sformatf("old state %0d, expected %0d", f3_state,
                                                   d.out_state));
        if ({f3_pointer1_valid, f3_pointer1, f3_owner} != d.out_sharers[12:0] || f3_vector != d.out_sharers[15:0])
          fail("old sharers differ");
        if (f3_set != a.set[SET_BITS-1:0]) fail("f3_set differs");
        if (f3_alloc != a.keep) fail($sformatf("f3_alloc %0d, expected %0d", f3_alloc, a.keep));
        if (a.hit && f3_way != a.hit_way[3:0]) fail("f3_way differs from the hit way");
      end
    end
  endtask

  // An Evict or a WriteBack uses its entry only at its lookup, so its hit holds no way
  function automatic bit no_hold_op(stage_record_t a);
    return a.op == `BZ_SFOP_LOOKUP && (a.req_op == `BZ_OP_EVICT || a.req_op == `BZ_OP_WRITEBACK);
  endfunction

  task automatic f2_step();
    stage_record_t a = f2_record;
    logic [WAYS-1:0] busy;
    logic [WAYS-1:0] valid_view = '0;
    int inv_free = 0;
    int any_free = 0;
    int c_same;
    int y;
    int recall_open = 0;
    int claims;
    bit inv_certain;
    bit line_match;
    int line_idx = 0;
    decision_t d;
    int old_st;
    logic [SHARERS_W-1:0] old_sharers;
    if (!a.valid) return;
    // the row F2 decides on
    for (int w = 0; w < WAYS; w++) begin
      int st = model_state[a.set][w];
      logic [TAG_W-1:0] tg = model_tag[a.set][w];
      if (f2_view_time == cycle - 1 && f2_view_set == a.set) begin
        st = f2_view_state[w];
        tg = f2_view_tag[w];
      end
      valid_view[w] = (st != ST_INV);
      if (st != ST_INV && tg == a.tag && !a.hit) begin
        a.hit = 1;
        a.hit_way = w;
      end
    end
    old_st  = a.hit ? model_state[a.set][a.hit_way] : ST_INV;
    old_sharers = a.hit ? model_sharers[a.set][a.hit_way] : '0;
    // a line taken as a victim meanwhile waits for its recall, its old entry is not compared
    d = decide(a.op, a.req_op, a.kind, a.agent, a.hit, old_st, old_sharers, a.drained);
    a.keep = (d.state != ST_INV) && d.action != `BZ_ACT_ERR;
    a.write = (d.action != `BZ_ACT_ERR) && (a.hit || a.keep);
    a.touch = (a.op != `BZ_SFOP_REMOVE) && (d.action != `BZ_ACT_ERR) && (a.hit || a.keep);
    a.alloc_need = !a.hit && a.keep;
    a.new_state = d.state;
    a.new_sharers = d.sharers;
    // recall lines
    line_match = a.recall_match;
    line_idx = a.recall_idx;
    if (!line_match && f4_record.valid && f4_record.victim && f4_record.victim_slice_addr == a.slice_addr) begin
      line_match = 1;
      line_idx = victim_idx;
    end
    if (!line_match && last_victim_valid && last_victim_slice_addr == a.slice_addr) begin
      line_match = 1;
      line_idx = last_victim_idx;
    end
    // can-allocate: holds read at F1, plus those made since by older accesses of the set
    busy = a.busy;
    if (f3_record.valid && f3_record.ok && f3_record.hit && f3_record.keep && !no_hold_op(f3_record)
        && f3_record.set == a.set) busy[f3_record.hit_way] = 1'b1;
    if (f4_record.valid && f4_record.ok && f4_record.alloc_need && f4_record.set == a.set) busy[f4_record.way] = 1'b1;
    a.f2_busy = busy;
    for (int w = 0; w < WAYS; w++) begin
      if (!busy[w]) begin
        any_free++;
        if (!valid_view[w]) inv_free++;
      end
    end
    c_same = (f3_record.valid && f3_record.ok && f3_record.alloc_need && f3_record.set == a.set) ? 1 : 0;
    y = (f1_record.valid && f1_record.set == a.set) ? 1 : 0;
    for (int r = 0; r < RECALL_N; r++) recall_open += recall_entry_busy[r] ? 0 : 1;
    claims = ((f3_record.valid && f3_record.ok && f3_record.alloc_need) ? 1 : 0) + ((f4_record.valid && f4_record.victim) ? 1 : 0);
    inv_certain = inv_free > c_same;
    // an injected error reaches the reads of its set that start three or more cycles after the
    // injecting lookup, and the access two behind the fixing one read its row before the write-back
    // and missed the bypass
    a.err = (error_pending && a.set == error_set && cycle >= error_from)
            || (error_fix_cycle == cycle - 1 && a.set == error_fix_set);
    if (a.err) a.status = `BZ_SFST_RETRY;
    else if (line_match) a.status = `BZ_SFST_WAIT_RECALL_LINE;
    else if (a.alloc_need && ((!a.waiter && a.way_block) || (!inv_certain && any_free <= c_same + y)))
      a.status = `BZ_SFST_WAIT_WAY;
    else if (a.alloc_need && !inv_certain && (recall_open <= claims || (!a.waiter && a.recall_block)))
      a.status = `BZ_SFST_WAIT_RECALL_ANY;
    else a.status = `BZ_SFST_OK;
    a.ok = (a.status == `BZ_SFST_OK);
    // compare the access at F2, and its decision from the result registers in the next cycle
    if (!f2_valid) fail("f2_valid missing");
    else begin
      if (f2_hid != a.hid[HID_W-1:0]) fail($sformatf("f2_hid %0d, expected %0d", f2_hid, a.hid));
      if (f2_set != a.set[SET_BITS-1:0]) fail("f2_set differs");
    end
    x3_valid = 1;
    x3_a = a;
    x3_d = d;
    x3_line_idx = line_idx;
    if (trace) $display("  [%0d] F2 hid %0d slice_addr %h set %0d op %0d/%0d ag %0d hit %0d/%0d st %0d keep %0d rclm %0d last_victim %0d/%h r4vic %0d/%h",
                        cycle, a.hid, a.slice_addr, a.set, a.op, a.req_op, a.agent, a.hit, a.hit_way,
                        a.status, a.keep, a.recall_match, last_victim_valid, last_victim_slice_addr, f4_record.victim, f4_record.victim_slice_addr);
    status_count[a.status]++;
    if (a.ok && a.drained) drained_errs++;
    tracker_status[a.hid] = a.status;
    tracker_action[a.hid] = d.action;
    tracker_alloc[a.hid] = a.ok && a.keep;
    tracker_recall_idx[a.hid] = line_idx;
    tracker_victim[a.hid] = 0;
    tracker_way[a.hid] = a.hit ? a.hit_way : -1;
    f2_record = a;
  endtask

  task automatic f3_step();
    stage_record_t b = f3_record;
    int way;
    if (!b.valid) return;
    if (b.err) begin
      f2_view_time = cycle;
      f2_view_set = b.set;
      for (int w = 0; w < WAYS; w++) begin
        f2_view_state[w] = model_state[b.set][w];
        f2_view_tag[w] = model_tag[b.set][w];
      end
      if (error_pending && error_set == b.set && cycle >= error_from + 1) begin
        apply_correction();
        error_pending = 0;
        error_fix_cycle = cycle;
        error_fix_set = b.set;
      end
      f3_record = b;
      return;
    end
    if (!(b.ok && b.write)) return;
    f2_view_time = cycle;
    f2_view_set = b.set;
    for (int w = 0; w < WAYS; w++) begin
      f2_view_state[w] = model_state[b.set][w];
      f2_view_tag[w] = model_tag[b.set][w];
    end
    if (b.alloc_need) begin
      // Replacement: the ways that no transaction holds in this cycle, a release in this cycle
      // still holding, and not the way hit by a younger access of the set in F2
      logic [WAYS-1:0] elig = ~model_busy(b.set);
      logic [WAYS-1:0] model_invalid = '0;
      logic [WAYS-1:0] model_single = '0;
      if (f2_record.valid && f2_record.set == b.set && f2_record.hit) elig[f2_record.hit_way] = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        model_invalid[w] = elig[w] && model_state[b.set][w] == ST_INV;
        model_single[w] = elig[w] && (model_state[b.set][w] == ST_UNIQUE
                                  || (model_state[b.set][w] == ST_PTR && !model_sharers[b.set][w][12]));
      end
      if (elig == '0) begin
        fail("allocation with no eligible way");
        return;
      end
      if (model_invalid != '0) way = plru_pick(model_plru[b.set], model_invalid);
      else if (model_single != '0) way = plru_pick(model_plru[b.set], model_single);
      else way = plru_pick(model_plru[b.set], elig);
      if (!(dut.f3_valid_reg && dut.f3_alloc_reg)) fail("allocation missing at F3");
      else if (dut.f3_chosen_way != way[3:0])
        fail($sformatf("set %0d victim way %0d, expected %0d", b.set, dut.f3_chosen_way, way));
      if (trace) $display("  [%0d] F3 hid %0d set %0d way %0d dut %0d elig %h", cycle, b.hid, b.set, way, dut.f3_chosen_way, elig);
      if (model_state[b.set][way] != ST_INV) begin
        b.victim = 1;
        b.victim_slice_addr = make_slice_addr(b.set, int'(model_tag[b.set][way]));
        b.victim_state = model_state[b.set][way];
        b.victim_sharers = model_sharers[b.set][way];
        tracker_victim[b.hid] = 1;
        tracker_victim_state[b.hid] = b.victim_state;
      end
      model_hold_valid[b.hid] = 1;
      model_hold_set[b.hid] = b.set;
      model_hold_way[b.hid] = way;
      tracker_way[b.hid] = way;
    end else begin
      way = model_find(b.set, b.tag);
      if (way < 0) begin
        fail("hit line lost before F3");
        return;
      end
    end
    b.way = way;
    f3_at[b.hid] = cycle;
    model_state[b.set][way] = b.new_state;
    model_tag[b.set][way] = b.tag;
    model_sharers[b.set][way] = b.new_sharers;
    model_touched[b.set] = 1;
    if (b.touch) model_plru[b.set] = plru_touch(model_plru[b.set], way);
    if (b.touch && inj_valid && !model_inj_last) begin
      int outcome = ecc_outcome(inj_mask, error_flip);
      model_inj_done = 1;
      error_pending = (outcome != ECC_NONE);
      error_set = b.set;
      error_way = way;
      error_double = (outcome == ECC_DOUBLE);
      error_from = cycle + 2;
    end
    f3_record = b;
  endtask

  // outcome of the syndrome table for the check bits an injection flips: s is the mask's c0 to c5,
  // p its parity, and a single error at a data position flips that data bit
  localparam int ECC_NONE = 0;
  localparam int ECC_SINGLE = 1;
  localparam int ECC_DOUBLE = 2;

  function automatic int ecc_outcome(logic [6:0] mask, output int flip);
    int position = mask[5:0];
    int index = -1;
    flip = -1;
    if (mask == '0) return ECC_NONE;
    if (^mask == 1'b0) return ECC_DOUBLE;
    if (position > DATA_W + 6) return ECC_DOUBLE;
    for (int q = 1; q <= position; q++) if ((q & (q - 1)) != 0) index++;
    if (position != 0 && (position & (position - 1)) != 0) flip = index;
    return ECC_SINGLE;
  endfunction

  // the corrected entry of the pending error: Invalid after a double error, the data bit that the
  // syndrome names flipped after a miscorrected single error, and Invalid when that gives it the
  // tag of another valid entry of its set
  task automatic apply_correction();
    if (error_double) begin
      model_state[error_set][error_way] = ST_INV;
      model_sharers[error_set][error_way] = '0;
    end else if (error_flip >= 0) begin
      if (error_flip < SHARERS_W) model_sharers[error_set][error_way][error_flip] ^= 1'b1;
      else if (error_flip < SHARERS_W + 2) model_state[error_set][error_way] ^= 1 << (error_flip - SHARERS_W);
      else model_tag[error_set][error_way][error_flip - SHARERS_W - 2] ^= 1'b1;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (w != error_way && model_state[error_set][w] != ST_INV && model_state[error_set][error_way] != ST_INV
          && model_tag[error_set][w] == model_tag[error_set][error_way]) begin
        model_state[error_set][error_way] = ST_INV;
        model_sharers[error_set][error_way] = '0;
      end
    end
    error_flip = -1;
  endtask

  task automatic scrub_fix();
    f2_view_time = cycle;
    f2_view_set = error_set;
    for (int w = 0; w < WAYS; w++) begin
      f2_view_state[w] = model_state[error_set][w];
      f2_view_tag[w] = model_tag[error_set][w];
    end
    if (ecc_double != error_double || ecc_way != error_way[`BZ_WAY_W-1:0])
      fail("scrub error log differs from the planted error");
    apply_correction();
    error_pending = 0;
    error_fix_cycle = cycle;
    error_fix_set = error_set;
    scrub_fixes++;
  endtask

  task automatic f4_step();
    stage_record_t c = f4_record;
    last_victim_valid = 0;
    if (victim_valid !== (c.valid && c.victim)) begin
      fail($sformatf("victim_valid %0d, expected %0d", victim_valid, c.valid && c.victim));
    end
    if (victim_valid) begin
      if (c.valid && c.victim && (victim_slice_addr != c.victim_slice_addr || victim_state != c.victim_state[1:0]
                               || victim_sharers != c.victim_sharers))
        fail("victim hand-off differs from the model");
      if (recall_entry_busy[victim_idx]) fail($sformatf("victim to busy recall entry %0d", victim_idx));
      recall_entry_busy[victim_idx] = 1;
      recall_entry_slice_addr[victim_idx] = victim_slice_addr;
      recall_entry_timer[victim_idx] = recall_min_time + ($urandom % (recall_max_time - recall_min_time + 1));
      last_victim_valid = 1;
      last_victim_slice_addr = victim_slice_addr;
      last_victim_idx = victim_idx;
    end
  endtask

  stage_record_t f4_now;

  task automatic model_step();
    // F1 samples
    if (f1_record.valid) begin
      f1_record.busy = model_busy(f1_record.set);
      f1_record.way_block = f1_way_block;
      f1_record.recall_block = f1_recall_block;
      f1_record.recall_match = 0;
      f1_record.drained = drain_active && drain_mask[group_of(f1_record.agent)] && f1_record.op == `BZ_SFOP_LOOKUP
                   && (f1_record.req_op == `BZ_OP_RD_SHARED || f1_record.req_op == `BZ_OP_RD_UNIQUE
                       || f1_record.req_op == `BZ_OP_UPGRADE);
      for (int r = RECALL_N - 1; r >= 0; r--) begin
        if (recall_entry_busy[r] && recall_entry_slice_addr[r] == f1_record.slice_addr) begin
          f1_record.recall_match = 1;
          f1_record.recall_idx = r;
        end
      end
      if (f1_valid !== 1'b1 || f1_hid != f1_record.hid[HID_W-1:0] || f1_set != f1_record.set[SET_BITS-1:0])
        fail("f1 outputs differ");
    end else if (f1_valid !== 1'b0) begin
      fail("f1_valid with no lookup in F1 of the model");
    end
    if (ecc_valid) begin
      if (trace) $display("  [%0d] error log set %0d way %0d double %0d", cycle, ecc_set, ecc_way,
                          ecc_double);
      ecc_pulses++;
      ecc_last_double = ecc_double;
      ecc_last_set = ecc_set;
      ecc_last_way = ecc_way;
    end
    // inj_done leaves a register, a cycle after the write that took the mask
    model_inj_last = model_inj_done;
    model_inj_done = 0;
    f3_check();
    f2_step();
    f3_step();
    if (inj_done !== model_inj_last)
      fail($sformatf("inj_done %0d, expected %0d", inj_done, model_inj_last));
    if (inj_done) inj_pulses++;
    // a scrub read that found the pending error fixes it like a lookup at F3
    if (ecc_valid && error_pending && ecc_set == error_set[SET_BITS-1:0]) scrub_fix();
    if (f2_record.valid && f2_record.ok && f2_record.hit) begin
      if (f2_record.keep && !no_hold_op(f2_record)) begin
        model_hold_valid[f2_record.hid] = 1;
        model_hold_set[f2_record.hid] = f2_record.set;
        model_hold_way[f2_record.hid] = f2_record.hit_way;
      end else model_hold_valid[f2_record.hid] = 0;
    end
    // a release outlasts the holds of its cycle
    if (release_valid) begin
      model_hold_valid[release_hid] = 0;
      release_at[release_hid] = cycle;
    end
    f4_step();
    // recall entries finish
    for (int r = 0; r < RECALL_N; r++) begin
      if (recall_entry_busy[r] && !(last_victim_valid && last_victim_idx == r)) begin
        if (recall_entry_timer[r] <= 0) recall_entry_busy[r] = 0;
        else recall_entry_timer[r]--;
      end
    end
    // tracker outcomes
    if (f2_record.valid) job_outcome(f2_record);
    // shift
    f4_now = f4_record;
    f4_record = f3_record;
    f3_record = f2_record;
    f2_record = f1_record;
    f1_record = empty_rec;
    f0_step();
    if (!init_done && lookup_ready) fail("lookup_ready before init_done");
  endtask

  // F0: the lookup taken in this cycle reads its bank unless F4 writes it, and then waits in the
  // hold. The slot goes to a forced background read, the hold, a new lookup, in that order. The
  // background slot (force bit, set) is the walk block's and is taken here as given.
  bit   f0_hold_v = 0;
  stage_record_t f0_hold;
  int   f0_hold_since;
  bit   model_ready = 0;
  bit   f0_fresh = 1;
  int   held_cycles = 0;
  int   ready_low_cycles = 0;
  int   hold_max = 0;
  int   hold_forced = 0;
  int   hold_forced_own = 0;
  int   init_rise_cycle = -1;
  int   first_take_cycle = -1;

  function automatic int bank_of(int set);
    return set & ((1 << BANK_BITS) - 1);
  endfunction

  task automatic f0_step();
    bit lookup_wr = f4_now.valid && (f4_now.err || (f4_now.ok && f4_now.write));
    bit f4_wr;
    int f4_set;
    bit force_now = dut.u_walk.force_reg;
    bit background_conflict;
    bit hold_read;
    bit take = lookup_valid && lookup_ready;
    bit conflict;
    stage_record_t n = empty_rec;
    // a background access in F4 writes only to correct an error, and is not in the model pipeline
    if (f4_now.valid && dut.f4_wr_reg !== lookup_wr) fail("F4 write differs from the model");
    f4_wr = f4_now.valid ? lookup_wr : dut.f4_wr_reg;
    f4_set = f4_now.valid ? f4_now.set : int'(dut.f4_set_reg);
    background_conflict = f4_wr && bank_of(f4_set) == bank_of(int'(dut.u_walk.background_set));
    // the model is cleared a cycle ahead of the reset it stands for
    if (init_done && !f0_fresh && lookup_ready !== model_ready)
      fail($sformatf("lookup_ready %0d, model %0d", lookup_ready, model_ready));
    if (lookup_held !== f0_hold_v) fail($sformatf("lookup_held %0d, model %0d", lookup_held, f0_hold_v));
    if (init_done && !lookup_ready) ready_low_cycles++;
    if (init_done && init_rise_cycle < 0) init_rise_cycle = cycle;
    if (take && first_take_cycle < 0) first_take_cycle = cycle;
    if (f0_hold_v) held_cycles++;
    hold_read = f0_hold_v && !(f4_wr && bank_of(f0_hold.set) == bank_of(f4_set))
                && (!force_now || background_conflict);
    if (f0_hold_v && force_now) begin
      hold_forced++;
      if (background_conflict) hold_forced_own++;
    end
    if (take) begin
      n.valid = 1;
      n.hid = drv_job.hid;
      n.slice_addr = drv_job.slice_addr;
      n.set = drv_job.slice_addr[SET_BITS-1:0];
      n.tag = drv_job.slice_addr[SLICE_ADDR_W-1:SET_BITS];
      n.op = drv_job.op;
      n.req_op = drv_job.req_op;
      n.agent = drv_job.agent;
      n.kind = drv_job.kind;
      n.waiter = drv_job.waiter;
      drv_busy = 0;
      issued++;
      if (q.size() > 0) next_issue = cycle + 1 + q[0].gap;
      else next_issue = cycle + 2;
    end
    conflict = take && f4_wr && bank_of(n.set) == bank_of(f4_set);
    if (hold_read) begin
      f1_record = f0_hold;
      if (cycle - f0_hold_since > hold_max) hold_max = cycle - f0_hold_since;
      f0_hold_v = 0;
    end else if (take && conflict) begin
      f0_hold = n;
      f0_hold_v = 1;
      f0_hold_since = cycle;
    end else if (take) begin
      f1_record = n;
    end
    model_ready = init_done && !f0_hold_v && !dut.u_walk.force_next;
    f0_fresh = 0;
  endtask

  task automatic job_outcome(stage_record_t a);
    job_t j = tracker_job[a.hid];
    if (a.ok) begin
      completed++;
      if (a.keep && j.hold == REL_F3) tracker_release_at[a.hid] = cycle + 2;
      else if (a.keep && j.hold >= 0) tracker_release_at[a.hid] = cycle + 3 + j.hold;
      if (!a.keep) tracker_active[a.hid] = 0;
    end else if (auto_retry) begin
      j.waiter = (a.status != `BZ_SFST_RETRY);
      j.not_before = cycle + 1 + ($urandom % retry_max);
      j.gap = 1;
      tracker_job[a.hid] = j;
      q.push_back(j);
    end else begin
      tracker_active[a.hid] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (release_valid) tracker_active[release_hid] <= 1'b0;
  end

  // test control
  task automatic model_clear();
    for (int s = 0; s < set_count; s++) begin
      model_plru[s] = '0;
      model_touched[s] = 0;
      for (int w = 0; w < WAYS; w++) begin
        model_state[s][w] = ST_INV;
        model_tag[s][w] = '0;
        model_sharers[s][w] = '0;
      end
    end
    for (int t = 0; t < TRK_N; t++) begin
      model_hold_valid[t] = 0;
      tracker_active[t] = 0;
      tracker_release_at[t] = -1;
    end
    for (int r = 0; r < RECALL_N; r++) begin
      recall_entry_busy[r] = 0;
      recall_entry_slice_addr[r] = '0;
      recall_entry_timer[r] = 0;
    end
    f1_record = empty_rec;
    f2_record = empty_rec;
    f3_record = empty_rec;
    f4_record = empty_rec;
    x3_valid = 0;
    f0_hold_v = 0;
    model_ready = 0;
    f0_fresh = 1;
    init_rise_cycle = -1;
    first_take_cycle = -1;
    model_inj_done = 0;
    q.delete();
    drv_busy = 0;
    error_pending = 0;
    error_flip = -1;
    error_from = 0;
    inj_pulses = 0;
    ecc_pulses = 0;
    scrub_reads = 0;
    scrub_passes = 0;
    scrub_fixes = 0;
    drained_errs = 0;
    scrub_wrap_cycle = -10;
    scrub_wrap_reads = 0;
    scrub_min_gap = 1 << 30;
    scrub_max_gap = 0;
    scrub_enable = 0;
    scrub_interval = 0;
    drain_active = 0;
    drain_mask = '0;
    last_victim_valid = 0;
    f2_view_time = -10;
    auto_retry = 0;
    block_pct = 0;
    for (int i = 0; i < 8; i++) status_count[i] = 0;
  endtask

  int unsigned chk_base;
  int unsigned walk_chk_base;

  // +test=NAME runs that test alone and +skip=NAME,NAME leaves tests out. make test-sf leaves the
  // tests listed in dv/unit/known_issues.txt out of its main run and runs each of them alone.
  string only = "";
  bit skip_names[string];

  function automatic bit selected(string name);
    return (only == "" || only == name) && !skip_names.exists(name);
  endfunction

  task automatic start(string name);
    int n;
    test_errors = 0;
    // every test asks selected() with the name it starts under
    if (!selected(name)) fail($sformatf("test %s started although not selected", name));
    chk_base = dut.u_bz_sf_pipe_chk.fail_count;
    walk_chk_base = dut.u_walk.u_bz_sf_walk_chk.fail_count;
    model_clear();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    n = 0;
    while (!init_done) begin
      @(negedge clk);
      n++;
      if (lookup_ready && !init_done) fail("lookup_ready during the init walk");
      if (n > 1000) begin
        fail("init walk never ends");
        break;
      end
    end
    if (n != 256) fail($sformatf("init walk took %0d cycles", n));
  endtask

  task automatic drain(int limit = 20000);
    int n = 0;
    while ((q.size() > 0 || drv_busy || f1_record.valid || f2_record.valid || f3_record.valid || f4_record.valid) && n < limit) begin
      @(negedge clk);
      n++;
    end
    repeat (6) @(negedge clk);
    if (n >= limit) fail("lookups never drained");
  endtask

  task automatic finish(string name);
    drain();
    check_ram();
    if (dut.u_bz_sf_pipe_chk.fail_count != chk_base)
      fail($sformatf("%0d assertion failures", dut.u_bz_sf_pipe_chk.fail_count - chk_base));
    if (dut.u_walk.u_bz_sf_walk_chk.fail_count != walk_chk_base)
      fail($sformatf("%0d walk assertion failures",
                     dut.u_walk.u_bz_sf_walk_chk.fail_count - walk_chk_base));
    if (test_errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", name, test_errors);
      failed++;
    end
  endtask

  function automatic void expect_eq(string what, int got, int want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endfunction

  // release every held way
  task automatic release_all();
    for (int t = 0; t < TRK_N; t++) begin
      if (model_hold_valid[t]) free_way(t);
    end
    repeat (TRK_N + 4) @(negedge clk);
  endtask

  // fill one set with 16 unique lines, agents a0.., holds released
  task automatic fill_set(int set, int tag0, int agent0);
    for (int w = 0; w < WAYS; w++) begin
      lookup(w, make_slice_addr(set, tag0 + w), `BZ_OP_RD_SHARED, agent0 + w, 2, 3);
    end
    drain();
    release_all();
  endtask

  // tests
  task automatic test_init();
    if (!selected("init")) return;
    start("init");
    // a lookup held during the walk is taken only afterwards
    lookup(0, make_slice_addr(5, 7), `BZ_OP_RD_SHARED, 1, 0);
    drain();
    expect_eq("status", tracker_status[0], `BZ_SFST_OK);
    expect_eq("act", tracker_action[0], `BZ_ACT_RD);
    finish("init");
  endtask

  task automatic test_hit_miss();
    logic [SLICE_ADDR_W-1:0] l = make_slice_addr(33, 1234);
    if (!selected("hit_miss_alloc")) return;
    start("hit_miss_alloc");
    lookup(0, l, `BZ_OP_RD_SHARED, 1, 0, 8);
    drain();
    expect_eq("miss act", tracker_action[0], `BZ_ACT_RD);
    expect_eq("miss alloc", tracker_alloc[0], 1);
    lookup(1, l, `BZ_OP_RD_ONCE, 2, 0, 8);
    drain();
    expect_eq("hit act", tracker_action[1], `BZ_ACT_FWD);
    lookup(2, make_slice_addr(33, 99), `BZ_OP_RD_ONCE, 3, 0, 8);
    drain();
    expect_eq("miss without allocation", tracker_alloc[2], 0);
    lookup(3, l, `BZ_OP_WRITEBACK, 1, 0, 8);
    drain();
    expect_eq("write-back act", tracker_action[3], `BZ_ACT_SEND_DATA);
    lookup(4, l, `BZ_OP_RD_SHARED, 5, 0, 8);
    drain();
    expect_eq("miss after write-back", tracker_action[4], `BZ_ACT_RD);
    finish("hit_miss_alloc");
  endtask

  task automatic test_pointer_coarse();
    logic [SLICE_ADDR_W-1:0] l = make_slice_addr(100, 77);
    if (!selected("pointer_coarse")) return;
    start("pointer_coarse");
    lookup(0, l, `BZ_OP_RD_SHARED, 1, 0, 8);
    drain();
    lookup(1, l, `BZ_OP_RD_SHARED, 9, 0, 8);
    drain();
    expect_eq("forward", tracker_action[1], `BZ_ACT_FWD);
    lookup(2, l, `BZ_OP_RD_SHARED, 9, 0, 8);
    drain();
    expect_eq("listed sharer", tracker_action[2], `BZ_ACT_RD);
    lookup(3, l, `BZ_OP_RD_SHARED, 20, 0, 8);
    drain();
    expect_eq("third sharer state", model_state[100][0], ST_COARSE);
    lookup(4, l, `BZ_OP_UPGRADE, 9, 0, 8);
    drain();
    expect_eq("upgrade on coarse", tracker_action[4], `BZ_ACT_INV_RD);
    lookup(5, l, `BZ_OP_RD_SHARED, 30, 0, 8);
    drain();
    lookup(6, l, `BZ_OP_UPGRADE, 30, 0, 8);
    drain();
    expect_eq("upgrade on pointers", tracker_action[6], `BZ_ACT_INV_COMP);
    finish("pointer_coarse");
  endtask

  task automatic test_removal();
    logic [SLICE_ADDR_W-1:0] l = make_slice_addr(200, 5);
    if (!selected("removal_precise")) return;
    start("removal_precise");
    lookup(0, l, `BZ_OP_RD_SHARED, 1, 0, 8);
    lookup(1, l, `BZ_OP_RD_SHARED, 2, 0, 8);
    drain();
    lookup(2, l, `BZ_OP_EVICT, 1, 0, 8);
    drain();
    expect_eq("pointer removed", model_state[200][0], ST_PTR);
    lookup(3, l, `BZ_OP_RD_SHARED, 7, 0, 8);
    lookup(4, l, `BZ_OP_RD_SHARED, 8, 0, 8);
    drain();
    expect_eq("coarse", model_state[200][0], ST_COARSE);
    lookup(5, l, `BZ_OP_EVICT, 7, 0, 8);
    lookup(6, l, 0, 8, 0, 8, `BZ_SFOP_REMOVE);
    drain();
    expect_eq("coarse kept", model_state[200][0], ST_COARSE);
    expect_eq("remove act", tracker_action[6], `BZ_ACT_NONE);
    lookup(7, make_slice_addr(201, 5), `BZ_OP_RD_UNIQUE, 3, 0, 8);
    drain();
    lookup(8, make_slice_addr(201, 5), 0, 4, 0, 8, `BZ_SFOP_REMOVE);
    drain();
    expect_eq("other agent not removed", model_state[201][0], ST_UNIQUE);
    lookup(9, make_slice_addr(201, 5), 0, 3, 0, 8, `BZ_SFOP_REMOVE);
    drain();
    expect_eq("owner removed", model_state[201][0], ST_INV);
    finish("removal_precise");
  endtask

  task automatic test_plru();
    int order[16] = '{0, 8, 4, 12, 2, 10, 6, 14, 1, 9, 5, 13, 3, 11, 7, 15};
    if (!selected("plru_order")) return;
    start("plru_order");
    for (int w = 0; w < WAYS; w++) begin
      lookup(w, make_slice_addr(300, 40 + w), `BZ_OP_RD_SHARED, w, 0, 8);
      drain();
      expect_eq($sformatf("way of allocation %0d", w), tracker_way[w], order[w]);
    end
    release_all();
    // touch ways 3 and 11, then the next victim follows the tree
    lookup(20, make_slice_addr(300, 40 + 3), `BZ_OP_RD_ONCE, 50, 0, 8);
    lookup(21, make_slice_addr(300, 40 + 11), `BZ_OP_RD_ONCE, 50, 0, 8);
    drain();
    lookup(22, make_slice_addr(300, 999), `BZ_OP_RD_SHARED, 50, 0, 8);
    drain();
    finish("plru_order");
  endtask

  task automatic test_victim_pref();
    if (!selected("victim_preference")) return;
    start("victim_preference");
    fill_set(400, 100, 0);
    // evict two lines: an invalid way comes first
    lookup(20, make_slice_addr(400, 103), `BZ_OP_EVICT, 3, 0, 8);
    drain();
    lookup(21, make_slice_addr(400, 500), `BZ_OP_RD_SHARED, 40, 0, 8);
    drain();
    expect_eq("invalid way taken", tracker_victim[21], 0);
    release_all();
    // make ways of agents 0..7 two-pointer; single holders come next
    for (int w = 0; w < 8; w++) begin
      if (w != 3) lookup(w, make_slice_addr(400, 100 + w), `BZ_OP_RD_SHARED, 60, 0, 4);
    end
    drain();
    release_all();
    lookup(22, make_slice_addr(400, 501), `BZ_OP_RD_SHARED, 41, 0, 8);
    drain();
    expect_eq("victim class single", tracker_victim[22] && tracker_victim_state[22] == ST_UNIQUE, 1);
    release_all();
    // all lines shared by two: any way
    for (int w = 0; w < WAYS; w++) begin
      if (model_state[400][w] == ST_UNIQUE) lookup(30 + w, make_slice_addr(400, int'(model_tag[400][w])),
                                               `BZ_OP_RD_SHARED, 62, 0, 4);
    end
    drain();
    release_all();
    lookup(23, make_slice_addr(400, 502), `BZ_OP_RD_SHARED, 42, 0, 8);
    drain();
    expect_eq("victim class any", tracker_victim[23] && tracker_victim_state[23] == ST_PTR, 1);
    finish("victim_preference");
  endtask

  // two misses at a given spacing in a set with one invalid way
  task automatic test_spacing();
    if (!selected("same_set_spacing")) return;
    start("same_set_spacing");
    for (int d = 1; d <= 4; d++) begin
      int set = 500 + d;
      fill_set(set, 10, 0);
      lookup(20, make_slice_addr(set, 15), `BZ_OP_EVICT, 5, 0, 8);
      drain();
      repeat (40) @(negedge clk);
      lookup(21, make_slice_addr(set, 700), `BZ_OP_RD_SHARED, 40, 0, 4);
      lookup(22, make_slice_addr(set, 701), `BZ_OP_RD_UNIQUE, 41, 0, d);
      lookup(23, make_slice_addr(set, 10), `BZ_OP_RD_ONCE, 42, 0, 1);
      drain();
      expect_eq($sformatf("spacing %0d first", d), tracker_status[21], `BZ_SFST_OK);
      if (tracker_status[22] == `BZ_SFST_OK && tracker_way[21] == tracker_way[22]) fail("two misses in one way");
      release_all();
      repeat (40) @(negedge clk);
      lookup(24, make_slice_addr(set, 700), `BZ_OP_RD_ONCE, 50, 0, 8);
      lookup(25, make_slice_addr(set, 701), `BZ_OP_RD_ONCE, 50, 0, 8);
      drain();
      expect_eq($sformatf("spacing %0d first line kept", d), tracker_action[24], `BZ_ACT_FWD);
      if (tracker_status[22] == `BZ_SFST_OK) expect_eq($sformatf("spacing %0d second line kept", d),
                                                   tracker_action[25], `BZ_ACT_FWD);
      release_all();
    end
    finish("same_set_spacing");
  endtask

  // a lookup of the line that an older miss makes its victim
  task automatic test_recall_line();
    if (!selected("victim_line_lookup")) return;
    start("victim_line_lookup");
    for (int d = 1; d <= 5; d++) begin
      int set = 600 + d;
      int v;
      fill_set(set, 10, 0);
      repeat (40) @(negedge clk);
      v = plru_pick(model_plru[set], 16'hffff);
      lookup(20, make_slice_addr(set, 900), `BZ_OP_RD_SHARED, 40, 0, 4);
      lookup(21, make_slice_addr(set, int'(model_tag[set][v])), `BZ_OP_RD_SHARED, 41, 0, d);
      drain();
      if (d == 1) expect_eq("spacing 1 excludes the hit way", tracker_status[21], `BZ_SFST_OK);
      else begin
        expect_eq($sformatf("spacing %0d status", d), tracker_status[21], `BZ_SFST_WAIT_RECALL_LINE);
      end
      release_all();
      repeat (40) @(negedge clk);
    end
    finish("victim_line_lookup");
  endtask

  task automatic test_wait_way();
    if (!selected("wait_way_all_busy")) return;
    start("wait_way_all_busy");
    for (int w = 0; w < WAYS; w++) lookup(w, make_slice_addr(700, 10 + w), `BZ_OP_RD_SHARED, w, -1, 2);
    drain();
    lookup(20, make_slice_addr(700, 99), `BZ_OP_RD_SHARED, 30, 0, 4);
    drain();
    expect_eq("all busy", tracker_status[20], `BZ_SFST_WAIT_WAY);
    free_way(5);
    repeat (4) @(negedge clk);
    lookup(20, make_slice_addr(700, 99), `BZ_OP_RD_SHARED, 30, 0, 4);
    drain();
    expect_eq("after a release", tracker_status[20], `BZ_SFST_OK);
    release_all();
    finish("wait_way_all_busy");
  endtask

  task automatic test_can_alloc();
    if (!selected("can_allocate_younger_hit")) return;
    start("can_allocate_younger_hit");
    for (int w = 0; w < WAYS; w++) lookup(w, make_slice_addr(800, 10 + w), `BZ_OP_RD_SHARED, w, -1, 2);
    drain();
    free_way(7);
    repeat (4) @(negedge clk);
    lookup(20, make_slice_addr(800, 99), `BZ_OP_RD_SHARED, 30, 0, 4);
    lookup(21, make_slice_addr(800, 17), `BZ_OP_RD_ONCE, 31, 0, 1);
    drain();
    expect_eq("miss with a younger hit", tracker_status[20], `BZ_SFST_WAIT_WAY);
    expect_eq("younger hit", tracker_status[21], `BZ_SFST_OK);
    free_way(21);
    repeat (4) @(negedge clk);
    lookup(20, make_slice_addr(800, 99), `BZ_OP_RD_SHARED, 30, 0, 4);
    drain();
    expect_eq("miss alone", tracker_status[20], `BZ_SFST_OK);
    release_all();
    finish("can_allocate_younger_hit");
  endtask

  task automatic test_ecc(bit dbl);
    string name = dbl ? "ecc_double" : "ecc_single";
    int set = 900;
    int w;
    if (!selected(name)) return;
    start(name);
    lookup(0, make_slice_addr(set, 44), `BZ_OP_RD_UNIQUE, 3, 0, 8);
    drain();
    w = model_find(set, TAG_W'(44));
    ram_flip(set, w * ENT_W + 7);
    if (dbl) ram_flip(set, w * ENT_W + 20);
    error_pending = 1;
    error_set = set;
    error_way = w;
    error_double = dbl;
    lookup(1, make_slice_addr(set, 44), `BZ_OP_RD_SHARED, 4, 0, 8);
    drain();
    expect_eq("status", tracker_status[1], `BZ_SFST_RETRY);
    expect_eq("log pulses", ecc_pulses, 1);
    expect_eq("log double", ecc_last_double, dbl);
    expect_eq("log set", ecc_last_set, set % SETS);
    expect_eq("log way", ecc_last_way, w);
    lookup(1, make_slice_addr(set, 44), `BZ_OP_RD_SHARED, 4, 0, 8);
    drain();
    expect_eq("replay", tracker_status[1], `BZ_SFST_OK);
    expect_eq("replay act", tracker_action[1], dbl ? `BZ_ACT_RD : `BZ_ACT_FWD);
    finish(name);
  endtask

  // injection armed as by the control block; lookups that take no entry leave it armed
  task automatic test_inject(bit dbl);
    string name = dbl ? "injection_double" : "injection_single";
    int set = 950;
    int w;
    if (!selected(name)) return;
    start(name);
    arm_inject(dbl ? 7'b0010010 : 7'b0000100);
    lookup(0, make_slice_addr(set, 3), `BZ_OP_RD_ONCE, 3, 0, 8);
    drain();
    expect_eq("pulses after a miss without entry", inj_pulses, 0);
    expect_eq("armed after a miss without entry", inj_valid, 1);
    lookup(1, make_slice_addr(set, 4), `BZ_OP_RD_SHARED, 4, 0, 8);
    drain();
    expect_eq("pulses after an allocation", inj_pulses, 1);
    expect_eq("armed after an allocation", inj_valid, 0);
    w = model_find(set, TAG_W'(4));
    lookup(2, make_slice_addr(set, 5), `BZ_OP_RD_SHARED, 5, 0, 8);
    drain();
    expect_eq("next lookup of the set", tracker_status[2], `BZ_SFST_RETRY);
    expect_eq("log pulses", ecc_pulses, 1);
    expect_eq("log double", ecc_last_double, dbl);
    expect_eq("log set", ecc_last_set, set % SETS);
    expect_eq("log way", ecc_last_way, w);
    lookup(2, make_slice_addr(set, 5), `BZ_OP_RD_SHARED, 5, 0, 8);
    lookup(3, make_slice_addr(set, 4), `BZ_OP_RD_SHARED, 6, 0, 8);
    drain();
    expect_eq("replay", tracker_status[2], `BZ_SFST_OK);
    expect_eq("injected line", tracker_action[3], dbl ? `BZ_ACT_RD : `BZ_ACT_FWD);
    expect_eq("pulses at the end", inj_pulses, 1);
    finish(name);
  endtask

  // a scrub correction is no injection target, the next lookup is
  task automatic test_inject_scrub();
    int set = 960;
    if (!selected("injection_not_scrub")) return;
    start("injection_not_scrub");
    ram_flip(set, 3 * ENT_W + 11);
    error_pending = 1;
    error_set = set;
    error_way = 3;
    error_double = 0;
    arm_inject(7'b0000001);
    scrub_enable = 1;
    while (scrub_passes == 0 && cycle < 20000) @(negedge clk);
    scrub_enable = 0;
    expect_eq("scrub pass", scrub_passes, 1);
    expect_eq("scrub log", ecc_pulses, 1);
    expect_eq("pending error fixed", error_pending, 0);
    expect_eq("pulses after scrub", inj_pulses, 0);
    expect_eq("armed after scrub", inj_valid, 1);
    lookup(0, make_slice_addr(set, 8), `BZ_OP_RD_UNIQUE, 8, 0, 8);
    drain();
    expect_eq("pulses after lookup", inj_pulses, 1);
    lookup(1, make_slice_addr(set, 8), `BZ_OP_RD_SHARED, 9, 0, 8);
    drain();
    expect_eq("error seen", tracker_status[1], `BZ_SFST_RETRY);
    expect_eq("log pulses", ecc_pulses, 2);
    finish("injection_not_scrub");
  endtask

  // a scrub finds an error planted in the ram, corrects or clears it and logs it
  task automatic test_scrub_fix(bit dbl);
    string name = dbl ? "scrub_double" : "scrub_single";
    int set = 1200;
    int w;
    if (!selected(name)) return;
    start(name);
    lookup(0, make_slice_addr(set, 44), `BZ_OP_RD_UNIQUE, 3, 0, 8);
    lookup(1, make_slice_addr(set, 45), `BZ_OP_RD_UNIQUE, 7, 0, 8);
    drain();
    w = model_find(set, TAG_W'(44));
    ram_flip(set, w * ENT_W + 7);
    if (dbl) ram_flip(set, w * ENT_W + 20);
    error_pending = 1;
    error_set = set;
    error_way = w;
    error_double = dbl;
    scrub_interval = 0;
    scrub_enable = 1;
    while (scrub_passes == 0 && cycle < 30000) @(negedge clk);
    scrub_enable = 0;
    repeat (8) @(negedge clk);
    expect_eq("log pulses", ecc_pulses, 1);
    expect_eq("log double", ecc_last_double, dbl);
    expect_eq("log set", ecc_last_set, set % SETS);
    expect_eq("log way", ecc_last_way, w);
    expect_eq("fixed", error_pending, 0);
    lookup(2, make_slice_addr(set, 44), `BZ_OP_RD_SHARED, 4, 0, 8);
    lookup(3, make_slice_addr(set, 45), `BZ_OP_RD_SHARED, 4, 0, 8);
    drain();
    expect_eq("line after scrub", tracker_action[2], dbl ? `BZ_ACT_RD : `BZ_ACT_FWD);
    expect_eq("other line", tracker_action[3], `BZ_ACT_FWD);
    finish(name);
  endtask

  // enabled during the init walk, one read per interval, one pass pulse per SETS reads
  task automatic test_scrub_pass();
    int iv = 1;
    int reads0;
    int set0;
    if (!selected("scrub_pass")) return;
    start("scrub_pass");
    scrub_interval = iv;
    scrub_enable = 1;
    while (scrub_passes == 0 && cycle < 40000) @(negedge clk);
    expect_eq("reads in the first pass", scrub_wrap_reads, SETS);
    expect_eq("smallest spacing", scrub_min_gap, iv + 1);
    expect_eq("largest spacing", scrub_max_gap, iv + 1);
    // a longer interval
    scrub_interval = 5;
    repeat (2 * (iv + 1)) @(negedge clk);
    scrub_min_gap = 1 << 30;
    scrub_max_gap = 0;
    reads0 = scrub_reads;
    repeat (300) @(negedge clk);
    expect_eq("spacing 5 smallest", scrub_min_gap, 6);
    expect_eq("spacing 5 largest", scrub_max_gap, 6);
    expect_eq("reads at spacing 5", scrub_reads - reads0, 50);
    // disabled: the set stays
    scrub_enable = 0;
    repeat (8) @(negedge clk);
    set0 = scrub_set;
    reads0 = scrub_reads;
    repeat (100) @(negedge clk);
    expect_eq("reads while disabled", scrub_reads - reads0, 0);
    expect_eq("set while disabled", scrub_set, set0);
    expect_eq("passes", scrub_passes, 1);
    expect_eq("log pulses", ecc_pulses, 0);
    finish("scrub_pass");
  endtask

  // copy requests of drained agents fail, write-backs and evicts are served
  task automatic test_drain();
    logic [SLICE_ADDR_W-1:0] l1 = make_slice_addr(1300, 5);
    logic [SLICE_ADDR_W-1:0] l2 = make_slice_addr(1301, 6);
    if (!selected("drain_copy_error")) return;
    start("drain_copy_error");
    lookup(0, l1, `BZ_OP_RD_UNIQUE, 9, 0, 8);
    lookup(1, l2, `BZ_OP_RD_UNIQUE, 20, 0, 8);
    drain();
    @(negedge clk);
    drain_mask = 16'h0004;
    drain_active = 1;
    lookup(2, l2, `BZ_OP_RD_SHARED, 10, 0, 8);
    lookup(3, make_slice_addr(1302, 7), `BZ_OP_RD_UNIQUE, 8, 0, 8);
    lookup(4, l2, `BZ_OP_UPGRADE, 11, 0, 8);
    lookup(5, l1, `BZ_OP_RD_SHARED, 20, 0, 8);
    drain();
    expect_eq("read shared", tracker_action[2], `BZ_ACT_ERR);
    expect_eq("read unique", tracker_action[3], `BZ_ACT_ERR);
    expect_eq("read unique alloc", tracker_alloc[3], 0);
    expect_eq("upgrade", tracker_action[4], `BZ_ACT_ERR);
    expect_eq("unmasked agent", tracker_action[5], `BZ_ACT_FWD);
    lookup(6, l1, `BZ_OP_WRITEBACK, 9, 0, 8);
    lookup(7, l2, `BZ_OP_RD_ONCE, 10, 0, 8);
    lookup(8, l1, `BZ_OP_EVICT, 20, 0, 8);
    drain();
    expect_eq("write-back", tracker_action[6], `BZ_ACT_COMP);
    expect_eq("read once", tracker_action[7], `BZ_ACT_FWD);
    expect_eq("evict", tracker_action[8], `BZ_ACT_COMP);
    expect_eq("line removed", model_find(1300, TAG_W'(5)), -1);
    expect_eq("untouched line", model_state[1301][model_find(1301, TAG_W'(6))], ST_UNIQUE);
    @(negedge clk);
    drain_active = 0;
    lookup(9, l2, `BZ_OP_RD_SHARED, 10, 0, 8);
    drain();
    expect_eq("after the drain", tracker_action[9], `BZ_ACT_FWD);
    finish("drain_copy_error");
  endtask

  // drain lookups: pointer, coarse and unique entries, and entries naming no masked agent
  task automatic test_drain_decide();
    logic [SLICE_ADDR_W-1:0] lu = make_slice_addr(1400, 1);
    logic [SLICE_ADDR_W-1:0] lp1 = make_slice_addr(1401, 2);
    logic [SLICE_ADDR_W-1:0] lp2 = make_slice_addr(1402, 3);
    logic [SLICE_ADDR_W-1:0] lpb = make_slice_addr(1403, 4);
    logic [SLICE_ADDR_W-1:0] lc = make_slice_addr(1404, 5);
    logic [SLICE_ADDR_W-1:0] lcm = make_slice_addr(1405, 6);
    logic [SLICE_ADDR_W-1:0] ln = make_slice_addr(1406, 7);
    logic [SLICE_ADDR_W-1:0] lmiss = make_slice_addr(1407, 8);
    if (!selected("drain_decide")) return;
    start("drain_decide");
    // agents 8 to 11 are cluster 2, the drained one
    lookup(0, lu, `BZ_OP_RD_UNIQUE, 9, 0, 4);
    lookup(1, lp1, `BZ_OP_RD_SHARED, 9, 0, 4);
    lookup(2, lp1, `BZ_OP_RD_SHARED, 20, 0, 4);
    lookup(3, lp2, `BZ_OP_RD_SHARED, 20, 0, 4);
    lookup(4, lp2, `BZ_OP_RD_SHARED, 10, 0, 4);
    lookup(5, lpb, `BZ_OP_RD_SHARED, 8, 0, 4);
    lookup(6, lpb, `BZ_OP_RD_SHARED, 11, 0, 4);
    lookup(7, lc, `BZ_OP_RD_SHARED, 8, 0, 4);
    lookup(8, lc, `BZ_OP_RD_SHARED, 20, 0, 4);
    lookup(9, lc, `BZ_OP_RD_SHARED, 40, 0, 4);
    lookup(10, lcm, `BZ_OP_RD_SHARED, 8, 0, 4);
    lookup(11, lcm, `BZ_OP_RD_SHARED, 9, 0, 4);
    lookup(12, lcm, `BZ_OP_RD_SHARED, 10, 0, 4);
    lookup(13, ln, `BZ_OP_RD_SHARED, 20, 0, 4);
    lookup(14, ln, `BZ_OP_RD_SHARED, 21, 0, 4);
    drain();
    release_all();
    expect_eq("coarse entry", model_state[1404][model_find(1404, TAG_W'(5))], ST_COARSE);
    @(negedge clk);
    drain_mask = 16'h0004;
    drain_active = 1;
    lookup(20, lu, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(21, lp1, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(22, lp2, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(23, lpb, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(24, lc, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(25, lcm, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(26, ln, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    lookup(27, lmiss, `BZ_OP_DRAIN, 0, 0, 4, `BZ_SFOP_LOOKUP, `BZ_KIND_DRAIN);
    drain();
    release_all();
    // the model compares every field at F2, these name the expected outcome once more
    expect_eq("unique act", tracker_action[20], `BZ_ACT_DRAIN);
    expect_eq("unique removed", model_find(1400, TAG_W'(1)), -1);
    expect_eq("first pointer act", tracker_action[21], `BZ_ACT_DRAIN);
    expect_eq("first pointer left", model_sharers[1401][model_find(1401, TAG_W'(2))][5:0], 20);
    expect_eq("second pointer act", tracker_action[22], `BZ_ACT_DRAIN);
    expect_eq("second pointer left", model_sharers[1402][model_find(1402, TAG_W'(3))][12:0], 20);
    expect_eq("both pointers act", tracker_action[23], `BZ_ACT_DRAIN);
    expect_eq("both pointers removed", model_find(1403, TAG_W'(4)), -1);
    expect_eq("coarse act", tracker_action[24], `BZ_ACT_DRAIN);
    expect_eq("coarse left", model_sharers[1404][model_find(1404, TAG_W'(5))][15:0], 16'h0420);
    expect_eq("coarse of the mask only", tracker_action[25], `BZ_ACT_DRAIN);
    expect_eq("coarse removed", model_find(1405, TAG_W'(6)), -1);
    expect_eq("no masked agent", tracker_action[26], `BZ_ACT_NONE);
    expect_eq("miss", tracker_action[27], `BZ_ACT_NONE);
    expect_eq("miss without allocation", tracker_alloc[27], 0);
    expect_eq("miss left invalid", model_find(1407, TAG_W'(8)), -1);
    @(negedge clk);
    drain_active = 0;
    finish("drain_decide");
  endtask

  // drain walk: hits collected at the port, compared with the model's masked entries
  logic [SLICE_ADDR_W-1:0] wk_hits[$];
  int wk_ready_pct = 100;
  int wk_reads;
  int wk_last;
  int wk_max_gap;
  bit wk_watch;

  always @(negedge clk) walk_hit_ready = ($urandom % 100) < wk_ready_pct;

  // walk reads are seen entering F1, which the ports do not show
  always @(posedge clk) begin
    if (walk_hit_valid && walk_hit_ready) wk_hits.push_back(walk_hit_slice_addr);
    if (wk_watch && dut.f1_walk_reg) begin
      if (wk_reads > 0 && cycle - wk_last > wk_max_gap) wk_max_gap = cycle - wk_last;
      wk_reads++;
      wk_last = cycle;
    end
  end

  task automatic walk_run(int limit, output int cycles);
    int n = 0;
    wk_hits.delete();
    wk_reads = 0;
    wk_max_gap = 0;
    wk_watch = 1;
    @(negedge clk);
    walk_start = 1;
    @(negedge clk);
    walk_start = 0;
    while (!walk_end && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!walk_end) fail("walk never ended");
    wk_watch = 0;
    cycles = n;
  endtask

  function automatic void walk_compare();
    logic [SLICE_ADDR_W-1:0] want[$];
    for (int st = 0; st < set_count; st++) begin
      for (int w = 0; w < WAYS; w++) begin
        bit named = 0;
        logic [SHARERS_W-1:0] sh = model_sharers[st][w];
        case (model_state[st][w])
          ST_UNIQUE: named = drain_mask[group_of(sh[5:0])];
          ST_PTR: named = drain_mask[group_of(sh[5:0])] || (sh[12] && drain_mask[group_of(sh[11:6])]);
          ST_COARSE: named = (sh[15:0] & drain_mask) != 0;
          default: ;
        endcase
        if (named) want.push_back(make_slice_addr(st, int'(model_tag[st][w])));
      end
    end
    if (wk_hits.size() != want.size())
      fail($sformatf("walk found %0d entries, expected %0d", wk_hits.size(), want.size()));
    foreach (want[i]) begin
      int k[$] = wk_hits.find_first_index(x) with (x == want[i]);
      if (k.size() == 0) fail($sformatf("walk missed line %h", want[i]));
    end
  endfunction

  task automatic test_walk(int ready_pct);
    int cycles;
    string name = $sformatf("drain_walk_ready_%0d", ready_pct);
    if (!selected(name)) return;
    start(name);
    // masked holders in several sets, some sets with more than one, and unmasked ones;
    // hids stay below the layout tracker count
    for (int i = 0; i < 24; i++) begin
      int st = (i * 37) % SETS;
      lookup(0, make_slice_addr(st, 100 + i), `BZ_OP_RD_SHARED, (i % 3 == 0) ? 20 : 8 + (i % 4), 0, 3);
      lookup(1, make_slice_addr(st, 200 + i), `BZ_OP_RD_SHARED, 30 + (i % 8), 0, 3);
      drain();
      release_all();
    end
    for (int i = 0; i < 6; i++) begin
      int st = (i * 37) % SETS;
      lookup(0, make_slice_addr(st, 100 + i), `BZ_OP_RD_SHARED, 44, 0, 3);
      drain();
      lookup(1, make_slice_addr(st, 100 + i), `BZ_OP_RD_SHARED, 50, 0, 3);
      drain();
      release_all();
    end
    lookup(2, make_slice_addr(SETS - 1, 7), `BZ_OP_RD_UNIQUE, 9, 0, 3);
    drain();
    release_all();
    @(negedge clk);
    drain_mask = 16'h0004;
    wk_ready_pct = ready_pct;
    walk_run(8 * SETS + 2000, cycles);
    walk_compare();
    if (ready_pct == 100 && cycles > 20 * (SETS + 3 * wk_hits.size()) + 8)
      fail($sformatf("walk took %0d cycles", cycles));
    wk_ready_pct = 100;
    finish(name);
  endtask

  // a lookup offered in every cycle: the walk and the scrub still get a slot within the bound
  task automatic test_background_load(bit with_walk, bit with_scrub);
    int cycles;
    int bound = (with_walk && with_scrub) ? 40 : 20;
    string name = !with_walk ? "scrub_under_load"
                : with_scrub ? "walk_and_scrub_under_load" : "walk_under_load";
    if (!selected(name)) return;
    start(name);
    lookup(0, make_slice_addr(3, 9), `BZ_OP_RD_UNIQUE, 9, 0, 3);
    drain();
    release_all();
    @(negedge clk);
    drain_mask = 16'h0004;
    if (with_scrub) begin
      scrub_interval = 0;
      scrub_enable = 1;
    end
    // read-once misses allocate and write nothing, so no lookup waits for a bank
    for (int i = 0; i < 3000; i++) begin
      lookup(i % TRK_N, make_slice_addr(100 + (i % 50), 1000 + i), `BZ_OP_RD_ONCE, 30, -1, 0);
    end
    scrub_min_gap = 1 << 30;
    scrub_max_gap = 0;
    scrub_reads = 0;
    fork
      if (with_walk) walk_run(40000, cycles);
      else begin
        wk_reads = 0;
        wk_max_gap = 0;
        wait (0);
      end
      begin
        int n = 0;
        int busy = 0;
        while (q.size() > 0 && n < 40000) begin
          @(negedge clk);
          n++;
          busy += lookup_valid;
        end
        if (busy < n - 4) fail($sformatf("lookup offered in %0d of %0d cycles", busy, n));
        if (!with_walk && with_scrub && scrub_max_gap > bound)
          fail($sformatf("scrub read gap %0d cycles under load, bound %0d", scrub_max_gap, bound));
        if (!with_walk && scrub_reads < 100) fail($sformatf("only %0d scrub reads", scrub_reads));
        if (!with_walk) $display("  %s: scrub reads %0d in %0d cycles", name, scrub_reads, n);
        if (with_walk) wait (0);
      end
    join_any
    disable fork;
    if (wk_max_gap > bound) fail($sformatf("walk read gap %0d cycles, bound %0d", wk_max_gap, bound));
    if (with_scrub && scrub_max_gap > bound)
      fail($sformatf("scrub read gap %0d cycles, bound %0d", scrub_max_gap, bound));
    if (with_walk && wk_reads < 50) fail($sformatf("only %0d walk reads", wk_reads));
    if (with_walk && cycles > bound * (SETS + 3 * wk_hits.size()) + 8)
      fail($sformatf("walk took %0d cycles, bound %0d", cycles,
                     bound * (SETS + 3 * wk_hits.size()) + 8));
    if (with_walk) $display("  %s: walk of %0d sets took %0d cycles", name, SETS, cycles);
    $display("  %s: walk reads %0d, largest gaps walk %0d scrub %0d", name, wk_reads, wk_max_gap,
             with_scrub ? scrub_max_gap : 0);
    scrub_enable = 0;
    q.delete();
    finish(name);
  endtask

  // a miss with one candidate way and a younger hit of that way's line at spacing d:
  // at spacing 1 the miss counts the hit and waits, later the hit waits for the recall
  task automatic test_f0_hit();
    if (!selected("miss_with_younger_f0_hit")) return;
    start("miss_with_younger_f0_hit");
    for (int d = 1; d <= 4; d++) begin
      int set = 820 + d;
      for (int w = 0; w < WAYS; w++) lookup(w, make_slice_addr(set, 10 + w), `BZ_OP_RD_SHARED, w, -1, 2);
      drain();
      free_way(7);
      repeat (4) @(negedge clk);
      lookup(20, make_slice_addr(set, 99), `BZ_OP_RD_SHARED, 30, 0, 4);
      lookup(21, make_slice_addr(set, 17), `BZ_OP_RD_ONCE, 31, 0, d);
      drain();
      if (d == 1) begin
        expect_eq("spacing 1 miss", tracker_status[20], `BZ_SFST_WAIT_WAY);
        expect_eq("spacing 1 hit", tracker_status[21], `BZ_SFST_OK);
      end else begin
        expect_eq($sformatf("spacing %0d miss", d), tracker_status[20], `BZ_SFST_OK);
        expect_eq($sformatf("spacing %0d miss victim", d), tracker_victim[20], 1);
        expect_eq($sformatf("spacing %0d hit", d), tracker_status[21], `BZ_SFST_WAIT_RECALL_LINE);
      end
      release_all();
      repeat (40) @(negedge clk);
    end
    finish("miss_with_younger_f0_hit");
  endtask

  // a tracker that finishes while its lookup is in F3 holds nothing afterwards
  task automatic test_rel_f3();
    logic [SLICE_ADDR_W-1:0] l = make_slice_addr(900, 5);
    int unsigned f3_base = dut.u_bz_sf_pipe_chk.release_f3_count;
    if (!selected("release_in_f3")) return;
    start("release_in_f3");
    // removal after a forward, the entry keeps the requester
    lookup(0, l, `BZ_OP_RD_UNIQUE, 3, 0, 8);
    drain();
    lookup(1, l, `BZ_OP_RD_SHARED, 4, -1, 8);
    drain();
    expect_eq("forward", tracker_action[1], `BZ_ACT_FWD);
    lookup(1, l, 0, 3, REL_F3, 8, `BZ_SFOP_REMOVE);
    drain();
    expect_eq("removal", tracker_status[1], `BZ_SFST_OK);
    expect_eq("entry kept", model_state[900][0] != ST_INV, 1);
    expect_eq("hold after the removal", dut.u_hold.held_valid[1], 0);
    // an allocation finished in F3 leaves its way free for a victim
    lookup(2, make_slice_addr(901, 5), `BZ_OP_RD_SHARED, 7, REL_F3, 8);
    drain();
    expect_eq("allocation", tracker_alloc[2], 1);
    expect_eq("hold after the allocation", dut.u_hold.held_valid[2], 0);
    for (int w = 0; w < WAYS; w++) lookup(4 + w, make_slice_addr(901, 20 + w), `BZ_OP_RD_SHARED, w, -1, 2);
    drain();
    for (int w = 0; w < WAYS; w++)
      expect_eq($sformatf("status of fill %0d", w), tracker_status[4+w], `BZ_SFST_OK);
    expect_eq("victims", tracker_victim[4+WAYS-1], 1);
    expect_eq("releases in F3", int'(dut.u_bz_sf_pipe_chk.release_f3_count - f3_base), 2);
    release_all();
    finish("release_in_f3");
  endtask


  // A request that rewrites a way of a full set, then a miss of the set at spacings 1 to 4. Every
  // other way holds two pointers and is free, the rewritten way is left Invalid or with a single
  // holder. By the Replacement rules the miss takes the rewritten way whenever no transaction holds
  // it in the cycle of the choice (its release came in an earlier cycle, or it never held it), and
  // otherwise the pseudo-LRU pick among the other ways.
  localparam int RW_EVICT_INVALID = 0;
  localparam int RW_EVICT_POINTER = 1;
  localparam int RW_WRITEBACK = 2;
  localparam int RW_UPGRADE = 3;
  localparam int RW_DRAIN = 4;
  localparam int RW_REMOVE = 5;
  localparam int RW_REMOVE_OWNER = 6;

  task automatic rewrite_case(int kind, int hold, int d, int set, ref int freed, ref int held);
    int line = 5;
    int w;
    int expect_way;
    int expect_state;
    bit touches;
    bit never_held;
    logic [14:0] tree;
    string what = $sformatf("kind %0d hold %0d spacing %0d", kind, hold, d);
    // fifteen lines with two pointers, agents 0 to 31
    // the rewritten line: Unique of agent 40, or pointers {40, 41} ({40, 44} for the drain)
    for (int k = 0; k < WAYS; k++) begin
      if (k != line) lookup(k, make_slice_addr(set, 10 + k), `BZ_OP_RD_SHARED, k, 0, 2);
      else if (kind == RW_EVICT_INVALID || kind == RW_REMOVE_OWNER)
        lookup(k, make_slice_addr(set, 10 + k), `BZ_OP_RD_UNIQUE, 40, 0, 2);
      else lookup(k, make_slice_addr(set, 10 + k), `BZ_OP_RD_SHARED, 40, 0, 2);
    end
    drain();
    release_all();
    for (int k = 0; k < WAYS; k++) begin
      if (k != line) lookup(k, make_slice_addr(set, 10 + k), `BZ_OP_RD_SHARED, 16 + k, 0, 2);
      else if (!(kind == RW_EVICT_INVALID || kind == RW_REMOVE_OWNER))
        lookup(k, make_slice_addr(set, 10 + k), `BZ_OP_RD_SHARED, kind == RW_DRAIN ? 44 : 41, 0, 2);
    end
    drain();
    release_all();
    w = model_find(set, TAG_W'(10 + line));
    // a read of the line turns the tree away from its way
    lookup(22, make_slice_addr(set, 10 + line), `BZ_OP_RD_ONCE, 50, 0, 4);
    drain();
    release_all();
    if (kind == RW_REMOVE_OWNER) begin
      // the tracker of a forward holds the way and then removes the new owner
      lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_RD_UNIQUE, 41, -1, 4);
      drain();
      expect_eq({what, " forward held"}, int'(dut.u_hold.held_valid[20]), 1);
    end
    tree = model_plru[set];
    if (kind == RW_DRAIN) drain_mask = 16'h0800;
    case (kind)
      RW_EVICT_INVALID: lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_EVICT, 40, hold, 8);
      RW_EVICT_POINTER: lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_EVICT, 41, hold, 8);
      RW_WRITEBACK: lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_WRITEBACK, 41, hold, 8);
      RW_UPGRADE: lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_UPGRADE, 41, hold, 8);
      RW_DRAIN: lookup(20, make_slice_addr(set, 10 + line), `BZ_OP_DRAIN, 0, hold, 8, `BZ_SFOP_LOOKUP,
                       `BZ_KIND_DRAIN);
      RW_REMOVE: lookup(20, make_slice_addr(set, 10 + line), 0, 41, hold, 8, `BZ_SFOP_REMOVE);
      default: lookup(20, make_slice_addr(set, 10 + line), 0, 41, hold, 8, `BZ_SFOP_REMOVE);
    endcase
    lookup(21, make_slice_addr(set, 900), `BZ_OP_RD_SHARED, 52, 0, d);
    drain();
    drain_mask = '0;
    // expected entry of the rewritten way, from the sharer rules
    touches = !(kind == RW_REMOVE || kind == RW_REMOVE_OWNER);
    never_held = (kind == RW_EVICT_INVALID || kind == RW_EVICT_POINTER || kind == RW_WRITEBACK
                  || kind == RW_REMOVE_OWNER);
    expect_state = (kind == RW_EVICT_INVALID || kind == RW_REMOVE_OWNER) ? ST_INV
                 : (kind == RW_UPGRADE) ? ST_UNIQUE : ST_PTR;
    expect_eq({what, " rewrite status"}, dut_status[20], `BZ_SFST_OK);
    expect_eq({what, " miss status"}, dut_status[21], `BZ_SFST_OK);
    if (touches) tree = plru_touch(tree, w);
    if (never_held || release_at[20] < f3_at[21]) begin
      expect_way = w;
      freed++;
    end else begin
      logic [WAYS-1:0] others = '1;
      others[w] = 1'b0;
      expect_way = plru_pick(tree, others);
      held++;
    end
    expect_eq({what, " way of the miss"}, dut_way[21], expect_way);
    if (expect_way != w) begin
      logic [ROW_W-1:0] row = ram_row(set);
      logic [ENT_W-1:0] e = row[w*ENT_W+:ENT_W];
      expect_eq({what, " rewritten entry"}, int'(e[SHARERS_W+:2]), expect_state);
      if (expect_state == ST_PTR) expect_eq({what, " single pointer"}, int'(e[12]), 0);
    end
    release_all();
    repeat (40) @(negedge clk);
  endtask

  task automatic test_rewrite_victim();
    int holds[3] = '{REL_F3, 0, 1};
    int n = 0;
    if (!selected("victim_after_rewrite")) return;
    start("victim_after_rewrite");
    for (int kind = RW_EVICT_INVALID; kind <= RW_REMOVE_OWNER; kind++) begin
      int freed = 0;
      int held = 0;
      for (int h = 0; h < 3; h++) begin
        for (int d = 1; d <= 4; d++) begin
          rewrite_case(kind, holds[h], d, 1500 + n, freed, held);
          n++;
        end
      end
      if (trace) $display("  kind %0d: way free %0d times, held %0d times", kind, freed, held);
      // each kind must meet both outcomes where its way is held at all
      if (freed == 0) fail($sformatf("kind %0d: the rewritten way was never free at the choice", kind));
      if ((kind == RW_UPGRADE || kind == RW_DRAIN || kind == RW_REMOVE) && held == 0)
        fail($sformatf("kind %0d: the rewritten way was never held at the choice", kind));
    end
    finish("victim_after_rewrite");
  endtask

  // Sync and SyncCancel lookups decide like an Atomic: RecallRd, a snoop to every holder (the
  // requester included), the entry written Invalid, the tree touched on a hit, nothing on a miss
  task automatic test_sync_decide();
    int ops[3] = '{`BZ_OP_ATOMIC, `BZ_OP_SYNC, `BZ_OP_SYNC_CANCEL};
    // forms: Unique, SharedPtr with two pointers, SharedPtr with one, SharedCoarse, missing
    int snoops[5] = '{1, 2, 1, 12, 0};
    int got_action[3][5];
    int got_snoops[3][5];
    logic [ROW_W-1:0] got_row[3][5];
    if (!selected("sync_decide")) return;
    start("sync_decide");
    for (int o = 0; o < 3; o++) begin
      for (int f = 0; f < 5; f++) begin
        int set = 1700 + 8 * o + f;
        logic [SLICE_ADDR_W-1:0] l = make_slice_addr(set, 7);
        logic [14:0] tree;
        logic [ROW_W-1:0] row;
        int w = -1;
        // a neighbour line keeps the set from being empty
        lookup(0, make_slice_addr(set, 3), `BZ_OP_RD_SHARED, 30, 0, 4);
        case (f)
          0: lookup(1, l, `BZ_OP_RD_UNIQUE, 3, 0, 4);
          1: begin
            lookup(1, l, `BZ_OP_RD_SHARED, 3, 0, 4);
            lookup(2, l, `BZ_OP_RD_SHARED, 9, 0, 4);
          end
          2: begin
            lookup(1, l, `BZ_OP_RD_SHARED, 3, 0, 4);
            lookup(2, l, `BZ_OP_RD_SHARED, 9, 0, 4);
            lookup(3, l, `BZ_OP_EVICT, 9, 0, 4);
          end
          3: begin
            lookup(1, l, `BZ_OP_RD_SHARED, 3, 0, 4);
            lookup(2, l, `BZ_OP_RD_SHARED, 9, 0, 4);
            lookup(3, l, `BZ_OP_RD_SHARED, 20, 0, 4);
          end
          default: ;
        endcase
        drain();
        release_all();
        row = ram_row(set);
        tree = row[ROW_W-1-:15];
        for (int k = 0; k < WAYS; k++) begin
          logic [ENT_W-1:0] e = row[k*ENT_W+:ENT_W];
          if (e[SHARERS_W+:2] != ST_INV && e[SHARERS_W+2+:TAG_W] == TAG_W'(7)) w = k;
        end
        expect_eq($sformatf("form %0d line present", f), w >= 0, f != 4);
        // the requester, agent 3, is itself a holder of every present form
        lookup(10, l, ops[o], 3, 0, 4, `BZ_SFOP_LOOKUP,
               ops[o] == `BZ_OP_SYNC_CANCEL ? `BZ_KIND_DRAIN : `BZ_KIND_AGENT);
        drain();
        release_all();
        row = ram_row(set);
        got_action[o][f] = dut_action[10];
        got_snoops[o][f] = dut_snoops[10];
        got_row[o][f] = row;
        expect_eq($sformatf("op %0d form %0d status", ops[o], f), dut_status[10], `BZ_SFST_OK);
        expect_eq($sformatf("op %0d form %0d action", ops[o], f), dut_action[10], `BZ_ACT_RECALL_RD);
        expect_eq($sformatf("op %0d form %0d snoops", ops[o], f), dut_snoops[10], snoops[f]);
        expect_eq($sformatf("op %0d form %0d no allocation", ops[o], f), dut_alloc[10], 0);
        for (int k = 0; k < WAYS; k++) begin
          logic [ENT_W-1:0] e = row[k*ENT_W+:ENT_W];
          if (e[SHARERS_W+:2] != ST_INV && e[SHARERS_W+2+:TAG_W] == TAG_W'(7))
            fail($sformatf("op %0d form %0d: line still in way %0d", ops[o], f, k));
        end
        if (w >= 0) begin
          expect_eq($sformatf("op %0d form %0d entry", ops[o], f), int'(row[w*ENT_W+SHARERS_W+:2]), ST_INV);
          expect_eq($sformatf("op %0d form %0d tree", ops[o], f), int'(row[ROW_W-1-:15]), int'(plru_touch(tree, w)));
        end else expect_eq($sformatf("op %0d form %0d tree", ops[o], f), int'(row[ROW_W-1-:15]), int'(tree));
      end
    end
    // the same outcome and entry as the Atomic of each form
    for (int o = 1; o < 3; o++) begin
      for (int f = 0; f < 5; f++) begin
        expect_eq($sformatf("op %0d form %0d action as atomic", ops[o], f), got_action[o][f], got_action[0][f]);
        expect_eq($sformatf("op %0d form %0d snoops as atomic", ops[o], f), got_snoops[o][f], got_snoops[0][f]);
        if (got_row[o][f] != got_row[0][f]) fail($sformatf("op %0d form %0d row differs from the atomic's", ops[o], f));
      end
    end
    finish("sync_decide");
  endtask

  // a line's entry read back miscorrected: the injecting lookup writes the entry with the mask, and
  // the next lookup of the set finds the error, is sent back and is made again
  task automatic inject_line(int hid, logic [SLICE_ADDR_W-1:0] line, int req_op, int agent,
                             logic [`BZ_ECC_W-1:0] mask);
    arm_inject(mask);
    lookup(hid, line, req_op, agent, 0, 8);
    drain();
    expect_eq("injections", inj_pulses, 1);
    inj_pulses = 0;
  endtask

  task automatic lookup_after_error(int hid, logic [SLICE_ADDR_W-1:0] line, int req_op, int agent,
                                    int kind = `BZ_KIND_AGENT);
    int pulses = ecc_pulses;
    lookup(hid, line, req_op, agent, 0, 8, `BZ_SFOP_LOOKUP, kind);
    drain();
    expect_eq("lookup that finds the error", tracker_status[hid], `BZ_SFST_RETRY);
    expect_eq("error logs", ecc_pulses - pulses, 1);
    lookup(hid, line, req_op, agent, 0, 8, `BZ_SFOP_LOOKUP, kind);
    drain();
    expect_eq("lookup made again", tracker_status[hid], `BZ_SFST_OK);
  endtask

  task automatic checked_lookup(int hid, logic [SLICE_ADDR_W-1:0] line, int req_op, int agent,
                                int kind = `BZ_KIND_AGENT);
    lookup(hid, line, req_op, agent, 0, 8, `BZ_SFOP_LOOKUP, kind);
    drain();
    expect_eq("status", tracker_status[hid], `BZ_SFST_OK);
  endtask

  // ECC_INJ.MASK 0x0B flips c0, c1 and c3. The syndrome 11 with odd parity names d[6], bit 0 of the
  // second pointer, so SharedPtr {P, P + 1} reads back as {P, P}, and every count is one ack per
  // agent that the snoops reach.
  task automatic test_miscorrect_pointers();
    logic [SLICE_ADDR_W-1:0] line;
    if (!selected("miscorrect_same_pointers")) return;
    start("miscorrect_same_pointers");
    // ReadUnique from agent 40: SnpInv to agent 8 only
    line = make_slice_addr(700, 5);
    checked_lookup(0, line, `BZ_OP_RD_SHARED, 8);
    inject_line(1, line, `BZ_OP_RD_SHARED, 9, 7'h0B);
    lookup_after_error(2, line, `BZ_OP_RD_UNIQUE, 40);
    expect_eq("read unique act", dut_action[2], `BZ_ACT_INV_RD);
    expect_eq("read unique snoops", dut_snoops[2], 1);
    // ReadUnique from the agent both pointers name: no snoop
    line = make_slice_addr(701, 5);
    checked_lookup(3, line, `BZ_OP_RD_SHARED, 16);
    inject_line(4, line, `BZ_OP_RD_SHARED, 17, 7'h0B);
    lookup_after_error(5, line, `BZ_OP_RD_UNIQUE, 16);
    expect_eq("own read unique snoops", dut_snoops[5], 0);
    // Upgrade from that agent
    line = make_slice_addr(702, 5);
    checked_lookup(6, line, `BZ_OP_RD_SHARED, 20);
    inject_line(7, line, `BZ_OP_RD_SHARED, 21, 7'h0B);
    lookup_after_error(8, line, `BZ_OP_UPGRADE, 20);
    expect_eq("upgrade act", dut_action[8], `BZ_ACT_INV_COMP);
    expect_eq("upgrade snoops", dut_snoops[8], 0);
    // atomic: one recall snoop
    line = make_slice_addr(703, 5);
    checked_lookup(9, line, `BZ_OP_RD_SHARED, 24);
    inject_line(10, line, `BZ_OP_RD_SHARED, 25, 7'h0B);
    lookup_after_error(11, line, `BZ_OP_ATOMIC, 33);
    expect_eq("atomic snoops", dut_snoops[11], 1);
    // sync operation from the holder: one recall snoop, the requester included
    line = make_slice_addr(704, 5);
    checked_lookup(12, line, `BZ_OP_RD_SHARED, 28);
    inject_line(13, line, `BZ_OP_RD_SHARED, 29, 7'h0B);
    lookup_after_error(14, line, `BZ_OP_SYNC, 28);
    expect_eq("sync snoops", dut_snoops[14], 1);
    // I/O write: one invalidation
    line = make_slice_addr(705, 5);
    checked_lookup(15, line, `BZ_OP_RD_SHARED, 44);
    inject_line(16, line, `BZ_OP_RD_SHARED, 45, 7'h0B);
    lookup_after_error(17, line, `BZ_OP_IO_WRITE, 0, `BZ_KIND_IO);
    expect_eq("i/o write snoops", dut_snoops[17], 1);
    // drain request and sync cancel of the holder's cluster: one recall snoop each
    drain_mask = 16'h0008;
    line = make_slice_addr(706, 5);
    checked_lookup(18, line, `BZ_OP_RD_SHARED, 12);
    inject_line(19, line, `BZ_OP_RD_SHARED, 13, 7'h0B);
    lookup_after_error(20, line, `BZ_OP_DRAIN, 0, `BZ_KIND_DRAIN);
    expect_eq("drain act", dut_action[20], `BZ_ACT_DRAIN);
    expect_eq("drain snoops", dut_snoops[20], 1);
    line = make_slice_addr(707, 5);
    checked_lookup(21, line, `BZ_OP_RD_SHARED, 14);
    inject_line(22, line, `BZ_OP_RD_SHARED, 15, 7'h0B);
    lookup_after_error(23, line, `BZ_OP_SYNC_CANCEL, 14, `BZ_KIND_DRAIN);
    expect_eq("sync cancel snoops", dut_snoops[23], 1);
    drain_mask = '0;
    release_all();
    finish("miscorrect_same_pointers");
  endtask

  // ECC_INJ.MASK 0x16 flips c1, c2 and c4, whose syndrome 22 names d[16], the sharer bit that no
  // state uses. Unique, SharedPtr and SharedCoarse entries carry it until a lookup rewrites them.
  task automatic test_miscorrect_unused();
    logic [SLICE_ADDR_W-1:0] line;
    if (!selected("miscorrect_unused_bit")) return;
    start("miscorrect_unused_bit");
    // Unique 5: ReadOnce keeps the entry, ReadShared adds, ReadUnique snoops both
    line = make_slice_addr(720, 1);
    inject_line(0, line, `BZ_OP_RD_SHARED, 5, 7'h16);
    lookup_after_error(1, line, `BZ_OP_RD_ONCE, 9);
    expect_eq("read once act", dut_action[1], `BZ_ACT_FWD);
    checked_lookup(2, line, `BZ_OP_RD_SHARED, 6);
    checked_lookup(3, line, `BZ_OP_RD_UNIQUE, 7);
    expect_eq("unique entry, read unique snoops", dut_snoops[3], 2);
    // SharedPtr {5, 6}: a listed sharer keeps the entry
    line = make_slice_addr(721, 1);
    checked_lookup(4, line, `BZ_OP_RD_SHARED, 5);
    inject_line(5, line, `BZ_OP_RD_SHARED, 6, 7'h16);
    lookup_after_error(6, line, `BZ_OP_RD_SHARED, 5);
    checked_lookup(7, line, `BZ_OP_RD_UNIQUE, 7);
    expect_eq("pointer entry, read unique snoops", dut_snoops[7], 2);
    // SharedCoarse of groups 1 and 2
    line = make_slice_addr(722, 1);
    checked_lookup(8, line, `BZ_OP_RD_SHARED, 5);
    checked_lookup(9, line, `BZ_OP_RD_SHARED, 6);
    inject_line(10, line, `BZ_OP_RD_SHARED, 9, 7'h16);
    lookup_after_error(11, line, `BZ_OP_RD_ONCE, 40);
    checked_lookup(12, line, `BZ_OP_RD_SHARED, 4);
    checked_lookup(13, line, `BZ_OP_RD_UNIQUE, 7);
    expect_eq("coarse entry, read unique snoops", dut_snoops[13], 7);
    release_all();
    finish("miscorrect_unused_bit");
  endtask

  // ECC_INJ.MASK 0x19 flips c0, c3 and c4, whose syndrome 25 names d[19], bit 0 of the tag, so a
  // line with tag 5 reads back with tag 4. The line with tag 4 is held, so the corrected entry is
  // written Invalid, and a ReadShared of the line is served from its own entry.
  task automatic test_miscorrect_tag();
    logic [SLICE_ADDR_W-1:0] line = make_slice_addr(730, 4);
    if (!selected("miscorrect_tag_bit")) return;
    start("miscorrect_tag_bit");
    checked_lookup(0, line, `BZ_OP_RD_SHARED, 8);
    inject_line(1, make_slice_addr(730, 5), `BZ_OP_RD_SHARED, 8, 7'h19);
    lookup_after_error(2, make_slice_addr(730, 6), `BZ_OP_RD_ONCE, 3);
    checked_lookup(3, line, `BZ_OP_RD_SHARED, 9);
    expect_eq("read shared act", dut_action[3], `BZ_ACT_FWD);
    release_all();
    finish("miscorrect_tag_bit");
  endtask

  // valid entries of a tag in the ram row of a set, and the way of the last one
  function automatic int ram_entries(int set, logic [TAG_W-1:0] tag, output int way);
    logic [ROW_W-1:0] row = ram_row(set);
    int n = 0;
    way = -1;
    for (int w = 0; w < WAYS; w++) begin
      logic [ENT_W-1:0] e = row[w*ENT_W+:ENT_W];
      if (e[SHARERS_W+:2] != ST_INV && e[SHARERS_W+2+:TAG_W] == tag) begin
        n++;
        way = w;
      end
    end
    return n;
  endfunction

  // Line Y (tag 4) is Unique 8 and line X (tag 5) Unique 41 in one set, allocated in either order.
  // Agent 8's ReadUnique of X writes X's entry with ECC_INJ.MASK 0x19, which reads back as a second
  // entry of Y, Unique 8. The correction writes that entry Invalid, so Y keeps exactly its own entry
  // and X has none, and a later ReadShared of Y by agent 9 hits that one way and snoops agent 8.
  localparam int DUP_LOOKUP = 0;
  localparam int DUP_SCRUB = 1;
  localparam int DUP_WALK = 2;

  task automatic duplicate_case(int set, bit y_first, int path, int hid);
    logic [SLICE_ADDR_W-1:0] y = make_slice_addr(set, 4);
    logic [SLICE_ADDR_W-1:0] x = make_slice_addr(set, 5);
    int y_way;
    int x_way;
    int way;
    int cycles;
    string where = $sformatf("set %0d path %0d", set, path);
    if (y_first) begin
      checked_lookup(hid, y, `BZ_OP_RD_UNIQUE, 8);
      checked_lookup(hid + 1, x, `BZ_OP_RD_UNIQUE, 41);
    end else begin
      checked_lookup(hid + 1, x, `BZ_OP_RD_UNIQUE, 41);
      checked_lookup(hid, y, `BZ_OP_RD_UNIQUE, 8);
    end
    release_all();
    expect_eq({where, " entries of Y before"}, ram_entries(set, TAG_W'(4), y_way), 1);
    expect_eq({where, " entries of X before"}, ram_entries(set, TAG_W'(5), x_way), 1);
    inject_line(hid + 2, x, `BZ_OP_RD_UNIQUE, 8, 7'h19);
    release_all();
    case (path)
      DUP_LOOKUP: lookup_after_error(hid + 3, make_slice_addr(set, 6), `BZ_OP_RD_ONCE, 2);
      DUP_SCRUB: begin
        int limit = cycle + 4 * SETS;
        scrub_interval = 0;
        scrub_enable = 1;
        while (error_pending && cycle < limit) @(negedge clk);
        scrub_enable = 0;
        drain();
      end
      default: begin
        drain_mask = 16'h0404;
        walk_run(8 * SETS + 2000, cycles);
        walk_compare();
        drain_mask = '0;
        drain();
      end
    endcase
    expect_eq({where, " error found"}, error_pending, 0);
    expect_eq({where, " entries of Y after the correction"}, ram_entries(set, TAG_W'(4), way), 1);
    expect_eq({where, " way of Y after the correction"}, way, y_way);
    expect_eq({where, " entries of X after the correction"}, ram_entries(set, TAG_W'(5), way), 0);
    expect_eq({where, " corrected way state"}, int'(ram_row(set) >> (x_way * ENT_W + SHARERS_W)) & 3, ST_INV);
    checked_lookup(hid + 4, y, `BZ_OP_RD_SHARED, 9);
    expect_eq({where, " read shared of Y act"}, dut_action[hid+4], `BZ_ACT_FWD);
    expect_eq({where, " read shared of Y snoops"}, dut_snoops[hid+4], 1);
    expect_eq({where, " entries of Y after the read"}, ram_entries(set, TAG_W'(4), way), 1);
    expect_eq({where, " way of Y after the read"}, way, y_way);
    release_all();
  endtask

  // one test for each read that writes corrections back
  task automatic test_miscorrect_duplicate(int path);
    string name = path == DUP_LOOKUP ? "miscorrect_tag_duplicate_lookup"
                : path == DUP_SCRUB ? "miscorrect_tag_duplicate_scrub" : "miscorrect_tag_duplicate_walk";
    if (!selected(name)) return;
    start(name);
    duplicate_case(740, 1, path, 0);
    duplicate_case(741, 0, path, 5);
    finish(name);
  endtask

  // Eight lines of a set held in S, then lookups of n of them in consecutive cycles with an injection
  // armed. The fourth lookup reads the first one's row through the F4 bypass and finds the error
  // while the second one's write is in F4. The error is counted once and the row written back
  // corrected.
  task automatic test_ecc_behind_writes();
    if (!selected("ecc_behind_writes")) return;
    start("ecc_behind_writes");
    for (int n = 4; n <= 6; n++) begin
      int set = 800 + 17 * n;
      int pulses;
      for (int l = 0; l < 8; l++) lookup(l, make_slice_addr(set, 10 + l), `BZ_OP_RD_SHARED, 2 * l, 0, 3);
      drain();
      for (int l = 0; l < 8; l++) lookup(8 + l, make_slice_addr(set, 10 + l), `BZ_OP_RD_SHARED, 2 * l + 1, 0, 3);
      drain();
      release_all();
      pulses = ecc_pulses;
      arm_inject(7'b0000100);
      for (int i = 0; i < n; i++) begin
        lookup(20 + i, make_slice_addr(set, 10 + i), `BZ_OP_RD_SHARED, 40 + i, 0, (i == 0) ? 4 : 0);
      end
      drain();
      expect_eq("injections", inj_pulses, 1);
      inj_pulses = 0;
      for (int i = 0; i < n; i++) begin
        if (tracker_status[20 + i] == `BZ_SFST_RETRY)
          lookup(20 + i, make_slice_addr(set, 10 + i), `BZ_OP_RD_SHARED, 40 + i, 0, 8);
      end
      drain();
      for (int i = 0; i < n; i++) expect_eq($sformatf("lookup %0d of %0d", i, n), tracker_status[20 + i], `BZ_SFST_OK);
      expect_eq($sformatf("errors counted with %0d lookups", n), ecc_pulses - pulses, 1);
      release_all();
    end
    finish("ecc_behind_writes");
  endtask

  // A lookup offered in every cycle, and four allocating lookups of the scrub's bank taken in the
  // last four cycles of the starve count, whose writes meet the forced read: the scrub read then
  // waits 20 cycles, the longest wait the bound allows.
  task automatic test_background_wait();
    int rounds = 0;
    int round_cycle = -100;
    int n = 0;
    if (!selected("background_wait_twenty")) return;
    start("background_wait_twenty");
    scrub_interval = 0;
    scrub_enable = 1;
    for (int i = 0; i < 3000; i++) begin
      lookup(i % 56, make_slice_addr(100 + (i % 50), 1000 + i), `BZ_OP_RD_ONCE, 30, -1, 0);
    end
    repeat (4) @(negedge clk);
    scrub_reads = 0;
    scrub_min_gap = 1 << 30;
    scrub_max_gap = 0;
    while (q.size() > 0 && n < 3000 && !(rounds == 12 && cycle > round_cycle + 60)) begin
      @(negedge clk);
      n++;
      if (rounds < 12 && dut.u_walk.scrub_starve_reg == 11 && cycle > round_cycle + 30) begin
        int bank = int'(scrub_set) % (1 << BANK_BITS);
        for (int j = 3; j >= 0; j--) begin
          job_t w;
          w.hid = 56 + 4 * (rounds % 2) + j;
          w.slice_addr = make_slice_addr(bank + (1 << BANK_BITS) * (20 + 4 * rounds + j), 500 + j);
          w.op = `BZ_SFOP_LOOKUP;
          w.req_op = `BZ_OP_RD_SHARED;
          w.agent = 40 + j;
          w.kind = `BZ_KIND_AGENT;
          w.waiter = 0;
          w.hold = 0;
          w.not_before = cycle + 2;
          w.gap = 0;
          tracker_active[w.hid] = 1;
          tracker_job[w.hid] = w;
          tracker_status[w.hid] = -1;
          q.push_front(w);
        end
        rounds++;
        round_cycle = cycle;
      end
    end
    q.delete();
    scrub_enable = 0;
    expect_eq("rounds", rounds, 12);
    // with INTERVAL 0 a scrub read is due from the cycle after the one before it started
    if (scrub_max_gap - 1 > 20) fail($sformatf("scrub read waited %0d cycles, bound 20", scrub_max_gap - 1));
    expect_eq("longest scrub wait", scrub_max_gap - 1, 20);
    $display("  background_wait_twenty: %0d scrub reads, longest wait %0d cycles", scrub_reads, scrub_max_gap - 1);
    release_all();
    finish("background_wait_twenty");
  endtask

  // Scrub and drain walk both due with a lookup offered in every cycle. The Snoop filter section of the
  // interface lets a due background read wait 16 cycles for a slot no lookup is offered for, then take
  // the next slot whose bank is not being written, and when a scrub read and a walk read are both due
  // they take turns, so each starts within 40 cycles of becoming due. The reads are seen at the ports:
  // a scrub read starts in the cycle before scrub_set moves (SCRUB_STATUS.SET), and at INTERVAL 0 the
  // next one is due from the cycle after it starts. The mask names no agent that any entry holds, so
  // the walk finds nothing and is due from its start to its end, each walk read reads one set, and
  // walk_set (DRAIN_STATUS.WALK_SET) moves once per walk read. A walk read is due as soon as the
  // previous one has started, that is from the next cycle, as for the scrub, so the wait of either
  // read is the number of cycles between two moves of its set less one. The first walk read is not
  // measured, because no rule ties the first move of walk_set to the cycle of the walk's start.
  // After each scrub read the walk goes next. Allocating lookups, four at a time, are taken so that
  // their F4 writes meet the forced slots, at two sets of places in turn, BD_ROUNDS rounds each:
  // lookups of the walk's next bank from 14 cycles after the scrub read and of the scrub's next bank
  // from 35 cycles after it, then lookups of the walk's next bank only, from 10 cycles after it. Each
  // read waits 20 cycles in some round, or the test missed its case.
  localparam int BD_ROUNDS = 24;
  bit bd_watch = 0;
  int bd_scrub_start[$];
  int bd_walk_start[$];
  int bd_idle = 0;
  int bd_walk_ends = 0;
  logic [SET_BITS-1:0] bd_scrub_prev = '0;
  logic [SET_BITS-1:0] bd_walk_prev = '0;

  always @(posedge clk) begin
    if (bd_watch) begin
      if (scrub_set != bd_scrub_prev) bd_scrub_start.push_back(cycle - 1);
      if (walk_set != bd_walk_prev) bd_walk_start.push_back(cycle - 1);
      if (!lookup_valid) bd_idle++;
      if (walk_end) bd_walk_ends++;
      if (trace) begin
        if (!lookup_ready) $display("  [%0d] lookup_ready low", cycle);
        if (lookup_valid && lookup_ready && int'(lookup_hid) >= 56)
          $display("  [%0d] take hid %0d set %0d", cycle, lookup_hid, lookup_slice_addr[SET_BITS-1:0]);
      end
    end
    bd_scrub_prev = scrub_set;
    bd_walk_prev = walk_set;
  end

  // waits of the reads after the first, each from the cycle after the one before it started
  function automatic int bd_check(string what, int starts[$], output int over);
    int worst = -1;
    over = 0;
    for (int i = 1; i < starts.size(); i++) begin
      int wait_cycles = starts[i] - starts[i-1] - 1;
      if (wait_cycles > worst) worst = wait_cycles;
      if (wait_cycles > 40) over++;
      if (wait_cycles > 40)
        fail($sformatf("%s read started in cycle %0d, %0d cycles after it became due, bound 40", what,
                       starts[i], wait_cycles));
    end
    return worst;
  endfunction

  // four allocating ReadShared misses of bank b taken in cycles from .. from + 3
  task automatic bd_block(int b, int from, int hid0, ref int k);
    for (int j = 3; j >= 0; j--) begin
      job_t w;
      w.hid = hid0 + j;
      w.slice_addr = make_slice_addr(b + (1 << BANK_BITS) * (20 + (k + j) % 64), 2000 + k + j);
      w.op = `BZ_SFOP_LOOKUP;
      w.req_op = `BZ_OP_RD_SHARED;
      w.agent = 40 + j;
      w.kind = `BZ_KIND_AGENT;
      w.waiter = 0;
      w.hold = 0;
      w.not_before = from + 1;
      w.gap = 0;
      tracker_active[w.hid] = 1;
      tracker_job[w.hid] = w;
      tracker_status[w.hid] = -1;
      q.push_front(w);
    end
    k += 4;
  endtask

  task automatic test_both_due_wait();
    string name = "walk_and_scrub_wait_forty";
    int rounds = 0;
    int seen = 0;
    int k = 0;
    int i = 0;
    int n = 0;
    int last = 0;
    int scrub_worst;
    int walk_worst;
    int scrub_over;
    int walk_over;
    if (!selected(name)) return;
    start(name);
    // agents 60 to 63, which no lookup of this test names
    drain_mask = 16'h8000;
    wk_hits.delete();
    bd_scrub_start.delete();
    bd_walk_start.delete();
    bd_idle = 0;
    bd_walk_ends = 0;
    // read-once misses allocate and write nothing, so the load itself writes no bank
    repeat (2) begin
      while (q.size() < 24) begin
        lookup(i % 56, make_slice_addr(100 + (i % 50), 1000 + i), `BZ_OP_RD_ONCE, 30, -1, 0);
        i++;
      end
      @(negedge clk);
    end
    scrub_interval = 0;
    scrub_enable = 1;
    walk_start = 1;
    @(negedge clk);
    walk_start = 0;
    bd_watch = 1;
    while (n < 6000 && !(rounds == 2 * BD_ROUNDS && cycle > last + 60)) begin
      while (q.size() < 24) begin
        lookup(i % 56, make_slice_addr(100 + (i % 50), 1000 + i), `BZ_OP_RD_ONCE, 30, -1, 0);
        i++;
      end
      if (bd_scrub_start.size() > seen) begin
        int c = bd_scrub_start[$];
        seen = bd_scrub_start.size();
        if (trace) $display("  [%0d] scrub read started in cycle %0d, walk set %0d, scrub set %0d", cycle, c,
                            walk_set, scrub_set);
        if (rounds < BD_ROUNDS) begin
          bd_block(bank_of(int'(scrub_set)), c + 34, 60, k);
          bd_block(bank_of(int'(walk_set)), c + 13, 56, k);
          rounds++;
          last = cycle;
        end else if (rounds < 2 * BD_ROUNDS) begin
          bd_block(bank_of(int'(walk_set)), c + 9, 56, k);
          rounds++;
          last = cycle;
        end
      end
      @(negedge clk);
      n++;
    end
    bd_watch = 0;
    q.delete();
    scrub_enable = 0;
    expect_eq("rounds", rounds, 2 * BD_ROUNDS);
    if (bd_idle > 0) fail($sformatf("no lookup offered in %0d cycles", bd_idle));
    if (wk_hits.size() != 0) fail($sformatf("walk found %0d entries, expected none", wk_hits.size()));
    if (bd_walk_ends != 0) fail("walk ended under the load");
    if (bd_scrub_start.size() < 2 * BD_ROUNDS || bd_walk_start.size() < 2 * BD_ROUNDS)
      fail($sformatf("only %0d scrub and %0d walk reads", bd_scrub_start.size(), bd_walk_start.size()));
    scrub_worst = bd_check("scrub", bd_scrub_start, scrub_over);
    walk_worst = bd_check("walk", bd_walk_start, walk_over);
    if (scrub_worst < 20 || walk_worst < 20)
      fail($sformatf("longest waits scrub %0d walk %0d, so a read never waited 20 cycles", scrub_worst,
                     walk_worst));
    $display("  %s: %0d scrub reads, longest wait %0d cycles, %0d over 40", name, bd_scrub_start.size(),
             scrub_worst, scrub_over);
    $display("  %s: %0d walk reads, longest wait %0d cycles, %0d over 40", name, bd_walk_start.size(),
             walk_worst, walk_over);
    // the mask stays as it is until the walk, now unloaded, has ended
    n = 0;
    while (!walk_end && n < 8 * SETS) begin
      @(negedge clk);
      n++;
    end
    if (!walk_end) fail("walk never ended");
    drain_mask = '0;
    release_all();
    finish(name);
  endtask

  // one cycle of read-once lookups of 50 lines in one set, 16 of which the set holds
  task automatic hot_set_step(int set, ref int i);
    while (q.size() < 8) begin
      lookup(i % 56, make_slice_addr(set, 300 + i % 50), `BZ_OP_RD_ONCE, 20 + i % 40, 0, 0);
      i++;
    end
    @(negedge clk);
  endtask

  // The scrub enabled at INTERVAL 0 and disabled 20 to 40 cycles later, with a lookup offered in
  // nearly every cycle. In every other round the disable is put off until the first forced slot
  // whose bank is not written, so that the read the slot was forced for is no longer due in it.
  task automatic test_scrub_off_forced();
    string name = "scrub_off_in_forced_slot";
    int set = 37;
    int i = 0;
    int landed = 0;
    int stalled = 0;
    if (!selected(name)) return;
    start(name);
    fill_set(set, 300, 0);
    issued = 0;
    auto_retry = 1;
    scrub_interval = 0;
    for (int round = 0; round < 120; round++) begin
      int n = 0;
      int reads = scrub_reads;
      scrub_enable = 1;
      repeat (20 + $urandom % 21) begin
        hot_set_step(set, i);
        n++;
      end
      while (round % 2 == 1 && !(dut.u_walk.force_slot && !dut.background_conflict) && n < 80) begin
        hot_set_step(set, i);
        n++;
      end
      if (dut.u_walk.force_slot && !dut.background_conflict) landed++;
      // a read starts within 20 cycles and moves scrub_set in the cycle after
      if (n >= 23 && scrub_reads == reads) stalled++;
      scrub_enable = 0;
      repeat (1 + $urandom % 8) hot_set_step(set, i);
    end
    auto_retry = 0;
    if (stalled > 0) fail($sformatf("no scrub read in %0d enables of 23 cycles or more", stalled));
    if (landed < 60) fail($sformatf("only %0d disables in a forced slot whose bank is free", landed));
    $display("  %s: %0d scrub reads, %0d disables in a forced slot, %0d lookups", name, scrub_reads,
             landed, issued);
    drain();
    release_all();
    finish(name);
  endtask

  // F0 hold: counters of held and not-ready cycles and of holds that met a forced slot
  task automatic hold_count_clear();
    // lookup_ready rises a cycle after init_done
    @(negedge clk);
    held_cycles = 0;
    ready_low_cycles = 0;
    hold_max = 0;
    hold_forced = 0;
    hold_forced_own = 0;
  endtask

  // set s of bank b, with the bank bits at the bottom
  function automatic int bank_set(int b, int row);
    return (row << BANK_BITS) | b;
  endfunction

  // a lookup offered four cycles after a write of its bank waits one cycle in the hold
  task automatic test_hold_bank();
    if (!selected("hold_bank_write")) return;
    start("hold_bank_write");
    for (int same = 0; same < 2; same++) begin
      int sw = bank_set(5, 10 + same);
      int sb = same ? sw : bank_set(5, 40);
      hold_count_clear();
      lookup(0, make_slice_addr(sw, 100), `BZ_OP_RD_SHARED, 1, 0, 8);
      lookup(1, make_slice_addr(sb, 101), `BZ_OP_RD_SHARED, 2, 0, 4);
      drain();
      expect_eq("first status", tracker_status[0], `BZ_SFST_OK);
      expect_eq("held status", tracker_status[1], `BZ_SFST_OK);
      expect_eq("held cycles", held_cycles, 1);
      expect_eq("cycles with lookup_ready low", ready_low_cycles, 1);
      expect_eq("longest hold", hold_max, 1);
      if (same && tracker_way[0] == tracker_way[1]) fail("two misses in one way");
      release_all();
    end
    finish("hold_bank_write");
  endtask

  // same-set pairs taken d cycles apart, the younger held by a write of its bank at its take (the
  // gap of a job counts cycles between takes)
  task automatic test_hold_spacing();
    if (!selected("hold_same_set_spacing")) return;
    start("hold_same_set_spacing");
    for (int d = 1; d <= 4; d++) begin
      int set = bank_set(3, 20 + d);
      int other = bank_set(3, 60 + d);
      hold_count_clear();
      if (d < 4) begin
        lookup(10, make_slice_addr(other, 300 + d), `BZ_OP_RD_SHARED, 9, 0, 8);
        lookup(11, make_slice_addr(set, 400 + d), `BZ_OP_RD_SHARED, 10, 0, 4 - d);
      end else begin
        lookup(11, make_slice_addr(set, 400 + d), `BZ_OP_RD_SHARED, 10, 0, 8);
      end
      lookup(12, make_slice_addr(set, 500 + d), `BZ_OP_RD_UNIQUE, 11, 0, d);
      drain();
      expect_eq($sformatf("spacing %0d older", d), tracker_status[11], `BZ_SFST_OK);
      expect_eq($sformatf("spacing %0d younger", d), tracker_status[12], `BZ_SFST_OK);
      if (tracker_way[11] == tracker_way[12]) fail($sformatf("spacing %0d: two misses in one way", d));
      // at spacing 3 the older access writes the bank in the cycle after the first write
      expect_eq($sformatf("spacing %0d held cycles", d), held_cycles, d == 3 ? 2 : 1);
      release_all();
      // both lines are found again
      lookup(13, make_slice_addr(set, 400 + d), `BZ_OP_RD_ONCE, 20, 0, 8);
      lookup(14, make_slice_addr(set, 500 + d), `BZ_OP_RD_ONCE, 20, 0, 8);
      drain();
      expect_eq($sformatf("spacing %0d older kept", d), tracker_action[13], `BZ_ACT_FWD);
      expect_eq($sformatf("spacing %0d younger kept", d), tracker_action[14], `BZ_ACT_FWD);
      release_all();
    end
    finish("hold_same_set_spacing");
  endtask

  // writes of the bank in two and three cycles in a row keep the lookup held as long
  task automatic test_hold_repeat();
    if (!selected("hold_repeated_writes")) return;
    start("hold_repeated_writes");
    for (int n = 2; n <= 3; n++) begin
      hold_count_clear();
      for (int i = 0; i < n; i++)
        lookup(i, make_slice_addr(bank_set(7, 30 + 4 * n + i), 600 + i), `BZ_OP_RD_SHARED, i, 0, i == 0 ? 8 : 0);
      lookup(8, make_slice_addr(bank_set(7, 90 + n), 700), `BZ_OP_RD_SHARED, 8, 0, 5 - n);
      drain();
      for (int i = 0; i < n; i++) expect_eq($sformatf("write %0d", i), tracker_status[i], `BZ_SFST_OK);
      expect_eq($sformatf("%0d writes: held lookup", n), tracker_status[8], `BZ_SFST_OK);
      expect_eq($sformatf("%0d writes: held cycles", n), held_cycles, n);
      expect_eq($sformatf("%0d writes: longest hold", n), hold_max, n);
      expect_eq($sformatf("%0d writes: lookup_ready low", n), ready_low_cycles, n);
      release_all();
    end
    finish("hold_repeated_writes");
  endtask

  // a background read forced 16 cycles after it became due, with a lookup held in that cycle. The
  // lookups start in the cycle the read becomes due, so the force comes 16 cycles later. With
  // own_write the forced read meets a write of its own bank, and the held lookup reads instead.
  task automatic test_hold_forced(bit walk, bit own_write);
    string source = walk ? "walk" : "scrub";
    string suffix = own_write ? "_own_bank" : "";
    string name = {"hold_meets_forced_", source, suffix};
    int bg_bank;
    if (!selected(name)) return;
    start(name);
    hold_count_clear();
    bg_bank = walk ? 0 : bank_of(int'(scrub_set));
    @(negedge clk);
    for (int i = 0; i < 16; i++) begin
      int set = bank_set(bg_bank == 9 ? 10 : 9, 100 + i);
      int op = `BZ_OP_RD_ONCE;
      if (i == 11) set = bank_set(5, 50);
      if (i == 12 && own_write) set = bank_set(bg_bank, 51);
      if (i == 15) set = bank_set(5, 52);
      if (i == 11 || i == 15 || (i == 12 && own_write)) op = `BZ_OP_RD_SHARED;
      lookup(i, make_slice_addr(set, 800 + i), op, i, 0, 0);
      q[q.size()-1].not_before = cycle + 2;
      tracker_job[i].not_before = cycle + 2;
    end
    if (walk) walk_start = 1;
    @(negedge clk);
    walk_start = 0;
    if (!walk) begin
      scrub_interval = 0;
      scrub_enable = 1;
    end
    drain();
    scrub_enable = 0;
    for (int i = 0; i < 16; i++) expect_eq($sformatf("lookup %0d", i), tracker_status[i], `BZ_SFST_OK);
    expect_eq("holds meeting a forced slot", hold_forced, 1);
    expect_eq("forced reads meeting their own bank", hold_forced_own, own_write ? 1 : 0);
    expect_eq("held cycles", held_cycles, own_write ? 1 : 2);
    expect_eq("lookup_ready low", ready_low_cycles, 2);
    if (walk) begin
      int cycles;
      while (!walk_end && cycles < 40000) begin
        @(negedge clk);
        cycles++;
      end
    end
    release_all();
    finish(name);
  endtask

  // reset with a lookup in the hold, and with a lookup taken at the reset edge
  task automatic reset_now();
    int n = 0;
    rst_n = 1'b0;
    model_clear();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done && n < 1000) begin
      @(negedge clk);
      n++;
      if (lookup_held) fail("lookup held during the init walk");
    end
  endtask

  task automatic test_hold_reset();
    int n;
    if (!selected("hold_reset")) return;
    start("hold_reset");
    lookup(0, make_slice_addr(bank_set(2, 5), 900), `BZ_OP_RD_SHARED, 1, 0, 8);
    lookup(1, make_slice_addr(bank_set(2, 6), 901), `BZ_OP_RD_SHARED, 2, 0, 4);
    n = 0;
    while (!lookup_held && n < 100) begin
      @(negedge clk);
      n++;
    end
    if (!lookup_held) fail("no lookup reached the hold");
    reset_now();
    lookup(2, make_slice_addr(bank_set(2, 6), 901), `BZ_OP_RD_SHARED, 2, 0, 1);
    drain();
    expect_eq("lookup after a reset with the hold full", tracker_status[2], `BZ_SFST_OK);
    expect_eq("line taken after that reset", tracker_action[2], `BZ_ACT_RD);
    // a lookup taken at the reset edge leaves nothing in F1 or the hold
    lookup(3, make_slice_addr(bank_set(4, 7), 902), `BZ_OP_RD_SHARED, 3, 0, 1);
    n = 0;
    while (!(lookup_valid && lookup_ready) && n < 100) begin
      @(negedge clk);
      n++;
    end
    if (!(lookup_valid && lookup_ready)) fail("no lookup taken before the reset");
    reset_now();
    lookup(4, make_slice_addr(bank_set(4, 7), 902), `BZ_OP_RD_SHARED, 4, 0, 1);
    drain();
    expect_eq("lookup after a reset at a take", tracker_status[4], `BZ_SFST_OK);
    expect_eq("line of the lost take is not in the filter", tracker_action[4], `BZ_ACT_RD);
    release_all();
    finish("hold_reset");
  endtask

  // a lookup offered through the init walk is taken in the first cycle lookup_ready is high, one
  // cycle after init_done
  task automatic test_first_lookup();
    if (!selected("first_lookup_after_init")) return;
    start("first_lookup_after_init");
    @(negedge clk);
    rst_n = 1'b0;
    model_clear();
    lookup(0, make_slice_addr(bank_set(1, 3), 77), `BZ_OP_RD_SHARED, 1, 0, 1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drain(2000);
    expect_eq("first lookup status", tracker_status[0], `BZ_SFST_OK);
    expect_eq("first take after init_done", first_take_cycle - init_rise_cycle, 1);
    finish("first_lookup_after_init");
  endtask

  // random lookups against the model
  int run_seed = 1;

  task automatic test_random(string name, int seed, int set_count, int tag_count, int cycles, int blocks,
                            int hold_max, bit one_bank = 0, bit scrub = 0);
    int sets[8];
    int end_cycle;
    bit line_busy[logic [SLICE_ADDR_W-1:0]];
    if (!selected(name)) return;
    start(name);
    void'($urandom(seed + run_seed - 1));
    issued = 0;
    auto_retry = 1;
    block_pct = blocks;
    for (int i = 0; i < set_count; i++) sets[i] = one_bank ? (5 + 16 * i) % SETS : (i * 37 + 3) % SETS;
    end_cycle = cycle + cycles;
    if (scrub) begin
      // errors in two sets without traffic, then scrub at the highest rate
      ram_flip(SETS - 5, 3 * ENT_W + 9);
      ram_flip(SETS - 6, 9 * ENT_W + 44);
      scrub_enable = 1;
    end
    while (cycle < end_cycle) begin
      @(negedge clk);
      if (scrub) begin
        int s = sets[$urandom % set_count];
        bit quiet = !error_pending && !(drv_busy && drv_job.slice_addr[SET_BITS-1:0] == s)
                       && !(f1_record.valid && f1_record.set == s) && !(f2_record.valid && f2_record.set == s)
                       && !(f3_record.valid && f3_record.set == s) && !(f4_record.valid && f4_record.set == s);
        int ahead = (s - int'(scrub_set) + SETS) % SETS;
        // a single-bit error in a traffic set now and then, found by a lookup or the scrub,
        // often just before the scrub reaches the set
        if (quiet && (($urandom % 400) == 0 || (ahead < 3 && ($urandom % 2) == 0))) begin
          int w = $urandom % WAYS;
          ram_flip(s, w * ENT_W + $urandom % ENT_W);
          error_pending = 1;
          error_set = s;
          error_way = w;
          error_double = 0;
          if (trace) $display("  [%0d] error planted in set %0d way %0d", cycle, s, w);
        end
        if (($urandom % 2000) == 0) begin
          drain_active = !drain_active;
          drain_mask = 16'($urandom);
        end
      end
      if (q.size() < 4 && ($urandom % 2) == 0) begin
        int hid = $urandom % TRK_N;
        if (!tracker_active[hid] && tracker_release_at[hid] < 0) begin
          logic [SLICE_ADDR_W-1:0] l = make_slice_addr(sets[$urandom % set_count], 1 + $urandom % tag_count);
          bit taken = 0;
          for (int t = 0; t < TRK_N; t++) if (tracker_active[t] && tracker_job[t].slice_addr == l) taken = 1;
          if (!taken) begin
            int k = $urandom % 100;
            int rop;
            int op = `BZ_SFOP_LOOKUP;
            int kind = `BZ_KIND_AGENT;
            if (k < 30) rop = `BZ_OP_RD_SHARED;
            else if (k < 45) rop = `BZ_OP_RD_UNIQUE;
            else if (k < 52) rop = `BZ_OP_UPGRADE;
            else if (k < 62) rop = `BZ_OP_RD_ONCE;
            else if (k < 70) rop = `BZ_OP_WRITEBACK;
            else if (k < 80) rop = `BZ_OP_EVICT;
            else if (k < 84) rop = `BZ_OP_ATOMIC;
            else if (k < 88) begin
              rop = `BZ_OP_IO_READ;
              kind = `BZ_KIND_IO;
            end else if (k < 91) begin
              rop = (k == 89) ? `BZ_OP_IO_WRITE_PART : `BZ_OP_IO_WRITE;
              kind = `BZ_KIND_IO;
            end else if (k < 97) begin
              rop = 0;
              op = `BZ_SFOP_REMOVE;
            end else rop = 12 + $urandom % 4;
            lookup(hid, l, rop, $urandom % 64, ($urandom % 8 == 0) ? REL_F3 : $urandom % hold_max,
                   1 + ($urandom % 3 == 0 ? $urandom % 5 : 0),
                   op, kind);
          end
        end
      end
    end
    auto_retry = 0;
    block_pct = 0;
    drain_active = 0;
    drain();
    release_all();
    if (scrub) begin
      int p = scrub_passes;
      while (scrub_passes < p + 1 && cycle < end_cycle + 4 * SETS) @(negedge clk);
      scrub_enable = 0;
      drain();
      if (scrub_passes == p) fail("no scrub pass after the traffic");
      if (error_pending) fail("planted error never found");
      $display("  %s: %0d scrub reads, %0d passes, %0d error logs, %0d found by the scrub, %0d drained",
               name, scrub_reads, scrub_passes, ecc_pulses, scrub_fixes, drained_errs);
    end
    $display("  %s: %0d lookups, ok %0d, wait way %0d, wait recall %0d, wait line %0d", name, issued,
             status_count[`BZ_SFST_OK], status_count[`BZ_SFST_WAIT_WAY],
             status_count[`BZ_SFST_WAIT_RECALL_ANY], status_count[`BZ_SFST_WAIT_RECALL_LINE]);
    finish(name);
  endtask

  task automatic directed_tests();
    test_init();
    test_hit_miss();
    test_pointer_coarse();
    test_removal();
    test_plru();
    test_victim_pref();
    test_spacing();
    test_recall_line();
    test_wait_way();
    test_can_alloc();
    test_ecc(0);
    test_ecc(1);
    test_inject(0);
    test_inject(1);
    test_inject_scrub();
    test_scrub_fix(0);
    test_scrub_fix(1);
    test_scrub_pass();
    test_drain();
    test_drain_decide();
    test_walk(100);
    test_walk(30);
    test_background_load(1, 0);
    test_background_load(1, 1);
    test_background_load(0, 1);
    test_f0_hit();
    test_rel_f3();
    test_rewrite_victim();
    test_sync_decide();
    test_hold_bank();
    test_hold_spacing();
    test_hold_repeat();
    test_hold_forced(0, 0);
    test_hold_forced(0, 1);
    test_hold_forced(1, 0);
    test_hold_forced(1, 1);
    test_hold_reset();
    test_first_lookup();
    test_miscorrect_pointers();
    test_miscorrect_unused();
    test_miscorrect_tag();
    test_miscorrect_duplicate(DUP_LOOKUP);
    test_miscorrect_duplicate(DUP_SCRUB);
    test_miscorrect_duplicate(DUP_WALK);
    test_ecc_behind_writes();
    test_background_wait();
    test_both_due_wait();
    test_scrub_off_forced();
  endtask

  initial begin
    static int seed = 1;
    static string skip_arg = "";
    void'($value$plusargs("seed=%d", seed));
    run_seed = seed;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    empty_rec = '{default: 0};
    for (int t = 0; t < TRK_N; t++) tracker_release_at[t] = -1;
    void'($value$plusargs("test=%s", only));
    if ($value$plusargs("skip=%s", skip_arg)) begin
      static int from = 0;
      for (int i = 0; i <= skip_arg.len(); i++) begin
        if (i == skip_arg.len() || skip_arg.getc(i) == ",") begin
          if (i > from) skip_names[skip_arg.substr(from, i - 1)] = 1;
          from = i + 1;
        end
      end
    end
    if (!$test$plusargs("random_only")) directed_tests();
    // the walk tests use sets of every size and also run in the layout build
    if ($test$plusargs("walk_tests")) begin
      test_walk(100);
      test_walk(30);
      test_background_load(1, 0);
      test_background_load(1, 1);
      test_background_load(0, 1);
    end
    test_random("random_few_sets", 11, 2, 40, 20000, 0, 40);
    test_random("random_blocks", 12, 4, 30, 20000, 10, 40);
    test_random("random_many_sets", 13, 8, 200, 20000, 0, 40);
    test_random("random_full_set", 14, 1, 24, 20000, 5, 300);
    test_random("random_one_bank", 15, 4, 30, 20000, 5, 60, 1);
    test_random("random_scrub_drain", 16, 4, 30, 20000, 5, 40, 0, 1);
    if (passed + failed == 0) $fatal(1, $sformatf("no test named %s", only));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit tests failed");
    $finish;
  end

endmodule
