`include "bz_defs.vh"

module bz_resp_collect (
    input wire clk,
    input wire rst_n,

    // responses from ingress, one taken every cycle
    input  wire                 rsp_valid,
    output wire                 rsp_ready,
    input  wire [`BZ_RSP_W-1:0] rsp_flit,

    // trackers
    input  wire [   `BZ_TRK_N-1:0] exp_snp,
    input  wire [   `BZ_TRK_N-1:0] exp_snp_last,
    input  wire [   `BZ_TRK_N-1:0] exp_ack,
    output reg                     evt_valid,
    output reg  [`BZ_TRK_BITS-1:0] evt_trk,
    output reg                     evt_ack,
    output reg                     evt_fwded,
    output reg                     evt_data_home,
    output reg                     evt_wbb,

    // recall entries
    input  wire [   `BZ_RECALL_N-1:0] recall_expect,
    output reg                        recall_rsp_valid,
    output reg  [`BZ_RECALL_BITS-1:0] recall_rsp_idx,
    output reg  [      `BZ_RSP_W-1:0] recall_rsp_flit,

    // returned shared credits
    output reg                   credit_ret_valid,
    output reg [`BZ_AGENT_W-1:0] credit_ret_agent,
    output reg [            2:0] credit_ret_count,

    // dropped flits
    output reg                   proto_err,
    output reg [`BZ_AGENT_W-1:0] proto_err_node,
    output reg [ `BZ_MHID_W-1:0] proto_err_hid
);

  localparam TB = `BZ_TRK_BITS;
  localparam [`BZ_MHID_W-1:0] RECALL_TAG = 1 << (`BZ_HID_W - 1 - `BZ_RECALL_BITS);

  wire [`BZ_RSPOP_W-1:0] op = rsp_flit[`BZ_RSP_OP];
  wire [`BZ_MHID_W-1:0] hid = rsp_flit[`BZ_RSP_HID];
  wire [TB-1:0] trk = hid[TB-1:0];
  wire [`BZ_RECALL_BITS-1:0] recall = hid[`BZ_RECALL_BITS-1:0];
  wire [2:0] count = rsp_flit[`BZ_RSP_COUNT];

  wire is_trk = (hid >> TB) == {`BZ_MHID_W{1'b0}};
  wire is_recall = (hid >> `BZ_RECALL_BITS) == RECALL_TAG;
  wire is_snp_resp = op == `BZ_RSP_SNP_RESP;
  wire is_comp_ack = op == `BZ_RSP_COMP_ACK;
  wire is_credit_ret = op == `BZ_RSP_CREDIT_RET;

  // the event registered last cycle has not reached its tracker yet
  wire last_snp = evt_valid && !evt_ack && (evt_trk == trk) && exp_snp_last[trk];
  wire last_ack = evt_valid && evt_ack && (evt_trk == trk);

  wire                    to_trk = rsp_valid && is_trk &&
                                   ((is_snp_resp && exp_snp[trk] && !last_snp) ||
                                    (is_comp_ack && exp_ack[trk] && !last_ack));
  wire to_recall = rsp_valid && is_recall && is_snp_resp && recall_expect[recall];
  wire to_credit = rsp_valid && is_credit_ret && (count != 3'd0);

  assign rsp_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid        <= 1'b0;
      recall_rsp_valid <= 1'b0;
      credit_ret_valid <= 1'b0;
      proto_err        <= 1'b0;
    end else begin
      evt_valid        <= to_trk;
      recall_rsp_valid <= to_recall;
      credit_ret_valid <= to_credit;
      proto_err        <= rsp_valid && !to_trk && !to_recall && !to_credit;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) begin
      evt_trk          <= trk;
      evt_ack          <= is_comp_ack;
      evt_fwded        <= rsp_flit[`BZ_RSP_FWDED];
      evt_data_home    <= rsp_flit[`BZ_RSP_DATA_HOME];
      evt_wbb          <= rsp_flit[`BZ_RSP_WBB];
      recall_rsp_idx   <= recall;
      recall_rsp_flit  <= rsp_flit;
      credit_ret_agent <= rsp_flit[`BZ_RSP_NODE];
      credit_ret_count <= count;
      proto_err_node   <= rsp_flit[`BZ_RSP_NODE];
      proto_err_hid    <= hid;
    end
  end

endmodule
