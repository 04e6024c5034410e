`include "bz_defs.vh"

module bz_rcl_entries_fv (
    input wire                    clk,
    input wire [ `BZ_SLICE_W-1:0] slice_id,
    input wire                    vic_valid,
    input wire [`BZ_RCL_BITS-1:0] vic_idx,
    input wire [   `BZ_SLA_W-1:0] vic_sla,
    input wire [    `BZ_ST_W-1:0] vic_state,
    input wire [   `BZ_SHR_W-1:0] vic_shr,
    input wire                    rj_ready,
    input wire                    rcl_rsp_valid,
    input wire [`BZ_RCL_BITS-1:0] rcl_rsp_idx,
    input wire [   `BZ_RSP_W-1:0] rcl_rsp_flit,
    input wire                    rdb_ready,
    input wire [    `BZ_DB_W-1:0] rdb_line,
    input wire                    dat_evt_valid,
    input wire [   `BZ_HID_W-1:0] dat_evt_hid,
    input wire [ `BZ_DATOP_W-1:0] dat_evt_op,
    input wire [ `BZ_AGENT_W-1:0] dat_evt_node,
    input wire                    dat_evt_last,
    input wire [`BZ_DATA_W/2-1:0] dat_evt_data0,
    input wire                    rwr_ready,
    input wire                    wr_acc_valid,
    input wire [   `BZ_HID_W-1:0] wr_acc_hid,
    input wire                    wr_done_valid,
    input wire [   `BZ_HID_W-1:0] wr_done_hid,
    input wire                    wr_done_err
);

  localparam RN = `BZ_RCL_N;
  localparam RW = `BZ_RCL_BITS;
  localparam SW = `BZ_SLA_W;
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

  // reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [RN-1:0] rcl_free;
  wire [RN-1:0] rcl_valid;
  wire [RN*SW-1:0] rcl_sla;
  wire rcl_done_valid;
  wire [RW-1:0] rcl_done_idx;
  wire rj_valid;
  wire [HW-1:0] rj_hid;
  wire [`BZ_LA_W-1:0] rj_la;
  wire [`BZ_SNPOP_W-1:0] rj_op;
  wire rj_coarse;
  wire [`BZ_AGENT_W-1:0] rj_ptr0;
  wire rj_ptr0_v;
  wire [`BZ_AGENT_W-1:0] rj_ptr1;
  wire rj_ptr1_v;
  wire [`BZ_GROUPS-1:0] rj_vec;
  wire [`BZ_AGENT_W-1:0] rj_excl;
  wire rj_excl_v;
  wire [RN-1:0] rcl_expect;
  wire rdb_valid;
  wire [HW-1:0] rdb_hid;
  wire rrel_valid;
  wire [DW-1:0] rrel_line;
  wire rwr_valid;
  wire [HW-1:0] rwr_hid;
  wire [SW-1:0] rwr_sla;
  wire [DW-1:0] rwr_line;
  wire rwr_release;

  bz_recall u_recall (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .vic_valid     (vic_valid),
      .vic_idx       (vic_idx),
      .vic_sla       (vic_sla),
      .vic_state     (vic_state),
      .vic_shr       (vic_shr),
      .rcl_free      (rcl_free),
      .rcl_valid     (rcl_valid),
      .rcl_sla       (rcl_sla),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .rj_valid      (rj_valid),
      .rj_ready      (rj_ready),
      .rj_hid        (rj_hid),
      .rj_la         (rj_la),
      .rj_op         (rj_op),
      .rj_coarse     (rj_coarse),
      .rj_ptr0       (rj_ptr0),
      .rj_ptr0_v     (rj_ptr0_v),
      .rj_ptr1       (rj_ptr1),
      .rj_ptr1_v     (rj_ptr1_v),
      .rj_vec        (rj_vec),
      .rj_excl       (rj_excl),
      .rj_excl_v     (rj_excl_v),
      .rcl_rsp_valid (rcl_rsp_valid),
      .rcl_rsp_idx   (rcl_rsp_idx),
      .rcl_rsp_flit  (rcl_rsp_flit),
      .rcl_expect    (rcl_expect),
      .rdb_valid     (rdb_valid),
      .rdb_ready     (rdb_ready),
      .rdb_hid       (rdb_hid),
      .rdb_line      (rdb_line),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_node  (dat_evt_node),
      .dat_evt_last  (dat_evt_last),
      .dat_evt_data0 (dat_evt_data0),
      .rrel_valid    (rrel_valid),
      .rrel_line     (rrel_line),
      .rwr_valid     (rwr_valid),
      .rwr_ready     (rwr_ready),
      .rwr_hid       (rwr_hid),
      .rwr_sla       (rwr_sla),
      .rwr_line      (rwr_line),
      .rwr_release   (rwr_release),
      .wr_acc_valid  (wr_acc_valid),
      .wr_acc_hid    (wr_acc_hid),
      .wr_done_valid (wr_done_valid),
      .wr_done_hid   (wr_done_hid),
      .wr_done_err   (wr_done_err)
  );

  // snoops owed by a victim, one per pointer and four per group
  function automatic [CW-1:0] owed_of;
    input [`BZ_ST_W-1:0] st;
    input [`BZ_SHR_W-1:0] shr;
    integer g;
    begin
      owed_of = {CW{1'b0}};
      if (st == `BZ_ST_UNIQUE) owed_of = 1;
      if (st == `BZ_ST_PTR) owed_of = shr[`BZ_SHR_PTR1_V] ? 2 : 1;
      if (st == `BZ_ST_COARSE) begin
        for (g = 0; g < `BZ_GROUPS; g = g + 1) begin
          if (shr[g]) owed_of = owed_of + 4;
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

  wire rj_fire = rj_valid && rj_ready;
  wire rdb_fire = rdb_valid && rdb_ready;
  wire rwr_fire = rwr_valid && rwr_ready;
  wire [RW-1:0] rj_idx = rj_hid[RW-1:0];
  wire [RW-1:0] rdb_idx = rdb_hid[RW-1:0];
  wire [RW-1:0] rwr_idx = rwr_hid[RW-1:0];
  wire [RW-1:0] dat_idx = dat_evt_hid[RW-1:0];
  wire [RW-1:0] acc_idx = wr_acc_hid[RW-1:0];
  wire dat_recall = dat_evt_valid && is_recall(dat_evt_hid);
  wire acc_recall = wr_acc_valid && is_recall(wr_acc_hid);
  wire rsp_data = rcl_rsp_flit[`BZ_RSP_DATA_HOME];

  // ghost state of each victim
  reg [RN-1:0] g_busy;
  reg [RN-1:0] g_unique;
  reg [RN-1:0] g_job;
  reg [RN-1:0] g_taken;
  reg [RN-1:0] g_held;
  reg [RN-1:0] g_beat0;
  reg [RN-1:0] g_beat1;
  reg [RN-1:0] g_data_home;
  reg [RN-1:0] g_no_data;
  reg [RN-1:0] g_written;
  reg [RN-1:0] g_accepted;
  reg [SW-1:0] g_sla[0:RN-1];
  reg [DW-1:0] g_line[0:RN-1];
  reg [CW-1:0] g_owed[0:RN-1];
  reg [CW-1:0] g_acks[0:RN-1];

  // an entry owes its work from the victim to its completion report
  wire [RN-1:0] done_hot = rcl_done_valid ? ({{(RN - 1) {1'b0}}, 1'b1} << rcl_done_idx) : {RN{1'b0}};
  wire [RN-1:0] owed = g_busy & ~done_hot;

  // the released line belongs to the entry that holds it
  reg [RN-1:0] rrel_hit;
  reg rdb_line_held;
  reg sla_covered;
  integer f;
  always @* begin
    rdb_line_held = 1'b0;
    sla_covered   = 1'b1;
    for (f = 0; f < RN; f = f + 1) begin
      rrel_hit[f] = g_busy[f] && g_held[f] && g_line[f] == rrel_line;
      if (g_busy[f] && g_held[f] && g_line[f] == rdb_line) rdb_line_held = 1'b1;
      if (owed[f] && rcl_sla[f*SW+:SW] != g_sla[f]) sla_covered = 1'b0;
    end
  end

  // environment: the filter pipeline takes a free entry, responses and data answer the job, the
  // data buffer hands out a line no entry holds, and the memory port accepts a write it was given
  always @* begin
    if (rst_n) begin
      if (vic_valid) assume (rcl_free[vic_idx]);
      if (rcl_rsp_valid) begin
        assume (g_busy[rcl_rsp_idx] && g_job[rcl_rsp_idx] && g_acks[rcl_rsp_idx] < g_owed[rcl_rsp_idx]);
        assume (!rsp_data || g_unique[rcl_rsp_idx]);
        assume (rsp_data || !(g_beat0[rcl_rsp_idx] || g_beat1[rcl_rsp_idx] || (dat_recall && dat_idx == rcl_rsp_idx)));
      end
      if (dat_recall) begin
        assume (g_busy[dat_idx] && g_job[dat_idx] && g_held[dat_idx] && !g_no_data[dat_idx]);
        assume (dat_evt_last ? !g_beat1[dat_idx] : !g_beat0[dat_idx]);
      end
      if (acc_recall)
        assume ((g_written[acc_idx] || (rwr_fire && rwr_idx == acc_idx)) && !g_accepted[acc_idx]);
      if (rdb_fire) assume (!rdb_line_held);
    end
  end

  // a line is held from its take until the drain write or the release gives it back
  reg [RN-1:0] held_next;
  always @* begin
    held_next = g_held;
    if (rrel_valid) held_next = held_next & ~rrel_hit;
    if (rwr_fire && rwr_release) held_next[rwr_idx] = 1'b0;
    if (rdb_fire) held_next[rdb_idx] = 1'b1;
    if (vic_valid) held_next[vic_idx] = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g_busy <= {RN{1'b0}};
      g_held <= {RN{1'b0}};
    end else begin
      if (rcl_done_valid) g_busy[rcl_done_idx] <= 1'b0;
      if (rj_fire) g_job[rj_idx] <= 1'b1;
      if (rdb_fire) begin
        g_taken[rdb_idx] <= 1'b1;
        g_line[rdb_idx]  <= rdb_line;
      end
      if (rcl_rsp_valid) begin
        g_acks[rcl_rsp_idx] <= g_acks[rcl_rsp_idx] + 1'b1;
        if (rsp_data) g_data_home[rcl_rsp_idx] <= 1'b1;
        else g_no_data[rcl_rsp_idx] <= 1'b1;
      end
      if (dat_recall) begin
        if (dat_evt_last) g_beat1[dat_idx] <= 1'b1;
        else g_beat0[dat_idx] <= 1'b1;
      end
      if (rwr_fire) g_written[rwr_idx] <= 1'b1;
      if (acc_recall) g_accepted[acc_idx] <= 1'b1;
      g_held <= held_next;
      if (vic_valid) begin
        g_busy[vic_idx]      <= 1'b1;
        g_unique[vic_idx]    <= vic_state == `BZ_ST_UNIQUE;
        g_job[vic_idx]       <= 1'b0;
        g_taken[vic_idx]     <= 1'b0;
        g_beat0[vic_idx]     <= 1'b0;
        g_beat1[vic_idx]     <= 1'b0;
        g_data_home[vic_idx] <= 1'b0;
        g_no_data[vic_idx]   <= 1'b0;
        g_written[vic_idx]   <= 1'b0;
        g_accepted[vic_idx]  <= 1'b0;
        g_sla[vic_idx]       <= vic_sla;
        g_owed[vic_idx]      <= owed_of(vic_state, vic_shr);
        g_acks[vic_idx]      <= {CW{1'b0}};
      end
    end
  end

  // properties
  // A victim is back-invalidated by exactly one snoop job with every ack counted, and a dirty one
  // is drained by exactly one memory write that is accepted, before its entry reports done. The
  // entry stays busy and covers the victim line until that report, so it is never reused early.
  always @* begin
    if (rst_n) begin
      recall_job_once :
      assert (!rj_fire || (is_recall(
          rj_hid
      ) && g_busy[rj_idx] && !g_job[rj_idx] && g_owed[rj_idx] != 0));
      dirty_job_line_held : assert (!rj_fire || !g_unique[rj_idx] || g_held[rj_idx]);
      drain_line_once :
      assert (!rdb_fire || (is_recall(
          rdb_hid
      ) && g_busy[rdb_idx] && g_unique[rdb_idx] && !g_taken[rdb_idx]));
      drain_write_once :
      assert (!rwr_fire || (is_recall(
          rwr_hid
      ) && g_busy[rwr_idx] && g_beat0[rwr_idx] && g_beat1[rwr_idx] && !g_written[rwr_idx] &&
          g_held[rwr_idx] && rwr_release && g_acks[rwr_idx] == g_owed[rwr_idx] &&
          rwr_line == g_line[rwr_idx] && rwr_sla == g_sla[rwr_idx]));
      clean_line_release_once :
      assert (!rrel_valid || (rrel_hit != 0 && (rrel_hit & (g_beat0 | g_beat1)) == 0));
      recall_done_once :
      assert (!rcl_done_valid || (g_busy[rcl_done_idx] && g_acks[rcl_done_idx] == g_owed[rcl_done_idx] &&
                                  g_job[rcl_done_idx] == (g_owed[rcl_done_idx] != 0) &&
                                  g_taken[rcl_done_idx] == g_unique[rcl_done_idx] && !g_held[rcl_done_idx] &&
                                  g_written[rcl_done_idx] == (g_beat0[rcl_done_idx] && g_beat1[rcl_done_idx]) &&
                                  g_accepted[rcl_done_idx] == g_written[rcl_done_idx]));
      entry_not_reused_while_owed : assert ((rcl_free & owed) == 0);
      victim_covered_while_owed : assert ((owed & ~rcl_valid) == 0 && sla_covered);
    end
  end

  // inductive strengthening: each entry's state agrees with its victim's ghost
  wire [RN*4-1:0] st_flat = u_recall.state_reg;
  wire [RN*CW-1:0] acks_flat = u_recall.acks_reg;
  wire [RN*DW-1:0] line_flat = u_recall.line_reg;
  wire [RN*2-1:0] beats_flat = u_recall.beats_reg;
  wire [RN*`BZ_ST_W-1:0] vstate_flat = u_recall.vstate_reg;
  wire [RN-1:0] has_line = u_recall.has_line_reg;
  wire [RN-1:0] data_exp = u_recall.data_exp_reg;
  wire rdb_v = u_recall.rdb_valid_reg;
  wire [RW-1:0] rdb_i = u_recall.rdb_idx_reg;
  wire rj_v = u_recall.rj_valid_reg;
  wire [RW-1:0] rj_i = u_recall.rj_idx_reg;
  wire rwr_v = u_recall.rwr_valid_reg;
  wire [RW-1:0] rwr_i = u_recall.rwr_idx_reg;
  wire rrel_v = u_recall.rrel_valid_reg;
  wire [DW-1:0] rrel_l = u_recall.rrel_line_reg;
  wire done_v = u_recall.done_valid_reg;
  wire [RW-1:0] done_i = u_recall.done_idx_reg;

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
      assert (rcl_free == ~rcl_valid);
      if (rdb_v) assert (st[rdb_i] == S_LINE_REQ);
      if (rj_v) assert (st[rj_i] == S_ACK && !g_job[rj_i]);
      if (rwr_v) begin
        assert (st[rwr_i] == S_ACCEPT && !g_written[rwr_i]);
        assert (u_recall.rwr_line_reg == g_line[rwr_i] && u_recall.rwr_sla_reg == g_sla[rwr_i]);
      end
      if (rrel_v) assert (rrel_hit != 0);
      if (done_v) assert (st[done_i] == S_IDLE && g_busy[done_i]);
      for (a = 0; a < RN; a = a + 1) begin
        assert (rcl_valid[a] == (st[a] != S_IDLE));
        assert (st[a] <= S_DONE);
        if (st[a] != S_IDLE) assert (g_busy[a]);
        if (st[a] == S_IDLE && g_busy[a]) assert (done_v && done_i == a);
        if (g_busy[a]) begin
          assert (u_recall.sla_reg[a*SW+:SW] == g_sla[a]);
          assert (g_unique[a] == (vstate_flat[a*`BZ_ST_W+:`BZ_ST_W] == `BZ_ST_UNIQUE));
          assert (g_acks[a] <= g_owed[a]);
          assert (has_line[a] == g_taken[a]);
          assert (!g_unique[a] || g_owed[a] == 1);
          assert (!g_taken[a] || g_unique[a]);
          assert (!g_held[a] || g_taken[a]);
          assert (!g_held[a] || line_flat[a*DW+:DW] == g_line[a]);
          assert (!(g_beat0[a] || g_beat1[a]) || (g_job[a] && g_taken[a] && !g_no_data[a]));
          assert (!(g_data_home[a] && g_no_data[a]));
          assert (!(g_data_home[a] || g_no_data[a]) || g_acks[a] != 0);
          assert (!g_data_home[a] || g_unique[a]);
          assert (!g_unique[a] || (g_acks[a] != 0) == (g_data_home[a] || g_no_data[a]));
          if (st[a] == S_RELEASE || (st[a] == S_DONE && g_held[a])) assert (g_no_data[a]);
          assert (!g_written[a] || (g_beat0[a] && g_beat1[a] && !g_held[a]));
          assert (!g_accepted[a] || g_written[a]);
          assert (g_job[a] || g_acks[a] == 0);
          if (st[a] != S_IDLE && st[a] <= S_ACK) begin
            assert (acks_flat[a*CW+:CW] == g_owed[a] - g_acks[a]);
            assert (data_exp[a] == g_data_home[a]);
            assert (beats[a] == g_beat0[a] + g_beat1[a]);
          end
          if (st[a] == S_LINE || st[a] == S_LINE_REQ) begin
            assert (g_unique[a] && !g_taken[a] && !g_job[a] && (rdb_v && rdb_i == a) == (st[a] == S_LINE_REQ));
          end
          if (st[a] == S_JOB || st[a] == S_ACK) begin
            assert (g_owed[a] != 0 && (!g_unique[a] || g_held[a]) && !g_written[a]);
          end
          if (st[a] == S_JOB) assert (!g_job[a] && !(rj_v && rj_i == a));
          if (st[a] == S_ACK) assert ((rj_v && rj_i == a) == !g_job[a]);
          if (st[a] >= S_WRITE || st[a] == S_IDLE) begin
            assert (g_job[a] == (g_owed[a] != 0) && g_acks[a] == g_owed[a]);
            assert (g_taken[a] == g_unique[a]);
          end
          if (st[a] == S_WRITE || st[a] == S_ACCEPT) begin
            assert (g_unique[a] && g_beat0[a] && g_beat1[a] && !g_accepted[a]);
            assert ((rwr_v && rwr_i == a) == (st[a] == S_ACCEPT && !g_written[a]));
          end
          if (st[a] == S_WRITE) assert (!g_written[a] && g_held[a]);
          if (st[a] == S_ACCEPT) assert (g_held[a] == !g_written[a]);
          if (st[a] == S_RELEASE)
            assert (g_held[a] && !g_beat0[a] && !g_beat1[a] && !(rrel_v && rrel_l == g_line[a]));
          if (st[a] == S_DONE || st[a] == S_IDLE) begin
            assert (g_written[a] == (g_beat0[a] && g_beat1[a]) && g_accepted[a] == g_written[a]);
            assert (!g_held[a] || (st[a] == S_DONE && rrel_v && rrel_l == g_line[a]));
            assert (!g_held[a] || !(g_beat0[a] || g_beat1[a]));
          end
        end
        if (rrel_v && rrel_hit[a]) assert (st[a] == S_DONE);
        if (!g_busy[a]) begin
          assert (st[a] == S_IDLE && !g_held[a] && !(rj_v && rj_i == a) && !(rdb_v && rdb_i == a));
          assert (!(rwr_v && rwr_i == a) && !(done_v && done_i == a));
        end
        for (b = 0; b < RN; b = b + 1) begin
          if (a != b && g_busy[a] && g_busy[b] && g_held[a] && g_held[b])
            assert (g_line[a] != g_line[b]);
        end
      end
    end
  end

endmodule
