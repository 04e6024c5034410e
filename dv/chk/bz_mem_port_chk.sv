`include "bz_defs.vh"

module bz_mem_port_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       `BZ_HID_W-1:0] m_axi_awid,
    input logic [        `BZ_PA_W-1:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic [                 2:0] m_axi_awsize,
    input logic [                 1:0] m_axi_awburst,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [      `BZ_DATA_W-1:0] m_axi_wdata,
    input logic [      `BZ_STRB_W-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [       `BZ_HID_W-1:0] m_axi_bid,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic [       `BZ_HID_W-1:0] m_axi_arid,
    input logic [        `BZ_PA_W-1:0] m_axi_araddr,
    input logic [                 7:0] m_axi_arlen,
    input logic [                 2:0] m_axi_arsize,
    input logic [                 1:0] m_axi_arburst,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic [       `BZ_HID_W-1:0] m_axi_rid,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic                        rd_valid,
    input logic                        rd_ready,
    input logic [       `BZ_HID_W-1:0] rd_hid,
    input logic [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    input logic                        rd_done_valid,
    input logic [       `BZ_HID_W-1:0] rd_done_hid,
    input logic                        rd_done_err,
    input logic                        rd_err_valid,
    input logic                        wr_done_valid,
    input logic                        wr_done_err,
    input logic                        wr_err_valid,
    input logic                        mem_write_valid,
    input logic                        mem_write_ready,
    input logic [       `BZ_HID_W-1:0] mem_write_hid,
    input logic [`BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr,
    input logic                        recall_write_valid,
    input logic                        recall_write_ready,
    input logic [       `BZ_HID_W-1:0] recall_write_hid,
    input logic [`BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr,
    input logic                        stream_valid,
    input logic                        stream_ready,
    input logic [       `BZ_DAT_W-1:0] stream_flit,
    input logic                        buffer_write_valid,
    input logic                        buffer_write_ready,
    input logic [        `BZ_DB_W-1:0] buffer_write_line,
    input logic                        buffer_write_beat,
    input logic [      `BZ_DATA_W-1:0] buffer_write_data,
    input logic                        buffer_read_valid,
    input logic                        buffer_read_ready,
    input logic [        `BZ_DB_W-1:0] buffer_read_line,
    input logic                        buffer_read_beat,
    input logic                        buffer_read_rvalid,
    input logic                        spare_load,
    input logic                        spare_valid,
    input logic                        w_fifo_in_ready,
    input logic [                15:0] pending_write_valid,
    input logic [                15:0] pending_write_hold,
    input logic [                15:0] pending_write_b_match,
    input logic [                15:0] pending_write_check_match,
    input logic                        request_valid,
    input logic                        request_ready,
    input logic                        head_go,
    input logic                        head_park,
    input logic                        head_wait,
    input logic                        ar_free,
    input logic                        park_go,
    input logic [                15:0] park,
    input logic [                15:0] park_ready,
    input logic                        write_queue_issue,
    input logic [                15:0] pending_write_write_queue_match
);

  // axi channels hold until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // line bursts only
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == `BZ_AXI_LEN_LINE && m_axi_arsize == `BZ_AXI_SIZE_32B &&
          m_axi_arburst == `BZ_AXI_BURST_INCR && m_axi_araddr[`BZ_OFF_W-1:0] == '0);
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == `BZ_AXI_LEN_LINE && m_axi_awsize == `BZ_AXI_SIZE_32B &&
          m_axi_awburst == `BZ_AXI_BURST_INCR && m_axi_awaddr[`BZ_OFF_W-1:0] == '0);

  // one read per id in flight, and r only for ids in flight
  localparam int IDS = 1 << `BZ_HID_W;
  logic [IDS-1:0] rd_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= '0;
    end else begin
      if (rd_done_valid) begin
        rd_busy[rd_done_hid] <= 1'b0;
      end
      if (rd_valid && rd_ready) begin
        rd_busy[rd_hid] <= 1'b1;
      end
    end
  end

  a_rd_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> !rd_busy[rd_hid]);
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_busy[m_axi_rid]);

  // error pulses match the done reports
  a_rd_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rd_err_valid == (rd_done_valid && rd_done_err));
  a_wr_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_err_valid == (wr_done_valid && wr_done_err));

  // input streams hold until taken
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_hid
  ) && $stable(
      rd_slice_addr
  ));
  a_mem_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_write_valid && !mem_write_ready |=> mem_write_valid && $stable(
      mem_write_hid
  ) && $stable(
      mem_write_slice_addr
  ));
  a_recall_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_write_valid && !recall_write_ready |=> recall_write_valid && $stable(
      recall_write_hid
  ) && $stable(
      recall_write_slice_addr
  ));

  // output streams hold until taken
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && !stream_ready |=> stream_valid && $stable(
      stream_flit
  ));
  a_buffer_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write_valid && !buffer_write_ready |=> buffer_write_valid && $stable(
      buffer_write_line
  ) && $stable(
      buffer_write_beat
  ) && $stable(
      buffer_write_data
  ));
  a_buffer_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read_valid && !buffer_read_ready |=> buffer_read_valid && $stable(
      buffer_read_line
  ) && $stable(
      buffer_read_beat
  ));

  // fifos with reserved space never overflow
  a_skid_space :
  assert property (@(posedge clk) disable iff (!rst_n) spare_load |-> !spare_valid);
  a_w_space :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_rvalid |-> w_fifo_in_ready);

  // pending-write table: one entry per line, every b finds exactly its entry
  a_b_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> $onehot(
      pending_write_b_match
  ));
  a_b_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready);
  a_table_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pending_write_check_match
  ) && $onehot0(
      pending_write_write_queue_match
  ));
  a_issue_no_pending_line :
  assert property (@(posedge clk) disable iff (!rst_n) write_queue_issue |-> pending_write_write_queue_match == '0);
  a_issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_queue_issue |-> (pending_write_valid | pending_write_hold) != '1);
  a_read_no_pending_line :
  assert property (@(posedge clk) disable iff (!rst_n) head_go |-> pending_write_check_match == '0);

  // a parked read sits on a taken entry, and only a same-line read ever waits behind it
  a_park_on_taken_entry :
  assert property (@(posedge clk) disable iff (!rst_n) park == pending_write_hold);
  a_park_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) head_park |-> $onehot(
      pending_write_check_match & pending_write_valid
  ));
  a_head_waits_same_line_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request_ready |-> head_wait || !ar_free || park_go);
  a_parked_read_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) park_go |-> park_ready != '0);
  c_read_passes_parked :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && park != '0);
  c_two_parked :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(park));

endmodule

bind bz_mem_port bz_mem_port_chk u_mem_port_chk (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .m_axi_awid                     (m_axi_awid),
    .m_axi_awaddr                   (m_axi_awaddr),
    .m_axi_awlen                    (m_axi_awlen),
    .m_axi_awsize                   (m_axi_awsize),
    .m_axi_awburst                  (m_axi_awburst),
    .m_axi_awvalid                  (m_axi_awvalid),
    .m_axi_awready                  (m_axi_awready),
    .m_axi_wdata                    (m_axi_wdata),
    .m_axi_wstrb                    (m_axi_wstrb),
    .m_axi_wlast                    (m_axi_wlast),
    .m_axi_wvalid                   (m_axi_wvalid),
    .m_axi_wready                   (m_axi_wready),
    .m_axi_bid                      (m_axi_bid),
    .m_axi_bvalid                   (m_axi_bvalid),
    .m_axi_bready                   (m_axi_bready),
    .m_axi_arid                     (m_axi_arid),
    .m_axi_araddr                   (m_axi_araddr),
    .m_axi_arlen                    (m_axi_arlen),
    .m_axi_arsize                   (m_axi_arsize),
    .m_axi_arburst                  (m_axi_arburst),
    .m_axi_arvalid                  (m_axi_arvalid),
    .m_axi_arready                  (m_axi_arready),
    .m_axi_rid                      (m_axi_rid),
    .m_axi_rvalid                   (m_axi_rvalid),
    .m_axi_rready                   (m_axi_rready),
    .rd_valid                       (rd_valid),
    .rd_ready                       (rd_ready),
    .rd_hid                         (rd_hid),
    .rd_slice_addr                  (rd_slice_addr),
    .rd_done_valid                  (rd_done_valid),
    .rd_done_hid                    (rd_done_hid),
    .rd_done_err                    (rd_done_err),
    .rd_err_valid                   (rd_err_valid),
    .wr_done_valid                  (wr_done_valid),
    .wr_done_err                    (wr_done_err),
    .wr_err_valid                   (wr_err_valid),
    .mem_write_valid                (mem_write_valid),
    .mem_write_ready                (mem_write_ready),
    .mem_write_hid                  (mem_write_hid),
    .mem_write_slice_addr           (mem_write_slice_addr),
    .recall_write_valid             (recall_write_valid),
    .recall_write_ready             (recall_write_ready),
    .recall_write_hid               (recall_write_hid),
    .recall_write_slice_addr        (recall_write_slice_addr),
    .stream_valid                   (stream_valid),
    .stream_ready                   (stream_ready),
    .stream_flit                    (stream_flit),
    .buffer_write_valid             (buffer_write_valid),
    .buffer_write_ready             (buffer_write_ready),
    .buffer_write_line              (buffer_write_line),
    .buffer_write_beat              (buffer_write_beat),
    .buffer_write_data              (buffer_write_data),
    .buffer_read_valid              (buffer_read_valid),
    .buffer_read_ready              (buffer_read_ready),
    .buffer_read_line               (buffer_read_line),
    .buffer_read_beat               (buffer_read_beat),
    .buffer_read_rvalid             (buffer_read_rvalid),
    .spare_load                     (spare_load),
    .spare_valid                    (spare_valid_reg),
    .w_fifo_in_ready                (u_write.w_fifo_in_ready),
    .pending_write_valid            (u_write.pending_write_valid_reg),
    .pending_write_hold             (u_write.pending_write_hold),
    .pending_write_b_match          (u_write.pending_write_b_match),
    .pending_write_check_match      (u_write.pending_write_check_match),
    .request_valid                  (request_valid),
    .request_ready                  (request_ready),
    .head_go                        (head_go),
    .head_wait                      (head_wait),
    .head_park                      (head_park),
    .park_go                        (park_go),
    .ar_free                        (ar_free),
    .park                           (park_reg),
    .park_ready                     (park_ready),
    .write_queue_issue              (u_write.issue),
    .pending_write_write_queue_match(u_write.pending_write_write_queue_match)
);
