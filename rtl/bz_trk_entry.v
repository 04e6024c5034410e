`include "bz_defs.vh"

module bz_trk_entry (
    input wire clk,
    input wire rst_n,

    // allocation at dispatch
    input wire                    alloc,
    input wire                    alloc_go,
    input wire                    alloc_lk_need,
    input wire                    alloc_lk_fly,
    input wire                    alloc_rsp_need,
    input wire                    alloc_rsv,
    input wire [    `BZ_RB_W-1:0] alloc_rb_idx,
    input wire [    `BZ_OP_W-1:0] alloc_op,
    input wire [ `BZ_AGENT_W-1:0] alloc_src,
    input wire [   `BZ_TXN_W-1:0] alloc_txn,
    input wire [  `BZ_KIND_W-1:0] alloc_kind,
    input wire [`BZ_SET_BITS-1:0] alloc_set,

    // port grants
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

    // lookup result at f3
    input wire                    f3_sel,
    input wire                    f3_ok,
    input wire                    f3_wait,
    input wire [             1:0] f3_cause,
    input wire [`BZ_RCL_BITS-1:0] f3_rcl_idx,
    input wire                    f3_alloc,
    input wire [ `BZ_GRANT_W-1:0] f3_grant,
    input wire [`BZ_SNPCNT_W-1:0] f3_acks,
    input wire                    d_fwd,
    input wire                    d_tdb,
    input wire                    d_job,
    input wire                    d_rd,
    input wire                    d_rd_buf,
    input wire                    d_ack,
    input wire                    d_rsp,
    input wire                    d_rsp_sd,
    input wire                    d_rsp_final,
    input wire                    d_rsp_err,
    input wire                    d_dat,
    input wire                    d_fixed,
    input wire                    d_tro,
    input wire                    d_io_wr,
    input wire                    d_copy,
    input wire                    d_atomic,
    input wire                    f3_fire_tdb,
    input wire                    f3_fire_job,
    input wire                    f3_fire_rd,
    input wire [`BZ_TRK_BITS-1:0] f3_pos,
    input wire                    f3_wake,
    input wire [`BZ_SET_BITS-1:0] f3_trk_set,
    input wire [`BZ_SET_BITS-1:0] f2_set,

    // waiter bookkeeping
    input wire                    lv_valid,
    input wire [             1:0] lv_cause,
    input wire [`BZ_TRK_BITS-1:0] lv_pos,
    input wire                    rel_ev_valid,
    input wire [`BZ_SET_BITS-1:0] rel_ev_set,
    input wire                    rcl_done_valid,
    input wire [`BZ_RCL_BITS-1:0] rcl_done_idx,

    // events
    input wire evt_sel,
    input wire evt_ack,
    input wire evt_fwded,
    input wire evt_data_home,
    input wire evt_wbb,
    input wire dat_sel,
    input wire rd_done_sel,
    input wire rd_done_err,
    input wire wr_acc_sel,
    input wire [`BZ_IO_SLOTS-1:0] io_cmt_ok,

    // port requests
    output wire rq_lk,
    output wire rq_tdb,
    output wire rq_job,
    output wire rq_rd,
    output wire rq_rsp,
    output wire rq_tro,
    output wire rq_twr,
    output wire rq_ats,
    output wire rq_aex,
    output wire rq_ares,
    output wire rq_book,

    // state seen by the shared ports
    output wire                    vld,
    output wire [    `BZ_RB_W-1:0] rb_idx,
    output wire [    `BZ_OP_W-1:0] op,
    output wire [ `BZ_AGENT_W-1:0] src,
    output wire [   `BZ_TXN_W-1:0] txn,
    output wire [  `BZ_KIND_W-1:0] kind,
    output wire [`BZ_SET_BITS-1:0] set,
    output wire [ `BZ_GRANT_W-1:0] grant,
    output wire [    `BZ_DB_W-1:0] db_line,
    output wire                    db_v,
    output wire                    way_v,
    output wire                    fwd,
    output wire                    rd_buf,
    output wire                    rd_err,
    output wire                    rsp_sd,
    output wire                    rsp_err,
    output wire                    rsp_final,
    output wire                    rsp_rcred,
    output wire                    rsp_need,
    output wire                    tdb_sent,
    output wire                    spec_rel,
    output wire                    fixed,
    output wire                    twr_keep,
    output wire                    io_rd,
    output wire                    io_wr,
    output wire                    drn,
    output wire                    rb_done,
    output wire                    free_credit,
    output wire                    lk_rm,
    output wire                    waiter,
    output wire [             1:0] wcause,
    output wire [`BZ_TRK_BITS-1:0] wpos,
    output wire                    blk_way,
    output wire                    blk_rcl,
    output wire                    cnt_way,
    output wire                    exp_snp,
    output wire                    exp_snp_last,
    output wire                    exp_ack
);

  localparam [1:0] WC_NONE = 2'd0;
  localparam [1:0] WC_WAY = 2'd1;
  localparam [1:0] WC_RCL_ANY = 2'd2;
  localparam [1:0] WC_RCL_LINE = 2'd3;
  localparam [1:0] DAT_FULL = 2'd2;
  localparam [`BZ_DB_W-1:0] IO_BASE = `BZ_DB_IO_BASE;

  // control
  reg                     vld_reg;
  reg                     go_reg;
  reg                     lk_need_reg;
  reg                     lk_fly_reg;
  reg                     lk_rm_reg;
  reg  [             1:0] wc_reg;
  reg  [`BZ_TRK_BITS-1:0] wpos_reg;
  reg                     way_v_reg;
  reg                     fwd_reg;
  reg  [`BZ_SNPCNT_W-1:0] acks_reg;
  reg                     tdb_need_reg;
  reg                     tdb_sent_reg;
  reg                     spec_rel_reg;
  reg                     db_v_reg;
  reg                     job_need_reg;
  reg                     rd_need_reg;
  reg                     rd_buf_reg;
  reg                     rd_pend_reg;
  reg                     rsp_need_reg;
  reg                     rsp_sd_reg;
  reg                     rsp_final_reg;
  reg                     rsp_err_reg;
  reg                     crd_sent_reg;
  reg                     rb_done_reg;
  reg                     tro_need_reg;
  reg  [             1:0] dat_cnt_reg;
  reg                     twr_need_reg;
  reg                     wacc_pend_reg;
  reg                     ack_need_reg;
  reg                     fixed_reg;
  reg                     keep_reg;
  reg                     dat_wait_reg;
  reg                     copy_reg;
  reg                     at_rd_reg;
  reg                     ats_need_reg;
  reg                     ats_sent_reg;
  reg                     aex_need_reg;
  reg                     aex_pend_reg;
  reg                     ares_need_reg;

  // data
  reg  [    `BZ_RB_W-1:0] rb_idx_reg;
  reg  [    `BZ_OP_W-1:0] op_reg;
  reg  [ `BZ_AGENT_W-1:0] src_reg;
  reg  [   `BZ_TXN_W-1:0] txn_reg;
  reg  [  `BZ_KIND_W-1:0] kind_reg;
  reg                     rsv_reg;
  reg  [`BZ_SET_BITS-1:0] set_reg;
  reg  [ `BZ_GRANT_W-1:0] grant_reg;
  reg  [    `BZ_DB_W-1:0] db_line_reg;
  reg  [`BZ_RCL_BITS-1:0] wrcl_reg;
  reg                     rd_err_reg;

  wire                    member;
  wire                    f3_set_hit;
  wire                    lv_hit;
  wire                    wake;
  wire                    snp_evt;
  wire                    ack_evt;
  wire                    gnt_fin;
  wire                    gnt_free;
  wire                    done;
  wire                    f3_line_use;
  wire                    io_ok;
  wire                    data_in;

  // request kinds of the new transactions
  wire                    is_io_rd = (kind_reg == `BZ_KIND_IO) && (op_reg == `BZ_OP_IO_READ);
  wire                    is_io_wr = (kind_reg == `BZ_KIND_IO) && (op_reg != `BZ_OP_IO_READ);
  wire                    is_atomic = (kind_reg == `BZ_KIND_AGENT) && (op_reg == `BZ_OP_ATOMIC);
  wire                    is_drain = kind_reg == `BZ_KIND_DRAIN;

  // waiter groups and wake-ups
  assign member = (wc_reg == WC_WAY) || (wc_reg == WC_RCL_ANY);
  assign f3_set_hit = set_reg == f3_trk_set;
  assign lv_hit = lv_valid && !f3_sel && member && (wc_reg == lv_cause) &&
                  ((wc_reg == WC_RCL_ANY) || f3_set_hit);
  assign wake = ((wc_reg == WC_WAY) && rel_ev_valid && (rel_ev_set == set_reg) &&
                 (wpos_reg == {`BZ_TRK_BITS{1'b0}})) ||
                ((wc_reg == WC_RCL_ANY) && rcl_done_valid && (wpos_reg == {`BZ_TRK_BITS{1'b0}})) ||
                ((wc_reg == WC_RCL_LINE) && rcl_done_valid && (rcl_done_idx == wrcl_reg)) ||
                (lv_hit && (lv_pos == {`BZ_TRK_BITS{1'b0}}) &&
                 (wpos_reg == {{(`BZ_TRK_BITS - 1) {1'b0}}, 1'b1}));

  assign snp_evt = evt_sel && !evt_ack && (acks_reg != {`BZ_SNPCNT_W{1'b0}});
  assign ack_evt = evt_sel && evt_ack;

  // the bookkeeping grant either frees the entry ahead of a final Comp or finishes the tracker
  assign gnt_free = gnt_book && !spec_rel_reg && rsp_need_reg;
  assign gnt_fin = gnt_book && !spec_rel_reg && !rsp_need_reg;

  // a line reserved ahead of the lookup result is kept only if that result asks for one
  assign f3_line_use = f3_sel && !lk_rm_reg && f3_ok && d_tdb;

  // control state
  always @(posedge clk) begin
    if (!rst_n || gnt_fin) begin
      vld_reg       <= 1'b0;
      go_reg        <= 1'b0;
      lk_need_reg   <= 1'b0;
      lk_fly_reg    <= 1'b0;
      lk_rm_reg     <= 1'b0;
      wc_reg        <= WC_NONE;
      wpos_reg      <= {`BZ_TRK_BITS{1'b0}};
      way_v_reg     <= 1'b0;
      fwd_reg       <= 1'b0;
      acks_reg      <= {`BZ_SNPCNT_W{1'b0}};
      tdb_need_reg  <= 1'b0;
      tdb_sent_reg  <= 1'b0;
      spec_rel_reg  <= 1'b0;
      db_v_reg      <= 1'b0;
      job_need_reg  <= 1'b0;
      rd_need_reg   <= 1'b0;
      rd_buf_reg    <= 1'b0;
      rd_pend_reg   <= 1'b0;
      rsp_need_reg  <= 1'b0;
      rsp_sd_reg    <= 1'b0;
      rsp_final_reg <= 1'b0;
      rsp_err_reg   <= 1'b0;
      crd_sent_reg  <= 1'b0;
      rb_done_reg   <= 1'b0;
      tro_need_reg  <= 1'b0;
      dat_cnt_reg   <= 2'd0;
      twr_need_reg  <= 1'b0;
      wacc_pend_reg <= 1'b0;
      ack_need_reg  <= 1'b0;
      fixed_reg     <= 1'b0;
      keep_reg      <= 1'b0;
      dat_wait_reg  <= 1'b0;
      copy_reg      <= 1'b0;
      at_rd_reg     <= 1'b0;
      ats_need_reg  <= 1'b0;
      ats_sent_reg  <= 1'b0;
      aex_need_reg  <= 1'b0;
      aex_pend_reg  <= 1'b0;
      ares_need_reg <= 1'b0;
    end else if (alloc) begin
      vld_reg       <= 1'b1;
      go_reg        <= alloc_go;
      lk_need_reg   <= alloc_lk_need;
      lk_fly_reg    <= alloc_lk_fly;
      rsp_need_reg  <= alloc_rsp_need;
      rsp_final_reg <= 1'b1;
      rsp_err_reg   <= 1'b1;
    end else if (vld_reg) begin
      // lookup issue
      if (gnt_lk) begin
        lk_need_reg <= 1'b0;
        lk_fly_reg  <= 1'b1;
      end

      // lookup result
      if (f3_sel) begin
        lk_fly_reg <= 1'b0;
        if (lk_rm_reg) begin
          if (f3_ok) begin
            lk_rm_reg <= 1'b0;
          end else begin
            lk_need_reg <= 1'b1;
          end
        end else if (f3_ok) begin
          go_reg       <= 1'b1;
          wc_reg       <= WC_NONE;
          wpos_reg     <= {`BZ_TRK_BITS{1'b0}};
          way_v_reg    <= f3_alloc;
          fwd_reg      <= d_fwd;
          acks_reg     <= f3_acks;
          tdb_need_reg <= d_tdb;
          if (f3_fire_tdb) begin
            tdb_sent_reg <= 1'b1;
          end
          job_need_reg  <= d_job && !f3_fire_job;
          rd_need_reg   <= d_rd && !f3_fire_rd;
          rd_buf_reg    <= d_rd_buf;
          rd_pend_reg   <= f3_fire_rd;
          tro_need_reg  <= d_tro;
          ack_need_reg  <= d_ack;
          rsp_need_reg  <= d_rsp;
          rsp_sd_reg    <= d_rsp_sd;
          rsp_final_reg <= d_rsp_final;
          rsp_err_reg   <= d_rsp_err;
          twr_need_reg  <= d_dat || d_io_wr;
          dat_wait_reg  <= d_dat;
          fixed_reg     <= d_fixed;
          keep_reg      <= d_io_wr;
          copy_reg      <= d_copy;
          at_rd_reg     <= d_atomic;
          ats_need_reg  <= d_atomic;
          aex_need_reg  <= d_atomic;
          ares_need_reg <= d_atomic;
        end else if (f3_wait) begin
          wc_reg      <= f3_cause;
          lk_need_reg <= f3_wake;
          if (f3_cause != wc_reg) begin
            wpos_reg <= f3_pos;
          end
        end else begin
          lk_need_reg <= 1'b1;
        end
      end else begin
        if (lv_hit && (wpos_reg > lv_pos)) begin
          wpos_reg <= wpos_reg - 1'b1;
        end
        if (wake && !lk_need_reg && !lk_fly_reg) begin
          lk_need_reg <= 1'b1;
        end
      end

      // snoop responses and acks
      if (snp_evt) begin
        acks_reg <= acks_reg - 1'b1;
        if (evt_data_home) begin
          dat_wait_reg <= 1'b1;
          if (is_drain) begin
            twr_need_reg <= 1'b1;
          end
        end
        // an owner with no copy leaves an i/o read to memory, and a copy surrendered from its
        // write-back buffer is also written to memory and the owner removed from the filter
        if (copy_reg) begin
          if (!evt_data_home) begin
            rd_need_reg <= 1'b1;
          end else if (evt_wbb) begin
            twr_need_reg <= 1'b1;
            keep_reg     <= 1'b1;
            lk_need_reg  <= 1'b1;
            lk_rm_reg    <= 1'b1;
          end
        end
        if (fwd_reg) begin
          if (!evt_fwded) begin
            rd_need_reg <= 1'b1;
          end
          if (evt_data_home && db_v_reg) begin
            twr_need_reg <= 1'b1;
          end
          // an owner that answered from its write-back buffer leaves the entry
          if (evt_wbb && ((op_reg == `BZ_OP_RD_SHARED) || (op_reg == `BZ_OP_RD_ONCE))) begin
            lk_need_reg <= 1'b1;
            lk_rm_reg   <= 1'b1;
          end
        end
      end
      if (ack_evt) begin
        ack_need_reg <= 1'b0;
      end
      if (dat_sel && (dat_cnt_reg != DAT_FULL)) begin
        dat_cnt_reg <= dat_cnt_reg + 1'b1;
      end
      if (rd_done_sel) begin
        rd_pend_reg <= 1'b0;
        if (rd_done_err) begin
          aex_need_reg <= 1'b0;
        end
      end

      // atomics: memory read only when no dirty copy came back, then execute, write and answer
      if (at_rd_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) && !tdb_need_reg) begin
        at_rd_reg <= 1'b0;
        if (!dat_wait_reg) begin
          rd_need_reg <= 1'b1;
        end
      end
      if (gnt_ats) begin
        ats_sent_reg <= 1'b1;
      end
      if (ats_done) begin
        ats_need_reg <= 1'b0;
        ats_sent_reg <= 1'b0;
      end
      if (gnt_aex) begin
        aex_need_reg <= 1'b0;
        aex_pend_reg <= 1'b1;
      end
      if (aex_done) begin
        aex_pend_reg <= 1'b0;
        twr_need_reg <= 1'b1;
      end
      if (gnt_ares) begin
        ares_need_reg <= 1'b0;
      end
      if (wr_acc_sel) begin
        wacc_pend_reg <= 1'b0;
      end

      // port grants
      if (gnt_tdb || gnt_spec) begin
        tdb_sent_reg <= 1'b1;
      end
      if (tdb_done) begin
        tdb_sent_reg <= 1'b0;
        db_v_reg     <= 1'b1;
        if (tdb_need_reg || f3_line_use) begin
          tdb_need_reg <= 1'b0;
        end else begin
          spec_rel_reg <= 1'b1;
        end
      end
      if (gnt_book && spec_rel_reg) begin
        spec_rel_reg <= 1'b0;
        db_v_reg     <= 1'b0;
      end
      if (gnt_job) begin
        job_need_reg <= 1'b0;
      end
      if (gnt_rd) begin
        rd_need_reg <= 1'b0;
        rd_pend_reg <= 1'b1;
      end
      if (gnt_rsp) begin
        rsp_need_reg <= 1'b0;
        crd_sent_reg <= rsp_final_reg && rsv_reg;
      end
      if (gnt_free) begin
        rb_done_reg <= 1'b1;
        way_v_reg   <= 1'b0;
      end
      if (gnt_tro) begin
        tro_need_reg <= 1'b0;
      end
      if (gnt_twr) begin
        twr_need_reg  <= 1'b0;
        wacc_pend_reg <= 1'b1;
        dat_wait_reg  <= 1'b0;
        dat_cnt_reg   <= 2'd0;
        // an i/o read keeps its line for the hand-over, and a set-aside line is never released
        if (!keep_reg || is_io_wr) begin
          db_v_reg <= 1'b0;
        end
      end
    end
  end

  // request fields and results
  always @(posedge clk) begin
    if (alloc) begin
      rb_idx_reg <= alloc_rb_idx;
      op_reg     <= alloc_op;
      src_reg    <= alloc_src;
      txn_reg    <= alloc_txn;
      kind_reg   <= alloc_kind;
      rsv_reg    <= alloc_rsv;
      set_reg    <= alloc_set;
    end
    if (f3_sel && !lk_rm_reg && f3_ok) begin
      grant_reg <= f3_grant;
    end
    if (f3_sel && f3_wait) begin
      wrcl_reg <= f3_rcl_idx;
    end
    if (tdb_done) begin
      // the data buffer answers a set-aside reservation with a pool line number, so the set-aside
      // line is named here
      db_line_reg <= fixed_reg ? IO_BASE + {{(`BZ_DB_W - `BZ_IO_SLOT_W) {1'b0}}, src_reg[`BZ_IO_SLOT_W-1:0]} :
                                 tdb_line;
    end
    if (alloc) begin
      rd_err_reg <= 1'b0;
    end else if (rd_done_sel) begin
      rd_err_reg <= rd_done_err;
    end
  end

  // port requests
  assign rq_lk = vld_reg && lk_need_reg;
  assign rq_tdb = vld_reg && tdb_need_reg && !tdb_sent_reg && !spec_rel_reg;
  assign rq_job = vld_reg && job_need_reg && !tdb_need_reg;
  assign rq_rd = vld_reg && rd_need_reg && !tdb_need_reg && !twr_need_reg && !wacc_pend_reg;
  assign rq_rsp = vld_reg && rsp_need_reg && !tdb_need_reg && !ats_need_reg &&
                  ((acks_reg == {`BZ_SNPCNT_W{1'b0}}) || is_atomic) && (!rsp_final_reg || rb_done_reg);
  assign rq_tro = vld_reg && tro_need_reg && db_v_reg && !tdb_need_reg && !rd_need_reg &&
                  !rd_pend_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}});
  assign io_ok = io_cmt_ok[src_reg[`BZ_IO_SLOT_W-1:0]];
  assign data_in = !dat_wait_reg || (dat_cnt_reg == DAT_FULL);
  assign rq_twr = vld_reg && twr_need_reg && db_v_reg && data_in &&
                  (!is_io_wr || ((acks_reg == {`BZ_SNPCNT_W{1'b0}}) && io_ok));
  assign rq_ats = vld_reg && ats_need_reg && !ats_sent_reg;
  assign rq_aex = vld_reg && aex_need_reg && !at_rd_reg && !ats_need_reg && db_v_reg &&
                  !rd_need_reg && !rd_pend_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) && data_in;
  assign rq_ares = vld_reg && ares_need_reg && !aex_need_reg && !aex_pend_reg && !at_rd_reg &&
                   !rd_need_reg && !rd_pend_reg && !twr_need_reg && !wacc_pend_reg &&
                   (acks_reg == {`BZ_SNPCNT_W{1'b0}});

  // a final Comp leaves only after its entry has been freed, so the reserved credit it carries
  // never finds the entry live
  assign done = vld_reg && go_reg && !lk_need_reg && !lk_fly_reg && (wc_reg == WC_NONE) &&
                !tdb_need_reg && !tdb_sent_reg && !spec_rel_reg && !job_need_reg && !rd_need_reg && !rd_pend_reg &&
                !tro_need_reg && !twr_need_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) &&
                !wacc_pend_reg && !ack_need_reg && !ats_need_reg && !aex_need_reg && !aex_pend_reg &&
                !ares_need_reg && !at_rd_reg && data_in;
  assign rq_book = (vld_reg && spec_rel_reg) ||
                   (done && (!rsp_need_reg || (rsp_final_reg && !rb_done_reg)));

  assign vld = vld_reg;
  assign rb_idx = rb_idx_reg;
  assign op = op_reg;
  assign src = src_reg;
  assign txn = txn_reg;
  assign kind = kind_reg;
  assign set = set_reg;
  assign grant = grant_reg;
  assign db_line = db_line_reg;
  assign db_v = db_v_reg;
  assign way_v = way_v_reg;
  assign fwd = fwd_reg;
  assign rd_buf = rd_buf_reg;
  assign rd_err = rd_err_reg;
  assign rsp_sd = rsp_sd_reg;
  assign rsp_err = rsp_err_reg;
  assign rsp_final = rsp_final_reg;
  assign rsp_rcred = rsp_final_reg && rsv_reg;
  assign rsp_need = rsp_need_reg;
  assign tdb_sent = tdb_sent_reg;
  assign spec_rel = spec_rel_reg;
  assign fixed = fixed_reg;
  assign twr_keep = keep_reg;
  assign io_rd = is_io_rd;
  assign io_wr = is_io_wr;
  assign drn = is_drain;
  assign rb_done = rb_done_reg;
  assign free_credit = rsv_reg && !crd_sent_reg;
  assign lk_rm = lk_rm_reg;
  assign waiter = member || lk_rm_reg;
  assign wcause = wc_reg;
  assign wpos = wpos_reg;
  assign blk_way = vld_reg && (wc_reg == WC_WAY) && (set_reg == f2_set);
  assign blk_rcl = vld_reg && (wc_reg == WC_RCL_ANY);
  assign cnt_way = vld_reg && (wc_reg == WC_WAY) && f3_set_hit;
  assign exp_snp = vld_reg && (acks_reg != {`BZ_SNPCNT_W{1'b0}});
  assign exp_snp_last = acks_reg == {{(`BZ_SNPCNT_W - 1) {1'b0}}, 1'b1};
  assign exp_ack = vld_reg && ack_need_reg;

endmodule
