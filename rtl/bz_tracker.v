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

    output wire                free_valid,
    output wire [`BZ_RB_W-1:0] free_idx,
    output wire                free_credit,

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

    output wire f1_way_block,
    output wire f1_rcl_block,

    input wire                    f2_valid,
    input wire [   `BZ_HID_W-1:0] f2_hid,
    input wire [`BZ_SET_BITS-1:0] f2_set,

    input wire                    f3_valid,
    input wire [   `BZ_HID_W-1:0] f3_hid,
    input wire [  `BZ_SFST_W-1:0] f3_status,
    input wire [`BZ_RCL_BITS-1:0] f3_rcl_idx,
    input wire [   `BZ_ACT_W-1:0] f3_act,
    input wire [ `BZ_GRANT_W-1:0] f3_grant,
    input wire [    `BZ_ST_W-1:0] f3_state,
    input wire [ `BZ_AGENT_W-1:0] f3_owner,
    input wire [ `BZ_AGENT_W-1:0] f3_ptr1,
    input wire                    f3_ptr1_v,
    input wire [  `BZ_GROUPS-1:0] f3_vec,
    input wire [`BZ_SNPCNT_W-1:0] f3_snp_cnt,
    input wire                    f3_alloc,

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
    input wire                 wr_read_valid,
    input wire [`BZ_HID_W-1:0] wr_read_hid,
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
    output wire                 tdb_fixed,
    output wire [ `BZ_DB_W-1:0] tdb_fixed_line,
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

    // i/o port
    output wire                     io_acq_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_acq_slot,
    output wire                     io_cmt_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_cmt_slot,
    output wire                     io_rdy_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    output wire [     `BZ_DB_W-1:0] io_rdy_line,
    output wire                     io_rdy_err,
    input  wire [ `BZ_IO_SLOTS-1:0] io_cmt_ok,

    // atomic unit
    output wire                 ats_valid,
    input  wire                 ats_ready,
    output wire [`BZ_HID_W-1:0] ats_hid,
    output wire                 aex_valid,
    input  wire                 aex_ready,
    output wire [`BZ_HID_W-1:0] aex_hid,
    output wire [ `BZ_DB_W-1:0] aex_line,
    output wire [`BZ_AOP_W-1:0] aex_aop,
    output wire                 aex_size,
    output wire [`BZ_OFF_W-1:0] aex_off,
    input  wire                 aex_done_valid,
    input  wire [`BZ_HID_W-1:0] aex_done_hid,
    output wire                 ares_valid,
    input  wire                 ares_ready,
    output wire [`BZ_HID_W-1:0] ares_hid,
    output wire [         23:0] ares_flit_hdr,

    // drain engine
    output wire                 drn_fin_valid,
    output wire [`BZ_TRK_N-1:0] trk_live,

    // requests answered with an error for a drained cluster
    output reg                   drn_err_valid,
    output reg [`BZ_AGENT_W-1:0] drn_err_agent,
    output reg [   `BZ_LA_W-1:0] drn_err_la
);


  localparam N = `BZ_TRK_N;
  localparam TB = `BZ_TRK_BITS;
  localparam SB = `BZ_SET_BITS;
  localparam LA_W = `BZ_LA_W;
  localparam [1:0] WC_NONE = 2'd0;
  localparam [1:0] WC_WAY = 2'd1;
  localparam [1:0] WC_RCL_ANY = 2'd2;
  localparam [1:0] WC_RCL_LINE = 2'd3;
  localparam HIST = 4;

  // tracker state
  wire [            N-1:0] e_vld;
  wire [            N-1:0] rq_lk;
  wire [            N-1:0] rq_tdb;
  wire [            N-1:0] rq_job;
  wire [            N-1:0] rq_rd;
  wire [            N-1:0] rq_rsp;
  wire [            N-1:0] rq_tro;
  wire [            N-1:0] rq_twr;
  wire [            N-1:0] rq_book;
  wire [            N-1:0] rq_ats;
  wire [            N-1:0] rq_aex;
  wire [            N-1:0] rq_ares;
  wire [            N-1:0] e_fixed;
  wire [            N-1:0] e_twr_keep;
  wire [            N-1:0] e_io_rd;
  wire [            N-1:0] e_io_wr;
  wire [            N-1:0] e_drn;
  wire [   N*`BZ_RB_W-1:0] e_rb_idx;
  wire [   N*`BZ_OP_W-1:0] e_op;
  wire [N*`BZ_AGENT_W-1:0] e_src;
  wire [  N*`BZ_TXN_W-1:0] e_txn;
  wire [ N*`BZ_KIND_W-1:0] e_kind;
  wire [         N*SB-1:0] e_set;
  wire [N*`BZ_GRANT_W-1:0] e_grant;
  wire [   N*`BZ_DB_W-1:0] e_db_line;
  wire [            N-1:0] e_db_v;
  wire [            N-1:0] e_way_v;
  wire [            N-1:0] e_fwd;
  wire [            N-1:0] e_rd_buf;
  wire [            N-1:0] e_rd_err;
  wire [            N-1:0] e_rsp_sd;
  wire [            N-1:0] e_rsp_err;
  wire [            N-1:0] e_rsp_rcred;
  wire [            N-1:0] e_rsp_need;
  wire [            N-1:0] e_tdb_sent;
  wire [            N-1:0] e_spec_rel;
  wire [            N-1:0] e_rb_done;
  wire [            N-1:0] e_free_credit;
  wire [            N-1:0] e_lk_rm;
  wire [            N-1:0] e_waiter;
  wire [          N*2-1:0] e_wcause;
  wire [         N*TB-1:0] e_wpos;
  // per-entry block and count outputs are replaced by the group vectors below
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            N-1:0] e_rsp_final;
  wire [            N-1:0] e_blk_way;
  wire [            N-1:0] e_blk_rcl;
  wire [            N-1:0] e_cnt_way;
  /* verilator lint_on UNUSEDSIGNAL */

  // port grants
  wire [            N-1:0] g_lk;
  wire [            N-1:0] g_tdb;
  wire [            N-1:0] g_job;
  wire [            N-1:0] g_rd;
  wire [            N-1:0] g_rsp;
  wire [            N-1:0] g_tro;
  wire [            N-1:0] g_twr;
  wire [            N-1:0] g_book;
  wire [            N-1:0] g_ats;
  wire [            N-1:0] g_aex;
  wire [            N-1:0] g_ares;
  wire [            N-1:0] g_lk_raw;
  wire [            N-1:0] g_tdb_raw;
  wire [           TB-1:0] i_lk;
  wire [           TB-1:0] i_tdb;
  wire                     p_lk;
  wire                     p_tdb;
  wire                     p_job;
  wire                     p_rd;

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

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [TB-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  function automatic [TB-1:0] first_of;
    input [N-1:0] vec;
    integer k;
    begin
      first_of = {TB{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (vec[k]) first_of = k[TB-1:0];
      end
    end
  endfunction

  function [N-1:0] first_hot;
    input [N-1:0] vec;
    integer k;
    begin
      first_hot = {N{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (vec[k]) first_hot = {{(N - 1) {1'b0}}, 1'b1} << k;
      end
    end
  endfunction

  // allocation, the free tracker is chosen a cycle ahead
  reg  [TB-1:0] alloc_idx_reg;
  reg  [ N-1:0] alloc_sel_reg;
  reg           alloc_ok_reg;
  wire          dsp_lookable;
  wire          dsp_fire = dsp_valid && alloc_ok_reg;
  wire [ N-1:0] alloc_vec = alloc_sel_reg & {N{dsp_fire}};
  wire [ N-1:0] idle_vec = ~e_vld & ~alloc_vec;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ok_reg <= 1'b0;
    end else begin
      alloc_ok_reg <= |idle_vec;
    end
  end

  always @(posedge clk) begin
    alloc_idx_reg <= first_of(idle_vec);
    alloc_sel_reg <= first_hot(idle_vec);
  end

  bz_trk_lookable u_lookable (
      .payload(dsp_payload),
      .ok     (dsp_lookable)
  );

  wire [`BZ_OP_W-1:0] dsp_op = dsp_payload[`BZ_PL_OP];

  assign dsp_ready = alloc_ok_reg;

  // line addresses, one copy per reading port
  wire                   line_wr = dsp_fire;
  wire [       LA_W-1:0] line_wr_la = la_of(dsp_sla, slice_id);

  // lookup port: a pending lookup from the output register goes first, otherwise the dispatch
  // head looks up straight from the request buffer for the tracker it is given
  reg                    lk_valid_reg;
  reg  [  `BZ_HID_W-1:0] lk_hid_reg;
  reg  [ `BZ_SFOP_W-1:0] lk_op_reg;
  reg  [   `BZ_OP_W-1:0] lk_req_op_reg;
  reg  [`BZ_AGENT_W-1:0] lk_agent_reg;
  reg  [ `BZ_KIND_W-1:0] lk_kind_reg;
  reg                    lk_waiter_reg;
  wire [  `BZ_SLA_W-1:0] lk_line;
  wire [`BZ_AGENT_W-1:0] lk_owner;
  wire                   dl_shown = !lk_valid_reg && dsp_fire && dsp_lookable;
  wire                   dl_stay = dl_shown && !lk_ready;
  wire                   lk_slot = lk_valid_reg ? lk_ready : !dl_stay;
  wire                   lk_load = p_lk && lk_slot;

  assign lk_valid = lk_valid_reg || dl_shown;
  assign lk_hid = lk_valid_reg ? lk_hid_reg : hid_of(alloc_idx_reg);
  assign lk_op = lk_valid_reg ? lk_op_reg : `BZ_SFOP_LOOKUP;
  assign lk_sla = lk_valid_reg ? lk_line : dsp_sla;
  assign lk_req_op = lk_valid_reg ? lk_req_op_reg : dsp_op;
  assign lk_agent  = !lk_valid_reg ? dsp_payload[`BZ_PL_SRC] :
                     (lk_op_reg == `BZ_SFOP_REMOVE) ? lk_owner : lk_agent_reg;
  assign lk_kind = lk_valid_reg ? lk_kind_reg : dsp_payload[`BZ_PL_KIND];
  assign lk_waiter = lk_valid_reg && lk_waiter_reg;

  wire lk_fire = lk_valid && lk_ready;
  wire [TB-1:0] lk_idx = lk_hid[TB-1:0];
  wire [SB-1:0] lk_set = lk_sla[SB-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_valid_reg <= 1'b0;
    end else if (lk_load || dl_stay) begin
      lk_valid_reg <= 1'b1;
    end else if (lk_ready) begin
      lk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dl_stay) begin
      lk_hid_reg    <= hid_of(alloc_idx_reg);
      lk_op_reg     <= `BZ_SFOP_LOOKUP;
      lk_req_op_reg <= dsp_op;
      lk_agent_reg  <= dsp_payload[`BZ_PL_SRC];
      lk_kind_reg   <= dsp_payload[`BZ_PL_KIND];
      lk_waiter_reg <= 1'b0;
    end else if (lk_load) begin
      lk_hid_reg <= hid_of(i_lk);
      lk_op_reg <= e_lk_rm[i_lk] ? `BZ_SFOP_REMOVE : `BZ_SFOP_LOOKUP;
      lk_req_op_reg <= e_op[i_lk*`BZ_OP_W+:`BZ_OP_W];
      lk_agent_reg <= e_src[i_lk*`BZ_AGENT_W+:`BZ_AGENT_W];
      lk_kind_reg <= e_kind[i_lk*`BZ_KIND_W+:`BZ_KIND_W];
      lk_waiter_reg <= e_waiter[i_lk];
    end
  end

  bz_trk_line_rd #(
      .LINE_W(`BZ_SLA_W)
  ) u_line_lk (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_idx (alloc_idx_reg),
      .wr_line(dsp_sla),
      .rd_en  (lk_load),
      .rd_idx (i_lk),
      .ld_en  (dl_stay),
      .ld_line(dsp_sla),
      .line   (lk_line)
  );

  assign g_lk = g_lk_raw & {N{lk_load}};


  // state of the waiter groups one cycle ahead: only the tracker in f3 changes its cause
  wire [N-1:0] mem_way;
  wire [N-1:0] mem_rcl;
  wire [  1:0] f3_next_wc;

  genvar t;
  generate
    for (t = 0; t < N; t = t + 1) begin : g_member
      assign mem_way[t] = e_vld[t] && (e_wcause[t*2+:2] == WC_WAY);
      assign mem_rcl[t] = e_vld[t] && (e_wcause[t*2+:2] == WC_RCL_ANY);
    end
  endgenerate

  // f1 blocks for younger accesses, decided as the access enters f0
  wire [TB-1:0] f3_idx = f3_hid[TB-1:0];
  wire f3_trk = f3_valid && !f3_hid[`BZ_HID_W-1];
  reg [N-1:0] f3_sel_reg;
  wire [N-1:0] lk_self = {{(N - 1) {1'b0}}, !lk_hid[`BZ_HID_W-1]} << lk_idx;
  wire [N-1:0] lk_set_hit;
  reg [SB-1:0] f3s_set_reg;
  reg f1_way_block_reg;
  reg f1_rcl_block_reg;

  generate
    for (t = 0; t < N; t = t + 1) begin : g_lk_set
      assign lk_set_hit[t] = e_set[t*SB+:SB] == lk_set;
    end
  endgenerate

  wire f3_joins_way = f3_trk && (f3_next_wc == WC_WAY);
  wire f3_joins_rcl = f3_trk && (f3_next_wc == WC_RCL_ANY);

  always @(posedge clk) begin
    if (lk_fire) begin
      f1_way_block_reg <= |(mem_way & lk_set_hit & ~lk_self & ~f3_sel_reg) ||
                          (f3_joins_way && (f3s_set_reg == lk_set));
      f1_rcl_block_reg <= |(mem_rcl & ~lk_self & ~f3_sel_reg) || f3_joins_rcl;
    end
  end

  assign f1_way_block = f1_way_block_reg;
  assign f1_rcl_block = f1_rcl_block_reg;

  // f2: the entry whose result arrives next cycle is read out, and its group counts taken
  wire [TB-1:0] f2_idx = f2_hid[TB-1:0];
  wire f2_trk = f2_valid && !f2_hid[`BZ_HID_W-1];
  wire [N-1:0] f2_self = {{(N - 1) {1'b0}}, f2_trk} << f2_idx;

  // the f3 entry select is registered from f2 so that no entry decodes f3_hid
  always @(posedge clk) begin
    if (!rst_n) begin
      f3_sel_reg <= {N{1'b0}};
    end else begin
      f3_sel_reg <= f2_self;
    end
  end
  wire [ N-1:0] f2_set_hit;
  wire [TB-1:0] f2_cnt_way;
  wire [TB-1:0] f2_cnt_rcl;

  generate
    for (t = 0; t < N; t = t + 1) begin : g_f2_set
      assign f2_set_hit[t] = e_set[t*SB+:SB] == f2_set;
    end
  endgenerate

  bz_trk_popcount #(
      .N(N),
      .W(TB)
  ) u_cnt_way (
      .bits (mem_way & f2_set_hit & ~f2_self & ~f3_sel_reg),
      .count(f2_cnt_way)
  );

  bz_trk_popcount #(
      .N(N),
      .W(TB)
  ) u_cnt_rcl (
      .bits (mem_rcl & ~f2_self & ~f3_sel_reg),
      .count(f2_cnt_rcl)
  );

  wire f2_spec;
  wire [N-1:0] spec_vec = {{(N - 1) {1'b0}}, f2_spec} << f2_idx;
  reg [`BZ_OP_W-1:0] f3s_op_reg;
  reg [1:0] f3s_wc_reg;
  reg [TB-1:0] f3s_wpos_reg;
  reg f3s_lk_rm_reg;
  reg [`BZ_AGENT_W-1:0] f3s_src_reg;
  reg [`BZ_TXN_W-1:0] f3s_txn_reg;
  reg [`BZ_KIND_W-1:0] f3s_kind_reg;
  reg [TB-1:0] f3s_cnt_way_reg;
  reg [TB-1:0] f3s_cnt_rcl_reg;
  reg f3s_line_busy_reg;
  wire [TB-1:0] f2_wpos = e_wpos[f2_idx*TB+:TB];
  wire [1:0] f2_wc = e_wcause[f2_idx*2+:2];
  wire [SB-1:0] f2_e_set = e_set[f2_idx*SB+:SB];
  wire lv_valid;
  wire [1:0] lv_cause;
  wire [TB-1:0] lv_pos;
  wire f2_lv_hit = lv_valid && ((f2_wc == WC_WAY) || (f2_wc == WC_RCL_ANY)) && (f2_wc == lv_cause) &&
                   ((f2_wc == WC_RCL_ANY) || (f2_e_set == f3s_set_reg));

  always @(posedge clk) begin
    f3s_op_reg        <= e_op[f2_idx*`BZ_OP_W+:`BZ_OP_W];
    f3s_set_reg       <= f2_e_set;
    f3s_wc_reg        <= f2_wc;
    f3s_wpos_reg      <= (f2_lv_hit && (f2_wpos > lv_pos)) ? f2_wpos - 1'b1 : f2_wpos;
    f3s_lk_rm_reg     <= e_lk_rm[f2_idx];
    f3s_src_reg       <= e_src[f2_idx*`BZ_AGENT_W+:`BZ_AGENT_W];
    f3s_txn_reg       <= e_txn[f2_idx*`BZ_TXN_W+:`BZ_TXN_W];
    f3s_kind_reg      <= e_kind[f2_idx*`BZ_KIND_W+:`BZ_KIND_W];
    f3s_cnt_way_reg   <= f2_cnt_way + {{(TB - 1) {1'b0}}, f3_joins_way && (f3s_set_reg == f2_set)};
    f3s_cnt_rcl_reg   <= f2_cnt_rcl + {{(TB - 1) {1'b0}}, f3_joins_rcl};
    f3s_line_busy_reg <= e_db_v[f2_idx] || e_tdb_sent[f2_idx] || f2_spec;
  end

  wire [LA_W-1:0] f3_line;

  bz_trk_line_rd u_line_f3 (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_idx (alloc_idx_reg),
      .wr_line(line_wr_la),
      .rd_en  (f2_trk),
      .rd_idx (f2_idx),
      .ld_en  (1'b0),
      .ld_line({LA_W{1'b0}}),
      .line   (f3_line)
  );

  // f3 result, from the registered filter decision and entry read-out only
  wire f3_ok = f3_status == `BZ_SFST_OK;
  wire f3_lookup = f3_trk && !f3s_lk_rm_reg && f3_ok;
  // the top sharer bit is spare in both forms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BZ_SHR_W-1:0]      f3_shr = (f3_state == `BZ_ST_COARSE) ? {{(`BZ_SHR_W - `BZ_GROUPS) {1'b0}}, f3_vec} :
                                     {{(`BZ_SHR_W - 2 * `BZ_AGENT_W - 1) {1'b0}}, f3_ptr1_v, f3_ptr1, f3_owner};
  /* verilator lint_on UNUSEDSIGNAL */

  // a remove lookup names the owner that the filter returned at f3

  bz_trk_line_rd #(
      .LINE_W(`BZ_AGENT_W)
  ) u_owner_lk (
      .clk    (clk),
      .wr_en  (f3_lookup),
      .wr_idx (f3_idx),
      .wr_line(f3_owner),
      .rd_en  (lk_load),
      .rd_idx (i_lk),
      .ld_en  (1'b0),
      .ld_line({`BZ_AGENT_W{1'b0}}),
      .line   (lk_owner)
  );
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
  wire d_fixed;
  wire [`BZ_SNPOP_W-1:0] d_snp_op;
  wire d_excl;
  wire d_tro;
  wire d_io_wr;
  wire d_copy;
  wire d_atomic;
  wire [`BZ_SNPCNT_W-1:0] d_acks;

  bz_trk_issue u_issue (
      .f3_act     (f3_act),
      .f3_snp_cnt (f3_snp_cnt),
      .req_op     (f3s_op_reg),
      .req_kind   (f3s_kind_reg),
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
      .d_fixed    (d_fixed),
      .d_snp_op   (d_snp_op),
      .d_excl     (d_excl),
      .d_tro      (d_tro),
      .d_io_wr    (d_io_wr),
      .d_copy     (d_copy),
      .d_atomic   (d_atomic),
      .d_acks     (d_acks)
  );

  // wait causes: leave, join position and wake-ups missed in flight
  reg [1:0] f3_cause;
  always @* begin
    case (f3_status)
      `BZ_SFST_WAIT_WAY:      f3_cause = WC_WAY;
      `BZ_SFST_WAIT_RCL_ANY:  f3_cause = WC_RCL_ANY;
      `BZ_SFST_WAIT_RCL_LINE: f3_cause = WC_RCL_LINE;
      default:                f3_cause = WC_NONE;
    endcase
  end

  wire f3_is_wait = f3_cause != WC_NONE;
  wire f3_e_member = (f3s_wc_reg == WC_WAY) || (f3s_wc_reg == WC_RCL_ANY);

  assign f3_next_wc = f3s_lk_rm_reg ? f3s_wc_reg :
                      f3_ok ? WC_NONE : f3_is_wait ? f3_cause : f3s_wc_reg;
  assign lv_valid = f3_trk && !f3s_lk_rm_reg && f3_e_member &&
                    (f3_ok || (f3_is_wait && (f3_cause != f3s_wc_reg)));
  assign lv_cause = f3s_wc_reg;
  assign lv_pos = f3s_wpos_reg;

  // allocation terms decoded once for all entries
  wire dsp_agent = dsp_payload[`BZ_PL_KIND] == `BZ_KIND_AGENT;
  wire alloc_go = !dsp_lookable;
  wire alloc_lk_need = dsp_lookable && lk_valid_reg;
  wire alloc_lk_fly = dsp_lookable && !lk_valid_reg;
  wire alloc_rsp_need = !dsp_lookable && dsp_agent;
  wire alloc_rsv = dsp_agent && !dsp_payload[`BZ_PL_SHARED];

  // status terms gated per entry, so no status bit fans out to every entry
  wire [N-1:0] f3_ok_sel = f3_sel_reg & {N{f3_ok}};
  wire [N-1:0] f3_wait_sel = f3_sel_reg & {N{f3_is_wait}};

  wire [TB-1:0] join_pos = (f3_cause == WC_WAY) ? f3s_cnt_way_reg : f3s_cnt_rcl_reg;
  wire [TB-1:0] eff_pos = (f3_cause == f3s_wc_reg) ? f3s_wpos_reg : join_pos;

  // any tracker finishing in a set wakes that set, because a younger access counted as a way
  // claim may finish without ever holding a way
  wire fin_valid;
  wire [SB-1:0] fin_set;
  wire rel_now = fin_valid;
  wire [SB-1:0] rel_now_set = fin_set;
  reg [HIST-1:0] hist_rel_reg;
  reg [HIST*SB-1:0] hist_rel_set_reg;
  reg [HIST-1:0] hist_rcl_reg;
  reg [HIST*`BZ_RCL_BITS-1:0] hist_rcl_idx_reg;
  reg seen_way;
  reg seen_rcl_any;
  reg seen_rcl_line;
  integer h;

  always @* begin
    seen_way      = rel_now && (rel_now_set == f3s_set_reg);
    seen_rcl_any  = rcl_done_valid;
    seen_rcl_line = rcl_done_valid && (rcl_done_idx == f3_rcl_idx);
    for (h = 0; h < HIST; h = h + 1) begin
      seen_way = seen_way || (hist_rel_reg[h] && (hist_rel_set_reg[h*SB+:SB] == f3s_set_reg));
      seen_rcl_any = seen_rcl_any || hist_rcl_reg[h];
      seen_rcl_line = seen_rcl_line ||
                      (hist_rcl_reg[h] && (hist_rcl_idx_reg[h*`BZ_RCL_BITS+:`BZ_RCL_BITS] == f3_rcl_idx));
    end
  end

  wire f3_wake = ((f3_cause == WC_WAY) && seen_way && (eff_pos == {TB{1'b0}})) ||
                 ((f3_cause == WC_RCL_ANY) && seen_rcl_any && (eff_pos == {TB{1'b0}})) ||
                 ((f3_cause == WC_RCL_LINE) && seen_rcl_line);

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

  // f3 commands go straight into a free output register when no older request waits for it
  wire tdb_slot;
  wire job_slot;
  wire rd_slot;
  reg tdb_valid_reg;
  reg [TB-1:0] tdb_idx_reg;
  wire tdb_take = tdb_valid_reg && tdb_ready;
  wire line_now = f3_trk && tdb_take && (tdb_idx_reg == f3_idx);
  wire f3_fire_tdb = f3_lookup && d_tdb && !f3s_line_busy_reg && tdb_slot && !p_tdb;
  wire f3_fire_rd = f3_lookup && d_rd && (!d_rd_buf || line_now) && rd_slot && !p_rd;
  wire f3_fire_job = f3_lookup && d_job && (!d_tdb || line_now) && job_slot && !p_job;

  // while few trackers are busy, a read that may be forwarded reserves its data-buffer line at
  // f2, so a forward with data home leaves straight from f3
  wire [TB-1:0] busy_cnt;
  reg light_reg;
  wire [`BZ_OP_W-1:0] f2_op = e_op[f2_idx*`BZ_OP_W+:`BZ_OP_W];

  bz_trk_popcount #(
      .N(N),
      .W(TB)
  ) u_cnt_busy (
      .bits (e_vld),
      .count(busy_cnt)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      light_reg <= 1'b0;
    end else begin
      light_reg <= busy_cnt < (N / 4);
    end
  end

  assign f2_spec = f2_trk && light_reg && !e_lk_rm[f2_idx] && !e_db_v[f2_idx] && !e_tdb_sent[f2_idx] &&
                   ((f2_op == `BZ_OP_RD_SHARED) || (f2_op == `BZ_OP_RD_ONCE)) &&
                   tdb_slot && !p_tdb && !f3_fire_tdb;

  // per-tracker event selects
  wire [N-1:0] tdb_done_vec = {{(N - 1) {1'b0}}, tdb_take} << tdb_idx_reg;
  wire [N-1:0] evt_vec = {{(N - 1) {1'b0}}, evt_valid} << evt_trk;
  wire         dat_mine = dat_evt_valid && !dat_evt_hid[`BZ_HID_W-1] &&
                          ((dat_evt_op == `BZ_DAT_SNP_DATA) || (dat_evt_op == `BZ_DAT_WB_DATA));
  wire [N-1:0] dat_vec = {{(N - 1) {1'b0}}, dat_mine} << dat_evt_hid[TB-1:0];
  wire [N-1:0] rd_done_vec = {{(N - 1) {1'b0}}, rd_done_valid && !rd_done_hid[`BZ_HID_W-1]} <<
                             rd_done_hid[TB-1:0];
  // a write that keeps its line is accepted at wr_read, every other write at wr_acc
  wire [N-1:0] wr_acc_vec = ({{(N - 1) {1'b0}}, wr_acc_valid && !wr_acc_hid[`BZ_HID_W-1]} <<
                             wr_acc_hid[TB-1:0]) |
                            ({{(N - 1) {1'b0}}, wr_read_valid && !wr_read_hid[`BZ_HID_W-1]} <<
                             wr_read_hid[TB-1:0]);
  wire [N-1:0] aex_done_vec = {{(N - 1) {1'b0}}, aex_done_valid && !aex_done_hid[`BZ_HID_W-1]} <<
                              aex_done_hid[TB-1:0];
  wire [N-1:0] ats_done_vec;
  generate
    for (t = 0; t < N; t = t + 1) begin : g_trk
      bz_trk_entry u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc         (alloc_vec[t]),
          .alloc_go      (alloc_go),
          .alloc_lk_need (alloc_lk_need),
          .alloc_lk_fly  (alloc_lk_fly),
          .alloc_rsp_need(alloc_rsp_need),
          .alloc_rsv     (alloc_rsv),
          .alloc_rb_idx  (dsp_idx),
          .alloc_op      (dsp_op),
          .alloc_src     (dsp_payload[`BZ_PL_SRC]),
          .alloc_txn     (dsp_payload[`BZ_PL_TXN]),
          .alloc_kind    (dsp_payload[`BZ_PL_KIND]),
          .alloc_set     (dsp_sla[SB-1:0]),
          .gnt_lk        (g_lk[t]),
          .gnt_tdb       (g_tdb[t]),
          .gnt_job       (g_job[t]),
          .gnt_rd        (g_rd[t]),
          .gnt_rsp       (g_rsp[t]),
          .gnt_tro       (g_tro[t]),
          .gnt_twr       (g_twr[t]),
          .gnt_book      (g_book[t]),
          .gnt_spec      (spec_vec[t]),
          .gnt_ats       (g_ats[t]),
          .gnt_aex       (g_aex[t]),
          .gnt_ares      (g_ares[t]),
          .ats_done      (ats_done_vec[t]),
          .aex_done      (aex_done_vec[t]),
          .tdb_done      (tdb_done_vec[t]),
          .tdb_line      (tdb_line),
          .f3_sel        (f3_sel_reg[t]),
          .f3_ok         (f3_ok_sel[t]),
          .f3_wait       (f3_wait_sel[t]),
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
          .f3_pos        (join_pos),
          .f3_wake       (f3_wake),
          .f3_trk_set    (f3s_set_reg),
          .f2_set        (f2_set),
          .lv_valid      (lv_valid),
          .lv_cause      (lv_cause),
          .lv_pos        (lv_pos),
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
          .io_cmt_ok     (io_cmt_ok),
          .rq_lk         (rq_lk[t]),
          .rq_tdb        (rq_tdb[t]),
          .rq_job        (rq_job[t]),
          .rq_rd         (rq_rd[t]),
          .rq_rsp        (rq_rsp[t]),
          .rq_tro        (rq_tro[t]),
          .rq_twr        (rq_twr[t]),
          .rq_ats        (rq_ats[t]),
          .rq_aex        (rq_aex[t]),
          .rq_ares       (rq_ares[t]),
          .rq_book       (rq_book[t]),
          .vld           (e_vld[t]),
          .rb_idx        (e_rb_idx[t*`BZ_RB_W+:`BZ_RB_W]),
          .op            (e_op[t*`BZ_OP_W+:`BZ_OP_W]),
          .src           (e_src[t*`BZ_AGENT_W+:`BZ_AGENT_W]),
          .txn           (e_txn[t*`BZ_TXN_W+:`BZ_TXN_W]),
          .kind          (e_kind[t*`BZ_KIND_W+:`BZ_KIND_W]),
          .set           (e_set[t*SB+:SB]),
          .grant         (e_grant[t*`BZ_GRANT_W+:`BZ_GRANT_W]),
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
          .rsp_need      (e_rsp_need[t]),
          .tdb_sent      (e_tdb_sent[t]),
          .spec_rel      (e_spec_rel[t]),
          .fixed         (e_fixed[t]),
          .twr_keep      (e_twr_keep[t]),
          .io_rd         (e_io_rd[t]),
          .io_wr         (e_io_wr[t]),
          .drn           (e_drn[t]),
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

  // port arbiters, each ending in its output register
  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_lk (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_lk),
      .advance(lk_load),
      .gnt    (g_lk_raw),
      .gnt_idx(i_lk),
      .any    (p_lk)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_tdb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_tdb),
      .advance(tdb_slot),
      .gnt    (g_tdb_raw),
      .gnt_idx(i_tdb),
      .any    (p_tdb)
  );







  // data-buffer reservation
  reg [TB-1:0] tdb_pick;
  wire tdb_load = f3_fire_tdb || (p_tdb && tdb_slot) || f2_spec;

  assign tdb_slot = !tdb_valid_reg || tdb_ready;
  assign g_tdb = g_tdb_raw & {N{p_tdb && tdb_slot}};

  always @* begin
    tdb_pick = f3_fire_tdb ? f3_idx : p_tdb ? i_tdb : f2_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tdb_valid_reg <= 1'b0;
    end else if (tdb_slot) begin
      tdb_valid_reg <= tdb_load;
    end
  end
  // an i/o write takes its set-aside line instead of a pool line
  localparam [`BZ_DB_W-1:0] IO_BASE = `BZ_DB_IO_BASE;
  reg tdb_fixed_reg;
  reg [`BZ_IO_SLOT_W-1:0] tdb_slot_reg;
  wire tdb_fixed_n = f3_fire_tdb ? d_fixed : p_tdb ? e_fixed[i_tdb] : 1'b0;
  wire [`BZ_IO_SLOT_W-1:0] tdb_slot_n = f3_fire_tdb ? f3s_src_reg[`BZ_IO_SLOT_W-1:0] :
                                        e_src[i_tdb*`BZ_AGENT_W+:`BZ_IO_SLOT_W];

  always @(posedge clk) begin
    if (tdb_load) begin
      tdb_idx_reg   <= tdb_pick;
      tdb_fixed_reg <= tdb_fixed_n;
      tdb_slot_reg  <= tdb_slot_n;
    end
  end

  assign tdb_valid = tdb_valid_reg;
  assign tdb_hid = hid_of(tdb_idx_reg);
  assign tdb_fixed = tdb_fixed_reg;
  assign tdb_fixed_line = IO_BASE + {{(`BZ_DB_W - `BZ_IO_SLOT_W) {1'b0}}, tdb_slot_reg};
  // memory reads and writes
  bz_trk_mem #(
      .N (N),
      .TB(TB)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_rd        (rq_rd),
      .rq_twr       (rq_twr),
      .e_rd_buf     (e_rd_buf),
      .e_twr_keep   (e_twr_keep),
      .e_db_line    (e_db_line),
      .e_src        (e_src),
      .e_txn        (e_txn),
      .e_grant      (e_grant),
      .g_rd         (g_rd),
      .g_twr        (g_twr),
      .p_rd         (p_rd),
      .rd_slot      (rd_slot),
      .line_wr      (line_wr),
      .alloc_idx_reg(alloc_idx_reg),
      .dsp_sla      (dsp_sla),
      .f3_fire_rd   (f3_fire_rd),
      .f3_idx       (f3_idx),
      .d_rd_buf     (d_rd_buf),
      .tdb_line     (tdb_line),
      .f3s_src_reg  (f3s_src_reg),
      .f3s_txn_reg  (f3s_txn_reg),
      .f3_grant     (f3_grant),
      .f3_sla       (f3_line[LA_W-1-:`BZ_SLA_W]),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_hid       (rd_hid),
      .rd_sla       (rd_sla),
      .rd_to_buf    (rd_to_buf),
      .rd_line      (rd_line),
      .rd_tgt       (rd_tgt),
      .rd_txn       (rd_txn),
      .rd_grant     (rd_grant),
      .twr_valid    (twr_valid),
      .twr_ready    (twr_ready),
      .twr_hid      (twr_hid),
      .twr_sla      (twr_sla),
      .twr_line     (twr_line),
      .twr_release  (twr_release)
  );


  // snoop jobs
  bz_trk_job #(
      .N (N),
      .TB(TB)
  ) u_job (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_job       (rq_job),
      .e_fwd        (e_fwd),
      .e_src        (e_src),
      .e_txn        (e_txn),
      .g_job        (g_job),
      .p_job        (p_job),
      .job_slot     (job_slot),
      .line_wr      (line_wr),
      .alloc_idx_reg(alloc_idx_reg),
      .line_wr_la   (line_wr_la),
      .f3_lookup    (f3_lookup),
      .f3_fire_job  (f3_fire_job),
      .f3_idx       (f3_idx),
      .f3_line      (f3_line),
      .d_job        (d_job),
      .d_fwd        (d_fwd),
      .d_snp_op     (d_snp_op),
      .d_excl       (d_excl),
      .f3_state     (f3_state),
      .f3_shr       (f3_shr[`BZ_SHR_W-2:0]),
      .f3s_src_reg  (f3s_src_reg),
      .f3s_txn_reg  (f3s_txn_reg),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_hid      (job_hid),
      .job_la       (job_la),
      .job_op       (job_op),
      .job_coarse   (job_coarse),
      .job_ptr0     (job_ptr0),
      .job_ptr0_v   (job_ptr0_v),
      .job_ptr1     (job_ptr1),
      .job_ptr1_v   (job_ptr1_v),
      .job_vec      (job_vec),
      .job_excl     (job_excl),
      .job_excl_v   (job_excl_v),
      .job_fwd_tgt  (job_fwd_tgt),
      .job_fwd_txn  (job_fwd_txn)
  );


  // home responses and data-buffer read-out
  bz_trk_resp #(
      .N (N),
      .TB(TB)
  ) u_resp (
      .clk        (clk),
      .rst_n      (rst_n),
      .rq_rsp     (rq_rsp),
      .rq_tro     (rq_tro),
      .e_rsp_sd   (e_rsp_sd),
      .e_rsp_err  (e_rsp_err),
      .e_rsp_rcred(e_rsp_rcred),
      .e_rd_err   (e_rd_err),
      .e_src      (e_src),
      .e_txn      (e_txn),
      .e_grant    (e_grant),
      .e_db_line  (e_db_line),
      .g_rsp      (g_rsp),
      .g_tro      (g_tro),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp_flit   (rsp_flit),
      .tro_valid  (tro_valid),
      .tro_ready  (tro_ready),
      .tro_line   (tro_line),
      .tro_hdr    (tro_hdr)
  );



  // entry free, releases and completion pulses
  bz_trk_book #(
      .N (N),
      .TB(TB),
      .SB(SB)
  ) u_book (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_book      (rq_book),
      .e_spec_rel   (e_spec_rel),
      .e_rsp_need   (e_rsp_need),
      .e_rb_done    (e_rb_done),
      .e_way_v      (e_way_v),
      .e_db_v       (e_db_v),
      .e_io_rd      (e_io_rd),
      .e_io_wr      (e_io_wr),
      .e_fixed      (e_fixed),
      .e_drn        (e_drn),
      .e_free_credit(e_free_credit),
      .e_rd_err     (e_rd_err),
      .e_rb_idx     (e_rb_idx),
      .e_db_line    (e_db_line),
      .e_set        (e_set),
      .e_src        (e_src),
      .g_book       (g_book),
      .free_valid   (free_valid),
      .free_idx     (free_idx),
      .free_credit  (free_credit),
      .rel_valid    (rel_valid),
      .rel_hid      (rel_hid),
      .tdb_rel_valid(tdb_rel_valid),
      .tdb_rel_line (tdb_rel_line),
      .io_rdy_valid (io_rdy_valid),
      .io_rdy_slot  (io_rdy_slot),
      .io_rdy_line  (io_rdy_line),
      .io_rdy_err   (io_rdy_err),
      .io_cmt_valid (io_cmt_valid),
      .io_cmt_slot  (io_cmt_slot),
      .drn_fin_valid(drn_fin_valid),
      .fin_valid    (fin_valid),
      .fin_set      (fin_set)
  );

  assign trk_live = e_vld;

  // an i/o write has its tracker and its lookup result
  reg io_acq_valid_reg;
  reg [`BZ_IO_SLOT_W-1:0] io_acq_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      io_acq_valid_reg <= 1'b0;
    end else begin
      io_acq_valid_reg <= f3_lookup && d_io_wr;
    end
  end

  always @(posedge clk) begin
    io_acq_slot_reg <= f3s_src_reg[`BZ_IO_SLOT_W-1:0];
  end

  assign io_acq_valid = io_acq_valid_reg;
  assign io_acq_slot  = io_acq_slot_reg;

  // atomic unit ports
  bz_trk_at_ports #(
      .N (N),
      .TB(TB)
  ) u_at_ports (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_ats       (rq_ats),
      .rq_aex       (rq_aex),
      .rq_ares      (rq_ares),
      .e_db_line    (e_db_line),
      .e_src        (e_src),
      .e_txn        (e_txn),
      .e_rd_err     (e_rd_err),
      .g_ats        (g_ats),
      .g_aex        (g_aex),
      .g_ares       (g_ares),
      .ats_done_vec (ats_done_vec),
      .line_wr      (line_wr),
      .alloc_idx_reg(alloc_idx_reg),
      .alloc_fields ({dsp_payload[`BZ_PL_AOP], dsp_payload[`BZ_PL_ASIZE], dsp_payload[`BZ_PL_OFF]}),
      .ats_valid    (ats_valid),
      .ats_ready    (ats_ready),
      .ats_hid      (ats_hid),
      .aex_valid    (aex_valid),
      .aex_ready    (aex_ready),
      .aex_hid      (aex_hid),
      .aex_line     (aex_line),
      .aex_aop      (aex_aop),
      .aex_size     (aex_size),
      .aex_off      (aex_off),
      .ares_valid   (ares_valid),
      .ares_ready   (ares_ready),
      .ares_hid     (ares_hid),
      .ares_flit_hdr(ares_flit_hdr)
  );


  // drained-cluster errors for the log
  always @(posedge clk) begin
    if (!rst_n) begin
      drn_err_valid <= 1'b0;
    end else begin
      drn_err_valid <= f3_lookup && (f3_act == `BZ_ACT_ERR);
    end
  end

  always @(posedge clk) begin
    drn_err_agent <= f3s_src_reg;
    drn_err_la    <= f3_line;
  end

endmodule
