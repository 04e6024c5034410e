`include "bz_defs.vh"

module bz_mp_write_fv #(
    parameter PENDING_WRITE_N = 16,
    parameter PENDING_WRITE_IDX_W = 4
) (
    input wire clk,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input wire mem_write_valid,
    input wire [`BZ_HID_W-1:0] mem_write_hid,
    input wire [`BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr,
    input wire [`BZ_DB_W-1:0] mem_write_line,
    input wire mem_write_release,
    input wire recall_write_valid,
    input wire [`BZ_HID_W-1:0] recall_write_hid,
    input wire [`BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr,
    input wire [`BZ_DB_W-1:0] recall_write_line,
    input wire recall_write_release,

    input wire [`BZ_SLICE_ADDR_W-1:0] check_slice_addr,
    input wire [ PENDING_WRITE_N-1:0] hold_set,
    input wire [ PENDING_WRITE_N-1:0] hold_clear,

    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`BZ_HID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,

    input wire buffer_read_ready,
    input wire buffer_read_rvalid,
    input wire [`BZ_DATA_W-1:0] buffer_read_data,
    input wire [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam HID_W = `BZ_HID_W;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // the read side holds an entry only after parking a read on it, and it
  // parks only on an entry whose write is pending
  reg  [PENDING_WRITE_N-1:0] hold_reg;
  wire [PENDING_WRITE_N-1:0] pending_write_valid = u_write.pending_write_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) hold_reg <= {PENDING_WRITE_N{1'b0}};
    else hold_reg <= (hold_reg & ~hold_clear) | (hold_set & pending_write_valid);
  end

  wire mem_write_ready;
  wire recall_write_ready;
  wire wr_accept_valid;
  wire [HID_W-1:0] wr_accept_hid;
  wire wr_done_valid;
  wire [HID_W-1:0] wr_done_hid;
  wire wr_done_err;
  wire [`BZ_LA_W-1:0] wr_done_la;
  wire [PENDING_WRITE_N-1:0] check_match;
  wire [PENDING_WRITE_N-1:0] pending_write_pending;
  wire [PENDING_WRITE_N*SLICE_ADDR_W-1:0] pending_write_slice_addr_flat;
  wire [HID_W-1:0] m_axi_awid;
  wire [`BZ_PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [`BZ_DATA_W-1:0] m_axi_wdata;
  wire [`BZ_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire buffer_read_valid;
  wire [`BZ_DB_W-1:0] buffer_read_line;
  wire buffer_read_beat;
  wire buffer_read_release;

  bz_mp_write #(
      .PENDING_WRITE_N(PENDING_WRITE_N)
  ) u_write (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .slice_id                     (slice_id),
      .mem_write_valid              (mem_write_valid),
      .mem_write_ready              (mem_write_ready),
      .mem_write_hid                (mem_write_hid),
      .mem_write_slice_addr         (mem_write_slice_addr),
      .mem_write_line               (mem_write_line),
      .mem_write_release            (mem_write_release),
      .recall_write_valid           (recall_write_valid),
      .recall_write_ready           (recall_write_ready),
      .recall_write_hid             (recall_write_hid),
      .recall_write_slice_addr      (recall_write_slice_addr),
      .recall_write_line            (recall_write_line),
      .recall_write_release         (recall_write_release),
      .wr_accept_valid              (wr_accept_valid),
      .wr_accept_hid                (wr_accept_hid),
      .wr_done_valid                (wr_done_valid),
      .wr_done_hid                  (wr_done_hid),
      .wr_done_err                  (wr_done_err),
      .wr_done_la                   (wr_done_la),
      .check_slice_addr             (check_slice_addr),
      .check_match                  (check_match),
      .pending_write_pending        (pending_write_pending),
      .pending_write_hold           (hold_reg),
      .pending_write_slice_addr_flat(pending_write_slice_addr_flat),
      .m_axi_awid                   (m_axi_awid),
      .m_axi_awaddr                 (m_axi_awaddr),
      .m_axi_awlen                  (m_axi_awlen),
      .m_axi_awsize                 (m_axi_awsize),
      .m_axi_awburst                (m_axi_awburst),
      .m_axi_awvalid                (m_axi_awvalid),
      .m_axi_awready                (m_axi_awready),
      .m_axi_wdata                  (m_axi_wdata),
      .m_axi_wstrb                  (m_axi_wstrb),
      .m_axi_wlast                  (m_axi_wlast),
      .m_axi_wvalid                 (m_axi_wvalid),
      .m_axi_wready                 (m_axi_wready),
      .m_axi_bid                    (m_axi_bid),
      .m_axi_bresp                  (m_axi_bresp),
      .m_axi_bvalid                 (m_axi_bvalid),
      .m_axi_bready                 (m_axi_bready),
      .buffer_read_valid            (buffer_read_valid),
      .buffer_read_ready            (buffer_read_ready),
      .buffer_read_line             (buffer_read_line),
      .buffer_read_beat             (buffer_read_beat),
      .buffer_read_release          (buffer_read_release),
      .buffer_read_rvalid           (buffer_read_rvalid),
      .buffer_read_data             (buffer_read_data),
      .buffer_read_strb             (buffer_read_strb)
  );

  // design state
  wire [PENDING_WRITE_N-1:0] pending_write_busy = u_write.pending_write_busy;
  wire [PENDING_WRITE_N-1:0] b_match = u_write.pending_write_b_match;
  wire write_issue = u_write.issue;
  wire [PENDING_WRITE_IDX_W-1:0] write_idx = u_write.pending_write_free_idx;
  wire aw_valid = u_write.aw_valid_reg;
  wire [HID_W-1:0] aw_id = u_write.aw_id_reg;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  reg [HID_W-1:0] pending_write_hid[0:PENDING_WRITE_N-1];
  integer n;
  always @* begin
    for (n = 0; n < PENDING_WRITE_N; n = n + 1)
    pending_write_hid[n] = u_write.pending_write_hid_reg[n];
  end

  // address sent per table entry
  reg [PENDING_WRITE_N-1:0] aw_sent;
  integer e;
  integer f;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sent <= {PENDING_WRITE_N{1'b0}};
    end else begin
      for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
        if (aw_fire && pending_write_valid[e] && pending_write_hid[e] == m_axi_awid)
          aw_sent[e] <= 1'b1;
        if (b_fire && pending_write_valid[e] && pending_write_hid[e] == m_axi_bid)
          aw_sent[e] <= 1'b0;
      end
      if (write_issue) aw_sent[write_idx] <= 1'b0;
    end
  end

  // memory: B only for a write whose address was taken
  reg b_known;
  always @* begin
    b_known = 1'b0;
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      if (pending_write_valid[e] && aw_sent[e] && pending_write_hid[e] == m_axi_bid) b_known = 1'b1;
    end
  end

  always @* begin
    if (rst_n && m_axi_bvalid) assume (b_known);
  end

  // counts
  reg [4:0] aw_unsent_count;
  reg [4:0] aw_match_count;
  reg [4:0] b_match_count;
  reg id_clash;
  reg line_clash;
  always @* begin
    aw_unsent_count = 5'd0;
    aw_match_count = 5'd0;
    b_match_count = 5'd0;
    id_clash = 1'b0;
    line_clash = 1'b0;
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      if (pending_write_valid[e] && !aw_sent[e]) aw_unsent_count = aw_unsent_count + 5'd1;
      if (pending_write_valid[e] && !aw_sent[e] && pending_write_hid[e] == m_axi_awid)
        aw_match_count = aw_match_count + 5'd1;
      if (b_match[e]) b_match_count = b_match_count + 5'd1;
      for (f = 0; f < PENDING_WRITE_N; f = f + 1) begin
        if (e != f && pending_write_valid[e] && pending_write_valid[f] && pending_write_hid[e] == pending_write_hid[f])
          id_clash = 1'b1;
        if (e != f && pending_write_busy[e] && pending_write_busy[f] && pending_write_slice_addr_flat[e*SLICE_ADDR_W+:SLICE_ADDR_W] == pending_write_slice_addr_flat[f*SLICE_ADDR_W+:SLICE_ADDR_W])
          line_clash = 1'b1;
      end
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      write_id_unique : assert (!id_clash);
      write_line_unique : assert (!line_clash);
      write_address_once : assert (!aw_fire || aw_match_count == 5'd1);
      write_response_once : assert (!b_fire || b_match_count == 5'd1);
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
        if (pending_write_valid[e] && !aw_sent[e])
          assert (aw_valid && aw_id == pending_write_hid[e]);
        if (aw_sent[e]) assert (pending_write_valid[e]);
      end
      assert (aw_unsent_count == (aw_valid ? 5'd1 : 5'd0));
    end
  end

endmodule
