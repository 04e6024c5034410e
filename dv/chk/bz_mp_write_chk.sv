`include "bz_defs.vh"

module bz_mp_write_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  mem_write_valid,
    input logic                  mem_write_ready,
    input logic [ `BZ_HID_W-1:0] mem_write_hid,
    input logic [  `BZ_DB_W-1:0] mem_write_line,
    input logic                  recall_write_valid,
    input logic                  recall_write_ready,
    input logic [ `BZ_HID_W-1:0] recall_write_hid,
    input logic [  `BZ_DB_W-1:0] recall_write_line,
    input logic                  issue,
    input logic                  pick_recall,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [ `BZ_HID_W-1:0] m_axi_awid,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [`BZ_DATA_W-1:0] m_axi_wdata,
    input logic [`BZ_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  buffer_read_valid,
    input logic                  buffer_read_ready,
    input logic [  `BZ_DB_W-1:0] buffer_read_line,
    input logic                  buffer_read_beat,
    input logic                  buffer_read_rvalid,
    input logic [`BZ_DATA_W-1:0] buffer_read_data,
    input logic [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam int DEPTH = 16;
  localparam int POINTER_W = 4;

  wire mem_write_take = mem_write_valid && mem_write_ready;
  wire recall_write_take = recall_write_valid && recall_write_ready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;

  // what each requester handed over
  logic [`BZ_HID_W-1:0] tracker_hid;
  logic [`BZ_DB_W-1:0] tracker_line;
  logic [`BZ_HID_W-1:0] recall_hid;
  logic [`BZ_DB_W-1:0] recall_line;

  always_ff @(posedge clk) begin
    if (mem_write_take) begin
      tracker_hid  <= mem_write_hid;
      tracker_line <= mem_write_line;
    end
    if (recall_write_take) begin
      recall_hid  <= recall_write_hid;
      recall_line <= recall_write_line;
    end
  end

  // writes in issue order, one pointer for AW and one for W
  logic [`BZ_HID_W-1:0] job_hid[DEPTH];
  logic [`BZ_DB_W-1:0] job_line[DEPTH];
  logic [POINTER_W-1:0] job_wr;
  logic [POINTER_W-1:0] job_aw;
  logic [POINTER_W-1:0] job_w;
  logic w_beat;

  // buffer reads in order, with their data once it returns
  logic [`BZ_DB_W-1:0] read_line[DEPTH];
  logic read_beat[DEPTH];
  logic [`BZ_DATA_W-1:0] read_data[DEPTH];
  logic [`BZ_STRB_W-1:0] read_strb[DEPTH];
  logic [POINTER_W-1:0] read_wr;
  logic [POINTER_W-1:0] read_back;
  logic [POINTER_W-1:0] read_w;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr <= '0;
      job_aw <= '0;
      job_w <= '0;
      w_beat <= 1'b0;
      read_wr <= '0;
      read_back <= '0;
      read_w <= '0;
    end else begin
      if (issue) begin
        job_hid[job_wr] <= pick_recall ? recall_hid : tracker_hid;
        job_line[job_wr] <= pick_recall ? recall_line : tracker_line;
        job_wr <= job_wr + 1'b1;
      end
      if (aw_fire) job_aw <= job_aw + 1'b1;
      if (w_fire) begin
        w_beat <= !w_beat;
        read_w <= read_w + 1'b1;
        if (w_beat) job_w <= job_w + 1'b1;
      end
      if (buffer_read_fire) begin
        read_line[read_wr] <= buffer_read_line;
        read_beat[read_wr] <= buffer_read_beat;
        read_wr <= read_wr + 1'b1;
      end
      if (buffer_read_rvalid) begin
        read_data[read_back] <= buffer_read_data;
        read_strb[read_back] <= buffer_read_strb;
        read_back <= read_back + 1'b1;
      end
    end
  end

  // the data buffer answers every read in the next cycle, as the proof assumes
  a_env_read_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_fire |=> buffer_read_rvalid);
  a_env_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_rvalid |-> $past(
      buffer_read_fire
  ));

  // AW in issue order
  a_aw_issued :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> job_aw != job_wr);
  a_aw_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> m_axi_awid == job_hid[job_aw]);

  // W beats follow the same order, two per line, each the buffer half it names
  a_w_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> job_w != job_wr && read_w != read_back);
  a_w_last_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> m_axi_wlast == w_beat);
  a_w_beat_of_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> read_line[read_w] == job_line[job_w] && read_beat[read_w] == w_beat &&
          m_axi_wdata == read_data[read_w] && m_axi_wstrb == read_strb[read_w]);
  a_read_returns_once :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_rvalid |-> read_back != read_wr);
  a_order_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      POINTER_W'(job_wr - job_w) < POINTER_W'(DEPTH - 1) && POINTER_W'(read_wr - read_w) < POINTER_W'(DEPTH - 1));

endmodule

bind bz_mp_write bz_mp_write_chk u_mp_write_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .mem_write_valid   (mem_write_valid),
    .mem_write_ready   (mem_write_ready),
    .mem_write_hid     (mem_write_hid),
    .mem_write_line    (mem_write_line),
    .recall_write_valid(recall_write_valid),
    .recall_write_ready(recall_write_ready),
    .recall_write_hid  (recall_write_hid),
    .recall_write_line (recall_write_line),
    .issue             (issue),
    .pick_recall       (pick_recall),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .buffer_read_valid (buffer_read_valid),
    .buffer_read_ready (buffer_read_ready),
    .buffer_read_line  (buffer_read_line),
    .buffer_read_beat  (buffer_read_beat),
    .buffer_read_rvalid(buffer_read_rvalid),
    .buffer_read_data  (buffer_read_data),
    .buffer_read_strb  (buffer_read_strb)
);
