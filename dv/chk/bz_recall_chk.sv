`include "bz_defs.vh"

module bz_recall_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                  `BZ_SLICE_W-1:0] slice_id,
    input logic                                     victim_valid,
    input logic [              `BZ_RECALL_BITS-1:0] victim_idx,
    input logic [             `BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    input logic [                     `BZ_ST_W-1:0] victim_state,
    input logic [                `BZ_SHARERS_W-1:0] victim_sharers,
    input logic [                 `BZ_RECALL_N-1:0] recall_free,
    input logic [                 `BZ_RECALL_N-1:0] recall_valid,
    input logic [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input logic                                     recall_done_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    input logic                                     recall_job_valid,
    input logic                                     recall_job_ready,
    input logic [                    `BZ_HID_W-1:0] recall_job_hid,
    input logic [                     `BZ_LA_W-1:0] recall_job_la,
    input logic [                  `BZ_SNPOP_W-1:0] recall_job_op,
    input logic                                     recall_job_coarse,
    input logic [                  `BZ_AGENT_W-1:0] recall_job_ptr0,
    input logic                                     recall_job_ptr0_valid,
    input logic [                  `BZ_AGENT_W-1:0] recall_job_ptr1,
    input logic                                     recall_job_ptr1_valid,
    input logic [                   `BZ_GROUPS-1:0] recall_job_vector,
    input logic                                     recall_job_exclude_valid,
    input logic                                     recall_rsp_valid,
    input logic [              `BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input logic [                 `BZ_RECALL_N-1:0] recall_expect,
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

  // shadow of each entry
  logic [RN-1:0] s_busy;
  logic [RN-1:0] s_job_sent;
  logic [RN-1:0] s_line_held;
  logic [RN-1:0] s_data;
  logic [RN-1:0] s_beat0;
  logic [RN-1:0] s_beat1;
  logic [RN-1:0] s_accepted;
  logic [`BZ_DB_W-1:0] s_line[RN];
  logic [`BZ_SLICE_ADDR_W-1:0] s_slice_addr[RN];
  logic [`BZ_ST_W-1:0] s_state[RN];
  int s_owed[RN];
  int s_acks[RN];

  function automatic logic is_recall(logic [`BZ_HID_W-1:0] hid);
    return hid[`BZ_HID_W-1] && (hid[`BZ_HID_W-2:RW] == '0);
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
  function automatic int snoops_owed(logic [`BZ_ST_W-1:0] st, logic [`BZ_SHARERS_W-1:0] sharers);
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

  function automatic logic [3:0] low_bits(logic [`BZ_SLICE_ADDR_W-1:0] slice_addr,
                                          logic [`BZ_SLICE_W-1:0] slice);
    logic [3:0] x = slice;
    for (int g = 0; g < 9; g++) x ^= slice_addr[g*4+:4];
    return x;
  endfunction

  logic [RW-1:0] recall_job_idx;
  logic [RW-1:0] recall_db_line_idx;
  logic [RW-1:0] recall_write_idx;
  logic [RW-1:0] dat_idx;
  logic [RW-1:0] acc_idx;
  assign recall_job_idx = recall_job_hid[RW-1:0];
  assign recall_db_line_idx = recall_db_line_hid[RW-1:0];
  assign recall_write_idx = recall_write_hid[RW-1:0];
  assign dat_idx = dat_evt_hid[RW-1:0];
  assign acc_idx = wr_accept_hid[RW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_busy <= '0;
    end else begin
      if (recall_done_valid) s_busy[recall_done_idx] <= 1'b0;
      if (victim_valid) begin
        s_busy[victim_idx] <= 1'b1;
        s_job_sent[victim_idx] <= 1'b0;
        s_line_held[victim_idx] <= 1'b0;
        s_data[victim_idx] <= 1'b0;
        s_beat0[victim_idx] <= 1'b0;
        s_beat1[victim_idx] <= 1'b0;
        s_accepted[victim_idx] <= 1'b0;
        s_slice_addr[victim_idx] <= victim_slice_addr;
        s_state[victim_idx] <= victim_state;
        s_owed[victim_idx] <= snoops_owed(victim_state, victim_sharers);
        s_acks[victim_idx] <= 0;
      end
      if (recall_job_valid && recall_job_ready) s_job_sent[recall_job_idx] <= 1'b1;
      if (recall_db_line_valid && recall_db_line_ready) begin
        s_line_held[recall_db_line_idx] <= 1'b1;
        s_line[recall_db_line_idx] <= recall_db_line_line;
      end
      if (recall_rsp_valid) s_acks[recall_rsp_idx] <= s_acks[recall_rsp_idx] + 1;
      // last marks beat 1 of a line whatever the arrival order
      if (dat_evt_valid && is_recall(dat_evt_hid)) begin
        if (dat_evt_last) s_beat1[dat_idx] <= 1'b1;
        else s_beat0[dat_idx] <= 1'b1;
        if (dat_evt_last ? s_beat0[dat_idx] : s_beat1[dat_idx]) s_data[dat_idx] <= 1'b1;
      end
      if (recall_write_valid && recall_write_ready) begin
        if (recall_write_release) s_line_held[recall_write_idx] <= 1'b0;
      end
      if (wr_accept_valid && is_recall(wr_accept_hid)) s_accepted[acc_idx] <= 1'b1;
      if (recall_release_valid) begin
        for (int e = 0; e < RN; e++)
        if (s_line_held[e] && s_line[e] == recall_release_line) s_line_held[e] <= 1'b0;
      end
    end
  end

  // entry status
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) recall_free == ~recall_valid);
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_valid |-> recall_free[victim_idx] && (!s_busy[victim_idx] || (recall_done_valid && recall_done_idx == victim_idx)));
  generate
    for (genvar e = 0; e < RN; e++) begin : g_entry
      a_slice_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
          recall_valid[e] |-> recall_slice_addr[e*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] == s_slice_addr[e]);
      a_valid_shadow :
      assert property (@(posedge clk) disable iff (!rst_n) recall_valid[e] |-> s_busy[e]);
    end
  endgenerate

  // snoop job: SnpRecall to every holder, nothing excluded
  a_recall_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_job_valid && !recall_job_ready |=> recall_job_valid && $stable(
      recall_job_hid
  ) && $stable(
      recall_job_la
  ) && $stable(
      recall_job_coarse
  ) && $stable(
      recall_job_ptr0
  ) && $stable(
      recall_job_ptr0_valid
  ) && $stable(
      recall_job_ptr1
  ) && $stable(
      recall_job_ptr1_valid
  ) && $stable(
      recall_job_vector
  ));
  a_recall_job_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_job_valid |-> recall_job_op == `BZ_SNP_RECALL && !recall_job_exclude_valid && is_recall(
      recall_job_hid
  ) && s_busy[recall_job_idx] && !s_job_sent[recall_job_idx] &&
      recall_job_la == {s_slice_addr[recall_job_idx], low_bits(
      s_slice_addr[recall_job_idx], slice_id
  )});
  a_recall_job_holders :
  assert property (@(posedge clk) disable iff (!rst_n) recall_job_valid |-> holders(
      recall_job_coarse,
      recall_job_ptr0_valid,
      recall_job_ptr0,
      recall_job_ptr1_valid,
      recall_job_ptr1,
      recall_job_vector
  ) == s_owed[recall_job_idx]);
  a_recall_job_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_job_valid && s_state[recall_job_idx] == `BZ_ST_UNIQUE |-> s_line_held[recall_job_idx]);

  // responses and data
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_rsp_valid |-> recall_expect[recall_rsp_idx] && s_job_sent[recall_rsp_idx] &&
      s_acks[recall_rsp_idx] < s_owed[recall_rsp_idx]);
  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) dat_evt_valid && is_recall(
      dat_evt_hid
  ) |-> s_busy[dat_idx] && s_job_sent[dat_idx] && s_line_held[dat_idx] &&
      !(dat_evt_last ? s_beat1[dat_idx] : s_beat0[dat_idx]));
  a_recall_db_line_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_db_line_valid && !recall_db_line_ready |=> recall_db_line_valid && $stable(
      recall_db_line_hid
  ));
  a_recall_db_line_form :
  assert property (@(posedge clk) disable iff (!rst_n) recall_db_line_valid |-> is_recall(
      recall_db_line_hid
  ) && s_busy[recall_db_line_idx] && !s_line_held[recall_db_line_idx]);
  a_recall_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_write_valid && !recall_write_ready |=> recall_write_valid && $stable(
      recall_write_hid
  ) && $stable(
      recall_write_slice_addr
  ) && $stable(
      recall_write_line
  ));
  a_recall_write_form :
  assert property (@(posedge clk) disable iff (!rst_n) recall_write_valid |-> is_recall(
      recall_write_hid
  ) && s_data[recall_write_idx] && s_line_held[recall_write_idx] && recall_write_release &&
      recall_write_line == s_line[recall_write_idx] && recall_write_slice_addr ==
      s_slice_addr[recall_write_idx] && s_acks[recall_write_idx] == s_owed[recall_write_idx]);
  logic recall_release_owned;
  always_comb begin
    recall_release_owned = 1'b0;
    for (int e = 0; e < RN; e++) begin
      if (s_busy[e] && s_line_held[e] && !s_data[e] && s_line[e] == recall_release_line)
        recall_release_owned = 1'b1;
    end
  end
  a_recall_release_form :
  assert property (@(posedge clk) disable iff (!rst_n) recall_release_valid |-> recall_release_owned);

  // completion: every ack in, dirty data written and accepted, the line given back
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_done_valid |-> s_busy[recall_done_idx] && s_acks[recall_done_idx] == s_owed[recall_done_idx] &&
      (!s_data[recall_done_idx] || s_accepted[recall_done_idx]) && !s_line_held[recall_done_idx] &&
      !recall_valid[recall_done_idx]);

endmodule

bind bz_recall bz_recall_chk u_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slice_id                (slice_id),
    .victim_valid            (victim_valid),
    .victim_idx              (victim_idx),
    .victim_slice_addr       (victim_slice_addr),
    .victim_state            (victim_state),
    .victim_sharers          (victim_sharers),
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
    .recall_job_exclude_valid(recall_job_exclude_valid),
    .recall_rsp_valid        (recall_rsp_valid),
    .recall_rsp_idx          (recall_rsp_idx),
    .recall_expect           (recall_expect),
    .recall_db_line_valid    (recall_db_line_valid),
    .recall_db_line_ready    (recall_db_line_ready),
    .recall_db_line_hid      (recall_db_line_hid),
    .recall_db_line_line     (recall_db_line_line),
    .dat_evt_valid           (dat_evt_valid),
    .dat_evt_hid             (dat_evt_hid),
    .dat_evt_last            (dat_evt_last),
    .recall_release_valid    (recall_release_valid),
    .recall_release_line     (recall_release_line),
    .recall_write_valid      (recall_write_valid),
    .recall_write_ready      (recall_write_ready),
    .recall_write_hid        (recall_write_hid),
    .recall_write_slice_addr (recall_write_slice_addr),
    .recall_write_line       (recall_write_line),
    .recall_write_release    (recall_write_release),
    .wr_accept_valid         (wr_accept_valid),
    .wr_accept_hid           (wr_accept_hid)
);
