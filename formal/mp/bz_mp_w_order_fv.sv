`include "bz_defs.vh"

module bz_mp_w_order_fv #(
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
    input wire watch_sel,
    input wire [`BZ_DB_W-1:0] watch_line_in,
    input wire watch_beat_in,
    input wire [`BZ_DATA_W-1:0] watch_data_in,
    input wire [`BZ_STRB_W-1:0] watch_strb_in,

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
  localparam DB_W = `BZ_DB_W;
  localparam WF_W = `BZ_DATA_W + `BZ_STRB_W + 1;
  localparam WJ_W = HID_W + DB_W + 1;

  // reset in the first cycle, the watched half-line and its contents are fixed after it
  reg rst_n = 1'b0;
  reg [DB_W-1:0] watch_line;
  reg watch_beat;
  reg [`BZ_DATA_W-1:0] watch_data;
  reg [`BZ_STRB_W-1:0] watch_strb;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_line <= watch_line_in;
      watch_beat <= watch_beat_in;
      watch_data <= watch_data_in;
      watch_strb <= watch_strb_in;
    end
  end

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
  wire [DB_W-1:0] br_line;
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
      .br_data      (br_data),
      .br_strb      (br_strb)
  );

  wire twr_take = twr_valid && twr_ready;
  wire rwr_take = rwr_valid && rwr_ready;
  wire br_fire = br_valid && br_ready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;

  // design state
  wire issue = u_write.issue;
  wire pick_recall = u_write.pick_recall;
  wire t_valid = u_write.t_valid_reg;
  wire r_valid = u_write.r_valid_reg;
  wire aw_valid = u_write.aw_valid_reg;
  wire [HID_W-1:0] aw_id = u_write.aw_id_reg;
  wire br_valid_reg = u_write.br_valid_reg;
  wire [HID_W-1:0] br_hid_reg = u_write.br_hid_reg;
  wire [DB_W-1:0] br_line_reg = u_write.br_line_reg;
  wire br_beat_reg = u_write.br_beat_reg;
  wire next_beat = u_write.next_beat_reg;
  wire read_pending = u_write.read_pending_reg;
  wire read_last = u_write.read_last_reg;

  // data buffer: data one cycle after the read, the watched half-line holds fixed contents
  reg rd_valid_reg;
  reg [DB_W-1:0] rd_line_reg;
  reg rd_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= br_fire;
    end
    if (br_fire) begin
      rd_line_reg <= br_line;
      rd_beat_reg <= br_beat;
    end
  end

  // Requesters hand over a line only once its reads are done, as in the kept-write proof, and
  // the memory answers only writes in the table.
  localparam LINES = 1 << DB_W;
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

  always @* begin
    if (rst_n) begin
      assume (br_rvalid == rd_valid_reg);
      if (rd_valid_reg && rd_line_reg == watch_line && rd_beat_reg == watch_beat)
        assume (br_data == watch_data && br_strb == watch_strb);
      if (twr_take) assume (owed[2*twr_line+:2] == 2'd0);
      if (rwr_take) assume (owed[2*rwr_line+:2] == 2'd0);
      if (twr_take && rwr_take) assume (twr_line != rwr_line && twr_hid != rwr_hid);
      if (m_axi_bvalid) assume (u_write.pw_b_match != {PW_N{1'b0}});
    end
  end

  // what each requester handed over, kept apart from the design's holding registers
  reg [HID_W-1:0] t_hid;
  reg [ DB_W-1:0] t_line;
  reg [HID_W-1:0] r_hid;
  reg [ DB_W-1:0] r_line;

  always @(posedge clk) begin
    if (twr_take) begin
      t_hid  <= twr_hid;
      t_line <= twr_line;
    end
    if (rwr_take) begin
      r_hid  <= rwr_hid;
      r_line <= rwr_line;
    end
  end

  // writes numbered in issue order, beats in W order
  reg [3:0] issue_count;
  reg [3:0] aw_count;
  reg [4:0] w_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count <= 4'd0;
      aw_count <= 4'd0;
      w_count <= 5'd0;
    end else begin
      if (issue) issue_count <= issue_count + 4'd1;
      if (aw_fire) aw_count <= aw_count + 4'd1;
      if (w_fire) w_count <= w_count + 5'd1;
    end
  end

  // one write, chosen freely at its issue, is followed until its address and watched beat leave
  reg watched;
  reg aw_done;
  reg w_done;
  reg [3:0] seq;
  reg [HID_W-1:0] hid;
  reg [DB_W-1:0] line;
  wire [4:0] beat_number = {seq, watch_beat};
  wire watch_aw = watched && !aw_done && aw_fire && aw_count == seq;
  wire watch_w = watched && !w_done && w_fire && w_count == beat_number;

  always @(posedge clk) begin
    if (!rst_n) begin
      watched <= 1'b0;
    end else if (!watched) begin
      if (issue && watch_sel) begin
        watched <= 1'b1;
        aw_done <= 1'b0;
        w_done <= 1'b0;
        seq <= issue_count;
        hid <= pick_recall ? r_hid : t_hid;
        line <= pick_recall ? r_line : t_line;
      end
    end else begin
      if (watch_aw) aw_done <= 1'b1;
      if (watch_w) w_done <= 1'b1;
      if ((aw_done || watch_aw) && (w_done || watch_w)) watched <= 1'b0;
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      w_last_on_second_beat : assert (!w_fire || m_axi_wlast == w_count[0]);
      aw_in_issue_order : assert (!watch_aw || m_axi_awid == hid);
      w_beat_of_line :
      assert (!(watch_w && line == watch_line) || (m_axi_wdata == watch_data && m_axi_wstrb == watch_strb));
    end
  end

  // entries of the job fifo, head first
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

  // entries of the w fifo, head first
  wire wf_head = u_write.u_wf.head_valid_reg;
  wire wf_next = u_write.u_wf.next_valid_reg;
  wire [1:0] wf_rows = u_write.u_wf.rows_reg;
  wire [1:0] wf_count = u_write.u_wf.count_reg;
  wire [WF_W-1:0] wf_row = u_write.u_wf.u_ram.mem[0];
  reg [WF_W-1:0] wf_entry[0:2];
  always @* begin
    wf_entry[0] = wf_head ? u_write.u_wf.head_data_reg : wf_next ? u_write.u_wf.u_ram.rd_data_reg : wf_row;
    wf_entry[1] = (wf_head && wf_next) ? u_write.u_wf.u_ram.rd_data_reg : wf_row;
    wf_entry[2] = wf_row;
  end

  // the second cycle after reset, when the registered readies have settled
  reg live = 1'b0;
  always @(posedge clk) live <= rst_n;

  // beats queued behind the w fifo
  wire [4:0] owed_beats = {3'd0, wf_count} + {4'd0, read_pending} + {4'd0, br_valid_reg} +
      {1'b0, wj_count, 1'b0} - {4'd0, next_beat};
  wire [4:0] ahead = beat_number - w_count;
  wire [4:0] after_wf = ahead - {3'd0, wf_count};
  wire [4:0] after_read = after_wf - {4'd0, read_pending};
  wire [4:0] after_br = after_read - {4'd0, br_valid_reg};
  wire [4:0] job_beat = after_br + {4'd0, next_beat};
  wire [WJ_W-1:0] job = wj_entry[job_beat[2:1]];
  integer e;

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      // fifo bookkeeping
      assert (wj_count == {2'd0, wj_head} + wj_body_count);
      assert (wj_body_count <= 3'd3 && (wj_head || wj_body_count == 3'd0));
      assert (wj_rd < 2'd3 && wj_wr < 2'd3);
      assert ({1'b0, wj_wr} == ({1'b0, wj_rd} + wj_body_count[1:0]) % 3);
      if (u_write.u_wj.in_ready_reg) assert (wj_count != 3'd4);
      assert ({1'b0, wf_count} == {2'd0, wf_head} + {2'd0, wf_next} + {1'b0, wf_rows});
      assert (wf_rows <= 2'd1 && wf_count <= 2'd3);
      assert (u_write.u_wf.rd_ptr_reg == 1'b0 && u_write.u_wf.wr_ptr_reg == 1'b0);
      assert ({1'b0, wf_count} + {2'd0, read_pending} + {2'd0, br_valid_reg} <= 3'd3);
      if (live)
        assert (u_write.u_wf.in_ready_reg == (wf_count != 2'd3));
        else assert (wf_count == 2'd0 && !read_pending && !br_valid_reg && !next_beat);
      if (t_valid) assert (!u_write.twr_ready_reg);
      if (r_valid) assert (!u_write.rwr_ready_reg);
      if (t_valid) assert (u_write.t_hid_reg == t_hid && u_write.t_line_reg == t_line);
      if (r_valid) assert (u_write.r_hid_reg == r_hid && u_write.r_line_reg == r_line);

      // counts and beat order
      assert (rd_valid_reg == read_pending);
      if (read_pending) assert (read_last == rd_beat_reg);
      if (br_valid_reg) assert (br_beat_reg == !next_beat);
      if (next_beat) assert (wj_count != 3'd0);
      assert ({issue_count, 1'b0} - w_count == owed_beats);
      assert (issue_count - aw_count == {3'd0, aw_valid});
      for (e = 0; e < 3; e = e + 1) begin
        if (e < wf_count) assert (wf_entry[e][WF_W-1] == (w_count[0] ^ e[0]));
      end
      if (read_pending) assert (rd_beat_reg == (w_count[0] ^ wf_count[0]));
      assert (next_beat == (w_count[0] ^ wf_count[0] ^ read_pending ^ br_valid_reg));

      // the followed write
      if (watched) begin
        assert (issue_count - seq >= 4'd1 && issue_count - seq <= 4'd7);
        if (aw_done) begin
          assert (aw_count - seq >= 4'd1 && aw_count - seq <= 4'd7);
        end else begin
          assert (issue_count == seq + 4'd1 && aw_count == seq && aw_valid && aw_id == hid);
        end
        assert (!(aw_done && w_done));
        assert (w_done == ahead[4]);
        if (!w_done) begin
          assert (ahead < owed_beats);
          if (ahead < {3'd0, wf_count}) begin
            assert (wf_entry[ahead[1:0]][WF_W-1] == watch_beat);
            if (line == watch_line)
              assert (wf_entry[ahead[1:0]][WF_W-2:0] == {watch_strb, watch_data});
          end else if (read_pending && after_wf == 5'd0) begin
            assert (rd_line_reg == line && rd_beat_reg == watch_beat);
          end else if (br_valid_reg && after_read == 5'd0) begin
            assert (br_line_reg == line && br_beat_reg == watch_beat && br_hid_reg == hid);
          end else begin
            assert (job[WJ_W-1-:HID_W] == hid && job[DB_W:1] == line);
          end
        end
      end
    end
  end

endmodule
