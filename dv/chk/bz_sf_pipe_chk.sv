`include "bz_defs.vh"

module bz_sf_pipe_chk (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   init_done,
    input logic                                   lookup_valid,
    input logic                                   lookup_ready,
    input logic [                 `BZ_SFOP_W-1:0] lookup_op,
    input logic [                  `BZ_HID_W-1:0] lookup_hid,
    input logic [           `BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input logic [                   `BZ_OP_W-1:0] lookup_req_op,
    input logic [                `BZ_AGENT_W-1:0] lookup_agent,
    input logic [                 `BZ_KIND_W-1:0] lookup_kind,
    input logic                                   lookup_waiter,
    input logic                                   f1_valid,
    input logic [                  `BZ_HID_W-1:0] f1_hid,
    input logic                                   release_valid,
    input logic [                  `BZ_HID_W-1:0] release_hid,
    input logic [                  `BZ_HID_W-1:0] f2_hid,
    input logic [                  `BZ_HID_W-1:0] f3_hid_reg,
    input logic                                   f2_valid,
    input logic [                 `BZ_SFST_W-1:0] f2_status,
    input logic                                   f2_alloc,
    input logic [                  `BZ_ACT_W-1:0] f2_action,
    input logic [                  `BZ_RECALL_N-1:0] recall_free,
    input logic [                  `BZ_RECALL_N-1:0] recall_valid,
    input logic                                   victim_valid,
    input logic [               `BZ_RECALL_BITS-1:0] victim_idx,
    input logic [                   `BZ_ST_W-1:0] victim_state,
    input logic                                   lookup_take,
    input logic                                   lookup_conflict,
    input logic                                   lookup_hold_valid_reg,
    input logic [                  `BZ_HID_W-1:0] hold_hid_reg,
    input logic                                   hold_read,
    input logic                                   hold_conflict,
    input logic                                   force_slot,
    input logic                                   force_next,
    input logic                                   background_fire,
    input logic                                   background_conflict,
    input logic                                   background_want,
    input logic                                   f1_lookup_reg,
    input logic                                   f1_valid_reg,
    input logic                                   f1_scrub_reg,
    input logic                                   f2_lookup_reg,
    input logic                                   f2_scrub_reg,
    input logic [  `BZ_TRK_GROUPS*`BZ_SFST_W-1:0] f3_status_group,
    input logic [`BZ_TRK_GROUPS*`BZ_RECALL_BITS-1:0] f3_recall_idx_group,
    input logic [   `BZ_TRK_GROUPS*`BZ_ACT_W-1:0] f3_action_group,
    input logic [ `BZ_TRK_GROUPS*`BZ_GRANT_W-1:0] f3_grant_group,
    input logic [`BZ_TRK_GROUPS*`BZ_SNPCNT_W-1:0] f3_snp_count_group,
    input logic [             `BZ_TRK_GROUPS-1:0] f3_alloc_group,
    input logic [                 `BZ_SFST_W-1:0] f3_status,
    input logic [               `BZ_RECALL_BITS-1:0] f3_recall_idx,
    input logic [                  `BZ_ACT_W-1:0] f3_action,
    input logic [                `BZ_GRANT_W-1:0] f3_grant,
    input logic [               `BZ_SNPCNT_W-1:0] f3_snp_count,
    input logic                                   f3_alloc,
    input logic                                   f2_valid_reg,
    input logic                                   any_err,
    input logic [                `BZ_SF_WAYS-1:0] f2_hit_reg,
    input logic                                   f3_valid_reg,
    input logic                                   f3_alloc_reg,
    input logic                                   f3_hit_reg,
    input logic                                   f3_way_found,
    input logic [                  `BZ_WAY_W-1:0] f3_chosen_way,
    input logic                                   evict_valid,
    input logic [                `BZ_SF_WAYS-1:0] younger_hit,
    input logic [                  `BZ_RECALL_N-1:0] recall_open,
    input logic [                  `BZ_TRK_N-1:0] held_valid,
    input logic [     `BZ_TRK_N*`BZ_SET_BITS-1:0] held_set,
    input logic [        `BZ_TRK_N*`BZ_WAY_W-1:0] held_way,
    input logic                                   f3_scrub_reg,
    input logic                                   f3_write_reg,
    input logic                                   f3_touch_reg,
    input logic                                   scrub_fire,
    input logic                                   scrub_enable,
    input logic [                           15:0] scrub_interval,
    input logic                                   inj_valid,
    input logic                                   inj_done,
    input logic                                   f2_drained_reg,
    input logic [               `BZ_SET_BITS-1:0] f2_access_set,
    input logic [               `BZ_SET_BITS-1:0] f3_set_reg,
    input logic [               `BZ_SET_BITS-1:0] f4_set_reg,
    input logic                                   f4_wr_reg,
    input logic                                   f2_f3_same_set_reg,
    input logic                                   f3_f4_same_set_reg,
    input logic [                  `BZ_SF_WAYS:0] f3_row_bypass_copy,
    input logic                                   f2_ok,
    input logic                                   f2_hit_ok,
    input logic                                   hit_any,
    input logic [               `BZ_SNPCNT_W-1:0] f2_snp_count,
    input logic [                 `BZ_KIND_W-1:0] f2_kind,
    input logic [                `BZ_AGENT_W-1:0] f2_agent,
    input logic [                   `BZ_ST_W-1:0] f2_out_state,
    input logic [              `BZ_SHARERS_W-1:0] f2_out_sharers,
    input logic                                   f4_fix_reg,
    input logic [                  `BZ_ROW_W-1:0] f4_row_reg
);

  localparam int TRK_N = `BZ_TRK_N;
  localparam int SET_BITS = `BZ_SET_BITS;
  localparam int WAY_W = `BZ_WAY_W;
  localparam int ROWS = 1 << (`BZ_SET_BITS - `BZ_BANK_BITS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // failures are counted so that a testbench can tell which test broke a rule
  int unsigned fail_count = 0;

  function automatic void chk_fail(string name);
    fail_count++;
    $error("%s failed", name);
  endfunction

  // lookup handshake
  a_lookup_stable :
  assert property (rst_n && lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      {lookup_op, lookup_hid, lookup_slice_addr, lookup_req_op, lookup_agent, lookup_kind, lookup_waiter}
  ))
  else chk_fail("a_lookup_stable");
  a_lookup_known :
  assert property (lookup_valid |-> !$isunknown(
      {lookup_op, lookup_hid, lookup_slice_addr, lookup_req_op, lookup_agent, lookup_kind}
  ))
  else chk_fail("a_lookup_known");
  a_lookup_init :
  assert property (!init_done |-> !lookup_ready)
  else chk_fail("a_lookup_init");
  a_f1_from_lookup :
  assert property ($past(
      rst_n
  ) && f1_valid |-> $past(
      (lookup_take && !lookup_conflict) || hold_read
  ))
  else chk_fail("a_f1_from_lookup");

  // F0 hold and registered ready
  a_hold_enter :
  assert property (rst_n && lookup_take && lookup_conflict |=> lookup_hold_valid_reg)
  else chk_fail("a_hold_enter");
  a_hold_no_take :
  assert property (lookup_hold_valid_reg || force_slot |-> !lookup_ready)
  else chk_fail("a_hold_no_take");
  a_ready_next :
  assert property (rst_n && ((lookup_hold_valid_reg && !hold_read) || (lookup_take && lookup_conflict) || force_next)
      |=> !lookup_ready)
  else chk_fail("a_ready_next");
  a_hold_bound :
  assert property (lookup_hold_valid_reg [* 6] |-> 1'b0)
  else chk_fail("a_hold_bound");
  a_hold_forced :
  assert property (hold_read && force_slot |-> background_conflict)
  else chk_fail("a_hold_forced");
  a_hold_conflict :
  assert property (hold_read |-> !hold_conflict)
  else chk_fail("a_hold_conflict");
  a_one_source :
  assert property ($onehot0({lookup_take && !lookup_conflict, hold_read, background_fire}))
  else chk_fail("a_one_source");
  // a forced slot whose read is no longer due is left unused
  a_forced_first :
  assert property (force_slot && background_want && !background_conflict |-> background_fire)
  else chk_fail("a_forced_first");
  a_stage_valid :
  assert property ((f1_valid == (f1_valid_reg && !f1_scrub_reg)) && (f2_valid == (f2_valid_reg && !f2_scrub_reg)))
  else chk_fail("a_stage_valid");

  // lookups read the macro in the order they were taken
  logic [`BZ_HID_W-1:0] take_fifo[$];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_fifo.delete();
    end else begin
      if (hold_read) begin
        if (take_fifo.size() == 0 || take_fifo[0] != hold_hid_reg) chk_fail("a_take_order");
        else void'(take_fifo.pop_front());
      end else if (lookup_take && !lookup_conflict && take_fifo.size() != 0) begin
        chk_fail("a_take_order");
      end
      if (lookup_take && lookup_conflict) take_fifo.push_back(lookup_hid);
    end
  end

  // every copy of the F2 decision equals the shared register once both have been loaded, because
  // neither is reset
  bit result_loaded = 1'b0;
  always_ff @(posedge clk) if (rst_n && f2_valid) result_loaded <= 1'b1;

  for (genvar g = 0; g < `BZ_TRK_GROUPS; g++) begin : g_copy
    a_copy_equal :
    assert property (result_loaded |-> {
      f3_status_group[g*`BZ_SFST_W+:`BZ_SFST_W],
      f3_recall_idx_group[g*`BZ_RECALL_BITS+:`BZ_RECALL_BITS],
      f3_action_group[g*`BZ_ACT_W+:`BZ_ACT_W],
      f3_grant_group[g*`BZ_GRANT_W+:`BZ_GRANT_W],
      f3_snp_count_group[g*`BZ_SNPCNT_W+:`BZ_SNPCNT_W],
      f3_alloc_group[g]
    } == {f3_status, f3_recall_idx, f3_action, f3_grant, f3_snp_count, f3_alloc})
    else chk_fail("a_copy_equal");
  end

  // init walk
  int unsigned init_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) init_cycles <= 0;
    else if (!init_done) init_cycles <= init_cycles + 1;
  end
  a_init_stays :
  assert property (rst_n && init_done |=> init_done)
  else chk_fail("a_init_stays");
  a_init_len :
  assert property ($past(rst_n) && $rose(init_done) |-> init_cycles == ROWS)
  else chk_fail("a_init_len");
  a_init_quiet :
  assert property (!init_done |-> !f1_valid && !f2_valid && !victim_valid)
  else chk_fail("a_init_quiet");

  // F2 outcome
  a_status_known :
  assert property (f2_valid |-> f2_status inside {`BZ_SFST_OK, `BZ_SFST_WAIT_WAY,
      `BZ_SFST_WAIT_RECALL_ANY, `BZ_SFST_WAIT_RECALL_LINE, `BZ_SFST_RETRY})
  else chk_fail("a_status_known");
  a_alloc_ok :
  assert property (f2_alloc |-> f2_valid && f2_status == `BZ_SFST_OK)
  else chk_fail("a_alloc_ok");
  a_alloc_act :
  assert property (f2_alloc |-> f2_action != `BZ_ACT_ERR)
  else chk_fail("a_alloc_act");
  a_hit_onehot :
  assert property (f2_valid_reg && !any_err |-> $onehot0(f2_hit_reg))
  else chk_fail("a_hit_onehot");
  a_retry_on_err :
  assert property (f2_valid_reg && any_err |-> f2_status == `BZ_SFST_RETRY)
  else chk_fail("a_retry_on_err");

  // same-set flags registered a cycle ahead, equal to the compares they replace
  a_same_set_f2_f3 :
  assert property (f2_f3_same_set_reg == (f2_access_set == f3_set_reg))
  else chk_fail("a_same_set_f2_f3");
  a_same_set_f3_f4 :
  assert property (f3_f4_same_set_reg == (f3_set_reg == f4_set_reg))
  else chk_fail("a_same_set_f3_f4");
  a_row_bypass :
  assert property (f3_row_bypass_copy == {(`BZ_SF_WAYS + 1){f4_wr_reg && (f3_set_reg == f4_set_reg)}})
  else chk_fail("a_row_bypass");

  // hit outcome of the hold table
  a_hit_ok :
  assert property (f2_hit_ok == (f2_ok && hit_any))
  else chk_fail("a_hit_ok");

  // F3 allocation
  a_alloc_found :
  assert property (f3_valid_reg && f3_alloc_reg |-> f3_way_found)
  else chk_fail("a_alloc_found");
  a_alloc_recall :
  assert property (f3_valid_reg && f3_alloc_reg && evict_valid |-> |recall_open)
  else chk_fail("a_alloc_recall");
  a_victim_not_hit :
  assert property (f3_valid_reg && f3_alloc_reg && !f3_hit_reg |-> !younger_hit[f3_chosen_way])
  else chk_fail("a_victim_not_hit");

  // victim hand-off
  a_victim_free :
  assert property (victim_valid |-> recall_free[victim_idx] && !recall_valid[victim_idx])
  else chk_fail("a_victim_free");
  a_victim_state :
  assert property (victim_valid |-> victim_state != `BZ_ST_INV)
  else chk_fail("a_victim_state");

  // no way held by two trackers
  function automatic bit held_twice();
    bit seen[int];
    for (int t = 0; t < TRK_N; t++) begin
      if (held_valid[t]) begin
        int key = int'(held_set[t*SET_BITS+:SET_BITS]) * 16 + int'(held_way[t*WAY_W+:WAY_W]);
        if (seen.exists(key)) return 1'b1;
        seen[key] = 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      a_held_once :
      assert (!held_twice())
      else chk_fail("a_held_once");
    end
  end

  // a tracker releases only after its lookup has passed F2, and then holds no way
  a_release_quiet :
  assert property (release_valid && !release_hid[`BZ_TRK_BITS] |->
      !(f1_valid && f1_hid == release_hid) && !(f2_valid && f2_hid == release_hid))
  else chk_fail("a_release_quiet");

  logic                    release_last;
  logic [`BZ_TRK_BITS-1:0] release_last_tracker;
  always_ff @(posedge clk) begin
    release_last     <= rst_n && release_valid && !release_hid[`BZ_TRK_BITS];
    release_last_tracker <= release_hid[`BZ_TRK_BITS-1:0];
  end
  a_release_clears :
  assert property (release_last |-> !held_valid[release_last_tracker])
  else chk_fail("a_release_clears");

  // releases while the own lookup is in F3, counted for the testbenches
  int unsigned release_f3_count = 0;
  always_ff @(posedge clk) begin
    if (rst_n && release_valid && !release_hid[`BZ_TRK_BITS] && f3_valid_reg && !f3_scrub_reg
        && f3_hid_reg == release_hid)
      release_f3_count <= release_f3_count + 1;
  end

  // scrub reads take idle slots only, spaced by the interval, and change nothing but errors
  int unsigned scrub_since;
  int unsigned scrub_gap;
  bit          scrub_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_seen  <= 1'b0;
      scrub_since <= 0;
      scrub_gap   <= 0;
    end else if (scrub_fire) begin
      scrub_seen  <= 1'b1;
      scrub_since <= 1;
      scrub_gap   <= 32'(scrub_interval);
    end else if (scrub_since < 32'h0002_0000) begin
      scrub_since <= scrub_since + 1;
    end
  end
  a_scrub_slot :
  assert property (scrub_fire |-> init_done && scrub_enable && !lookup_take && (!lookup_hold_valid_reg || force_slot))
  else chk_fail("a_scrub_slot");
  a_scrub_gap :
  assert property (scrub_fire && scrub_seen |-> scrub_since > scrub_gap)
  else chk_fail("a_scrub_gap");
  a_scrub_no_effect :
  assert property (f3_valid_reg && f3_scrub_reg |-> !f3_write_reg && !f3_alloc_reg && !f3_touch_reg)
  else chk_fail("a_scrub_no_effect");

  // injection
  a_inj_armed :
  assert property ($past(rst_n) && inj_done |-> $past(inj_valid && f3_valid_reg && !f3_scrub_reg))
  else chk_fail("a_inj_armed");
  a_inj_once :
  assert property (rst_n && inj_done |=> !inj_done)
  else chk_fail("a_inj_once");

  // drained copy requests
  a_drained_err :
  assert property (f2_valid && f2_drained_reg |-> f2_action == `BZ_ACT_ERR && !f2_alloc)
  else chk_fail("a_drained_err");

  // Every ack counted is a snoop sent. The snoop generator sends one snoop to each agent of its
  // target set, which the tracker builds from the decided entry: pointers of a pointer entry (the
  // second only in SharedPtr), groups of a coarse one, the requester left out of an agent's
  // invalidation.
  function automatic int snoop_targets(logic [`BZ_ST_W-1:0] state,
                                       logic [`BZ_SHARERS_W-1:0] sharers, logic exclude,
                                       logic [`BZ_AGENT_W-1:0] requester);
    logic [`BZ_AGENTS-1:0] targets = '0;
    if (state == `BZ_ST_INV) return 0;
    if (state == `BZ_ST_COARSE) begin
      for (int a = 0; a < `BZ_AGENTS; a++) targets[a] = sharers[a/`BZ_GROUP_W];
    end else begin
      targets[sharers[`BZ_SHARERS_PTR0]] = 1'b1;
      if (state == `BZ_ST_PTR && sharers[`BZ_SHARERS_PTR1_V])
        targets[sharers[`BZ_SHARERS_PTR1]] = 1'b1;
    end
    if (exclude) targets[requester] = 1'b0;
    return $countones(targets);
  endfunction

  logic snoop_action;
  logic snoop_exclude;

  assign snoop_action = f2_action inside {`BZ_ACT_INV_RD, `BZ_ACT_INV_COMP, `BZ_ACT_INV_WR, `BZ_ACT_RECALL_RD,
                                          `BZ_ACT_DRAIN};
  assign snoop_exclude = f2_kind == `BZ_KIND_AGENT && f2_action != `BZ_ACT_RECALL_RD;

  a_snoop_count_targets :
  assert property (f2_valid && f2_status == `BZ_SFST_OK && snoop_action |->
      int'(f2_snp_count) == snoop_targets(
      f2_out_state, f2_out_sharers, snoop_exclude, f2_agent
  ))
  else chk_fail("a_snoop_count_targets");

  // A correcting access writes back its row with no error left in it. An injection made in the
  // three cycles before the write can still be in the row, because the correcting access read its
  // row before that injection was written.
  function automatic logic [`BZ_ECC_W-1:0] reference_check(logic [`BZ_ENT_DATA_W-1:0] data);
    logic [`BZ_ECC_W-1:0] check = '0;
    int position = 1;
    int index = 0;
    while (index < `BZ_ENT_DATA_W) begin
      if ((position & (position - 1)) != 0) begin
        for (int i = 0; i < `BZ_ECC_W - 1; i++) if (position[i]) check[i] ^= data[index];
        index++;
      end
      position++;
    end
    check[`BZ_ECC_W-1] = ^{data, check[`BZ_ECC_W-2:0]};
    return check;
  endfunction

  function automatic logic row_clean(logic [`BZ_ROW_W-1:0] row);
    for (int w = 0; w < `BZ_SF_WAYS; w++) begin
      logic [`BZ_ENT_W-1:0] entry = row[w*`BZ_ENT_W+:`BZ_ENT_W];
      if (entry[`BZ_ENT_W-1:`BZ_ENT_DATA_W] != reference_check(entry[`BZ_ENT_DATA_W-1:0]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [2:0] inj_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) inj_recent <= '0;
    else inj_recent <= {inj_recent[1:0], inj_done};
  end

  always @(posedge clk) begin
    if (rst_n && f4_wr_reg && f4_fix_reg && !inj_done && inj_recent == '0) begin
      a_fix_clean :
      assert (row_clean(f4_row_reg))
      else chk_fail("a_fix_clean");
    end
  end

endmodule

bind bz_sf_pipe bz_sf_pipe_chk u_bz_sf_pipe_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .lookup_valid         (lookup_valid),
    .lookup_ready         (lookup_ready),
    .lookup_op            (lookup_op),
    .lookup_hid           (lookup_hid),
    .lookup_slice_addr    (lookup_slice_addr),
    .lookup_req_op        (lookup_req_op),
    .lookup_agent         (lookup_agent),
    .lookup_kind          (lookup_kind),
    .lookup_waiter        (lookup_waiter),
    .f1_valid             (f1_valid),
    .f1_hid               (f1_hid),
    .release_valid            (release_valid),
    .release_hid              (release_hid),
    .f2_hid               (f2_hid),
    .f3_hid_reg           (f3_hid_reg),
    .f2_valid             (f2_valid),
    .f2_status            (f2_status),
    .f2_alloc             (f2_alloc),
    .f2_action               (f2_action),
    .recall_free             (recall_free),
    .recall_valid            (recall_valid),
    .victim_valid         (victim_valid),
    .victim_idx           (victim_idx),
    .victim_state         (victim_state),
    .lookup_take          (lookup_take),
    .lookup_conflict      (lookup_conflict),
    .lookup_hold_valid_reg(lookup_hold_valid_reg),
    .hold_hid_reg         (hold_hid_reg),
    .hold_read            (hold_read),
    .hold_conflict        (hold_conflict),
    .force_slot           (force_slot),
    .force_next           (force_next),
    .background_fire      (background_fire),
    .background_conflict  (background_conflict),
    .background_want      (u_walk.want),
    .f1_lookup_reg        (f1_lookup_reg),
    .f1_valid_reg         (f1_valid_reg),
    .f1_scrub_reg         (f1_scrub_reg),
    .f2_lookup_reg        (f2_lookup_reg),
    .f2_scrub_reg         (f2_scrub_reg),
    .f3_status_group      (f3_status_group),
    .f3_recall_idx_group     (f3_recall_idx_group),
    .f3_action_group         (f3_action_group),
    .f3_grant_group       (f3_grant_group),
    .f3_snp_count_group     (f3_snp_count_group),
    .f3_alloc_group       (f3_alloc_group),
    .f3_status            (f3_status),
    .f3_recall_idx           (f3_recall_idx),
    .f3_action               (f3_action),
    .f3_grant             (f3_grant),
    .f3_snp_count           (f3_snp_count),
    .f3_alloc             (f3_alloc),
    .f2_valid_reg         (f2_valid_reg),
    .any_err              (any_err),
    .f2_hit_reg           (f2_hit_reg),
    .f3_valid_reg         (f3_valid_reg),
    .f3_alloc_reg         (f3_alloc_reg),
    .f3_hit_reg           (f3_hit_reg),
    .f3_way_found           (f3_way_found),
    .f3_chosen_way                 (f3_chosen_way),
    .evict_valid          (evict_valid),
    .younger_hit          (younger_hit),
    .recall_open             (recall_open),
    .held_valid           (held_valid),
    .held_set             (held_set),
    .held_way             (held_way),
    .f3_scrub_reg         (f3_scrub_reg),
    .f3_write_reg         (f3_write_reg),
    .f3_touch_reg         (f3_touch_reg),
    .scrub_fire           (scrub_fire),
    .scrub_enable         (scrub_enable),
    .scrub_interval       (scrub_interval),
    .inj_valid            (inj_valid),
    .inj_done             (inj_done),
    .f2_drained_reg       (f2_drained_reg),
    .f2_access_set        (f2_access_set),
    .f3_set_reg           (f3_set_reg),
    .f4_set_reg           (f4_set_reg),
    .f4_wr_reg            (f4_wr_reg),
    .f2_f3_same_set_reg   (f2_f3_same_set_reg),
    .f3_f4_same_set_reg   (f3_f4_same_set_reg),
    .f3_row_bypass_copy   (f3_row_bypass_copy),
    .f2_ok                (f2_ok),
    .f2_hit_ok            (f2_hit_ok),
    .hit_any              (hit_any),
    .f2_snp_count         (f2_snp_count),
    .f2_kind              (f2_kind_reg),
    .f2_agent             (f2_agent_reg),
    .f2_out_state         (out_state),
    .f2_out_sharers       (out_sharers),
    .f4_fix_reg           (f4_fix_reg),
    .f4_row_reg           (f4_row_reg)
);
