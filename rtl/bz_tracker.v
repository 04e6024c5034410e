`include "bz_defs.vh"

module bz_tracker (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    // dispatch from the request buffer
    input  wire                                   dispatch_valid,
    output wire                                   dispatch_ready,
    input  wire [                   `BZ_RB_W-1:0] dispatch_idx,
    input  wire [           `BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    // offset and atomic fields are for atomics
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   `BZ_PL_W-1:0] dispatch_payload,
    /* verilator lint_on UNUSEDSIGNAL */
    // the buffer index goes to a register file from the shared head register
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `BZ_TRK_GROUPS*`BZ_RB_W-1:0] dispatch_idx_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] dispatch_set_group,
    // offset and atomic fields of the group copies are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `BZ_TRK_GROUPS*`BZ_PL_W-1:0] dispatch_payload_group,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                free_valid,
    output wire [`BZ_RB_W-1:0] free_idx,
    output wire                free_credit,

    // filter lookups
    output wire                        lookup_valid,
    input  wire                        lookup_ready,
    output wire [      `BZ_SFOP_W-1:0] lookup_op,
    output wire [       `BZ_HID_W-1:0] lookup_hid,
    output wire [`BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    output wire [        `BZ_OP_W-1:0] lookup_req_op,
    output wire [     `BZ_AGENT_W-1:0] lookup_agent,
    output wire [      `BZ_KIND_W-1:0] lookup_kind,
    output wire                        lookup_waiter,
    input  wire                        lookup_held,

    input  wire f1_valid,
    output wire f1_way_block,
    output wire f1_recall_block,

    input wire                    f2_valid,
    input wire [   `BZ_HID_W-1:0] f2_hid,
    input wire [`BZ_SET_BITS-1:0] f2_set,

    input wire                                      f3_valid,
    input wire [                     `BZ_HID_W-1:0] f3_hid,
    input wire [                    `BZ_SFST_W-1:0] f3_status,
    input wire [               `BZ_RECALL_BITS-1:0] f3_recall_idx,
    input wire [                     `BZ_ACT_W-1:0] f3_action,
    input wire [                   `BZ_GRANT_W-1:0] f3_grant,
    input wire [                      `BZ_ST_W-1:0] f3_state,
    input wire [                   `BZ_AGENT_W-1:0] f3_owner,
    input wire [                   `BZ_AGENT_W-1:0] f3_pointer1,
    input wire                                      f3_pointer1_valid,
    input wire [                    `BZ_GROUPS-1:0] f3_vector,
    input wire [                  `BZ_SNPCNT_W-1:0] f3_snp_count,
    // the groups take their own copies of the allocate flag
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                      f3_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `BZ_TRK_GROUPS*`BZ_SFST_W-1:0] f3_status_group,
    input wire [`BZ_TRK_GROUPS*`BZ_RECALL_BITS-1:0] f3_recall_idx_group,
    input wire [      `BZ_TRK_GROUPS*`BZ_ACT_W-1:0] f3_action_group,
    input wire [    `BZ_TRK_GROUPS*`BZ_GRANT_W-1:0] f3_grant_group,
    input wire [   `BZ_TRK_GROUPS*`BZ_SNPCNT_W-1:0] f3_snp_count_group,
    input wire [                `BZ_TRK_GROUPS-1:0] f3_alloc_group,

    output wire                 release_valid,
    output wire [`BZ_HID_W-1:0] release_hid,

    input wire                       recall_done_valid,
    input wire [`BZ_RECALL_BITS-1:0] recall_done_idx,

    // recall snoops held back while a WriteBack of their set owes its data
    input  wire                                     recall_fence_valid,
    input  wire [              `BZ_RECALL_BITS-1:0] recall_fence_idx,
    input  wire [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    output wire [                 `BZ_RECALL_N-1:0] recall_fence_clear,

    // memory reads and writes
    output wire                        rd_valid,
    input  wire                        rd_ready,
    output wire [       `BZ_HID_W-1:0] rd_hid,
    output wire [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    output wire                        rd_to_buffer,
    output wire [        `BZ_DB_W-1:0] rd_line,
    output wire [     `BZ_AGENT_W-1:0] rd_tgt,
    output wire [       `BZ_TXN_W-1:0] rd_txn,
    output wire [     `BZ_GRANT_W-1:0] rd_grant,

    input wire                 rd_done_valid,
    input wire [`BZ_HID_W-1:0] rd_done_hid,
    input wire                 rd_done_err,

    output wire                        mem_write_valid,
    input  wire                        mem_write_ready,
    output wire [       `BZ_HID_W-1:0] mem_write_hid,
    output wire [`BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr,
    output wire [        `BZ_DB_W-1:0] mem_write_line,
    output wire                        mem_write_release,

    input wire                 wr_accept_valid,
    input wire [`BZ_HID_W-1:0] wr_accept_hid,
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
    output wire                   job_ptr0_valid,
    output wire [`BZ_AGENT_W-1:0] job_ptr1,
    output wire                   job_ptr1_valid,
    output wire [ `BZ_GROUPS-1:0] job_vector,
    output wire [`BZ_AGENT_W-1:0] job_exclude,
    output wire                   job_exclude_valid,
    output wire [`BZ_AGENT_W-1:0] job_fwd_tgt,
    output wire [  `BZ_TXN_W-1:0] job_fwd_txn,

    // home responses
    output wire                 rsp_valid,
    input  wire                 rsp_ready,
    output wire [`BZ_RSP_W-1:0] rsp_flit,

    // data buffer
    output wire                 take_db_line_valid,
    input  wire                 take_db_line_ready,
    output wire [`BZ_HID_W-1:0] take_db_line_hid,
    output wire                 take_db_line_fixed,
    output wire [ `BZ_DB_W-1:0] take_db_line_fixed_line,
    input  wire [ `BZ_DB_W-1:0] take_db_line_line,

    output wire                take_db_line_release_valid,
    output wire [`BZ_DB_W-1:0] take_db_line_release_line,

    output wire                 send_data_valid,
    input  wire                 send_data_ready,
    output wire [ `BZ_DB_W-1:0] send_data_line,
    output wire [`BZ_DAT_W-1:0] send_data_header,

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
    input  wire [ `BZ_AGENT_W-1:0] evt_node,
    output wire [   `BZ_TRK_N-1:0] expect_snp,
    output wire [   `BZ_TRK_N-1:0] expect_snp_last,
    output wire [   `BZ_TRK_N-1:0] expect_ack,

    // recall snoop answers, of which only the node and wbb fields are read here
    input wire                       recall_rsp_valid,
    input wire [`BZ_RECALL_BITS-1:0] recall_rsp_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `BZ_RSP_W-1:0] recall_rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // i/o port
    output wire                     io_acquire_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_acquire_slot,
    output wire                     io_commit_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_commit_slot,
    output wire                     io_rdy_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    output wire [     `BZ_DB_W-1:0] io_rdy_line,
    output wire                     io_rdy_err,
    input  wire [ `BZ_IO_SLOTS-1:0] io_commit_ok,

    // atomic unit
    output wire                        atomic_send_valid,
    input  wire                        atomic_send_ready,
    output wire [       `BZ_HID_W-1:0] atomic_send_hid,
    output wire                        atomic_send_operand,
    output wire                        atomic_exec_valid,
    input  wire                        atomic_exec_ready,
    output wire [       `BZ_HID_W-1:0] atomic_exec_hid,
    output wire [        `BZ_DB_W-1:0] atomic_exec_line,
    output wire [       `BZ_AOP_W-1:0] atomic_exec_aop,
    output wire                        atomic_exec_size,
    output wire [       `BZ_OFF_W-1:0] atomic_exec_offset,
    output wire                        atomic_exec_sync,
    output wire [   `BZ_SYNC_OP_W-1:0] atomic_exec_sync_op,
    output wire [     `BZ_AGENT_W-1:0] atomic_exec_agent,
    output wire [       `BZ_TXN_W-1:0] atomic_exec_txn,
    output wire [`BZ_SLICE_ADDR_W-1:0] atomic_exec_slice_addr,
    output wire                        atomic_exec_rd_err,
    input  wire                        atomic_exec_done_valid,
    input  wire [       `BZ_HID_W-1:0] atomic_exec_done_hid,
    input  wire                        atomic_exec_done_changed,
    input  wire                        atomic_exec_done_err,
    input  wire                        atomic_exec_done_deferred,
    output wire                        atomic_result_valid,
    input  wire                        atomic_result_ready,
    output wire [       `BZ_HID_W-1:0] atomic_result_hid,
    output wire [                23:0] atomic_result_header,

    // drain engine
    output wire                 drain_finish_valid,
    output wire [`BZ_TRK_N-1:0] trk_live,

    // requests answered with an error for a drained cluster
    output wire                   drain_err_valid,
    output wire [`BZ_AGENT_W-1:0] drain_err_agent,
    output wire [   `BZ_LA_W-1:0] drain_err_la
);


  localparam N = `BZ_TRK_N;
  localparam IDX_W = `BZ_TRK_BITS;
  localparam SET_W = `BZ_SET_BITS;
  localparam LA_W = `BZ_LA_W;
  localparam [1:0] WAIT_CAUSE_WAY = 2'd1;
  localparam [1:0] WAIT_CAUSE_RECALL_ANY = 2'd2;
  localparam HISTORY = 4;
  localparam GROUPS = `BZ_TRK_GROUPS;
  localparam GROUP_SIZE = 1 << `BZ_TRK_GROUP_BITS;

  // tracker state
  wire [              N-1:0] entry_vld;
  wire [              N-1:0] request_lookup;
  wire [              N-1:0] request_take_db_line;
  wire [              N-1:0] request_job;
  wire [              N-1:0] request_rd;
  wire [              N-1:0] request_rsp;
  wire [              N-1:0] request_send_data;
  wire [              N-1:0] request_mem_write;
  wire [              N-1:0] request_book;
  wire [              N-1:0] request_atomic_send;
  wire [              N-1:0] request_atomic_exec;
  wire [              N-1:0] request_atomic_result;
  wire [              N-1:0] entry_fixed;
  wire [              N-1:0] entry_mem_write_keep;
  wire [              N-1:0] entry_io_rd;
  wire [              N-1:0] entry_io_wr;
  wire [              N-1:0] entry_drain;
  wire [     N*`BZ_OP_W-1:0] entry_op;
  wire [N*`BZ_IO_SLOT_W-1:0] entry_slot;
  wire [   N*`BZ_KIND_W-1:0] entry_kind;
  wire [        N*SET_W-1:0] entry_set;
  wire [  N*`BZ_GRANT_W-1:0] entry_grant;
  wire [              N-1:0] entry_db_valid;
  wire [              N-1:0] entry_way_valid;
  wire [              N-1:0] entry_fwd;
  wire [              N-1:0] entry_rd_buffer;
  wire [              N-1:0] entry_rd_err;
  wire [              N-1:0] entry_rsp_send_data;
  wire [              N-1:0] entry_rsp_err;
  wire [              N-1:0] entry_rsp_rcred;
  wire [              N-1:0] entry_rsp_need;
  wire [              N-1:0] entry_rsp_sync;
  wire [              N-1:0] entry_take_db_line_sent;
  wire [              N-1:0] entry_speculative_release;
  wire [              N-1:0] entry_rb_done;
  wire [              N-1:0] entry_free_credit;
  wire [              N-1:0] entry_lookup_remove;
  wire [              N-1:0] entry_wb_owed;
  wire [              N-1:0] entry_waiter;
  wire [            N*2-1:0] entry_wait_cause;
  wire [        N*IDX_W-1:0] entry_wait_position;
  // per-entry block and count outputs are replaced by the group vectors below
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              N-1:0] entry_rsp_final;
  wire [              N-1:0] entry_block_way;
  wire [              N-1:0] entry_block_recall;
  wire [              N-1:0] entry_count_way;
  /* verilator lint_on UNUSEDSIGNAL */

  // port grants
  wire [              N-1:0] granted_lookup;
  wire [              N-1:0] granted_take_db_line;
  wire [              N-1:0] granted_job;
  wire [              N-1:0] granted_rd;
  wire [              N-1:0] granted_rsp;
  wire [              N-1:0] granted_send_data;
  wire [              N-1:0] granted_mem_write;
  wire [              N-1:0] granted_book;
  wire [              N-1:0] granted_atomic_send;
  wire [              N-1:0] granted_atomic_exec;
  wire [              N-1:0] granted_atomic_result;
  wire [              N-1:0] granted_lookup_raw;
  wire [              N-1:0] granted_take_db_line_raw;
  wire [          IDX_W-1:0] chosen_lookup;
  wire [          IDX_W-1:0] chosen_take_db_line;
  wire                       any_lookup;
  wire                       any_take_db_line;
  wire                       any_job;
  wire                       any_rd;

  function automatic [`BZ_LA_W-1:0] la_of;
    input [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    input [`BZ_SLICE_W-1:0] slice;
    reg     [`BZ_SLICE_W-1:0] low;
    integer                   g;
    begin
      low = slice;
      for (g = 0; g < `BZ_SLICE_ADDR_W / `BZ_SLICE_W; g = g + 1) begin
        low = low ^ slice_addr[g*`BZ_SLICE_W+:`BZ_SLICE_W];
      end
      la_of = {slice_addr, low};
    end
  endfunction

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [IDX_W-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  function automatic [IDX_W-1:0] first_of;
    input [N-1:0] vector;
    integer k;
    begin
      first_of = {IDX_W{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (vector[k]) first_of = k[IDX_W-1:0];
      end
    end
  endfunction

  function [N-1:0] first_hot;
    input [N-1:0] vector;
    integer k;
    begin
      first_hot = {N{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (vector[k]) first_hot = {{(N - 1) {1'b0}}, 1'b1} << k;
      end
    end
  endfunction

  // allocation, the free tracker is chosen a cycle ahead
  reg  [IDX_W-1:0] alloc_idx_reg;
  reg  [    N-1:0] alloc_select_reg;
  reg              alloc_ok_reg;
  wire             dispatch_lookable;
  wire             dispatch_fire = dispatch_valid && alloc_ok_reg;
  wire [    N-1:0] alloc_vector = alloc_select_reg & {N{dispatch_fire}};
  wire [    N-1:0] idle_vector = ~entry_vld & ~alloc_vector;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ok_reg <= 1'b0;
    end else begin
      alloc_ok_reg <= |idle_vector;
    end
  end

  always @(posedge clk) begin
    alloc_idx_reg <= first_of(idle_vector);
    alloc_select_reg <= first_hot(idle_vector);
  end

  bz_trk_lookable u_lookable (
      .payload(dispatch_payload),
      .ok     (dispatch_lookable)
  );

  wire [`BZ_OP_W-1:0] dispatch_op = dispatch_payload[`BZ_PL_OP];
  wire [`BZ_AGENT_W-1:0] dispatch_src = dispatch_payload[`BZ_PL_SRC];
  wire [`BZ_TXN_W-1:0] dispatch_txn = dispatch_payload[`BZ_PL_TXN];

  assign dispatch_ready = alloc_ok_reg;

  // line addresses and request fields, one register-file copy per reading port
  wire line_wr = dispatch_fire;
  wire [LA_W-1:0] line_wr_la = la_of(dispatch_slice_addr, slice_id);

  // lookup port: a pending lookup from the output register goes first, otherwise the dispatch
  // head looks up straight from the request buffer for the tracker it is given
  reg lookup_valid_reg;
  reg [`BZ_HID_W-1:0] lookup_hid_reg;
  reg [`BZ_SFOP_W-1:0] lookup_op_reg;
  reg [`BZ_OP_W-1:0] lookup_req_op_reg;
  reg [`BZ_KIND_W-1:0] lookup_kind_reg;
  reg lookup_waiter_reg;
  wire [`BZ_SLICE_ADDR_W-1:0] lookup_line;
  wire [`BZ_AGENT_W-1:0] lookup_src;
  wire [`BZ_AGENT_W-1:0] lookup_owner;
  wire dispatch_lookup_shown = !lookup_valid_reg && dispatch_fire && dispatch_lookable;
  wire dispatch_lookup_stay = dispatch_lookup_shown && !lookup_ready;
  wire lookup_load = any_lookup && lookup_ready;

  assign lookup_valid = lookup_valid_reg || dispatch_lookup_shown;
  assign lookup_hid = lookup_valid_reg ? lookup_hid_reg : hid_of(alloc_idx_reg);
  assign lookup_op = lookup_valid_reg ? lookup_op_reg : `BZ_SFOP_LOOKUP;
  assign lookup_slice_addr = lookup_valid_reg ? lookup_line : dispatch_slice_addr;
  assign lookup_req_op = lookup_valid_reg ? lookup_req_op_reg : dispatch_op;
  assign lookup_agent  = !lookup_valid_reg ? dispatch_src :
                     (lookup_op_reg == `BZ_SFOP_REMOVE) ? lookup_owner : lookup_src;
  assign lookup_kind = lookup_valid_reg ? lookup_kind_reg : dispatch_payload[`BZ_PL_KIND];
  assign lookup_waiter = lookup_valid_reg && lookup_waiter_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
    end else if (lookup_load || dispatch_lookup_stay) begin
      lookup_valid_reg <= 1'b1;
    end else if (lookup_ready) begin
      lookup_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dispatch_lookup_stay) begin
      lookup_hid_reg    <= hid_of(alloc_idx_reg);
      lookup_op_reg     <= `BZ_SFOP_LOOKUP;
      lookup_req_op_reg <= dispatch_op;
      lookup_kind_reg   <= dispatch_payload[`BZ_PL_KIND];
      lookup_waiter_reg <= 1'b0;
    end else if (lookup_load) begin
      lookup_hid_reg <= hid_of(chosen_lookup);
      lookup_op_reg <= entry_lookup_remove[chosen_lookup] ? `BZ_SFOP_REMOVE : `BZ_SFOP_LOOKUP;
      lookup_req_op_reg <= entry_op[chosen_lookup*`BZ_OP_W+:`BZ_OP_W];
      lookup_kind_reg <= entry_kind[chosen_lookup*`BZ_KIND_W+:`BZ_KIND_W];
      lookup_waiter_reg <= entry_waiter[chosen_lookup];
    end
  end

  bz_trk_line_rd #(
      .LINE_W(`BZ_AGENT_W + `BZ_SLICE_ADDR_W)
  ) u_line_lookup (
      .clk      (clk),
      .wr_en    (line_wr),
      .wr_idx   (alloc_idx_reg),
      .wr_line  ({dispatch_src, dispatch_slice_addr}),
      .rd_en    (lookup_load),
      .rd_idx   (chosen_lookup),
      .load_en  (dispatch_lookup_stay),
      .load_line({dispatch_src, dispatch_slice_addr}),
      .line     ({lookup_src, lookup_line})
  );

  assign granted_lookup = granted_lookup_raw & {N{lookup_load}};

  // state of the waiter groups one cycle ahead: only the tracker in f3 changes its cause
  wire [N-1:0] member_way;
  wire [N-1:0] member_recall;
  wire [  1:0] f3_next_wait_cause;

  genvar t;
  genvar g;
  generate
    for (t = 0; t < N; t = t + 1) begin : g_member
      assign member_way[t] = entry_vld[t] && (entry_wait_cause[t*2+:2] == WAIT_CAUSE_WAY);
      assign member_recall[t] = entry_vld[t] && (entry_wait_cause[t*2+:2] == WAIT_CAUSE_RECALL_ANY);
    end
  endgenerate

  // f1 blocks for younger accesses, decided in every cycle for the access that may read the bank:
  // the lookup held in the filter, otherwise the one offered
  wire [IDX_W-1:0] f3_idx = f3_hid[IDX_W-1:0];
  wire f3_tracker = f3_valid && !f3_hid[`BZ_HID_W-1];
  reg [N-1:0] f3_select_reg;
  reg [SET_W-1:0] f3_entry_set_reg;
  reg [N-1:0] lookup_self_reg;
  reg [N-1:0] held_self_reg;
  reg [SET_W-1:0] held_set_reg;
  wire [N-1:0] offer_self = lookup_valid_reg ? lookup_self_reg : alloc_select_reg;
  wire [N-1:0] candidate_self = lookup_held ? held_self_reg : offer_self;
  wire [SET_W-1:0] offer_set = lookup_valid_reg ? lookup_line[SET_W-1:0] : dispatch_slice_addr[SET_W-1:0];
  wire [SET_W-1:0] candidate_set = lookup_held ? held_set_reg : offer_set;
  wire [GROUPS*SET_W-1:0] lookup_set_group;
  wire [GROUPS*SET_W-1:0] held_set_group;
  wire [GROUPS*SET_W-1:0] offer_set_group;
  wire [N-1:0] candidate_set_hit;
  reg f1_way_block_reg;
  reg f1_recall_block_reg;

  // the lookup register's tracker as a one-hot select, and the set of the lookup held in the filter
  always @(posedge clk) begin
    if (dispatch_lookup_stay) begin
      lookup_self_reg <= alloc_select_reg;
    end else if (lookup_load) begin
      lookup_self_reg <= granted_lookup_raw;
    end
    if (!lookup_held) begin
      held_self_reg <= offer_self;
      held_set_reg  <= offer_set;
    end
  end

  // each group compares its own entries with its own copies of these sets
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_candidate
      wire [SET_W-1:0] lookup_set_next = dispatch_lookup_stay ? dispatch_set_group[g*SET_W+:SET_W] : entry_set[chosen_lookup*SET_W+:SET_W];
      wire [SET_W-1:0] group_set;

      bz_copy_reg #(
          .WIDTH(SET_W)
      ) u_lookup_set (
          .clk(clk),
          .en (dispatch_lookup_stay || lookup_load),
          .d  (lookup_set_next),
          .q  (lookup_set_group[g*SET_W+:SET_W])
      );

      assign offer_set_group[g*SET_W+:SET_W] = lookup_valid_reg ? lookup_set_group[g*SET_W+:SET_W] :
                                                            dispatch_set_group[g*SET_W+:SET_W];

      bz_copy_reg #(
          .WIDTH(SET_W)
      ) u_held_set (
          .clk(clk),
          .en (!lookup_held),
          .d  (offer_set_group[g*SET_W+:SET_W]),
          .q  (held_set_group[g*SET_W+:SET_W])
      );

      assign group_set = lookup_held ? held_set_group[g*SET_W+:SET_W] : offer_set_group[g*SET_W+:SET_W];

      for (t = g * GROUP_SIZE; t < (g + 1) * GROUP_SIZE; t = t + 1) begin : g_hit
        assign candidate_set_hit[t] = entry_set[t*SET_W+:SET_W] == group_set;
      end
    end
  endgenerate

  wire f3_joins_way = f3_tracker && (f3_next_wait_cause == WAIT_CAUSE_WAY);
  wire f3_joins_recall = f3_tracker && (f3_next_wait_cause == WAIT_CAUSE_RECALL_ANY);

  always @(posedge clk) begin
    f1_way_block_reg <= |(member_way & candidate_set_hit & ~candidate_self & ~f3_select_reg) ||
                        (f3_joins_way && (f3_entry_set_reg == candidate_set));
    f1_recall_block_reg <= |(member_recall & ~candidate_self & ~f3_select_reg) || f3_joins_recall;
  end

  assign f1_way_block = f1_way_block_reg;
  assign f1_recall_block = f1_recall_block_reg;

  // f2: the entry whose result arrives next cycle is read out, and its group counts taken
  wire [IDX_W-1:0] f2_idx = f2_hid[IDX_W-1:0];
  wire f2_tracker = f2_valid && !f2_hid[`BZ_HID_W-1];
  wire [N-1:0] f2_self = {{(N - 1) {1'b0}}, f2_tracker} << f2_idx;

  // the f3 entry select is registered from f2 so that no entry decodes f3_hid
  always @(posedge clk) begin
    if (!rst_n) begin
      f3_select_reg <= {N{1'b0}};
    end else begin
      f3_select_reg <= f2_self;
    end
  end
  wire [N-1:0] f2_set_hit;
  wire [IDX_W-1:0] f2_count_way;
  wire [IDX_W-1:0] f2_count_recall;

  generate
    for (t = 0; t < N; t = t + 1) begin : g_f2_set
      assign f2_set_hit[t] = entry_set[t*SET_W+:SET_W] == f2_set;
    end
  endgenerate

  bz_trk_popcount #(
      .N(N),
      .W(IDX_W)
  ) u_count_way (
      .bits (member_way & f2_set_hit & ~f2_self & ~f3_select_reg),
      .count(f2_count_way)
  );

  bz_trk_popcount #(
      .N(N),
      .W(IDX_W)
  ) u_count_recall (
      .bits (member_recall & ~f2_self & ~f3_select_reg),
      .count(f2_count_recall)
  );

  wire f2_speculative;
  wire [N-1:0] speculative_vector = {{(N - 1) {1'b0}}, f2_speculative} << f2_idx;
  reg [`BZ_OP_W-1:0] f3_entry_op_reg;
  reg [1:0] f3_entry_wait_cause_reg;
  reg [IDX_W-1:0] f3_entry_wait_position_reg;
  reg f3_entry_lookup_remove_reg;
  reg [`BZ_KIND_W-1:0] f3_entry_kind_reg;
  reg [IDX_W-1:0] f3_entry_count_way_reg;
  reg [IDX_W-1:0] f3_entry_count_recall_reg;
  reg f3_entry_line_busy_reg;
  wire [IDX_W-1:0] f2_wait_position = entry_wait_position[f2_idx*IDX_W+:IDX_W];
  wire [1:0] f2_wait_cause = entry_wait_cause[f2_idx*2+:2];
  wire [SET_W-1:0] f2_entry_set = entry_set[f2_idx*SET_W+:SET_W];
  wire leave_valid;
  wire [1:0] leave_cause;
  wire [IDX_W-1:0] leave_position;
  wire f2_leave_hit = leave_valid && ((f2_wait_cause == WAIT_CAUSE_WAY) || (f2_wait_cause == WAIT_CAUSE_RECALL_ANY)) && (f2_wait_cause == leave_cause) &&
                   ((f2_wait_cause == WAIT_CAUSE_RECALL_ANY) || (f2_entry_set == f3_entry_set_reg));

  // f2 read-out, loaded into the shared f3 registers and into one copy per group
  wire [`BZ_OP_W-1:0] f3_entry_op_next = entry_op[f2_idx*`BZ_OP_W+:`BZ_OP_W];
  wire [IDX_W-1:0] f3_entry_wait_position_next = (f2_leave_hit && (f2_wait_position > leave_position)) ? f2_wait_position - 1'b1 :
                                                                                          f2_wait_position;
  wire f3_entry_lookup_remove_next = entry_lookup_remove[f2_idx];
  wire [`BZ_KIND_W-1:0] f3_entry_kind_next = entry_kind[f2_idx*`BZ_KIND_W+:`BZ_KIND_W];
  wire [IDX_W-1:0] f3_entry_count_way_next = f2_count_way + {{(IDX_W - 1) {1'b0}}, f3_joins_way && (f3_entry_set_reg == f2_set)};
  wire [IDX_W-1:0] f3_entry_count_recall_next = f2_count_recall + {{(IDX_W - 1) {1'b0}}, f3_joins_recall};
  wire f3_entry_line_busy_next = entry_db_valid[f2_idx] || entry_take_db_line_sent[f2_idx] || f2_speculative;

  always @(posedge clk) begin
    f3_entry_op_reg <= f3_entry_op_next;
    f3_entry_set_reg <= f2_entry_set;
    f3_entry_wait_cause_reg <= f2_wait_cause;
    f3_entry_wait_position_reg <= f3_entry_wait_position_next;
    f3_entry_lookup_remove_reg <= f3_entry_lookup_remove_next;
    f3_entry_kind_reg <= f3_entry_kind_next;
    f3_entry_count_way_reg <= f3_entry_count_way_next;
    f3_entry_count_recall_reg <= f3_entry_count_recall_next;
    f3_entry_line_busy_reg <= f3_entry_line_busy_next;
  end

  // the f3 read-out of the line and requester is used only in the f3 cycle, so it needs no hold
  wire [LA_W-1:0] f3_line;
  wire [`BZ_AGENT_W-1:0] f3_src;
  wire [`BZ_TXN_W-1:0] f3_txn;

  bz_ram_1r1w #(
      .WIDTH (`BZ_AGENT_W + `BZ_TXN_W + LA_W),
      .DEPTH (N),
      .ADDR_W(IDX_W)
  ) u_line_f3 (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_addr(alloc_idx_reg),
      .wr_data({dispatch_src, dispatch_txn, line_wr_la}),
      .rd_en  (f2_tracker),
      .rd_addr(f2_idx),
      .rd_data({f3_src, f3_txn, f3_line})
  );

  // the top sharer bit is spare in both forms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BZ_SHARERS_W-1:0]      f3_sharers = (f3_state == `BZ_ST_COARSE) ? {{(`BZ_SHARERS_W - `BZ_GROUPS) {1'b0}}, f3_vector} :
                                     {{(`BZ_SHARERS_W - 2 * `BZ_AGENT_W - 1) {1'b0}}, f3_pointer1_valid, f3_pointer1, f3_owner};
  /* verilator lint_on UNUSEDSIGNAL */

  // Record of surrendered write-back buffers. A wbb = 1 answer to a tracker snoop reads the
  // tracker's line here, one to a recall snoop takes the recall entry's line, and either is noted
  // in the next cycle. The two never meet, because one response a cycle enters the collector.
  wire evt_surrender = evt_valid && !evt_ack && evt_wbb;
  wire [`BZ_SLICE_ADDR_W-1:0] trk_note_line;
  reg trk_note_valid_reg;
  reg [`BZ_AGENT_W-1:0] trk_note_agent_reg;
  reg recall_note_valid_reg;
  reg [`BZ_AGENT_W-1:0] recall_note_agent_reg;
  reg [`BZ_SLICE_ADDR_W-1:0] recall_note_line_reg;

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLICE_ADDR_W),
      .DEPTH (N),
      .ADDR_W(IDX_W)
  ) u_line_surrender (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_addr(alloc_idx_reg),
      .wr_data(dispatch_slice_addr),
      .rd_en  (evt_surrender),
      .rd_addr(evt_trk),
      .rd_data(trk_note_line)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_note_valid_reg    <= 1'b0;
      recall_note_valid_reg <= 1'b0;
    end else begin
      trk_note_valid_reg    <= evt_surrender;
      recall_note_valid_reg <= recall_rsp_valid && recall_rsp_flit[`BZ_RSP_WBB];
    end
  end

  always @(posedge clk) begin
    trk_note_agent_reg    <= evt_node;
    recall_note_agent_reg <= recall_rsp_flit[`BZ_RSP_NODE];
    recall_note_line_reg  <= recall_slice_addr[recall_rsp_idx*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W];
  end

  wire note_valid = trk_note_valid_reg || recall_note_valid_reg;
  wire [`BZ_AGENT_W-1:0] note_agent = trk_note_valid_reg ? trk_note_agent_reg : recall_note_agent_reg;
  wire [`BZ_SLICE_ADDR_W-1:0] note_slice_addr = trk_note_valid_reg ? trk_note_line : recall_note_line_reg;

  // own requests are compared and cleared, WriteBacks are also answered from the record
  wire lookup_take = lookup_valid && lookup_ready;
  wire lookup_own = (lookup_op == `BZ_SFOP_LOOKUP) && (lookup_kind == `BZ_KIND_AGENT);
  wire lookup_writeback = lookup_req_op == `BZ_OP_WRITEBACK;
  wire f2_surrendered;
  wire f3_done = f3_tracker && (f3_status == `BZ_SFST_OK);

  bz_trk_surrender u_surrender (
      .clk              (clk),
      .rst_n            (rst_n),
      .note_valid       (note_valid),
      .note_agent       (note_agent),
      .note_slice_addr  (note_slice_addr),
      .lookup_take      (lookup_take),
      .lookup_agent     (lookup_agent),
      .lookup_slice_addr(lookup_slice_addr),
      .lookup_own       (lookup_own),
      .lookup_writeback (lookup_writeback),
      .f1_valid         (f1_valid),
      .f2_surrendered   (f2_surrendered),
      .f3_done          (f3_done)
  );

  // a recorded WriteBack completes with Comp whatever the filter found, in the shared copy here
  // and in each group's copy
  reg f3_surrendered_reg;

  always @(posedge clk) begin
    f3_surrendered_reg <= f2_surrendered;
  end

  wire [`BZ_ACT_W-1:0] f3_action_used = f3_surrendered_reg ? `BZ_ACT_COMP : f3_action;

  // any tracker finishing in a set wakes that set, because a younger access counted as a way
  // claim may finish without ever holding a way
  wire finish_valid;
  wire [SET_W-1:0] finish_set;
  wire release_now = finish_valid;
  wire [SET_W-1:0] release_now_set = finish_set;
  reg [HISTORY-1:0] history_release_reg;
  reg [HISTORY*SET_W-1:0] history_release_set_reg;
  reg [HISTORY-1:0] history_recall_reg;
  reg [HISTORY*`BZ_RECALL_BITS-1:0] history_recall_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_release_reg <= {HISTORY{1'b0}};
      history_recall_reg  <= {HISTORY{1'b0}};
    end else begin
      history_release_reg <= {history_release_reg[HISTORY-2:0], release_now};
      history_recall_reg  <= {history_recall_reg[HISTORY-2:0], recall_done_valid};
    end
  end

  always @(posedge clk) begin
    history_release_set_reg <= {history_release_set_reg[(HISTORY-1)*SET_W-1:0], release_now_set};
    history_recall_idx_reg <= {
      history_recall_idx_reg[(HISTORY-1)*`BZ_RECALL_BITS-1:0], recall_done_idx
    };
  end

  // f3 result for the ports, from the shared copies of the decision and the read-out
  wire take_db_line_slot;
  wire job_slot;
  wire rd_slot;
  reg take_db_line_valid_reg;
  reg [IDX_W-1:0] take_db_line_idx_reg;
  wire take_db_line_take = take_db_line_valid_reg && take_db_line_ready;
  wire line_now = f3_tracker && take_db_line_take && (take_db_line_idx_reg == f3_idx);
  wire f3_lookup;
  wire f3_fire_take_db_line;
  wire f3_fire_rd;
  wire f3_fire_job;
  wire issue_fwd;
  wire issue_job;
  wire issue_rd_buffer;
  wire issue_fixed;
  wire [`BZ_SNPOP_W-1:0] issue_snp_op;
  wire issue_exclude;
  wire issue_io_wr;

  // the per-entry terms come from the group copies
  /* verilator lint_off PINCONNECTEMPTY */
  bz_trk_result #(
      .IDX_W  (IDX_W),
      .SET_W  (SET_W),
      .HISTORY(HISTORY)
  ) u_result (
      .f3_tracker            (f3_tracker),
      .f3_status             (f3_status),
      .f3_recall_idx         (f3_recall_idx),
      .f3_action             (f3_action_used),
      .f3_snp_count          (f3_snp_count),
      .f3_entry_op           (f3_entry_op_reg),
      .f3_entry_kind         (f3_entry_kind_reg),
      .f3_entry_set          (f3_entry_set_reg),
      .f3_entry_wait_cause   (f3_entry_wait_cause_reg),
      .f3_entry_wait_position(f3_entry_wait_position_reg),
      .f3_entry_count_way    (f3_entry_count_way_reg),
      .f3_entry_count_recall (f3_entry_count_recall_reg),
      .f3_entry_lookup_remove(f3_entry_lookup_remove_reg),
      .f3_entry_line_busy    (f3_entry_line_busy_reg),
      .release_now           (release_now),
      .release_now_set       (release_now_set),
      .recall_done_valid     (recall_done_valid),
      .recall_done_idx       (recall_done_idx),
      .history_release       (history_release_reg),
      .history_release_set   (history_release_set_reg),
      .history_recall        (history_recall_reg),
      .history_recall_idx    (history_recall_idx_reg),
      .take_db_line_slot     (take_db_line_slot),
      .any_take_db_line      (any_take_db_line),
      .line_now              (line_now),
      .rd_slot               (rd_slot),
      .any_rd                (any_rd),
      .job_slot              (job_slot),
      .any_job               (any_job),
      .f3_ok                 (),
      .f3_is_wait            (),
      .f3_cause              (),
      .f3_lookup             (f3_lookup),
      .f3_next_wait_cause    (f3_next_wait_cause),
      .leave_valid           (leave_valid),
      .leave_cause           (leave_cause),
      .leave_position        (leave_position),
      .join_position         (),
      .f3_wake               (),
      .f3_fire_take_db_line  (f3_fire_take_db_line),
      .f3_fire_rd            (f3_fire_rd),
      .f3_fire_job           (f3_fire_job),
      .issue_fwd             (issue_fwd),
      .issue_take_db_line    (),
      .issue_job             (issue_job),
      .issue_rd              (),
      .issue_rd_buffer       (issue_rd_buffer),
      .issue_ack             (),
      .issue_rsp             (),
      .issue_rsp_send_data   (),
      .issue_rsp_final       (),
      .issue_rsp_err         (),
      .issue_dat             (),
      .issue_fixed           (issue_fixed),
      .issue_snp_op          (issue_snp_op),
      .issue_exclude         (issue_exclude),
      .issue_send_data       (),
      .issue_io_wr           (issue_io_wr),
      .issue_copy            (),
      .issue_atomic          (),
      .issue_acks            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a remove lookup names the owner that the filter returned at f3
  bz_trk_line_rd #(
      .LINE_W(`BZ_AGENT_W)
  ) u_owner_lookup (
      .clk      (clk),
      .wr_en    (f3_lookup),
      .wr_idx   (f3_idx),
      .wr_line  (f3_owner),
      .rd_en    (lookup_load),
      .rd_idx   (chosen_lookup),
      .load_en  (1'b0),
      .load_line({`BZ_AGENT_W{1'b0}}),
      .line     (lookup_owner)
  );

  // while few trackers are busy, a read that may be forwarded reserves its data-buffer line at
  // f2, so a forward with data home leaves straight from f3
  wire [IDX_W-1:0] busy_count;
  reg light_reg;
  wire [`BZ_OP_W-1:0] f2_op = entry_op[f2_idx*`BZ_OP_W+:`BZ_OP_W];

  bz_trk_popcount #(
      .N(N),
      .W(IDX_W)
  ) u_count_busy (
      .bits (entry_vld),
      .count(busy_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      light_reg <= 1'b0;
    end else begin
      light_reg <= busy_count < (N / 4);
    end
  end

  assign f2_speculative = f2_tracker && light_reg && !entry_lookup_remove[f2_idx] && !entry_db_valid[f2_idx] && !entry_take_db_line_sent[f2_idx] &&
                   ((f2_op == `BZ_OP_RD_SHARED) || (f2_op == `BZ_OP_RD_ONCE)) &&
                   take_db_line_slot && !any_take_db_line && !f3_fire_take_db_line;

  // per-tracker event selects
  wire [N-1:0] take_db_line_done_vector = {{(N - 1) {1'b0}}, take_db_line_take} << take_db_line_idx_reg;
  wire [N-1:0] evt_vector = {{(N - 1) {1'b0}}, evt_valid} << evt_trk;
  wire         dat_mine = dat_evt_valid && !dat_evt_hid[`BZ_HID_W-1] &&
                          ((dat_evt_op == `BZ_DAT_SNP_DATA) || (dat_evt_op == `BZ_DAT_WB_DATA));
  wire [N-1:0] dat_vector = {{(N - 1) {1'b0}}, dat_mine} << dat_evt_hid[IDX_W-1:0];
  wire [N-1:0] rd_done_vector = {{(N - 1) {1'b0}}, rd_done_valid && !rd_done_hid[`BZ_HID_W-1]} <<
                             rd_done_hid[IDX_W-1:0];
  // a write that keeps its line is accepted at wr_read, every other write at wr_acc
  wire [N-1:0] wr_accept_vector = ({{(N - 1) {1'b0}}, wr_accept_valid && !wr_accept_hid[`BZ_HID_W-1]} <<
                             wr_accept_hid[IDX_W-1:0]) |
                            ({{(N - 1) {1'b0}}, wr_read_valid && !wr_read_hid[`BZ_HID_W-1]} <<
                             wr_read_hid[IDX_W-1:0]);
  wire [N-1:0] atomic_exec_done_vector = {{(N - 1) {1'b0}}, atomic_exec_done_valid && !atomic_exec_done_hid[`BZ_HID_W-1]} <<
                              atomic_exec_done_hid[IDX_W-1:0];
  wire [N-1:0] atomic_send_done_vector;
  wire [N-1:0] atomic_send_operand_vector;

  // tracker groups: the f3 result, its read-out and the dispatch head each come from the group's
  // own copies, decoded once per group
  localparam F3_ENTRY_W = `BZ_OP_W + `BZ_KIND_W + SET_W + 2 + 3 * IDX_W + 2;
  wire [GROUPS*F3_ENTRY_W-1:0] f3_entry_group;
  wire [GROUPS-1:0] f3_surrendered_group;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [`BZ_SFST_W-1:0] group_status = f3_status_group[g*`BZ_SFST_W+:`BZ_SFST_W];
      wire [`BZ_RECALL_BITS-1:0] group_recall_idx = f3_recall_idx_group[g*`BZ_RECALL_BITS+:`BZ_RECALL_BITS];
      wire [`BZ_ACT_W-1:0] group_act = f3_surrendered_group[g] ? `BZ_ACT_COMP : f3_action_group[g*`BZ_ACT_W+:`BZ_ACT_W];
      wire [`BZ_GRANT_W-1:0] group_grant = f3_grant_group[g*`BZ_GRANT_W+:`BZ_GRANT_W];
      wire [`BZ_SNPCNT_W-1:0] group_snp_count = f3_snp_count_group[g*`BZ_SNPCNT_W+:`BZ_SNPCNT_W];
      wire group_alloc = f3_alloc_group[g];
      wire [`BZ_OP_W-1:0] group_op;
      wire [`BZ_KIND_W-1:0] group_kind;
      wire [SET_W-1:0] group_set;
      wire [1:0] group_wait_cause;
      wire [IDX_W-1:0] group_wait_position;
      wire [IDX_W-1:0] group_count_way;
      wire [IDX_W-1:0] group_count_recall;
      wire group_lookup_remove;
      wire group_line_busy;

      bz_copy_reg #(
          .WIDTH(F3_ENTRY_W)
      ) u_f3_entry (
          .clk(clk),
          .en(1'b1),
          .d({
            f3_entry_op_next,
            f3_entry_kind_next,
            f2_entry_set,
            f2_wait_cause,
            f3_entry_wait_position_next,
            f3_entry_count_way_next,
            f3_entry_count_recall_next,
            f3_entry_lookup_remove_next,
            f3_entry_line_busy_next
          }),
          .q(f3_entry_group[g*F3_ENTRY_W+:F3_ENTRY_W])
      );

      bz_copy_reg #(
          .WIDTH(1)
      ) u_f3_surrendered (
          .clk(clk),
          .en (1'b1),
          .d  (f2_surrendered),
          .q  (f3_surrendered_group[g])
      );

      assign {
        group_op,
        group_kind,
        group_set,
        group_wait_cause,
        group_wait_position,
        group_count_way,
        group_count_recall,
        group_lookup_remove,
        group_line_busy
      } = f3_entry_group[g*F3_ENTRY_W+:F3_ENTRY_W];

      wire                    group_ok;
      wire                    group_is_wait;
      wire [             1:0] group_cause;
      wire                    group_leave_valid;
      wire [             1:0] group_leave_cause;
      wire [       IDX_W-1:0] group_leave_position;
      wire [       IDX_W-1:0] group_join_position;
      wire                    group_wake;
      wire                    group_fire_take_db_line;
      wire                    group_fire_rd;
      wire                    group_fire_job;
      wire                    group_issue_fwd;
      wire                    group_issue_take_db_line;
      wire                    group_issue_job;
      wire                    group_issue_rd;
      wire                    group_issue_rd_buffer;
      wire                    group_issue_ack;
      wire                    group_issue_rsp;
      wire                    group_issue_rsp_send_data;
      wire                    group_issue_rsp_final;
      wire                    group_issue_rsp_err;
      wire                    group_issue_dat;
      wire                    group_issue_fixed;
      wire                    group_issue_send_data;
      wire                    group_issue_io_wr;
      wire                    group_issue_copy;
      wire                    group_issue_atomic;
      wire [`BZ_SNPCNT_W-1:0] group_issue_acks;

      // the port terms come from the shared copy
      /* verilator lint_off PINCONNECTEMPTY */
      bz_trk_result #(
          .IDX_W  (IDX_W),
          .SET_W  (SET_W),
          .HISTORY(HISTORY)
      ) u_result (
          .f3_tracker            (f3_tracker),
          .f3_status             (group_status),
          .f3_recall_idx         (group_recall_idx),
          .f3_action             (group_act),
          .f3_snp_count          (group_snp_count),
          .f3_entry_op           (group_op),
          .f3_entry_kind         (group_kind),
          .f3_entry_set          (group_set),
          .f3_entry_wait_cause   (group_wait_cause),
          .f3_entry_wait_position(group_wait_position),
          .f3_entry_count_way    (group_count_way),
          .f3_entry_count_recall (group_count_recall),
          .f3_entry_lookup_remove(group_lookup_remove),
          .f3_entry_line_busy    (group_line_busy),
          .release_now           (release_now),
          .release_now_set       (release_now_set),
          .recall_done_valid     (recall_done_valid),
          .recall_done_idx       (recall_done_idx),
          .history_release       (history_release_reg),
          .history_release_set   (history_release_set_reg),
          .history_recall        (history_recall_reg),
          .history_recall_idx    (history_recall_idx_reg),
          .take_db_line_slot     (take_db_line_slot),
          .any_take_db_line      (any_take_db_line),
          .line_now              (line_now),
          .rd_slot               (rd_slot),
          .any_rd                (any_rd),
          .job_slot              (job_slot),
          .any_job               (any_job),
          .f3_ok                 (group_ok),
          .f3_is_wait            (group_is_wait),
          .f3_cause              (group_cause),
          .f3_lookup             (),
          .f3_next_wait_cause    (),
          .leave_valid           (group_leave_valid),
          .leave_cause           (group_leave_cause),
          .leave_position        (group_leave_position),
          .join_position         (group_join_position),
          .f3_wake               (group_wake),
          .f3_fire_take_db_line  (group_fire_take_db_line),
          .f3_fire_rd            (group_fire_rd),
          .f3_fire_job           (group_fire_job),
          .issue_fwd             (group_issue_fwd),
          .issue_take_db_line    (group_issue_take_db_line),
          .issue_job             (group_issue_job),
          .issue_rd              (group_issue_rd),
          .issue_rd_buffer       (group_issue_rd_buffer),
          .issue_ack             (group_issue_ack),
          .issue_rsp             (group_issue_rsp),
          .issue_rsp_send_data   (group_issue_rsp_send_data),
          .issue_rsp_final       (group_issue_rsp_final),
          .issue_rsp_err         (group_issue_rsp_err),
          .issue_dat             (group_issue_dat),
          .issue_fixed           (group_issue_fixed),
          .issue_snp_op          (),
          .issue_exclude         (),
          .issue_send_data       (group_issue_send_data),
          .issue_io_wr           (group_issue_io_wr),
          .issue_copy            (group_issue_copy),
          .issue_atomic          (group_issue_atomic),
          .issue_acks            (group_issue_acks)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // allocation terms of the group, from its copy of the dispatch head
      wire [`BZ_PL_W-1:0] group_payload = dispatch_payload_group[g*`BZ_PL_W+:`BZ_PL_W];
      wire group_lookable;

      bz_trk_lookable u_lookable (
          .payload(group_payload),
          .ok     (group_lookable)
      );

      // the entries keep only the i/o slot of the requester
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BZ_AGENT_W-1:0] group_src = group_payload[`BZ_PL_SRC];
      /* verilator lint_on UNUSEDSIGNAL */
      wire group_agent = group_payload[`BZ_PL_KIND] == `BZ_KIND_AGENT;
      wire alloc_go = !group_lookable;
      wire alloc_lookup_need = group_lookable && lookup_valid_reg;
      wire alloc_lookup_in_flight = group_lookable && !lookup_valid_reg;
      wire alloc_rsp_need = !group_lookable && group_agent;
      wire alloc_reserve = group_agent && !group_payload[`BZ_PL_SHARED];

      for (t = g * GROUP_SIZE; t < (g + 1) * GROUP_SIZE; t = t + 1) begin : g_tracker
        bz_trk_entry u_entry (
            .clk                   (clk),
            .rst_n                 (rst_n),
            .alloc                 (alloc_vector[t]),
            .alloc_go              (alloc_go),
            .alloc_lookup_need     (alloc_lookup_need),
            .alloc_lookup_in_flight(alloc_lookup_in_flight),
            .alloc_rsp_need        (alloc_rsp_need),
            .alloc_reserve         (alloc_reserve),
            .alloc_op              (group_payload[`BZ_PL_OP]),
            .alloc_slot            (group_src[`BZ_IO_SLOT_W-1:0]),
            .alloc_kind            (group_payload[`BZ_PL_KIND]),
            .alloc_set             (dispatch_set_group[g*SET_W+:SET_W]),
            .grant_lookup          (granted_lookup[t]),
            .grant_take_db_line    (granted_take_db_line[t]),
            .grant_job             (granted_job[t]),
            .grant_rd              (granted_rd[t]),
            .grant_rsp             (granted_rsp[t]),
            .grant_send_data       (granted_send_data[t]),
            .grant_mem_write       (granted_mem_write[t]),
            .grant_book            (granted_book[t]),
            .grant_speculative     (speculative_vector[t]),
            .grant_atomic_send     (granted_atomic_send[t]),
            .grant_atomic_exec     (granted_atomic_exec[t]),
            .grant_atomic_result   (granted_atomic_result[t]),
            .atomic_send_done      (atomic_send_done_vector[t]),
            .atomic_send_operand   (atomic_send_operand_vector[t]),
            .atomic_exec_done      (atomic_exec_done_vector[t]),
            .atomic_exec_changed   (atomic_exec_done_changed),
            .atomic_exec_err       (atomic_exec_done_err),
            .take_db_line_done     (take_db_line_done_vector[t]),

            .f3_select            (f3_select_reg[t]),
            .f3_ok                (f3_select_reg[t] && group_ok),
            .f3_wait              (f3_select_reg[t] && group_is_wait),
            .f3_cause             (group_cause),
            .f3_recall_idx        (group_recall_idx),
            .f3_alloc             (group_alloc),
            .f3_grant             (group_grant),
            .f3_acks              (group_issue_acks),
            .issue_fwd            (group_issue_fwd),
            .issue_take_db_line   (group_issue_take_db_line),
            .issue_job            (group_issue_job),
            .issue_rd             (group_issue_rd),
            .issue_rd_buffer      (group_issue_rd_buffer),
            .issue_ack            (group_issue_ack),
            .issue_rsp            (group_issue_rsp),
            .issue_rsp_send_data  (group_issue_rsp_send_data),
            .issue_rsp_final      (group_issue_rsp_final),
            .issue_rsp_err        (group_issue_rsp_err),
            .issue_dat            (group_issue_dat),
            .issue_fixed          (group_issue_fixed),
            .issue_send_data      (group_issue_send_data),
            .issue_io_wr          (group_issue_io_wr),
            .issue_copy           (group_issue_copy),
            .issue_atomic         (group_issue_atomic),
            .f3_fire_take_db_line (group_fire_take_db_line),
            .f3_fire_job          (group_fire_job),
            .f3_fire_rd           (group_fire_rd),
            .f3_position          (group_join_position),
            .f3_wake              (group_wake),
            .f3_tracker_set       (group_set),
            .f2_set               (f2_set),
            .leave_valid          (group_leave_valid),
            .leave_cause          (group_leave_cause),
            .leave_position       (group_leave_position),
            .release_event_valid  (release_now),
            .release_event_set    (release_now_set),
            .recall_done_valid    (recall_done_valid),
            .recall_done_idx      (recall_done_idx),
            .evt_select           (evt_vector[t]),
            .evt_ack              (evt_ack),
            .evt_fwded            (evt_fwded),
            .evt_data_home        (evt_data_home),
            .evt_wbb              (evt_wbb),
            .dat_select           (dat_vector[t]),
            .rd_done_select       (rd_done_vector[t]),
            .rd_done_err          (rd_done_err),
            .wr_accept_select     (wr_accept_vector[t]),
            .io_commit_ok         (io_commit_ok),
            .request_lookup       (request_lookup[t]),
            .request_take_db_line (request_take_db_line[t]),
            .request_job          (request_job[t]),
            .request_rd           (request_rd[t]),
            .request_rsp          (request_rsp[t]),
            .request_send_data    (request_send_data[t]),
            .request_mem_write    (request_mem_write[t]),
            .request_atomic_send  (request_atomic_send[t]),
            .request_atomic_exec  (request_atomic_exec[t]),
            .request_atomic_result(request_atomic_result[t]),
            .request_book         (request_book[t]),
            .vld                  (entry_vld[t]),
            .op                   (entry_op[t*`BZ_OP_W+:`BZ_OP_W]),
            .slot                 (entry_slot[t*`BZ_IO_SLOT_W+:`BZ_IO_SLOT_W]),
            .kind                 (entry_kind[t*`BZ_KIND_W+:`BZ_KIND_W]),
            .set                  (entry_set[t*SET_W+:SET_W]),
            .grant                (entry_grant[t*`BZ_GRANT_W+:`BZ_GRANT_W]),
            .db_valid             (entry_db_valid[t]),
            .way_valid            (entry_way_valid[t]),
            .fwd                  (entry_fwd[t]),
            .rd_buffer            (entry_rd_buffer[t]),
            .rd_err               (entry_rd_err[t]),
            .rsp_send_data        (entry_rsp_send_data[t]),
            .rsp_err              (entry_rsp_err[t]),
            .rsp_final            (entry_rsp_final[t]),
            .rsp_rcred            (entry_rsp_rcred[t]),
            .rsp_need             (entry_rsp_need[t]),
            .rsp_sync             (entry_rsp_sync[t]),
            .take_db_line_sent    (entry_take_db_line_sent[t]),
            .speculative_release  (entry_speculative_release[t]),
            .fixed                (entry_fixed[t]),
            .mem_write_keep       (entry_mem_write_keep[t]),
            .io_rd                (entry_io_rd[t]),
            .io_wr                (entry_io_wr[t]),
            .drain                (entry_drain[t]),
            .rb_done              (entry_rb_done[t]),
            .free_credit          (entry_free_credit[t]),
            .lookup_remove        (entry_lookup_remove[t]),
            .waiter               (entry_waiter[t]),
            .wait_cause           (entry_wait_cause[t*2+:2]),
            .wait_position        (entry_wait_position[t*IDX_W+:IDX_W]),
            .block_way            (entry_block_way[t]),
            .block_recall         (entry_block_recall[t]),
            .count_way            (entry_count_way[t]),
            .expect_snp           (expect_snp[t]),
            .expect_snp_last      (expect_snp_last[t]),
            .expect_ack           (expect_ack[t]),
            .wb_owed              (entry_wb_owed[t])
        );
      end
    end
  endgenerate

  // port arbiters, each ending in its output register
  bz_trk_rr #(
      .N(N),
      .W(IDX_W)
  ) u_rr_lookup (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (request_lookup),
      .advance  (lookup_load),
      .grant    (granted_lookup_raw),
      .grant_idx(chosen_lookup),
      .any      (any_lookup)
  );

  bz_trk_rr #(
      .N(N),
      .W(IDX_W)
  ) u_rr_take_db_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (request_take_db_line),
      .advance  (take_db_line_slot),
      .grant    (granted_take_db_line_raw),
      .grant_idx(chosen_take_db_line),
      .any      (any_take_db_line)
  );







  // data-buffer reservation
  reg [IDX_W-1:0] take_db_line_pick;
  wire take_db_line_load = f3_fire_take_db_line || (any_take_db_line && take_db_line_slot) || f2_speculative;

  assign take_db_line_slot = !take_db_line_valid_reg || take_db_line_ready;
  assign granted_take_db_line = granted_take_db_line_raw & {N{any_take_db_line && take_db_line_slot}};

  always @* begin
    take_db_line_pick = f3_fire_take_db_line ? f3_idx : any_take_db_line ? chosen_take_db_line : f2_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      take_db_line_valid_reg <= 1'b0;
    end else if (take_db_line_slot) begin
      take_db_line_valid_reg <= take_db_line_load;
    end
  end
  // an i/o write takes its set-aside line instead of a pool line
  localparam [`BZ_DB_W-1:0] IO_BASE = `BZ_DB_IO_BASE;
  reg take_db_line_fixed_reg;
  reg [`BZ_IO_SLOT_W-1:0] take_db_line_slot_reg;
  wire take_db_line_fixed_next = f3_fire_take_db_line ? issue_fixed : any_take_db_line ? entry_fixed[chosen_take_db_line] : 1'b0;
  wire [`BZ_IO_SLOT_W-1:0] take_db_line_slot_next = f3_fire_take_db_line ? f3_src[`BZ_IO_SLOT_W-1:0] :
                                        entry_slot[chosen_take_db_line*`BZ_IO_SLOT_W+:`BZ_IO_SLOT_W];

  always @(posedge clk) begin
    if (take_db_line_load) begin
      take_db_line_idx_reg   <= take_db_line_pick;
      take_db_line_fixed_reg <= take_db_line_fixed_next;
      take_db_line_slot_reg  <= take_db_line_slot_next;
    end
  end

  assign take_db_line_valid = take_db_line_valid_reg;
  assign take_db_line_hid = hid_of(take_db_line_idx_reg);
  assign take_db_line_fixed = take_db_line_fixed_reg;
  assign take_db_line_fixed_line = IO_BASE + {{(`BZ_DB_W - `BZ_IO_SLOT_W) {1'b0}}, take_db_line_slot_reg};

  // data-buffer line of each tracker, one register-file copy per reading port; the data buffer
  // answers a set-aside reservation with a pool line number, so the set-aside line is named here
  wire db_line_wr = take_db_line_take;
  wire [`BZ_DB_W-1:0] db_line_wr_line = take_db_line_fixed_reg ? take_db_line_fixed_line : take_db_line_line;
  // memory reads and writes
  bz_trk_mem #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_mem (
      .clk                 (clk),
      .rst_n               (rst_n),
      .request_rd          (request_rd),
      .request_mem_write   (request_mem_write),
      .entry_rd_buffer     (entry_rd_buffer),
      .entry_mem_write_keep(entry_mem_write_keep),
      .db_line_wr          (db_line_wr),
      .db_line_wr_idx      (take_db_line_idx_reg),
      .db_line_wr_line     (db_line_wr_line),
      .entry_grant         (entry_grant),
      .granted_rd          (granted_rd),
      .granted_mem_write   (granted_mem_write),
      .any_rd              (any_rd),
      .rd_slot             (rd_slot),
      .line_wr             (line_wr),
      .alloc_idx_reg       (alloc_idx_reg),
      .dispatch_slice_addr (dispatch_slice_addr),
      .dispatch_src        (dispatch_src),
      .dispatch_txn        (dispatch_txn),
      .f3_fire_rd          (f3_fire_rd),
      .f3_idx              (f3_idx),
      .issue_rd_buffer     (issue_rd_buffer),
      .take_db_line_line   (take_db_line_line),
      .f3_src              (f3_src),
      .f3_txn              (f3_txn),
      .f3_grant            (f3_grant),
      .f3_slice_addr       (f3_line[LA_W-1-:`BZ_SLICE_ADDR_W]),
      .rd_valid            (rd_valid),
      .rd_ready            (rd_ready),
      .rd_hid              (rd_hid),
      .rd_slice_addr       (rd_slice_addr),
      .rd_to_buffer        (rd_to_buffer),
      .rd_line             (rd_line),
      .rd_tgt              (rd_tgt),
      .rd_txn              (rd_txn),
      .rd_grant            (rd_grant),
      .mem_write_valid     (mem_write_valid),
      .mem_write_ready     (mem_write_ready),
      .mem_write_hid       (mem_write_hid),
      .mem_write_slice_addr(mem_write_slice_addr),
      .mem_write_line      (mem_write_line),
      .mem_write_release   (mem_write_release)
  );


  // snoop jobs
  bz_trk_job #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .request_job      (request_job),
      .entry_fwd        (entry_fwd),
      .granted_job      (granted_job),
      .any_job          (any_job),
      .job_slot         (job_slot),
      .line_wr          (line_wr),
      .alloc_idx_reg    (alloc_idx_reg),
      .line_wr_la       (line_wr_la),
      .dispatch_src     (dispatch_src),
      .dispatch_txn     (dispatch_txn),
      .f3_lookup        (f3_lookup),
      .f3_fire_job      (f3_fire_job),
      .f3_idx           (f3_idx),
      .f3_line          (f3_line),
      .issue_job        (issue_job),
      .issue_fwd        (issue_fwd),
      .issue_snp_op     (issue_snp_op),
      .issue_exclude    (issue_exclude),
      .f3_state         (f3_state),
      .f3_sharers       (f3_sharers[`BZ_SHARERS_W-2:0]),
      .f3_src           (f3_src),
      .f3_txn           (f3_txn),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_hid          (job_hid),
      .job_la           (job_la),
      .job_op           (job_op),
      .job_coarse       (job_coarse),
      .job_ptr0         (job_ptr0),
      .job_ptr0_valid   (job_ptr0_valid),
      .job_ptr1         (job_ptr1),
      .job_ptr1_valid   (job_ptr1_valid),
      .job_vector       (job_vector),
      .job_exclude      (job_exclude),
      .job_exclude_valid(job_exclude_valid),
      .job_fwd_tgt      (job_fwd_tgt),
      .job_fwd_txn      (job_fwd_txn)
  );


  // home responses and data-buffer read-out
  bz_trk_resp #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_resp (
      .clk                (clk),
      .rst_n              (rst_n),
      .request_rsp        (request_rsp),
      .request_send_data  (request_send_data),
      .entry_rsp_send_data(entry_rsp_send_data),
      .entry_rsp_err      (entry_rsp_err),
      .entry_rsp_rcred    (entry_rsp_rcred),
      .entry_grant        (entry_grant),
      .entry_rsp_sync     (entry_rsp_sync),
      .exec_done_valid    (atomic_exec_done_valid && !atomic_exec_done_hid[`BZ_HID_W-1]),
      .exec_done_idx      (atomic_exec_done_hid[IDX_W-1:0]),
      .exec_done_deferred (atomic_exec_done_deferred),
      .db_line_wr         (db_line_wr),
      .db_line_wr_idx     (take_db_line_idx_reg),
      .db_line_wr_line    (db_line_wr_line),
      .granted_rsp        (granted_rsp),
      .granted_send_data  (granted_send_data),
      .line_wr            (line_wr),
      .alloc_idx_reg      (alloc_idx_reg),
      .dispatch_src       (dispatch_src),
      .dispatch_txn       (dispatch_txn),
      .rsp_valid          (rsp_valid),
      .rsp_ready          (rsp_ready),
      .rsp_flit           (rsp_flit),
      .send_data_valid    (send_data_valid),
      .send_data_ready    (send_data_ready),
      .send_data_line     (send_data_line),
      .send_data_header   (send_data_header)
  );



  // entry free, releases and completion pulses
  bz_trk_book #(
      .N(N),
      .IDX_W(IDX_W),
      .SET_W(SET_W)
  ) u_book (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .request_book              (request_book),
      .entry_speculative_release (entry_speculative_release),
      .entry_rsp_need            (entry_rsp_need),
      .entry_rb_done             (entry_rb_done),
      .entry_way_valid           (entry_way_valid),
      .entry_db_valid            (entry_db_valid),
      .entry_io_rd               (entry_io_rd),
      .entry_io_wr               (entry_io_wr),
      .entry_fixed               (entry_fixed),
      .entry_drain               (entry_drain),
      .entry_free_credit         (entry_free_credit),
      .entry_rd_err              (entry_rd_err),
      .db_line_wr                (db_line_wr),
      .db_line_wr_idx            (take_db_line_idx_reg),
      .db_line_wr_line           (db_line_wr_line),
      .entry_set                 (entry_set),
      .entry_slot                (entry_slot),
      .granted_book              (granted_book),
      .line_wr                   (line_wr),
      .alloc_idx_reg             (alloc_idx_reg),
      .dispatch_idx              (dispatch_idx),
      .free_valid                (free_valid),
      .free_idx                  (free_idx),
      .free_credit               (free_credit),
      .release_valid             (release_valid),
      .release_hid               (release_hid),
      .take_db_line_release_valid(take_db_line_release_valid),
      .take_db_line_release_line (take_db_line_release_line),
      .io_rdy_valid              (io_rdy_valid),
      .io_rdy_slot               (io_rdy_slot),
      .io_rdy_line               (io_rdy_line),
      .io_rdy_err                (io_rdy_err),
      .io_commit_valid           (io_commit_valid),
      .io_commit_slot            (io_commit_slot),
      .drain_finish_valid        (drain_finish_valid),
      .finish_valid              (finish_valid),
      .finish_set                (finish_set)
  );

  assign trk_live = entry_vld;

  // recall fence: a recall sends its snoops only once no WriteBack of its set owes SendData or
  // WbData, so a snoop never takes a write-back buffer that such a WriteBack still waits on
  localparam RECALLS = `BZ_RECALL_N;
  localparam RECALL_W = `BZ_RECALL_BITS;
  localparam [RECALLS-1:0] RECALL_ONE = {{(RECALLS - 1) {1'b0}}, 1'b1};

  reg [ RECALLS-1:0] fence_wait_reg;
  reg [RECALL_W-1:0] fence_pointer_reg;
  reg                fence_check_valid_reg;
  reg [RECALL_W-1:0] fence_check_idx_reg;
  reg [   SET_W-1:0] fence_check_set_reg;
  reg                fence_match_valid_reg;
  reg [RECALL_W-1:0] fence_match_idx_reg;
  reg [       N-1:0] fence_match_reg;
  reg                fence_slot_valid_reg;
  reg [RECALL_W-1:0] fence_slot_idx_reg;
  reg [       N-1:0] fence_slot_reg;
  reg [RECALL_W-1:0] fence_turn_reg;
  reg [ RECALLS-1:0] fence_clear_reg;

  function automatic [RECALL_W-1:0] fence_pick_of;
    input [RECALLS-1:0] req;
    input [RECALL_W-1:0] pointer;
    integer k;
    reg found;
    reg [RECALL_W-1:0] candidate;
    begin
      fence_pick_of = {RECALL_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < RECALLS; k = k + 1) begin
        candidate = pointer + k[RECALL_W-1:0];
        if (!found && req[candidate]) begin
          fence_pick_of = candidate;
          found = 1'b1;
        end
      end
    end
  endfunction

  // waiting recall entries, one checked per cycle
  wire [ RECALLS-1:0] fence_start_hot = recall_fence_valid ? (RECALL_ONE << recall_fence_idx) : {RECALLS{1'b0}};
  wire [ RECALLS-1:0] fence_check_hot = fence_check_valid_reg ? (RECALL_ONE << fence_check_idx_reg) : {RECALLS{1'b0}};
  wire [ RECALLS-1:0] fence_match_hot = fence_match_valid_reg ? (RECALL_ONE << fence_match_idx_reg) : {RECALLS{1'b0}};
  wire [ RECALLS-1:0] fence_slot_hot = fence_slot_valid_reg ? (RECALL_ONE << fence_slot_idx_reg) : {RECALLS{1'b0}};
  wire [ RECALLS-1:0] fence_candidates = fence_wait_reg & ~fence_check_hot & ~fence_match_hot & ~fence_slot_hot;
  wire fence_pick_valid = |fence_candidates;
  wire [RECALL_W-1:0] fence_pick = fence_pick_of(fence_candidates, fence_pointer_reg);
  wire [N-1:0] fence_set_hit;

  generate
    for (t = 0; t < N; t = t + 1) begin : g_fence_set
      assign fence_set_hit[t] = entry_set[t*SET_W+:SET_W] == fence_check_set_reg;
    end
  endgenerate

  // An entry with no match goes ahead. One with a match takes the slot only in its turn and is
  // otherwise checked again, because new WriteBacks of its set could keep a plain recheck from
  // ever coming back empty. The slot drops each tracker as its data arrives.
  wire fence_match_any = |fence_match_reg;
  wire fence_match_clear = fence_match_valid_reg && !fence_match_any;
  wire                fence_take_slot = fence_match_valid_reg && fence_match_any && !fence_slot_valid_reg &&
                                        (fence_match_idx_reg == fence_turn_reg);
  wire fence_slot_empty = fence_slot_valid_reg && (fence_slot_reg == {N{1'b0}});
  wire [ RECALLS-1:0] fence_clear_next = (fence_match_clear ? fence_match_hot : {RECALLS{1'b0}}) |
                                         (fence_slot_empty ? fence_slot_hot : {RECALLS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_wait_reg        <= {RECALLS{1'b0}};
      fence_pointer_reg     <= {RECALL_W{1'b0}};
      fence_check_valid_reg <= 1'b0;
      fence_match_valid_reg <= 1'b0;
      fence_slot_valid_reg  <= 1'b0;
      fence_turn_reg        <= {RECALL_W{1'b0}};
      fence_clear_reg       <= {RECALLS{1'b0}};
    end else begin
      fence_wait_reg        <= (fence_wait_reg & ~fence_clear_next) | fence_start_hot;
      fence_check_valid_reg <= fence_pick_valid;
      if (fence_pick_valid) begin
        fence_pointer_reg <= fence_pick + 1'b1;
      end
      fence_match_valid_reg <= fence_check_valid_reg;
      if (fence_take_slot) begin
        fence_slot_valid_reg <= 1'b1;
      end else if (fence_slot_empty) begin
        fence_slot_valid_reg <= 1'b0;
      end
      if (fence_take_slot || !fence_wait_reg[fence_turn_reg]) begin
        fence_turn_reg <= fence_turn_reg + 1'b1;
      end
      fence_clear_reg <= fence_clear_next;
    end
  end

  always @(posedge clk) begin
    fence_check_idx_reg <= fence_pick;
    fence_check_set_reg <= recall_slice_addr[fence_pick*`BZ_SLICE_ADDR_W+:SET_W];
    fence_match_idx_reg <= fence_check_idx_reg;
    fence_match_reg     <= entry_wb_owed & fence_set_hit;
    if (fence_take_slot) begin
      fence_slot_idx_reg <= fence_match_idx_reg;
      fence_slot_reg     <= fence_match_reg & entry_wb_owed;
    end else begin
      fence_slot_reg <= fence_slot_reg & entry_wb_owed;
    end
  end

  assign recall_fence_clear = fence_clear_reg;

  // an i/o write has its tracker and its lookup result
  reg io_acquire_valid_reg;
  reg [`BZ_IO_SLOT_W-1:0] io_acquire_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      io_acquire_valid_reg <= 1'b0;
    end else begin
      io_acquire_valid_reg <= f3_lookup && issue_io_wr;
    end
  end

  always @(posedge clk) begin
    io_acquire_slot_reg <= f3_src[`BZ_IO_SLOT_W-1:0];
  end

  assign io_acquire_valid = io_acquire_valid_reg;
  assign io_acquire_slot  = io_acquire_slot_reg;

  // atomic unit ports
  bz_trk_at_ports #(
      .N(N),
      .IDX_W(IDX_W)
  ) u_atomic_ports (
      .clk(clk),
      .rst_n(rst_n),
      .request_atomic_send(request_atomic_send),
      .request_atomic_exec(request_atomic_exec),
      .request_atomic_result(request_atomic_result),
      .db_line_wr(db_line_wr),
      .db_line_wr_idx(take_db_line_idx_reg),
      .db_line_wr_line(db_line_wr_line),
      .entry_rd_err(entry_rd_err),
      .granted_atomic_send(granted_atomic_send),
      .granted_atomic_exec(granted_atomic_exec),
      .granted_atomic_result(granted_atomic_result),
      .atomic_send_done_vector(atomic_send_done_vector),
      .atomic_send_operand_vector(atomic_send_operand_vector),
      .line_wr(line_wr),
      .alloc_idx_reg(alloc_idx_reg),
      .dispatch_payload(dispatch_payload),
      .dispatch_slice_addr(dispatch_slice_addr),
      .atomic_send_valid(atomic_send_valid),
      .atomic_send_ready(atomic_send_ready),
      .atomic_send_hid(atomic_send_hid),
      .atomic_send_operand(atomic_send_operand),
      .atomic_exec_valid(atomic_exec_valid),
      .atomic_exec_ready(atomic_exec_ready),
      .atomic_exec_hid(atomic_exec_hid),
      .atomic_exec_line(atomic_exec_line),
      .atomic_exec_aop(atomic_exec_aop),
      .atomic_exec_size(atomic_exec_size),
      .atomic_exec_offset(atomic_exec_offset),
      .atomic_exec_sync(atomic_exec_sync),
      .atomic_exec_sync_op(atomic_exec_sync_op),
      .atomic_exec_agent(atomic_exec_agent),
      .atomic_exec_txn(atomic_exec_txn),
      .atomic_exec_slice_addr(atomic_exec_slice_addr),
      .atomic_exec_rd_err(atomic_exec_rd_err),
      .atomic_result_valid(atomic_result_valid),
      .atomic_result_ready(atomic_result_ready),
      .atomic_result_hid(atomic_result_hid),
      .atomic_result_header(atomic_result_header)
  );


  // drained-cluster errors for the log
  reg                   drain_err_valid_reg;
  reg [`BZ_AGENT_W-1:0] drain_err_agent_reg;
  reg [   `BZ_LA_W-1:0] drain_err_la_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_err_valid_reg <= 1'b0;
    end else begin
      drain_err_valid_reg <= f3_lookup && (f3_action_used == `BZ_ACT_ERR);
    end
  end

  always @(posedge clk) begin
    drain_err_agent_reg <= f3_src;
    drain_err_la_reg    <= f3_line;
  end

  assign drain_err_valid = drain_err_valid_reg;
  assign drain_err_agent = drain_err_agent_reg;
  assign drain_err_la    = drain_err_la_reg;

endmodule
