`include "bz_defs.vh"

module bz_trk_issue (
    input wire [   `BZ_ACT_W-1:0] f2_act,
    input wire [`BZ_SNPCNT_W-1:0] f2_snp_cnt,
    input wire [    `BZ_OP_W-1:0] req_op,

    output wire                    d_fwd,
    output wire                    d_tdb,
    output wire                    d_job,
    output wire                    d_rd,
    output wire                    d_rd_buf,
    output wire                    d_ack,
    output wire                    d_rsp,
    output wire                    d_rsp_sd,
    output wire                    d_rsp_final,
    output wire                    d_rsp_err,
    output wire                    d_dat,
    output wire [`BZ_SNPCNT_W-1:0] d_acks
);

  wire any_snoop;
  wire act_rd;
  wire act_fwd;
  wire act_inv_rd;
  wire act_inv_comp;
  wire act_send_data;
  wire act_comp;
  wire act_none;
  wire fwd_unique;

  assign any_snoop = f2_snp_cnt != {`BZ_SNPCNT_W{1'b0}};
  assign act_rd = f2_act == `BZ_ACT_RD;
  assign act_fwd = f2_act == `BZ_ACT_FWD;
  assign act_inv_rd = f2_act == `BZ_ACT_INV_RD;
  assign act_inv_comp = f2_act == `BZ_ACT_INV_COMP;
  assign act_send_data = f2_act == `BZ_ACT_SEND_DATA;
  assign act_comp = f2_act == `BZ_ACT_COMP;
  assign act_none = f2_act == `BZ_ACT_NONE;
  assign fwd_unique = (req_op == `BZ_OP_RD_UNIQUE) || (req_op == `BZ_OP_UPGRADE);

  // a forward for unique never brings data home, every other forward may
  assign d_fwd = act_fwd;
  assign d_job = act_fwd || ((act_inv_rd || act_inv_comp) && any_snoop);
  assign d_rd_buf = act_inv_rd && any_snoop;
  assign d_rd = act_rd || act_inv_rd;
  assign d_tdb = (act_fwd && !fwd_unique) || d_rd_buf || act_send_data;
  assign d_ack = act_rd || act_fwd || act_inv_rd || act_inv_comp;
  assign d_rsp = !(act_rd || act_fwd || act_inv_rd || act_none);
  assign d_rsp_sd = act_send_data;
  assign d_rsp_final = !(act_rd || act_fwd || act_inv_rd || act_inv_comp || act_send_data || act_none);
  assign d_rsp_err   = !(act_rd || act_fwd || act_inv_rd || act_inv_comp || act_send_data || act_comp ||
                         act_none);
  assign d_dat = act_send_data;
  assign d_acks      = act_fwd ? {{(`BZ_SNPCNT_W - 1) {1'b0}}, 1'b1} :
                       (act_inv_rd || act_inv_comp) ? f2_snp_cnt : {`BZ_SNPCNT_W{1'b0}};

endmodule
