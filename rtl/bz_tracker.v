`include "bz_defs.vh"

module bz_tracker (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    // dispatch from the request buffer
    input  wire                 dsp_valid,
    output wire                 dsp_ready,
    input  wire [ `BZ_RB_W-1:0] dsp_idx,
    input  wire [`BZ_SLA_W-1:0] dsp_sla,
    // offset and atomic fields are for atomics
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `BZ_PL_W-1:0] dsp_payload,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                          free_valid,
    output wire [          `BZ_RB_W-1:0] free_idx,
    output wire                          free_credit,
    input  wire [`BZ_RB_N*`BZ_SLA_W-1:0] line_flat,

    // filter lookups
    output wire                   lk_valid,
    input  wire                   lk_ready,
    output wire [ `BZ_SFOP_W-1:0] lk_op,
    output wire [  `BZ_HID_W-1:0] lk_hid,
    output wire [  `BZ_SLA_W-1:0] lk_sla,
    output wire [   `BZ_OP_W-1:0] lk_req_op,
    output wire [`BZ_AGENT_W-1:0] lk_agent,
    output wire [ `BZ_KIND_W-1:0] lk_kind,
    output wire                   lk_waiter,

    input  wire                    f1_valid,
    input  wire [   `BZ_HID_W-1:0] f1_hid,
    input  wire [`BZ_SET_BITS-1:0] f1_set,
    output wire                    f1_way_block,
    output wire                    f1_rcl_block,

    input wire                    f2_valid,
    input wire [   `BZ_HID_W-1:0] f2_hid,
    input wire [  `BZ_SFST_W-1:0] f2_status,
    input wire [`BZ_RCL_BITS-1:0] f2_rcl_idx,
    input wire [   `BZ_ACT_W-1:0] f2_act,
    input wire [ `BZ_GRANT_W-1:0] f2_grant,
    input wire [    `BZ_ST_W-1:0] f2_state,
    input wire [ `BZ_AGENT_W-1:0] f2_owner,
    input wire [ `BZ_AGENT_W-1:0] f2_ptr1,
    input wire                    f2_ptr1_v,
    input wire [  `BZ_GROUPS-1:0] f2_vec,
    input wire [`BZ_SNPCNT_W-1:0] f2_snp_cnt,
    // way ownership is kept by the filter pipeline per home id
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BZ_SET_BITS-1:0] f2_set,
    input wire [   `BZ_WAY_W-1:0] f2_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    f2_alloc,

    output wire                 rel_valid,
    output wire [`BZ_HID_W-1:0] rel_hid,

    input wire                    rcl_done_valid,
    input wire [`BZ_RCL_BITS-1:0] rcl_done_idx,

    // memory reads and writes
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [  `BZ_HID_W-1:0] rd_hid,
    output wire [  `BZ_SLA_W-1:0] rd_sla,
    output wire                   rd_to_buf,
    output wire [   `BZ_DB_W-1:0] rd_line,
    output wire [`BZ_AGENT_W-1:0] rd_tgt,
    output wire [  `BZ_TXN_W-1:0] rd_txn,
    output wire [`BZ_GRANT_W-1:0] rd_grant,

    input wire                 rd_done_valid,
    input wire [`BZ_HID_W-1:0] rd_done_hid,
    input wire                 rd_done_err,

    output wire                 twr_valid,
    input  wire                 twr_ready,
    output wire [`BZ_HID_W-1:0] twr_hid,
    output wire [`BZ_SLA_W-1:0] twr_sla,
    output wire [ `BZ_DB_W-1:0] twr_line,
    output wire                 twr_release,

    input wire                 wr_acc_valid,
    input wire [`BZ_HID_W-1:0] wr_acc_hid,
    // write errors are logged by the control unit
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                 wr_done_valid,
    input wire [`BZ_HID_W-1:0] wr_done_hid,
    input wire                 wr_done_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // snoop jobs
    output wire                   job_valid,
    input  wire                   job_ready,
    output wire [  `BZ_HID_W-1:0] job_hid,
    output wire [   `BZ_LA_W-1:0] job_la,
    output wire [`BZ_SNPOP_W-1:0] job_op,
    output wire                   job_coarse,
    output wire [`BZ_AGENT_W-1:0] job_ptr0,
    output wire                   job_ptr0_v,
    output wire [`BZ_AGENT_W-1:0] job_ptr1,
    output wire                   job_ptr1_v,
    output wire [ `BZ_GROUPS-1:0] job_vec,
    output wire [`BZ_AGENT_W-1:0] job_excl,
    output wire                   job_excl_v,
    output wire [`BZ_AGENT_W-1:0] job_fwd_tgt,
    output wire [  `BZ_TXN_W-1:0] job_fwd_txn,

    // home responses
    output wire                 rsp_valid,
    input  wire                 rsp_ready,
    output wire [`BZ_RSP_W-1:0] rsp_flit,

    // data buffer
    output wire                 tdb_valid,
    input  wire                 tdb_ready,
    output wire [`BZ_HID_W-1:0] tdb_hid,
    input  wire [ `BZ_DB_W-1:0] tdb_line,

    output wire                tdb_rel_valid,
    output wire [`BZ_DB_W-1:0] tdb_rel_line,

    output wire                 tro_valid,
    input  wire                 tro_ready,
    output wire [ `BZ_DB_W-1:0] tro_line,
    output wire [`BZ_DAT_W-1:0] tro_hdr,

    input wire                   dat_evt_valid,
    input wire [  `BZ_HID_W-1:0] dat_evt_hid,
    input wire [`BZ_DATOP_W-1:0] dat_evt_op,
    // node and data are for atomics
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BZ_AGENT_W-1:0] dat_evt_node,
    input wire                   dat_evt_last,
    input wire [          127:0] dat_evt_data0,
    /* verilator lint_on UNUSEDSIGNAL */

    // response collector
    input  wire                    evt_valid,
    input  wire [`BZ_TRK_BITS-1:0] evt_trk,
    input  wire                    evt_ack,
    input  wire                    evt_fwded,
    input  wire                    evt_data_home,
    input  wire                    evt_wbb,
    output wire [   `BZ_TRK_N-1:0] exp_snp,
    output wire [   `BZ_TRK_N-1:0] exp_snp_last,
    output wire [   `BZ_TRK_N-1:0] exp_ack,

    // requests answered with an error for a drained cluster
    output reg                   drn_err_valid,
    output reg [`BZ_AGENT_W-1:0] drn_err_agent,
    output reg [   `BZ_LA_W-1:0] drn_err_la
);

  localparam N = `BZ_TRK_N;
  localparam TB = `BZ_TRK_BITS;
  localparam SB = `BZ_SET_BITS;
  localparam [1:0] WC_WAY = 2'd1;
  localparam [1:0] WC_RCL_ANY = 2'd2;
  localparam [1:0] WC_RCL_LINE = 2'd3;
  localparam HIST = 3;

  // tracker state
  wire [            N-1:0] e_vld;
  wire [            N-1:0] rq_lk;
  wire [            N-1:0] rq_tdb;
  wire [            N-1:0] rq_job;
  wire [            N-1:0] rq_rd;
  wire [            N-1:0] rq_rsp;
  wire [            N-1:0] rq_tro;
  wire [            N-1:0] rq_twr;
  wire [            N-1:0] rq_fin;
  wire [   N*`BZ_RB_W-1:0] e_rb_idx;
  wire [   N*`BZ_OP_W-1:0] e_op;
  wire [N*`BZ_AGENT_W-1:0] e_src;
  wire [  N*`BZ_TXN_W-1:0] e_txn;
  wire [ N*`BZ_KIND_W-1:0] e_kind;
  wire [         N*SB-1:0] e_set;
  wire [N*`BZ_GRANT_W-1:0] e_grant;
  wire [   N*`BZ_ST_W-1:0] e_state;
  wire [  N*`BZ_SHR_W-1:0] e_shr;
  wire [   N*`BZ_DB_W-1:0] e_db_line;
  wire [            N-1:0] e_db_v;
  wire [            N-1:0] e_way_v;
  wire [            N-1:0] e_fwd;
  wire [            N-1:0] e_rd_buf;
  wire [            N-1:0] e_rd_err;
  wire [            N-1:0] e_rsp_sd;
  wire [            N-1:0] e_rsp_err;
  wire [            N-1:0] e_rsp_final;
  wire [            N-1:0] e_rsp_rcred;
  wire [            N-1:0] e_rb_done;
  wire [            N-1:0] e_free_credit;
  wire [            N-1:0] e_lk_rm;
  wire [            N-1:0] e_waiter;
  wire [          N*2-1:0] e_wcause;
  wire [         N*TB-1:0] e_wpos;
  wire [            N-1:0] e_blk_way;
  wire [            N-1:0] e_blk_rcl;
  wire [            N-1:0] e_cnt_way;

  // port grants
  wire [            N-1:0] g_lk;
  wire [            N-1:0] g_tdb;
  wire [            N-1:0] g_job;
  wire [            N-1:0] g_rd;
  wire [            N-1:0] g_rsp;
  wire [            N-1:0] g_tro;
  wire [            N-1:0] g_twr;
  wire [            N-1:0] g_fin;
  wire [            N-1:0] g_lk_raw;
  wire [            N-1:0] g_tdb_raw;
  wire [            N-1:0] g_job_raw;
  wire [            N-1:0] g_rd_raw;
  wire [            N-1:0] g_rsp_raw;
  wire [            N-1:0] g_tro_raw;
  wire [            N-1:0] g_twr_raw;
  wire [           TB-1:0] i_lk;
  wire [           TB-1:0] i_tdb;
  wire [           TB-1:0] i_job;
  wire [           TB-1:0] i_rd;
  wire [           TB-1:0] i_rsp;
  wire [           TB-1:0] i_tro;
  wire [           TB-1:0] i_twr;
  wire [           TB-1:0] i_fin;
  wire                     p_lk;
  wire                     p_tdb;
  wire                     p_job;
  wire                     p_rd;
  wire                     p_rsp;
  wire                     p_tro;
  wire                     p_twr;
  wire                     p_fin;

  // a shown request that was not taken is shown again next cycle
  reg                      lock_lk_reg;
  reg                      lock_tdb_reg;
  reg                      lock_job_reg;
  reg                      lock_rd_reg;
  reg                      lock_rsp_reg;
  reg                      lock_tro_reg;
  reg                      lock_twr_reg;
  reg  [           TB-1:0] lock_lk_idx_reg;
  reg  [           TB-1:0] lock_tdb_idx_reg;
  reg  [           TB-1:0] lock_job_idx_reg;
  reg  [           TB-1:0] lock_rd_idx_reg;
  reg  [           TB-1:0] lock_rsp_idx_reg;
  reg  [           TB-1:0] lock_tro_idx_reg;
  reg  [           TB-1:0] lock_twr_idx_reg;

  function automatic [`BZ_SLA_W-1:0] line_of;
    input [`BZ_RB_N*`BZ_SLA_W-1:0] lines;
    input [`BZ_RB_W-1:0] idx;
    begin
      line_of = lines[idx*`BZ_SLA_W+:`BZ_SLA_W];
    end
  endfunction

  function automatic [`BZ_LA_W-1:0] la_of;
    input [`BZ_SLA_W-1:0] sla;
    input [`BZ_SLICE_W-1:0] slice;
    reg     [`BZ_SLICE_W-1:0] low;
    integer                   g;
    begin
      low = slice;
      for (g = 0; g < `BZ_SLA_W / `BZ_SLICE_W; g = g + 1) begin
        low = low ^ sla[g*`BZ_SLICE_W+:`BZ_SLICE_W];
      end
      la_of = {sla, low};
    end
  endfunction

  function automatic [TB-1:0] count_of;
    input [N-1:0] bits;
    integer k;
    begin
      count_of = {TB{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        count_of = count_of + {{(TB - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  function automatic [`BZ_MHID_W-1:0] mhid_of;
    input [TB-1:0] idx;
    begin
      mhid_of         = {`BZ_MHID_W{1'b0}};
      mhid_of[TB-1:0] = idx;
    end
  endfunction

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [TB-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  // allocation
  wire    [ N-1:0] free_vec = ~e_vld;
  reg     [TB-1:0] alloc_idx;
  reg              alloc_found;
  integer          a;

  always @* begin
    alloc_idx   = {TB{1'b0}};
    alloc_found = 1'b0;
    for (a = 0; a < N; a = a + 1) begin
      if (free_vec[a] && !alloc_found) begin
        alloc_idx   = a[TB-1:0];
        alloc_found = 1'b1;
      end
    end
  end

  wire [`BZ_OP_W-1:0] dsp_op = dsp_payload[`BZ_PL_OP];
  wire                   dsp_supported = (dsp_op == `BZ_OP_RD_SHARED) || (dsp_op == `BZ_OP_RD_UNIQUE) ||
                                         (dsp_op == `BZ_OP_UPGRADE) || (dsp_op == `BZ_OP_RD_ONCE) ||
                                         (dsp_op == `BZ_OP_WRITEBACK) || (dsp_op == `BZ_OP_EVICT);
  wire                   dsp_bad = (dsp_payload[`BZ_PL_ERR] != `BZ_ERR_NONE) ||
                                   (dsp_payload[`BZ_PL_KIND] != `BZ_KIND_AGENT) || !dsp_supported;
  wire dsp_fire = dsp_valid && dsp_ready;
  wire dsp_lk = dsp_fire && !dsp_bad;
  wire [N-1:0] alloc_vec = {{(N - 1) {1'b0}}, dsp_fire} << alloc_idx;
  wire alloc_lk_fire = !p_lk && lk_ready;

  assign dsp_ready = |free_vec;

  // lookup issue, pending lookups first, then the new dispatch
  wire [`BZ_AGENT_W-1:0] lk_e_owner = e_shr[i_lk*`BZ_SHR_W+:`BZ_AGENT_W];

  assign lk_valid = p_lk || dsp_lk;
  assign lk_hid = p_lk ? hid_of(i_lk) : hid_of(alloc_idx);
  assign lk_op = (p_lk && e_lk_rm[i_lk]) ? `BZ_SFOP_REMOVE : `BZ_SFOP_LOOKUP;
  assign lk_sla = p_lk ? line_of(line_flat, e_rb_idx[i_lk*`BZ_RB_W+:`BZ_RB_W]) : dsp_sla;
  assign lk_req_op = p_lk ? e_op[i_lk*`BZ_OP_W+:`BZ_OP_W] : dsp_op;
  assign lk_agent  = p_lk ? (e_lk_rm[i_lk] ? lk_e_owner : e_src[i_lk*`BZ_AGENT_W+:`BZ_AGENT_W]) :
                     dsp_payload[`BZ_PL_SRC];
  assign lk_kind = p_lk ? e_kind[i_lk*`BZ_KIND_W+:`BZ_KIND_W] : dsp_payload[`BZ_PL_KIND];
  assign lk_waiter = p_lk && e_waiter[i_lk];

  // f1 blocks for younger accesses
  wire         f1_trk = !f1_hid[`BZ_HID_W-1];
  wire [N-1:0] f1_self = {{(N - 1) {1'b0}}, f1_trk} << f1_hid[TB-1:0];

  assign f1_way_block = f1_valid && |(e_blk_way & ~f1_self);
  assign f1_rcl_block = f1_valid && |(e_blk_rcl & ~f1_self);

  // f2 result
  wire [TB-1:0] f2_idx = f2_hid[TB-1:0];
  wire f2_trk = f2_valid && !f2_hid[`BZ_HID_W-1];
  wire [N-1:0] f2_vec_sel = {{(N - 1) {1'b0}}, f2_trk} << f2_idx;
  wire f2_e_lk_rm = e_lk_rm[f2_idx];
  wire [`BZ_OP_W-1:0] f2_e_op = e_op[f2_idx*`BZ_OP_W+:`BZ_OP_W];
  wire [SB-1:0] f2_e_set = e_set[f2_idx*SB+:SB];
  wire [1:0] f2_e_wc = e_wcause[f2_idx*2+:2];
  wire [TB-1:0] f2_e_wpos = e_wpos[f2_idx*TB+:TB];
  wire f2_lookup = f2_trk && !f2_e_lk_rm && (f2_status == `BZ_SFST_OK);
  wire [`BZ_SHR_W-1:0]      f2_shr = (f2_state == `BZ_ST_COARSE) ? {{(`BZ_SHR_W - `BZ_GROUPS) {1'b0}}, f2_vec} :
                                     {{(`BZ_SHR_W - 2 * `BZ_AGENT_W - 1) {1'b0}}, f2_ptr1_v, f2_ptr1, f2_owner};

  wire d_fwd;
  wire d_tdb;
  wire d_job;
  wire d_rd;
  wire d_rd_buf;
  wire d_ack;
  wire d_rsp;
  wire d_rsp_sd;
  wire d_rsp_final;
  wire d_rsp_err;
  wire d_dat;
  wire [`BZ_SNPCNT_W-1:0] d_acks;
  wire w_tdb;
  wire w_job;
  wire w_rd;
  wire f2_fire_tdb;
  wire f2_fire_job;
  wire f2_fire_rd;

  bz_trk_issue u_issue (
      .f2_lookup  (f2_lookup),
      .f2_act     (f2_act),
      .f2_snp_cnt (f2_snp_cnt),
      .req_op     (f2_e_op),
      .d_fwd      (d_fwd),
      .d_tdb      (d_tdb),
      .d_job      (d_job),
      .d_rd       (d_rd),
      .d_rd_buf   (d_rd_buf),
      .d_ack      (d_ack),
      .d_rsp      (d_rsp),
      .d_rsp_sd   (d_rsp_sd),
      .d_rsp_final(d_rsp_final),
      .d_rsp_err  (d_rsp_err),
      .d_dat      (d_dat),
      .d_acks     (d_acks),
      .tdb_free   (!p_tdb && tdb_ready),
      .job_free   (!p_job && job_ready),
      .rd_free    (!p_rd && rd_ready),
      .w_tdb      (w_tdb),
      .w_job      (w_job),
      .w_rd       (w_rd),
      .fire_tdb   (f2_fire_tdb),
      .fire_job   (f2_fire_job),
      .fire_rd    (f2_fire_rd)
  );

  // wait causes: leave, join position and wake-ups missed in flight
  reg [1:0] f2_cause;
  always @* begin
    case (f2_status)
      `BZ_SFST_WAIT_WAY:      f2_cause = WC_WAY;
      `BZ_SFST_WAIT_RCL_ANY:  f2_cause = WC_RCL_ANY;
      `BZ_SFST_WAIT_RCL_LINE: f2_cause = WC_RCL_LINE;
      default:                f2_cause = 2'd0;
    endcase
  end

  wire f2_is_wait = f2_cause != 2'd0;
  wire f2_e_member = (f2_e_wc == WC_WAY) || (f2_e_wc == WC_RCL_ANY);
  wire          lv_valid = f2_trk && !f2_e_lk_rm && f2_e_member &&
                           ((f2_status == `BZ_SFST_OK) || (f2_is_wait && (f2_cause != f2_e_wc)));
  wire [TB-1:0] join_pos = (f2_cause == WC_WAY) ? count_of(
      e_cnt_way & ~f2_vec_sel
  ) : count_of(
      e_blk_rcl & ~f2_vec_sel
  );
  wire [TB-1:0] eff_pos = (f2_cause == f2_e_wc) ? f2_e_wpos : join_pos;

  // any tracker finishing in a set wakes that set, because a younger access counted as a way
  // claim may finish without ever holding a way
  wire rel_now = p_fin;
  wire [SB-1:0] rel_now_set = e_set[i_fin*SB+:SB];
  reg [HIST-1:0] hist_rel_reg;
  reg [HIST*SB-1:0] hist_rel_set_reg;
  reg [HIST-1:0] hist_rcl_reg;
  reg [HIST*`BZ_RCL_BITS-1:0] hist_rcl_idx_reg;
  reg seen_way;
  reg seen_rcl_any;
  reg seen_rcl_line;
  integer h;

  always @* begin
    seen_way      = rel_now && (rel_now_set == f2_e_set);
    seen_rcl_any  = rcl_done_valid;
    seen_rcl_line = rcl_done_valid && (rcl_done_idx == f2_rcl_idx);
    for (h = 0; h < HIST; h = h + 1) begin
      seen_way = seen_way || (hist_rel_reg[h] && (hist_rel_set_reg[h*SB+:SB] == f2_e_set));
      seen_rcl_any = seen_rcl_any || hist_rcl_reg[h];
      seen_rcl_line = seen_rcl_line ||
                      (hist_rcl_reg[h] && (hist_rcl_idx_reg[h*`BZ_RCL_BITS+:`BZ_RCL_BITS] == f2_rcl_idx));
    end
  end

  wire f2_wake = ((f2_cause == WC_WAY) && seen_way && (eff_pos == {TB{1'b0}})) ||
                 ((f2_cause == WC_RCL_ANY) && seen_rcl_any && (eff_pos == {TB{1'b0}})) ||
                 ((f2_cause == WC_RCL_LINE) && seen_rcl_line);

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_rel_reg <= {HIST{1'b0}};
      hist_rcl_reg <= {HIST{1'b0}};
    end else begin
      hist_rel_reg <= {hist_rel_reg[HIST-2:0], rel_now};
      hist_rcl_reg <= {hist_rcl_reg[HIST-2:0], rcl_done_valid};
    end
  end

  always @(posedge clk) begin
    hist_rel_set_reg <= {hist_rel_set_reg[(HIST-1)*SB-1:0], rel_now_set};
    hist_rcl_idx_reg <= {hist_rcl_idx_reg[(HIST-1)*`BZ_RCL_BITS-1:0], rcl_done_idx};
  end

  // a tracker whose lookup is in f3 waits a cycle before it releases its way
  reg [N-1:0] f3_vec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_vec_reg <= {N{1'b0}};
    end else begin
      f3_vec_reg <= f2_vec_sel;
    end
  end

  // a final Comp frees its request-buffer entry as it leaves, so the reserved credit it carries
  // can never bring a new request into a live entry; a finish that would free a second entry
  // in the same cycle waits
  wire rsp_free = rsp_valid && rsp_ready && e_rsp_final[i_rsp];

  // per-tracker event selects
  wire [N-1:0] evt_vec = {{(N - 1) {1'b0}}, evt_valid} << evt_trk;
  wire         dat_mine = dat_evt_valid && !dat_evt_hid[`BZ_HID_W-1] &&
                          ((dat_evt_op == `BZ_DAT_SNP_DATA) || (dat_evt_op == `BZ_DAT_WB_DATA));
  wire [N-1:0] dat_vec = {{(N - 1) {1'b0}}, dat_mine} << dat_evt_hid[TB-1:0];
  wire [N-1:0] rd_done_vec = {{(N - 1) {1'b0}}, rd_done_valid && !rd_done_hid[`BZ_HID_W-1]} <<
                             rd_done_hid[TB-1:0];
  wire [N-1:0] wr_acc_vec = {{(N - 1) {1'b0}}, wr_acc_valid && !wr_acc_hid[`BZ_HID_W-1]} <<
                            wr_acc_hid[TB-1:0];

  genvar t;
  generate
    for (t = 0; t < N; t = t + 1) begin : g_trk
      bz_trk_entry u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc         (alloc_vec[t]),
          .alloc_lk_fire (alloc_lk_fire),
          .alloc_bad     (dsp_bad),
          .alloc_rb_idx  (dsp_idx),
          .alloc_op      (dsp_op),
          .alloc_src     (dsp_payload[`BZ_PL_SRC]),
          .alloc_txn     (dsp_payload[`BZ_PL_TXN]),
          .alloc_kind    (dsp_payload[`BZ_PL_KIND]),
          .alloc_shared  (dsp_payload[`BZ_PL_SHARED]),
          .alloc_set     (dsp_sla[SB-1:0]),
          .gnt_lk        (g_lk[t]),
          .gnt_tdb       (g_tdb[t]),
          .gnt_job       (g_job[t]),
          .gnt_rd        (g_rd[t]),
          .gnt_rsp       (g_rsp[t]),
          .gnt_tro       (g_tro[t]),
          .gnt_twr       (g_twr[t]),
          .gnt_fin       (g_fin[t]),
          .tdb_line      (tdb_line),
          .f2_sel        (f2_vec_sel[t]),
          .f2_status     (f2_status),
          .f2_rcl_idx    (f2_rcl_idx),
          .f2_alloc      (f2_alloc),
          .f2_grant      (f2_grant),
          .f2_state      (f2_state),
          .f2_shr        (f2_shr),
          .f2_acks       (d_acks),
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
          .f2_fire_tdb   (f2_fire_tdb),
          .f2_fire_job   (f2_fire_job),
          .f2_fire_rd    (f2_fire_rd),
          .f2_pos        (join_pos),
          .f2_wake       (f2_wake),
          .f2_trk_set    (f2_e_set),
          .f1_set        (f1_set),
          .lv_valid      (lv_valid),
          .lv_cause      (f2_e_wc),
          .lv_pos        (f2_e_wpos),
          .rel_ev_valid  (rel_now),
          .rel_ev_set    (rel_now_set),
          .rcl_done_valid(rcl_done_valid),
          .rcl_done_idx  (rcl_done_idx),
          .evt_sel       (evt_vec[t]),
          .evt_ack       (evt_ack),
          .evt_fwded     (evt_fwded),
          .evt_data_home (evt_data_home),
          .evt_wbb       (evt_wbb),
          .dat_sel       (dat_vec[t]),
          .rd_done_sel   (rd_done_vec[t]),
          .rd_done_err   (rd_done_err),
          .wr_acc_sel    (wr_acc_vec[t]),
          .rq_lk         (rq_lk[t]),
          .rq_tdb        (rq_tdb[t]),
          .rq_job        (rq_job[t]),
          .rq_rd         (rq_rd[t]),
          .rq_rsp        (rq_rsp[t]),
          .rq_tro        (rq_tro[t]),
          .rq_twr        (rq_twr[t]),
          .rq_fin        (rq_fin[t]),
          .vld           (e_vld[t]),
          .rb_idx        (e_rb_idx[t*`BZ_RB_W+:`BZ_RB_W]),
          .op            (e_op[t*`BZ_OP_W+:`BZ_OP_W]),
          .src           (e_src[t*`BZ_AGENT_W+:`BZ_AGENT_W]),
          .txn           (e_txn[t*`BZ_TXN_W+:`BZ_TXN_W]),
          .kind          (e_kind[t*`BZ_KIND_W+:`BZ_KIND_W]),
          .set           (e_set[t*SB+:SB]),
          .grant         (e_grant[t*`BZ_GRANT_W+:`BZ_GRANT_W]),
          .state         (e_state[t*`BZ_ST_W+:`BZ_ST_W]),
          .shr           (e_shr[t*`BZ_SHR_W+:`BZ_SHR_W]),
          .db_line       (e_db_line[t*`BZ_DB_W+:`BZ_DB_W]),
          .db_v          (e_db_v[t]),
          .way_v         (e_way_v[t]),
          .fwd           (e_fwd[t]),
          .rd_buf        (e_rd_buf[t]),
          .rd_err        (e_rd_err[t]),
          .rsp_sd        (e_rsp_sd[t]),
          .rsp_err       (e_rsp_err[t]),
          .rsp_final     (e_rsp_final[t]),
          .rsp_rcred     (e_rsp_rcred[t]),
          .rb_done       (e_rb_done[t]),
          .free_credit   (e_free_credit[t]),
          .lk_rm         (e_lk_rm[t]),
          .waiter        (e_waiter[t]),
          .wcause        (e_wcause[t*2+:2]),
          .wpos          (e_wpos[t*TB+:TB]),
          .blk_way       (e_blk_way[t]),
          .blk_rcl       (e_blk_rcl[t]),
          .cnt_way       (e_cnt_way[t]),
          .exp_snp       (exp_snp[t]),
          .exp_snp_last  (exp_snp_last[t]),
          .exp_ack       (exp_ack[t])
      );
    end
  endgenerate

  // port arbiters
  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_lk (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_lk),
      .lock_valid(lock_lk_reg),
      .lock_idx  (lock_lk_idx_reg),
      .advance   (lk_ready),
      .gnt       (g_lk_raw),
      .gnt_idx   (i_lk),
      .any       (p_lk)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_tdb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_tdb),
      .lock_valid(lock_tdb_reg),
      .lock_idx  (lock_tdb_idx_reg),
      .advance   (tdb_ready),
      .gnt       (g_tdb_raw),
      .gnt_idx   (i_tdb),
      .any       (p_tdb)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_job (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_job),
      .lock_valid(lock_job_reg),
      .lock_idx  (lock_job_idx_reg),
      .advance   (job_ready),
      .gnt       (g_job_raw),
      .gnt_idx   (i_job),
      .any       (p_job)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_rd (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_rd),
      .lock_valid(lock_rd_reg),
      .lock_idx  (lock_rd_idx_reg),
      .advance   (rd_ready),
      .gnt       (g_rd_raw),
      .gnt_idx   (i_rd),
      .any       (p_rd)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_rsp),
      .lock_valid(lock_rsp_reg),
      .lock_idx  (lock_rsp_idx_reg),
      .advance   (rsp_ready),
      .gnt       (g_rsp_raw),
      .gnt_idx   (i_rsp),
      .any       (p_rsp)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_tro (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_tro),
      .lock_valid(lock_tro_reg),
      .lock_idx  (lock_tro_idx_reg),
      .advance   (tro_ready),
      .gnt       (g_tro_raw),
      .gnt_idx   (i_tro),
      .any       (p_tro)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_twr (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_twr),
      .lock_valid(lock_twr_reg),
      .lock_idx  (lock_twr_idx_reg),
      .advance   (twr_ready),
      .gnt       (g_twr_raw),
      .gnt_idx   (i_twr),
      .any       (p_twr)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_fin (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (rq_fin & ~f3_vec_reg & (e_rb_done | {N{!rsp_free}})),
      .lock_valid(1'b0),
      .lock_idx  ({TB{1'b0}}),
      .advance   (1'b1),
      .gnt       (g_fin),
      .gnt_idx   (i_fin),
      .any       (p_fin)
  );

  assign g_lk  = g_lk_raw & {N{lk_ready}};
  assign g_tdb = g_tdb_raw & {N{tdb_ready}};
  assign g_job = g_job_raw & {N{job_ready}};
  assign g_rd  = g_rd_raw & {N{rd_ready}};
  assign g_rsp = g_rsp_raw & {N{rsp_ready}};
  assign g_tro = g_tro_raw & {N{tro_ready}};
  assign g_twr = g_twr_raw & {N{twr_ready}};

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_lk_reg  <= 1'b0;
      lock_tdb_reg <= 1'b0;
      lock_job_reg <= 1'b0;
      lock_rd_reg  <= 1'b0;
      lock_rsp_reg <= 1'b0;
      lock_tro_reg <= 1'b0;
      lock_twr_reg <= 1'b0;
    end else begin
      lock_lk_reg  <= lk_valid && !lk_ready;
      lock_tdb_reg <= tdb_valid && !tdb_ready;
      lock_job_reg <= job_valid && !job_ready;
      lock_rd_reg  <= rd_valid && !rd_ready;
      lock_rsp_reg <= rsp_valid && !rsp_ready;
      lock_tro_reg <= tro_valid && !tro_ready;
      lock_twr_reg <= twr_valid && !twr_ready;
    end
  end

  always @(posedge clk) begin
    lock_lk_idx_reg  <= p_lk ? i_lk : alloc_idx;
    lock_tdb_idx_reg <= p_tdb ? i_tdb : f2_idx;
    lock_job_idx_reg <= p_job ? i_job : f2_idx;
    lock_rd_idx_reg  <= p_rd ? i_rd : f2_idx;
    lock_rsp_idx_reg <= i_rsp;
    lock_tro_idx_reg <= i_tro;
    lock_twr_idx_reg <= i_twr;
  end

  // data-buffer reservation
  assign tdb_valid = p_tdb || w_tdb;
  assign tdb_hid   = p_tdb ? hid_of(i_tdb) : f2_hid;

  // memory read, from a waiting tracker or straight from f2
  wire [TB-1:0] rd_sel = p_rd ? i_rd : f2_idx;

  assign rd_valid = p_rd || w_rd;
  assign rd_hid = hid_of(rd_sel);
  assign rd_sla = line_of(line_flat, e_rb_idx[rd_sel*`BZ_RB_W+:`BZ_RB_W]);
  assign rd_to_buf = p_rd ? e_rd_buf[i_rd] : d_rd_buf;
  // a streamed read carries no line, so the field stays still while the read waits
  assign rd_line = !rd_to_buf ? {`BZ_DB_W{1'b0}} : p_rd ? e_db_line[i_rd*`BZ_DB_W+:`BZ_DB_W] : tdb_line;
  assign rd_tgt = e_src[rd_sel*`BZ_AGENT_W+:`BZ_AGENT_W];
  assign rd_txn = e_txn[rd_sel*`BZ_TXN_W+:`BZ_TXN_W];
  assign rd_grant = p_rd ? e_grant[i_rd*`BZ_GRANT_W+:`BZ_GRANT_W] : f2_grant;

  // snoop job, from a waiting tracker or straight from f2
  wire [         TB-1:0] job_sel = p_job ? i_job : f2_idx;
  wire                   job_fwd = p_job ? e_fwd[i_job] : d_fwd;
  wire [   `BZ_ST_W-1:0] job_st = p_job ? e_state[i_job*`BZ_ST_W+:`BZ_ST_W] : f2_state;
  // the top sharer bit is spare in both forms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  `BZ_SHR_W-1:0] job_shr = p_job ? e_shr[i_job*`BZ_SHR_W+:`BZ_SHR_W] : f2_shr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   `BZ_OP_W-1:0] job_req_op = e_op[job_sel*`BZ_OP_W+:`BZ_OP_W];
  wire [`BZ_AGENT_W-1:0] job_src = e_src[job_sel*`BZ_AGENT_W+:`BZ_AGENT_W];
  reg  [`BZ_SNPOP_W-1:0] job_fwd_op;

  always @* begin
    case (job_req_op)
      `BZ_OP_RD_SHARED: job_fwd_op = `BZ_SNP_FWD_SHARED;
      `BZ_OP_RD_ONCE:   job_fwd_op = `BZ_SNP_FWD_ONCE;
      default:          job_fwd_op = `BZ_SNP_FWD_UNIQUE;
    endcase
  end

  assign job_valid   = p_job || w_job;
  assign job_hid     = hid_of(job_sel);
  assign job_la      = la_of(line_of(line_flat, e_rb_idx[job_sel*`BZ_RB_W+:`BZ_RB_W]), slice_id);
  assign job_op      = job_fwd ? job_fwd_op : `BZ_SNP_INV;
  assign job_coarse  = !job_fwd && (job_st == `BZ_ST_COARSE);
  assign job_ptr0    = job_shr[`BZ_SHR_PTR0];
  assign job_ptr0_v  = job_fwd || (job_st != `BZ_ST_COARSE);
  assign job_ptr1    = job_shr[`BZ_SHR_PTR1];
  assign job_ptr1_v  = !job_fwd && (job_st == `BZ_ST_PTR) && job_shr[`BZ_SHR_PTR1_V];
  assign job_vec     = job_coarse ? job_shr[`BZ_SHR_VEC] : {`BZ_GROUPS{1'b0}};
  assign job_excl    = job_src;
  assign job_excl_v  = !job_fwd;
  assign job_fwd_tgt = job_fwd ? job_src : {`BZ_AGENT_W{1'b0}};
  assign job_fwd_txn = job_fwd ? e_txn[job_sel*`BZ_TXN_W+:`BZ_TXN_W] : {`BZ_TXN_W{1'b0}};

  // home responses
  reg [`BZ_RSP_W-1:0] rsp_flit_r;

  always @* begin
    rsp_flit_r                = {`BZ_RSP_W{1'b0}};
    rsp_flit_r[`BZ_RSP_OP]    = e_rsp_sd[i_rsp] ? `BZ_RSP_SEND_DATA : `BZ_RSP_COMP;
    rsp_flit_r[`BZ_RSP_NODE]  = e_src[i_rsp*`BZ_AGENT_W+:`BZ_AGENT_W];
    rsp_flit_r[`BZ_RSP_HID]   = mhid_of(i_rsp);
    rsp_flit_r[`BZ_RSP_TXN]   = e_txn[i_rsp*`BZ_TXN_W+:`BZ_TXN_W];
    rsp_flit_r[`BZ_RSP_ERR]   = e_rsp_err[i_rsp];
    rsp_flit_r[`BZ_RSP_RCRED] = e_rsp_rcred[i_rsp];
  end

  assign rsp_valid = p_rsp;
  assign rsp_flit  = rsp_flit_r;

  // data-buffer read-out as CompData
  reg [`BZ_DAT_W-1:0] tro_hdr_r;

  always @* begin
    tro_hdr_r                = {`BZ_DAT_W{1'b0}};
    tro_hdr_r[`BZ_DAT_OP]    = `BZ_DAT_COMP_DATA;
    tro_hdr_r[`BZ_DAT_NODE]  = e_src[i_tro*`BZ_AGENT_W+:`BZ_AGENT_W];
    tro_hdr_r[`BZ_DAT_HID]   = mhid_of(i_tro);
    tro_hdr_r[`BZ_DAT_TXN]   = e_txn[i_tro*`BZ_TXN_W+:`BZ_TXN_W];
    tro_hdr_r[`BZ_DAT_STATE] = e_grant[i_tro*`BZ_GRANT_W+:`BZ_GRANT_W];
    tro_hdr_r[`BZ_DAT_ERR]   = e_rd_err[i_tro];
  end

  assign tro_valid = p_tro;
  assign tro_line = e_db_line[i_tro*`BZ_DB_W+:`BZ_DB_W];
  assign tro_hdr = tro_hdr_r;

  // memory write of a data-buffer line
  assign twr_valid = p_twr;
  assign twr_hid = hid_of(i_twr);
  assign twr_sla = line_of(line_flat, e_rb_idx[i_twr*`BZ_RB_W+:`BZ_RB_W]);
  assign twr_line = e_db_line[i_twr*`BZ_DB_W+:`BZ_DB_W];
  assign twr_release = 1'b1;

  // entry free at the final Comp or at finish, way release and line release at finish
  wire [`BZ_RB_W-1:0] rsp_rb_idx = e_rb_idx[i_rsp*`BZ_RB_W+:`BZ_RB_W];
  wire [`BZ_RB_W-1:0] fin_rb_idx = e_rb_idx[i_fin*`BZ_RB_W+:`BZ_RB_W];

  assign free_valid = rsp_free || (p_fin && !e_rb_done[i_fin]);
  assign free_idx = rsp_free ? rsp_rb_idx : fin_rb_idx;
  assign free_credit = !rsp_free && e_free_credit[i_fin];
  assign rel_valid = p_fin && e_way_v[i_fin];
  assign rel_hid = hid_of(i_fin);
  assign tdb_rel_valid = p_fin && e_db_v[i_fin];
  assign tdb_rel_line = e_db_line[i_fin*`BZ_DB_W+:`BZ_DB_W];

  // drained-cluster errors for the log
  always @(posedge clk) begin
    if (!rst_n) begin
      drn_err_valid <= 1'b0;
    end else begin
      drn_err_valid <= f2_lookup && (f2_act == `BZ_ACT_ERR);
    end
  end

  always @(posedge clk) begin
    drn_err_agent <= e_src[f2_idx*`BZ_AGENT_W+:`BZ_AGENT_W];
    drn_err_la    <= la_of(line_of(line_flat, e_rb_idx[f2_idx*`BZ_RB_W+:`BZ_RB_W]), slice_id);
  end

endmodule
