`include "bz_defs.vh"

module bz_trk_entry (
    input wire clk,
    input wire rst_n,

    // allocation at dispatch
    input wire                     alloc,
    input wire                     alloc_go,
    input wire                     alloc_lookup_need,
    input wire                     alloc_lookup_in_flight,
    input wire                     alloc_rsp_need,
    input wire                     alloc_reserve,
    input wire [     `BZ_OP_W-1:0] alloc_op,
    input wire [`BZ_IO_SLOT_W-1:0] alloc_slot,
    input wire [   `BZ_KIND_W-1:0] alloc_kind,
    input wire [ `BZ_SET_BITS-1:0] alloc_set,

    // port grants
    input wire grant_lookup,
    input wire grant_take_db_line,
    input wire grant_job,
    input wire grant_rd,
    input wire grant_rsp,
    input wire grant_send_data,
    input wire grant_mem_write,
    input wire grant_book,
    input wire grant_speculative,
    input wire grant_atomic_send,
    input wire grant_atomic_exec,
    input wire grant_atomic_result,
    input wire take_db_line_done,
    input wire atomic_send_done,
    input wire atomic_send_operand,
    input wire atomic_exec_done,
    input wire atomic_exec_changed,
    input wire atomic_exec_err,

    // lookup result at f3
    input wire                       f3_select,
    input wire                       f3_ok,
    input wire                       f3_wait,
    input wire [                1:0] f3_cause,
    input wire [`BZ_RECALL_BITS-1:0] f3_recall_idx,
    input wire                       f3_alloc,
    input wire [    `BZ_GRANT_W-1:0] f3_grant,
    input wire [   `BZ_SNPCNT_W-1:0] f3_acks,
    input wire                       issue_fwd,
    input wire                       issue_take_db_line,
    input wire                       issue_job,
    input wire                       issue_rd,
    input wire                       issue_rd_buffer,
    input wire                       issue_ack,
    input wire                       issue_rsp,
    input wire                       issue_rsp_send_data,
    input wire                       issue_rsp_final,
    input wire                       issue_rsp_err,
    input wire                       issue_dat,
    input wire                       issue_fixed,
    input wire                       issue_send_data,
    input wire                       issue_io_wr,
    input wire                       issue_copy,
    input wire                       issue_atomic,
    input wire                       f3_fire_take_db_line,
    input wire                       f3_fire_job,
    input wire                       f3_fire_rd,
    input wire [   `BZ_TRK_BITS-1:0] f3_position,
    input wire                       f3_wake,
    input wire [   `BZ_SET_BITS-1:0] f3_tracker_set,
    input wire [   `BZ_SET_BITS-1:0] f2_set,

    // waiter bookkeeping
    input wire                       leave_valid,
    input wire [                1:0] leave_cause,
    input wire [   `BZ_TRK_BITS-1:0] leave_position,
    input wire                       release_event_valid,
    input wire [   `BZ_SET_BITS-1:0] release_event_set,
    input wire                       recall_done_valid,
    input wire [`BZ_RECALL_BITS-1:0] recall_done_idx,

    // events
    input wire evt_select,
    input wire evt_ack,
    input wire evt_fwded,
    input wire evt_data_home,
    input wire evt_wbb,
    input wire dat_select,
    input wire rd_done_select,
    input wire rd_done_err,
    input wire wr_accept_select,
    input wire [`BZ_IO_SLOTS-1:0] io_commit_ok,

    // port requests
    output wire request_lookup,
    output wire request_take_db_line,
    output wire request_job,
    output wire request_rd,
    output wire request_rsp,
    output wire request_send_data,
    output wire request_mem_write,
    output wire request_atomic_send,
    output wire request_atomic_exec,
    output wire request_atomic_result,
    output wire request_book,

    // state seen by the shared ports
    output wire                     vld,
    output wire [     `BZ_OP_W-1:0] op,
    output wire [`BZ_IO_SLOT_W-1:0] slot,
    output wire [   `BZ_KIND_W-1:0] kind,
    output wire [ `BZ_SET_BITS-1:0] set,
    output wire [  `BZ_GRANT_W-1:0] grant,

    output wire                    db_valid,
    output wire                    way_valid,
    output wire                    fwd,
    output wire                    rd_buffer,
    output wire                    rd_err,
    output wire                    rsp_send_data,
    output wire                    rsp_err,
    output wire                    rsp_final,
    output wire                    rsp_rcred,
    output wire                    rsp_need,
    output wire                    rsp_sync,
    output wire                    take_db_line_sent,
    output wire                    speculative_release,
    output wire                    fixed,
    output wire                    mem_write_keep,
    output wire                    io_rd,
    output wire                    io_wr,
    output wire                    drain,
    output wire                    rb_done,
    output wire                    free_credit,
    output wire                    lookup_remove,
    output wire                    waiter,
    output wire [             1:0] wait_cause,
    output wire [`BZ_TRK_BITS-1:0] wait_position,
    output wire                    block_way,
    output wire                    block_recall,
    output wire                    count_way,
    output wire                    expect_snp,
    output wire                    expect_snp_last,
    output wire                    expect_ack,
    output wire                    wb_owed
);

  localparam [1:0] WAIT_CAUSE_NONE = 2'd0;
  localparam [1:0] WAIT_CAUSE_WAY = 2'd1;
  localparam [1:0] WAIT_CAUSE_RECALL_ANY = 2'd2;
  localparam [1:0] WAIT_CAUSE_RECALL_LINE = 2'd3;
  localparam [1:0] DAT_FULL = 2'd2;


  // control
  reg                        vld_reg;
  reg                        go_reg;
  reg                        lookup_need_reg;
  reg                        lookup_in_flight_reg;
  reg                        lookup_remove_reg;
  reg  [                1:0] wait_cause_reg;
  reg  [   `BZ_TRK_BITS-1:0] wait_position_reg;
  reg                        way_valid_reg;
  reg                        fwd_reg;
  reg  [   `BZ_SNPCNT_W-1:0] acks_reg;
  reg                        take_db_line_need_reg;
  reg                        take_db_line_sent_reg;
  reg                        speculative_release_reg;
  reg                        db_valid_reg;
  reg                        job_need_reg;
  reg                        rd_need_reg;
  reg                        rd_buffer_reg;
  reg                        rd_pending_reg;
  reg                        rsp_need_reg;
  reg                        rsp_send_data_reg;
  reg                        rsp_final_reg;
  reg                        rsp_err_reg;
  reg                        credit_sent_reg;
  reg                        rb_done_reg;
  reg                        send_data_need_reg;
  reg  [                1:0] dat_count_reg;
  reg                        mem_write_need_reg;
  reg                        wr_accept_pending_reg;
  reg                        ack_need_reg;
  reg                        fixed_reg;
  reg                        keep_reg;
  reg                        dat_wait_reg;
  reg                        copy_reg;
  reg                        atomic_rd_reg;
  reg                        atomic_send_need_reg;
  reg                        atomic_send_sent_reg;
  reg                        atomic_exec_need_reg;
  reg                        atomic_exec_pending_reg;
  reg                        atomic_result_need_reg;

  // data
  reg  [       `BZ_OP_W-1:0] op_reg;
  reg  [  `BZ_IO_SLOT_W-1:0] slot_reg;
  reg  [     `BZ_KIND_W-1:0] kind_reg;
  reg                        reserve_reg;
  reg  [   `BZ_SET_BITS-1:0] set_reg;
  reg  [    `BZ_GRANT_W-1:0] grant_reg;

  reg  [`BZ_RECALL_BITS-1:0] wait_recall_idx_reg;
  reg                        rd_err_reg;

  wire                       member;
  wire                       f3_set_hit;
  wire                       leave_hit;
  wire                       wake;
  wire                       snp_evt;
  wire                       ack_evt;
  wire                       grant_finish;
  wire                       grant_free;
  wire                       done;
  wire                       f3_line_use;
  wire                       io_ok;
  wire                       data_in;

  // request kinds of the new transactions
  wire                       is_io_rd = (kind_reg == `BZ_KIND_IO) && (op_reg == `BZ_OP_IO_READ);
  wire                       is_io_wr = (kind_reg == `BZ_KIND_IO) && (op_reg != `BZ_OP_IO_READ);
  wire                       is_atomic = (kind_reg == `BZ_KIND_AGENT) && (op_reg == `BZ_OP_ATOMIC);
  wire                       is_drain = kind_reg == `BZ_KIND_DRAIN;
  wire                       is_sync = (kind_reg == `BZ_KIND_AGENT) && (op_reg == `BZ_OP_SYNC);
  wire                       is_cancel = is_drain && (op_reg == `BZ_OP_SYNC_CANCEL);
  wire                       is_word_op = is_sync || is_cancel;

  // waiter groups and wake-ups
  assign member = (wait_cause_reg == WAIT_CAUSE_WAY) || (wait_cause_reg == WAIT_CAUSE_RECALL_ANY);
  assign f3_set_hit = set_reg == f3_tracker_set;
  assign leave_hit = leave_valid && !f3_select && member && (wait_cause_reg == leave_cause) &&
                  ((wait_cause_reg == WAIT_CAUSE_RECALL_ANY) || f3_set_hit);
  assign wake = ((wait_cause_reg == WAIT_CAUSE_WAY) && release_event_valid && (release_event_set == set_reg) &&
                 (wait_position_reg == {`BZ_TRK_BITS{1'b0}})) ||
                ((wait_cause_reg == WAIT_CAUSE_RECALL_ANY) && recall_done_valid && (wait_position_reg == {`BZ_TRK_BITS{1'b0}})) ||
                ((wait_cause_reg == WAIT_CAUSE_RECALL_LINE) && recall_done_valid && (recall_done_idx == wait_recall_idx_reg)) ||
                (leave_hit && (leave_position == {`BZ_TRK_BITS{1'b0}}) &&
                 (wait_position_reg == {{(`BZ_TRK_BITS - 1) {1'b0}}, 1'b1}));

  assign snp_evt = evt_select && !evt_ack && (acks_reg != {`BZ_SNPCNT_W{1'b0}});
  assign ack_evt = evt_select && evt_ack;

  // the bookkeeping grant either frees the entry ahead of a final Comp or finishes the tracker
  assign grant_free = grant_book && !speculative_release_reg && rsp_need_reg;
  assign grant_finish = grant_book && !speculative_release_reg && !rsp_need_reg;

  // a line reserved ahead of the lookup result is kept only if that result asks for one
  assign f3_line_use = f3_select && !lookup_remove_reg && f3_ok && issue_take_db_line;

  // control state
  always @(posedge clk) begin
    if (!rst_n || grant_finish) begin
      vld_reg                 <= 1'b0;
      go_reg                  <= 1'b0;
      lookup_need_reg         <= 1'b0;
      lookup_in_flight_reg    <= 1'b0;
      lookup_remove_reg       <= 1'b0;
      wait_cause_reg          <= WAIT_CAUSE_NONE;
      wait_position_reg       <= {`BZ_TRK_BITS{1'b0}};
      way_valid_reg           <= 1'b0;
      fwd_reg                 <= 1'b0;
      take_db_line_need_reg   <= 1'b0;
      take_db_line_sent_reg   <= 1'b0;
      speculative_release_reg <= 1'b0;
      db_valid_reg            <= 1'b0;
      job_need_reg            <= 1'b0;
      rd_need_reg             <= 1'b0;
      rd_buffer_reg           <= 1'b0;
      rd_pending_reg          <= 1'b0;
      rsp_need_reg            <= 1'b0;
      rsp_send_data_reg       <= 1'b0;
      rsp_final_reg           <= 1'b0;
      rsp_err_reg             <= 1'b0;
      credit_sent_reg         <= 1'b0;
      rb_done_reg             <= 1'b0;
      send_data_need_reg      <= 1'b0;
      dat_count_reg           <= 2'd0;
      mem_write_need_reg      <= 1'b0;
      wr_accept_pending_reg   <= 1'b0;
      fixed_reg               <= 1'b0;
      keep_reg                <= 1'b0;
      dat_wait_reg            <= 1'b0;
      copy_reg                <= 1'b0;
      atomic_rd_reg           <= 1'b0;
      atomic_send_need_reg    <= 1'b0;
      atomic_send_sent_reg    <= 1'b0;
      atomic_exec_need_reg    <= 1'b0;
      atomic_exec_pending_reg <= 1'b0;
      atomic_result_need_reg  <= 1'b0;
    end else if (alloc) begin
      vld_reg              <= 1'b1;
      go_reg               <= alloc_go;
      lookup_need_reg      <= alloc_lookup_need;
      lookup_in_flight_reg <= alloc_lookup_in_flight;
      rsp_need_reg         <= alloc_rsp_need;
      rsp_final_reg        <= 1'b1;
      rsp_err_reg          <= 1'b1;
    end else if (vld_reg) begin
      // lookup issue
      if (grant_lookup) begin
        lookup_need_reg <= 1'b0;
        lookup_in_flight_reg <= 1'b1;
      end

      // lookup result
      if (f3_select) begin
        lookup_in_flight_reg <= 1'b0;
        if (lookup_remove_reg) begin
          if (f3_ok) begin
            lookup_remove_reg <= 1'b0;
          end else begin
            lookup_need_reg <= 1'b1;
          end
        end else if (f3_ok) begin
          go_reg                <= 1'b1;
          wait_cause_reg        <= WAIT_CAUSE_NONE;
          wait_position_reg     <= {`BZ_TRK_BITS{1'b0}};
          way_valid_reg         <= f3_alloc;
          fwd_reg               <= issue_fwd;
          take_db_line_need_reg <= issue_take_db_line;
          if (f3_fire_take_db_line) begin
            take_db_line_sent_reg <= 1'b1;
          end
          job_need_reg           <= issue_job && !f3_fire_job;
          rd_need_reg            <= issue_rd && !f3_fire_rd;
          rd_buffer_reg          <= issue_rd_buffer;
          rd_pending_reg         <= f3_fire_rd;
          send_data_need_reg     <= issue_send_data;
          rsp_need_reg           <= issue_rsp;
          rsp_send_data_reg      <= issue_rsp_send_data;
          rsp_final_reg          <= issue_rsp_final;
          rsp_err_reg            <= issue_rsp_err;
          mem_write_need_reg     <= issue_dat || issue_io_wr;
          dat_wait_reg           <= issue_dat;
          fixed_reg              <= issue_fixed;
          keep_reg               <= issue_io_wr;
          copy_reg               <= issue_copy;
          atomic_rd_reg          <= issue_atomic;
          atomic_send_need_reg   <= issue_atomic;
          atomic_exec_need_reg   <= issue_atomic;
          atomic_result_need_reg <= issue_atomic && is_atomic;
        end else if (f3_wait) begin
          wait_cause_reg  <= f3_cause;
          lookup_need_reg <= f3_wake;
          if (f3_cause != wait_cause_reg) begin
            wait_position_reg <= f3_position;
          end
        end else begin
          lookup_need_reg <= 1'b1;
        end
      end else begin
        if (leave_hit && (wait_position_reg > leave_position)) begin
          wait_position_reg <= wait_position_reg - 1'b1;
        end
        if (wake && !lookup_need_reg && !lookup_in_flight_reg) begin
          lookup_need_reg <= 1'b1;
        end
      end

      // snoop responses and acks
      if (snp_evt) begin
        if (evt_data_home) begin
          dat_wait_reg <= 1'b1;
          if (is_drain && !is_cancel) begin
            mem_write_need_reg <= 1'b1;
          end
        end
        // an owner with no copy leaves an i/o read to memory, and a copy surrendered from its
        // write-back buffer is also written to memory and the owner removed from the filter
        if (copy_reg) begin
          if (!evt_data_home) begin
            rd_need_reg <= 1'b1;
          end else if (evt_wbb) begin
            mem_write_need_reg <= 1'b1;
            keep_reg           <= 1'b1;
            lookup_need_reg    <= 1'b1;
            lookup_remove_reg  <= 1'b1;
          end
        end
        if (fwd_reg) begin
          if (!evt_fwded) begin
            rd_need_reg <= 1'b1;
          end
          if (evt_data_home && db_valid_reg) begin
            mem_write_need_reg <= 1'b1;
          end
          // an owner that answered from its write-back buffer leaves the entry
          if (evt_wbb && ((op_reg == `BZ_OP_RD_SHARED) || (op_reg == `BZ_OP_RD_ONCE))) begin
            lookup_need_reg   <= 1'b1;
            lookup_remove_reg <= 1'b1;
          end
        end
      end
      if (dat_select && (dat_count_reg != DAT_FULL)) begin
        dat_count_reg <= dat_count_reg + 1'b1;
      end
      if (rd_done_select) begin
        rd_pending_reg <= 1'b0;
        // a failed read skips an atomic, but a word operation still runs and reports the error
        if (rd_done_err && !is_word_op) begin
          atomic_exec_need_reg <= 1'b0;
        end
      end

      // atomics: memory read only when no dirty copy came back, then execute, write and answer
      if (atomic_rd_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) && !take_db_line_need_reg) begin
        atomic_rd_reg <= 1'b0;
        if (!dat_wait_reg) begin
          rd_need_reg <= 1'b1;
        end
      end
      if (grant_atomic_send) begin
        atomic_send_sent_reg <= 1'b1;
      end
      if (atomic_send_done) begin
        atomic_send_need_reg <= 1'b0;
        atomic_send_sent_reg <= 1'b0;
      end
      if (atomic_send_operand) begin
        rsp_need_reg <= 1'b1;
      end
      if (grant_atomic_exec) begin
        atomic_exec_need_reg <= 1'b0;
        atomic_exec_pending_reg <= 1'b1;
      end
      // a word operation writes the line only if the word changed or dirty data came back, and a
      // Sync then ends with a final Comp
      if (atomic_exec_done) begin
        atomic_exec_pending_reg <= 1'b0;
        mem_write_need_reg <= !is_word_op || atomic_exec_changed || dat_wait_reg;
        if (is_sync) begin
          rsp_need_reg      <= 1'b1;
          rsp_send_data_reg <= 1'b0;
          rsp_final_reg     <= 1'b1;
          rsp_err_reg       <= atomic_exec_err;
        end
      end
      if (grant_atomic_result) begin
        atomic_result_need_reg <= 1'b0;
      end
      if (wr_accept_select) begin
        wr_accept_pending_reg <= 1'b0;
      end

      // port grants
      if (grant_take_db_line || grant_speculative) begin
        take_db_line_sent_reg <= 1'b1;
      end
      if (take_db_line_done) begin
        take_db_line_sent_reg <= 1'b0;
        db_valid_reg          <= 1'b1;
        if (take_db_line_need_reg || f3_line_use) begin
          take_db_line_need_reg <= 1'b0;
        end else begin
          speculative_release_reg <= 1'b1;
        end
      end
      if (grant_book && speculative_release_reg) begin
        speculative_release_reg <= 1'b0;
        db_valid_reg            <= 1'b0;
      end
      if (grant_job) begin
        job_need_reg <= 1'b0;
      end
      if (grant_rd) begin
        rd_need_reg <= 1'b0;
        rd_pending_reg <= 1'b1;
      end
      if (grant_rsp) begin
        rsp_need_reg <= 1'b0;
        credit_sent_reg <= rsp_final_reg && reserve_reg;
      end
      if (grant_free) begin
        rb_done_reg   <= 1'b1;
        way_valid_reg <= 1'b0;
      end
      if (grant_send_data) begin
        send_data_need_reg <= 1'b0;
      end
      if (grant_mem_write) begin
        mem_write_need_reg <= 1'b0;
        wr_accept_pending_reg <= 1'b1;
        dat_wait_reg <= 1'b0;
        dat_count_reg <= 2'd0;
        // an i/o read keeps its line for the hand-over, and a set-aside line is never released
        if (!keep_reg || is_io_wr) begin
          db_valid_reg <= 1'b0;
        end
      end
    end
  end

  // ack count and completion ack, with the expectations to the response collector kept as
  // registers of their next values
  reg  [`BZ_SNPCNT_W-1:0] acks_next;
  reg                     ack_need_next;
  reg                     expect_snp_reg;
  reg                     expect_snp_last_reg;
  reg                     expect_ack_reg;
  wire                    vld_next = !grant_finish && (alloc || vld_reg);

  always @* begin
    acks_next     = acks_reg;
    ack_need_next = ack_need_reg;
    if (grant_finish) begin
      acks_next     = {`BZ_SNPCNT_W{1'b0}};
      ack_need_next = 1'b0;
    end else if (!alloc && vld_reg) begin
      if (f3_select && !lookup_remove_reg && f3_ok) begin
        acks_next     = f3_acks;
        ack_need_next = issue_ack;
      end
      if (snp_evt) begin
        acks_next = acks_reg - 1'b1;
      end
      if (ack_evt) begin
        ack_need_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acks_reg            <= {`BZ_SNPCNT_W{1'b0}};
      ack_need_reg        <= 1'b0;
      expect_snp_reg      <= 1'b0;
      expect_snp_last_reg <= 1'b0;
      expect_ack_reg      <= 1'b0;
    end else begin
      acks_reg            <= acks_next;
      ack_need_reg        <= ack_need_next;
      expect_snp_reg      <= vld_next && (acks_next != {`BZ_SNPCNT_W{1'b0}});
      expect_snp_last_reg <= acks_next == {{(`BZ_SNPCNT_W - 1) {1'b0}}, 1'b1};
      expect_ack_reg      <= vld_next && ack_need_next;
    end
  end

  // request fields and results
  always @(posedge clk) begin
    if (alloc) begin
      op_reg      <= alloc_op;
      slot_reg    <= alloc_slot;
      kind_reg    <= alloc_kind;
      reserve_reg <= alloc_reserve;
      set_reg     <= alloc_set;
    end
    if (f3_select && !lookup_remove_reg && f3_ok) begin
      grant_reg <= f3_grant;
    end
    if (f3_select && f3_wait) begin
      wait_recall_idx_reg <= f3_recall_idx;
    end
    if (alloc) begin
      rd_err_reg <= 1'b0;
    end else if (rd_done_select) begin
      rd_err_reg <= rd_done_err;
    end
  end

  // port requests
  assign request_lookup = vld_reg && lookup_need_reg;
  assign request_take_db_line = vld_reg && take_db_line_need_reg && !take_db_line_sent_reg && !speculative_release_reg;
  assign request_job = vld_reg && job_need_reg && !take_db_line_need_reg;
  assign request_rd = vld_reg && rd_need_reg && !take_db_line_need_reg && !mem_write_need_reg && !wr_accept_pending_reg;
  assign request_rsp = vld_reg && rsp_need_reg && !take_db_line_need_reg && !atomic_send_need_reg &&
                  ((acks_reg == {`BZ_SNPCNT_W{1'b0}}) || is_atomic || is_sync) && (!rsp_final_reg || rb_done_reg);
  assign request_send_data = vld_reg && send_data_need_reg && db_valid_reg && !take_db_line_need_reg && !rd_need_reg &&
                  !rd_pending_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}});
  assign io_ok = io_commit_ok[slot_reg];
  assign data_in = !dat_wait_reg || (dat_count_reg == DAT_FULL);
  assign request_mem_write = vld_reg && mem_write_need_reg && db_valid_reg && data_in &&
                  (!is_io_wr || ((acks_reg == {`BZ_SNPCNT_W{1'b0}}) && io_ok));
  assign request_atomic_send = vld_reg && atomic_send_need_reg && !atomic_send_sent_reg;
  assign request_atomic_exec = vld_reg && atomic_exec_need_reg && !atomic_rd_reg && !atomic_send_need_reg && db_valid_reg &&
                  !rd_need_reg && !rd_pending_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) && data_in;
  // a failed read skips the operation, so the result also waits for the operand slot and SendData,
  // and the atomic unit then parks it in that slot until AtomicData is in
  assign request_atomic_result = vld_reg && atomic_result_need_reg && !atomic_send_need_reg && !rsp_need_reg &&
                   !atomic_exec_need_reg && !atomic_exec_pending_reg && !atomic_rd_reg &&
                   !rd_need_reg && !rd_pending_reg && !mem_write_need_reg && !wr_accept_pending_reg &&
                   (acks_reg == {`BZ_SNPCNT_W{1'b0}});

  // a final Comp leaves only after its entry has been freed, so the reserved credit it carries
  // never finds the entry live
  assign done = vld_reg && go_reg && !lookup_need_reg && !lookup_in_flight_reg && (wait_cause_reg == WAIT_CAUSE_NONE) &&
                !take_db_line_need_reg && !take_db_line_sent_reg && !speculative_release_reg && !job_need_reg && !rd_need_reg && !rd_pending_reg &&
                !send_data_need_reg && !mem_write_need_reg && (acks_reg == {`BZ_SNPCNT_W{1'b0}}) &&
                !wr_accept_pending_reg && !ack_need_reg && !atomic_send_need_reg && !atomic_exec_need_reg && !atomic_exec_pending_reg &&
                !atomic_result_need_reg && !atomic_rd_reg && data_in;
  assign request_book = (vld_reg && speculative_release_reg) ||
                   (done && (!rsp_need_reg || (rsp_final_reg && !rb_done_reg)));

  assign vld = vld_reg;
  assign op = op_reg;
  assign slot = slot_reg;
  assign kind = kind_reg;
  assign set = set_reg;
  assign grant = grant_reg;

  assign db_valid = db_valid_reg;
  assign way_valid = way_valid_reg;
  assign fwd = fwd_reg;
  assign rd_buffer = rd_buffer_reg;
  assign rd_err = rd_err_reg;
  assign rsp_send_data = rsp_send_data_reg;
  assign rsp_err = rsp_err_reg;
  assign rsp_final = rsp_final_reg;
  assign rsp_rcred = rsp_final_reg && reserve_reg;
  assign rsp_need = rsp_need_reg;
  assign rsp_sync = is_sync && !rsp_send_data_reg && !rsp_err_reg;
  assign take_db_line_sent = take_db_line_sent_reg;
  assign speculative_release = speculative_release_reg;
  assign fixed = fixed_reg;
  assign mem_write_keep = keep_reg;
  assign io_rd = is_io_rd;
  assign io_wr = is_io_wr;
  assign drain = is_drain;
  assign rb_done = rb_done_reg;
  assign free_credit = reserve_reg && !credit_sent_reg;
  assign lookup_remove = lookup_remove_reg;
  assign waiter = member || lookup_remove_reg;
  assign wait_cause = wait_cause_reg;
  assign wait_position = wait_position_reg;
  assign block_way = vld_reg && (wait_cause_reg == WAIT_CAUSE_WAY) && (set_reg == f2_set);
  assign block_recall = vld_reg && (wait_cause_reg == WAIT_CAUSE_RECALL_ANY);
  assign count_way = vld_reg && (wait_cause_reg == WAIT_CAUSE_WAY) && f3_set_hit;
  assign expect_snp = expect_snp_reg;
  assign expect_snp_last = expect_snp_last_reg;
  assign expect_ack = expect_ack_reg;
  assign wb_owed = vld_reg && (kind_reg == `BZ_KIND_AGENT) && (op_reg == `BZ_OP_WRITEBACK) && dat_wait_reg &&
                   (dat_count_reg != DAT_FULL);

endmodule
