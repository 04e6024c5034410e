`include "bz_defs.vh"

module bz_snoop_gen_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_valid,
    input logic                   job_ready,
    input logic [  `BZ_HID_W-1:0] job_hid,
    input logic [   `BZ_LA_W-1:0] job_la,
    input logic [`BZ_SNPOP_W-1:0] job_op,
    input logic                   recall_job_valid,
    input logic                   recall_job_ready,
    input logic [  `BZ_HID_W-1:0] recall_job_hid,
    input logic [   `BZ_LA_W-1:0] recall_job_la,
    input logic                   snp_valid,
    input logic [  `BZ_SNP_W-1:0] snp_flit,
    input logic                   snp_credit,
    input logic [            3:0] credit_reg,
    input logic [            2:0] count_reg,
    input logic                   send,
    input logic [`BZ_AGENT_W-1:0] pick_idx,
    input logic [ `BZ_AGENTS-1:0] excluded,
    input logic [ `BZ_AGENTS-1:0] source_sent
);

  localparam int DEPTH = 4;

  // snoops leave only with a link credit, and the counter never passes the link maximum
  int snp_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_held <= 0;
    end else begin
      snp_held <= snp_held + int'(snp_credit) - int'(snp_valid);
    end
  end

  a_snp_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid |-> snp_held > 0);
  a_snp_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_credit |-> credit_reg != `BZ_LINK_CREDIT_MAX);

  // job streams hold until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_hid
  ) && $stable(
      job_la
  ) && $stable(
      job_op
  ));
  a_recall_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_job_valid && !recall_job_ready |=> recall_job_valid && $stable(
      recall_job_hid
  ) && $stable(
      recall_job_la
  ));

  // one job enters per cycle and the fifo never overflows
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(job_valid && job_ready && recall_job_valid && recall_job_ready));
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 3'(DEPTH));

  // the requester is never snooped and no agent is snooped twice for one job
  a_not_excluded :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !excluded[pick_idx]);
  a_not_twice :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !source_sent[pick_idx]);
  a_snoop_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |=> snp_valid && snp_flit[`BZ_SNP_TGT] == $past(
      pick_idx
  ));

endmodule

bind bz_snoop_gen bz_snoop_gen_chk u_bz_snoop_gen_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job_hid         (job_hid),
    .job_la          (job_la),
    .job_op          (job_op),
    .recall_job_valid(recall_job_valid),
    .recall_job_ready(recall_job_ready),
    .recall_job_hid  (recall_job_hid),
    .recall_job_la   (recall_job_la),
    .snp_valid       (snp_valid),
    .snp_flit        (snp_flit),
    .snp_credit      (snp_credit),
    .credit_reg      (credit_reg),
    .count_reg       (count_reg),
    .send            (send),
    .pick_idx        (pick_idx),
    .excluded        (excluded),
    .source_sent     (source_sent)
);
