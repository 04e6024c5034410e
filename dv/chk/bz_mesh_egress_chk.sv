`include "bz_defs.vh"

module bz_mesh_egress_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_rsp_valid,
    input logic                 m_rsp_credit,
    input logic                 m_dat_valid,
    input logic                 m_dat_credit,
    input logic                 trsp_valid,
    input logic                 trsp_ready,
    input logic [`BZ_RSP_W-1:0] trsp_flit,
    input logic                 crsp_valid,
    input logic                 crsp_ready,
    input logic [`BZ_RSP_W-1:0] crsp_flit,
    input logic                 str_valid,
    input logic                 str_ready,
    input logic [`BZ_DAT_W-1:0] str_flit,
    input logic                 bdat_valid,
    input logic                 bdat_ready,
    input logic [`BZ_DAT_W-1:0] bdat_flit,
    input logic                 adat_valid,
    input logic                 adat_ready,
    input logic [`BZ_DAT_W-1:0] adat_flit,
    input logic [          3:0] rsp_crd_reg,
    input logic [          3:0] dat_crd_reg
);

  int rsp_held;
  int dat_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_held <= 0;
      dat_held <= 0;
    end else begin
      rsp_held <= rsp_held + int'(m_rsp_credit) - int'(m_rsp_valid);
      dat_held <= dat_held + int'(m_dat_credit) - int'(m_dat_valid);
    end
  end

  // counters never negative and never past the link maximum
  a_rsp_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_held > 0);
  a_dat_sent_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> dat_held > 0);
  a_rsp_crd_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_credit |-> rsp_crd_reg != `BZ_LINK_CRD_MAX);
  a_dat_crd_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_credit |-> dat_crd_reg != `BZ_LINK_CRD_MAX);

  // input streams hold until taken
  a_trsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trsp_valid && !trsp_ready |=> trsp_valid && $stable(
      trsp_flit
  ));
  a_crsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      crsp_valid && !crsp_ready |=> crsp_valid && $stable(
      crsp_flit
  ));
  a_str_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_valid && !str_ready |=> str_valid && $stable(
      str_flit
  ));
  a_bdat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdat_valid && !bdat_ready |=> bdat_valid && $stable(
      bdat_flit
  ));

  a_adat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      adat_valid && !adat_ready |=> adat_valid && $stable(
      adat_flit
  ));

  // one grant per channel, and only with a link credit in hand
  a_rsp_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(trsp_ready && crsp_ready));
  a_dat_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {str_ready, bdat_ready, adat_ready}
  ));
  a_rsp_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      trsp_ready || crsp_ready |-> rsp_crd_reg != '0);
  a_dat_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_ready || bdat_ready || adat_ready |-> dat_crd_reg != '0);

  // a started message keeps the data channel until its last beat
  a_dat_message_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_valid && str_ready && !str_flit[`BZ_DAT_LAST] |=> !bdat_ready && !adat_ready);
  a_bdat_message_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdat_valid && bdat_ready && !bdat_flit[`BZ_DAT_LAST] |=> !str_ready && !adat_ready);

endmodule

bind bz_mesh_egress bz_mesh_egress_chk u_mesh_egress_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_credit(m_rsp_credit),
    .m_dat_valid (m_dat_valid),
    .m_dat_credit(m_dat_credit),
    .trsp_valid  (trsp_valid),
    .trsp_ready  (trsp_ready),
    .trsp_flit   (trsp_flit),
    .crsp_valid  (crsp_valid),
    .crsp_ready  (crsp_ready),
    .crsp_flit   (crsp_flit),
    .str_valid   (str_valid),
    .str_ready   (str_ready),
    .str_flit    (str_flit),
    .bdat_valid  (bdat_valid),
    .bdat_ready  (bdat_ready),
    .bdat_flit   (bdat_flit),
    .adat_valid  (adat_valid),
    .adat_ready  (adat_ready),
    .adat_flit   (adat_flit),
    .rsp_crd_reg (rsp_crd_reg),
    .dat_crd_reg (dat_crd_reg)
);
