`include "bz_defs.vh"

module bz_recall_entries_fv (
    input wire                        clk,
    input wire [     `BZ_SLICE_W-1:0] slice_id,
    input wire                        victim_valid,
    input wire [ `BZ_RECALL_BITS-1:0] victim_idx,
    input wire [`BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    input wire [        `BZ_ST_W-1:0] victim_state,
    input wire [   `BZ_SHARERS_W-1:0] victim_sharers,
    input wire [    `BZ_RECALL_N-1:0] recall_fence_clear,
    input wire                        recall_job_ready,
    input wire                        recall_rsp_valid,
    input wire [ `BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input wire [       `BZ_RSP_W-1:0] recall_rsp_flit,
    input wire                        recall_db_line_ready,
    input wire [        `BZ_DB_W-1:0] recall_db_line_line,
    input wire                        dat_evt_valid,
    input wire [       `BZ_HID_W-1:0] dat_evt_hid,
    input wire [     `BZ_DATOP_W-1:0] dat_evt_op,
    input wire [     `BZ_AGENT_W-1:0] dat_evt_node,
    input wire                        dat_evt_last,
    input wire [    `BZ_DATA_W/2-1:0] dat_evt_data0,
    input wire                        recall_write_ready,
    input wire                        wr_accept_valid,
    input wire [       `BZ_HID_W-1:0] wr_accept_hid,
    input wire                        wr_done_valid,
    input wire [       `BZ_HID_W-1:0] wr_done_hid,
    input wire                        wr_done_err
);

  localparam RN = `BZ_RECALL_N;
  localparam RW = `BZ_RECALL_BITS;
  localparam SW = `BZ_SLICE_ADDR_W;
  localparam CW = `BZ_SNPCNT_W;
  localparam DW = `BZ_DB_W;
  localparam HW = `BZ_HID_W;

  // entry states of the unit
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LINE = 4'd1;
  localparam [3:0] S_LINE_REQ = 4'd2;
  localparam [3:0] S_JOB = 4'd3;
  localparam [3:0] S_ACK = 4'd4;
  localparam [3:0] S_WRITE = 4'd5;
  localparam [3:0] S_ACCEPT = 4'd6;
  localparam [3:0] S_RELEASE = 4'd7;
  localparam [3:0] S_DONE = 4'd8;
  localparam [3:0] S_FENCE = 4'd9;

  // reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire recall_fence_valid;
  wire [RW-1:0] recall_fence_idx;
  wire [RN-1:0] recall_free;
  wire [RN-1:0] recall_valid;
  wire [RN*SW-1:0] recall_slice_addr;
  wire recall_done_valid;
  wire [RW-1:0] recall_done_idx;
  wire recall_job_valid;
  wire [HW-1:0] recall_job_hid;
  wire [`BZ_LA_W-1:0] recall_job_la;
  wire [`BZ_SNPOP_W-1:0] recall_job_op;
  wire recall_job_coarse;
  wire [`BZ_AGENT_W-1:0] recall_job_ptr0;
  wire recall_job_ptr0_valid;
  wire [`BZ_AGENT_W-1:0] recall_job_ptr1;
  wire recall_job_ptr1_valid;
  wire [`BZ_GROUPS-1:0] recall_job_vector;
  wire [`BZ_AGENT_W-1:0] recall_job_exclude;
  wire recall_job_exclude_valid;
  wire [RN-1:0] recall_expect;
  wire recall_db_line_valid;
  wire [HW-1:0] recall_db_line_hid;
  wire recall_release_valid;
  wire [DW-1:0] recall_release_line;
  wire recall_write_valid;
  wire [HW-1:0] recall_write_hid;
  wire [SW-1:0] recall_write_slice_addr;
  wire [DW-1:0] recall_write_line;
  wire recall_write_release;

  bz_recall u_recall (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slice_id                (slice_id),
      .victim_valid            (victim_valid),
      .victim_idx              (victim_idx),
      .victim_slice_addr       (victim_slice_addr),
      .victim_state            (victim_state),
      .victim_sharers          (victim_sharers),
      .recall_fence_valid      (recall_fence_valid),
      .recall_fence_idx        (recall_fence_idx),
      .recall_fence_clear      (recall_fence_clear),
      .recall_free             (recall_free),
      .recall_valid            (recall_valid),
      .recall_slice_addr       (recall_slice_addr),
      .recall_done_valid       (recall_done_valid),
      .recall_done_idx         (recall_done_idx),
      .recall_job_valid        (recall_job_valid),
      .recall_job_ready        (recall_job_ready),
      .recall_job_hid          (recall_job_hid),
      .recall_job_la           (recall_job_la),
      .recall_job_op           (recall_job_op),
      .recall_job_coarse       (recall_job_coarse),
      .recall_job_ptr0         (recall_job_ptr0),
      .recall_job_ptr0_valid   (recall_job_ptr0_valid),
      .recall_job_ptr1         (recall_job_ptr1),
      .recall_job_ptr1_valid   (recall_job_ptr1_valid),
      .recall_job_vector       (recall_job_vector),
      .recall_job_exclude      (recall_job_exclude),
      .recall_job_exclude_valid(recall_job_exclude_valid),
      .recall_rsp_valid        (recall_rsp_valid),
      .recall_rsp_idx          (recall_rsp_idx),
      .recall_rsp_flit         (recall_rsp_flit),
      .recall_expect           (recall_expect),
      .recall_db_line_valid    (recall_db_line_valid),
      .recall_db_line_ready    (recall_db_line_ready),
      .recall_db_line_hid      (recall_db_line_hid),
      .recall_db_line_line     (recall_db_line_line),
      .dat_evt_valid           (dat_evt_valid),
      .dat_evt_hid             (dat_evt_hid),
      .dat_evt_op              (dat_evt_op),
      .dat_evt_node            (dat_evt_node),
      .dat_evt_last            (dat_evt_last),
      .dat_evt_data0           (dat_evt_data0),
      .recall_release_valid    (recall_release_valid),
      .recall_release_line     (recall_release_line),
      .recall_write_valid      (recall_write_valid),
      .recall_write_ready      (recall_write_ready),
      .recall_write_hid        (recall_write_hid),
      .recall_write_slice_addr (recall_write_slice_addr),
      .recall_write_line       (recall_write_line),
      .recall_write_release    (recall_write_release),
      .wr_accept_valid         (wr_accept_valid),
      .wr_accept_hid           (wr_accept_hid),
      .wr_done_valid           (wr_done_valid),
      .wr_done_hid             (wr_done_hid),
      .wr_done_err             (wr_done_err)
  );

  // snoops owed by a victim, one per distinct pointer and four per group
  function automatic [CW-1:0] owed_of;
    input [`BZ_ST_W-1:0] st;
    input [`BZ_SHARERS_W-1:0] sharers;
    integer g;
    begin
      owed_of = {CW{1'b0}};
      if (st == `BZ_ST_UNIQUE) owed_of = 1;
      if (st == `BZ_ST_PTR)
        owed_of = (sharers[`BZ_SHARERS_PTR1_V] && (sharers[`BZ_SHARERS_PTR1] != sharers[`BZ_SHARERS_PTR0])) ? 2 : 1;
      if (st == `BZ_ST_COARSE) begin
        for (g = 0; g < `BZ_GROUPS; g = g + 1) begin
          if (sharers[g]) owed_of = owed_of + 4;
        end
      end
    end
  endfunction

  function automatic is_recall;
    input [HW-1:0] hid;
    begin
      is_recall = hid[HW-1] && (hid[HW-2:RW] == 0);
    end
  endfunction

  wire recall_job_fire = recall_job_valid && recall_job_ready;
  wire recall_db_line_fire = recall_db_line_valid && recall_db_line_ready;
  wire recall_write_fire = recall_write_valid && recall_write_ready;
  wire [RW-1:0] recall_job_idx = recall_job_hid[RW-1:0];
  wire [RW-1:0] recall_db_line_idx = recall_db_line_hid[RW-1:0];
  wire [RW-1:0] recall_write_idx = recall_write_hid[RW-1:0];
  wire [RW-1:0] dat_idx = dat_evt_hid[RW-1:0];
  wire [RW-1:0] acc_idx = wr_accept_hid[RW-1:0];
  wire dat_recall = dat_evt_valid && is_recall(dat_evt_hid);
  wire acc_recall = wr_accept_valid && is_recall(wr_accept_hid);
  wire rsp_data = recall_rsp_flit[`BZ_RSP_DATA_HOME];

  // ghost state of each victim
  reg [RN-1:0] g_busy;
  reg [RN-1:0] g_unique;
  reg [RN-1:0] granted_job;
  reg [RN-1:0] g_taken;
  reg [RN-1:0] g_held;
  reg [RN-1:0] g_beat0;
  reg [RN-1:0] g_beat1;
  reg [RN-1:0] g_data_home;
  reg [RN-1:0] g_no_data;
  reg [RN-1:0] g_written;
  reg [RN-1:0] g_accepted;
  reg [RN-1:0] g_started;
  reg [RN-1:0] g_fenced;
  reg [SW-1:0] g_slice_addr[0:RN-1];
  reg [DW-1:0] g_line[0:RN-1];
  reg [CW-1:0] g_owed[0:RN-1];
  reg [CW-1:0] g_acks[0:RN-1];

  // an entry owes its work from the victim to its completion report
  wire [RN-1:0] done_hot = recall_done_valid ? ({{(RN - 1) {1'b0}}, 1'b1} << recall_done_idx) : {RN{1'b0}};
  wire [RN-1:0] owed = g_busy & ~done_hot;

  // the released line belongs to the entry that holds it
  reg [RN-1:0] recall_release_hit;
  reg recall_db_line_line_held;
  reg slice_addr_covered;
  integer f;
  always @* begin
    recall_db_line_line_held = 1'b0;
    slice_addr_covered = 1'b1;
    for (f = 0; f < RN; f = f + 1) begin
      recall_release_hit[f] = g_busy[f] && g_held[f] && g_line[f] == recall_release_line;
      if (g_busy[f] && g_held[f] && g_line[f] == recall_db_line_line)
        recall_db_line_line_held = 1'b1;
      if (owed[f] && recall_slice_addr[f*SW+:SW] != g_slice_addr[f]) slice_addr_covered = 1'b0;
    end
  end

  integer c;

  // environment: the filter pipeline takes a free entry, the fence clears only an entry that asked
  // for it, responses and data answer the job, the data buffer hands out a line no entry holds,
  // and the memory port accepts a write it was given
  always @* begin
    if (rst_n) begin
      if (victim_valid) assume (recall_free[victim_idx]);
      if (recall_rsp_valid) begin
        assume (g_busy[recall_rsp_idx] && granted_job[recall_rsp_idx] && g_acks[recall_rsp_idx] < g_owed[recall_rsp_idx]);
        assume (!rsp_data || g_unique[recall_rsp_idx]);
        assume (rsp_data || !(g_beat0[recall_rsp_idx] || g_beat1[recall_rsp_idx] || (dat_recall && dat_idx == recall_rsp_idx)));
      end
      if (dat_recall) begin
        assume (g_busy[dat_idx] && granted_job[dat_idx] && g_held[dat_idx] && !g_no_data[dat_idx]);
        assume (dat_evt_last ? !g_beat1[dat_idx] : !g_beat0[dat_idx]);
      end
      if (acc_recall)
        assume ((g_written[acc_idx] || (recall_write_fire && recall_write_idx == acc_idx)) && !g_accepted[acc_idx]);
      if (recall_db_line_fire) assume (!recall_db_line_line_held);
      for (c = 0; c < RN; c = c + 1) begin
        if (recall_fence_clear[c]) assume (g_busy[c] && g_started[c] && !g_fenced[c]);
      end
    end
  end

  // a line is held from its take until the drain write or the release gives it back
  reg [RN-1:0] held_next;
  always @* begin
    held_next = g_held;
    if (recall_release_valid) held_next = held_next & ~recall_release_hit;
    if (recall_write_fire && recall_write_release) held_next[recall_write_idx] = 1'b0;
    if (recall_db_line_fire) held_next[recall_db_line_idx] = 1'b1;
    if (victim_valid) held_next[victim_idx] = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g_busy    <= {RN{1'b0}};
      g_held    <= {RN{1'b0}};
      g_started <= {RN{1'b0}};
      g_fenced  <= {RN{1'b0}};
    end else begin
      if (recall_done_valid) g_busy[recall_done_idx] <= 1'b0;
      if (recall_job_fire) granted_job[recall_job_idx] <= 1'b1;
      if (recall_db_line_fire) begin
        g_taken[recall_db_line_idx] <= 1'b1;
        g_line[recall_db_line_idx]  <= recall_db_line_line;
      end
      if (recall_rsp_valid) begin
        g_acks[recall_rsp_idx] <= g_acks[recall_rsp_idx] + 1'b1;
        if (rsp_data) g_data_home[recall_rsp_idx] <= 1'b1;
        else g_no_data[recall_rsp_idx] <= 1'b1;
      end
      if (dat_recall) begin
        if (dat_evt_last) g_beat1[dat_idx] <= 1'b1;
        else g_beat0[dat_idx] <= 1'b1;
      end
      if (recall_write_fire) g_written[recall_write_idx] <= 1'b1;
      if (acc_recall) g_accepted[acc_idx] <= 1'b1;
      if (recall_fence_valid) g_started[recall_fence_idx] <= 1'b1;
      g_fenced <= g_fenced | recall_fence_clear;
      g_held <= held_next;
      if (victim_valid) begin
        g_busy[victim_idx]       <= 1'b1;
        g_unique[victim_idx]     <= victim_state == `BZ_ST_UNIQUE;
        granted_job[victim_idx]  <= 1'b0;
        g_taken[victim_idx]      <= 1'b0;
        g_beat0[victim_idx]      <= 1'b0;
        g_beat1[victim_idx]      <= 1'b0;
        g_data_home[victim_idx]  <= 1'b0;
        g_no_data[victim_idx]    <= 1'b0;
        g_written[victim_idx]    <= 1'b0;
        g_accepted[victim_idx]   <= 1'b0;
        g_started[victim_idx]    <= 1'b0;
        g_fenced[victim_idx]     <= 1'b0;
        g_slice_addr[victim_idx] <= victim_slice_addr;
        g_owed[victim_idx]       <= owed_of(victim_state, victim_sharers);
        g_acks[victim_idx]       <= {CW{1'b0}};
      end
    end
  end

  // properties
  // A victim that owes snoops asks for the fence exactly once, and sends its job and takes its
  // data-buffer line only after the fence has cleared it.
  always @* begin
    if (rst_n) begin
      fence_start_once :
      assert (!recall_fence_valid || (g_busy[recall_fence_idx] && g_owed[recall_fence_idx] != 0 &&
                                      !g_started[recall_fence_idx]));
      job_after_fence : assert (!recall_job_fire || g_fenced[recall_job_idx]);
      line_after_fence : assert (!recall_db_line_fire || g_fenced[recall_db_line_idx]);
    end
  end

  // A victim is back-invalidated by exactly one snoop job with every ack counted, and a dirty one
  // is drained by exactly one memory write that is accepted, before its entry reports done. The
  // entry stays busy and covers the victim line until that report, so it is never reused early.
  always @* begin
    if (rst_n) begin
      recall_job_once :
      assert (!recall_job_fire || (is_recall(
          recall_job_hid
      ) && g_busy[recall_job_idx] && !granted_job[recall_job_idx] && g_owed[recall_job_idx] != 0));
      dirty_job_line_held :
      assert (!recall_job_fire || !g_unique[recall_job_idx] || g_held[recall_job_idx]);
      drain_line_once :
      assert (!recall_db_line_fire || (is_recall(
          recall_db_line_hid
      ) && g_busy[recall_db_line_idx] && g_unique[recall_db_line_idx] &&
          !g_taken[recall_db_line_idx]));
      drain_write_once :
      assert (!recall_write_fire || (is_recall(
          recall_write_hid
      ) && g_busy[recall_write_idx] && g_beat0[recall_write_idx] && g_beat1[recall_write_idx] &&
          !g_written[recall_write_idx] && g_held[recall_write_idx] && recall_write_release &&
          g_acks[recall_write_idx] == g_owed[recall_write_idx] && recall_write_line ==
          g_line[recall_write_idx] && recall_write_slice_addr == g_slice_addr[recall_write_idx]));
      clean_line_release_once :
      assert (!recall_release_valid || (recall_release_hit != 0 && (recall_release_hit & (g_beat0 | g_beat1)) == 0));
      recall_done_once :
      assert (!recall_done_valid || (g_busy[recall_done_idx] && g_acks[recall_done_idx] == g_owed[recall_done_idx] &&
                                  granted_job[recall_done_idx] == (g_owed[recall_done_idx] != 0) &&
                                  g_taken[recall_done_idx] == g_unique[recall_done_idx] && !g_held[recall_done_idx] &&
                                  g_written[recall_done_idx] == (g_beat0[recall_done_idx] && g_beat1[recall_done_idx]) &&
                                  g_accepted[recall_done_idx] == g_written[recall_done_idx]));
      entry_not_reused_while_owed : assert ((recall_free & owed) == 0);
      victim_covered_while_owed : assert ((owed & ~recall_valid) == 0 && slice_addr_covered);
    end
  end

  // inductive strengthening: each entry's state agrees with its victim's ghost
  wire [RN*4-1:0] st_flat = u_recall.state_reg;
  wire [RN*CW-1:0] acks_flat = u_recall.acks_reg;
  wire [RN*DW-1:0] line_flat = u_recall.line_reg;
  wire [RN*2-1:0] beats_flat = u_recall.beats_reg;
  wire [RN*`BZ_ST_W-1:0] vstate_flat = u_recall.victim_state_reg;
  wire [RN-1:0] has_line = u_recall.has_line_reg;
  wire [RN-1:0] data_exp = u_recall.data_expect_reg;
  wire recall_db_line_v = u_recall.recall_db_line_valid_reg;
  wire [RW-1:0] recall_db_line_i = u_recall.recall_db_line_idx_reg;
  wire recall_job_v = u_recall.recall_job_valid_reg;
  wire [RW-1:0] recall_job_i = u_recall.recall_job_idx_reg;
  wire recall_write_v = u_recall.recall_write_valid_reg;
  wire [RW-1:0] recall_write_i = u_recall.recall_write_idx_reg;
  wire recall_release_v = u_recall.recall_release_valid_reg;
  wire [DW-1:0] recall_release_l = u_recall.recall_release_line_reg;
  wire done_v = u_recall.done_valid_reg;
  wire [RW-1:0] done_i = u_recall.done_idx_reg;
  wire recall_fence_v = u_recall.fence_valid_reg;
  wire [RW-1:0] recall_fence_i = u_recall.fence_idx_reg;

  reg [3:0] st[0:RN-1];
  reg [1:0] beats[0:RN-1];
  integer a;
  integer b;
  always @* begin
    for (a = 0; a < RN; a = a + 1) begin
      st[a] = st_flat[a*4+:4];
      beats[a] = beats_flat[a*2+:2];
    end
  end

  always @* begin
    if (rst_n) begin
      assert (recall_free == ~recall_valid);
      if (recall_db_line_v) assert (st[recall_db_line_i] == S_LINE_REQ);
      if (recall_job_v) assert (st[recall_job_i] == S_ACK && !granted_job[recall_job_i]);
      if (recall_write_v) begin
        assert (st[recall_write_i] == S_ACCEPT && !g_written[recall_write_i]);
        assert (u_recall.recall_write_line_reg == g_line[recall_write_i] && u_recall.recall_write_slice_addr_reg == g_slice_addr[recall_write_i]);
      end
      if (recall_release_v) assert (recall_release_hit != 0);
      if (done_v) assert (st[done_i] == S_IDLE && g_busy[done_i]);
      for (a = 0; a < RN; a = a + 1) begin
        assert (recall_valid[a] == (st[a] != S_IDLE));
        assert (st[a] <= S_DONE || st[a] == S_FENCE);
        if (st[a] != S_IDLE) assert (g_busy[a]);
        if (st[a] == S_IDLE && g_busy[a]) assert (done_v && done_i == a);
        if (g_busy[a]) begin
          assert (u_recall.slice_addr_reg[a*SW+:SW] == g_slice_addr[a]);
          assert (g_unique[a] == (vstate_flat[a*`BZ_ST_W+:`BZ_ST_W] == `BZ_ST_UNIQUE));
          assert (g_acks[a] <= g_owed[a]);
          assert (has_line[a] == g_taken[a]);
          assert (!g_unique[a] || g_owed[a] == 1);
          assert (!g_taken[a] || g_unique[a]);
          assert (!g_held[a] || g_taken[a]);
          assert (!g_held[a] || line_flat[a*DW+:DW] == g_line[a]);
          assert (!(g_beat0[a] || g_beat1[a]) || (granted_job[a] && g_taken[a] && !g_no_data[a]));
          assert (!(g_data_home[a] && g_no_data[a]));
          assert (!(g_data_home[a] || g_no_data[a]) || g_acks[a] != 0);
          assert (!g_data_home[a] || g_unique[a]);
          assert (!g_unique[a] || (g_acks[a] != 0) == (g_data_home[a] || g_no_data[a]));
          if (st[a] == S_RELEASE || (st[a] == S_DONE && g_held[a])) assert (g_no_data[a]);
          assert (!g_written[a] || (g_beat0[a] && g_beat1[a] && !g_held[a]));
          assert (!g_accepted[a] || g_written[a]);
          assert (granted_job[a] || g_acks[a] == 0);
          assert (!g_fenced[a] || g_started[a]);
          assert ((recall_fence_v && recall_fence_i == a) == (st[a] == S_FENCE && !g_started[a]));
          if (st[a] == S_FENCE) begin
            assert (g_owed[a] != 0 && !g_fenced[a] && !g_taken[a] && !g_held[a] && !granted_job[a]);
            assert (acks_flat[a*CW+:CW] == g_owed[a] && !data_exp[a] && beats[a] == 0);
          end else if (st[a] != S_IDLE && st[a] != S_DONE) begin
            assert (g_fenced[a]);
          end
          if (st[a] == S_DONE || st[a] == S_IDLE) assert (g_started[a] == (g_owed[a] != 0) && g_fenced[a] == g_started[a]);
          if (st[a] != S_IDLE && st[a] <= S_ACK) begin
            assert (acks_flat[a*CW+:CW] == g_owed[a] - g_acks[a]);
            assert (data_exp[a] == g_data_home[a]);
            assert (beats[a] == g_beat0[a] + g_beat1[a]);
          end
          if (st[a] == S_LINE || st[a] == S_LINE_REQ) begin
            assert (g_unique[a] && !g_taken[a] && !granted_job[a] && (recall_db_line_v && recall_db_line_i == a) == (st[a] == S_LINE_REQ));
          end
          if (st[a] == S_JOB || st[a] == S_ACK) begin
            assert (g_owed[a] != 0 && (!g_unique[a] || g_held[a]) && !g_written[a]);
          end
          if (st[a] == S_JOB) assert (!granted_job[a] && !(recall_job_v && recall_job_i == a));
          if (st[a] == S_ACK) assert ((recall_job_v && recall_job_i == a) == !granted_job[a]);
          if ((st[a] >= S_WRITE && st[a] <= S_DONE) || st[a] == S_IDLE) begin
            assert (granted_job[a] == (g_owed[a] != 0) && g_acks[a] == g_owed[a]);
            assert (g_taken[a] == g_unique[a]);
          end
          if (st[a] == S_WRITE || st[a] == S_ACCEPT) begin
            assert (g_unique[a] && g_beat0[a] && g_beat1[a] && !g_accepted[a]);
            assert ((recall_write_v && recall_write_i == a) == (st[a] == S_ACCEPT && !g_written[a]));
          end
          if (st[a] == S_WRITE) assert (!g_written[a] && g_held[a]);
          if (st[a] == S_ACCEPT) assert (g_held[a] == !g_written[a]);
          if (st[a] == S_RELEASE)
            assert (g_held[a] && !g_beat0[a] && !g_beat1[a] && !(recall_release_v && recall_release_l == g_line[a]));
          if (st[a] == S_DONE || st[a] == S_IDLE) begin
            assert (g_written[a] == (g_beat0[a] && g_beat1[a]) && g_accepted[a] == g_written[a]);
            assert (!g_held[a] || (st[a] == S_DONE && recall_release_v && recall_release_l == g_line[a]));
            assert (!g_held[a] || !(g_beat0[a] || g_beat1[a]));
          end
        end
        if (recall_release_v && recall_release_hit[a]) assert (st[a] == S_DONE);
        if (!g_busy[a]) begin
          assert (st[a] == S_IDLE && !g_held[a] && !(recall_job_v && recall_job_i == a) && !(recall_db_line_v && recall_db_line_i == a));
          assert (!(recall_write_v && recall_write_i == a) && !(done_v && done_i == a));
          assert (!(recall_fence_v && recall_fence_i == a));
        end
        for (b = 0; b < RN; b = b + 1) begin
          if (a != b && g_busy[a] && g_busy[b] && g_held[a] && g_held[b])
            assert (g_line[a] != g_line[b]);
        end
      end
    end
  end

endmodule
