`include "bz_defs.vh"

module bz_mp_kept_fv #(
    parameter PW_N = 16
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
    input wire [`BZ_HID_W-1:0] hid_choice,

    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`BZ_HID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,

    input wire br_ready,
    input wire br_rvalid
);

  localparam HID_W = `BZ_HID_W;
  localparam SLA_W = `BZ_SLA_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // the writes of one home id, chosen freely in reset, are followed
  reg [HID_W-1:0] hid;
  always @(posedge clk) if (!rst_n) hid <= hid_choice;

  wire twr_ready;
  wire rwr_ready;
  wire wr_acc_valid;
  wire [HID_W-1:0] wr_acc_hid;
  wire wr_read_valid;
  wire [HID_W-1:0] wr_read_hid;
  wire wr_done_valid;
  wire [HID_W-1:0] wr_done_hid;
  wire wr_done_err;
  wire [`BZ_LA_W-1:0] wr_done_la;
  wire wr_err_valid;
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
      .wr_read_valid(wr_read_valid),
      .wr_read_hid  (wr_read_hid),
      .wr_done_valid(wr_done_valid),
      .wr_done_hid  (wr_done_hid),
      .wr_done_err  (wr_done_err),
      .wr_done_la   (wr_done_la),
      .wr_err_valid (wr_err_valid),
      .chk_sla      (chk_sla),
      .chk_match    (chk_match),
      .pw_pending   (pw_pending),
      .pw_hold      ({PW_N{1'b0}}),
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
      .br_data      ({`BZ_DATA_W{1'b0}}),
      .br_strb      ({`BZ_STRB_W{1'b0}})
  );

  wire twr_take = twr_valid && twr_ready;
  wire rwr_take = rwr_valid && rwr_ready;
  wire br_fire = br_valid && br_ready;

  // reads still owed per line
  localparam LINES = 1 << `BZ_DB_W;
  wire [2*LINES-1:0] owed;
  genvar g;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      reg [1:0] count_reg;
      always @(posedge clk) begin
        if (!rst_n) count_reg <= 2'd0;
        else if ((twr_take && twr_line == g) || (rwr_take && rwr_line == g)) count_reg <= 2'd2;
        else if (br_fire && br_line == g && count_reg != 2'd0) count_reg <= count_reg - 2'd1;
      end
      assign owed[2*g+:2] = count_reg;
    end
  endgenerate

  // the followed home id and its write, from hand-over to its accept report
  reg pend_reg;
  reg keep_reg;
  reg [`BZ_DB_W-1:0] line_reg;
  wire follow_twr = twr_take && twr_hid == hid;
  wire follow_rwr = rwr_take && rwr_hid == hid;
  wire [1:0] owed_line = owed[2*line_reg+:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
    end else begin
      if ((wr_acc_valid && wr_acc_hid == hid) || (wr_read_valid && wr_read_hid == hid))
        pend_reg <= 1'b0;
      if (follow_twr || follow_rwr) begin
        pend_reg <= 1'b1;
        keep_reg <= follow_twr ? !twr_release : !rwr_release;
        line_reg <= follow_twr ? twr_line : rwr_line;
      end
    end
  end

  // Requesters hand over a line only once its reads are done and a home id only once its last
  // write has been accepted, and the memory answers only writes in the table.
  always @* begin
    if (rst_n) begin
      if (twr_take) assume (owed[2*twr_line+:2] == 2'd0);
      if (rwr_take) assume (owed[2*rwr_line+:2] == 2'd0);
      if (twr_take && rwr_take) assume (twr_line != rwr_line && twr_hid != rwr_hid);
      if (follow_twr || follow_rwr) assume (!pend_reg);
      if (m_axi_bvalid) assume (u_write.pw_b_match != {PW_N{1'b0}});
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      kept_accept_after_reads :
      assert (!(wr_read_valid && wr_read_hid == hid) || (pend_reg && keep_reg && owed_line == 2'd0));
      released_accept_once :
      assert (!(wr_acc_valid && wr_acc_hid == hid) || (pend_reg && !keep_reg));
    end
  end

  // reads each pipeline place still owes its line
  localparam WJ_W = HID_W + `BZ_DB_W + 1;
  wire [1:0] wj_rd_1 = (u_write.u_wj.body_rd_reg == 2'd2) ? 2'd0 : u_write.u_wj.body_rd_reg + 2'd1;
  wire [1:0] wj_rd_2 = (wj_rd_1 == 2'd2) ? 2'd0 : wj_rd_1 + 2'd1;
  wire [WJ_W-1:0] wj_entry[0:3];
  assign wj_entry[0] = u_write.u_wj.head_data_reg;
  assign wj_entry[1] = u_write.u_wj.body_mem[u_write.u_wj.body_rd_reg];
  assign wj_entry[2] = u_write.u_wj.body_mem[wj_rd_1];
  assign wj_entry[3] = u_write.u_wj.body_mem[wj_rd_2];
  wire wj_head = u_write.u_wj.head_valid_reg;
  wire [2:0] wj_count = u_write.u_wj.count_reg;
  wire [2:0] wj_body_count = u_write.u_wj.body_count_reg;
  wire [1:0] wj_rd = u_write.u_wj.body_rd_reg;
  wire [1:0] wj_wr = u_write.u_wj.body_wr_reg;
  wire t_valid = u_write.t_valid_reg;
  wire r_valid = u_write.r_valid_reg;
  wire br_valid_reg = u_write.br_valid_reg;
  wire next_beat = u_write.next_beat_reg;

  wire [4*LINES-1:0] left;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_left
      wire [3:0] held = ((t_valid && u_write.t_line_reg == g) ? 4'd2 : 4'd0) +
          ((r_valid && u_write.r_line_reg == g) ? 4'd2 : 4'd0) +
          ((br_valid_reg && u_write.br_line_reg == g) ? 4'd1 : 4'd0);
      wire [3:0] queued = ((wj_count > 4'd0 && wj_entry[0][`BZ_DB_W:1] == g) ? (next_beat ? 4'd1 : 4'd2) : 4'd0) +
          ((wj_count > 4'd1 && wj_entry[1][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0) +
          ((wj_count > 4'd2 && wj_entry[2][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0) +
          ((wj_count > 4'd3 && wj_entry[3][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0);
      assign left[4*g+:4] = held + queued;
    end
  endgenerate

  // places that hold the followed write before its accept report
  reg [3:0] places;
  integer e;
  integer l;
  always @* begin
    places = 4'd0;
    if (t_valid && u_write.t_hid_reg == hid) places = places + 4'd1;
    if (r_valid && u_write.r_hid_reg == hid) places = places + 4'd1;
    if (u_write.acc_valid_reg && u_write.acc_hid_reg == hid) places = places + 4'd1;
    for (e = 0; e < 4; e = e + 1) begin
      if (e < wj_count && wj_entry[e][WJ_W-1-:HID_W] == hid && !wj_entry[e][0])
        places = places + 4'd1;
    end
    if (br_valid_reg && u_write.br_hid_reg == hid && !next_beat && !u_write.br_release_reg)
      places = places + 4'd1;
    if (u_write.kept_valid_reg && u_write.kept_hid_reg == hid) places = places + 4'd1;
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (wj_count == {2'd0, wj_head} + wj_body_count);
      assert (wj_body_count <= 3'd3 && (wj_head || wj_body_count == 3'd0));
      assert (wj_rd < 2'd3 && wj_wr < 2'd3);
      assert ({1'b0, wj_wr} == ({1'b0, wj_rd} + wj_body_count[1:0]) % 3);
      if (u_write.u_wj.in_ready_reg) assert (wj_count != 3'd4);
      if (t_valid) assert (!u_write.twr_ready_reg);
      if (r_valid) assert (!u_write.rwr_ready_reg);
      if (next_beat) assert (wj_count != 3'd0);
      if (br_valid_reg) assert (u_write.br_beat_reg == !next_beat);
      if (br_valid_reg && next_beat)
        assert (u_write.br_hid_reg == wj_entry[0][WJ_W-1-:HID_W] &&
                u_write.br_line_reg == wj_entry[0][`BZ_DB_W:1] && !u_write.br_release_reg);
      for (l = 0; l < LINES; l = l + 1)
      assert ({2'd0, owed[2*l+:2]} == left[4*l+:4] && left[4*l+:4] <= 4'd2);

      // the followed write wherever it is
      if (t_valid && u_write.t_hid_reg == hid)
        assert (pend_reg && u_write.t_line_reg == line_reg && u_write.t_release_reg == !keep_reg);
      if (r_valid && u_write.r_hid_reg == hid)
        assert (pend_reg && u_write.r_line_reg == line_reg && u_write.r_release_reg == !keep_reg);
      assert (places == {3'd0, pend_reg});
      if (u_write.acc_valid_reg && u_write.acc_hid_reg == hid) assert (pend_reg && !keep_reg);
      for (e = 0; e < 4; e = e + 1) begin
        if (e < wj_count && wj_entry[e][WJ_W-1-:HID_W] == hid && !wj_entry[e][0])
          assert (pend_reg && keep_reg && wj_entry[e][`BZ_DB_W:1] == line_reg);
      end
      if (br_valid_reg && u_write.br_hid_reg == hid && !next_beat && !u_write.br_release_reg)
        assert (pend_reg && keep_reg && u_write.br_line_reg == line_reg);
      if (u_write.kept_valid_reg && u_write.kept_hid_reg == hid)
        assert (pend_reg && keep_reg && owed_line == 2'd0);
    end
  end

endmodule
