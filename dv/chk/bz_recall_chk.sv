`include "bz_defs.vh"

module bz_recall_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic [        `BZ_SLICE_W-1:0] slice_id,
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
    input logic [           `BZ_LA_W-1:0] rj_la,
    input logic [        `BZ_SNPOP_W-1:0] rj_op,
    input logic                           rj_coarse,
    input logic [        `BZ_AGENT_W-1:0] rj_ptr0,
    input logic                           rj_ptr0_v,
    input logic [        `BZ_AGENT_W-1:0] rj_ptr1,
    input logic                           rj_ptr1_v,
    input logic [         `BZ_GROUPS-1:0] rj_vec,
    input logic                           rj_excl_v,
    input logic                           rcl_rsp_valid,
    input logic [       `BZ_RCL_BITS-1:0] rcl_rsp_idx,
    input logic [          `BZ_RCL_N-1:0] rcl_expect,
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

  // shadow of each entry
  logic [RN-1:0] s_busy;
  logic [RN-1:0] s_job_sent;
  logic [RN-1:0] s_line_held;
  logic [RN-1:0] s_data;
  logic [RN-1:0] s_beat0;
  logic [RN-1:0] s_beat1;
  logic [RN-1:0] s_accepted;
  logic [`BZ_DB_W-1:0] s_line[RN];
  logic [`BZ_SLA_W-1:0] s_sla[RN];
  logic [`BZ_ST_W-1:0] s_state[RN];
  int s_owed[RN];
  int s_acks[RN];

  function automatic logic is_recall(logic [`BZ_HID_W-1:0] hid);
    return hid[`BZ_HID_W-1] && (hid[`BZ_HID_W-2:RW] == '0);
  endfunction

  function automatic int snoops_owed(logic [`BZ_ST_W-1:0] st, logic [`BZ_SHR_W-1:0] shr);
    case (st)
      `BZ_ST_UNIQUE: return 1;
      `BZ_ST_PTR: return shr[`BZ_SHR_PTR1_V] ? 2 : 1;
      `BZ_ST_COARSE: return 4 * $countones(shr[`BZ_SHR_VEC]);
      default: return 0;
    endcase
  endfunction

  function automatic logic [3:0] low_bits(logic [`BZ_SLA_W-1:0] sla, logic [`BZ_SLICE_W-1:0] slice);
    logic [3:0] x = slice;
    for (int g = 0; g < 9; g++) x ^= sla[g*4+:4];
    return x;
  endfunction

  logic [RW-1:0] rj_idx;
  logic [RW-1:0] rdb_idx;
  logic [RW-1:0] rwr_idx;
  logic [RW-1:0] dat_idx;
  logic [RW-1:0] acc_idx;
  assign rj_idx  = rj_hid[RW-1:0];
  assign rdb_idx = rdb_hid[RW-1:0];
  assign rwr_idx = rwr_hid[RW-1:0];
  assign dat_idx = dat_evt_hid[RW-1:0];
  assign acc_idx = wr_acc_hid[RW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_busy <= '0;
    end else begin
      if (rcl_done_valid) s_busy[rcl_done_idx] <= 1'b0;
      if (vic_valid) begin
        s_busy[vic_idx] <= 1'b1;
        s_job_sent[vic_idx] <= 1'b0;
        s_line_held[vic_idx] <= 1'b0;
        s_data[vic_idx] <= 1'b0;
        s_beat0[vic_idx] <= 1'b0;
        s_beat1[vic_idx] <= 1'b0;
        s_accepted[vic_idx] <= 1'b0;
        s_sla[vic_idx] <= vic_sla;
        s_state[vic_idx] <= vic_state;
        s_owed[vic_idx] <= snoops_owed(vic_state, vic_shr);
        s_acks[vic_idx] <= 0;
      end
      if (rj_valid && rj_ready) s_job_sent[rj_idx] <= 1'b1;
      if (rdb_valid && rdb_ready) begin
        s_line_held[rdb_idx] <= 1'b1;
        s_line[rdb_idx] <= rdb_line;
      end
      if (rcl_rsp_valid) s_acks[rcl_rsp_idx] <= s_acks[rcl_rsp_idx] + 1;
      // last marks beat 1 of a line whatever the arrival order
      if (dat_evt_valid && is_recall(dat_evt_hid)) begin
        if (dat_evt_last) s_beat1[dat_idx] <= 1'b1;
        else s_beat0[dat_idx] <= 1'b1;
        if (dat_evt_last ? s_beat0[dat_idx] : s_beat1[dat_idx]) s_data[dat_idx] <= 1'b1;
      end
      if (rwr_valid && rwr_ready) begin
        if (rwr_release) s_line_held[rwr_idx] <= 1'b0;
      end
      if (wr_acc_valid && is_recall(wr_acc_hid)) s_accepted[acc_idx] <= 1'b1;
      if (rrel_valid) begin
        for (int e = 0; e < RN; e++)
        if (s_line_held[e] && s_line[e] == rrel_line) s_line_held[e] <= 1'b0;
      end
    end
  end

  // entry status
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rcl_free == ~rcl_valid);
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_valid |-> rcl_free[vic_idx] && (!s_busy[vic_idx] || (rcl_done_valid && rcl_done_idx == vic_idx)));
  generate
    for (genvar e = 0; e < RN; e++) begin : g_entry
      a_sla :
      assert property (@(posedge clk) disable iff (!rst_n)
          rcl_valid[e] |-> rcl_sla[e*`BZ_SLA_W+:`BZ_SLA_W] == s_sla[e]);
      a_valid_shadow :
      assert property (@(posedge clk) disable iff (!rst_n) rcl_valid[e] |-> s_busy[e]);
    end
  endgenerate

  // snoop job: SnpRecall to every holder, nothing excluded
  a_rj_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rj_valid && !rj_ready |=> rj_valid && $stable(
      rj_hid
  ) && $stable(
      rj_la
  ) && $stable(
      rj_coarse
  ) && $stable(
      rj_ptr0
  ) && $stable(
      rj_ptr0_v
  ) && $stable(
      rj_ptr1
  ) && $stable(
      rj_ptr1_v
  ) && $stable(
      rj_vec
  ));
  a_rj_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      rj_valid |-> rj_op == `BZ_SNP_RECALL && !rj_excl_v && is_recall(
      rj_hid
  ) && s_busy[rj_idx] && !s_job_sent[rj_idx] && rj_la == {s_sla[rj_idx], low_bits(
      s_sla[rj_idx], slice_id
  )});
  a_rj_holders :
  assert property (@(posedge clk) disable iff (!rst_n) rj_valid |-> (rj_coarse ? (4 * $countones(
      rj_vec
  )) : (int'(rj_ptr0_v) + int'(rj_ptr1_v))) == s_owed[rj_idx]);
  a_rj_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rj_valid && s_state[rj_idx] == `BZ_ST_UNIQUE |-> s_line_held[rj_idx]);

  // responses and data
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_rsp_valid |-> rcl_expect[rcl_rsp_idx] && s_job_sent[rcl_rsp_idx] &&
      s_acks[rcl_rsp_idx] < s_owed[rcl_rsp_idx]);
  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) dat_evt_valid && is_recall(
      dat_evt_hid
  ) |-> s_busy[dat_idx] && s_job_sent[dat_idx] && s_line_held[dat_idx] &&
      !(dat_evt_last ? s_beat1[dat_idx] : s_beat0[dat_idx]));
  a_rdb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdb_valid && !rdb_ready |=> rdb_valid && $stable(
      rdb_hid
  ));
  a_rdb_form :
  assert property (@(posedge clk) disable iff (!rst_n) rdb_valid |-> is_recall(
      rdb_hid
  ) && s_busy[rdb_idx] && !s_line_held[rdb_idx]);
  a_rwr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwr_valid && !rwr_ready |=> rwr_valid && $stable(
      rwr_hid
  ) && $stable(
      rwr_sla
  ) && $stable(
      rwr_line
  ));
  a_rwr_form :
  assert property (@(posedge clk) disable iff (!rst_n) rwr_valid |-> is_recall(
      rwr_hid
  ) && s_data[rwr_idx] && s_line_held[rwr_idx] && rwr_release && rwr_line == s_line[rwr_idx] &&
      rwr_sla == s_sla[rwr_idx] && s_acks[rwr_idx] == s_owed[rwr_idx]);
  logic rrel_owned;
  always_comb begin
    rrel_owned = 1'b0;
    for (int e = 0; e < RN; e++) begin
      if (s_busy[e] && s_line_held[e] && !s_data[e] && s_line[e] == rrel_line) rrel_owned = 1'b1;
    end
  end
  a_rrel_form :
  assert property (@(posedge clk) disable iff (!rst_n) rrel_valid |-> rrel_owned);

  // completion: every ack in, dirty data written and accepted, the line given back
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_done_valid |-> s_busy[rcl_done_idx] && s_acks[rcl_done_idx] == s_owed[rcl_done_idx] &&
      (!s_data[rcl_done_idx] || s_accepted[rcl_done_idx]) && !s_line_held[rcl_done_idx] &&
      !rcl_valid[rcl_done_idx]);

endmodule

bind bz_recall bz_recall_chk u_chk (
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
    .rj_excl_v     (rj_excl_v),
    .rcl_rsp_valid (rcl_rsp_valid),
    .rcl_rsp_idx   (rcl_rsp_idx),
    .rcl_expect    (rcl_expect),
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
