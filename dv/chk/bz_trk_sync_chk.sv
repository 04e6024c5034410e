`include "bz_defs.vh"

module bz_trk_sync_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dispatch_fire,
    input logic                        dispatch_lookable,
    input logic [    `BZ_TRK_BITS-1:0] alloc_idx,
    input logic [        `BZ_PL_W-1:0] dispatch_payload,
    input logic [`BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    input logic [       `BZ_TRK_N-1:0] entry_vld,
    input logic [       `BZ_TRK_N-1:0] expect_ack,
    input logic                        rsp_valid,
    input logic [       `BZ_RSP_W-1:0] rsp_flit,
    input logic                        rsp_slot,
    input logic                        rsp_load,
    input logic [    `BZ_TRK_BITS-1:0] rsp_load_idx,
    input logic [       `BZ_TRK_N-1:0] entry_rsp_send_data,
    input logic                        dat_evt_valid,
    input logic [       `BZ_HID_W-1:0] dat_evt_hid,
    input logic [     `BZ_DATOP_W-1:0] dat_evt_op,
    input logic                        rd_done_valid,
    input logic [       `BZ_HID_W-1:0] rd_done_hid,
    input logic                        rd_done_err,
    input logic                        mem_write_valid,
    input logic                        mem_write_ready,
    input logic [       `BZ_HID_W-1:0] mem_write_hid,
    input logic                        wr_accept_valid,
    input logic [       `BZ_HID_W-1:0] wr_accept_hid,
    input logic                        atomic_send_valid,
    input logic                        atomic_send_ready,
    input logic [       `BZ_HID_W-1:0] atomic_send_hid,
    input logic                        atomic_send_operand,
    input logic                        atomic_exec_valid,
    input logic                        atomic_exec_ready,
    input logic [       `BZ_HID_W-1:0] atomic_exec_hid,
    input logic                        atomic_exec_sync,
    input logic [   `BZ_SYNC_OP_W-1:0] atomic_exec_sync_op,
    input logic [     `BZ_AGENT_W-1:0] atomic_exec_agent,
    input logic [       `BZ_TXN_W-1:0] atomic_exec_txn,
    input logic [`BZ_SLICE_ADDR_W-1:0] atomic_exec_slice_addr,
    input logic                        atomic_exec_rd_err,
    input logic                        atomic_exec_done_valid,
    input logic [       `BZ_HID_W-1:0] atomic_exec_done_hid,
    input logic                        atomic_exec_done_changed,
    input logic                        atomic_exec_done_err,
    input logic                        atomic_exec_done_deferred,
    input logic                        atomic_result_valid,
    input logic                        atomic_result_ready,
    input logic [       `BZ_HID_W-1:0] atomic_result_hid
);

  localparam int N = `BZ_TRK_N;
  localparam int IDX_W = `BZ_TRK_BITS;

  // what each tracker holds, recorded from its dispatch and its port transfers
  logic [N-1:0] sync_op;
  logic [N-1:0] cancel_op;
  logic [N-1:0] atomic_op;
  logic [`BZ_SOP_W-1:0] word_op[N];
  logic [`BZ_AGENT_W-1:0] src[N];
  logic [`BZ_TXN_W-1:0] txn[N];
  logic [`BZ_SLICE_ADDR_W-1:0] line[N];
  logic [N-1:0] dirty;
  logic [N-1:0] read_err;
  logic [N-1:0] exec_sent;
  logic [N-1:0] exec_done;
  logic [N-1:0] changed;
  logic [N-1:0] done_err;
  logic [N-1:0] done_deferred;
  logic [N-1:0] write_sent;
  logic [N-1:0] write_accepted;
  logic [N-1:0] send_data_sent;
  logic [N-1:0] comp_sent;
  logic [N-1:0] slot_taken;
  logic [N-1:0] vld_q;
  logic port_comp;
  logic port_err;
  logic port_deferred;

  wire [`BZ_OP_W-1:0] dispatch_op = dispatch_payload[`BZ_PL_OP];
  wire [`BZ_KIND_W-1:0] dispatch_kind = dispatch_payload[`BZ_PL_KIND];
  wire [`BZ_AOP_W-1:0] dispatch_aop = dispatch_payload[`BZ_PL_AOP];
  // a response is counted when its tracker hands it to the port register, because the tracker can
  // finish, and its HID be reused, before the flit leaves
  wire load_send_data = rsp_load && entry_rsp_send_data[rsp_load_idx];
  wire load_comp = rsp_load && !entry_rsp_send_data[rsp_load_idx];
  wire send_take = atomic_send_valid && atomic_send_ready && !atomic_send_hid[`BZ_HID_W-1];
  wire [IDX_W-1:0] send_idx = atomic_send_hid[IDX_W-1:0];
  wire exec_take = atomic_exec_valid && atomic_exec_ready && !atomic_exec_hid[`BZ_HID_W-1];
  wire [IDX_W-1:0] exec_idx = atomic_exec_hid[IDX_W-1:0];
  wire exec_end = atomic_exec_done_valid && !atomic_exec_done_hid[`BZ_HID_W-1];
  wire [IDX_W-1:0] exec_end_idx = atomic_exec_done_hid[IDX_W-1:0];
  wire [N-1:0] word_flow = sync_op | cancel_op;
  wire [N-1:0] finished = vld_q & ~entry_vld;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_op <= '0;
      cancel_op <= '0;
      atomic_op <= '0;
      vld_q <= '0;
    end else begin
      vld_q <= entry_vld;
      if (dispatch_fire) begin
        sync_op[alloc_idx] <= dispatch_lookable && (dispatch_kind == `BZ_KIND_AGENT) &&
            (dispatch_op == `BZ_OP_SYNC);
        cancel_op[alloc_idx] <= dispatch_lookable && (dispatch_kind == `BZ_KIND_DRAIN) &&
            (dispatch_op == `BZ_OP_SYNC_CANCEL);
        atomic_op[alloc_idx] <= dispatch_lookable && (dispatch_kind == `BZ_KIND_AGENT) &&
            (dispatch_op == `BZ_OP_ATOMIC);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_fire) begin
      word_op[alloc_idx] <= dispatch_aop[`BZ_SOP_W-1:0];
      src[alloc_idx] <= dispatch_payload[`BZ_PL_SRC];
      txn[alloc_idx] <= dispatch_payload[`BZ_PL_TXN];
      line[alloc_idx] <= dispatch_slice_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty <= '0;
      read_err <= '0;
      exec_sent <= '0;
      exec_done <= '0;
      changed <= '0;
      done_err <= '0;
      done_deferred <= '0;
      write_sent <= '0;
      write_accepted <= '0;
      send_data_sent <= '0;
      comp_sent <= '0;
      slot_taken <= '0;
    end else begin
      if (dat_evt_valid && !dat_evt_hid[`BZ_HID_W-1] && dat_evt_op == `BZ_DAT_SNP_DATA)
        dirty[dat_evt_hid[IDX_W-1:0]] <= 1'b1;
      if (rd_done_valid && !rd_done_hid[`BZ_HID_W-1] && rd_done_err)
        read_err[rd_done_hid[IDX_W-1:0]] <= 1'b1;
      if (exec_take) exec_sent[exec_idx] <= 1'b1;
      if (exec_end) begin
        exec_done[exec_end_idx] <= 1'b1;
        changed[exec_end_idx] <= atomic_exec_done_changed;
        done_err[exec_end_idx] <= atomic_exec_done_err;
        done_deferred[exec_end_idx] <= atomic_exec_done_deferred;
      end
      if (mem_write_valid && mem_write_ready && !mem_write_hid[`BZ_HID_W-1])
        write_sent[mem_write_hid[IDX_W-1:0]] <= 1'b1;
      if (wr_accept_valid && !wr_accept_hid[`BZ_HID_W-1])
        write_accepted[wr_accept_hid[IDX_W-1:0]] <= 1'b1;
      if (load_send_data) send_data_sent[rsp_load_idx] <= 1'b1;
      if (load_comp) comp_sent[rsp_load_idx] <= 1'b1;
      if (send_take) slot_taken[send_idx] <= 1'b1;
      // a new transaction starts clean
      if (dispatch_fire) begin
        dirty[alloc_idx] <= 1'b0;
        read_err[alloc_idx] <= 1'b0;
        exec_sent[alloc_idx] <= 1'b0;
        exec_done[alloc_idx] <= 1'b0;
        write_sent[alloc_idx] <= 1'b0;
        write_accepted[alloc_idx] <= 1'b0;
        send_data_sent[alloc_idx] <= 1'b0;
        comp_sent[alloc_idx] <= 1'b0;
        slot_taken[alloc_idx] <= 1'b0;
      end
    end
  end

  // the operand slot expects AtomicData for an atomic and a SyncWrite only
  a_sync_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_take && (word_flow[send_idx] || atomic_op[send_idx]) |->
      atomic_send_operand == (atomic_op[send_idx] || (sync_op[send_idx] && word_op[send_idx] == `BZ_SOP_WRITE)));

  // one execute request per transaction, with the fields of its request
  a_sync_exec_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_take && word_flow[exec_idx] |-> !exec_sent[exec_idx] && atomic_exec_sync &&
      atomic_exec_sync_op == (cancel_op[exec_idx] ? `BZ_SYNC_OP_CANCEL : `BZ_SYNC_OP_W'(word_op[exec_idx])) &&
      atomic_exec_agent == src[exec_idx] && atomic_exec_txn == txn[exec_idx] &&
      atomic_exec_slice_addr == line[exec_idx] && atomic_exec_rd_err == read_err[exec_idx]);
  a_atomic_exec_not_sync :
  assert property (@(posedge clk) disable iff (!rst_n) exec_take && atomic_op[exec_idx] |-> !atomic_exec_sync);

  // SendData only for a SyncWrite, and no response at all for a cancel
  a_sync_send_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_send_data && sync_op[rsp_load_idx] |-> word_op[rsp_load_idx] == `BZ_SOP_WRITE &&
      !send_data_sent[rsp_load_idx]);
  a_cancel_silent :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_load |-> !cancel_op[rsp_load_idx]);

  // the Comp follows the word operation and any write it needs, and carries its result
  a_sync_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_comp && sync_op[rsp_load_idx] |-> !comp_sent[rsp_load_idx] && exec_done[rsp_load_idx] &&
      (write_accepted[rsp_load_idx] || !(changed[rsp_load_idx] || dirty[rsp_load_idx])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_comp <= 1'b0;
    end else if (rsp_slot) begin
      port_comp <= load_comp && sync_op[rsp_load_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_slot && rsp_load) begin
      port_err <= done_err[rsp_load_idx];
      port_deferred <= done_deferred[rsp_load_idx];
    end
  end

  a_sync_comp_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && port_comp |-> rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && rsp_flit[`BZ_RSP_ERR] == port_err &&
      rsp_flit[`BZ_RSP_DEFERRED] == port_deferred);

  // an atomic asks for its result only once it holds its operand slot and its SendData has gone to
  // the port, also after a failed read, so the atomic unit parks the result in its own slot
  wire result_take = atomic_result_valid && atomic_result_ready && !atomic_result_hid[`BZ_HID_W-1];
  wire [IDX_W-1:0] result_idx = atomic_result_hid[IDX_W-1:0];

  a_atomic_result_after_send_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_take && atomic_op[result_idx] |-> slot_taken[result_idx] && send_data_sent[result_idx]);

  // no CompAck is awaited and no atomic result asked for
  a_sync_no_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (expect_ack & word_flow) == '0);
  a_sync_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_result_valid && atomic_result_ready && !atomic_result_hid[`BZ_HID_W-1] |->
      !word_flow[atomic_result_hid[IDX_W-1:0]]);

  // at the finish: one execute request, a write exactly when needed, one Comp for a Sync and SendData
  // for a SyncWrite
  for (genvar t = 0; t < N; t++) begin : g_finish
    a_sync_finish_exec :
    assert property (@(posedge clk) disable iff (!rst_n) finished[t] && word_flow[t] |-> exec_sent[t] && exec_done[t]);
    a_sync_finish_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        finished[t] && word_flow[t] |-> write_sent[t] == (changed[t] || dirty[t]))
    else
      $error("tracker %0d: write %b, changed %b, dirty %b", t, write_sent[t], changed[t], dirty[t]);
    a_sync_finish_comp :
    assert property (@(posedge clk) disable iff (!rst_n)
        finished[t] && word_flow[t] |-> comp_sent[t] == sync_op[t] &&
        send_data_sent[t] == (sync_op[t] && word_op[t] == `BZ_SOP_WRITE));
  end

endmodule

bind bz_tracker bz_trk_sync_chk u_trk_sync_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .dispatch_fire            (dispatch_fire),
    .dispatch_lookable        (dispatch_lookable),
    .alloc_idx                (alloc_idx_reg),
    .dispatch_payload         (dispatch_payload),
    .dispatch_slice_addr      (dispatch_slice_addr),
    .entry_vld                (entry_vld),
    .expect_ack               (expect_ack),
    .rsp_valid                (rsp_valid),
    .rsp_flit                 (rsp_flit),
    .rsp_slot                 (u_resp.rsp_slot),
    .rsp_load                 (u_resp.rsp_load),
    .rsp_load_idx             (u_resp.chosen_rsp),
    .entry_rsp_send_data      (entry_rsp_send_data),
    .dat_evt_valid            (dat_evt_valid),
    .dat_evt_hid              (dat_evt_hid),
    .dat_evt_op               (dat_evt_op),
    .rd_done_valid            (rd_done_valid),
    .rd_done_hid              (rd_done_hid),
    .rd_done_err              (rd_done_err),
    .mem_write_valid          (mem_write_valid),
    .mem_write_ready          (mem_write_ready),
    .mem_write_hid            (mem_write_hid),
    .wr_accept_valid          (wr_accept_valid),
    .wr_accept_hid            (wr_accept_hid),
    .atomic_send_valid        (atomic_send_valid),
    .atomic_send_ready        (atomic_send_ready),
    .atomic_send_hid          (atomic_send_hid),
    .atomic_send_operand      (atomic_send_operand),
    .atomic_exec_valid        (atomic_exec_valid),
    .atomic_exec_ready        (atomic_exec_ready),
    .atomic_exec_hid          (atomic_exec_hid),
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
    .atomic_result_valid      (atomic_result_valid),
    .atomic_result_ready      (atomic_result_ready),
    .atomic_result_hid        (atomic_result_hid)
);
