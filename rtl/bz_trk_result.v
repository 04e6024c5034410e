`include "bz_defs.vh"

module bz_trk_result #(
    parameter IDX_W   = `BZ_TRK_BITS,
    parameter SET_W   = `BZ_SET_BITS,
    parameter HISTORY = 4
) (
    // f3 result and entry read-out, one copy
    input wire                       f3_tracker,
    input wire [     `BZ_SFST_W-1:0] f3_status,
    input wire [`BZ_RECALL_BITS-1:0] f3_recall_idx,
    input wire [      `BZ_ACT_W-1:0] f3_action,
    input wire [   `BZ_SNPCNT_W-1:0] f3_snp_count,
    input wire [       `BZ_OP_W-1:0] f3_entry_op,
    input wire [     `BZ_KIND_W-1:0] f3_entry_kind,
    input wire [          SET_W-1:0] f3_entry_set,
    input wire [                1:0] f3_entry_wait_cause,
    input wire [          IDX_W-1:0] f3_entry_wait_position,
    input wire [          IDX_W-1:0] f3_entry_count_way,
    input wire [          IDX_W-1:0] f3_entry_count_recall,
    input wire                       f3_entry_lookup_remove,
    input wire                       f3_entry_line_busy,

    // wake-up events and their history
    input wire                               release_now,
    input wire [                  SET_W-1:0] release_now_set,
    input wire                               recall_done_valid,
    input wire [        `BZ_RECALL_BITS-1:0] recall_done_idx,
    input wire [                HISTORY-1:0] history_release,
    input wire [          HISTORY*SET_W-1:0] history_release_set,
    input wire [                HISTORY-1:0] history_recall,
    input wire [HISTORY*`BZ_RECALL_BITS-1:0] history_recall_idx,

    // output registers of the ports
    input wire take_db_line_slot,
    input wire any_take_db_line,
    input wire line_now,
    input wire rd_slot,
    input wire any_rd,
    input wire job_slot,
    input wire any_job,

    output wire                    f3_ok,
    output wire                    f3_is_wait,
    output reg  [             1:0] f3_cause,
    output wire                    f3_lookup,
    output wire [             1:0] f3_next_wait_cause,
    output wire                    leave_valid,
    output wire [             1:0] leave_cause,
    output wire [       IDX_W-1:0] leave_position,
    output wire [       IDX_W-1:0] join_position,
    output wire                    f3_wake,
    output wire                    f3_fire_take_db_line,
    output wire                    f3_fire_rd,
    output wire                    f3_fire_job,
    output wire                    issue_fwd,
    output wire                    issue_take_db_line,
    output wire                    issue_job,
    output wire                    issue_rd,
    output wire                    issue_rd_buffer,
    output wire                    issue_ack,
    output wire                    issue_rsp,
    output wire                    issue_rsp_send_data,
    output wire                    issue_rsp_final,
    output wire                    issue_rsp_err,
    output wire                    issue_dat,
    output wire                    issue_fixed,
    output wire [ `BZ_SNPOP_W-1:0] issue_snp_op,
    output wire                    issue_exclude,
    output wire                    issue_send_data,
    output wire                    issue_io_wr,
    output wire                    issue_copy,
    output wire                    issue_atomic,
    output wire [`BZ_SNPCNT_W-1:0] issue_acks
);

  localparam [1:0] WAIT_CAUSE_NONE = 2'd0;
  localparam [1:0] WAIT_CAUSE_WAY = 2'd1;
  localparam [1:0] WAIT_CAUSE_RECALL_ANY = 2'd2;
  localparam [1:0] WAIT_CAUSE_RECALL_LINE = 2'd3;

  // status
  always @* begin
    case (f3_status)
      `BZ_SFST_WAIT_WAY:         f3_cause = WAIT_CAUSE_WAY;
      `BZ_SFST_WAIT_RECALL_ANY:  f3_cause = WAIT_CAUSE_RECALL_ANY;
      `BZ_SFST_WAIT_RECALL_LINE: f3_cause = WAIT_CAUSE_RECALL_LINE;
      default:                   f3_cause = WAIT_CAUSE_NONE;
    endcase
  end

  assign f3_ok = f3_status == `BZ_SFST_OK;
  assign f3_is_wait = f3_cause != WAIT_CAUSE_NONE;
  assign f3_lookup = f3_tracker && !f3_entry_lookup_remove && f3_ok;

  bz_trk_issue u_issue (
      .f3_action          (f3_action),
      .f3_snp_count       (f3_snp_count),
      .req_op             (f3_entry_op),
      .req_kind           (f3_entry_kind),
      .issue_fwd          (issue_fwd),
      .issue_take_db_line (issue_take_db_line),
      .issue_job          (issue_job),
      .issue_rd           (issue_rd),
      .issue_rd_buffer    (issue_rd_buffer),
      .issue_ack          (issue_ack),
      .issue_rsp          (issue_rsp),
      .issue_rsp_send_data(issue_rsp_send_data),
      .issue_rsp_final    (issue_rsp_final),
      .issue_rsp_err      (issue_rsp_err),
      .issue_dat          (issue_dat),
      .issue_fixed        (issue_fixed),
      .issue_snp_op       (issue_snp_op),
      .issue_exclude      (issue_exclude),
      .issue_send_data    (issue_send_data),
      .issue_io_wr        (issue_io_wr),
      .issue_copy         (issue_copy),
      .issue_atomic       (issue_atomic),
      .issue_acks         (issue_acks)
  );

  // wait causes: leave, join position and wake-ups missed in flight
  wire member = (f3_entry_wait_cause == WAIT_CAUSE_WAY) || (f3_entry_wait_cause == WAIT_CAUSE_RECALL_ANY);
  wire [IDX_W-1:0] effective_position;

  assign f3_next_wait_cause = f3_entry_lookup_remove ? f3_entry_wait_cause :
                              f3_ok ? WAIT_CAUSE_NONE : f3_is_wait ? f3_cause : f3_entry_wait_cause;
  assign leave_valid = f3_tracker && !f3_entry_lookup_remove && member &&
                       (f3_ok || (f3_is_wait && (f3_cause != f3_entry_wait_cause)));
  assign leave_cause = f3_entry_wait_cause;
  assign leave_position = f3_entry_wait_position;
  assign join_position = (f3_cause == WAIT_CAUSE_WAY) ? f3_entry_count_way : f3_entry_count_recall;
  assign effective_position = (f3_cause == f3_entry_wait_cause) ? f3_entry_wait_position : join_position;

  reg     seen_way;
  reg     seen_recall_any;
  reg     seen_recall_line;
  integer h;

  always @* begin
    seen_way         = release_now && (release_now_set == f3_entry_set);
    seen_recall_any  = recall_done_valid;
    seen_recall_line = recall_done_valid && (recall_done_idx == f3_recall_idx);
    for (h = 0; h < HISTORY; h = h + 1) begin
      seen_way = seen_way || (history_release[h] && (history_release_set[h*SET_W+:SET_W] == f3_entry_set));
      seen_recall_any = seen_recall_any || history_recall[h];
      seen_recall_line = seen_recall_line ||
                      (history_recall[h] && (history_recall_idx[h*`BZ_RECALL_BITS+:`BZ_RECALL_BITS] == f3_recall_idx));
    end
  end

  assign f3_wake = ((f3_cause == WAIT_CAUSE_WAY) && seen_way && (effective_position == {IDX_W{1'b0}})) ||
                   ((f3_cause == WAIT_CAUSE_RECALL_ANY) && seen_recall_any && (effective_position == {IDX_W{1'b0}})) ||
                   ((f3_cause == WAIT_CAUSE_RECALL_LINE) && seen_recall_line);

  // f3 commands go straight into a free output register when no older request waits for it
  assign f3_fire_take_db_line = f3_lookup && issue_take_db_line && !f3_entry_line_busy && take_db_line_slot &&
                                !any_take_db_line;
  assign f3_fire_rd = f3_lookup && issue_rd && (!issue_rd_buffer || line_now) && rd_slot && !any_rd;
  assign f3_fire_job = f3_lookup && issue_job && (!issue_take_db_line || line_now) && job_slot && !any_job;

endmodule
