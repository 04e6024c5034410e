`include "bz_defs.vh"

module bz_resp_collect (
    input wire clk,
    input wire rst_n,

    // responses from ingress, one taken every cycle
    input  wire                 rsp_valid,
    output wire                 rsp_ready,
    input  wire [`BZ_RSP_W-1:0] rsp_flit,

    // trackers
    input  wire [   `BZ_TRK_N-1:0] expect_snp,
    input  wire [   `BZ_TRK_N-1:0] expect_snp_last,
    input  wire [   `BZ_TRK_N-1:0] expect_ack,
    output wire                    evt_valid,
    output wire [`BZ_TRK_BITS-1:0] evt_trk,
    output wire                    evt_ack,
    output wire                    evt_fwded,
    output wire                    evt_data_home,
    output wire                    evt_wbb,
    output wire [ `BZ_AGENT_W-1:0] evt_node,

    // recall entries
    input  wire [   `BZ_RECALL_N-1:0] recall_expect,
    output wire                       recall_rsp_valid,
    output wire [`BZ_RECALL_BITS-1:0] recall_rsp_idx,
    output wire [      `BZ_RSP_W-1:0] recall_rsp_flit,

    // returned shared credits
    output wire                   credit_return_valid,
    output wire [`BZ_AGENT_W-1:0] credit_return_agent,
    output wire [            2:0] credit_return_count,

    // dropped flits
    output wire                   proto_err,
    output wire [`BZ_AGENT_W-1:0] proto_err_node,
    output wire [ `BZ_MHID_W-1:0] proto_err_hid
);

  localparam TRK_BITS = `BZ_TRK_BITS;
  localparam [`BZ_MHID_W-1:0] RECALL_TAG = 1 << (`BZ_HID_W - 1 - `BZ_RECALL_BITS);

  reg evt_valid_reg;
  reg [`BZ_TRK_BITS-1:0] evt_trk_reg;
  reg evt_ack_reg;
  reg evt_fwded_reg;
  reg evt_data_home_reg;
  reg evt_wbb_reg;
  reg [`BZ_AGENT_W-1:0] evt_node_reg;
  reg recall_rsp_valid_reg;
  reg [`BZ_RECALL_BITS-1:0] recall_rsp_idx_reg;
  reg [`BZ_RSP_W-1:0] recall_rsp_flit_reg;
  reg credit_return_valid_reg;
  reg [`BZ_AGENT_W-1:0] credit_return_agent_reg;
  reg [2:0] credit_return_count_reg;
  reg proto_err_reg;
  reg [`BZ_AGENT_W-1:0] proto_err_node_reg;
  reg [`BZ_MHID_W-1:0] proto_err_hid_reg;

  wire [`BZ_RSPOP_W-1:0] op = rsp_flit[`BZ_RSP_OP];
  wire [`BZ_MHID_W-1:0] hid = rsp_flit[`BZ_RSP_HID];
  wire [TRK_BITS-1:0] trk = hid[TRK_BITS-1:0];
  wire [`BZ_RECALL_BITS-1:0] recall = hid[`BZ_RECALL_BITS-1:0];
  wire [2:0] count = rsp_flit[`BZ_RSP_COUNT];

  wire is_trk = (hid >> TRK_BITS) == {`BZ_MHID_W{1'b0}};
  wire is_recall = (hid >> `BZ_RECALL_BITS) == RECALL_TAG;
  wire is_snp_resp = op == `BZ_RSP_SNP_RESP;
  wire is_comp_ack = op == `BZ_RSP_COMP_ACK;
  wire is_credit_return = op == `BZ_RSP_CREDIT_RET;

  // the event registered last cycle has not reached its tracker yet
  wire last_snp = evt_valid_reg && !evt_ack_reg && (evt_trk_reg == trk) && expect_snp_last[trk];
  wire last_ack = evt_valid_reg && evt_ack_reg && (evt_trk_reg == trk);

  wire                    to_trk = rsp_valid && is_trk &&
                                   ((is_snp_resp && expect_snp[trk] && !last_snp) ||
                                    (is_comp_ack && expect_ack[trk] && !last_ack));
  wire to_recall = rsp_valid && is_recall && is_snp_resp && recall_expect[recall];
  wire to_credit = rsp_valid && is_credit_return && (count != 3'd0);

  assign rsp_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg           <= 1'b0;
      recall_rsp_valid_reg    <= 1'b0;
      credit_return_valid_reg <= 1'b0;
      proto_err_reg           <= 1'b0;
    end else begin
      evt_valid_reg           <= to_trk;
      recall_rsp_valid_reg    <= to_recall;
      credit_return_valid_reg <= to_credit;
      proto_err_reg           <= rsp_valid && !to_trk && !to_recall && !to_credit;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) begin
      evt_trk_reg             <= trk;
      evt_ack_reg             <= is_comp_ack;
      evt_fwded_reg           <= rsp_flit[`BZ_RSP_FWDED];
      evt_data_home_reg       <= rsp_flit[`BZ_RSP_DATA_HOME];
      evt_wbb_reg             <= rsp_flit[`BZ_RSP_WBB];
      evt_node_reg            <= rsp_flit[`BZ_RSP_NODE];
      recall_rsp_idx_reg      <= recall;
      recall_rsp_flit_reg     <= rsp_flit;
      credit_return_agent_reg <= rsp_flit[`BZ_RSP_NODE];
      credit_return_count_reg <= count;
      proto_err_node_reg      <= rsp_flit[`BZ_RSP_NODE];
      proto_err_hid_reg       <= hid;
    end
  end

  // outputs
  assign evt_valid           = evt_valid_reg;
  assign evt_trk             = evt_trk_reg;
  assign evt_ack             = evt_ack_reg;
  assign evt_fwded           = evt_fwded_reg;
  assign evt_data_home       = evt_data_home_reg;
  assign evt_wbb             = evt_wbb_reg;
  assign evt_node            = evt_node_reg;
  assign recall_rsp_valid    = recall_rsp_valid_reg;
  assign recall_rsp_idx      = recall_rsp_idx_reg;
  assign recall_rsp_flit     = recall_rsp_flit_reg;
  assign credit_return_valid = credit_return_valid_reg;
  assign credit_return_agent = credit_return_agent_reg;
  assign credit_return_count = credit_return_count_reg;
  assign proto_err           = proto_err_reg;
  assign proto_err_node      = proto_err_node_reg;
  assign proto_err_hid       = proto_err_hid_reg;

endmodule
