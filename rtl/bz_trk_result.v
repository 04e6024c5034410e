`include "bz_defs.vh"

module bz_trk_result #(
    parameter TB   = `BZ_TRK_BITS,
    parameter SB   = `BZ_SET_BITS,
    parameter HIST = 4
) (
    // f3 result and entry read-out, one copy
    input wire                       f3_trk,
    input wire [     `BZ_SFST_W-1:0] f3_status,
    input wire [`BZ_RECALL_BITS-1:0] f3_recall_idx,
    input wire [      `BZ_ACT_W-1:0] f3_act,
    input wire [   `BZ_SNPCNT_W-1:0] f3_snp_cnt,
    input wire [       `BZ_OP_W-1:0] f3s_op,
    input wire [     `BZ_KIND_W-1:0] f3s_kind,
    input wire [             SB-1:0] f3s_set,
    input wire [                1:0] f3s_wait_cause,
    input wire [             TB-1:0] f3s_wait_position,
    input wire [             TB-1:0] f3s_cnt_way,
    input wire [             TB-1:0] f3s_cnt_recall,
    input wire                       f3s_lookup_remove,
    input wire                       f3s_line_busy,

    // wake-up events and their history
    input wire                            rel_now,
    input wire [                  SB-1:0] rel_now_set,
    input wire                            recall_done_valid,
    input wire [     `BZ_RECALL_BITS-1:0] recall_done_idx,
    input wire [                HIST-1:0] hist_rel,
    input wire [             HIST*SB-1:0] hist_rel_set,
    input wire [                HIST-1:0] hist_recall,
    input wire [HIST*`BZ_RECALL_BITS-1:0] hist_recall_idx,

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
    output wire [          TB-1:0] leave_pos,
    output wire [          TB-1:0] join_pos,
    output wire                    f3_wake,
    output wire                    f3_fire_take_db_line,
    output wire                    f3_fire_rd,
    output wire                    f3_fire_job,
    output wire                    issue_fwd,
    output wire                    issue_take_db_line,
    output wire                    issue_job,
    output wire                    issue_rd,
    output wire                    issue_rd_buf,
    output wire                    issue_ack,
    output wire                    issue_rsp,
    output wire                    issue_rsp_sd,
    output wire                    issue_rsp_final,
    output wire                    issue_rsp_err,
    output wire                    issue_dat,
    output wire                    issue_fixed,
    output wire [ `BZ_SNPOP_W-1:0] issue_snp_op,
    output wire                    issue_excl,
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
  assign f3_lookup = f3_trk && !f3s_lookup_remove && f3_ok;

  bz_trk_issue u_issue (
      .f3_act            (f3_act),
      .f3_snp_cnt        (f3_snp_cnt),
      .req_op            (f3s_op),
      .req_kind          (f3s_kind),
      .issue_fwd         (issue_fwd),
      .issue_take_db_line(issue_take_db_line),
      .issue_job         (issue_job),
      .issue_rd          (issue_rd),
      .issue_rd_buf      (issue_rd_buf),
      .issue_ack         (issue_ack),
      .issue_rsp         (issue_rsp),
      .issue_rsp_sd      (issue_rsp_sd),
      .issue_rsp_final   (issue_rsp_final),
      .issue_rsp_err     (issue_rsp_err),
      .issue_dat         (issue_dat),
      .issue_fixed       (issue_fixed),
      .issue_snp_op      (issue_snp_op),
      .issue_excl        (issue_excl),
      .issue_send_data   (issue_send_data),
      .issue_io_wr       (issue_io_wr),
      .issue_copy        (issue_copy),
      .issue_atomic      (issue_atomic),
      .issue_acks        (issue_acks)
  );

  // wait causes: leave, join position and wake-ups missed in flight
  wire member = (f3s_wait_cause == WAIT_CAUSE_WAY) || (f3s_wait_cause == WAIT_CAUSE_RECALL_ANY);
  wire [TB-1:0] eff_pos;

  assign f3_next_wait_cause = f3s_lookup_remove ? f3s_wait_cause :
                              f3_ok ? WAIT_CAUSE_NONE : f3_is_wait ? f3_cause : f3s_wait_cause;
  assign leave_valid = f3_trk && !f3s_lookup_remove && member &&
                       (f3_ok || (f3_is_wait && (f3_cause != f3s_wait_cause)));
  assign leave_cause = f3s_wait_cause;
  assign leave_pos = f3s_wait_position;
  assign join_pos = (f3_cause == WAIT_CAUSE_WAY) ? f3s_cnt_way : f3s_cnt_recall;
  assign eff_pos = (f3_cause == f3s_wait_cause) ? f3s_wait_position : join_pos;

  reg     seen_way;
  reg     seen_recall_any;
  reg     seen_recall_line;
  integer h;

  always @* begin
    seen_way         = rel_now && (rel_now_set == f3s_set);
    seen_recall_any  = recall_done_valid;
    seen_recall_line = recall_done_valid && (recall_done_idx == f3_recall_idx);
    for (h = 0; h < HIST; h = h + 1) begin
      seen_way = seen_way || (hist_rel[h] && (hist_rel_set[h*SB+:SB] == f3s_set));
      seen_recall_any = seen_recall_any || hist_recall[h];
      seen_recall_line = seen_recall_line ||
                      (hist_recall[h] && (hist_recall_idx[h*`BZ_RECALL_BITS+:`BZ_RECALL_BITS] == f3_recall_idx));
    end
  end

  assign f3_wake = ((f3_cause == WAIT_CAUSE_WAY) && seen_way && (eff_pos == {TB{1'b0}})) ||
                   ((f3_cause == WAIT_CAUSE_RECALL_ANY) && seen_recall_any && (eff_pos == {TB{1'b0}})) ||
                   ((f3_cause == WAIT_CAUSE_RECALL_LINE) && seen_recall_line);

  // f3 commands go straight into a free output register when no older request waits for it
  assign f3_fire_take_db_line = f3_lookup && issue_take_db_line && !f3s_line_busy && take_db_line_slot &&
                                !any_take_db_line;
  assign f3_fire_rd = f3_lookup && issue_rd && (!issue_rd_buf || line_now) && rd_slot && !any_rd;
  assign f3_fire_job = f3_lookup && issue_job && (!issue_take_db_line || line_now) && job_slot && !any_job;

endmodule
