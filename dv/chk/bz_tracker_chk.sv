`include "bz_defs.vh"

module bz_tracker_chk (
    input logic clk,
    input logic rst_n,
    input logic dispatch_valid,
    input logic dispatch_ready,
    input logic [`BZ_RB_W-1:0] dispatch_idx,
    input logic [`BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    input logic [`BZ_AGENT_W-1:0] dispatch_src,
    input logic [`BZ_TRK_BITS-1:0] alloc_idx,
    input logic lookup_valid,
    input logic lookup_ready,
    input logic [`BZ_SFOP_W-1:0] lookup_op,
    input logic [`BZ_HID_W-1:0] lookup_hid,
    input logic [`BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input logic f2_valid,
    input logic [`BZ_HID_W-1:0] f2_hid,
    input logic [`BZ_SFST_W-1:0] f2_status,
    input logic [`BZ_ACT_W-1:0] f2_act,
    input logic [`BZ_ST_W-1:0] f2_state,
    input logic [`BZ_AGENT_W-1:0] f2_owner,
    input logic [`BZ_AGENT_W-1:0] f2_ptr1,
    input logic f2_ptr1_v,
    input logic [`BZ_GROUPS-1:0] f2_vec,
    input logic [`BZ_SNPCNT_W-1:0] f2_snp_cnt,
    input logic rd_valid,
    input logic rd_ready,
    input logic [`BZ_HID_W-1:0] rd_hid,
    input logic [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    input logic rd_to_buffer,
    input logic [`BZ_DB_W-1:0] rd_line,
    input logic mem_write_valid,
    input logic mem_write_ready,
    input logic [`BZ_HID_W-1:0] mem_write_hid,
    input logic [`BZ_DB_W-1:0] mem_write_line,
    input logic job_valid,
    input logic job_ready,
    input logic [`BZ_HID_W-1:0] job_hid,
    input logic [`BZ_LA_W-1:0] job_la,
    input logic [`BZ_SNPOP_W-1:0] job_op,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [`BZ_RSP_W-1:0] rsp_flit,
    input logic rsp_load,
    input logic [`BZ_TRK_BITS-1:0] rsp_load_idx,
    input logic take_db_line_valid,
    input logic take_db_line_ready,
    input logic [`BZ_HID_W-1:0] take_db_line_hid,
    input logic send_data_valid,
    input logic send_data_ready,
    input logic [`BZ_DB_W-1:0] send_data_line,
    input logic [`BZ_DAT_W-1:0] send_data_header,
    input logic free_valid,
    input logic [`BZ_RB_W-1:0] free_idx,
    input logic free_credit,
    input logic evt_valid,
    input logic [`BZ_TRK_BITS-1:0] evt_trk,
    input logic evt_ack,
    input logic [`BZ_TRK_N-1:0] expect_snp,
    input logic [`BZ_TRK_N-1:0] expect_ack,
    input logic [`BZ_TRK_N-1:0] entry_vld,
    input logic [`BZ_TRK_N-1:0] entry_way_valid,
    input logic [`BZ_TRK_N-1:0] entry_db_valid,
    input logic [`BZ_TRK_N-1:0] entry_lookup_remove,
    input logic [`BZ_TRK_N-1:0] request_lookup,
    input logic [`BZ_TRK_N*`BZ_SET_BITS-1:0] entry_set,
    input logic [`BZ_TRK_N*2-1:0] entry_wait_cause,
    input logic [`BZ_TRK_N*`BZ_TRK_BITS-1:0] entry_wait_position,
    input logic drain_err_valid,
    input logic [`BZ_AGENT_W-1:0] drain_err_agent,
    input logic [`BZ_LA_W-1:0] drain_err_la,
    input logic lookup_load,
    input logic lookup_held,
    input logic f1_way_block,
    input logic f1_recall_block,
    input logic [`BZ_TRK_N-1:0] f3_select_reg,
    input logic [`BZ_SET_BITS-1:0] f3_entry_set_reg,
    input logic f3_joins_way,
    input logic f3_joins_recall,
    input logic lookup_valid_reg,
    input logic [`BZ_HID_W-1:0] lookup_hid_reg,
    input logic [`BZ_SLICE_ADDR_W-1:0] lookup_line,
    input logic [`BZ_TRK_N-1:0] lookup_self_reg,
    input logic [`BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] lookup_set_group,
    input logic [`BZ_SET_BITS-1:0] held_set_reg,
    input logic [`BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] held_set_group,
    input logic [(`BZ_OP_W+`BZ_KIND_W+`BZ_SET_BITS+2+3*`BZ_TRK_BITS+2)*`BZ_TRK_GROUPS-1:0] f3_entry_group,
    input logic [`BZ_OP_W+`BZ_KIND_W+`BZ_SET_BITS+2+3*`BZ_TRK_BITS+1:0] f3_entry_shared,
    input logic recall_fence_valid,
    input logic [`BZ_RECALL_BITS-1:0] recall_fence_idx,
    input logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic [`BZ_RECALL_N-1:0] recall_fence_clear,
    input logic [`BZ_TRK_N-1:0] entry_wb_owed,
    input logic [`BZ_OP_W-1:0] dispatch_op,
    input logic [`BZ_KIND_W-1:0] dispatch_kind,
    input logic [`BZ_ACT_W-1:0] f2_act_used,
    input logic filter_f2_valid,
    input logic [`BZ_HID_W-1:0] filter_f2_hid,
    input logic evt_wbb,
    input logic [`BZ_AGENT_W-1:0] evt_node,
    input logic recall_rsp_valid,
    input logic [`BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input logic [`BZ_RSP_W-1:0] recall_rsp_flit,
    input logic trk_note_valid,
    input logic recall_note_valid,
    input logic note_valid,
    input logic [`BZ_AGENT_W-1:0] note_agent,
    input logic [`BZ_SLICE_ADDR_W-1:0] note_slice_addr,
    input logic record_f2_valid,
    input logic [`BZ_AGENT_W-1:0] record_f2_agent,
    input logic [`BZ_SLICE_ADDR_W-1:0] record_f2_line,
    input logic record_f2_writeback,
    input logic f3_surrendered,
    input logic [`BZ_TRK_GROUPS-1:0] f3_surrendered_group
);

  localparam int N = `BZ_TRK_N;
  localparam int IDX_W = `BZ_TRK_BITS;
  localparam int SET_W = `BZ_SET_BITS;
  localparam logic [1:0] WAIT_CAUSE_WAY = 2'd1;
  localparam logic [1:0] WAIT_CAUSE_RECALL_ANY = 2'd2;
  localparam int STARVE = 16;

  // outgoing streams hold until taken
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_hid
  ) && $stable(
      lookup_op
  ) && $stable(
      lookup_slice_addr
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_hid
  ) && $stable(
      rd_slice_addr
  ) && $stable(
      rd_to_buffer
  ) && $stable(
      rd_line
  ));
  a_mem_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_write_valid && !mem_write_ready |=> mem_write_valid && $stable(
      mem_write_hid
  ) && $stable(
      mem_write_line
  ));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_hid
  ) && $stable(
      job_la
  ) && $stable(
      job_op
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_flit
  ));
  a_take_db_line_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && !take_db_line_ready |=> take_db_line_valid && $stable(
      take_db_line_hid
  ));
  a_send_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data_valid && !send_data_ready |=> send_data_valid && $stable(
      send_data_line
  ) && $stable(
      send_data_header
  ));

  // one lookup in flight per tracker, and results only for lookups in flight (the f2 ports carry
  // the registered result that the tracker applies at f3)
  logic [N-1:0] in_flight;
  wire lookup_tracker = lookup_valid && lookup_ready && !lookup_hid[`BZ_HID_W-1];
  wire f2_tracker = f2_valid && !f2_hid[`BZ_HID_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (f2_tracker) begin
        in_flight[f2_hid[IDX_W-1:0]] <= 1'b0;
      end
      if (lookup_tracker) begin
        in_flight[lookup_hid[IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_tracker |-> !in_flight[lookup_hid[IDX_W-1:0]]);
  a_f2_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_tracker |-> in_flight[f2_hid[IDX_W-1:0]] && entry_vld[f2_hid[IDX_W-1:0]]);

  // requester of each tracker as seen at the dispatch port
  logic [`BZ_AGENT_W-1:0] tracker_src[N];

  always_ff @(posedge clk) begin
    if (dispatch_valid && dispatch_ready) begin
      tracker_src[alloc_idx] <= dispatch_src;
    end
  end

  // the ack count of an invalidation equals the snoops the generator will send
  logic [  `BZ_AGENTS-1:0] invalidation_targets;
  logic [ `BZ_AGENT_W-1:0] f2_src;
  logic [`BZ_SNPCNT_W-1:0] invalidation_count;

  always_comb begin
    f2_src = tracker_src[f2_hid[IDX_W-1:0]];
    invalidation_targets = '0;
    if (f2_state == `BZ_ST_COARSE) begin
      for (int g = 0; g < `BZ_GROUPS; g++) begin
        invalidation_targets[g*`BZ_GROUP_W+:`BZ_GROUP_W] = {`BZ_GROUP_W{f2_vec[g]}};
      end
    end else begin
      invalidation_targets[f2_owner] = 1'b1;
      if (f2_state == `BZ_ST_PTR && f2_ptr1_v) begin
        invalidation_targets[f2_ptr1] = 1'b1;
      end
    end
    invalidation_targets[f2_src] = 1'b0;
    invalidation_count = '0;
    for (int a = 0; a < `BZ_AGENTS; a++) begin
      invalidation_count = invalidation_count + `BZ_SNPCNT_W'(invalidation_targets[a]);
    end
  end

  a_invalidation_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_tracker && !entry_lookup_remove[f2_hid[IDX_W-1:0]] && f2_status == `BZ_SFST_OK &&
          (f2_act == `BZ_ACT_INV_RD || f2_act == `BZ_ACT_INV_COMP) |-> f2_snp_cnt == invalidation_count);

  // a tracker holds at most one data-buffer line, reserved ahead or on demand
  a_take_db_line_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready |-> !entry_db_valid[take_db_line_hid[IDX_W-1:0]]);

  // events reach only trackers that expect them
  a_evt_snp :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ack |-> expect_snp[evt_trk]);
  a_evt_ack :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ack |-> expect_ack[evt_trk]);

  // a credit goes back through the buffer only for reserved entries
  a_free_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && free_credit |-> free_idx < `BZ_RB_IO_BASE);

  // waiter positions are unique within their group
  logic position_duplicate;

  always_comb begin
    position_duplicate = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (entry_vld[i] && entry_vld[j] && entry_wait_cause[i*2+:2] == entry_wait_cause[j*2+:2] &&
            entry_wait_position[i*IDX_W+:IDX_W] == entry_wait_position[j*IDX_W+:IDX_W] &&
            (entry_wait_cause[i*2+:2] == WAIT_CAUSE_RECALL_ANY ||
             (entry_wait_cause[i*2+:2] == WAIT_CAUSE_WAY && entry_set[i*SET_W+:SET_W] == entry_set[j*SET_W+:SET_W]))) begin
          position_duplicate = 1'b1;
        end
      end
    end
  end

  a_position_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !position_duplicate);

  // the oldest way waiter of a set never waits long with no other tracker of its set to wake it
  logic [N-1:0] no_source;
  int starve_count[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      no_source[i] = entry_vld[i] && entry_wait_cause[i*2+:2] == WAIT_CAUSE_WAY && entry_wait_position[i*IDX_W+:IDX_W] == '0 &&
                     !request_lookup[i] && !in_flight[i];
      for (int j = 0; j < N; j++) begin
        if (j != i && entry_vld[j] && entry_set[j*SET_W+:SET_W] == entry_set[i*SET_W+:SET_W] &&
            entry_wait_cause[j*2+:2] != WAIT_CAUSE_WAY) begin
          no_source[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !no_source[i]) begin
        starve_count[i] <= 0;
      end else if (starve_count[i] < STARVE) begin
        starve_count[i] <= starve_count[i] + 1;
      end
    end
  end

  generate
    for (genvar k = 0; k < N; k++) begin : g_starve
      a_way_source :
      assert property (@(posedge clk) disable iff (!rst_n) starve_count[k] < STARVE);
    end
  endgenerate

  // request-buffer entries as seen at the dispatch and free ports
  logic [        `BZ_RB_N-1:0] rb_live;
  logic [        `BZ_RB_W-1:0] tracker_rb     [N];
  logic [               N-1:0] tracker_err;
  logic [`BZ_SLICE_ADDR_W-1:0] tracker_line   [N];
  logic [           IDX_W-1:0] f2_idx;
  logic                        f2_err;
  logic [        `BZ_RB_W-1:0] rsp_rb;
  logic                        rsp_err_action;
  logic                        rsp_fire;

  always_comb begin
    f2_idx = f2_hid[IDX_W-1:0];
    f2_err   = f2_tracker && !entry_lookup_remove[f2_idx] && f2_status == `BZ_SFST_OK && f2_act_used == `BZ_ACT_ERR;
    rsp_fire = rsp_valid && rsp_ready;
  end

  // the response register keeps its flit after the tracker may have finished and taken the next
  // request, so the entry and error action are recorded as the tracker hands the flit over
  always_ff @(posedge clk) begin
    if (rsp_load) begin
      rsp_rb <= tracker_rb[rsp_load_idx];
      rsp_err_action <= tracker_err[rsp_load_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_live <= '0;
      tracker_err <= '0;
    end else begin
      if (free_valid) begin
        rb_live[free_idx] <= 1'b0;
      end
      if (dispatch_valid && dispatch_ready) begin
        rb_live[dispatch_idx]   <= 1'b1;
        tracker_rb[alloc_idx]   <= dispatch_idx;
        tracker_line[alloc_idx] <= dispatch_slice_addr;
        tracker_err[alloc_idx]  <= 1'b0;
      end
      if (f2_err) begin
        tracker_err[f2_idx] <= 1'b1;
      end
    end
  end

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> rb_live[free_idx]);

  // a returned reserved credit never finds its entry still in use
  a_rcred_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && rsp_flit[`BZ_RSP_RCRED] |->
          !rb_live[rsp_rb] || (free_valid && free_idx == rsp_rb));

  // a tracker reads its line only while the entry holds it
  a_lookup_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_hid[`BZ_HID_W-1] && entry_vld[lookup_hid[IDX_W-1:0]] |-> rb_live[tracker_rb[lookup_hid[IDX_W-1:0]]]);
  a_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_hid[`BZ_HID_W-1] |-> rb_live[tracker_rb[rd_hid[IDX_W-1:0]]]);
  a_job_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_hid[`BZ_HID_W-1] |-> rb_live[tracker_rb[job_hid[IDX_W-1:0]]]);
  a_mem_write_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_write_valid && !mem_write_hid[`BZ_HID_W-1] |-> rb_live[tracker_rb[mem_write_hid[IDX_W-1:0]]]);

  // an error action ends in Comp err=1 with the usual reserved credit, and is reported
  a_err_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && rsp_err_action |->
          rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && rsp_flit[`BZ_RSP_ERR] &&
          rsp_flit[`BZ_RSP_RCRED] == (rsp_rb < `BZ_RB_IO_BASE));

  logic [     `BZ_AGENT_W-1:0] err_src;
  logic [`BZ_SLICE_ADDR_W-1:0] err_line;
  logic                        err_seen;

  always_ff @(posedge clk) begin
    err_seen <= rst_n && f2_err;
    err_src  <= tracker_src[f2_idx];
    err_line <= tracker_line[f2_idx];
  end

  // the lookup arbiter loads its register only with the registered ready
  a_lookup_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_load |-> lookup_ready);
  a_lookup_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_reg |-> lookup_self_reg == (N'(1) << lookup_hid_reg[IDX_W-1:0]));

  // blocks for younger accesses, recomputed from the full-width lookup port and the checker's own
  // record of the lookup held in the filter
  logic [`BZ_HID_W-1:0] held_hid_check;
  logic [    SET_W-1:0] held_set_check;
  logic [`BZ_HID_W-1:0] candidate_hid_check;
  logic [    SET_W-1:0] candidate_set_check;
  logic [        N-1:0] candidate_self_check;
  logic [        N-1:0] candidate_way_check;
  logic                 way_block_check;
  logic                 recall_block_check;

  always_ff @(posedge clk) begin
    if (lookup_valid && lookup_ready) begin
      held_hid_check <= lookup_hid;
      held_set_check <= lookup_slice_addr[SET_W-1:0];
    end
  end

  always_comb begin
    candidate_hid_check  = lookup_held ? held_hid_check : lookup_hid;
    candidate_set_check  = lookup_held ? held_set_check : lookup_slice_addr[SET_W-1:0];
    candidate_self_check = N'(!candidate_hid_check[`BZ_HID_W-1]) << candidate_hid_check[IDX_W-1:0];
    for (int i = 0; i < N; i++) begin
      candidate_way_check[i] = entry_vld[i] && entry_wait_cause[i*2+:2] == WAIT_CAUSE_WAY &&
                        entry_set[i*SET_W+:SET_W] == candidate_set_check;
    end
    way_block_check = |(candidate_way_check & ~candidate_self_check & ~f3_select_reg) || (f3_joins_way && f3_entry_set_reg == candidate_set_check);
    recall_block_check = f3_joins_recall;
    for (int i = 0; i < N; i++) begin
      if (entry_vld[i] && entry_wait_cause[i*2+:2] == WAIT_CAUSE_RECALL_ANY && !candidate_self_check[i] && !f3_select_reg[i])
        recall_block_check = 1'b1;
    end
  end

  a_block_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_held || (lookup_valid && lookup_ready) |=>
      f1_way_block == $past(
      way_block_check
  ) && f1_recall_block == $past(
      recall_block_check
  ));

  // every group copy equals its shared register
  for (genvar g = 0; g < `BZ_TRK_GROUPS; g++) begin : g_copy
    a_copy_lookup_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid_reg |-> lookup_set_group[g*SET_W+:SET_W] == lookup_line[SET_W-1:0]);
    a_copy_held_set :
    assert property (@(posedge clk) disable iff (!rst_n) held_set_group[g*SET_W+:SET_W] == held_set_reg);
    a_copy_f3_entry :
    assert property (@(posedge clk) disable iff (!rst_n) f3_entry_group[g*$bits(
        f3_entry_shared
    )+:$bits(
        f3_entry_shared
    )] == f3_entry_shared);
  end

  // A recall entry is let through only once every tracker that owed WriteBack data in its set
  // when it asked has stopped owing it.
  logic [N-1:0] fence_snapshot[`BZ_RECALL_N];

  always_ff @(posedge clk) begin
    for (int r = 0; r < `BZ_RECALL_N; r++) begin
      if (recall_fence_valid && int'(recall_fence_idx) == r) begin
        for (int t = 0; t < N; t++)
          fence_snapshot[r][t] <= entry_wb_owed[t] &&
              entry_set[t*SET_W+:SET_W] == recall_slice_addr[r*`BZ_SLICE_ADDR_W+:SET_W];
      end else begin
        fence_snapshot[r] <= fence_snapshot[r] & entry_wb_owed;
      end
    end
  end

  for (genvar r = 0; r < `BZ_RECALL_N; r++) begin : g_fence
    a_fence_after_writebacks :
    assert property (@(posedge clk) disable iff (!rst_n) recall_fence_clear[r] |-> fence_snapshot[r] == '0);
  end

  a_drain_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_err_valid == err_seen &&
          (!err_seen || (drain_err_agent == err_src && drain_err_la[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] == err_line)));

  // record of surrendered write-back buffers: a wbb = 1 answer is noted in the next cycle with the
  // responder and the line of the tracker or recall entry it answered
  logic                        note_expected;
  logic [     `BZ_AGENT_W-1:0] note_expected_agent;
  logic [`BZ_SLICE_ADDR_W-1:0] note_expected_line;
  wire                         evt_note = evt_valid && !evt_ack && evt_wbb;
  wire                         recall_note = recall_rsp_valid && recall_rsp_flit[`BZ_RSP_WBB];

  always_ff @(posedge clk) begin
    note_expected <= rst_n && (evt_note || recall_note);
    note_expected_agent <= evt_note ? evt_node : recall_rsp_flit[`BZ_RSP_NODE];
    note_expected_line  <= evt_note ? tracker_line[evt_trk] :
        recall_slice_addr[recall_rsp_idx*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W];
  end

  a_note_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_note_valid && recall_note_valid));
  a_note_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_valid == note_expected &&
          (!note_valid || (note_agent == note_expected_agent && note_slice_addr == note_expected_line)));

  // the record compares every own lookup of a tracker at f2, with its requester and line
  logic [`BZ_OP_W-1:0] tracker_op[N];
  logic [`BZ_KIND_W-1:0] tracker_kind[N];
  logic [IDX_W-1:0] filter_f2_idx;
  logic filter_f2_own;

  always_ff @(posedge clk) begin
    if (dispatch_valid && dispatch_ready) begin
      tracker_op[alloc_idx]   <= dispatch_op;
      tracker_kind[alloc_idx] <= dispatch_kind;
    end
  end

  always_comb begin
    filter_f2_idx = filter_f2_hid[IDX_W-1:0];
    filter_f2_own = filter_f2_valid && !filter_f2_hid[`BZ_HID_W-1] && !entry_lookup_remove[filter_f2_idx] &&
        tracker_kind[filter_f2_idx] == `BZ_KIND_AGENT;
  end

  a_record_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_f2_valid == filter_f2_own &&
          (!filter_f2_own || (record_f2_agent == tracker_src[filter_f2_idx] && record_f2_line == tracker_line[filter_f2_idx] &&
                              record_f2_writeback == (tracker_op[filter_f2_idx] == `BZ_OP_WRITEBACK))));

  // a surrendered result is only ever that of an own WriteBack, whose filter action it turns into Comp
  a_surrendered_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      f3_surrendered |-> f2_tracker && !entry_lookup_remove[f2_idx] && tracker_kind[f2_idx] == `BZ_KIND_AGENT &&
          tracker_op[f2_idx] == `BZ_OP_WRITEBACK && (f2_act == `BZ_ACT_SEND_DATA || f2_act == `BZ_ACT_COMP));
  a_action_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_tracker |-> f2_act_used == (f3_surrendered ? `BZ_ACT_COMP : f2_act));

  for (genvar g = 0; g < `BZ_TRK_GROUPS; g++) begin : g_copy_surrendered
    a_copy_f3_surrendered :
    assert property (@(posedge clk) disable iff (!rst_n) f3_surrendered_group[g] == f3_surrendered);
  end

  // a WriteBack completed as surrendered sends no SendData, takes no data-buffer line and owes no
  // WbData
  logic [N-1:0] surrendered;
  logic         rsp_surrendered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      surrendered <= '0;
    end else begin
      if (f2_tracker && f2_status == `BZ_SFST_OK && f3_surrendered) surrendered[f2_idx] <= 1'b1;
      if (dispatch_valid && dispatch_ready) surrendered[alloc_idx] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) rsp_surrendered <= surrendered[rsp_load_idx];
  end

  a_surrendered_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && rsp_surrendered |-> rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && !rsp_flit[`BZ_RSP_ERR]);
  a_surrendered_no_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready |-> !surrendered[take_db_line_hid[IDX_W-1:0]]);
  a_surrendered_no_wb_data :
  assert property (@(posedge clk) disable iff (!rst_n) (surrendered & entry_wb_owed) == '0);

endmodule

bind bz_tracker bz_tracker_chk u_bz_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_valid(dispatch_valid),
    .dispatch_ready(dispatch_ready),
    .dispatch_idx(dispatch_idx),
    .dispatch_slice_addr(dispatch_slice_addr),
    .dispatch_src(dispatch_payload[`BZ_PL_SRC]),
    .alloc_idx(alloc_idx_reg),
    .lookup_valid(lookup_valid),
    .lookup_ready(lookup_ready),
    .lookup_op(lookup_op),
    .lookup_hid(lookup_hid),
    .lookup_slice_addr(lookup_slice_addr),
    .f2_valid(f3_valid),
    .f2_hid(f3_hid),
    .f2_status(f3_status),
    .f2_act(f3_action),
    .f2_state(f3_state),
    .f2_owner(f3_owner),
    .f2_ptr1(f3_pointer1),
    .f2_ptr1_v(f3_pointer1_valid),
    .f2_vec(f3_vector),
    .f2_snp_cnt(f3_snp_count),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_hid(rd_hid),
    .rd_slice_addr(rd_slice_addr),
    .rd_to_buffer(rd_to_buffer),
    .rd_line(rd_line),
    .mem_write_valid(mem_write_valid),
    .mem_write_ready(mem_write_ready),
    .mem_write_hid(mem_write_hid),
    .mem_write_line(mem_write_line),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_hid(job_hid),
    .job_la(job_la),
    .job_op(job_op),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_flit(rsp_flit),
    .rsp_load(u_resp.rsp_load),
    .rsp_load_idx(u_resp.chosen_rsp),
    .take_db_line_valid(take_db_line_valid),
    .take_db_line_ready(take_db_line_ready),
    .take_db_line_hid(take_db_line_hid),
    .send_data_valid(send_data_valid),
    .send_data_ready(send_data_ready),
    .send_data_line(send_data_line),
    .send_data_header(send_data_header),
    .free_valid(free_valid),
    .free_idx(free_idx),
    .free_credit(free_credit),
    .evt_valid(evt_valid),
    .evt_trk(evt_trk),
    .evt_ack(evt_ack),
    .expect_snp(expect_snp),
    .expect_ack(expect_ack),
    .entry_vld(entry_vld),
    .entry_way_valid(entry_way_valid),
    .entry_db_valid(entry_db_valid),
    .entry_lookup_remove(entry_lookup_remove),
    .request_lookup(request_lookup),
    .entry_set(entry_set),
    .entry_wait_cause(entry_wait_cause),
    .entry_wait_position(entry_wait_position),
    .drain_err_valid(drain_err_valid),
    .drain_err_agent(drain_err_agent),
    .drain_err_la(drain_err_la),
    .lookup_load(lookup_load),
    .lookup_held(lookup_held),
    .f1_way_block(f1_way_block),
    .f1_recall_block(f1_recall_block),
    .f3_select_reg(f3_select_reg),
    .f3_entry_set_reg(f3_entry_set_reg),
    .f3_joins_way(f3_joins_way),
    .f3_joins_recall(f3_joins_recall),
    .lookup_valid_reg(lookup_valid_reg),
    .lookup_hid_reg(lookup_hid_reg),
    .lookup_line(lookup_line),
    .lookup_self_reg(lookup_self_reg),
    .lookup_set_group(lookup_set_group),
    .held_set_reg(held_set_reg),
    .held_set_group(held_set_group),
    .f3_entry_group(f3_entry_group),
    .f3_entry_shared({
      f3_entry_op_reg,
      f3_entry_kind_reg,
      f3_entry_set_reg,
      f3_entry_wait_cause_reg,
      f3_entry_wait_position_reg,
      f3_entry_count_way_reg,
      f3_entry_count_recall_reg,
      f3_entry_lookup_remove_reg,
      f3_entry_line_busy_reg
    }),
    .recall_fence_valid(recall_fence_valid),
    .recall_fence_idx(recall_fence_idx),
    .recall_slice_addr(recall_slice_addr),
    .recall_fence_clear(recall_fence_clear),
    .entry_wb_owed(entry_wb_owed),
    .dispatch_op(dispatch_payload[`BZ_PL_OP]),
    .dispatch_kind(dispatch_payload[`BZ_PL_KIND]),
    .f2_act_used(f3_action_used),
    .filter_f2_valid(f2_valid),
    .filter_f2_hid(f2_hid),
    .evt_wbb(evt_wbb),
    .evt_node(evt_node),
    .recall_rsp_valid(recall_rsp_valid),
    .recall_rsp_idx(recall_rsp_idx),
    .recall_rsp_flit(recall_rsp_flit),
    .trk_note_valid(trk_note_valid_reg),
    .recall_note_valid(recall_note_valid_reg),
    .note_valid(note_valid),
    .note_agent(note_agent),
    .note_slice_addr(note_slice_addr),
    .record_f2_valid(u_surrender.f2_valid_reg),
    .record_f2_agent(u_surrender.f2_agent_reg),
    .record_f2_line(u_surrender.f2_line_reg),
    .record_f2_writeback(u_surrender.f2_writeback_reg),
    .f3_surrendered(f3_surrendered_reg),
    .f3_surrendered_group(f3_surrendered_group)
);
