`include "bz_defs.vh"

module bz_mp_w_order_fv #(
    parameter PENDING_WRITE_N = 16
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

    input wire buffer_read_ready,
    input wire buffer_read_rvalid,
    input wire [`BZ_DATA_W-1:0] buffer_read_data,
    input wire [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam HID_W = `BZ_HID_W;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam DB_W = `BZ_DB_W;
  localparam W_FIFO_W = `BZ_DATA_W + `BZ_STRB_W + 1;
  localparam WRITE_JOB_W = HID_W + DB_W + 1;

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

  wire mem_write_ready;
  wire recall_write_ready;
  wire wr_accept_valid;
  wire [HID_W-1:0] wr_accept_hid;
  wire wr_read_valid;
  wire [HID_W-1:0] wr_read_hid;
  wire wr_done_valid;
  wire [HID_W-1:0] wr_done_hid;
  wire wr_done_err;
  wire [`BZ_LA_W-1:0] wr_done_la;
  wire wr_err_valid;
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
  wire [DB_W-1:0] buffer_read_line;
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
      .wr_read_valid                (wr_read_valid),
      .wr_read_hid                  (wr_read_hid),
      .wr_done_valid                (wr_done_valid),
      .wr_done_hid                  (wr_done_hid),
      .wr_done_err                  (wr_done_err),
      .wr_done_la                   (wr_done_la),
      .wr_err_valid                 (wr_err_valid),
      .check_slice_addr             (check_slice_addr),
      .check_match                  (check_match),
      .pending_write_pending        (pending_write_pending),
      .pending_write_hold           ({PENDING_WRITE_N{1'b0}}),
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

  wire mem_write_take = mem_write_valid && mem_write_ready;
  wire recall_write_take = recall_write_valid && recall_write_ready;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;

  // design state
  wire issue = u_write.issue;
  wire pick_recall = u_write.pick_recall;
  wire t_valid = u_write.tracker_valid_reg;
  wire r_valid = u_write.recall_valid_reg;
  wire aw_valid = u_write.aw_valid_reg;
  wire [HID_W-1:0] aw_id = u_write.aw_id_reg;
  wire buffer_read_valid_reg = u_write.buffer_read_valid_reg;
  wire [HID_W-1:0] buffer_read_hid_reg = u_write.buffer_read_hid_reg;
  wire [DB_W-1:0] buffer_read_line_reg = u_write.buffer_read_line_reg;
  wire buffer_read_beat_reg = u_write.buffer_read_beat_reg;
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
      rd_valid_reg <= buffer_read_fire;
    end
    if (buffer_read_fire) begin
      rd_line_reg <= buffer_read_line;
      rd_beat_reg <= buffer_read_beat;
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
        else if ((mem_write_take && mem_write_line == g) || (recall_write_take && recall_write_line == g))
          count_reg <= 2'd2;
        else if (buffer_read_fire && buffer_read_line == g && count_reg != 2'd0)
          count_reg <= count_reg - 2'd1;
      end
      assign owed[2*g+:2] = count_reg;
    end
  endgenerate

  always @* begin
    if (rst_n) begin
      assume (buffer_read_rvalid == rd_valid_reg);
      if (rd_valid_reg && rd_line_reg == watch_line && rd_beat_reg == watch_beat)
        assume (buffer_read_data == watch_data && buffer_read_strb == watch_strb);
      if (mem_write_take) assume (owed[2*mem_write_line+:2] == 2'd0);
      if (recall_write_take) assume (owed[2*recall_write_line+:2] == 2'd0);
      if (mem_write_take && recall_write_take)
        assume (mem_write_line != recall_write_line && mem_write_hid != recall_write_hid);
      if (m_axi_bvalid) assume (u_write.pending_write_b_match != {PENDING_WRITE_N{1'b0}});
    end
  end

  // what each requester handed over, kept apart from the design's holding registers
  reg [HID_W-1:0] t_hid;
  reg [ DB_W-1:0] t_line;
  reg [HID_W-1:0] r_hid;
  reg [ DB_W-1:0] r_line;

  always @(posedge clk) begin
    if (mem_write_take) begin
      t_hid  <= mem_write_hid;
      t_line <= mem_write_line;
    end
    if (recall_write_take) begin
      r_hid  <= recall_write_hid;
      r_line <= recall_write_line;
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
  wire [1:0] write_job_rd_1 = (u_write.u_write_job.body_rd_reg == 2'd2) ? 2'd0 : u_write.u_write_job.body_rd_reg + 2'd1;
  wire [1:0] write_job_rd_2 = (write_job_rd_1 == 2'd2) ? 2'd0 : write_job_rd_1 + 2'd1;
  wire [WRITE_JOB_W-1:0] write_job_entry[0:3];
  assign write_job_entry[0] = u_write.u_write_job.head_data_reg;
  assign write_job_entry[1] = u_write.u_write_job.body_mem[u_write.u_write_job.body_rd_reg];
  assign write_job_entry[2] = u_write.u_write_job.body_mem[write_job_rd_1];
  assign write_job_entry[3] = u_write.u_write_job.body_mem[write_job_rd_2];
  wire write_job_head = u_write.u_write_job.head_valid_reg;
  wire [2:0] write_job_count = u_write.u_write_job.count_reg;
  wire [2:0] write_job_body_count = u_write.u_write_job.body_count_reg;
  wire [1:0] write_job_rd = u_write.u_write_job.body_rd_reg;
  wire [1:0] write_job_wr = u_write.u_write_job.body_wr_reg;

  // entries of the w fifo, head first
  wire w_fifo_head = u_write.u_w_fifo.head_valid_reg;
  wire w_fifo_next = u_write.u_w_fifo.next_valid_reg;
  wire [1:0] w_fifo_rows = u_write.u_w_fifo.rows_reg;
  wire [1:0] w_fifo_count = u_write.u_w_fifo.count_reg;
  wire [W_FIFO_W-1:0] w_fifo_row = u_write.u_w_fifo.u_ram.mem[0];
  reg [W_FIFO_W-1:0] w_fifo_entry[0:2];
  always @* begin
    w_fifo_entry[0] = w_fifo_head ? u_write.u_w_fifo.head_data_reg : w_fifo_next ? u_write.u_w_fifo.u_ram.rd_data_reg : w_fifo_row;
    w_fifo_entry[1] = (w_fifo_head && w_fifo_next) ? u_write.u_w_fifo.u_ram.rd_data_reg : w_fifo_row;
    w_fifo_entry[2] = w_fifo_row;
  end

  // the second cycle after reset, when the registered readies have settled
  reg live = 1'b0;
  always @(posedge clk) live <= rst_n;

  // beats queued behind the w fifo
  wire [4:0] owed_beats = {3'd0, w_fifo_count} + {4'd0, read_pending} + {4'd0, buffer_read_valid_reg} +
      {1'b0, write_job_count, 1'b0} - {4'd0, next_beat};
  wire [4:0] ahead = beat_number - w_count;
  wire [4:0] after_w_fifo = ahead - {3'd0, w_fifo_count};
  wire [4:0] after_read = after_w_fifo - {4'd0, read_pending};
  wire [4:0] after_buffer_read = after_read - {4'd0, buffer_read_valid_reg};
  wire [4:0] job_beat = after_buffer_read + {4'd0, next_beat};
  wire [WRITE_JOB_W-1:0] job = write_job_entry[job_beat[2:1]];
  integer e;

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      // fifo bookkeeping
      assert (write_job_count == {2'd0, write_job_head} + write_job_body_count);
      assert (write_job_body_count <= 3'd3 && (write_job_head || write_job_body_count == 3'd0));
      assert (write_job_rd < 2'd3 && write_job_wr < 2'd3);
      assert ({1'b0, write_job_wr} == ({1'b0, write_job_rd} + write_job_body_count[1:0]) % 3);
      if (u_write.u_write_job.in_ready_reg) assert (write_job_count != 3'd4);
      assert ({1'b0, w_fifo_count} == {2'd0, w_fifo_head} + {2'd0, w_fifo_next} + {1'b0, w_fifo_rows});
      assert (w_fifo_rows <= 2'd1 && w_fifo_count <= 2'd3);
      assert (u_write.u_w_fifo.rd_pointer_reg == 1'b0 && u_write.u_w_fifo.wr_pointer_reg == 1'b0);
      assert ({1'b0, w_fifo_count} + {2'd0, read_pending} + {2'd0, buffer_read_valid_reg} <= 3'd3);
      if (live)
        assert (u_write.u_w_fifo.in_ready_reg == (w_fifo_count != 2'd3));
        else assert (w_fifo_count == 2'd0 && !read_pending && !buffer_read_valid_reg && !next_beat);
      if (t_valid) assert (!u_write.mem_write_ready_reg);
      if (r_valid) assert (!u_write.recall_write_ready_reg);
      if (t_valid) assert (u_write.tracker_hid_reg == t_hid && u_write.tracker_line_reg == t_line);
      if (r_valid) assert (u_write.recall_hid_reg == r_hid && u_write.recall_line_reg == r_line);

      // counts and beat order
      assert (rd_valid_reg == read_pending);
      if (read_pending) assert (read_last == rd_beat_reg);
      if (buffer_read_valid_reg) assert (buffer_read_beat_reg == !next_beat);
      if (next_beat) assert (write_job_count != 3'd0);
      assert ({issue_count, 1'b0} - w_count == owed_beats);
      assert (issue_count - aw_count == {3'd0, aw_valid});
      for (e = 0; e < 3; e = e + 1) begin
        if (e < w_fifo_count) assert (w_fifo_entry[e][W_FIFO_W-1] == (w_count[0] ^ e[0]));
      end
      if (read_pending) assert (rd_beat_reg == (w_count[0] ^ w_fifo_count[0]));
      assert (next_beat == (w_count[0] ^ w_fifo_count[0] ^ read_pending ^ buffer_read_valid_reg));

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
          if (ahead < {3'd0, w_fifo_count}) begin
            assert (w_fifo_entry[ahead[1:0]][W_FIFO_W-1] == watch_beat);
            if (line == watch_line)
              assert (w_fifo_entry[ahead[1:0]][W_FIFO_W-2:0] == {watch_strb, watch_data});
          end else if (read_pending && after_w_fifo == 5'd0) begin
            assert (rd_line_reg == line && rd_beat_reg == watch_beat);
          end else if (buffer_read_valid_reg && after_read == 5'd0) begin
            assert (buffer_read_line_reg == line && buffer_read_beat_reg == watch_beat && buffer_read_hid_reg == hid);
          end else begin
            assert (job[WRITE_JOB_W-1-:HID_W] == hid && job[DB_W:1] == line);
          end
        end
      end
    end
  end

endmodule
