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

  localparam EVENT_N = 39;

  // filter and init
  wire                                      init_done;

  // ingress to request buffer, collector and data buffer
  wire                                      in_req_valid;
  wire                                      in_req_ready;
  wire [                     `BZ_REQ_W-1:0] in_req_flit;
  wire [                     `BZ_ERR_W-1:0] in_req_err;
  wire                                      in_rsp_valid;
  wire                                      in_rsp_ready;
  wire [                     `BZ_RSP_W-1:0] in_rsp_flit;
  wire                                      in_dat_valid;
  wire                                      in_dat_ready;
  wire [                     `BZ_DAT_W-1:0] in_dat_flit;

  // request buffer to trackers
  wire                                      dispatch_valid;
  wire                                      dispatch_ready;
  wire [                      `BZ_RB_W-1:0] dispatch_idx;
  wire [              `BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr;
  wire [                      `BZ_PL_W-1:0] dispatch_payload;
  wire [       `BZ_TRK_GROUPS*`BZ_RB_W-1:0] dispatch_idx_group;
  wire [   `BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] dispatch_set_group;
  wire [       `BZ_TRK_GROUPS*`BZ_PL_W-1:0] dispatch_payload_group;
  wire                                      free_valid;
  wire [                      `BZ_RB_W-1:0] free_idx;
  wire                                      free_credit;
  wire [                      `BZ_RB_N-1:0] rb_live;
  wire                                      chain_append;
  wire                                      link_stall;

  // credits
  wire                                      credit_return_valid;
  wire [                   `BZ_AGENT_W-1:0] credit_return_agent;
  wire [                               2:0] credit_return_count;
  wire                                      credit_valid;
  wire                                      credit_ready;
  wire [                     `BZ_RSP_W-1:0] credit_flit;

  // filter lookups
  wire                                      lookup_valid;
  wire                                      lookup_ready;
  wire [                    `BZ_SFOP_W-1:0] lookup_op;
  wire [                     `BZ_HID_W-1:0] lookup_hid;
  wire [              `BZ_SLICE_ADDR_W-1:0] lookup_slice_addr;
  wire [                      `BZ_OP_W-1:0] lookup_req_op;
  wire [                   `BZ_AGENT_W-1:0] lookup_agent;
  wire [                    `BZ_KIND_W-1:0] lookup_kind;
  wire                                      lookup_waiter;
  wire                                      lookup_held;
  wire                                      f1_valid;
  // the f1 home id and set are seen by the filter testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     `BZ_HID_W-1:0] f1_hid;
  wire [                  `BZ_SET_BITS-1:0] f1_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                      f1_way_block;
  wire                                      f1_recall_block;
  wire                                      f2_valid;
  wire [                     `BZ_HID_W-1:0] f2_hid;
  wire [                  `BZ_SET_BITS-1:0] f2_set;
  wire                                      f3_valid;
  wire [                     `BZ_HID_W-1:0] f3_hid;
  wire [                    `BZ_SFST_W-1:0] f3_status;
  wire [               `BZ_RECALL_BITS-1:0] f3_recall_idx;
  wire [                     `BZ_ACT_W-1:0] f3_action;
  wire [     `BZ_TRK_GROUPS*`BZ_SFST_W-1:0] f3_status_group;
  wire [`BZ_TRK_GROUPS*`BZ_RECALL_BITS-1:0] f3_recall_idx_group;
  wire [      `BZ_TRK_GROUPS*`BZ_ACT_W-1:0] f3_action_group;
  wire [    `BZ_TRK_GROUPS*`BZ_GRANT_W-1:0] f3_grant_group;
  wire [   `BZ_TRK_GROUPS*`BZ_SNPCNT_W-1:0] f3_snp_count_group;
  wire [                `BZ_TRK_GROUPS-1:0] f3_alloc_group;
  wire [                   `BZ_GRANT_W-1:0] f3_grant;
  wire [                      `BZ_ST_W-1:0] f3_state;
  wire [                   `BZ_AGENT_W-1:0] f3_owner;
  wire [                   `BZ_AGENT_W-1:0] f3_pointer1;
  wire                                      f3_pointer1_valid;
  wire [                    `BZ_GROUPS-1:0] f3_vector;
  wire [                  `BZ_SNPCNT_W-1:0] f3_snp_count;
  // way ownership is kept by the filter pipeline per home id
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  `BZ_SET_BITS-1:0] f3_set;
  wire [                     `BZ_WAY_W-1:0] f3_way;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                      f3_alloc;
  wire                                      release_valid;
  wire [                     `BZ_HID_W-1:0] release_hid;

  // recall entries
  wire [                  `BZ_RECALL_N-1:0] recall_free;
  wire [                  `BZ_RECALL_N-1:0] recall_valid;
  wire [ `BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr;
  wire                                      recall_fence_valid;
  wire [               `BZ_RECALL_BITS-1:0] recall_fence_idx;
  wire [                  `BZ_RECALL_N-1:0] recall_fence_clear;
  wire                                      recall_done_valid;
  wire [               `BZ_RECALL_BITS-1:0] recall_done_idx;
  wire                                      victim_valid;
  wire [               `BZ_RECALL_BITS-1:0] victim_idx;
  wire [              `BZ_SLICE_ADDR_W-1:0] victim_slice_addr;
  wire [                      `BZ_ST_W-1:0] victim_state;
  wire [                 `BZ_SHARERS_W-1:0] victim_sharers;
  wire [                  `BZ_RECALL_N-1:0] recall_expect;
  wire                                      recall_rsp_valid;
  wire [               `BZ_RECALL_BITS-1:0] recall_rsp_idx;
  wire [                     `BZ_RSP_W-1:0] recall_rsp_flit;
  wire                                      recall_job_valid;
  wire                                      recall_job_ready;
  wire [                     `BZ_HID_W-1:0] recall_job_hid;
  wire [                      `BZ_LA_W-1:0] recall_job_la;
  wire [                   `BZ_SNPOP_W-1:0] recall_job_op;
  wire                                      recall_job_coarse;
  wire [                   `BZ_AGENT_W-1:0] recall_job_ptr0;
  wire                                      recall_job_ptr0_valid;
  wire [                   `BZ_AGENT_W-1:0] recall_job_ptr1;
  wire                                      recall_job_ptr1_valid;
  wire [                    `BZ_GROUPS-1:0] recall_job_vector;
  wire [                   `BZ_AGENT_W-1:0] recall_job_exclude;
  wire                                      recall_job_exclude_valid;
  wire                                      recall_db_line_valid;
  wire                                      recall_db_line_ready;
  wire [                     `BZ_HID_W-1:0] recall_db_line_hid;
  wire [                      `BZ_DB_W-1:0] recall_db_line_line;
  wire                                      recall_release_valid;
  wire [                      `BZ_DB_W-1:0] recall_release_line;
  wire                                      recall_write_valid;
  wire                                      recall_write_ready;
  wire [                     `BZ_HID_W-1:0] recall_write_hid;
  wire [              `BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr;
  wire [                      `BZ_DB_W-1:0] recall_write_line;
  wire                                      recall_write_release;

  // error and event reporting
  wire                                      ecc_valid;
  wire                                      ecc_double;
  wire [                  `BZ_SET_BITS-1:0] ecc_set;
  wire [                     `BZ_WAY_W-1:0] ecc_way;
  wire                                      inj_valid;
  wire [                     `BZ_ECC_W-1:0] inj_mask;
  wire                                      coarse_evt;
  wire                                      hit_evt;
  wire                                      miss_evt;
  wire                                      wait_way_evt;
  wire                                      wait_recall_evt;
  wire                                      proto_err;
  wire [                   `BZ_AGENT_W-1:0] proto_err_node;
  wire [                    `BZ_MHID_W-1:0] proto_err_hid;
  wire                                      dat_err;
  wire [                   `BZ_AGENT_W-1:0] dat_err_node;
  wire [                    `BZ_MHID_W-1:0] dat_err_hid;
  wire [                      `BZ_LA_W-1:0] rd_done_la;
  wire [                      `BZ_LA_W-1:0] wr_done_la;
  wire                                      inj_done;
  wire                                      drain_err_valid;
  wire [                   `BZ_AGENT_W-1:0] drain_err_agent;
  wire [                      `BZ_LA_W-1:0] drain_err_la;
  wire                                      scrub_enable;
  wire [                              15:0] scrub_interval;
  wire [                  `BZ_SET_BITS-1:0] scrub_set;
  wire                                      scrub_pass;
  wire                                      drain_active;
  wire                                      drain_start;
  wire [                    `BZ_GROUPS-1:0] drain_mask;
  wire                                      drain_walk;
  wire                                      drain_done;
  wire                                      drain_evt;
  wire                                      walk_start;
  wire                                      walk_end;
  wire [                  `BZ_SET_BITS-1:0] walk_set;
  wire                                      walk_hit_valid;
  wire                                      walk_hit_ready;
  wire [              `BZ_SLICE_ADDR_W-1:0] walk_hit_slice_addr;
  wire                                      drain_valid;
  wire                                      drain_ready;
  wire [              `BZ_SLICE_ADDR_W-1:0] drain_slice_addr;
  wire [                      `BZ_PL_W-1:0] drain_payload;
  wire [                       EVENT_N-1:0] ctrl_evt;
  wire                                      in_req_fire = in_req_valid && in_req_ready;

  // memory port
  wire                                      rd_valid;
  wire                                      rd_ready;
  wire [                     `BZ_HID_W-1:0] rd_hid;
  wire [              `BZ_SLICE_ADDR_W-1:0] rd_slice_addr;
  wire                                      rd_to_buffer;
  wire [                      `BZ_DB_W-1:0] rd_line;
  wire [                   `BZ_AGENT_W-1:0] rd_tgt;
  wire [                     `BZ_TXN_W-1:0] rd_txn;
  wire [                   `BZ_GRANT_W-1:0] rd_grant;
  wire                                      rd_done_valid;
  wire [                     `BZ_HID_W-1:0] rd_done_hid;
  wire                                      rd_done_err;
  wire                                      rd_err_valid;
  wire                                      mem_write_valid;
  wire                                      mem_write_ready;
  wire [                     `BZ_HID_W-1:0] mem_write_hid;
  wire [              `BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr;
  wire [                      `BZ_DB_W-1:0] mem_write_line;
  wire                                      mem_write_release;
  wire                                      wr_accept_valid;
  wire [                     `BZ_HID_W-1:0] wr_accept_hid;
  wire                                      wr_read_valid;
  wire [                     `BZ_HID_W-1:0] wr_read_hid;
  wire                                      wr_done_valid;
  wire [                     `BZ_HID_W-1:0] wr_done_hid;
  wire                                      wr_done_err;
  wire                                      wr_err_valid;
  wire                                      stream_valid;
  wire                                      stream_ready;
  wire [                     `BZ_DAT_W-1:0] stream_flit;

  // data buffer
  wire                                      take_db_line_valid;
  wire                                      take_db_line_ready;
  wire [                     `BZ_HID_W-1:0] take_db_line_hid;
  wire [                      `BZ_DB_W-1:0] take_db_line_line;
  wire                                      take_db_line_release_valid;
  wire [                      `BZ_DB_W-1:0] take_db_line_release_line;
  wire                                      send_data_valid;
  wire                                      send_data_ready;
  wire [                      `BZ_DB_W-1:0] send_data_line;
  wire [                     `BZ_DAT_W-1:0] send_data_header;
  wire                                      dat_evt_valid;
  wire [                     `BZ_HID_W-1:0] dat_evt_hid;
  wire [                   `BZ_DATOP_W-1:0] dat_evt_op;
  wire [                   `BZ_AGENT_W-1:0] dat_evt_node;
  wire                                      dat_evt_last;
  wire [                             127:0] dat_evt_data0;
  wire                                      buffer_dat_valid;
  wire                                      buffer_dat_ready;
  wire [                     `BZ_DAT_W-1:0] buffer_dat_flit;
  wire                                      buffer_write_valid;
  wire                                      buffer_write_ready;
  wire [                      `BZ_DB_W-1:0] buffer_write_line;
  wire                                      buffer_write_beat;
  wire [                    `BZ_DATA_W-1:0] buffer_write_data;
  wire                                      buffer_write_err;
  wire                                      buffer_read_valid;
  wire                                      buffer_read_ready;
  wire [                      `BZ_DB_W-1:0] buffer_read_line;
  wire                                      buffer_read_beat;
  wire                                      buffer_read_release;
  wire                                      buffer_read_rvalid;
  wire [                    `BZ_DATA_W-1:0] buffer_read_data;
  wire [                    `BZ_STRB_W-1:0] buffer_read_strb;
  wire [                        `BZ_DB_W:0] db_free_lines;

  // tracker and collector
  wire                                      evt_valid;
  wire [                  `BZ_TRK_BITS-1:0] evt_trk;
  wire                                      evt_ack;
  wire                                      evt_fwded;
  wire                                      evt_data_home;
  wire                                      evt_wbb;
  wire [                   `BZ_AGENT_W-1:0] evt_node;
  wire [                     `BZ_TRK_N-1:0] expect_snp;
  wire [                     `BZ_TRK_N-1:0] expect_snp_last;
  wire [                     `BZ_TRK_N-1:0] expect_ack;
  wire                                      job_valid;
  wire                                      job_ready;
  wire [                     `BZ_HID_W-1:0] job_hid;
  wire [                      `BZ_LA_W-1:0] job_la;
  wire [                   `BZ_SNPOP_W-1:0] job_op;
  wire                                      job_coarse;
  wire [                   `BZ_AGENT_W-1:0] job_ptr0;
  wire                                      job_ptr0_valid;
  wire [                   `BZ_AGENT_W-1:0] job_ptr1;
  wire                                      job_ptr1_valid;
  wire [                    `BZ_GROUPS-1:0] job_vector;
  wire [                   `BZ_AGENT_W-1:0] job_exclude;
  wire                                      job_exclude_valid;
  wire [                   `BZ_AGENT_W-1:0] job_fwd_tgt;
  wire [                     `BZ_TXN_W-1:0] job_fwd_txn;
  wire                                      tracker_rsp_valid;
  wire                                      tracker_rsp_ready;
  wire [                     `BZ_RSP_W-1:0] tracker_rsp_flit;
  wire                                      snp_stall;

  // i/o port
  wire                                      io_valid;
  wire                                      io_ready;
  wire [              `BZ_SLICE_ADDR_W-1:0] io_slice_addr;
  wire [                      `BZ_PL_W-1:0] io_payload;
  wire [                  `BZ_IO_SLOTS-1:0] io_commit_ok;
  wire                                      io_write_valid;
  wire                                      io_write_ready;
  wire [                      `BZ_DB_W-1:0] io_write_line;
  wire                                      io_write_beat;
  wire [                    `BZ_DATA_W-1:0] io_write_data;
  wire [                    `BZ_STRB_W-1:0] io_write_strb;
  wire                                      io_clear_valid;
  wire [                      `BZ_DB_W-1:0] io_clear_line;
  wire                                      io_read_valid;
  wire                                      io_read_ready;
  wire                                      io_read_rvalid;
  wire [                    `BZ_DATA_W-1:0] io_read_data;
  wire [                      `BZ_DB_W-1:0] io_read_line;
  wire                                      io_read_beat;
  wire                                      io_release_valid;
  wire [                      `BZ_DB_W-1:0] io_release_line;
  wire                                      io_err_valid;
  wire [                      `BZ_LA_W-1:0] io_err_la;
  wire                                      evt_io_read;
  wire                                      evt_io_write;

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
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .in_valid              (in_req_valid),
      .in_ready              (in_req_ready),
      .in_flit               (in_req_flit),
      .in_err                (in_req_err),
      .io_valid              (io_valid),
      .io_ready              (io_ready),
      .io_slice_addr         (io_slice_addr),
      .io_payload            (io_payload),
      .drain_valid           (drain_valid),
      .drain_ready           (drain_ready),
      .drain_slice_addr      (drain_slice_addr),
      .drain_payload         (drain_payload),
      .recall_valid          (recall_valid),
      .recall_slice_addr     (recall_slice_addr),
      .recall_done_valid     (recall_done_valid),
      .recall_done_idx       (recall_done_idx),
      .dispatch_valid        (dispatch_valid),
      .dispatch_ready        (dispatch_ready),
      .dispatch_idx          (dispatch_idx),
      .dispatch_slice_addr   (dispatch_slice_addr),
      .dispatch_payload      (dispatch_payload),
      .dispatch_idx_group    (dispatch_idx_group),
      .dispatch_set_group    (dispatch_set_group),
      .dispatch_payload_group(dispatch_payload_group),
      .free_valid            (free_valid),
      .free_idx              (free_idx),
      .free_credit           (free_credit),
      .credit_return_valid   (credit_return_valid),
      .credit_return_agent   (credit_return_agent),
      .credit_return_count   (credit_return_count),
      .credit_valid          (credit_valid),
      .credit_ready          (credit_ready),
      .credit_flit           (credit_flit),
      .rb_live               (rb_live),
      .chain_append          (chain_append)
  );

  bz_sf_pipe u_sf_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup_op          (lookup_op),
      .lookup_hid         (lookup_hid),
      .lookup_slice_addr  (lookup_slice_addr),
      .lookup_req_op      (lookup_req_op),
      .lookup_agent       (lookup_agent),
      .lookup_kind        (lookup_kind),
      .lookup_waiter      (lookup_waiter),
      .lookup_held        (lookup_held),
      .f1_valid           (f1_valid),
      .f1_hid             (f1_hid),
      .f1_set             (f1_set),
      .f1_way_block       (f1_way_block),
      .f1_recall_block    (f1_recall_block),
      .f2_valid           (f2_valid),
      .f2_hid             (f2_hid),
      .f2_set             (f2_set),
      .f3_valid           (f3_valid),
      .f3_hid             (f3_hid),
      .f3_status          (f3_status),
      .f3_recall_idx      (f3_recall_idx),
      .f3_action          (f3_action),
      .f3_grant           (f3_grant),
      .f3_state           (f3_state),
      .f3_owner           (f3_owner),
      .f3_pointer1        (f3_pointer1),
      .f3_pointer1_valid  (f3_pointer1_valid),
      .f3_vector          (f3_vector),
      .f3_snp_count       (f3_snp_count),
      .f3_set             (f3_set),
      .f3_way             (f3_way),
      .f3_alloc           (f3_alloc),
      .f3_status_group    (f3_status_group),
      .f3_recall_idx_group(f3_recall_idx_group),
      .f3_action_group    (f3_action_group),
      .f3_grant_group     (f3_grant_group),
      .f3_snp_count_group (f3_snp_count_group),
      .f3_alloc_group     (f3_alloc_group),
      .release_valid      (release_valid),
      .release_hid        (release_hid),
      .recall_free        (recall_free),
      .recall_valid       (recall_valid),
      .recall_slice_addr  (recall_slice_addr),
      .victim_valid       (victim_valid),
      .victim_idx         (victim_idx),
      .victim_slice_addr  (victim_slice_addr),
      .victim_state       (victim_state),
      .victim_sharers     (victim_sharers),
      .ecc_valid          (ecc_valid),
      .ecc_double         (ecc_double),
      .ecc_set            (ecc_set),
      .ecc_way            (ecc_way),
      .inj_valid          (inj_valid),
      .inj_mask           (inj_mask),
      .inj_done           (inj_done),
      .scrub_enable       (scrub_enable),
      .scrub_interval     (scrub_interval),
      .scrub_set          (scrub_set),
      .scrub_pass         (scrub_pass),
      .drain_active       (drain_active),
      .drain_mask         (drain_mask),
      .walk_start         (walk_start),
      .walk_end           (walk_end),
      .walk_set           (walk_set),
      .walk_hit_valid     (walk_hit_valid),
      .walk_hit_ready     (walk_hit_ready),
      .walk_hit_slice_addr(walk_hit_slice_addr),
      .coarse_evt         (coarse_evt),
      .hit_evt            (hit_evt),
      .miss_evt           (miss_evt),
      .wait_way_evt       (wait_way_evt),
      .wait_recall_evt    (wait_recall_evt)
  );

  // tracker ends of the set-aside lines, i/o port, atomic unit and drain engine
  wire                        take_db_line_fixed;
  wire [        `BZ_DB_W-1:0] take_db_line_fixed_line;
  wire                        io_acquire_valid;
  wire [   `BZ_IO_SLOT_W-1:0] io_acquire_slot;
  wire                        io_commit_valid;
  wire [   `BZ_IO_SLOT_W-1:0] io_commit_slot;
  wire                        io_rdy_valid;
  wire [   `BZ_IO_SLOT_W-1:0] io_rdy_slot;
  wire [        `BZ_DB_W-1:0] io_rdy_line;
  wire                        io_rdy_err;
  wire                        atomic_send_valid;
  wire [       `BZ_HID_W-1:0] atomic_send_hid;
  wire                        atomic_send_operand;
  wire                        atomic_exec_valid;
  wire [       `BZ_HID_W-1:0] atomic_exec_hid;
  wire [        `BZ_DB_W-1:0] atomic_exec_line;
  wire [       `BZ_AOP_W-1:0] atomic_exec_aop;
  wire                        atomic_exec_size;
  wire [       `BZ_OFF_W-1:0] atomic_exec_offset;
  wire                        atomic_exec_sync;
  wire [   `BZ_SYNC_OP_W-1:0] atomic_exec_sync_op;
  wire [     `BZ_AGENT_W-1:0] atomic_exec_agent;
  wire [       `BZ_TXN_W-1:0] atomic_exec_txn;
  wire [`BZ_SLICE_ADDR_W-1:0] atomic_exec_slice_addr;
  wire                        atomic_exec_rd_err;
  wire                        atomic_result_valid;
  wire [       `BZ_HID_W-1:0] atomic_result_hid;
  wire [                23:0] atomic_result_header;
  wire                        drain_finish_valid;
  wire [       `BZ_TRK_N-1:0] trk_live;

  // atomics
  wire                        atomic_send_ready;
  wire                        atomic_exec_ready;
  wire                        atomic_exec_done_valid;
  wire [       `BZ_HID_W-1:0] atomic_exec_done_hid;
  wire                        atomic_exec_done_changed;
  wire                        atomic_exec_done_err;
  wire                        atomic_exec_done_deferred;
  wire                        atomic_read_valid;
  wire                        atomic_read_ready;
  wire [        `BZ_DB_W-1:0] atomic_read_line;
  wire                        atomic_read_beat;
  wire                        atomic_read_rvalid;
  wire [      `BZ_DATA_W-1:0] atomic_read_data;
  wire                        atomic_write_valid;
  wire                        atomic_write_ready;
  wire [        `BZ_DB_W-1:0] atomic_write_line;
  wire                        atomic_write_beat;
  wire [      `BZ_DATA_W-1:0] atomic_write_data;
  wire [      `BZ_STRB_W-1:0] atomic_write_strb;
  wire                        atomic_result_ready;
  wire                        atomic_dat_valid;
  wire                        atomic_dat_ready;
  wire [       `BZ_DAT_W-1:0] atomic_dat_flit;

  // synchronization words
  wire                        sync_op_valid;
  wire                        sync_op_ready;
  wire [   `BZ_SYNC_OP_W-1:0] sync_op_code;
  wire [     `BZ_AGENT_W-1:0] sync_op_agent;
  wire [       `BZ_TXN_W-1:0] sync_op_txn;
  wire [`BZ_SLICE_ADDR_W-1:0] sync_op_slice_addr;
  wire [  `BZ_SW_INDEX_W-1:0] sync_op_word;
  wire [        `BZ_SW_W-1:0] sync_op_old;
  wire [  `BZ_SW_VALUE_W-1:0] sync_op_value;
  wire                        sync_op_rd_err;
  wire                        sync_done_valid;
  wire                        sync_done_write;
  wire [        `BZ_SW_W-1:0] sync_done_word;
  wire                        sync_done_err;
  wire                        sync_done_deferred;
  wire                        sync_dat_valid;
  wire                        sync_dat_ready;
  wire [     `BZ_AGENT_W-1:0] sync_dat_agent;
  wire [       `BZ_TXN_W-1:0] sync_dat_txn;
  wire                        sync_dat_err;
  wire [  `BZ_SW_VALUE_W-1:0] sync_dat_value;
  wire [      `BZ_AGENTS-1:0] sync_valid;
  wire [      `BZ_GROUPS-1:0] sync_refuse_mask;
  wire                        cancel_read_valid;
  wire                        cancel_read_ready;
  wire [     `BZ_AGENT_W-1:0] cancel_read_agent;
  wire                        cancel_line_valid;
  wire [`BZ_SLICE_ADDR_W-1:0] cancel_line_slice_addr;
  wire [  `BZ_SW_INDEX_W-1:0] cancel_line_word;
  wire                        sync_err_valid;
  wire [      `BZ_SERR_W-1:0] sync_err_cause;
  wire [`BZ_SLICE_ADDR_W-1:0] sync_err_slice_addr;
  wire [  `BZ_SW_INDEX_W-1:0] sync_err_word;
  wire                        sync_defer_evt;
  wire                        sync_resume_evt;
  wire                        sync_cancel_evt;

  bz_atomic u_atomic (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .atomic_send_valid        (atomic_send_valid),
      .atomic_send_ready        (atomic_send_ready),
      .atomic_send_hid          (atomic_send_hid),
      .atomic_send_operand      (atomic_send_operand),
      .dat_evt_valid            (dat_evt_valid),
      .dat_evt_hid              (dat_evt_hid),
      .dat_evt_op               (dat_evt_op),
      .dat_evt_data0            (dat_evt_data0),
      .atomic_exec_valid        (atomic_exec_valid),
      .atomic_exec_ready        (atomic_exec_ready),
      .atomic_exec_hid          (atomic_exec_hid),
      .atomic_exec_line         (atomic_exec_line),
      .atomic_exec_aop          (atomic_exec_aop),
      .atomic_exec_size         (atomic_exec_size),
      .atomic_exec_offset       (atomic_exec_offset),
      .atomic_exec_sync         (atomic_exec_sync),
      .atomic_exec_sync_op      (atomic_exec_sync_op),
      .atomic_exec_agent        (atomic_exec_agent),
      .atomic_exec_txn          (atomic_exec_txn),
      .atomic_exec_slice_addr   (atomic_exec_slice_addr),
      .atomic_exec_rd_err       (atomic_exec_rd_err),
      .atomic_exec_done_valid   (atomic_exec_done_valid),
      .atomic_exec_done_hid     (atomic_exec_done_hid),
      .atomic_exec_done_changed (atomic_exec_done_changed),
      .atomic_exec_done_err     (atomic_exec_done_err),
      .atomic_exec_done_deferred(atomic_exec_done_deferred),
      .atomic_read_valid        (atomic_read_valid),
      .atomic_read_ready        (atomic_read_ready),
      .atomic_read_line         (atomic_read_line),
      .atomic_read_beat         (atomic_read_beat),
      .atomic_read_rvalid       (atomic_read_rvalid),
      .atomic_read_data         (atomic_read_data),
      .atomic_write_valid       (atomic_write_valid),
      .atomic_write_ready       (atomic_write_ready),
      .atomic_write_line        (atomic_write_line),
      .atomic_write_beat        (atomic_write_beat),
      .atomic_write_data        (atomic_write_data),
      .atomic_write_strb        (atomic_write_strb),
      .atomic_result_valid      (atomic_result_valid),
      .atomic_result_ready      (atomic_result_ready),
      .atomic_result_hid        (atomic_result_hid),
      .atomic_result_header     (atomic_result_header),
      .atomic_dat_valid         (atomic_dat_valid),
      .atomic_dat_ready         (atomic_dat_ready),
      .atomic_dat_flit          (atomic_dat_flit),
      .sync_op_valid            (sync_op_valid),
      .sync_op_ready            (sync_op_ready),
      .sync_op_code             (sync_op_code),
      .sync_op_agent            (sync_op_agent),
      .sync_op_txn              (sync_op_txn),
      .sync_op_slice_addr       (sync_op_slice_addr),
      .sync_op_word             (sync_op_word),
      .sync_op_old              (sync_op_old),
      .sync_op_value            (sync_op_value),
      .sync_op_rd_err           (sync_op_rd_err),
      .sync_done_valid          (sync_done_valid),
      .sync_done_write          (sync_done_write),
      .sync_done_word           (sync_done_word),
      .sync_done_err            (sync_done_err),
      .sync_done_deferred       (sync_done_deferred),
      .sync_dat_valid           (sync_dat_valid),
      .sync_dat_ready           (sync_dat_ready),
      .sync_dat_agent           (sync_dat_agent),
      .sync_dat_txn             (sync_dat_txn),
      .sync_dat_err             (sync_dat_err),
      .sync_dat_value           (sync_dat_value)
  );

  // deferred-read table
  bz_sync u_sync (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sync_op_valid         (sync_op_valid),
      .sync_op_ready         (sync_op_ready),
      .sync_op_code          (sync_op_code),
      .sync_op_agent         (sync_op_agent),
      .sync_op_txn           (sync_op_txn),
      .sync_op_slice_addr    (sync_op_slice_addr),
      .sync_op_word          (sync_op_word),
      .sync_op_old           (sync_op_old),
      .sync_op_value         (sync_op_value),
      .sync_op_rd_err        (sync_op_rd_err),
      .sync_done_valid       (sync_done_valid),
      .sync_done_write       (sync_done_write),
      .sync_done_word        (sync_done_word),
      .sync_done_err         (sync_done_err),
      .sync_done_deferred    (sync_done_deferred),
      .sync_dat_valid        (sync_dat_valid),
      .sync_dat_ready        (sync_dat_ready),
      .sync_dat_agent        (sync_dat_agent),
      .sync_dat_txn          (sync_dat_txn),
      .sync_dat_err          (sync_dat_err),
      .sync_dat_value        (sync_dat_value),
      .sync_valid            (sync_valid),
      .sync_refuse_mask      (sync_refuse_mask),
      .cancel_read_valid     (cancel_read_valid),
      .cancel_read_ready     (cancel_read_ready),
      .cancel_read_agent     (cancel_read_agent),
      .cancel_line_valid     (cancel_line_valid),
      .cancel_line_slice_addr(cancel_line_slice_addr),
      .cancel_line_word      (cancel_line_word),
      .sync_err_valid        (sync_err_valid),
      .sync_err_cause        (sync_err_cause),
      .sync_err_slice_addr   (sync_err_slice_addr),
      .sync_err_word         (sync_err_word),
      .sync_defer_evt        (sync_defer_evt),
      .sync_resume_evt       (sync_resume_evt),
      .sync_cancel_evt       (sync_cancel_evt)
  );

  // drain engine
  bz_drain u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .drain_active          (drain_active),
      .drain_start           (drain_start),
      .drain_mask            (drain_mask),
      .drain_walk            (drain_walk),
      .drain_done            (drain_done),
      .drain_evt             (drain_evt),
      .rb_live               (rb_live),
      .trk_live              (trk_live),
      .recall_valid          (recall_valid),
      .walk_start            (walk_start),
      .walk_end              (walk_end),
      .walk_hit_valid        (walk_hit_valid),
      .walk_hit_ready        (walk_hit_ready),
      .walk_hit_slice_addr   (walk_hit_slice_addr),
      .drain_valid           (drain_valid),
      .drain_ready           (drain_ready),
      .drain_slice_addr      (drain_slice_addr),
      .drain_payload         (drain_payload),
      .drain_finish_valid    (drain_finish_valid),
      .sync_valid            (sync_valid),
      .sync_refuse_mask      (sync_refuse_mask),
      .cancel_read_valid     (cancel_read_valid),
      .cancel_read_ready     (cancel_read_ready),
      .cancel_read_agent     (cancel_read_agent),
      .cancel_line_valid     (cancel_line_valid),
      .cancel_line_slice_addr(cancel_line_slice_addr),
      .cancel_line_word      (cancel_line_word)
  );

  bz_tracker u_tracker (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slice_id                  (slice_id),
      .dispatch_valid            (dispatch_valid),
      .dispatch_ready            (dispatch_ready),
      .dispatch_idx              (dispatch_idx),
      .dispatch_slice_addr       (dispatch_slice_addr),
      .dispatch_payload          (dispatch_payload),
      .dispatch_idx_group        (dispatch_idx_group),
      .dispatch_set_group        (dispatch_set_group),
      .dispatch_payload_group    (dispatch_payload_group),
      .free_valid                (free_valid),
      .free_idx                  (free_idx),
      .free_credit               (free_credit),
      .lookup_valid              (lookup_valid),
      .lookup_ready              (lookup_ready),
      .lookup_op                 (lookup_op),
      .lookup_hid                (lookup_hid),
      .lookup_slice_addr         (lookup_slice_addr),
      .lookup_req_op             (lookup_req_op),
      .lookup_agent              (lookup_agent),
      .lookup_kind               (lookup_kind),
      .lookup_waiter             (lookup_waiter),
      .lookup_held               (lookup_held),
      .f1_valid                  (f1_valid),
      .f1_way_block              (f1_way_block),
      .f1_recall_block           (f1_recall_block),
      .f2_valid                  (f2_valid),
      .f2_hid                    (f2_hid),
      .f2_set                    (f2_set),
      .f3_valid                  (f3_valid),
      .f3_hid                    (f3_hid),
      .f3_status                 (f3_status),
      .f3_recall_idx             (f3_recall_idx),
      .f3_action                 (f3_action),
      .f3_grant                  (f3_grant),
      .f3_state                  (f3_state),
      .f3_owner                  (f3_owner),
      .f3_pointer1               (f3_pointer1),
      .f3_pointer1_valid         (f3_pointer1_valid),
      .f3_vector                 (f3_vector),
      .f3_snp_count              (f3_snp_count),
      .f3_alloc                  (f3_alloc),
      .f3_status_group           (f3_status_group),
      .f3_recall_idx_group       (f3_recall_idx_group),
      .f3_action_group           (f3_action_group),
      .f3_grant_group            (f3_grant_group),
      .f3_snp_count_group        (f3_snp_count_group),
      .f3_alloc_group            (f3_alloc_group),
      .release_valid             (release_valid),
      .release_hid               (release_hid),
      .recall_done_valid         (recall_done_valid),
      .recall_done_idx           (recall_done_idx),
      .recall_fence_valid        (recall_fence_valid),
      .recall_fence_idx          (recall_fence_idx),
      .recall_slice_addr         (recall_slice_addr),
      .recall_fence_clear        (recall_fence_clear),
      .rd_valid                  (rd_valid),
      .rd_ready                  (rd_ready),
      .rd_hid                    (rd_hid),
      .rd_slice_addr             (rd_slice_addr),
      .rd_to_buffer              (rd_to_buffer),
      .rd_line                   (rd_line),
      .rd_tgt                    (rd_tgt),
      .rd_txn                    (rd_txn),
      .rd_grant                  (rd_grant),
      .rd_done_valid             (rd_done_valid),
      .rd_done_hid               (rd_done_hid),
      .rd_done_err               (rd_done_err),
      .mem_write_valid           (mem_write_valid),
      .mem_write_ready           (mem_write_ready),
      .mem_write_hid             (mem_write_hid),
      .mem_write_slice_addr      (mem_write_slice_addr),
      .mem_write_line            (mem_write_line),
      .mem_write_release         (mem_write_release),
      .wr_accept_valid           (wr_accept_valid),
      .wr_accept_hid             (wr_accept_hid),
      .wr_read_valid             (wr_read_valid),
      .wr_read_hid               (wr_read_hid),
      .wr_done_valid             (wr_done_valid),
      .wr_done_hid               (wr_done_hid),
      .wr_done_err               (wr_done_err),
      .job_valid                 (job_valid),
      .job_ready                 (job_ready),
      .job_hid                   (job_hid),
      .job_la                    (job_la),
      .job_op                    (job_op),
      .job_coarse                (job_coarse),
      .job_ptr0                  (job_ptr0),
      .job_ptr0_valid            (job_ptr0_valid),
      .job_ptr1                  (job_ptr1),
      .job_ptr1_valid            (job_ptr1_valid),
      .job_vector                (job_vector),
      .job_exclude               (job_exclude),
      .job_exclude_valid         (job_exclude_valid),
      .job_fwd_tgt               (job_fwd_tgt),
      .job_fwd_txn               (job_fwd_txn),
      .rsp_valid                 (tracker_rsp_valid),
      .rsp_ready                 (tracker_rsp_ready),
      .rsp_flit                  (tracker_rsp_flit),
      .take_db_line_valid        (take_db_line_valid),
      .take_db_line_ready        (take_db_line_ready),
      .take_db_line_hid          (take_db_line_hid),
      .take_db_line_fixed        (take_db_line_fixed),
      .take_db_line_fixed_line   (take_db_line_fixed_line),
      .take_db_line_line         (take_db_line_line),
      .take_db_line_release_valid(take_db_line_release_valid),
      .take_db_line_release_line (take_db_line_release_line),
      .send_data_valid           (send_data_valid),
      .send_data_ready           (send_data_ready),
      .send_data_line            (send_data_line),
      .send_data_header          (send_data_header),
      .dat_evt_valid             (dat_evt_valid),
      .dat_evt_hid               (dat_evt_hid),
      .dat_evt_op                (dat_evt_op),
      .dat_evt_node              (dat_evt_node),
      .dat_evt_last              (dat_evt_last),
      .dat_evt_data0             (dat_evt_data0),
      .evt_valid                 (evt_valid),
      .evt_trk                   (evt_trk),
      .evt_ack                   (evt_ack),
      .evt_fwded                 (evt_fwded),
      .evt_data_home             (evt_data_home),
      .evt_wbb                   (evt_wbb),
      .evt_node                  (evt_node),
      .expect_snp                (expect_snp),
      .expect_snp_last           (expect_snp_last),
      .expect_ack                (expect_ack),
      .recall_rsp_valid          (recall_rsp_valid),
      .recall_rsp_idx            (recall_rsp_idx),
      .recall_rsp_flit           (recall_rsp_flit),
      .drain_err_valid           (drain_err_valid),
      .drain_err_agent           (drain_err_agent),
      .io_acquire_valid          (io_acquire_valid),
      .io_acquire_slot           (io_acquire_slot),
      .io_commit_valid           (io_commit_valid),
      .io_commit_slot            (io_commit_slot),
      .io_rdy_valid              (io_rdy_valid),
      .io_rdy_slot               (io_rdy_slot),
      .io_rdy_line               (io_rdy_line),
      .io_rdy_err                (io_rdy_err),
      .io_commit_ok              (io_commit_ok),
      .atomic_send_valid         (atomic_send_valid),
      .atomic_send_ready         (atomic_send_ready),
      .atomic_send_hid           (atomic_send_hid),
      .atomic_send_operand       (atomic_send_operand),
      .atomic_exec_valid         (atomic_exec_valid),
      .atomic_exec_ready         (atomic_exec_ready),
      .atomic_exec_hid           (atomic_exec_hid),
      .atomic_exec_line          (atomic_exec_line),
      .atomic_exec_aop           (atomic_exec_aop),
      .atomic_exec_size          (atomic_exec_size),
      .atomic_exec_offset        (atomic_exec_offset),
      .atomic_exec_sync          (atomic_exec_sync),
      .atomic_exec_sync_op       (atomic_exec_sync_op),
      .atomic_exec_agent         (atomic_exec_agent),
      .atomic_exec_txn           (atomic_exec_txn),
      .atomic_exec_slice_addr    (atomic_exec_slice_addr),
      .atomic_exec_rd_err        (atomic_exec_rd_err),
      .atomic_exec_done_valid    (atomic_exec_done_valid),
      .atomic_exec_done_hid      (atomic_exec_done_hid),
      .atomic_exec_done_changed  (atomic_exec_done_changed),
      .atomic_exec_done_err      (atomic_exec_done_err),
      .atomic_exec_done_deferred (atomic_exec_done_deferred),
      .atomic_result_valid       (atomic_result_valid),
      .atomic_result_ready       (atomic_result_ready),
      .atomic_result_hid         (atomic_result_hid),
      .atomic_result_header      (atomic_result_header),
      .drain_finish_valid        (drain_finish_valid),
      .trk_live                  (trk_live),
      .drain_err_la              (drain_err_la)
  );

  bz_snoop_gen u_snoop_gen (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_hid                 (job_hid),
      .job_la                  (job_la),
      .job_op                  (job_op),
      .job_coarse              (job_coarse),
      .job_ptr0                (job_ptr0),
      .job_ptr0_valid          (job_ptr0_valid),
      .job_ptr1                (job_ptr1),
      .job_ptr1_valid          (job_ptr1_valid),
      .job_vector              (job_vector),
      .job_exclude             (job_exclude),
      .job_exclude_valid       (job_exclude_valid),
      .job_fwd_tgt             (job_fwd_tgt),
      .job_fwd_txn             (job_fwd_txn),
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
      .recall_job_exclude      (recall_job_exclude),
      .recall_job_exclude_valid(recall_job_exclude_valid),
      .snp_valid               (m_snp_valid),
      .snp_flit                (m_snp_flit),
      .snp_credit              (m_snp_credit),
      .snp_stall               (snp_stall)
  );

  bz_resp_collect u_resp_collect (
      .clk                (clk),
      .rst_n              (rst_n),
      .rsp_valid          (in_rsp_valid),
      .rsp_ready          (in_rsp_ready),
      .rsp_flit           (in_rsp_flit),
      .expect_snp         (expect_snp),
      .expect_snp_last    (expect_snp_last),
      .expect_ack         (expect_ack),
      .evt_valid          (evt_valid),
      .evt_trk            (evt_trk),
      .evt_ack            (evt_ack),
      .evt_fwded          (evt_fwded),
      .evt_data_home      (evt_data_home),
      .evt_wbb            (evt_wbb),
      .evt_node           (evt_node),
      .recall_expect      (recall_expect),
      .recall_rsp_valid   (recall_rsp_valid),
      .recall_rsp_idx     (recall_rsp_idx),
      .recall_rsp_flit    (recall_rsp_flit),
      .credit_return_valid(credit_return_valid),
      .credit_return_agent(credit_return_agent),
      .credit_return_count(credit_return_count),
      .proto_err          (proto_err),
      .proto_err_node     (proto_err_node),
      .proto_err_hid      (proto_err_hid)
  );

  bz_data_buf #(
      .IO_LINES(`BZ_DB_N - `BZ_DB_IO_BASE)
  ) u_data_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .take_db_line_valid     (take_db_line_valid),
      .take_db_line_ready     (take_db_line_ready),
      .take_db_line_hid       (take_db_line_hid),
      .take_db_line_fixed     (take_db_line_fixed),
      .take_db_line_fixed_line(take_db_line_fixed_line),
      .take_db_line_line      (take_db_line_line),
      .recall_db_line_valid   (recall_db_line_valid),
      .recall_db_line_ready   (recall_db_line_ready),
      .recall_db_line_hid     (recall_db_line_hid),
      .recall_db_line_line    (recall_db_line_line),
      .dat_valid              (in_dat_valid),
      .dat_ready              (in_dat_ready),
      .dat_flit               (in_dat_flit),
      .dat_evt_valid          (dat_evt_valid),
      .dat_evt_hid            (dat_evt_hid),
      .dat_evt_op             (dat_evt_op),
      .dat_evt_node           (dat_evt_node),
      .dat_evt_last           (dat_evt_last),
      .dat_evt_data0          (dat_evt_data0),
      .dat_err                (dat_err),
      .dat_err_node           (dat_err_node),
      .dat_err_hid            (dat_err_hid),
      .send_data_valid        (send_data_valid),
      .send_data_ready        (send_data_ready),
      .send_data_line         (send_data_line),
      .send_data_header       (send_data_header),
      .release_valid          (take_db_line_release_valid),
      .release_line           (take_db_line_release_line),
      .recall_release_valid   (recall_release_valid),
      .recall_release_line    (recall_release_line),
      .m_dat_valid            (buffer_dat_valid),
      .m_dat_ready            (buffer_dat_ready),
      .m_dat_flit             (buffer_dat_flit),
      .buffer_write_valid     (buffer_write_valid),
      .buffer_write_ready     (buffer_write_ready),
      .buffer_write_line      (buffer_write_line),
      .buffer_write_beat      (buffer_write_beat),
      .buffer_write_data      (buffer_write_data),
      .buffer_write_err       (buffer_write_err),
      .buffer_read_valid      (buffer_read_valid),
      .buffer_read_ready      (buffer_read_ready),
      .buffer_read_line       (buffer_read_line),
      .buffer_read_beat       (buffer_read_beat),
      .buffer_read_release    (buffer_read_release),
      .buffer_read_rvalid     (buffer_read_rvalid),
      .buffer_read_data       (buffer_read_data),
      .buffer_read_strb       (buffer_read_strb),
      .io_write_valid         (io_write_valid),
      .io_write_ready         (io_write_ready),
      .io_write_line          (io_write_line),
      .io_write_beat          (io_write_beat),
      .io_write_data          (io_write_data),
      .io_write_strb          (io_write_strb),
      .io_clear_valid         (io_clear_valid),
      .io_clear_line          (io_clear_line),
      .io_read_valid          (io_read_valid),
      .io_read_ready          (io_read_ready),
      .io_read_line           (io_read_line),
      .io_read_beat           (io_read_beat),
      .io_read_rvalid         (io_read_rvalid),
      .io_read_data           (io_read_data),
      .io_release_valid       (io_release_valid),
      .io_release_line        (io_release_line),
      .atomic_read_valid      (atomic_read_valid),
      .atomic_read_ready      (atomic_read_ready),
      .atomic_read_line       (atomic_read_line),
      .atomic_read_beat       (atomic_read_beat),
      .atomic_read_rvalid     (atomic_read_rvalid),
      .atomic_read_data       (atomic_read_data),
      .atomic_write_valid     (atomic_write_valid),
      .atomic_write_ready     (atomic_write_ready),
      .atomic_write_line      (atomic_write_line),
      .atomic_write_beat      (atomic_write_beat),
      .atomic_write_data      (atomic_write_data),
      .atomic_write_strb      (atomic_write_strb),
      .free_lines             (db_free_lines)
  );

  bz_mem_port u_mem_port (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_id               (slice_id),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .rd_valid               (rd_valid),
      .rd_ready               (rd_ready),
      .rd_hid                 (rd_hid),
      .rd_slice_addr          (rd_slice_addr),
      .rd_to_buffer           (rd_to_buffer),
      .rd_line                (rd_line),
      .rd_tgt                 (rd_tgt),
      .rd_txn                 (rd_txn),
      .rd_grant               (rd_grant),
      .rd_done_valid          (rd_done_valid),
      .rd_done_hid            (rd_done_hid),
      .rd_done_err            (rd_done_err),
      .rd_done_la             (rd_done_la),
      .rd_err_valid           (rd_err_valid),
      .mem_write_valid        (mem_write_valid),
      .mem_write_ready        (mem_write_ready),
      .mem_write_hid          (mem_write_hid),
      .mem_write_slice_addr   (mem_write_slice_addr),
      .mem_write_line         (mem_write_line),
      .mem_write_release      (mem_write_release),
      .recall_write_valid     (recall_write_valid),
      .recall_write_ready     (recall_write_ready),
      .recall_write_hid       (recall_write_hid),
      .recall_write_slice_addr(recall_write_slice_addr),
      .recall_write_line      (recall_write_line),
      .recall_write_release   (recall_write_release),
      .wr_accept_valid        (wr_accept_valid),
      .wr_accept_hid          (wr_accept_hid),
      .wr_read_valid          (wr_read_valid),
      .wr_read_hid            (wr_read_hid),
      .wr_done_valid          (wr_done_valid),
      .wr_done_hid            (wr_done_hid),
      .wr_done_err            (wr_done_err),
      .wr_done_la             (wr_done_la),
      .wr_err_valid           (wr_err_valid),
      .stream_valid           (stream_valid),
      .stream_ready           (stream_ready),
      .stream_flit            (stream_flit),
      .buffer_write_valid     (buffer_write_valid),
      .buffer_write_ready     (buffer_write_ready),
      .buffer_write_line      (buffer_write_line),
      .buffer_write_beat      (buffer_write_beat),
      .buffer_write_data      (buffer_write_data),
      .buffer_write_err       (buffer_write_err),
      .buffer_read_valid      (buffer_read_valid),
      .buffer_read_ready      (buffer_read_ready),
      .buffer_read_line       (buffer_read_line),
      .buffer_read_beat       (buffer_read_beat),
      .buffer_read_release    (buffer_read_release),
      .buffer_read_rvalid     (buffer_read_rvalid),
      .buffer_read_data       (buffer_read_data),
      .buffer_read_strb       (buffer_read_strb)
  );

  bz_mesh_egress u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_flit       (m_rsp_flit),
      .m_rsp_credit     (m_rsp_credit),
      .m_dat_valid      (m_dat_valid),
      .m_dat_flit       (m_dat_flit),
      .m_dat_credit     (m_dat_credit),
      .snp_stall        (snp_stall),
      .tracker_rsp_valid(tracker_rsp_valid),
      .tracker_rsp_ready(tracker_rsp_ready),
      .tracker_rsp_flit (tracker_rsp_flit),
      .credit_rsp_valid (credit_valid),
      .credit_rsp_ready (credit_ready),
      .credit_rsp_flit  (credit_flit),
      .stream_valid     (stream_valid),
      .stream_ready     (stream_ready),
      .stream_flit      (stream_flit),
      .buffer_dat_valid (buffer_dat_valid),
      .buffer_dat_ready (buffer_dat_ready),
      .buffer_dat_flit  (buffer_dat_flit),
      .atomic_dat_valid (atomic_dat_valid),
      .atomic_dat_ready (atomic_dat_ready),
      .atomic_dat_flit  (atomic_dat_flit),
      .link_stall       (link_stall)
  );

  bz_recall u_recall (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slice_id                (slice_id),
      .victim_valid            (victim_valid),
      .victim_idx              (victim_idx),
      .victim_slice_addr       (victim_slice_addr),
      .victim_state            (victim_state),
      .victim_sharers          (victim_sharers),
      .recall_fence_valid      (recall_fence_valid),
      .recall_fence_idx        (recall_fence_idx),
      .recall_fence_clear      (recall_fence_clear),
      .recall_job_ready        (recall_job_ready),
      .recall_rsp_valid        (recall_rsp_valid),
      .recall_rsp_idx          (recall_rsp_idx),
      .recall_rsp_flit         (recall_rsp_flit),
      .recall_db_line_ready    (recall_db_line_ready),
      .recall_db_line_line     (recall_db_line_line),
      .dat_evt_valid           (dat_evt_valid),
      .dat_evt_hid             (dat_evt_hid),
      .dat_evt_op              (dat_evt_op),
      .dat_evt_node            (dat_evt_node),
      .dat_evt_last            (dat_evt_last),
      .dat_evt_data0           (dat_evt_data0),
      .recall_write_ready      (recall_write_ready),
      .wr_accept_valid         (wr_accept_valid),
      .wr_accept_hid           (wr_accept_hid),
      .wr_done_valid           (wr_done_valid),
      .wr_done_hid             (wr_done_hid),
      .wr_done_err             (wr_done_err),
      .recall_free             (recall_free),
      .recall_valid            (recall_valid),
      .recall_slice_addr       (recall_slice_addr),
      .recall_done_valid       (recall_done_valid),
      .recall_done_idx         (recall_done_idx),
      .recall_job_valid        (recall_job_valid),
      .recall_job_hid          (recall_job_hid),
      .recall_job_la           (recall_job_la),
      .recall_job_op           (recall_job_op),
      .recall_job_coarse       (recall_job_coarse),
      .recall_job_ptr0         (recall_job_ptr0),
      .recall_job_ptr0_valid   (recall_job_ptr0_valid),
      .recall_job_ptr1         (recall_job_ptr1),
      .recall_job_ptr1_valid   (recall_job_ptr1_valid),
      .recall_job_vector       (recall_job_vector),
      .recall_job_exclude      (recall_job_exclude),
      .recall_job_exclude_valid(recall_job_exclude_valid),
      .recall_expect           (recall_expect),
      .recall_db_line_valid    (recall_db_line_valid),
      .recall_db_line_hid      (recall_db_line_hid),
      .recall_release_valid    (recall_release_valid),
      .recall_release_line     (recall_release_line),
      .recall_write_valid      (recall_write_valid),
      .recall_write_hid        (recall_write_hid),
      .recall_write_slice_addr (recall_write_slice_addr),
      .recall_write_line       (recall_write_line),
      .recall_write_release    (recall_write_release)
  );

  // control, interrupt and event counters
  bz_ctrl_events #(
      .EVENT_N(EVENT_N)
  ) u_ctrl_events (
      .req_fire       (in_req_fire),
      .req_op         (in_req_flit[`BZ_REQ_OP]),
      .dispatch_fire  (dispatch_valid && dispatch_ready),
      .trackers_full  (init_done && !dispatch_ready),
      .hit_evt        (hit_evt),
      .miss_evt       (miss_evt),
      .wait_way_evt   (wait_way_evt),
      .wait_recall_evt(wait_recall_evt),
      .victim_valid   (victim_valid),
      .m_snp_valid    (m_snp_valid),
      .m_snp_op       (m_snp_flit[`BZ_SNP_OP]),
      .m_rsp_valid    (m_rsp_valid),
      .m_rsp_op       (m_rsp_flit[`BZ_RSP_OP]),
      .m_rsp_grant    (m_rsp_flit[`BZ_RSP_GRANT]),
      .m_rsp_err      (m_rsp_flit[`BZ_RSP_ERR]),
      .m_dat_valid    (m_dat_valid),
      .m_dat_op       (m_dat_flit[`BZ_DAT_OP]),
      .m_dat_last     (m_dat_flit[`BZ_DAT_LAST]),
      .rsp_fire       (in_rsp_valid && in_rsp_ready),
      .rsp_op         (in_rsp_flit[`BZ_RSP_OP]),
      .rsp_wbb        (in_rsp_flit[`BZ_RSP_WBB]),
      .ar_fire        (m_axi_arvalid && m_axi_arready),
      .aw_fire        (m_axi_awvalid && m_axi_awready),
      .io_ar_fire     (evt_io_read),
      .io_aw_fire     (evt_io_write),
      .chain_append   (chain_append),
      .coarse_evt     (coarse_evt),
      .drain_evt      (drain_evt),
      .link_stall     (link_stall),
      .sync_defer_evt (sync_defer_evt),
      .sync_resume_evt(sync_resume_evt),
      .sync_cancel_evt(sync_cancel_evt),
      .sync_err_valid (sync_err_valid),
      .evt            (ctrl_evt)
  );

  bz_ctrl #(
      .EVENT_N(EVENT_N)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_id           (slice_id),
      .init_done          (init_done),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .drain_active       (drain_active),
      .drain_start        (drain_start),
      .drain_mask         (drain_mask),
      .drain_walk         (drain_walk),
      .drain_walk_set     (walk_set),
      .drain_done         (drain_done),
      .ecc_valid          (ecc_valid),
      .ecc_double         (ecc_double),
      .ecc_set            (ecc_set),
      .ecc_way            (ecc_way),
      .inj_valid          (inj_valid),
      .inj_mask           (inj_mask),
      .inj_done           (inj_done),
      .scrub_enable       (scrub_enable),
      .scrub_interval     (scrub_interval),
      .scrub_set          (scrub_set),
      .scrub_pass         (scrub_pass),
      .req_err_valid      (in_req_fire && (in_req_err != `BZ_ERR_NONE)),
      .req_err_code       (in_req_err),
      .req_err_agent      (in_req_flit[`BZ_REQ_SRC]),
      .req_err_la         (in_req_flit[`BZ_REQ_LA]),
      .drain_err_valid    (drain_err_valid),
      .drain_err_agent    (drain_err_agent),
      .drain_err_la       (drain_err_la),
      .rsp_err_valid      (proto_err),
      .rsp_err_agent      (proto_err_node),
      .rsp_err_hid        (proto_err_hid),
      .dat_err_valid      (dat_err),
      .dat_err_agent      (dat_err_node),
      .dat_err_hid        (dat_err_hid),
      .io_err_valid       (io_err_valid),
      .io_err_la          (io_err_la),
      .mem_read_err_valid (rd_err_valid),
      .mem_read_err_hid   (rd_done_hid),
      .mem_read_err_la    (rd_done_la),
      .mem_write_err_valid(wr_err_valid),
      .mem_write_err_hid  (wr_done_hid),
      .mem_write_err_la   (wr_done_la),
      .sync_err_valid     (sync_err_valid),
      .sync_err_cause     (sync_err_cause),
      .sync_err_slice_addr(sync_err_slice_addr),
      .sync_err_word      (sync_err_word),
      .evt                (ctrl_evt)
  );

  // i/o port
  bz_io_port u_io_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .slice_id        (slice_id),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .io_valid        (io_valid),
      .io_ready        (io_ready),
      .io_slice_addr   (io_slice_addr),
      .io_payload      (io_payload),
      .io_acquire_valid(io_acquire_valid),
      .io_acquire_slot (io_acquire_slot),
      .io_commit_valid (io_commit_valid),
      .io_commit_slot  (io_commit_slot),
      .io_rdy_valid    (io_rdy_valid),
      .io_rdy_slot     (io_rdy_slot),
      .io_rdy_line     (io_rdy_line),
      .io_rdy_err      (io_rdy_err),
      .io_commit_ok    (io_commit_ok),
      .io_write_valid  (io_write_valid),
      .io_write_ready  (io_write_ready),
      .io_write_line   (io_write_line),
      .io_write_beat   (io_write_beat),
      .io_write_data   (io_write_data),
      .io_write_strb   (io_write_strb),
      .io_clear_valid  (io_clear_valid),
      .io_clear_line   (io_clear_line),
      .io_read_valid   (io_read_valid),
      .io_read_ready   (io_read_ready),
      .io_read_line    (io_read_line),
      .io_read_beat    (io_read_beat),
      .io_read_rvalid  (io_read_rvalid),
      .io_read_data    (io_read_data),
      .io_release_valid(io_release_valid),
      .io_release_line (io_release_line),
      .io_err_valid    (io_err_valid),
      .io_err_la       (io_err_la),
      .evt_io_read     (evt_io_read),
      .evt_io_write    (evt_io_write)
  );

endmodule
