`include "bz_defs.vh"

module bz_mp_write_fv #(
    parameter PW_N = 16,
    parameter PW_IDX_W = 4
) (
    input wire clk,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input wire twr_valid,
    input wire [`BZ_HID_W-1:0] twr_hid,
    input wire [`BZ_SLA_W-1:0] twr_sla,
    input wire [`BZ_DB_W-1:0] twr_line,
    input wire twr_release,
    input wire rwr_valid,
    input wire [`BZ_HID_W-1:0] rwr_hid,
    input wire [`BZ_SLA_W-1:0] rwr_sla,
    input wire [`BZ_DB_W-1:0] rwr_line,
    input wire rwr_release,

    input wire [`BZ_SLA_W-1:0] chk_sla,
    input wire [PW_N-1:0] hold_set,
    input wire [PW_N-1:0] hold_clear,

    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`BZ_HID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,

    input wire br_ready,
    input wire br_rvalid,
    input wire [`BZ_DATA_W-1:0] br_data,
    input wire [`BZ_STRB_W-1:0] br_strb
);

  localparam HID_W = `BZ_HID_W;
  localparam SLA_W = `BZ_SLA_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // the read side holds an entry only after parking a read on it, and it
  // parks only on an entry whose write is pending
  reg  [PW_N-1:0] hold_reg;
  wire [PW_N-1:0] pw_valid = u_write.pw_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) hold_reg <= {PW_N{1'b0}};
    else hold_reg <= (hold_reg & ~hold_clear) | (hold_set & pw_valid);
  end

  wire twr_ready;
  wire rwr_ready;
  wire wr_acc_valid;
  wire [HID_W-1:0] wr_acc_hid;
  wire wr_done_valid;
  wire [HID_W-1:0] wr_done_hid;
  wire wr_done_err;
  wire [`BZ_LA_W-1:0] wr_done_la;
  wire [PW_N-1:0] chk_match;
  wire [PW_N-1:0] pw_pending;
  wire [PW_N*SLA_W-1:0] pw_sla_flat;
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
  wire br_valid;
  wire [`BZ_DB_W-1:0] br_line;
  wire br_beat;
  wire br_release;

  bz_mp_write #(
      .PW_N(PW_N)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .twr_valid    (twr_valid),
      .twr_ready    (twr_ready),
      .twr_hid      (twr_hid),
      .twr_sla      (twr_sla),
      .twr_line     (twr_line),
      .twr_release  (twr_release),
      .rwr_valid    (rwr_valid),
      .rwr_ready    (rwr_ready),
      .rwr_hid      (rwr_hid),
      .rwr_sla      (rwr_sla),
      .rwr_line     (rwr_line),
      .rwr_release  (rwr_release),
      .wr_acc_valid (wr_acc_valid),
      .wr_acc_hid   (wr_acc_hid),
      .wr_done_valid(wr_done_valid),
      .wr_done_hid  (wr_done_hid),
      .wr_done_err  (wr_done_err),
      .wr_done_la   (wr_done_la),
      .chk_sla      (chk_sla),
      .chk_match    (chk_match),
      .pw_pending   (pw_pending),
      .pw_hold      (hold_reg),
      .pw_sla_flat  (pw_sla_flat),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .br_valid     (br_valid),
      .br_ready     (br_ready),
      .br_line      (br_line),
      .br_beat      (br_beat),
      .br_release   (br_release),
      .br_rvalid    (br_rvalid),
      .br_data      (br_data),
      .br_strb      (br_strb)
  );

  // design state
  wire [PW_N-1:0] pw_busy = u_write.pw_busy;
  wire [PW_N-1:0] b_match = u_write.pw_b_match;
  wire write_issue = u_write.issue;
  wire [PW_IDX_W-1:0] write_idx = u_write.pw_free_idx;
  wire aw_valid = u_write.aw_valid_reg;
  wire [HID_W-1:0] aw_id = u_write.aw_id_reg;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  reg [HID_W-1:0] pw_hid[0:PW_N-1];
  integer n;
  always @* begin
    for (n = 0; n < PW_N; n = n + 1) pw_hid[n] = u_write.pw_hid_reg[n];
  end

  // address sent per table entry
  reg [PW_N-1:0] aw_sent;
  integer e;
  integer f;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sent <= {PW_N{1'b0}};
    end else begin
      for (e = 0; e < PW_N; e = e + 1) begin
        if (aw_fire && pw_valid[e] && pw_hid[e] == m_axi_awid) aw_sent[e] <= 1'b1;
        if (b_fire && pw_valid[e] && pw_hid[e] == m_axi_bid) aw_sent[e] <= 1'b0;
      end
      if (write_issue) aw_sent[write_idx] <= 1'b0;
    end
  end

  // memory: B only for a write whose address was taken
  reg b_known;
  always @* begin
    b_known = 1'b0;
    for (e = 0; e < PW_N; e = e + 1) begin
      if (pw_valid[e] && aw_sent[e] && pw_hid[e] == m_axi_bid) b_known = 1'b1;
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
    for (e = 0; e < PW_N; e = e + 1) begin
      if (pw_valid[e] && !aw_sent[e]) aw_unsent_count = aw_unsent_count + 5'd1;
      if (pw_valid[e] && !aw_sent[e] && pw_hid[e] == m_axi_awid)
        aw_match_count = aw_match_count + 5'd1;
      if (b_match[e]) b_match_count = b_match_count + 5'd1;
      for (f = 0; f < PW_N; f = f + 1) begin
        if (e != f && pw_valid[e] && pw_valid[f] && pw_hid[e] == pw_hid[f]) id_clash = 1'b1;
        if (e != f && pw_busy[e] && pw_busy[f] && pw_sla_flat[e*SLA_W+:SLA_W] == pw_sla_flat[f*SLA_W+:SLA_W])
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
      for (e = 0; e < PW_N; e = e + 1) begin
        if (pw_valid[e] && !aw_sent[e]) assert (aw_valid && aw_id == pw_hid[e]);
        if (aw_sent[e]) assert (pw_valid[e]);
      end
      assert (aw_unsent_count == (aw_valid ? 5'd1 : 5'd0));
    end
  end

endmodule
