`include "bz_defs.vh"

module bz_io_port_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        s_axi_awvalid,
    input logic                        s_axi_awready,
    input logic                        s_axi_wvalid,
    input logic                        s_axi_wready,
    input logic [      `BZ_IOID_W-1:0] s_axi_bid,
    input logic [                 1:0] s_axi_bresp,
    input logic                        s_axi_bvalid,
    input logic                        s_axi_bready,
    input logic                        s_axi_arvalid,
    input logic                        s_axi_arready,
    input logic [      `BZ_IOID_W-1:0] s_axi_rid,
    input logic [      `BZ_DATA_W-1:0] s_axi_rdata,
    input logic [                 1:0] s_axi_rresp,
    input logic                        s_axi_rlast,
    input logic                        s_axi_rvalid,
    input logic                        s_axi_rready,
    input logic                        io_valid,
    input logic                        io_ready,
    input logic [`BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    input logic [        `BZ_PL_W-1:0] io_payload,
    input logic                        io_commit_valid,
    input logic                        io_rdy_valid,
    input logic                        io_write_valid,
    input logic                        io_write_ready,
    input logic [        `BZ_DB_W-1:0] io_write_line,
    input logic                        io_write_beat,
    input logic [      `BZ_DATA_W-1:0] io_write_data,
    input logic [      `BZ_STRB_W-1:0] io_write_strb,
    input logic                        io_clear_valid,
    input logic [        `BZ_DB_W-1:0] io_clear_line,
    input logic                        io_read_valid,
    input logic                        io_read_ready,
    input logic [        `BZ_DB_W-1:0] io_read_line,
    input logic                        io_read_beat,
    input logic                        io_read_rvalid,
    input logic                        io_release_valid,
    input logic [        `BZ_DB_W-1:0] io_release_line,
    input logic                        io_err_valid,
    input logic [     `BZ_IO_SLOT_W:0] used_reg,
    input logic                        err_held_reg,
    input logic                        r_push,
    input logic                        r_push_err,
    input logic                        r_push_ready,
    input logic                        w_skid_valid
);

  localparam logic [`BZ_DB_W-1:0] IO_BASE = `BZ_DB_IO_BASE;

  // reset and initialization
  a_reset_outputs_low :
  assert property (@(posedge clk) !rst_n |=> !s_axi_awready && !s_axi_wready && !s_axi_arready &&
      !s_axi_bvalid && !s_axi_rvalid && !io_valid && !io_write_valid && !io_read_valid && !io_clear_valid &&
      !io_release_valid && !io_err_valid);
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
      io_slice_addr
  ) && $stable(
      io_payload
  ));
  a_io_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_write_valid && !io_write_ready |=> io_write_valid && $stable(
      io_write_line
  ) && $stable(
      io_write_beat
  ) && $stable(
      io_write_data
  ) && $stable(
      io_write_strb
  ));
  a_io_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_read_valid && !io_read_ready |=> io_read_valid && $stable(
      io_read_line
  ) && $stable(
      io_read_beat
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
      used_reg == '0 |-> !io_commit_valid && !io_rdy_valid);
  a_write_lines_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!io_write_valid || io_write_line >= IO_BASE) && (!io_clear_valid || io_clear_line >= IO_BASE));
  a_read_lines_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!io_read_valid || io_read_line < IO_BASE) && (!io_release_valid || io_release_line < IO_BASE));
  a_io_read_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) io_read_rvalid |-> $past(
      io_read_valid && io_read_ready
  ));

  // every data beat returns in the read stage's wake, and the r fifo has room for it
  a_r_push_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) io_read_rvalid == (r_push && !r_push_err));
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
  cover property (@(posedge clk) disable iff (!rst_n) (s_axi_rvalid && s_axi_rready) [* 8]);
  c_w_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (s_axi_wvalid && s_axi_wready) [* 8]);
  c_slverr_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rready && s_axi_rresp == `BZ_AXI_RESP_SLVERR);

endmodule

bind bz_io_port bz_io_port_chk u_io_port_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_bid       (s_axi_bid),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_rid       (s_axi_rid),
    .s_axi_rdata     (s_axi_rdata),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .io_valid        (io_valid),
    .io_ready        (io_ready),
    .io_slice_addr   (io_slice_addr),
    .io_payload      (io_payload),
    .io_commit_valid (io_commit_valid),
    .io_rdy_valid    (io_rdy_valid),
    .io_write_valid  (io_write_valid),
    .io_write_ready  (io_write_ready),
    .io_write_line   (io_write_line),
    .io_write_beat   (io_write_beat),
    .io_write_data   (io_write_data),
    .io_write_strb   (io_write_strb),
    .io_clear_valid  (io_clear_valid),
    .io_clear_line   (io_clear_line),
    .io_read_valid   (io_read_valid),
    .io_read_ready   (io_read_ready),
    .io_read_line    (io_read_line),
    .io_read_beat    (io_read_beat),
    .io_read_rvalid  (io_read_rvalid),
    .io_release_valid(io_release_valid),
    .io_release_line (io_release_line),
    .io_err_valid    (io_err_valid),
    .used_reg        (used_reg),
    .err_held_reg    (err_held_reg),
    .r_push          (u_rd.return_valid_reg),
    .r_push_err      (u_rd.return_err_reg),
    .r_push_ready    (u_rd.r_in_ready),
    .w_skid_valid    (u_wr.skid_valid_reg)
);
