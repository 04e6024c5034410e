`include "bz_defs.vh"

module bz_home (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`BZ_SLICE_W-1:0] slice_id,
    output wire                   irq,

    // mesh inbound request channel
    input  wire                 s_req_valid,
    input  wire [`BZ_REQ_W-1:0] s_req_flit,
    output wire                 s_req_credit,
    // mesh inbound response channel
    input  wire                 s_rsp_valid,
    input  wire [`BZ_RSP_W-1:0] s_rsp_flit,
    output wire                 s_rsp_credit,
    // mesh inbound data channel
    input  wire                 s_dat_valid,
    input  wire [`BZ_DAT_W-1:0] s_dat_flit,
    output wire                 s_dat_credit,
    // mesh outbound snoop channel
    output wire                 m_snp_valid,
    output wire [`BZ_SNP_W-1:0] m_snp_flit,
    input  wire                 m_snp_credit,
    // mesh outbound response channel
    output wire                 m_rsp_valid,
    output wire [`BZ_RSP_W-1:0] m_rsp_flit,
    input  wire                 m_rsp_credit,
    // mesh outbound data channel
    output wire                 m_dat_valid,
    output wire [`BZ_DAT_W-1:0] m_dat_flit,
    input  wire                 m_dat_credit,

    // axi4 master toward memory (id = home id, trackers then recall entries)
    output wire [ `BZ_HID_W-1:0] m_axi_awid,
    output wire [  `BZ_PA_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [`BZ_DATA_W-1:0] m_axi_wdata,
    output wire [`BZ_STRB_W-1:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    input  wire [ `BZ_HID_W-1:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    output wire [ `BZ_HID_W-1:0] m_axi_arid,
    output wire [  `BZ_PA_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    input  wire [ `BZ_HID_W-1:0] m_axi_rid,
    input  wire [`BZ_DATA_W-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,

    // axi4 slave for non-caching i/o masters
    input  wire [`BZ_IOID_W-1:0] s_axi_awid,
    input  wire [  `BZ_PA_W-1:0] s_axi_awaddr,
    input  wire [           7:0] s_axi_awlen,
    input  wire [           2:0] s_axi_awsize,
    input  wire [           1:0] s_axi_awburst,
    input  wire                  s_axi_awvalid,
    output wire                  s_axi_awready,
    input  wire [`BZ_DATA_W-1:0] s_axi_wdata,
    input  wire [`BZ_STRB_W-1:0] s_axi_wstrb,
    input  wire                  s_axi_wlast,
    input  wire                  s_axi_wvalid,
    output wire                  s_axi_wready,
    output wire [`BZ_IOID_W-1:0] s_axi_bid,
    output wire [           1:0] s_axi_bresp,
    output wire                  s_axi_bvalid,
    input  wire                  s_axi_bready,
    input  wire [`BZ_IOID_W-1:0] s_axi_arid,
    input  wire [  `BZ_PA_W-1:0] s_axi_araddr,
    input  wire [           7:0] s_axi_arlen,
    input  wire [           2:0] s_axi_arsize,
    input  wire [           1:0] s_axi_arburst,
    input  wire                  s_axi_arvalid,
    output wire                  s_axi_arready,
    output wire [`BZ_IOID_W-1:0] s_axi_rid,
    output wire [`BZ_DATA_W-1:0] s_axi_rdata,
    output wire [           1:0] s_axi_rresp,
    output wire                  s_axi_rlast,
    output wire                  s_axi_rvalid,
    input  wire                  s_axi_rready,

    // apb configuration port
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`BZ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr
);

  localparam EVENT_N = 34;

  // filter and init
  wire                           init_done;

  // ingress to request buffer, collector and data buffer
  wire                           in_req_valid;
  wire                           in_req_ready;
  wire [          `BZ_REQ_W-1:0] in_req_flit;
  wire [          `BZ_ERR_W-1:0] in_req_err;
  wire                           in_rsp_valid;
  wire                           in_rsp_ready;
  wire [          `BZ_RSP_W-1:0] in_rsp_flit;
  wire                           in_dat_valid;
  wire                           in_dat_ready;
  wire [          `BZ_DAT_W-1:0] in_dat_flit;

  // request buffer to trackers
  wire                           dsp_valid;
  wire                           dsp_ready;
  wire [           `BZ_RB_W-1:0] dsp_idx;
  wire [          `BZ_SLA_W-1:0] dsp_sla;
  wire [           `BZ_PL_W-1:0] dsp_payload;
  wire                           free_valid;
  wire [           `BZ_RB_W-1:0] free_idx;
  wire                           free_credit;
  wire [           `BZ_RB_N-1:0] rb_live;
  wire                           chain_append;
  wire                           link_stall;

  // credits
  wire                           crd_ret_valid;
  wire [        `BZ_AGENT_W-1:0] crd_ret_agent;
  wire [                    2:0] crd_ret_count;
  wire                           crd_valid;
  wire                           crd_ready;
  wire [          `BZ_RSP_W-1:0] crd_flit;

  // filter lookups
  wire                           lk_valid;
  wire                           lk_ready;
  wire [         `BZ_SFOP_W-1:0] lk_op;
  wire [          `BZ_HID_W-1:0] lk_hid;
  wire [          `BZ_SLA_W-1:0] lk_sla;
  wire [           `BZ_OP_W-1:0] lk_req_op;
  wire [        `BZ_AGENT_W-1:0] lk_agent;
  wire [         `BZ_KIND_W-1:0] lk_kind;
  wire                           lk_waiter;
  // the f1 access is seen by the filter testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           f1_valid;
  wire [          `BZ_HID_W-1:0] f1_hid;
  wire [       `BZ_SET_BITS-1:0] f1_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           f1_way_block;
  wire                           f1_rcl_block;
  wire                           f2_valid;
  wire [          `BZ_HID_W-1:0] f2_hid;
  wire [       `BZ_SET_BITS-1:0] f2_set;
  wire                           f3_valid;
  wire [          `BZ_HID_W-1:0] f3_hid;
  wire [         `BZ_SFST_W-1:0] f3_status;
  wire [       `BZ_RCL_BITS-1:0] f3_rcl_idx;
  wire [          `BZ_ACT_W-1:0] f3_act;
  wire [        `BZ_GRANT_W-1:0] f3_grant;
  wire [           `BZ_ST_W-1:0] f3_state;
  wire [        `BZ_AGENT_W-1:0] f3_owner;
  wire [        `BZ_AGENT_W-1:0] f3_ptr1;
  wire                           f3_ptr1_v;
  wire [         `BZ_GROUPS-1:0] f3_vec;
  wire [       `BZ_SNPCNT_W-1:0] f3_snp_cnt;
  // way ownership is kept by the filter pipeline per home id
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       `BZ_SET_BITS-1:0] f3_set;
  wire [          `BZ_WAY_W-1:0] f3_way;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           f3_alloc;
  wire                           rel_valid;
  wire [          `BZ_HID_W-1:0] rel_hid;

  // recall entries
  wire [          `BZ_RCL_N-1:0] rcl_free;
  wire [          `BZ_RCL_N-1:0] rcl_valid;
  wire [`BZ_RCL_N*`BZ_SLA_W-1:0] rcl_sla;
  wire                           rcl_done_valid;
  wire [       `BZ_RCL_BITS-1:0] rcl_done_idx;
  wire                           vic_valid;
  wire [       `BZ_RCL_BITS-1:0] vic_idx;
  wire [          `BZ_SLA_W-1:0] vic_sla;
  wire [           `BZ_ST_W-1:0] vic_state;
  wire [          `BZ_SHR_W-1:0] vic_shr;
  wire [          `BZ_RCL_N-1:0] rcl_expect;
  wire                           rcl_rsp_valid;
  wire [       `BZ_RCL_BITS-1:0] rcl_rsp_idx;
  wire [          `BZ_RSP_W-1:0] rcl_rsp_flit;
  wire                           rj_valid;
  wire                           rj_ready;
  wire [          `BZ_HID_W-1:0] rj_hid;
  wire [           `BZ_LA_W-1:0] rj_la;
  wire [        `BZ_SNPOP_W-1:0] rj_op;
  wire                           rj_coarse;
  wire [        `BZ_AGENT_W-1:0] rj_ptr0;
  wire                           rj_ptr0_v;
  wire [        `BZ_AGENT_W-1:0] rj_ptr1;
  wire                           rj_ptr1_v;
  wire [         `BZ_GROUPS-1:0] rj_vec;
  wire [        `BZ_AGENT_W-1:0] rj_excl;
  wire                           rj_excl_v;
  wire                           rdb_valid;
  wire                           rdb_ready;
  wire [          `BZ_HID_W-1:0] rdb_hid;
  wire [           `BZ_DB_W-1:0] rdb_line;
  wire                           rrel_valid;
  wire [           `BZ_DB_W-1:0] rrel_line;
  wire                           rwr_valid;
  wire                           rwr_ready;
  wire [          `BZ_HID_W-1:0] rwr_hid;
  wire [          `BZ_SLA_W-1:0] rwr_sla;
  wire [           `BZ_DB_W-1:0] rwr_line;
  wire                           rwr_release;

  // error and event reporting
  wire                           ecc_valid;
  wire                           ecc_double;
  wire [       `BZ_SET_BITS-1:0] ecc_set;
  wire [          `BZ_WAY_W-1:0] ecc_way;
  wire                           inj_valid;
  wire [          `BZ_ECC_W-1:0] inj_mask;
  wire                           coarse_evt;
  wire                           hit_evt;
  wire                           miss_evt;
  wire                           wait_way_evt;
  wire                           wait_rcl_evt;
  wire                           proto_err;
  wire [        `BZ_AGENT_W-1:0] proto_err_node;
  wire [         `BZ_MHID_W-1:0] proto_err_hid;
  wire                           dat_err;
  wire [        `BZ_AGENT_W-1:0] dat_err_node;
  wire [         `BZ_MHID_W-1:0] dat_err_hid;
  wire [           `BZ_LA_W-1:0] rd_done_la;
  wire [           `BZ_LA_W-1:0] wr_done_la;
  wire                           inj_done;
  wire                           drn_err_valid;
  wire [        `BZ_AGENT_W-1:0] drn_err_agent;
  wire [           `BZ_LA_W-1:0] drn_err_la;
  wire                           scrub_enable;
  wire [                   15:0] scrub_interval;
  wire [       `BZ_SET_BITS-1:0] scrub_set;
  wire                           scrub_pass;
  wire                           drain_active;
  wire                           drain_start;
  wire [         `BZ_GROUPS-1:0] drain_mask;
  wire                           drain_walk;
  wire                           drain_done;
  wire                           drain_evt;
  wire                           walk_start;
  wire                           walk_end;
  wire [       `BZ_SET_BITS-1:0] walk_set;
  wire                           walk_hit_valid;
  wire                           walk_hit_ready;
  wire [          `BZ_SLA_W-1:0] walk_hit_sla;
  /* verilator lint_off UNUSEDSIGNAL */
  // drain requests reach the request buffer once the tracker runs them
  wire                           drn_valid;
  wire                           drn_ready;
  wire [          `BZ_SLA_W-1:0] drn_sla;
  wire [           `BZ_PL_W-1:0] drn_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            EVENT_N-1:0] ctrl_evt;
  wire                           in_req_fire = in_req_valid && in_req_ready;

  // memory port
  wire                           rd_valid;
  wire                           rd_ready;
  wire [          `BZ_HID_W-1:0] rd_hid;
  wire [          `BZ_SLA_W-1:0] rd_sla;
  wire                           rd_to_buf;
  wire [           `BZ_DB_W-1:0] rd_line;
  wire [        `BZ_AGENT_W-1:0] rd_tgt;
  wire [          `BZ_TXN_W-1:0] rd_txn;
  wire [        `BZ_GRANT_W-1:0] rd_grant;
  wire                           rd_done_valid;
  wire [          `BZ_HID_W-1:0] rd_done_hid;
  wire                           rd_done_err;
  wire                           rd_err_valid;
  wire                           twr_valid;
  wire                           twr_ready;
  wire [          `BZ_HID_W-1:0] twr_hid;
  wire [          `BZ_SLA_W-1:0] twr_sla;
  wire [           `BZ_DB_W-1:0] twr_line;
  wire                           twr_release;
  wire                           wr_acc_valid;
  wire [          `BZ_HID_W-1:0] wr_acc_hid;
  wire                           wr_read_valid;
  wire [          `BZ_HID_W-1:0] wr_read_hid;
  wire                           wr_done_valid;
  wire [          `BZ_HID_W-1:0] wr_done_hid;
  wire                           wr_done_err;
  wire                           wr_err_valid;
  wire                           str_valid;
  wire                           str_ready;
  wire [          `BZ_DAT_W-1:0] str_flit;

  // data buffer
  wire                           tdb_valid;
  wire                           tdb_ready;
  wire [          `BZ_HID_W-1:0] tdb_hid;
  wire [           `BZ_DB_W-1:0] tdb_line;
  wire                           tdb_rel_valid;
  wire [           `BZ_DB_W-1:0] tdb_rel_line;
  wire                           tro_valid;
  wire                           tro_ready;
  wire [           `BZ_DB_W-1:0] tro_line;
  wire [          `BZ_DAT_W-1:0] tro_hdr;
  wire                           dat_evt_valid;
  wire [          `BZ_HID_W-1:0] dat_evt_hid;
  wire [        `BZ_DATOP_W-1:0] dat_evt_op;
  wire [        `BZ_AGENT_W-1:0] dat_evt_node;
  wire                           dat_evt_last;
  wire [                  127:0] dat_evt_data0;
  wire                           bdat_valid;
  wire                           bdat_ready;
  wire [          `BZ_DAT_W-1:0] bdat_flit;
  wire                           bw_valid;
  wire                           bw_ready;
  wire [           `BZ_DB_W-1:0] bw_line;
  wire                           bw_beat;
  wire [         `BZ_DATA_W-1:0] bw_data;
  wire                           bw_err;
  wire                           br_valid;
  wire                           br_ready;
  wire [           `BZ_DB_W-1:0] br_line;
  wire                           br_beat;
  wire                           br_release;
  wire                           br_rvalid;
  wire [         `BZ_DATA_W-1:0] br_data;
  wire [         `BZ_STRB_W-1:0] br_strb;
  wire [             `BZ_DB_W:0] db_free_lines;

  // tracker and collector
  wire                           evt_valid;
  wire [       `BZ_TRK_BITS-1:0] evt_trk;
  wire                           evt_ack;
  wire                           evt_fwded;
  wire                           evt_data_home;
  wire                           evt_wbb;
  wire [          `BZ_TRK_N-1:0] exp_snp;
  wire [          `BZ_TRK_N-1:0] exp_snp_last;
  wire [          `BZ_TRK_N-1:0] exp_ack;
  wire                           job_valid;
  wire                           job_ready;
  wire [          `BZ_HID_W-1:0] job_hid;
  wire [           `BZ_LA_W-1:0] job_la;
  wire [        `BZ_SNPOP_W-1:0] job_op;
  wire                           job_coarse;
  wire [        `BZ_AGENT_W-1:0] job_ptr0;
  wire                           job_ptr0_v;
  wire [        `BZ_AGENT_W-1:0] job_ptr1;
  wire                           job_ptr1_v;
  wire [         `BZ_GROUPS-1:0] job_vec;
  wire [        `BZ_AGENT_W-1:0] job_excl;
  wire                           job_excl_v;
  wire [        `BZ_AGENT_W-1:0] job_fwd_tgt;
  wire [          `BZ_TXN_W-1:0] job_fwd_txn;
  wire                           trsp_valid;
  wire                           trsp_ready;
  wire [          `BZ_RSP_W-1:0] trsp_flit;
  wire                           snp_stall;

  // i/o port
  wire                           io_valid;
  wire                           io_ready;
  wire [          `BZ_SLA_W-1:0] io_sla;
  wire [           `BZ_PL_W-1:0] io_payload;
  wire [       `BZ_IO_SLOTS-1:0] io_cmt_ok;
  wire                           iow_valid;
  wire                           iow_ready;
  wire [           `BZ_DB_W-1:0] iow_line;
  wire                           iow_beat;
  wire [         `BZ_DATA_W-1:0] iow_data;
  wire [         `BZ_STRB_W-1:0] iow_strb;
  wire                           ioclr_valid;
  wire [           `BZ_DB_W-1:0] ioclr_line;
  wire                           ior_valid;
  wire                           ior_ready;
  wire                           ior_rvalid;
  wire [         `BZ_DATA_W-1:0] ior_data;
  wire [           `BZ_DB_W-1:0] ior_line;
  wire                           ior_beat;
  wire                           iorel_valid;
  wire [           `BZ_DB_W-1:0] iorel_line;
  wire                           io_err_valid;
  wire [           `BZ_LA_W-1:0] io_err_la;
  wire                           evt_io_read;
  wire                           evt_io_write;

  bz_mesh_ingress u_ingress (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_id    (slice_id),
      .init_done   (init_done),
      .s_req_valid (s_req_valid),
      .s_req_flit  (s_req_flit),
      .s_req_credit(s_req_credit),
      .s_rsp_valid (s_rsp_valid),
      .s_rsp_flit  (s_rsp_flit),
      .s_rsp_credit(s_rsp_credit),
      .s_dat_valid (s_dat_valid),
      .s_dat_flit  (s_dat_flit),
      .s_dat_credit(s_dat_credit),
      .req_valid   (in_req_valid),
      .req_ready   (in_req_ready),
      .req_flit    (in_req_flit),
      .req_err     (in_req_err),
      .rsp_valid   (in_rsp_valid),
      .rsp_ready   (in_rsp_ready),
      .rsp_flit    (in_rsp_flit),
      .dat_valid   (in_dat_valid),
      .dat_ready   (in_dat_ready),
      .dat_flit    (in_dat_flit)
  );

  bz_req_buffer u_req_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .in_valid      (in_req_valid),
      .in_ready      (in_req_ready),
      .in_flit       (in_req_flit),
      .in_err        (in_req_err),
      .io_valid      (io_valid),
      .io_ready      (io_ready),
      .io_sla        (io_sla),
      .io_payload    (io_payload),
      .drn_valid     (drn_valid),
      .drn_ready     (drn_ready),
      .drn_sla       (drn_sla),
      .drn_payload   (drn_payload),
      .rcl_valid     (rcl_valid),
      .rcl_sla       (rcl_sla),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .dsp_valid     (dsp_valid),
      .dsp_ready     (dsp_ready),
      .dsp_idx       (dsp_idx),
      .dsp_sla       (dsp_sla),
      .dsp_payload   (dsp_payload),
      .free_valid    (free_valid),
      .free_idx      (free_idx),
      .free_credit   (free_credit),
      .crd_ret_valid (crd_ret_valid),
      .crd_ret_agent (crd_ret_agent),
      .crd_ret_count (crd_ret_count),
      .crd_valid     (crd_valid),
      .crd_ready     (crd_ready),
      .crd_flit      (crd_flit),
      .rb_live       (rb_live),
      .chain_append  (chain_append)
  );

  bz_sf_pipe u_sf_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_op         (lk_op),
      .lk_hid        (lk_hid),
      .lk_sla        (lk_sla),
      .lk_req_op     (lk_req_op),
      .lk_agent      (lk_agent),
      .lk_kind       (lk_kind),
      .lk_waiter     (lk_waiter),
      .f1_valid      (f1_valid),
      .f1_hid        (f1_hid),
      .f1_set        (f1_set),
      .f1_way_block  (f1_way_block),
      .f1_rcl_block  (f1_rcl_block),
      .f2_valid      (f2_valid),
      .f2_hid        (f2_hid),
      .f2_set        (f2_set),
      .f3_valid      (f3_valid),
      .f3_hid        (f3_hid),
      .f3_status     (f3_status),
      .f3_rcl_idx    (f3_rcl_idx),
      .f3_act        (f3_act),
      .f3_grant      (f3_grant),
      .f3_state      (f3_state),
      .f3_owner      (f3_owner),
      .f3_ptr1       (f3_ptr1),
      .f3_ptr1_v     (f3_ptr1_v),
      .f3_vec        (f3_vec),
      .f3_snp_cnt    (f3_snp_cnt),
      .f3_set        (f3_set),
      .f3_way        (f3_way),
      .f3_alloc      (f3_alloc),
      .rel_valid     (rel_valid),
      .rel_hid       (rel_hid),
      .rcl_free      (rcl_free),
      .rcl_valid     (rcl_valid),
      .rcl_sla       (rcl_sla),
      .vic_valid     (vic_valid),
      .vic_idx       (vic_idx),
      .vic_sla       (vic_sla),
      .vic_state     (vic_state),
      .vic_shr       (vic_shr),
      .ecc_valid     (ecc_valid),
      .ecc_double    (ecc_double),
      .ecc_set       (ecc_set),
      .ecc_way       (ecc_way),
      .inj_valid     (inj_valid),
      .inj_mask      (inj_mask),
      .inj_done      (inj_done),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_set     (scrub_set),
      .scrub_pass    (scrub_pass),
      .drain_active  (drain_active),
      .drain_mask    (drain_mask),
      .walk_start    (walk_start),
      .walk_end      (walk_end),
      .walk_set      (walk_set),
      .walk_hit_valid(walk_hit_valid),
      .walk_hit_ready(walk_hit_ready),
      .walk_hit_sla  (walk_hit_sla),
      .coarse_evt    (coarse_evt),
      .hit_evt       (hit_evt),
      .miss_evt      (miss_evt),
      .wait_way_evt  (wait_way_evt),
      .wait_rcl_evt  (wait_rcl_evt)
  );

  // tracker ends of the set-aside lines, i/o port, atomic unit and drain engine
  wire                     tdb_fixed;
  wire [     `BZ_DB_W-1:0] tdb_fixed_line;
  wire                     io_acq_valid;
  wire [`BZ_IO_SLOT_W-1:0] io_acq_slot;
  wire                     io_cmt_valid;
  wire [`BZ_IO_SLOT_W-1:0] io_cmt_slot;
  wire                     io_rdy_valid;
  wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot;
  wire [     `BZ_DB_W-1:0] io_rdy_line;
  wire                     io_rdy_err;
  wire                     ats_valid;
  wire [    `BZ_HID_W-1:0] ats_hid;
  wire                     aex_valid;
  wire [    `BZ_HID_W-1:0] aex_hid;
  wire [     `BZ_DB_W-1:0] aex_line;
  wire [    `BZ_AOP_W-1:0] aex_aop;
  wire                     aex_size;
  wire [    `BZ_OFF_W-1:0] aex_off;
  wire                     ares_valid;
  wire [    `BZ_HID_W-1:0] ares_hid;
  wire [             23:0] ares_flit_hdr;
  wire                     drn_fin_valid;
  wire [    `BZ_TRK_N-1:0] trk_live;

  // atomics
  wire                     ats_ready;
  wire                     aex_ready;
  wire                     aex_done_valid;
  wire [    `BZ_HID_W-1:0] aex_done_hid;
  wire                     atr_valid;
  wire                     atr_ready;
  wire [     `BZ_DB_W-1:0] atr_line;
  wire                     atr_beat;
  wire                     atr_rvalid;
  wire [   `BZ_DATA_W-1:0] atr_data;
  wire                     atw_valid;
  wire                     atw_ready;
  wire [     `BZ_DB_W-1:0] atw_line;
  wire                     atw_beat;
  wire [   `BZ_DATA_W-1:0] atw_data;
  wire [   `BZ_STRB_W-1:0] atw_strb;
  wire                     ares_ready;
  wire                     adat_valid;
  wire                     adat_ready;
  wire [    `BZ_DAT_W-1:0] adat_flit;

  bz_atomic u_atomic (
      .clk           (clk),
      .rst_n         (rst_n),
      .ats_valid     (ats_valid),
      .ats_ready     (ats_ready),
      .ats_hid       (ats_hid),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_data0 (dat_evt_data0),
      .aex_valid     (aex_valid),
      .aex_ready     (aex_ready),
      .aex_hid       (aex_hid),
      .aex_line      (aex_line),
      .aex_aop       (aex_aop),
      .aex_size      (aex_size),
      .aex_off       (aex_off),
      .aex_done_valid(aex_done_valid),
      .aex_done_hid  (aex_done_hid),
      .atr_valid     (atr_valid),
      .atr_ready     (atr_ready),
      .atr_line      (atr_line),
      .atr_beat      (atr_beat),
      .atr_rvalid    (atr_rvalid),
      .atr_data      (atr_data),
      .atw_valid     (atw_valid),
      .atw_ready     (atw_ready),
      .atw_line      (atw_line),
      .atw_beat      (atw_beat),
      .atw_data      (atw_data),
      .atw_strb      (atw_strb),
      .ares_valid    (ares_valid),
      .ares_ready    (ares_ready),
      .ares_hid      (ares_hid),
      .ares_flit_hdr (ares_flit_hdr),
      .adat_valid    (adat_valid),
      .adat_ready    (adat_ready),
      .adat_flit     (adat_flit)
  );

  // drain engine
  bz_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .drain_active  (drain_active),
      .drain_start   (drain_start),
      .drain_walk    (drain_walk),
      .drain_done    (drain_done),
      .drain_evt     (drain_evt),
      .rb_live       (rb_live),
      .trk_live      (trk_live),
      .rcl_valid     (rcl_valid),
      .walk_start    (walk_start),
      .walk_end      (walk_end),
      .walk_hit_valid(walk_hit_valid),
      .walk_hit_ready(walk_hit_ready),
      .walk_hit_sla  (walk_hit_sla),
      .drn_valid     (drn_valid),
      .drn_ready     (drn_ready),
      .drn_sla       (drn_sla),
      .drn_payload   (drn_payload),
      .drn_fin_valid (drn_fin_valid)
  );

  bz_tracker u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .dsp_valid     (dsp_valid),
      .dsp_ready     (dsp_ready),
      .dsp_idx       (dsp_idx),
      .dsp_sla       (dsp_sla),
      .dsp_payload   (dsp_payload),
      .free_valid    (free_valid),
      .free_idx      (free_idx),
      .free_credit   (free_credit),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_op         (lk_op),
      .lk_hid        (lk_hid),
      .lk_sla        (lk_sla),
      .lk_req_op     (lk_req_op),
      .lk_agent      (lk_agent),
      .lk_kind       (lk_kind),
      .lk_waiter     (lk_waiter),
      .f1_way_block  (f1_way_block),
      .f1_rcl_block  (f1_rcl_block),
      .f2_valid      (f2_valid),
      .f2_hid        (f2_hid),
      .f2_set        (f2_set),
      .f3_valid      (f3_valid),
      .f3_hid        (f3_hid),
      .f3_status     (f3_status),
      .f3_rcl_idx    (f3_rcl_idx),
      .f3_act        (f3_act),
      .f3_grant      (f3_grant),
      .f3_state      (f3_state),
      .f3_owner      (f3_owner),
      .f3_ptr1       (f3_ptr1),
      .f3_ptr1_v     (f3_ptr1_v),
      .f3_vec        (f3_vec),
      .f3_snp_cnt    (f3_snp_cnt),
      .f3_alloc      (f3_alloc),
      .rel_valid     (rel_valid),
      .rel_hid       (rel_hid),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_hid        (rd_hid),
      .rd_sla        (rd_sla),
      .rd_to_buf     (rd_to_buf),
      .rd_line       (rd_line),
      .rd_tgt        (rd_tgt),
      .rd_txn        (rd_txn),
      .rd_grant      (rd_grant),
      .rd_done_valid (rd_done_valid),
      .rd_done_hid   (rd_done_hid),
      .rd_done_err   (rd_done_err),
      .twr_valid     (twr_valid),
      .twr_ready     (twr_ready),
      .twr_hid       (twr_hid),
      .twr_sla       (twr_sla),
      .twr_line      (twr_line),
      .twr_release   (twr_release),
      .wr_acc_valid  (wr_acc_valid),
      .wr_acc_hid    (wr_acc_hid),
      .wr_read_valid (wr_read_valid),
      .wr_read_hid   (wr_read_hid),
      .wr_done_valid (wr_done_valid),
      .wr_done_hid   (wr_done_hid),
      .wr_done_err   (wr_done_err),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_hid       (job_hid),
      .job_la        (job_la),
      .job_op        (job_op),
      .job_coarse    (job_coarse),
      .job_ptr0      (job_ptr0),
      .job_ptr0_v    (job_ptr0_v),
      .job_ptr1      (job_ptr1),
      .job_ptr1_v    (job_ptr1_v),
      .job_vec       (job_vec),
      .job_excl      (job_excl),
      .job_excl_v    (job_excl_v),
      .job_fwd_tgt   (job_fwd_tgt),
      .job_fwd_txn   (job_fwd_txn),
      .rsp_valid     (trsp_valid),
      .rsp_ready     (trsp_ready),
      .rsp_flit      (trsp_flit),
      .tdb_valid     (tdb_valid),
      .tdb_ready     (tdb_ready),
      .tdb_hid       (tdb_hid),
      .tdb_fixed     (tdb_fixed),
      .tdb_fixed_line(tdb_fixed_line),
      .tdb_line      (tdb_line),
      .tdb_rel_valid (tdb_rel_valid),
      .tdb_rel_line  (tdb_rel_line),
      .tro_valid     (tro_valid),
      .tro_ready     (tro_ready),
      .tro_line      (tro_line),
      .tro_hdr       (tro_hdr),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_node  (dat_evt_node),
      .dat_evt_last  (dat_evt_last),
      .dat_evt_data0 (dat_evt_data0),
      .evt_valid     (evt_valid),
      .evt_trk       (evt_trk),
      .evt_ack       (evt_ack),
      .evt_fwded     (evt_fwded),
      .evt_data_home (evt_data_home),
      .evt_wbb       (evt_wbb),
      .exp_snp       (exp_snp),
      .exp_snp_last  (exp_snp_last),
      .exp_ack       (exp_ack),
      .drn_err_valid (drn_err_valid),
      .drn_err_agent (drn_err_agent),
      .io_acq_valid  (io_acq_valid),
      .io_acq_slot   (io_acq_slot),
      .io_cmt_valid  (io_cmt_valid),
      .io_cmt_slot   (io_cmt_slot),
      .io_rdy_valid  (io_rdy_valid),
      .io_rdy_slot   (io_rdy_slot),
      .io_rdy_line   (io_rdy_line),
      .io_rdy_err    (io_rdy_err),
      .io_cmt_ok     (io_cmt_ok),
      .ats_valid     (ats_valid),
      .ats_ready     (ats_ready),
      .ats_hid       (ats_hid),
      .aex_valid     (aex_valid),
      .aex_ready     (aex_ready),
      .aex_hid       (aex_hid),
      .aex_line      (aex_line),
      .aex_aop       (aex_aop),
      .aex_size      (aex_size),
      .aex_off       (aex_off),
      .aex_done_valid(aex_done_valid),
      .aex_done_hid  (aex_done_hid),
      .ares_valid    (ares_valid),
      .ares_ready    (ares_ready),
      .ares_hid      (ares_hid),
      .ares_flit_hdr (ares_flit_hdr),
      .drn_fin_valid (drn_fin_valid),
      .trk_live      (trk_live),
      .drn_err_la    (drn_err_la)
  );

  bz_snoop_gen u_snoop_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_hid    (job_hid),
      .job_la     (job_la),
      .job_op     (job_op),
      .job_coarse (job_coarse),
      .job_ptr0   (job_ptr0),
      .job_ptr0_v (job_ptr0_v),
      .job_ptr1   (job_ptr1),
      .job_ptr1_v (job_ptr1_v),
      .job_vec    (job_vec),
      .job_excl   (job_excl),
      .job_excl_v (job_excl_v),
      .job_fwd_tgt(job_fwd_tgt),
      .job_fwd_txn(job_fwd_txn),
      .rj_valid   (rj_valid),
      .rj_ready   (rj_ready),
      .rj_hid     (rj_hid),
      .rj_la      (rj_la),
      .rj_op      (rj_op),
      .rj_coarse  (rj_coarse),
      .rj_ptr0    (rj_ptr0),
      .rj_ptr0_v  (rj_ptr0_v),
      .rj_ptr1    (rj_ptr1),
      .rj_ptr1_v  (rj_ptr1_v),
      .rj_vec     (rj_vec),
      .rj_excl    (rj_excl),
      .rj_excl_v  (rj_excl_v),
      .snp_valid  (m_snp_valid),
      .snp_flit   (m_snp_flit),
      .snp_credit (m_snp_credit),
      .snp_stall  (snp_stall)
  );

  bz_resp_collect u_resp_collect (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsp_valid     (in_rsp_valid),
      .rsp_ready     (in_rsp_ready),
      .rsp_flit      (in_rsp_flit),
      .exp_snp       (exp_snp),
      .exp_snp_last  (exp_snp_last),
      .exp_ack       (exp_ack),
      .evt_valid     (evt_valid),
      .evt_trk       (evt_trk),
      .evt_ack       (evt_ack),
      .evt_fwded     (evt_fwded),
      .evt_data_home (evt_data_home),
      .evt_wbb       (evt_wbb),
      .rcl_expect    (rcl_expect),
      .rcl_rsp_valid (rcl_rsp_valid),
      .rcl_rsp_idx   (rcl_rsp_idx),
      .rcl_rsp_flit  (rcl_rsp_flit),
      .crd_ret_valid (crd_ret_valid),
      .crd_ret_agent (crd_ret_agent),
      .crd_ret_count (crd_ret_count),
      .proto_err     (proto_err),
      .proto_err_node(proto_err_node),
      .proto_err_hid (proto_err_hid)
  );

  bz_data_buf #(
      .IO_LINES(`BZ_DB_N - `BZ_DB_IO_BASE)
  ) u_data_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .tdb_valid     (tdb_valid),
      .tdb_ready     (tdb_ready),
      .tdb_hid       (tdb_hid),
      .tdb_fixed     (tdb_fixed),
      .tdb_fixed_line(tdb_fixed_line),
      .tdb_line      (tdb_line),
      .rdb_valid     (rdb_valid),
      .rdb_ready     (rdb_ready),
      .rdb_hid       (rdb_hid),
      .rdb_line      (rdb_line),
      .dat_valid     (in_dat_valid),
      .dat_ready     (in_dat_ready),
      .dat_flit      (in_dat_flit),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_node  (dat_evt_node),
      .dat_evt_last  (dat_evt_last),
      .dat_evt_data0 (dat_evt_data0),
      .dat_err       (dat_err),
      .dat_err_node  (dat_err_node),
      .dat_err_hid   (dat_err_hid),
      .tro_valid     (tro_valid),
      .tro_ready     (tro_ready),
      .tro_line      (tro_line),
      .tro_hdr       (tro_hdr),
      .rel_valid     (tdb_rel_valid),
      .rel_line      (tdb_rel_line),
      .rrel_valid    (rrel_valid),
      .rrel_line     (rrel_line),
      .m_dat_valid   (bdat_valid),
      .m_dat_ready   (bdat_ready),
      .m_dat_flit    (bdat_flit),
      .bw_valid      (bw_valid),
      .bw_ready      (bw_ready),
      .bw_line       (bw_line),
      .bw_beat       (bw_beat),
      .bw_data       (bw_data),
      .bw_err        (bw_err),
      .br_valid      (br_valid),
      .br_ready      (br_ready),
      .br_line       (br_line),
      .br_beat       (br_beat),
      .br_release    (br_release),
      .br_rvalid     (br_rvalid),
      .br_data       (br_data),
      .br_strb       (br_strb),
      .iow_valid     (iow_valid),
      .iow_ready     (iow_ready),
      .iow_line      (iow_line),
      .iow_beat      (iow_beat),
      .iow_data      (iow_data),
      .iow_strb      (iow_strb),
      .ioclr_valid   (ioclr_valid),
      .ioclr_line    (ioclr_line),
      .ior_valid     (ior_valid),
      .ior_ready     (ior_ready),
      .ior_line      (ior_line),
      .ior_beat      (ior_beat),
      .ior_rvalid    (ior_rvalid),
      .ior_data      (ior_data),
      .iorel_valid   (iorel_valid),
      .iorel_line    (iorel_line),
      .atr_valid     (atr_valid),
      .atr_ready     (atr_ready),
      .atr_line      (atr_line),
      .atr_beat      (atr_beat),
      .atr_rvalid    (atr_rvalid),
      .atr_data      (atr_data),
      .atw_valid     (atw_valid),
      .atw_ready     (atw_ready),
      .atw_line      (atw_line),
      .atw_beat      (atw_beat),
      .atw_data      (atw_data),
      .atw_strb      (atw_strb),
      .free_lines    (db_free_lines)
  );

  bz_mem_port u_mem_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_hid       (rd_hid),
      .rd_sla       (rd_sla),
      .rd_to_buf    (rd_to_buf),
      .rd_line      (rd_line),
      .rd_tgt       (rd_tgt),
      .rd_txn       (rd_txn),
      .rd_grant     (rd_grant),
      .rd_done_valid(rd_done_valid),
      .rd_done_hid  (rd_done_hid),
      .rd_done_err  (rd_done_err),
      .rd_done_la   (rd_done_la),
      .rd_err_valid (rd_err_valid),
      .twr_valid    (twr_valid),
      .twr_ready    (twr_ready),
      .twr_hid      (twr_hid),
      .twr_sla      (twr_sla),
      .twr_line     (twr_line),
      .twr_release  (twr_release),
      .rwr_valid    (rwr_valid),
      .rwr_ready    (rwr_ready),
      .rwr_hid      (rwr_hid),
      .rwr_sla      (rwr_sla),
      .rwr_line     (rwr_line),
      .rwr_release  (rwr_release),
      .wr_acc_valid (wr_acc_valid),
      .wr_acc_hid   (wr_acc_hid),
      .wr_read_valid(wr_read_valid),
      .wr_read_hid  (wr_read_hid),
      .wr_done_valid(wr_done_valid),
      .wr_done_hid  (wr_done_hid),
      .wr_done_err  (wr_done_err),
      .wr_done_la   (wr_done_la),
      .wr_err_valid (wr_err_valid),
      .str_valid    (str_valid),
      .str_ready    (str_ready),
      .str_flit     (str_flit),
      .bw_valid     (bw_valid),
      .bw_ready     (bw_ready),
      .bw_line      (bw_line),
      .bw_beat      (bw_beat),
      .bw_data      (bw_data),
      .bw_err       (bw_err),
      .br_valid     (br_valid),
      .br_ready     (br_ready),
      .br_line      (br_line),
      .br_beat      (br_beat),
      .br_release   (br_release),
      .br_rvalid    (br_rvalid),
      .br_data      (br_data),
      .br_strb      (br_strb)
  );

  bz_mesh_egress u_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_rsp_valid (m_rsp_valid),
      .m_rsp_flit  (m_rsp_flit),
      .m_rsp_credit(m_rsp_credit),
      .m_dat_valid (m_dat_valid),
      .m_dat_flit  (m_dat_flit),
      .m_dat_credit(m_dat_credit),
      .snp_stall   (snp_stall),
      .trsp_valid  (trsp_valid),
      .trsp_ready  (trsp_ready),
      .trsp_flit   (trsp_flit),
      .crsp_valid  (crd_valid),
      .crsp_ready  (crd_ready),
      .crsp_flit   (crd_flit),
      .str_valid   (str_valid),
      .str_ready   (str_ready),
      .str_flit    (str_flit),
      .bdat_valid  (bdat_valid),
      .bdat_ready  (bdat_ready),
      .bdat_flit   (bdat_flit),
      .adat_valid  (adat_valid),
      .adat_ready  (adat_ready),
      .adat_flit   (adat_flit),
      .link_stall  (link_stall)
  );

  bz_recall u_recall (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .vic_valid     (vic_valid),
      .vic_idx       (vic_idx),
      .vic_sla       (vic_sla),
      .vic_state     (vic_state),
      .vic_shr       (vic_shr),
      .rj_ready      (rj_ready),
      .rcl_rsp_valid (rcl_rsp_valid),
      .rcl_rsp_idx   (rcl_rsp_idx),
      .rcl_rsp_flit  (rcl_rsp_flit),
      .rdb_ready     (rdb_ready),
      .rdb_line      (rdb_line),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_node  (dat_evt_node),
      .dat_evt_last  (dat_evt_last),
      .dat_evt_data0 (dat_evt_data0),
      .rwr_ready     (rwr_ready),
      .wr_acc_valid  (wr_acc_valid),
      .wr_acc_hid    (wr_acc_hid),
      .wr_done_valid (wr_done_valid),
      .wr_done_hid   (wr_done_hid),
      .wr_done_err   (wr_done_err),
      .rcl_free      (rcl_free),
      .rcl_valid     (rcl_valid),
      .rcl_sla       (rcl_sla),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .rj_valid      (rj_valid),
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
      .rcl_expect    (rcl_expect),
      .rdb_valid     (rdb_valid),
      .rdb_hid       (rdb_hid),
      .rrel_valid    (rrel_valid),
      .rrel_line     (rrel_line),
      .rwr_valid     (rwr_valid),
      .rwr_hid       (rwr_hid),
      .rwr_sla       (rwr_sla),
      .rwr_line      (rwr_line),
      .rwr_release   (rwr_release)
  );

  // control, interrupt and event counters
  bz_ctrl_events #(
      .EVENT_N(EVENT_N)
  ) u_ctrl_events (
      .req_fire     (in_req_fire),
      .req_op       (in_req_flit[`BZ_REQ_OP]),
      .dsp_fire     (dsp_valid && dsp_ready),
      .trackers_full(init_done && !dsp_ready),
      .hit_evt      (hit_evt),
      .miss_evt     (miss_evt),
      .wait_way_evt (wait_way_evt),
      .wait_rcl_evt (wait_rcl_evt),
      .vic_valid    (vic_valid),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .rsp_fire     (in_rsp_valid && in_rsp_ready),
      .rsp_flit     (in_rsp_flit),
      .ar_fire      (m_axi_arvalid && m_axi_arready),
      .aw_fire      (m_axi_awvalid && m_axi_awready),
      .io_ar_fire   (evt_io_read),
      .io_aw_fire   (evt_io_write),
      .chain_append (chain_append),
      .coarse_evt   (coarse_evt),
      .drain_evt    (drain_evt),
      .link_stall   (link_stall),
      .evt          (ctrl_evt)
  );

  bz_ctrl #(
      .EVENT_N(EVENT_N)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .init_done     (init_done),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .drain_active  (drain_active),
      .drain_start   (drain_start),
      .drain_mask    (drain_mask),
      .drain_walk    (drain_walk),
      .drain_walk_set(walk_set),
      .drain_done    (drain_done),
      .ecc_valid     (ecc_valid),
      .ecc_double    (ecc_double),
      .ecc_set       (ecc_set),
      .ecc_way       (ecc_way),
      .inj_valid     (inj_valid),
      .inj_mask      (inj_mask),
      .inj_done      (inj_done),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_set     (scrub_set),
      .scrub_pass    (scrub_pass),
      .req_err_valid (in_req_fire && (in_req_err != `BZ_ERR_NONE)),
      .req_err_code  (in_req_err),
      .req_err_agent (in_req_flit[`BZ_REQ_SRC]),
      .req_err_la    (in_req_flit[`BZ_REQ_LA]),
      .drn_err_valid (drn_err_valid),
      .drn_err_agent (drn_err_agent),
      .drn_err_la    (drn_err_la),
      .rsp_err_valid (proto_err),
      .rsp_err_agent (proto_err_node),
      .rsp_err_hid   (proto_err_hid),
      .dat_err_valid (dat_err),
      .dat_err_agent (dat_err_node),
      .dat_err_hid   (dat_err_hid),
      .io_err_valid  (io_err_valid),
      .io_err_la     (io_err_la),
      .mrd_err_valid (rd_err_valid),
      .mrd_err_hid   (rd_done_hid),
      .mrd_err_la    (rd_done_la),
      .mwr_err_valid (wr_err_valid),
      .mwr_err_hid   (wr_done_hid),
      .mwr_err_la    (wr_done_la),
      .evt           (ctrl_evt)
  );

  // i/o port
  bz_io_port u_io_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (slice_id),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .io_valid     (io_valid),
      .io_ready     (io_ready),
      .io_sla       (io_sla),
      .io_payload   (io_payload),
      .io_acq_valid (io_acq_valid),
      .io_acq_slot  (io_acq_slot),
      .io_cmt_valid (io_cmt_valid),
      .io_cmt_slot  (io_cmt_slot),
      .io_rdy_valid (io_rdy_valid),
      .io_rdy_slot  (io_rdy_slot),
      .io_rdy_line  (io_rdy_line),
      .io_rdy_err   (io_rdy_err),
      .io_cmt_ok    (io_cmt_ok),
      .iow_valid    (iow_valid),
      .iow_ready    (iow_ready),
      .iow_line     (iow_line),
      .iow_beat     (iow_beat),
      .iow_data     (iow_data),
      .iow_strb     (iow_strb),
      .ioclr_valid  (ioclr_valid),
      .ioclr_line   (ioclr_line),
      .ior_valid    (ior_valid),
      .ior_ready    (ior_ready),
      .ior_line     (ior_line),
      .ior_beat     (ior_beat),
      .ior_rvalid   (ior_rvalid),
      .ior_data     (ior_data),
      .iorel_valid  (iorel_valid),
      .iorel_line   (iorel_line),
      .io_err_valid (io_err_valid),
      .io_err_la    (io_err_la),
      .evt_io_read  (evt_io_read),
      .evt_io_write (evt_io_write)
  );

endmodule
