`include "bz_defs.vh"

module bz_recall_prop_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     victim_valid,
    input logic [              `BZ_RECALL_BITS-1:0] victim_idx,
    input logic [             `BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    input logic [                     `BZ_ST_W-1:0] victim_state,
    input logic [                `BZ_SHARERS_W-1:0] victim_sharers,
    input logic                                     recall_fence_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_fence_idx,
    input logic [                 `BZ_RECALL_N-1:0] recall_fence_clear,
    input logic [                 `BZ_RECALL_N-1:0] recall_free,
    input logic [                 `BZ_RECALL_N-1:0] recall_valid,
    input logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic                                     recall_done_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    input logic                                     recall_job_valid,
    input logic                                     recall_job_ready,
    input logic [                    `BZ_HID_W-1:0] recall_job_hid,
    input logic                                     recall_rsp_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input logic [                    `BZ_RSP_W-1:0] recall_rsp_flit,
    input logic                                     recall_db_line_valid,
    input logic                                     recall_db_line_ready,
    input logic [                    `BZ_HID_W-1:0] recall_db_line_hid,
    input logic [                     `BZ_DB_W-1:0] recall_db_line_line,
    input logic                                     dat_evt_valid,
    input logic [                    `BZ_HID_W-1:0] dat_evt_hid,
    input logic                                     dat_evt_last,
    input logic                                     recall_release_valid,
    input logic [                     `BZ_DB_W-1:0] recall_release_line,
    input logic                                     recall_write_valid,
    input logic                                     recall_write_ready,
    input logic [                    `BZ_HID_W-1:0] recall_write_hid,
    input logic [             `BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr,
    input logic [                     `BZ_DB_W-1:0] recall_write_line,
    input logic                                     recall_write_release,
    input logic                                     wr_accept_valid,
    input logic [                    `BZ_HID_W-1:0] wr_accept_hid
);

  localparam int RN = `BZ_RECALL_N;
  localparam int RW = `BZ_RECALL_BITS;
  localparam int SW = `BZ_SLICE_ADDR_W;
  localparam int HW = `BZ_HID_W;

  function automatic logic is_recall(logic [HW-1:0] hid);
    return hid[HW-1] && (hid[HW-2:RW] == '0);
  endfunction

  // agents named by an entry or a job, each snooped once
  function automatic int holders(logic coarse, logic ptr0_valid, logic [`BZ_AGENT_W-1:0] ptr0,
                                 logic ptr1_valid, logic [`BZ_AGENT_W-1:0] ptr1,
                                 logic [`BZ_GROUPS-1:0] vector);
    logic [`BZ_AGENTS-1:0] agents;
    agents = '0;
    if (coarse) begin
      for (int a = 0; a < `BZ_AGENTS; a++) agents[a] = vector[a/`BZ_GROUP_W];
    end else begin
      if (ptr0_valid) agents[ptr0] = 1'b1;
      if (ptr1_valid) agents[ptr1] = 1'b1;
    end
    return $countones(agents);
  endfunction

  // a miscorrected entry can hold equal pointers or spare sharer bits
  function automatic int owed_of(logic [`BZ_ST_W-1:0] st, logic [`BZ_SHARERS_W-1:0] sharers);
    if (st == `BZ_ST_INV) return 0;
    return holders(
        st == `BZ_ST_COARSE,
        st != `BZ_ST_COARSE,
        sharers[`BZ_SHARERS_PTR0],
        st == `BZ_ST_PTR && sharers[`BZ_SHARERS_PTR1_V],
        sharers[`BZ_SHARERS_PTR1],
        sharers[`BZ_SHARERS_VEC]
    );
  endfunction

  logic recall_job_fire;
  logic recall_db_line_fire;
  logic recall_write_fire;
  logic dat_recall;
  logic acc_recall;
  logic rsp_data;
  logic [RW-1:0] recall_job_idx;
  logic [RW-1:0] recall_db_line_idx;
  logic [RW-1:0] recall_write_idx;
  logic [RW-1:0] dat_idx;
  logic [RW-1:0] acc_idx;

  assign recall_job_fire     = recall_job_valid && recall_job_ready;
  assign recall_db_line_fire = recall_db_line_valid && recall_db_line_ready;
  assign recall_write_fire   = recall_write_valid && recall_write_ready;
  assign dat_recall          = dat_evt_valid && is_recall(dat_evt_hid);
  assign acc_recall          = wr_accept_valid && is_recall(wr_accept_hid);
  assign rsp_data            = recall_rsp_flit[`BZ_RSP_DATA_HOME];
  assign recall_job_idx      = recall_job_hid[RW-1:0];
  assign recall_db_line_idx  = recall_db_line_hid[RW-1:0];
  assign recall_write_idx    = recall_write_hid[RW-1:0];
  assign dat_idx             = dat_evt_hid[RW-1:0];
  assign acc_idx             = wr_accept_hid[RW-1:0];

  // ghost of each victim
  logic [RN-1:0] g_busy;
  logic [RN-1:0] g_unique;
  logic [RN-1:0] granted_job;
  logic [RN-1:0] g_taken;
  logic [RN-1:0] g_held;
  logic [RN-1:0] g_beat0;
  logic [RN-1:0] g_beat1;
  logic [RN-1:0] g_no_data;
  logic [RN-1:0] g_data_home;
  logic [RN-1:0] g_written;
  logic [RN-1:0] g_accepted;
  logic [RN-1:0] g_started;
  logic [RN-1:0] g_fenced;
  logic [SW-1:0] g_slice_addr[RN];
  logic [`BZ_DB_W-1:0] g_line[RN];
  int g_owed[RN];
  int g_acks[RN];

  logic [RN-1:0] done_hot;
  logic [RN-1:0] owed;
  logic [RN-1:0] recall_release_hit;
  logic [RN-1:0] held_next;
  logic recall_db_line_line_held;
  logic slice_addr_covered;

  always_comb begin
    done_hot = '0;
    if (recall_done_valid) done_hot[recall_done_idx] = 1'b1;
    owed = g_busy & ~done_hot;
    recall_db_line_line_held = 1'b0;
    slice_addr_covered = 1'b1;
    for (int e = 0; e < RN; e++) begin
      recall_release_hit[e] = g_busy[e] && g_held[e] && g_line[e] == recall_release_line;
      if (g_busy[e] && g_held[e] && g_line[e] == recall_db_line_line)
        recall_db_line_line_held = 1'b1;
      if (owed[e] && recall_slice_addr[e*SW+:SW] != g_slice_addr[e]) slice_addr_covered = 1'b0;
    end
    held_next = g_held;
    if (recall_release_valid) held_next &= ~recall_release_hit;
    if (recall_write_fire && recall_write_release) held_next[recall_write_idx] = 1'b0;
    if (recall_db_line_fire) held_next[recall_db_line_idx] = 1'b1;
    if (victim_valid) held_next[victim_idx] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_busy    <= '0;
      g_held    <= '0;
      g_started <= '0;
      g_fenced  <= '0;
    end else begin
      g_held <= held_next;
      if (recall_fence_valid) g_started[recall_fence_idx] <= 1'b1;
      g_fenced <= g_fenced | recall_fence_clear;
      if (recall_done_valid) g_busy[recall_done_idx] <= 1'b0;
      if (recall_job_fire) granted_job[recall_job_idx] <= 1'b1;
      if (recall_db_line_fire) begin
        g_taken[recall_db_line_idx] <= 1'b1;
        g_line[recall_db_line_idx]  <= recall_db_line_line;
      end
      if (recall_rsp_valid) begin
        g_acks[recall_rsp_idx] <= g_acks[recall_rsp_idx] + 1;
        if (rsp_data) g_data_home[recall_rsp_idx] <= 1'b1;
        else g_no_data[recall_rsp_idx] <= 1'b1;
      end
      if (dat_recall) begin
        if (dat_evt_last) g_beat1[dat_idx] <= 1'b1;
        else g_beat0[dat_idx] <= 1'b1;
      end
      if (recall_write_fire) g_written[recall_write_idx] <= 1'b1;
      if (acc_recall) g_accepted[acc_idx] <= 1'b1;
      if (victim_valid) begin
        g_busy[victim_idx]       <= 1'b1;
        g_unique[victim_idx]     <= victim_state == `BZ_ST_UNIQUE;
        granted_job[victim_idx]  <= 1'b0;
        g_taken[victim_idx]      <= 1'b0;
        g_beat0[victim_idx]      <= 1'b0;
        g_beat1[victim_idx]      <= 1'b0;
        g_no_data[victim_idx]    <= 1'b0;
        g_data_home[victim_idx]  <= 1'b0;
        g_written[victim_idx]    <= 1'b0;
        g_accepted[victim_idx]   <= 1'b0;
        g_started[victim_idx]    <= 1'b0;
        g_fenced[victim_idx]     <= 1'b0;
        g_slice_addr[victim_idx] <= victim_slice_addr;
        g_owed[victim_idx]       <= owed_of(victim_state, victim_sharers);
        g_acks[victim_idx]       <= 0;
      end
    end
  end

  // assumptions of the recall-entry proof
  a_env_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |-> recall_free[victim_idx]);
  a_env_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_rsp_valid |-> g_busy[recall_rsp_idx] && granted_job[recall_rsp_idx] && g_acks[recall_rsp_idx] < g_owed[recall_rsp_idx] &&
      (!rsp_data || g_unique[recall_rsp_idx]));
  a_env_response_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_rsp_valid && !rsp_data |-> !g_beat0[recall_rsp_idx] && !g_beat1[recall_rsp_idx] &&
      !(dat_recall && dat_idx == recall_rsp_idx));
  a_env_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_recall |-> g_busy[dat_idx] && granted_job[dat_idx] && g_held[dat_idx] && !g_no_data[dat_idx] &&
      !(dat_evt_last ? g_beat1[dat_idx] : g_beat0[dat_idx]));
  a_env_accept_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_recall |-> (g_written[acc_idx] || (recall_write_fire && recall_write_idx == acc_idx)) && !g_accepted[acc_idx]);
  a_env_fence_clear_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (recall_fence_clear & ~(g_busy & g_started & ~g_fenced)) == '0);
  a_env_line_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) recall_db_line_fire |-> !recall_db_line_line_held);

  // properties of the recall-entry proof
  a_fence_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_fence_valid |-> g_busy[recall_fence_idx] && g_owed[recall_fence_idx] != 0 && !g_started[recall_fence_idx]);
  a_job_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n) recall_job_fire |-> g_fenced[recall_job_idx]);
  a_line_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n) recall_db_line_fire |-> g_fenced[recall_db_line_idx]);
  a_recall_job_once :
  assert property (@(posedge clk) disable iff (!rst_n) recall_job_fire |-> is_recall(
      recall_job_hid
  ) && g_busy[recall_job_idx] && !granted_job[recall_job_idx] && g_owed[recall_job_idx] != 0);
  a_dirty_job_line_held :
  assert property (@(posedge clk) disable iff (!rst_n) recall_job_fire && g_unique[recall_job_idx] |-> g_held[recall_job_idx]);
  a_drain_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) recall_db_line_fire |-> is_recall(
      recall_db_line_hid
  ) && g_busy[recall_db_line_idx] && g_unique[recall_db_line_idx] && !g_taken[recall_db_line_idx]);
  a_drain_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) recall_write_fire |-> is_recall(
      recall_write_hid
  ) && g_busy[recall_write_idx] && g_beat0[recall_write_idx] && g_beat1[recall_write_idx] &&
      !g_written[recall_write_idx] && g_held[recall_write_idx] && recall_write_release &&
      g_acks[recall_write_idx] == g_owed[recall_write_idx] && recall_write_line ==
      g_line[recall_write_idx] && recall_write_slice_addr == g_slice_addr[recall_write_idx]);
  a_clean_line_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_release_valid |-> recall_release_hit != '0 && (recall_release_hit & (g_beat0 | g_beat1)) == '0);
  a_recall_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_done_valid |-> g_busy[recall_done_idx] && g_acks[recall_done_idx] == g_owed[recall_done_idx] &&
      granted_job[recall_done_idx] == (g_owed[recall_done_idx] != 0) && g_taken[recall_done_idx] == g_unique[recall_done_idx] &&
      !g_held[recall_done_idx] && g_written[recall_done_idx] == (g_beat0[recall_done_idx] && g_beat1[recall_done_idx]) &&
      g_accepted[recall_done_idx] == g_written[recall_done_idx]);
  a_entry_not_reused_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (recall_free & owed) == '0);
  a_victim_covered_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (owed & ~recall_valid) == '0 && slice_addr_covered);

  // Entry progress. The recall-progress proof bounds the age of an entry by the longest stall of
  // each port and the longest wait for the fence, an answer or an acceptance. Here those waits
  // are measured as the run goes, and every entry's age is held to the bound they give.
  logic line_stall;
  logic job_stall;
  logic write_stall;
  logic [RN-1:0] rsp_owed;
  logic [RN-1:0] arrival;
  logic [RN-1:0] accept_owed;
  logic [RN-1:0] accepted_now;
  logic [RN-1:0] fence_owed;
  int line_run;
  int job_run;
  int write_run;
  int line_wait;
  int job_wait;
  int write_wait;
  int rsp_wait;
  int accept_wait;
  int fence_wait;
  int age[RN];
  int quiet[RN];
  int accept_run[RN];
  int fence_run[RN];
  int age_limit[RN];

  assign line_stall  = recall_db_line_valid && !recall_db_line_ready;
  assign job_stall   = recall_job_valid && !recall_job_ready;
  assign write_stall = recall_write_valid && !recall_write_ready;

  always_comb begin
    for (int e = 0; e < RN; e++) begin
      arrival[e] = (recall_rsp_valid && recall_rsp_idx == RW'(e)) || (dat_recall && dat_idx == RW'(e));
      rsp_owed[e] = g_busy[e] && granted_job[e] &&
          (g_acks[e] < g_owed[e] || (g_data_home[e] && !(g_beat0[e] && g_beat1[e])));
      accepted_now[e] = acc_recall && acc_idx == RW'(e);
      accept_owed[e] = g_busy[e] && g_written[e] && !g_accepted[e];
      fence_owed[e] = g_busy[e] && g_started[e] && !g_fenced[e];
      age_limit[e] = fence_wait + 2 + (RN + 1) * (line_wait + job_wait + write_wait + 3) + accept_wait + RN + 2 +
          (rsp_wait + 1) * (g_owed[e] + 2 * g_unique[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_run    <= 0;
      job_run     <= 0;
      write_run   <= 0;
      line_wait   <= 0;
      job_wait    <= 0;
      write_wait  <= 0;
      rsp_wait    <= 0;
      accept_wait <= 0;
      fence_wait  <= 0;
      for (int e = 0; e < RN; e++) begin
        age[e] <= 0;
        quiet[e] <= 0;
        accept_run[e] <= 0;
        fence_run[e] <= 0;
      end
    end else begin
      line_run  <= line_stall ? line_run + 1 : 0;
      job_run   <= job_stall ? job_run + 1 : 0;
      write_run <= write_stall ? write_run + 1 : 0;
      if (line_stall && line_run + 1 > line_wait) line_wait <= line_run + 1;
      if (job_stall && job_run + 1 > job_wait) job_wait <= job_run + 1;
      if (write_stall && write_run + 1 > write_wait) write_wait <= write_run + 1;
      for (int e = 0; e < RN; e++) begin
        if (victim_valid && victim_idx == RW'(e)) age[e] <= 0;
        else if (g_busy[e]) age[e] <= age[e] + 1;
        quiet[e] <= (rsp_owed[e] && !arrival[e]) ? quiet[e] + 1 : 0;
        accept_run[e] <= (accept_owed[e] && !accepted_now[e]) ? accept_run[e] + 1 : 0;
        if (rsp_owed[e] && !arrival[e] && quiet[e] + 1 > rsp_wait) rsp_wait <= quiet[e] + 1;
        if (accept_owed[e] && !accepted_now[e] && accept_run[e] + 1 > accept_wait)
          accept_wait <= accept_run[e] + 1;
        fence_run[e] <= (fence_owed[e] && !recall_fence_clear[e]) ? fence_run[e] + 1 : 0;
        if (fence_owed[e] && !recall_fence_clear[e] && fence_run[e] + 1 > fence_wait)
          fence_wait <= fence_run[e] + 1;
      end
    end
  end

  for (genvar e = 0; e < RN; e++) begin : g_progress
    a_entry_done_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n) g_busy[e] |-> age[e] <= age_limit[e]);
  end

endmodule


bind bz_recall bz_recall_prop_chk u_prop_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .victim_valid           (victim_valid),
    .victim_idx             (victim_idx),
    .victim_slice_addr      (victim_slice_addr),
    .victim_state           (victim_state),
    .victim_sharers         (victim_sharers),
    .recall_fence_valid     (recall_fence_valid),
    .recall_fence_idx       (recall_fence_idx),
    .recall_fence_clear     (recall_fence_clear),
    .recall_free            (recall_free),
    .recall_valid           (recall_valid),
    .recall_slice_addr      (recall_slice_addr),
    .recall_done_valid      (recall_done_valid),
    .recall_done_idx        (recall_done_idx),
    .recall_job_valid       (recall_job_valid),
    .recall_job_ready       (recall_job_ready),
    .recall_job_hid         (recall_job_hid),
    .recall_rsp_valid       (recall_rsp_valid),
    .recall_rsp_idx         (recall_rsp_idx),
    .recall_rsp_flit        (recall_rsp_flit),
    .recall_db_line_valid   (recall_db_line_valid),
    .recall_db_line_ready   (recall_db_line_ready),
    .recall_db_line_hid     (recall_db_line_hid),
    .recall_db_line_line    (recall_db_line_line),
    .dat_evt_valid          (dat_evt_valid),
    .dat_evt_hid            (dat_evt_hid),
    .dat_evt_last           (dat_evt_last),
    .recall_release_valid   (recall_release_valid),
    .recall_release_line    (recall_release_line),
    .recall_write_valid     (recall_write_valid),
    .recall_write_ready     (recall_write_ready),
    .recall_write_hid       (recall_write_hid),
    .recall_write_slice_addr(recall_write_slice_addr),
    .recall_write_line      (recall_write_line),
    .recall_write_release   (recall_write_release),
    .wr_accept_valid        (wr_accept_valid),
    .wr_accept_hid          (wr_accept_hid)
);
