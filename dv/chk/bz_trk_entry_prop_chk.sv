`include "bz_defs.vh"

module bz_trk_entry_prop_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    alloc,
    input logic                    vld,
    input logic                    lookup_in_flight,
    input logic                    lookup_remove,
    input logic                    f3_select,
    input logic                    f3_ok,
    input logic [   `BZ_ACT_W-1:0] f3_action,
    input logic [`BZ_SNPCNT_W-1:0] f3_snp_count,
    input logic [  `BZ_KIND_W-1:0] kind,
    input logic [    `BZ_OP_W-1:0] op,
    input logic [`BZ_SNPCNT_W-1:0] acks,
    input logic                    evt_select,
    input logic                    evt_ack,
    input logic                    expect_snp,
    input logic                    expect_ack,
    input logic [            10:0] requests,
    input logic [            10:0] grants,
    input logic                    grant_speculative,
    input logic                    take_db_line_sent,
    input logic                    db_valid,
    input logic                    take_db_line_done,
    input logic                    rd_done_select,
    input logic                    rd_pending,
    input logic                    wr_accept_select,
    input logic                    wr_accept_pending,
    input logic                    atomic_send_done,
    input logic                    atomic_send_sent,
    input logic                    atomic_exec_done,
    input logic                    atomic_exec_pending,
    input logic                    grant_book,
    input logic                    speculative_release,
    input logic                    rsp_need,
    input logic                    rsp_send_data,
    input logic                    rb_done,
    input logic                    way_valid
);

  localparam int COUNT_W = `BZ_SNPCNT_W;

  // snoops sent and CompAck owed by the lookup result, from the snoop and CompAck rules
  logic               act_one;
  logic               act_count;
  logic [COUNT_W-1:0] snoops;
  logic               comp_ack;
  logic               result;
  logic               release_grant;
  logic               finish;
  logic               line_use;

  assign act_one = f3_action == `BZ_ACT_FWD || f3_action == `BZ_ACT_COPY;
  assign act_count = f3_action == `BZ_ACT_INV_RD || f3_action == `BZ_ACT_INV_COMP ||
      f3_action == `BZ_ACT_INV_WR || f3_action == `BZ_ACT_RECALL_RD || f3_action == `BZ_ACT_DRAIN;
  assign snoops = act_one ? COUNT_W'(1) : act_count ? f3_snp_count : '0;
  assign comp_ack = kind == `BZ_KIND_AGENT &&
      (f3_action == `BZ_ACT_RD || f3_action == `BZ_ACT_FWD || f3_action == `BZ_ACT_INV_RD ||
       f3_action == `BZ_ACT_INV_COMP || (f3_action == `BZ_ACT_RECALL_RD && op != `BZ_OP_SYNC));
  assign result = f3_select && !lookup_remove && f3_ok;
  assign release_grant = grant_book && !speculative_release;
  assign finish = release_grant && !rsp_need;
  // lookup, data-buffer line, snoop job, memory read, read-out, memory write and atomic requests,
  // or a held way
  assign line_use = |requests[8:1] || way_valid;

  logic [COUNT_W-1:0] sent;
  logic [COUNT_W-1:0] owed;
  logic               ack_owed;
  logic               slot_held;
  logic               send_data_granted;

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      sent              <= '0;
      owed              <= '0;
      ack_owed          <= 1'b0;
      slot_held         <= 1'b0;
      send_data_granted <= 1'b0;
    end else begin
      if (result) begin
        sent     <= snoops;
        owed     <= snoops;
        ack_owed <= comp_ack;
      end else if (evt_select && !evt_ack) begin
        owed <= owed - 1'b1;
      end
      if (evt_select && evt_ack) ack_owed <= 1'b0;
      if (atomic_send_done) slot_held <= 1'b1;
      if (grants[0] && rsp_send_data) send_data_granted <= 1'b1;
    end
  end

  // what the entry proof takes from the tracker and its neighbours
  a_env_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !vld);
  a_env_result_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) f3_select |-> vld && lookup_in_flight);
  a_env_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grants & ~requests) == '0);
  a_env_speculative_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) grant_speculative |-> lookup_in_flight && !take_db_line_sent && !db_valid);
  a_env_event_expected :
  assert property (@(posedge clk) disable iff (!rst_n) evt_select |-> (evt_ack ? expect_ack : expect_snp));
  a_env_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!take_db_line_done || take_db_line_sent) && (!rd_done_select || rd_pending) && (!wr_accept_select || wr_accept_pending) &&
          (!atomic_send_done || atomic_send_sent) && (!atomic_exec_done || atomic_exec_pending));

  // properties of the acknowledgement proof
  a_ack_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) acks <= sent);
  a_ack_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) acks == owed);
  a_release_acks_zero :
  assert property (@(posedge clk) disable iff (!rst_n) release_grant |-> owed == '0);
  a_release_comp_ack :
  assert property (@(posedge clk) disable iff (!rst_n) release_grant |-> !ack_owed);
  a_line_use_ends_at_free :
  assert property (@(posedge clk) disable iff (!rst_n) rb_done |-> !line_use);
  a_result_after_send_data :
  assert property (@(posedge clk) disable iff (!rst_n) requests[9] |-> slot_held && send_data_granted);

endmodule

// the action and snoop count of a lookup result are shared by all entries of the tracker
bind bz_trk_entry bz_trk_entry_prop_chk u_trk_entry_prop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .vld(vld_reg),
    .lookup_in_flight(lookup_in_flight_reg),
    .lookup_remove(lookup_remove_reg),
    .f3_select(f3_select),
    .f3_ok(f3_ok),
    .f3_action(bz_tracker.f3_action_used),
    .f3_snp_count(bz_tracker.f3_snp_count),
    .kind(kind_reg),
    .op(op_reg),
    .acks(acks_reg),
    .evt_select(evt_select),
    .evt_ack(evt_ack),
    .expect_snp(expect_snp),
    .expect_ack(expect_ack),
    .requests({
      request_book,
      request_atomic_result,
      request_lookup,
      request_take_db_line,
      request_job,
      request_rd,
      request_send_data,
      request_mem_write,
      request_atomic_send,
      request_atomic_exec,
      request_rsp
    }),
    .grants({
      grant_book,
      grant_atomic_result,
      grant_lookup,
      grant_take_db_line,
      grant_job,
      grant_rd,
      grant_send_data,
      grant_mem_write,
      grant_atomic_send,
      grant_atomic_exec,
      grant_rsp
    }),
    .grant_speculative(grant_speculative),
    .take_db_line_sent(take_db_line_sent_reg),
    .db_valid(db_valid_reg),
    .take_db_line_done(take_db_line_done),
    .rd_done_select(rd_done_select),
    .rd_pending(rd_pending_reg),
    .wr_accept_select(wr_accept_select),
    .wr_accept_pending(wr_accept_pending_reg),
    .atomic_send_done(atomic_send_done),
    .atomic_send_sent(atomic_send_sent_reg),
    .atomic_exec_done(atomic_exec_done),
    .atomic_exec_pending(atomic_exec_pending_reg),
    .grant_book(grant_book),
    .speculative_release(speculative_release_reg),
    .rsp_need(rsp_need_reg),
    .rsp_send_data(rsp_send_data_reg),
    .rb_done(rb_done_reg),
    .way_valid(way_valid_reg)
);
