`include "bz_defs.vh"

module bz_recall_prop_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           vic_valid,
    input logic [       `BZ_RCL_BITS-1:0] vic_idx,
    input logic [          `BZ_SLA_W-1:0] vic_sla,
    input logic [           `BZ_ST_W-1:0] vic_state,
    input logic [          `BZ_SHR_W-1:0] vic_shr,
    input logic [          `BZ_RCL_N-1:0] rcl_free,
    input logic [          `BZ_RCL_N-1:0] rcl_valid,
    input logic [`BZ_RCL_N*`BZ_SLA_W-1:0] rcl_sla,
    input logic                           rcl_done_valid,
    input logic [       `BZ_RCL_BITS-1:0] rcl_done_idx,
    input logic                           rj_valid,
    input logic                           rj_ready,
    input logic [          `BZ_HID_W-1:0] rj_hid,
    input logic                           rcl_rsp_valid,
    input logic [       `BZ_RCL_BITS-1:0] rcl_rsp_idx,
    input logic [          `BZ_RSP_W-1:0] rcl_rsp_flit,
    input logic                           rdb_valid,
    input logic                           rdb_ready,
    input logic [          `BZ_HID_W-1:0] rdb_hid,
    input logic [           `BZ_DB_W-1:0] rdb_line,
    input logic                           dat_evt_valid,
    input logic [          `BZ_HID_W-1:0] dat_evt_hid,
    input logic                           dat_evt_last,
    input logic                           rrel_valid,
    input logic [           `BZ_DB_W-1:0] rrel_line,
    input logic                           rwr_valid,
    input logic                           rwr_ready,
    input logic [          `BZ_HID_W-1:0] rwr_hid,
    input logic [          `BZ_SLA_W-1:0] rwr_sla,
    input logic [           `BZ_DB_W-1:0] rwr_line,
    input logic                           rwr_release,
    input logic                           wr_acc_valid,
    input logic [          `BZ_HID_W-1:0] wr_acc_hid
);

  localparam int RN = `BZ_RCL_N;
  localparam int RW = `BZ_RCL_BITS;
  localparam int SW = `BZ_SLA_W;
  localparam int HW = `BZ_HID_W;

  function automatic logic is_recall(logic [HW-1:0] hid);
    return hid[HW-1] && (hid[HW-2:RW] == '0);
  endfunction

  function automatic int owed_of(logic [`BZ_ST_W-1:0] st, logic [`BZ_SHR_W-1:0] shr);
    case (st)
      `BZ_ST_UNIQUE: return 1;
      `BZ_ST_PTR: return shr[`BZ_SHR_PTR1_V] ? 2 : 1;
      `BZ_ST_COARSE: return 4 * $countones(shr[`BZ_SHR_VEC]);
      default: return 0;
    endcase
  endfunction

  logic rj_fire;
  logic rdb_fire;
  logic rwr_fire;
  logic dat_recall;
  logic acc_recall;
  logic rsp_data;
  logic [RW-1:0] rj_idx;
  logic [RW-1:0] rdb_idx;
  logic [RW-1:0] rwr_idx;
  logic [RW-1:0] dat_idx;
  logic [RW-1:0] acc_idx;

  assign rj_fire    = rj_valid && rj_ready;
  assign rdb_fire   = rdb_valid && rdb_ready;
  assign rwr_fire   = rwr_valid && rwr_ready;
  assign dat_recall = dat_evt_valid && is_recall(dat_evt_hid);
  assign acc_recall = wr_acc_valid && is_recall(wr_acc_hid);
  assign rsp_data   = rcl_rsp_flit[`BZ_RSP_DATA_HOME];
  assign rj_idx     = rj_hid[RW-1:0];
  assign rdb_idx    = rdb_hid[RW-1:0];
  assign rwr_idx    = rwr_hid[RW-1:0];
  assign dat_idx    = dat_evt_hid[RW-1:0];
  assign acc_idx    = wr_acc_hid[RW-1:0];

  // ghost of each victim
  logic [RN-1:0] g_busy;
  logic [RN-1:0] g_unique;
  logic [RN-1:0] g_job;
  logic [RN-1:0] g_taken;
  logic [RN-1:0] g_held;
  logic [RN-1:0] g_beat0;
  logic [RN-1:0] g_beat1;
  logic [RN-1:0] g_no_data;
  logic [RN-1:0] g_written;
  logic [RN-1:0] g_accepted;
  logic [SW-1:0] g_sla[RN];
  logic [`BZ_DB_W-1:0] g_line[RN];
  int g_owed[RN];
  int g_acks[RN];

  logic [RN-1:0] done_hot;
  logic [RN-1:0] owed;
  logic [RN-1:0] rrel_hit;
  logic [RN-1:0] held_next;
  logic rdb_line_held;
  logic sla_covered;

  always_comb begin
    done_hot = '0;
    if (rcl_done_valid) done_hot[rcl_done_idx] = 1'b1;
    owed = g_busy & ~done_hot;
    rdb_line_held = 1'b0;
    sla_covered = 1'b1;
    for (int e = 0; e < RN; e++) begin
      rrel_hit[e] = g_busy[e] && g_held[e] && g_line[e] == rrel_line;
      if (g_busy[e] && g_held[e] && g_line[e] == rdb_line) rdb_line_held = 1'b1;
      if (owed[e] && rcl_sla[e*SW+:SW] != g_sla[e]) sla_covered = 1'b0;
    end
    held_next = g_held;
    if (rrel_valid) held_next &= ~rrel_hit;
    if (rwr_fire && rwr_release) held_next[rwr_idx] = 1'b0;
    if (rdb_fire) held_next[rdb_idx] = 1'b1;
    if (vic_valid) held_next[vic_idx] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_busy <= '0;
      g_held <= '0;
    end else begin
      g_held <= held_next;
      if (rcl_done_valid) g_busy[rcl_done_idx] <= 1'b0;
      if (rj_fire) g_job[rj_idx] <= 1'b1;
      if (rdb_fire) begin
        g_taken[rdb_idx] <= 1'b1;
        g_line[rdb_idx]  <= rdb_line;
      end
      if (rcl_rsp_valid) begin
        g_acks[rcl_rsp_idx] <= g_acks[rcl_rsp_idx] + 1;
        if (!rsp_data) g_no_data[rcl_rsp_idx] <= 1'b1;
      end
      if (dat_recall) begin
        if (dat_evt_last) g_beat1[dat_idx] <= 1'b1;
        else g_beat0[dat_idx] <= 1'b1;
      end
      if (rwr_fire) g_written[rwr_idx] <= 1'b1;
      if (acc_recall) g_accepted[acc_idx] <= 1'b1;
      if (vic_valid) begin
        g_busy[vic_idx]     <= 1'b1;
        g_unique[vic_idx]   <= vic_state == `BZ_ST_UNIQUE;
        g_job[vic_idx]      <= 1'b0;
        g_taken[vic_idx]    <= 1'b0;
        g_beat0[vic_idx]    <= 1'b0;
        g_beat1[vic_idx]    <= 1'b0;
        g_no_data[vic_idx]  <= 1'b0;
        g_written[vic_idx]  <= 1'b0;
        g_accepted[vic_idx] <= 1'b0;
        g_sla[vic_idx]      <= vic_sla;
        g_owed[vic_idx]     <= owed_of(vic_state, vic_shr);
        g_acks[vic_idx]     <= 0;
      end
    end
  end

  // assumptions of the recall-entry proof
  a_env_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) vic_valid |-> rcl_free[vic_idx]);
  a_env_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_rsp_valid |-> g_busy[rcl_rsp_idx] && g_job[rcl_rsp_idx] && g_acks[rcl_rsp_idx] < g_owed[rcl_rsp_idx] &&
      (!rsp_data || g_unique[rcl_rsp_idx]));
  a_env_response_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_rsp_valid && !rsp_data |-> !g_beat0[rcl_rsp_idx] && !g_beat1[rcl_rsp_idx] &&
      !(dat_recall && dat_idx == rcl_rsp_idx));
  a_env_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_recall |-> g_busy[dat_idx] && g_job[dat_idx] && g_held[dat_idx] && !g_no_data[dat_idx] &&
      !(dat_evt_last ? g_beat1[dat_idx] : g_beat0[dat_idx]));
  a_env_accept_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_recall |-> (g_written[acc_idx] || (rwr_fire && rwr_idx == acc_idx)) && !g_accepted[acc_idx]);
  a_env_line_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) rdb_fire |-> !rdb_line_held);

  // properties of the recall-entry proof
  a_recall_job_once :
  assert property (@(posedge clk) disable iff (!rst_n) rj_fire |-> is_recall(
      rj_hid
  ) && g_busy[rj_idx] && !g_job[rj_idx] && g_owed[rj_idx] != 0);
  a_dirty_job_line_held :
  assert property (@(posedge clk) disable iff (!rst_n) rj_fire && g_unique[rj_idx] |-> g_held[rj_idx]);
  a_drain_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) rdb_fire |-> is_recall(
      rdb_hid
  ) && g_busy[rdb_idx] && g_unique[rdb_idx] && !g_taken[rdb_idx]);
  a_drain_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) rwr_fire |-> is_recall(
      rwr_hid
  ) && g_busy[rwr_idx] && g_beat0[rwr_idx] && g_beat1[rwr_idx] && !g_written[rwr_idx] &&
      g_held[rwr_idx] && rwr_release && g_acks[rwr_idx] == g_owed[rwr_idx] &&
      rwr_line == g_line[rwr_idx] && rwr_sla == g_sla[rwr_idx]);
  a_clean_line_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrel_valid |-> rrel_hit != '0 && (rrel_hit & (g_beat0 | g_beat1)) == '0);
  a_recall_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_done_valid |-> g_busy[rcl_done_idx] && g_acks[rcl_done_idx] == g_owed[rcl_done_idx] &&
      g_job[rcl_done_idx] == (g_owed[rcl_done_idx] != 0) && g_taken[rcl_done_idx] == g_unique[rcl_done_idx] &&
      !g_held[rcl_done_idx] && g_written[rcl_done_idx] == (g_beat0[rcl_done_idx] && g_beat1[rcl_done_idx]) &&
      g_accepted[rcl_done_idx] == g_written[rcl_done_idx]);
  a_entry_not_reused_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (rcl_free & owed) == '0);
  a_victim_covered_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (owed & ~rcl_valid) == '0 && sla_covered);

endmodule

bind bz_recall bz_recall_prop_chk u_prop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .rcl_rsp_valid (rcl_rsp_valid),
    .rcl_rsp_idx   (rcl_rsp_idx),
    .rcl_rsp_flit  (rcl_rsp_flit),
    .rdb_valid     (rdb_valid),
    .rdb_ready     (rdb_ready),
    .rdb_hid       (rdb_hid),
    .rdb_line      (rdb_line),
    .dat_evt_valid (dat_evt_valid),
    .dat_evt_hid   (dat_evt_hid),
    .dat_evt_last  (dat_evt_last),
    .rrel_valid    (rrel_valid),
    .rrel_line     (rrel_line),
    .rwr_valid     (rwr_valid),
    .rwr_ready     (rwr_ready),
    .rwr_hid       (rwr_hid),
    .rwr_sla       (rwr_sla),
    .rwr_line      (rwr_line),
    .rwr_release   (rwr_release),
    .wr_acc_valid  (wr_acc_valid),
    .wr_acc_hid    (wr_acc_hid)
);
