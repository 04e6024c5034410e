`include "bz_defs.vh"

module bz_mp_kept_fv #(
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
    input wire [`BZ_HID_W-1:0] hid_choice,

    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`BZ_HID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,

    input wire buffer_read_ready,
    input wire buffer_read_rvalid
);

  localparam HID_W = `BZ_HID_W;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // the writes of one home id, chosen freely in reset, are followed
  reg [HID_W-1:0] hid;
  always @(posedge clk) if (!rst_n) hid <= hid_choice;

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
      .buffer_read_data             ({`BZ_DATA_W{1'b0}}),
      .buffer_read_strb             ({`BZ_STRB_W{1'b0}})
  );

  wire mem_write_take = mem_write_valid && mem_write_ready;
  wire recall_write_take = recall_write_valid && recall_write_ready;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;

  // reads still owed per line
  localparam LINES = 1 << `BZ_DB_W;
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

  // the followed home id and its write, from hand-over to its accept report
  reg pend_reg;
  reg keep_reg;
  reg [`BZ_DB_W-1:0] line_reg;
  wire follow_mem_write = mem_write_take && mem_write_hid == hid;
  wire follow_recall_write = recall_write_take && recall_write_hid == hid;
  wire [1:0] owed_line = owed[2*line_reg+:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
    end else begin
      if ((wr_accept_valid && wr_accept_hid == hid) || (wr_read_valid && wr_read_hid == hid))
        pend_reg <= 1'b0;
      if (follow_mem_write || follow_recall_write) begin
        pend_reg <= 1'b1;
        keep_reg <= follow_mem_write ? !mem_write_release : !recall_write_release;
        line_reg <= follow_mem_write ? mem_write_line : recall_write_line;
      end
    end
  end

  // Requesters hand over a line only once its reads are done and a home id only once its last
  // write has been accepted, and the memory answers only writes in the table.
  always @* begin
    if (rst_n) begin
      if (mem_write_take) assume (owed[2*mem_write_line+:2] == 2'd0);
      if (recall_write_take) assume (owed[2*recall_write_line+:2] == 2'd0);
      if (mem_write_take && recall_write_take)
        assume (mem_write_line != recall_write_line && mem_write_hid != recall_write_hid);
      if (follow_mem_write || follow_recall_write) assume (!pend_reg);
      if (m_axi_bvalid) assume (u_write.pending_write_b_match != {PENDING_WRITE_N{1'b0}});
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      kept_accept_after_reads :
      assert (!(wr_read_valid && wr_read_hid == hid) || (pend_reg && keep_reg && owed_line == 2'd0));
      released_accept_once :
      assert (!(wr_accept_valid && wr_accept_hid == hid) || (pend_reg && !keep_reg));
    end
  end

  // reads each pipeline place still owes its line
  localparam WRITE_JOB_W = HID_W + `BZ_DB_W + 1;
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
  wire t_valid = u_write.tracker_valid_reg;
  wire r_valid = u_write.recall_valid_reg;
  wire buffer_read_valid_reg = u_write.buffer_read_valid_reg;
  wire next_beat = u_write.next_beat_reg;

  wire [4*LINES-1:0] left;
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_left
      wire [3:0] held = ((t_valid && u_write.tracker_line_reg == g) ? 4'd2 : 4'd0) +
          ((r_valid && u_write.recall_line_reg == g) ? 4'd2 : 4'd0) +
          ((buffer_read_valid_reg && u_write.buffer_read_line_reg == g) ? 4'd1 : 4'd0);
      wire [3:0] queued = ((write_job_count > 4'd0 && write_job_entry[0][`BZ_DB_W:1] == g) ? (next_beat ? 4'd1 : 4'd2) : 4'd0) +
          ((write_job_count > 4'd1 && write_job_entry[1][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0) +
          ((write_job_count > 4'd2 && write_job_entry[2][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0) +
          ((write_job_count > 4'd3 && write_job_entry[3][`BZ_DB_W:1] == g) ? 4'd2 : 4'd0);
      assign left[4*g+:4] = held + queued;
    end
  endgenerate

  // places that hold the followed write before its accept report
  reg [3:0] places;
  integer e;
  integer l;
  always @* begin
    places = 4'd0;
    if (t_valid && u_write.tracker_hid_reg == hid) places = places + 4'd1;
    if (r_valid && u_write.recall_hid_reg == hid) places = places + 4'd1;
    if (u_write.accept_valid_reg && u_write.accept_hid_reg == hid) places = places + 4'd1;
    for (e = 0; e < 4; e = e + 1) begin
      if (e < write_job_count && write_job_entry[e][WRITE_JOB_W-1-:HID_W] == hid && !write_job_entry[e][0])
        places = places + 4'd1;
    end
    if (buffer_read_valid_reg && u_write.buffer_read_hid_reg == hid && !next_beat && !u_write.buffer_read_release_reg)
      places = places + 4'd1;
    if (u_write.kept_valid_reg && u_write.kept_hid_reg == hid) places = places + 4'd1;
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (write_job_count == {2'd0, write_job_head} + write_job_body_count);
      assert (write_job_body_count <= 3'd3 && (write_job_head || write_job_body_count == 3'd0));
      assert (write_job_rd < 2'd3 && write_job_wr < 2'd3);
      assert ({1'b0, write_job_wr} == ({1'b0, write_job_rd} + write_job_body_count[1:0]) % 3);
      if (u_write.u_write_job.in_ready_reg) assert (write_job_count != 3'd4);
      if (t_valid) assert (!u_write.mem_write_ready_reg);
      if (r_valid) assert (!u_write.recall_write_ready_reg);
      if (next_beat) assert (write_job_count != 3'd0);
      if (buffer_read_valid_reg) assert (u_write.buffer_read_beat_reg == !next_beat);
      if (buffer_read_valid_reg && next_beat)
        assert (u_write.buffer_read_hid_reg == write_job_entry[0][WRITE_JOB_W-1-:HID_W] &&
                u_write.buffer_read_line_reg == write_job_entry[0][`BZ_DB_W:1] && !u_write.buffer_read_release_reg);
      for (l = 0; l < LINES; l = l + 1)
      assert ({2'd0, owed[2*l+:2]} == left[4*l+:4] && left[4*l+:4] <= 4'd2);

      // the followed write wherever it is
      if (t_valid && u_write.tracker_hid_reg == hid)
        assert (pend_reg && u_write.tracker_line_reg == line_reg && u_write.tracker_release_reg == !keep_reg);
      if (r_valid && u_write.recall_hid_reg == hid)
        assert (pend_reg && u_write.recall_line_reg == line_reg && u_write.recall_release_reg == !keep_reg);
      assert (places == {3'd0, pend_reg});
      if (u_write.accept_valid_reg && u_write.accept_hid_reg == hid) assert (pend_reg && !keep_reg);
      for (e = 0; e < 4; e = e + 1) begin
        if (e < write_job_count && write_job_entry[e][WRITE_JOB_W-1-:HID_W] == hid && !write_job_entry[e][0])
          assert (pend_reg && keep_reg && write_job_entry[e][`BZ_DB_W:1] == line_reg);
      end
      if (buffer_read_valid_reg && u_write.buffer_read_hid_reg == hid && !next_beat && !u_write.buffer_read_release_reg)
        assert (pend_reg && keep_reg && u_write.buffer_read_line_reg == line_reg);
      if (u_write.kept_valid_reg && u_write.kept_hid_reg == hid)
        assert (pend_reg && keep_reg && owed_line == 2'd0);
    end
  end

endmodule
