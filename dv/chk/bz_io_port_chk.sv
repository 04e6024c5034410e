`include "bz_defs.vh"

module bz_io_port_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [ `BZ_IOID_W-1:0] s_axi_bid,
    input logic [            1:0] s_axi_bresp,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [ `BZ_IOID_W-1:0] s_axi_rid,
    input logic [ `BZ_DATA_W-1:0] s_axi_rdata,
    input logic [            1:0] s_axi_rresp,
    input logic                   s_axi_rlast,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,
    input logic                   io_valid,
    input logic                   io_ready,
    input logic [  `BZ_SLA_W-1:0] io_sla,
    input logic [   `BZ_PL_W-1:0] io_payload,
    input logic                   io_cmt_valid,
    input logic                   io_rdy_valid,
    input logic                   iow_valid,
    input logic                   iow_ready,
    input logic [   `BZ_DB_W-1:0] iow_line,
    input logic                   iow_beat,
    input logic [ `BZ_DATA_W-1:0] iow_data,
    input logic [ `BZ_STRB_W-1:0] iow_strb,
    input logic                   ioclr_valid,
    input logic [   `BZ_DB_W-1:0] ioclr_line,
    input logic                   ior_valid,
    input logic                   ior_ready,
    input logic [   `BZ_DB_W-1:0] ior_line,
    input logic                   ior_beat,
    input logic                   ior_rvalid,
    input logic                   iorel_valid,
    input logic [   `BZ_DB_W-1:0] iorel_line,
    input logic                   io_err_valid,
    input logic [`BZ_IO_SLOT_W:0] used_reg,
    input logic                   err_held_reg,
    input logic                   r_push,
    input logic                   r_push_err,
    input logic                   r_push_ready,
    input logic                   w_skid_valid
);

  localparam logic [`BZ_DB_W-1:0] IO_BASE = `BZ_DB_IO_BASE;

  // reset and initialization
  a_reset_outputs_low :
  assert property (@(posedge clk) !rst_n |=> !s_axi_awready && !s_axi_wready && !s_axi_arready &&
      !s_axi_bvalid && !s_axi_rvalid && !io_valid && !iow_valid && !ior_valid && !ioclr_valid &&
      !iorel_valid && !io_err_valid);
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |=> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  // handshakes held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  a_io_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_valid && !io_ready |=> io_valid && $stable(
      io_sla
  ) && $stable(
      io_payload
  ));
  a_iow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      iow_valid && !iow_ready |=> iow_valid && $stable(
      iow_line
  ) && $stable(
      iow_beat
  ) && $stable(
      iow_data
  ) && $stable(
      iow_strb
  ));
  a_ior_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ior_valid && !ior_ready |=> ior_valid && $stable(
      ior_line
  ) && $stable(
      ior_beat
  ));

  // entries and lines
  a_entry_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_valid |-> io_payload[`BZ_PL_KIND] == `BZ_KIND_IO && io_payload[`BZ_PL_ERR] == `BZ_ERR_NONE &&
      io_payload[`BZ_PL_TXN] == '0 && io_payload[9:7] == '0 &&
      (io_payload[`BZ_PL_OP] == `BZ_OP_IO_READ || io_payload[`BZ_PL_OP] == `BZ_OP_IO_WRITE ||
       io_payload[`BZ_PL_OP] == `BZ_OP_IO_WRITE_PART));
  a_entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg <= `BZ_RB_IO_N);
  a_entry_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_reg == '0 |-> !io_cmt_valid && !io_rdy_valid);
  a_write_lines_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!iow_valid || iow_line >= IO_BASE) && (!ioclr_valid || ioclr_line >= IO_BASE));
  a_read_lines_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ior_valid || ior_line < IO_BASE) && (!iorel_valid || iorel_line < IO_BASE));
  a_ior_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ior_rvalid |-> $past(
      ior_valid && ior_ready
  ));

  // every data beat returns in the read stage's wake, and the r fifo has room for it
  a_r_push_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) ior_rvalid == (r_push && !r_push_err));
  a_r_room_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_push |-> r_push_ready);
  a_w_skid_blocks_ready :
  assert property (@(posedge clk) disable iff (!rst_n) w_skid_valid |-> !s_axi_wready);

  c_b_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) (s_axi_bvalid && !s_axi_bready) [* 100]);
  c_r_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) (s_axi_rvalid && !s_axi_rready) [* 100]);
  c_entries_full :
  cover property (@(posedge clk) disable iff (!rst_n) used_reg == `BZ_RB_IO_N);
  c_two_errors_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) err_held_reg);
  c_w_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) w_skid_valid);
  c_r_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid && s_axi_rready) [* 8]);
  c_w_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      (s_axi_wvalid && s_axi_wready) [* 8]);
  c_slverr_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rready && s_axi_rresp == `BZ_AXI_RESP_SLVERR);

endmodule

bind bz_io_port bz_io_port_chk u_io_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .io_valid     (io_valid),
    .io_ready     (io_ready),
    .io_sla       (io_sla),
    .io_payload   (io_payload),
    .io_cmt_valid (io_cmt_valid),
    .io_rdy_valid (io_rdy_valid),
    .iow_valid    (iow_valid),
    .iow_ready    (iow_ready),
    .iow_line     (iow_line),
    .iow_beat     (iow_beat),
    .iow_data     (iow_data),
    .iow_strb     (iow_strb),
    .ioclr_valid  (ioclr_valid),
    .ioclr_line   (ioclr_line),
    .ior_valid    (ior_valid),
    .ior_ready    (ior_ready),
    .ior_line     (ior_line),
    .ior_beat     (ior_beat),
    .ior_rvalid   (ior_rvalid),
    .iorel_valid  (iorel_valid),
    .iorel_line   (iorel_line),
    .io_err_valid (io_err_valid),
    .used_reg     (used_reg),
    .err_held_reg (err_held_reg),
    .r_push       (u_rd.fly_reg),
    .r_push_err   (u_rd.fly_err_reg),
    .r_push_ready (u_rd.r_in_ready),
    .w_skid_valid (u_wr.skid_valid_reg)
);
