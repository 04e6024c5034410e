`include "bz_defs.vh"

module bz_mesh_egress_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_rsp_valid,
    input logic                 m_rsp_credit,
    input logic                 m_dat_valid,
    input logic                 m_dat_credit,
    input logic                 tracker_rsp_valid,
    input logic                 tracker_rsp_ready,
    input logic [`BZ_RSP_W-1:0] tracker_rsp_flit,
    input logic                 credit_rsp_valid,
    input logic                 credit_rsp_ready,
    input logic [`BZ_RSP_W-1:0] credit_rsp_flit,
    input logic                 stream_valid,
    input logic                 stream_ready,
    input logic [`BZ_DAT_W-1:0] stream_flit,
    input logic                 buffer_dat_valid,
    input logic                 buffer_dat_ready,
    input logic [`BZ_DAT_W-1:0] buffer_dat_flit,
    input logic                 atomic_dat_valid,
    input logic                 atomic_dat_ready,
    input logic [`BZ_DAT_W-1:0] atomic_dat_flit,
    input logic [          3:0] rsp_credit_reg,
    input logic [          3:0] dat_credit_reg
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
  a_rsp_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_credit |-> rsp_credit_reg != `BZ_LINK_CREDIT_MAX);
  a_dat_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_credit |-> dat_credit_reg != `BZ_LINK_CREDIT_MAX);

  // input streams hold until taken
  a_tracker_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_rsp_valid && !tracker_rsp_ready |=> tracker_rsp_valid && $stable(
      tracker_rsp_flit
  ));
  a_credit_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_rsp_valid && !credit_rsp_ready |=> credit_rsp_valid && $stable(
      credit_rsp_flit
  ));
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && !stream_ready |=> stream_valid && $stable(
      stream_flit
  ));
  a_buffer_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_dat_valid && !buffer_dat_ready |=> buffer_dat_valid && $stable(
      buffer_dat_flit
  ));

  a_atomic_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_dat_valid && !atomic_dat_ready |=> atomic_dat_valid && $stable(
      atomic_dat_flit
  ));

  // one grant per channel, and only with a link credit in hand
  a_rsp_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(tracker_rsp_ready && credit_rsp_ready));
  a_dat_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {stream_ready, buffer_dat_ready, atomic_dat_ready}
  ));
  a_rsp_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_rsp_ready || credit_rsp_ready |-> rsp_credit_reg != '0);
  a_dat_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_ready || buffer_dat_ready || atomic_dat_ready |-> dat_credit_reg != '0);

  // a started message keeps the data channel until its last beat
  a_dat_message_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && stream_ready && !stream_flit[`BZ_DAT_LAST] |=> !buffer_dat_ready && !atomic_dat_ready);
  a_buffer_dat_message_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_dat_valid && buffer_dat_ready && !buffer_dat_flit[`BZ_DAT_LAST] |=> !stream_ready && !atomic_dat_ready);

endmodule

bind bz_mesh_egress bz_mesh_egress_chk u_mesh_egress_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_rsp_valid      (m_rsp_valid),
    .m_rsp_credit     (m_rsp_credit),
    .m_dat_valid      (m_dat_valid),
    .m_dat_credit     (m_dat_credit),
    .tracker_rsp_valid(tracker_rsp_valid),
    .tracker_rsp_ready(tracker_rsp_ready),
    .tracker_rsp_flit (tracker_rsp_flit),
    .credit_rsp_valid (credit_rsp_valid),
    .credit_rsp_ready (credit_rsp_ready),
    .credit_rsp_flit  (credit_rsp_flit),
    .stream_valid     (stream_valid),
    .stream_ready     (stream_ready),
    .stream_flit      (stream_flit),
    .buffer_dat_valid (buffer_dat_valid),
    .buffer_dat_ready (buffer_dat_ready),
    .buffer_dat_flit  (buffer_dat_flit),
    .atomic_dat_valid (atomic_dat_valid),
    .atomic_dat_ready (atomic_dat_ready),
    .atomic_dat_flit  (atomic_dat_flit),
    .rsp_credit_reg   (rsp_credit_reg),
    .dat_credit_reg   (dat_credit_reg)
);
