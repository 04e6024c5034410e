`include "bz_defs.vh"

module bz_tracker_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              dsp_valid,
    input logic                              dsp_ready,
    input logic [              `BZ_RB_W-1:0] dsp_idx,
    input logic [             `BZ_SLA_W-1:0] dsp_sla,
    input logic [          `BZ_TRK_BITS-1:0] alloc_idx,
    input logic                              lk_valid,
    input logic                              lk_ready,
    input logic [            `BZ_SFOP_W-1:0] lk_op,
    input logic [             `BZ_HID_W-1:0] lk_hid,
    input logic [             `BZ_SLA_W-1:0] lk_sla,
    input logic                              f2_valid,
    input logic [             `BZ_HID_W-1:0] f2_hid,
    input logic [            `BZ_SFST_W-1:0] f2_status,
    input logic [             `BZ_ACT_W-1:0] f2_act,
    input logic [              `BZ_ST_W-1:0] f2_state,
    input logic [           `BZ_AGENT_W-1:0] f2_owner,
    input logic [           `BZ_AGENT_W-1:0] f2_ptr1,
    input logic                              f2_ptr1_v,
    input logic [            `BZ_GROUPS-1:0] f2_vec,
    input logic [          `BZ_SNPCNT_W-1:0] f2_snp_cnt,
    input logic                              rd_valid,
    input logic                              rd_ready,
    input logic [             `BZ_HID_W-1:0] rd_hid,
    input logic [             `BZ_SLA_W-1:0] rd_sla,
    input logic                              rd_to_buf,
    input logic [              `BZ_DB_W-1:0] rd_line,
    input logic                              twr_valid,
    input logic                              twr_ready,
    input logic [             `BZ_HID_W-1:0] twr_hid,
    input logic [              `BZ_DB_W-1:0] twr_line,
    input logic                              job_valid,
    input logic                              job_ready,
    input logic [             `BZ_HID_W-1:0] job_hid,
    input logic [              `BZ_LA_W-1:0] job_la,
    input logic [           `BZ_SNPOP_W-1:0] job_op,
    input logic                              rsp_valid,
    input logic                              rsp_ready,
    input logic [             `BZ_RSP_W-1:0] rsp_flit,
    input logic                              tdb_valid,
    input logic                              tdb_ready,
    input logic [             `BZ_HID_W-1:0] tdb_hid,
    input logic                              tro_valid,
    input logic                              tro_ready,
    input logic [              `BZ_DB_W-1:0] tro_line,
    input logic [             `BZ_DAT_W-1:0] tro_hdr,
    input logic                              free_valid,
    input logic [              `BZ_RB_W-1:0] free_idx,
    input logic                              free_credit,
    input logic                              evt_valid,
    input logic [          `BZ_TRK_BITS-1:0] evt_trk,
    input logic                              evt_ack,
    input logic [             `BZ_TRK_N-1:0] exp_snp,
    input logic [             `BZ_TRK_N-1:0] exp_ack,
    input logic [             `BZ_TRK_N-1:0] e_vld,
    input logic [             `BZ_TRK_N-1:0] e_way_v,
    input logic [             `BZ_TRK_N-1:0] e_db_v,
    input logic [             `BZ_TRK_N-1:0] e_lk_rm,
    input logic [             `BZ_TRK_N-1:0] rq_lk,
    input logic [ `BZ_TRK_N*`BZ_AGENT_W-1:0] e_src,
    input logic [`BZ_TRK_N*`BZ_SET_BITS-1:0] e_set,
    input logic [           `BZ_TRK_N*2-1:0] e_wcause,
    input logic [`BZ_TRK_N*`BZ_TRK_BITS-1:0] e_wpos,
    input logic                              drn_err_valid,
    input logic [           `BZ_AGENT_W-1:0] drn_err_agent,
    input logic [              `BZ_LA_W-1:0] drn_err_la
);

  localparam int N = `BZ_TRK_N;
  localparam int TB = `BZ_TRK_BITS;
  localparam int SB = `BZ_SET_BITS;
  localparam logic [1:0] WC_WAY = 2'd1;
  localparam logic [1:0] WC_RCL_ANY = 2'd2;
  localparam int STARVE = 16;

  // outgoing streams hold until taken
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && !lk_ready |=> lk_valid && $stable(
      lk_hid
  ) && $stable(
      lk_op
  ) && $stable(
      lk_sla
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_hid
  ) && $stable(
      rd_sla
  ) && $stable(
      rd_to_buf
  ) && $stable(
      rd_line
  ));
  a_twr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      twr_valid && !twr_ready |=> twr_valid && $stable(
      twr_hid
  ) && $stable(
      twr_line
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
  a_tdb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && !tdb_ready |=> tdb_valid && $stable(
      tdb_hid
  ));
  a_tro_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tro_valid && !tro_ready |=> tro_valid && $stable(
      tro_line
  ) && $stable(
      tro_hdr
  ));

  // one lookup in flight per tracker, and results only for lookups in flight (the f2 ports carry
  // the registered result that the tracker applies at f3)
  logic [N-1:0] fly;
  wire lk_trk = lk_valid && lk_ready && !lk_hid[`BZ_HID_W-1];
  wire f2_trk = f2_valid && !f2_hid[`BZ_HID_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fly <= '0;
    end else begin
      if (f2_trk) begin
        fly[f2_hid[TB-1:0]] <= 1'b0;
      end
      if (lk_trk) begin
        fly[lk_hid[TB-1:0]] <= 1'b1;
      end
    end
  end

  a_lk_once :
  assert property (@(posedge clk) disable iff (!rst_n) lk_trk |-> !fly[lk_hid[TB-1:0]]);
  a_f2_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_trk |-> fly[f2_hid[TB-1:0]] && e_vld[f2_hid[TB-1:0]]);

  // the ack count of an invalidation equals the snoops the generator will send
  logic [  `BZ_AGENTS-1:0] inv_targets;
  logic [ `BZ_AGENT_W-1:0] f2_src;
  logic [`BZ_SNPCNT_W-1:0] inv_count;

  always_comb begin
    f2_src = e_src[f2_hid[TB-1:0]*`BZ_AGENT_W+:`BZ_AGENT_W];
    inv_targets = '0;
    if (f2_state == `BZ_ST_COARSE) begin
      for (int g = 0; g < `BZ_GROUPS; g++) begin
        inv_targets[g*`BZ_GROUP_W+:`BZ_GROUP_W] = {`BZ_GROUP_W{f2_vec[g]}};
      end
    end else begin
      inv_targets[f2_owner] = 1'b1;
      if (f2_state == `BZ_ST_PTR && f2_ptr1_v) begin
        inv_targets[f2_ptr1] = 1'b1;
      end
    end
    inv_targets[f2_src] = 1'b0;
    inv_count = '0;
    for (int a = 0; a < `BZ_AGENTS; a++) begin
      inv_count = inv_count + `BZ_SNPCNT_W'(inv_targets[a]);
    end
  end

  a_inv_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_trk && !e_lk_rm[f2_hid[TB-1:0]] && f2_status == `BZ_SFST_OK &&
          (f2_act == `BZ_ACT_INV_RD || f2_act == `BZ_ACT_INV_COMP) |-> f2_snp_cnt == inv_count);

  // a tracker holds at most one data-buffer line, reserved ahead or on demand
  a_tdb_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && tdb_ready |-> !e_db_v[tdb_hid[TB-1:0]]);

  // events reach only trackers that expect them
  a_evt_snp :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ack |-> exp_snp[evt_trk]);
  a_evt_ack :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ack |-> exp_ack[evt_trk]);

  // a credit goes back through the buffer only for reserved entries
  a_free_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && free_credit |-> free_idx < `BZ_RB_IO_BASE);

  // waiter positions are unique within their group
  logic pos_dup;

  always_comb begin
    pos_dup = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (e_vld[i] && e_vld[j] && e_wcause[i*2+:2] == e_wcause[j*2+:2] &&
            e_wpos[i*TB+:TB] == e_wpos[j*TB+:TB] &&
            (e_wcause[i*2+:2] == WC_RCL_ANY ||
             (e_wcause[i*2+:2] == WC_WAY && e_set[i*SB+:SB] == e_set[j*SB+:SB]))) begin
          pos_dup = 1'b1;
        end
      end
    end
  end

  a_pos_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !pos_dup);

  // the oldest way waiter of a set never waits long with no other tracker of its set to wake it
  logic [N-1:0] no_source;
  int starve_cnt[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      no_source[i] = e_vld[i] && e_wcause[i*2+:2] == WC_WAY && e_wpos[i*TB+:TB] == '0 &&
                     !rq_lk[i] && !fly[i];
      for (int j = 0; j < N; j++) begin
        if (j != i && e_vld[j] && e_set[j*SB+:SB] == e_set[i*SB+:SB] &&
            e_wcause[j*2+:2] != WC_WAY) begin
          no_source[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !no_source[i]) begin
        starve_cnt[i] <= 0;
      end else if (starve_cnt[i] < STARVE) begin
        starve_cnt[i] <= starve_cnt[i] + 1;
      end
    end
  end

  generate
    for (genvar k = 0; k < N; k++) begin : g_starve
      a_way_source :
      assert property (@(posedge clk) disable iff (!rst_n) starve_cnt[k] < STARVE);
    end
  endgenerate

  // request-buffer entries as seen at the dispatch and free ports
  logic [  `BZ_RB_N-1:0] rb_live;
  logic [  `BZ_RB_W-1:0] trk_rb   [N];
  logic [         N-1:0] trk_err;
  logic [ `BZ_SLA_W-1:0] trk_line [N];
  logic [        TB-1:0] f2_idx;
  logic                  f2_err;
  logic [`BZ_MHID_W-1:0] rsp_hid;
  logic [        TB-1:0] rsp_trk;
  logic [  `BZ_RB_W-1:0] rsp_rb;
  logic                  rsp_fire;

  always_comb begin
    f2_idx   = f2_hid[TB-1:0];
    f2_err   = f2_trk && !e_lk_rm[f2_idx] && f2_status == `BZ_SFST_OK && f2_act == `BZ_ACT_ERR;
    rsp_hid  = rsp_flit[`BZ_RSP_HID];
    rsp_trk  = rsp_hid[TB-1:0];
    rsp_rb   = trk_rb[rsp_trk];
    rsp_fire = rsp_valid && rsp_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_live <= '0;
      trk_err <= '0;
    end else begin
      if (free_valid) begin
        rb_live[free_idx] <= 1'b0;
      end
      if (dsp_valid && dsp_ready) begin
        rb_live[dsp_idx]  <= 1'b1;
        trk_rb[alloc_idx]   <= dsp_idx;
        trk_line[alloc_idx] <= dsp_sla;
        trk_err[alloc_idx]  <= 1'b0;
      end
      if (f2_err) begin
        trk_err[f2_idx] <= 1'b1;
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
  a_lk_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && !lk_hid[`BZ_HID_W-1] && e_vld[lk_hid[TB-1:0]] |-> rb_live[trk_rb[lk_hid[TB-1:0]]]);
  a_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_hid[`BZ_HID_W-1] |-> rb_live[trk_rb[rd_hid[TB-1:0]]]);
  a_job_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_hid[`BZ_HID_W-1] |-> rb_live[trk_rb[job_hid[TB-1:0]]]);
  a_twr_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      twr_valid && !twr_hid[`BZ_HID_W-1] |-> rb_live[trk_rb[twr_hid[TB-1:0]]]);

  // an error action ends in Comp err=1 with the usual reserved credit, and is reported
  a_err_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && trk_err[rsp_trk] |->
          rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && rsp_flit[`BZ_RSP_ERR] &&
          rsp_flit[`BZ_RSP_RCRED] == (rsp_rb < `BZ_RB_IO_BASE));

  logic [`BZ_AGENT_W-1:0] err_src;
  logic [  `BZ_SLA_W-1:0] err_line;
  logic                   err_seen;

  always_ff @(posedge clk) begin
    err_seen <= rst_n && f2_err;
    err_src  <= e_src[f2_idx*`BZ_AGENT_W+:`BZ_AGENT_W];
    err_line <= trk_line[f2_idx];
  end

  a_drn_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_err_valid == err_seen &&
          (!err_seen || (drn_err_agent == err_src && drn_err_la[`BZ_LA_W-1-:`BZ_SLA_W] == err_line)));

endmodule

bind bz_tracker bz_tracker_chk u_bz_tracker_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsp_valid    (dsp_valid),
    .dsp_ready    (dsp_ready),
    .dsp_idx      (dsp_idx),
    .dsp_sla      (dsp_sla),
    .alloc_idx    (alloc_idx_reg),
    .lk_valid     (lk_valid),
    .lk_ready     (lk_ready),
    .lk_op        (lk_op),
    .lk_hid       (lk_hid),
    .lk_sla       (lk_sla),
    .f2_valid     (f3_valid),
    .f2_hid       (f3_hid),
    .f2_status    (f3_status),
    .f2_act       (f3_act),
    .f2_state     (f3_state),
    .f2_owner     (f3_owner),
    .f2_ptr1      (f3_ptr1),
    .f2_ptr1_v    (f3_ptr1_v),
    .f2_vec       (f3_vec),
    .f2_snp_cnt   (f3_snp_cnt),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_hid       (rd_hid),
    .rd_sla       (rd_sla),
    .rd_to_buf    (rd_to_buf),
    .rd_line      (rd_line),
    .twr_valid    (twr_valid),
    .twr_ready    (twr_ready),
    .twr_hid      (twr_hid),
    .twr_line     (twr_line),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_hid      (job_hid),
    .job_la       (job_la),
    .job_op       (job_op),
    .rsp_valid    (rsp_valid),
    .rsp_ready    (rsp_ready),
    .rsp_flit     (rsp_flit),
    .tdb_valid    (tdb_valid),
    .tdb_ready    (tdb_ready),
    .tdb_hid      (tdb_hid),
    .tro_valid    (tro_valid),
    .tro_ready    (tro_ready),
    .tro_line     (tro_line),
    .tro_hdr      (tro_hdr),
    .free_valid   (free_valid),
    .free_idx     (free_idx),
    .free_credit  (free_credit),
    .evt_valid    (evt_valid),
    .evt_trk      (evt_trk),
    .evt_ack      (evt_ack),
    .exp_snp      (exp_snp),
    .exp_ack      (exp_ack),
    .e_vld        (e_vld),
    .e_way_v      (e_way_v),
    .e_db_v       (e_db_v),
    .e_lk_rm      (e_lk_rm),
    .rq_lk        (rq_lk),
    .e_src        (e_src),
    .e_set        (e_set),
    .e_wcause     (e_wcause),
    .e_wpos       (e_wpos),
    .drn_err_valid(drn_err_valid),
    .drn_err_agent(drn_err_agent),
    .drn_err_la   (drn_err_la)
);
