`include "bz_defs.vh"

module bz_trk_acks_fv (
    input wire clk,

    input wire                    alloc,
    input wire                    alloc_lookable,
    input wire                    alloc_port_busy,
    input wire                    alloc_agent,
    input wire                    alloc_rsv,
    input wire [    `BZ_RB_W-1:0] alloc_rb_idx,
    input wire [    `BZ_OP_W-1:0] alloc_op,
    input wire [ `BZ_AGENT_W-1:0] alloc_src,
    input wire [   `BZ_TXN_W-1:0] alloc_txn,
    input wire [  `BZ_KIND_W-1:0] alloc_kind,
    input wire [`BZ_SET_BITS-1:0] alloc_set,

    input wire                gnt_lk,
    input wire                gnt_tdb,
    input wire                gnt_job,
    input wire                gnt_rd,
    input wire                gnt_rsp,
    input wire                gnt_tro,
    input wire                gnt_twr,
    input wire                gnt_book,
    input wire                gnt_spec,
    input wire                gnt_ats,
    input wire                gnt_aex,
    input wire                gnt_ares,
    input wire                tdb_done,
    input wire [`BZ_DB_W-1:0] tdb_line,
    input wire                ats_done,
    input wire                aex_done,

    input wire                    f3_sel,
    input wire                    f3_ok,
    input wire                    f3_wait,
    input wire [             1:0] f3_cause,
    input wire [`BZ_RCL_BITS-1:0] f3_rcl_idx,
    input wire                    f3_alloc,
    input wire [ `BZ_GRANT_W-1:0] f3_grant,
    input wire [   `BZ_ACT_W-1:0] f3_act,
    input wire [`BZ_SNPCNT_W-1:0] f3_snp_cnt,
    input wire                    f3_fire_tdb,
    input wire                    f3_fire_job,
    input wire                    f3_fire_rd,
    input wire [`BZ_TRK_BITS-1:0] f3_pos,
    input wire                    f3_wake,
    input wire [`BZ_SET_BITS-1:0] f3_trk_set,
    input wire [`BZ_SET_BITS-1:0] f2_set,

    input wire                    lv_valid,
    input wire [             1:0] lv_cause,
    input wire [`BZ_TRK_BITS-1:0] lv_pos,
    input wire                    rel_ev_valid,
    input wire [`BZ_SET_BITS-1:0] rel_ev_set,
    input wire                    rcl_done_valid,
    input wire [`BZ_RCL_BITS-1:0] rcl_done_idx,

    input wire                    evt_sel,
    input wire                    evt_ack,
    input wire                    evt_fwded,
    input wire                    evt_data_home,
    input wire                    evt_wbb,
    input wire                    dat_sel,
    input wire                    rd_done_sel,
    input wire                    rd_done_err,
    input wire                    wr_acc_sel,
    input wire [`BZ_IO_SLOTS-1:0] io_cmt_ok
);

  localparam CNT_W = `BZ_SNPCNT_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // allocation terms as the tracker decodes them from the dispatch head
  wire alloc_go = !alloc_lookable;
  wire alloc_lk_need = alloc_lookable && alloc_port_busy;
  wire alloc_lk_fly = alloc_lookable && !alloc_port_busy;
  wire alloc_rsp_need = !alloc_lookable && alloc_agent;

  wire [`BZ_OP_W-1:0] op;
  wire [`BZ_KIND_W-1:0] kind;
  wire d_fwd;
  wire d_tdb;
  wire d_fixed;
  wire d_job;
  wire [`BZ_SNPOP_W-1:0] d_snp_op;
  wire d_excl;
  wire d_rd;
  wire d_rd_buf;
  wire d_tro;
  wire d_ack;
  wire d_rsp;
  wire d_rsp_sd;
  wire d_rsp_final;
  wire d_rsp_err;
  wire d_dat;
  wire d_io_wr;
  wire d_copy;
  wire d_atomic;
  wire [CNT_W-1:0] d_acks;

  bz_trk_issue u_issue (
      .f3_act     (f3_act),
      .f3_snp_cnt (f3_snp_cnt),
      .req_op     (op),
      .req_kind   (kind),
      .d_fwd      (d_fwd),
      .d_tdb      (d_tdb),
      .d_fixed    (d_fixed),
      .d_job      (d_job),
      .d_snp_op   (d_snp_op),
      .d_excl     (d_excl),
      .d_rd       (d_rd),
      .d_rd_buf   (d_rd_buf),
      .d_tro      (d_tro),
      .d_ack      (d_ack),
      .d_rsp      (d_rsp),
      .d_rsp_sd   (d_rsp_sd),
      .d_rsp_final(d_rsp_final),
      .d_rsp_err  (d_rsp_err),
      .d_dat      (d_dat),
      .d_io_wr    (d_io_wr),
      .d_copy     (d_copy),
      .d_atomic   (d_atomic),
      .d_acks     (d_acks)
  );

  wire rq_lk;
  wire rq_tdb;
  wire rq_job;
  wire rq_rd;
  wire rq_rsp;
  wire rq_tro;
  wire rq_twr;
  wire rq_ats;
  wire rq_aex;
  wire rq_ares;
  wire rq_book;
  wire vld;
  wire [`BZ_RB_W-1:0] rb_idx;
  wire [`BZ_AGENT_W-1:0] src;
  wire [`BZ_TXN_W-1:0] txn;
  wire [`BZ_SET_BITS-1:0] set;
  wire [`BZ_GRANT_W-1:0] grant;
  wire [`BZ_DB_W-1:0] db_line;
  wire db_v;
  wire way_v;
  wire fwd;
  wire rd_buf;
  wire rd_err;
  wire rsp_sd;
  wire rsp_err;
  wire rsp_final;
  wire rsp_rcred;
  wire rsp_need;
  wire tdb_sent;
  wire spec_rel;
  wire fixed;
  wire twr_keep;
  wire io_rd;
  wire io_wr;
  wire drn;
  wire rb_done;
  wire free_credit;
  wire lk_rm;
  wire waiter;
  wire [1:0] wcause;
  wire [`BZ_TRK_BITS-1:0] wpos;
  wire blk_way;
  wire blk_rcl;
  wire cnt_way;
  wire exp_snp;
  wire exp_snp_last;
  wire exp_ack;

  bz_trk_entry u_entry (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (alloc),
      .alloc_go      (alloc_go),
      .alloc_lk_need (alloc_lk_need),
      .alloc_lk_fly  (alloc_lk_fly),
      .alloc_rsp_need(alloc_rsp_need),
      .alloc_rsv     (alloc_rsv),
      .alloc_rb_idx  (alloc_rb_idx),
      .alloc_op      (alloc_op),
      .alloc_src     (alloc_src),
      .alloc_txn     (alloc_txn),
      .alloc_kind    (alloc_kind),
      .alloc_set     (alloc_set),
      .gnt_lk        (gnt_lk),
      .gnt_tdb       (gnt_tdb),
      .gnt_job       (gnt_job),
      .gnt_rd        (gnt_rd),
      .gnt_rsp       (gnt_rsp),
      .gnt_tro       (gnt_tro),
      .gnt_twr       (gnt_twr),
      .gnt_book      (gnt_book),
      .gnt_spec      (gnt_spec),
      .gnt_ats       (gnt_ats),
      .gnt_aex       (gnt_aex),
      .gnt_ares      (gnt_ares),
      .tdb_done      (tdb_done),
      .tdb_line      (tdb_line),
      .ats_done      (ats_done),
      .aex_done      (aex_done),
      .f3_sel        (f3_sel),
      .f3_ok         (f3_ok),
      .f3_wait       (f3_wait),
      .f3_cause      (f3_cause),
      .f3_rcl_idx    (f3_rcl_idx),
      .f3_alloc      (f3_alloc),
      .f3_grant      (f3_grant),
      .f3_acks       (d_acks),
      .d_fwd         (d_fwd),
      .d_tdb         (d_tdb),
      .d_job         (d_job),
      .d_rd          (d_rd),
      .d_rd_buf      (d_rd_buf),
      .d_ack         (d_ack),
      .d_rsp         (d_rsp),
      .d_rsp_sd      (d_rsp_sd),
      .d_rsp_final   (d_rsp_final),
      .d_rsp_err     (d_rsp_err),
      .d_dat         (d_dat),
      .d_fixed       (d_fixed),
      .d_tro         (d_tro),
      .d_io_wr       (d_io_wr),
      .d_copy        (d_copy),
      .d_atomic      (d_atomic),
      .f3_fire_tdb   (f3_fire_tdb),
      .f3_fire_job   (f3_fire_job),
      .f3_fire_rd    (f3_fire_rd),
      .f3_pos        (f3_pos),
      .f3_wake       (f3_wake),
      .f3_trk_set    (f3_trk_set),
      .f2_set        (f2_set),
      .lv_valid      (lv_valid),
      .lv_cause      (lv_cause),
      .lv_pos        (lv_pos),
      .rel_ev_valid  (rel_ev_valid),
      .rel_ev_set    (rel_ev_set),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .evt_sel       (evt_sel),
      .evt_ack       (evt_ack),
      .evt_fwded     (evt_fwded),
      .evt_data_home (evt_data_home),
      .evt_wbb       (evt_wbb),
      .dat_sel       (dat_sel),
      .rd_done_sel   (rd_done_sel),
      .rd_done_err   (rd_done_err),
      .wr_acc_sel    (wr_acc_sel),
      .io_cmt_ok     (io_cmt_ok),
      .rq_lk         (rq_lk),
      .rq_tdb        (rq_tdb),
      .rq_job        (rq_job),
      .rq_rd         (rq_rd),
      .rq_rsp        (rq_rsp),
      .rq_tro        (rq_tro),
      .rq_twr        (rq_twr),
      .rq_ats        (rq_ats),
      .rq_aex        (rq_aex),
      .rq_ares       (rq_ares),
      .rq_book       (rq_book),
      .vld           (vld),
      .rb_idx        (rb_idx),
      .op            (op),
      .src           (src),
      .txn           (txn),
      .kind          (kind),
      .set           (set),
      .grant         (grant),
      .db_line       (db_line),
      .db_v          (db_v),
      .way_v         (way_v),
      .fwd           (fwd),
      .rd_buf        (rd_buf),
      .rd_err        (rd_err),
      .rsp_sd        (rsp_sd),
      .rsp_err       (rsp_err),
      .rsp_final     (rsp_final),
      .rsp_rcred     (rsp_rcred),
      .rsp_need      (rsp_need),
      .tdb_sent      (tdb_sent),
      .spec_rel      (spec_rel),
      .fixed         (fixed),
      .twr_keep      (twr_keep),
      .io_rd         (io_rd),
      .io_wr         (io_wr),
      .drn           (drn),
      .rb_done       (rb_done),
      .free_credit   (free_credit),
      .lk_rm         (lk_rm),
      .waiter        (waiter),
      .wcause        (wcause),
      .wpos          (wpos),
      .blk_way       (blk_way),
      .blk_rcl       (blk_rcl),
      .cnt_way       (cnt_way),
      .exp_snp       (exp_snp),
      .exp_snp_last  (exp_snp_last),
      .exp_ack       (exp_ack)
  );

  wire [CNT_W-1:0] acks = u_entry.acks_reg;
  wire lk_fly = u_entry.lk_fly_reg;
  wire lk_need = u_entry.lk_need_reg;

  // a free entry is allocated, the filter answers a lookup in flight, the port arbiters grant only
  // requesting entries, and the response collector passes a SnpResp or CompAck only to an entry that
  // expects one
  wire [10:0] requests = {
    rq_lk, rq_tdb, rq_job, rq_rd, rq_rsp, rq_tro, rq_twr, rq_ats, rq_aex, rq_ares, rq_book
  };
  wire [10:0] grants = {
    gnt_lk,
    gnt_tdb,
    gnt_job,
    gnt_rd,
    gnt_rsp,
    gnt_tro,
    gnt_twr,
    gnt_ats,
    gnt_aex,
    gnt_ares,
    gnt_book
  };

  always @* begin
    if (rst_n) begin
      if (alloc) assume (!vld);
      if (f3_sel) assume (vld && lk_fly);
      assume ((grants & ~requests) == 11'd0);
      if (evt_sel && !evt_ack) assume (exp_snp);
      if (evt_sel && evt_ack) assume (exp_ack);
      if (gnt_spec) assume (lk_fly && !tdb_sent && !db_v);
      if (tdb_done) assume (tdb_sent);
      if (rd_done_sel) assume (u_entry.rd_pend_reg);
      if (wr_acc_sel) assume (u_entry.wacc_pend_reg);
      if (ats_done) assume (u_entry.ats_sent_reg);
      if (aex_done) assume (u_entry.aex_pend_reg);
    end
  end

  // snoops sent and CompAck owed by the lookup result, as the specification gives them: a forward
  // or copy snoops one owner, an invalidation, recall or drain snoops the filter's count, and the
  // requesting agent acknowledges every CompData and the Comp of an upgrade
  wire act_one = (f3_act == `BZ_ACT_FWD) || (f3_act == `BZ_ACT_COPY);
  wire act_count = (f3_act == `BZ_ACT_INV_RD) || (f3_act == `BZ_ACT_INV_COMP) ||
      (f3_act == `BZ_ACT_INV_WR) || (f3_act == `BZ_ACT_RECALL_RD) || (f3_act == `BZ_ACT_DRAIN);
  wire [CNT_W-1:0] snoops = act_one ? {{(CNT_W - 1) {1'b0}}, 1'b1} : act_count ? f3_snp_cnt : {CNT_W{1'b0}};
  wire comp_ack = (kind == `BZ_KIND_AGENT) &&
      ((f3_act == `BZ_ACT_RD) || (f3_act == `BZ_ACT_FWD) || (f3_act == `BZ_ACT_INV_RD) ||
       (f3_act == `BZ_ACT_INV_COMP) || (f3_act == `BZ_ACT_RECALL_RD));
  wire result = f3_sel && !lk_rm && f3_ok;

  // the bookkeeping grant frees the request ahead of a final Comp or finishes the tracker
  wire release_grant = gnt_book && !spec_rel;
  wire finish = release_grant && !rsp_need;

  // ghost state
  reg [CNT_W-1:0] g_sent;
  reg [CNT_W-1:0] g_owed;
  reg g_ack_owed;

  always @(posedge clk) begin
    if (!rst_n || finish) begin
      g_sent     <= {CNT_W{1'b0}};
      g_owed     <= {CNT_W{1'b0}};
      g_ack_owed <= 1'b0;
    end else begin
      if (result) begin
        g_sent     <= snoops;
        g_owed     <= snoops;
        g_ack_owed <= comp_ack;
      end else if (evt_sel && !evt_ack) begin
        g_owed <= g_owed - 1'b1;
      end
      if (evt_sel && evt_ack) g_ack_owed <= 1'b0;
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      ack_count_no_wrap : assert (acks <= g_sent);
      ack_count_exact : assert (acks == g_owed);
      release_acks_zero : assert (!release_grant || g_owed == {CNT_W{1'b0}});
      release_comp_ack : assert (!release_grant || !g_ack_owed);
      line_use_ends_at_free :
      assert (!rb_done || !(rq_lk || rq_tdb || rq_job || rq_rd || rq_tro || rq_twr || rq_ats || rq_aex || way_v));
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (g_owed <= g_sent);
      assert (u_entry.ack_need_reg == g_ack_owed);
      if (!vld) assert (g_sent == {CNT_W{1'b0}} && !g_ack_owed);
      if (!vld) assert (u_entry.wc_reg == 2'd0 && !u_entry.go_reg && !lk_need && !lk_fly && !lk_rm);
      if (!vld) assert (!spec_rel && !fwd && !u_entry.copy_reg);
      assert (!(lk_need && lk_fly));
      if (u_entry.go_reg) assert (u_entry.wc_reg == 2'd0);
      if (lk_rm) assert (u_entry.go_reg && g_owed == {CNT_W{1'b0}} && (lk_need || lk_fly));
      if (rb_done) begin
        assert (vld && u_entry.go_reg && u_entry.wc_reg == 2'd0 && !lk_need && !lk_fly && !lk_rm);
        assert (!u_entry.tdb_need_reg && !tdb_sent && !spec_rel && !u_entry.job_need_reg);
        assert (!u_entry.rd_need_reg && !u_entry.rd_pend_reg && !u_entry.tro_need_reg);
        assert (!u_entry.twr_need_reg && !u_entry.wacc_pend_reg && !u_entry.at_rd_reg);
        assert (!u_entry.ats_need_reg && !u_entry.aex_need_reg && !u_entry.aex_pend_reg);
        assert (!u_entry.ares_need_reg && !way_v && g_owed == {CNT_W{1'b0}} && !g_ack_owed);
      end
      if (fwd || u_entry.copy_reg) assert (g_sent == {{(CNT_W - 1) {1'b0}}, 1'b1});
      if (!u_entry.go_reg) assert (g_sent == {CNT_W{1'b0}} && !g_ack_owed);
      if (lk_fly || lk_need) assert (lk_rm || !u_entry.go_reg);
    end
  end

endmodule
