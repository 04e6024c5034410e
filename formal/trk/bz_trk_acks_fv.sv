`include "bz_defs.vh"

module bz_trk_acks_fv (
    input wire clk,

    input wire                    alloc,
    input wire                    alloc_lookable,
    input wire                    alloc_port_busy,
    input wire                    alloc_agent,
    input wire                    alloc_reserve,
    input wire [    `BZ_OP_W-1:0] alloc_op,
    input wire [`BZ_IO_SLOT_W-1:0] alloc_slot,
    input wire [  `BZ_KIND_W-1:0] alloc_kind,
    input wire [`BZ_SET_BITS-1:0] alloc_set,

    input wire                grant_lookup,
    input wire                grant_take_db_line,
    input wire                grant_job,
    input wire                grant_rd,
    input wire                grant_rsp,
    input wire                grant_send_data,
    input wire                grant_mem_write,
    input wire                grant_book,
    input wire                grant_speculative,
    input wire                grant_atomic_send,
    input wire                grant_atomic_exec,
    input wire                grant_atomic_result,
    input wire                take_db_line_done,
    input wire                atomic_send_done,
    input wire                atomic_send_operand,
    input wire                atomic_exec_done,
    input wire                atomic_exec_changed,
    input wire                atomic_exec_err,

    input wire                    f3_select,
    input wire                    f3_ok,
    input wire                    f3_wait,
    input wire [             1:0] f3_cause,
    input wire [`BZ_RECALL_BITS-1:0] f3_recall_idx,
    input wire                    f3_alloc,
    input wire [ `BZ_GRANT_W-1:0] f3_grant,
    input wire [   `BZ_ACT_W-1:0] f3_action,
    input wire [`BZ_SNPCNT_W-1:0] f3_snp_count,
    input wire                    f3_fire_take_db_line,
    input wire                    f3_fire_job,
    input wire                    f3_fire_rd,
    input wire [`BZ_TRK_BITS-1:0] f3_position,
    input wire                    f3_wake,
    input wire [`BZ_SET_BITS-1:0] f3_tracker_set,
    input wire [`BZ_SET_BITS-1:0] f2_set,

    input wire                    leave_valid,
    input wire [             1:0] leave_cause,
    input wire [`BZ_TRK_BITS-1:0] leave_position,
    input wire                    release_event_valid,
    input wire [`BZ_SET_BITS-1:0] release_event_set,
    input wire                    recall_done_valid,
    input wire [`BZ_RECALL_BITS-1:0] recall_done_idx,

    input wire                    evt_select,
    input wire                    evt_ack,
    input wire                    evt_fwded,
    input wire                    evt_data_home,
    input wire                    evt_wbb,
    input wire                    dat_select,
    input wire                    rd_done_select,
    input wire                    rd_done_err,
    input wire                    wr_accept_select,
    input wire [`BZ_IO_SLOTS-1:0] io_commit_ok
);

  localparam COUNT_W = `BZ_SNPCNT_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // allocation terms as the tracker decodes them from the dispatch head
  wire alloc_go = !alloc_lookable;
  wire alloc_lookup_need = alloc_lookable && alloc_port_busy;
  wire alloc_lookup_in_flight = alloc_lookable && !alloc_port_busy;
  wire alloc_rsp_need = !alloc_lookable && alloc_agent;

  wire [`BZ_OP_W-1:0] op;
  wire [`BZ_KIND_W-1:0] kind;
  wire issue_fwd;
  wire issue_take_db_line;
  wire issue_fixed;
  wire issue_job;
  wire [`BZ_SNPOP_W-1:0] issue_snp_op;
  wire issue_exclude;
  wire issue_rd;
  wire issue_rd_buffer;
  wire issue_send_data;
  wire issue_ack;
  wire issue_rsp;
  wire issue_rsp_send_data;
  wire issue_rsp_final;
  wire issue_rsp_err;
  wire issue_dat;
  wire issue_io_wr;
  wire issue_copy;
  wire issue_atomic;
  wire [COUNT_W-1:0] issue_acks;

  bz_trk_issue u_issue (
      .f3_action            (f3_action),
      .f3_snp_count        (f3_snp_count),
      .req_op            (op),
      .req_kind          (kind),
      .issue_fwd         (issue_fwd),
      .issue_take_db_line(issue_take_db_line),
      .issue_fixed       (issue_fixed),
      .issue_job         (issue_job),
      .issue_snp_op      (issue_snp_op),
      .issue_exclude        (issue_exclude),
      .issue_rd          (issue_rd),
      .issue_rd_buffer      (issue_rd_buffer),
      .issue_send_data   (issue_send_data),
      .issue_ack         (issue_ack),
      .issue_rsp         (issue_rsp),
      .issue_rsp_send_data      (issue_rsp_send_data),
      .issue_rsp_final   (issue_rsp_final),
      .issue_rsp_err     (issue_rsp_err),
      .issue_dat         (issue_dat),
      .issue_io_wr       (issue_io_wr),
      .issue_copy        (issue_copy),
      .issue_atomic      (issue_atomic),
      .issue_acks        (issue_acks)
  );

  wire request_lookup;
  wire request_take_db_line;
  wire request_job;
  wire request_rd;
  wire request_rsp;
  wire request_send_data;
  wire request_mem_write;
  wire request_atomic_send;
  wire request_atomic_exec;
  wire request_atomic_result;
  wire request_book;
  wire vld;
  wire [`BZ_IO_SLOT_W-1:0] slot;
  wire [`BZ_SET_BITS-1:0] set;
  wire [`BZ_GRANT_W-1:0] grant;
  wire db_valid;
  wire way_valid;
  wire fwd;
  wire rd_buffer;
  wire rd_err;
  wire rsp_send_data;
  wire rsp_err;
  wire rsp_final;
  wire rsp_rcred;
  wire rsp_need;
  wire rsp_sync;
  wire take_db_line_sent;
  wire speculative_release;
  wire fixed;
  wire mem_write_keep;
  wire io_rd;
  wire io_wr;
  wire drain;
  wire rb_done;
  wire free_credit;
  wire lookup_remove;
  wire waiter;
  wire [1:0] wait_cause;
  wire [`BZ_TRK_BITS-1:0] wait_position;
  wire block_way;
  wire block_recall;
  wire count_way;
  wire expect_snp;
  wire expect_snp_last;
  wire expect_ack;

  bz_trk_entry u_entry (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc                (alloc),
      .alloc_go             (alloc_go),
      .alloc_lookup_need    (alloc_lookup_need),
      .alloc_lookup_in_flight     (alloc_lookup_in_flight),
      .alloc_rsp_need       (alloc_rsp_need),
      .alloc_reserve        (alloc_reserve),
      .alloc_op             (alloc_op),
      .alloc_slot           (alloc_slot),
      .alloc_kind           (alloc_kind),
      .alloc_set            (alloc_set),
      .grant_lookup         (grant_lookup),
      .grant_take_db_line   (grant_take_db_line),
      .grant_job            (grant_job),
      .grant_rd             (grant_rd),
      .grant_rsp            (grant_rsp),
      .grant_send_data      (grant_send_data),
      .grant_mem_write      (grant_mem_write),
      .grant_book           (grant_book),
      .grant_speculative           (grant_speculative),
      .grant_atomic_send    (grant_atomic_send),
      .grant_atomic_exec    (grant_atomic_exec),
      .grant_atomic_result  (grant_atomic_result),
      .take_db_line_done    (take_db_line_done),
      .atomic_send_done     (atomic_send_done),
      .atomic_send_operand  (atomic_send_operand),
      .atomic_exec_done     (atomic_exec_done),
      .atomic_exec_changed  (atomic_exec_changed),
      .atomic_exec_err      (atomic_exec_err),
      .f3_select               (f3_select),
      .f3_ok                (f3_ok),
      .f3_wait              (f3_wait),
      .f3_cause             (f3_cause),
      .f3_recall_idx           (f3_recall_idx),
      .f3_alloc             (f3_alloc),
      .f3_grant             (f3_grant),
      .f3_acks              (issue_acks),
      .issue_fwd            (issue_fwd),
      .issue_take_db_line   (issue_take_db_line),
      .issue_job            (issue_job),
      .issue_rd             (issue_rd),
      .issue_rd_buffer         (issue_rd_buffer),
      .issue_ack            (issue_ack),
      .issue_rsp            (issue_rsp),
      .issue_rsp_send_data         (issue_rsp_send_data),
      .issue_rsp_final      (issue_rsp_final),
      .issue_rsp_err        (issue_rsp_err),
      .issue_dat            (issue_dat),
      .issue_fixed          (issue_fixed),
      .issue_send_data      (issue_send_data),
      .issue_io_wr          (issue_io_wr),
      .issue_copy           (issue_copy),
      .issue_atomic         (issue_atomic),
      .f3_fire_take_db_line (f3_fire_take_db_line),
      .f3_fire_job          (f3_fire_job),
      .f3_fire_rd           (f3_fire_rd),
      .f3_position               (f3_position),
      .f3_wake              (f3_wake),
      .f3_tracker_set           (f3_tracker_set),
      .f2_set               (f2_set),
      .leave_valid          (leave_valid),
      .leave_cause          (leave_cause),
      .leave_position            (leave_position),
      .release_event_valid         (release_event_valid),
      .release_event_set           (release_event_set),
      .recall_done_valid       (recall_done_valid),
      .recall_done_idx         (recall_done_idx),
      .evt_select              (evt_select),
      .evt_ack              (evt_ack),
      .evt_fwded            (evt_fwded),
      .evt_data_home        (evt_data_home),
      .evt_wbb              (evt_wbb),
      .dat_select              (dat_select),
      .rd_done_select          (rd_done_select),
      .rd_done_err          (rd_done_err),
      .wr_accept_select           (wr_accept_select),
      .io_commit_ok         (io_commit_ok),
      .request_lookup       (request_lookup),
      .request_take_db_line (request_take_db_line),
      .request_job          (request_job),
      .request_rd           (request_rd),
      .request_rsp          (request_rsp),
      .request_send_data    (request_send_data),
      .request_mem_write    (request_mem_write),
      .request_atomic_send  (request_atomic_send),
      .request_atomic_exec  (request_atomic_exec),
      .request_atomic_result(request_atomic_result),
      .request_book         (request_book),
      .vld                  (vld),
      .op                   (op),
      .slot                 (slot),
      .kind                 (kind),
      .set                  (set),
      .grant                (grant),
      .db_valid                 (db_valid),
      .way_valid                (way_valid),
      .fwd                  (fwd),
      .rd_buffer               (rd_buffer),
      .rd_err               (rd_err),
      .rsp_send_data               (rsp_send_data),
      .rsp_err              (rsp_err),
      .rsp_final            (rsp_final),
      .rsp_rcred            (rsp_rcred),
      .rsp_need             (rsp_need),
      .rsp_sync             (rsp_sync),
      .take_db_line_sent    (take_db_line_sent),
      .speculative_release             (speculative_release),
      .fixed                (fixed),
      .mem_write_keep       (mem_write_keep),
      .io_rd                (io_rd),
      .io_wr                (io_wr),
      .drain                (drain),
      .rb_done              (rb_done),
      .free_credit          (free_credit),
      .lookup_remove        (lookup_remove),
      .waiter               (waiter),
      .wait_cause           (wait_cause),
      .wait_position        (wait_position),
      .block_way            (block_way),
      .block_recall            (block_recall),
      .count_way              (count_way),
      .expect_snp              (expect_snp),
      .expect_snp_last         (expect_snp_last),
      .expect_ack              (expect_ack)
  );

  wire [COUNT_W-1:0] acks = u_entry.acks_reg;
  wire lookup_in_flight = u_entry.lookup_in_flight_reg;
  wire lookup_need = u_entry.lookup_need_reg;

  // a free entry is allocated, the filter answers a lookup in flight, the port arbiters grant only
  // requesting entries, and the response collector passes a SnpResp or CompAck only to an entry that
  // expects one
  wire [10:0] requests = {
    request_lookup,
    request_take_db_line,
    request_job,
    request_rd,
    request_rsp,
    request_send_data,
    request_mem_write,
    request_atomic_send,
    request_atomic_exec,
    request_atomic_result,
    request_book
  };
  wire [10:0] grants = {
    grant_lookup,
    grant_take_db_line,
    grant_job,
    grant_rd,
    grant_rsp,
    grant_send_data,
    grant_mem_write,
    grant_atomic_send,
    grant_atomic_exec,
    grant_atomic_result,
    grant_book
  };

  always @* begin
    if (rst_n) begin
      if (alloc) assume (!vld && (alloc_agent == (alloc_kind == `BZ_KIND_AGENT)));
      if (f3_select) assume (vld && lookup_in_flight);
      assume ((grants & ~requests) == 11'd0);
      if (evt_select && !evt_ack) assume (expect_snp);
      if (evt_select && evt_ack) assume (expect_ack);
      if (grant_speculative) assume (lookup_in_flight && !take_db_line_sent && !db_valid);
      if (take_db_line_done) assume (take_db_line_sent);
      if (rd_done_select) assume (u_entry.rd_pending_reg);
      if (wr_accept_select) assume (u_entry.wr_accept_pending_reg);
      if (atomic_send_done) assume (u_entry.atomic_send_sent_reg);
      if (atomic_exec_done) assume (u_entry.atomic_exec_pending_reg);
      // the operand flag comes with the slot handshake, never for a cancel and always for an atomic
      if (atomic_send_operand) assume (atomic_send_done && kind == `BZ_KIND_AGENT);
      if (atomic_send_done && kind == `BZ_KIND_AGENT && op == `BZ_OP_ATOMIC) assume (atomic_send_operand);
    end
  end

  // snoops sent and CompAck owed by the lookup result, as the specification gives them: a forward
  // or copy snoops one owner, an invalidation, recall or drain snoops the filter's count, and the
  // requesting agent acknowledges every CompData and the Comp of an upgrade
  wire act_one = (f3_action == `BZ_ACT_FWD) || (f3_action == `BZ_ACT_COPY);
  wire act_count = (f3_action == `BZ_ACT_INV_RD) || (f3_action == `BZ_ACT_INV_COMP) ||
      (f3_action == `BZ_ACT_INV_WR) || (f3_action == `BZ_ACT_RECALL_RD) || (f3_action == `BZ_ACT_DRAIN);
  wire [COUNT_W-1:0] snoops = act_one ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : act_count ? f3_snp_count : {COUNT_W{1'b0}};
  wire sync = (kind == `BZ_KIND_AGENT) && (op == `BZ_OP_SYNC);
  wire cancel = (kind == `BZ_KIND_DRAIN) && (op == `BZ_OP_SYNC_CANCEL);
  wire comp_ack = (kind == `BZ_KIND_AGENT) &&
      ((f3_action == `BZ_ACT_RD) || (f3_action == `BZ_ACT_FWD) || (f3_action == `BZ_ACT_INV_RD) ||
       (f3_action == `BZ_ACT_INV_COMP) || ((f3_action == `BZ_ACT_RECALL_RD) && !sync));
  wire result = f3_select && !lookup_remove && f3_ok;

  // the bookkeeping grant frees the request ahead of a final Comp or finishes the tracker
  wire release_grant = grant_book && !speculative_release;
  wire finish = release_grant && !rsp_need;

  // ghost state
  reg [COUNT_W-1:0] ghost_sent;
  reg [COUNT_W-1:0] ghost_owed;
  reg ghost_ack_owed;
  reg ghost_recall;
  reg ghost_exec_granted;
  reg ghost_exec_done;
  reg ghost_slot;
  reg ghost_send_data;

  always @(posedge clk) begin
    if (!rst_n || finish) begin
      ghost_sent         <= {COUNT_W{1'b0}};
      ghost_owed         <= {COUNT_W{1'b0}};
      ghost_ack_owed     <= 1'b0;
      ghost_recall       <= 1'b0;
      ghost_exec_granted <= 1'b0;
      ghost_exec_done    <= 1'b0;
      ghost_slot         <= 1'b0;
      ghost_send_data    <= 1'b0;
    end else begin
      if (result) ghost_recall <= f3_action == `BZ_ACT_RECALL_RD;
      if (grant_atomic_exec) ghost_exec_granted <= 1'b1;
      if (atomic_exec_done) ghost_exec_done <= 1'b1;
      if (atomic_send_done) ghost_slot <= 1'b1;
      if (grant_rsp && rsp_send_data) ghost_send_data <= 1'b1;
      if (result) begin
        ghost_sent     <= snoops;
        ghost_owed     <= snoops;
        ghost_ack_owed <= comp_ack;
      end else if (evt_select && !evt_ack) begin
        ghost_owed <= ghost_owed - 1'b1;
      end
      if (evt_select && evt_ack) ghost_ack_owed <= 1'b0;
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      ack_count_no_wrap : assert (acks <= ghost_sent);
      ack_count_exact : assert (acks == ghost_owed);
      release_acks_zero : assert (!release_grant || ghost_owed == {COUNT_W{1'b0}});
      release_comp_ack : assert (!release_grant || !ghost_ack_owed);
      line_use_ends_at_free :
      assert (!rb_done || !(request_lookup || request_take_db_line || request_job || request_rd || request_send_data || request_mem_write || request_atomic_send || request_atomic_exec || way_valid));
      exec_once : assert (!(request_atomic_exec && ghost_exec_granted));
      sync_comp_after_write :
      assert (!(request_rsp && rsp_final && sync && ghost_recall) || (ghost_exec_done && !u_entry.mem_write_need_reg && !u_entry.wr_accept_pending_reg));
      sync_no_result : assert (!((sync || cancel) && request_atomic_result));
      result_after_send_data : assert (!request_atomic_result || (ghost_slot && ghost_send_data));
      cancel_silent : assert (!(vld && cancel && request_rsp));
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (ghost_owed <= ghost_sent);
      assert (u_entry.ack_need_reg == ghost_ack_owed);
      if (!vld) assert (ghost_sent == {COUNT_W{1'b0}} && !ghost_ack_owed);
      if (!vld)
        assert (u_entry.wait_cause_reg == 2'd0 && !u_entry.go_reg && !lookup_need && !lookup_in_flight && !lookup_remove);
      if (!vld) assert (!speculative_release && !fwd && !u_entry.copy_reg);
      assert (!(lookup_need && lookup_in_flight));
      if (u_entry.go_reg) assert (u_entry.wait_cause_reg == 2'd0);
      if (lookup_remove)
        assert (u_entry.go_reg && ghost_owed == {COUNT_W{1'b0}} && (lookup_need || lookup_in_flight));
      if (rb_done) begin
        assert (vld && u_entry.go_reg && u_entry.wait_cause_reg == 2'd0 && !lookup_need && !lookup_in_flight && !lookup_remove);
        assert (!u_entry.take_db_line_need_reg && !take_db_line_sent && !speculative_release && !u_entry.job_need_reg);
        assert (!u_entry.rd_need_reg && !u_entry.rd_pending_reg && !u_entry.send_data_need_reg);
        assert (!u_entry.mem_write_need_reg && !u_entry.wr_accept_pending_reg && !u_entry.atomic_rd_reg);
        assert (!u_entry.atomic_send_need_reg && !u_entry.atomic_exec_need_reg && !u_entry.atomic_exec_pending_reg);
        assert (!u_entry.atomic_result_need_reg && !way_valid && ghost_owed == {COUNT_W{1'b0}} && !ghost_ack_owed);
      end
      if (fwd || u_entry.copy_reg) assert (ghost_sent == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      if (!u_entry.go_reg) assert (ghost_sent == {COUNT_W{1'b0}} && !ghost_ack_owed);
      if (lookup_in_flight || lookup_need) assert (lookup_remove || !u_entry.go_reg);
      if (u_entry.atomic_exec_need_reg || u_entry.atomic_exec_pending_reg) assert (!ghost_exec_done);
      if (u_entry.atomic_exec_need_reg) assert (!ghost_exec_granted);
      if (u_entry.atomic_exec_pending_reg) assert (ghost_exec_granted);
      if (ghost_exec_granted || ghost_exec_done) assert (ghost_recall && u_entry.go_reg && !u_entry.atomic_rd_reg);
      if (ghost_exec_done) assert (ghost_exec_granted);
      if (u_entry.atomic_exec_need_reg || u_entry.atomic_rd_reg || u_entry.atomic_send_need_reg) assert (ghost_recall && u_entry.go_reg);
      if (sync && ghost_recall && !ghost_exec_done) assert (!rsp_final && (u_entry.atomic_exec_need_reg || u_entry.atomic_exec_pending_reg));
      if (u_entry.atomic_result_need_reg) assert (vld && kind == `BZ_KIND_AGENT && op == `BZ_OP_ATOMIC);
      if (u_entry.atomic_result_need_reg && !u_entry.atomic_send_need_reg) assert (ghost_slot);
      if (u_entry.atomic_result_need_reg && !u_entry.atomic_send_need_reg && !rsp_need) assert (ghost_send_data);
      if (u_entry.atomic_result_need_reg) assert (rsp_send_data);
      if (u_entry.atomic_result_need_reg && u_entry.atomic_send_need_reg) assert (!rsp_need);
      if (u_entry.atomic_send_sent_reg) assert (u_entry.atomic_send_need_reg);
      if (!vld) assert (!ghost_slot && !ghost_send_data);
      if (vld && cancel) assert (!rsp_need);
      if (!vld) assert (!ghost_recall && !ghost_exec_granted && !ghost_exec_done);
    end
  end

endmodule
