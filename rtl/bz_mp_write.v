`include "bz_defs.vh"

module bz_mp_write #(
    parameter PENDING_WRITE_N = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input  wire                        mem_write_valid,
    output wire                        mem_write_ready,
    input  wire [       `BZ_HID_W-1:0] mem_write_hid,
    input  wire [`BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr,
    input  wire [        `BZ_DB_W-1:0] mem_write_line,
    input  wire                        mem_write_release,
    input  wire                        recall_write_valid,
    output wire                        recall_write_ready,
    input  wire [       `BZ_HID_W-1:0] recall_write_hid,
    input  wire [`BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr,
    input  wire [        `BZ_DB_W-1:0] recall_write_line,
    input  wire                        recall_write_release,

    output wire                 wr_accept_valid,
    output wire [`BZ_HID_W-1:0] wr_accept_hid,
    output wire                 wr_read_valid,
    output wire [`BZ_HID_W-1:0] wr_read_hid,
    output wire                 wr_done_valid,
    output wire [`BZ_HID_W-1:0] wr_done_hid,
    output wire                 wr_done_err,
    output wire [ `BZ_LA_W-1:0] wr_done_la,
    output wire                 wr_err_valid,

    input  wire [                `BZ_SLICE_ADDR_W-1:0] check_slice_addr,
    output wire [                 PENDING_WRITE_N-1:0] check_match,
    input  wire [                `BZ_SLICE_ADDR_W-1:0] bypass_slice_addr,
    output wire                                        bypass_block,
    output wire [                 PENDING_WRITE_N-1:0] pending_write_pending,
    input  wire [                 PENDING_WRITE_N-1:0] pending_write_hold,
    output wire [PENDING_WRITE_N*`BZ_SLICE_ADDR_W-1:0] pending_write_slice_addr_flat,

    output wire [ `BZ_HID_W-1:0] m_axi_awid,
    output wire [  `BZ_PA_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [`BZ_DATA_W-1:0] m_axi_wdata,
    output wire [`BZ_STRB_W-1:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    input  wire [ `BZ_HID_W-1:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,

    output wire                  buffer_read_valid,
    input  wire                  buffer_read_ready,
    output wire [  `BZ_DB_W-1:0] buffer_read_line,
    output wire                  buffer_read_beat,
    output wire                  buffer_read_release,
    input  wire                  buffer_read_rvalid,
    input  wire [`BZ_DATA_W-1:0] buffer_read_data,
    input  wire [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam PENDING_WRITE_IDX_W = $clog2(PENDING_WRITE_N);
  localparam WRITE_JOB_W = `BZ_HID_W + `BZ_DB_W + 1;
  localparam WRITE_JOB_DEPTH = 4;
  localparam W_FIFO_W = `BZ_DATA_W + `BZ_STRB_W + 1;
  localparam W_FIFO_DEPTH = 3;
  localparam W_FIFO_COUNT_W = 2;
  localparam [W_FIFO_COUNT_W:0] W_FIFO_DEPTH_COUNT = W_FIFO_DEPTH;
  localparam NIBBLES = `BZ_SLICE_ADDR_W / 4;

  function [`BZ_LA_W-1:0] line_address;
    input [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    input [`BZ_SLICE_W-1:0] slice;
    integer n;
    reg [`BZ_SLICE_W-1:0] fold;
    begin
      fold = slice;
      for (n = 0; n < NIBBLES; n = n + 1) begin
        fold = fold ^ slice_addr[n*4+:4];
      end
      line_address = {slice_addr, fold};
    end
  endfunction

  // One holding register per requester. The ready is registered, so a
  // requester can hand over a write every other cycle, the rate of the two
  // W beats of a line.
  reg                  tracker_valid_reg;
  reg  [`BZ_HID_W-1:0] tracker_hid_reg;
  reg  [ `BZ_LA_W-1:0] tracker_la_reg;
  reg  [ `BZ_DB_W-1:0] tracker_line_reg;
  reg                  tracker_release_reg;
  reg                  recall_valid_reg;
  reg  [`BZ_HID_W-1:0] recall_hid_reg;
  reg  [ `BZ_LA_W-1:0] recall_la_reg;
  reg  [ `BZ_DB_W-1:0] recall_line_reg;
  reg                  recall_release_reg;
  reg                  mem_write_ready_reg;
  reg                  recall_write_ready_reg;
  reg                  last_recall_reg;
  wire                 tracker_take = mem_write_valid && mem_write_ready_reg;
  wire                 recall_take = recall_write_valid && recall_write_ready_reg;
  wire                 pick_recall = recall_valid_reg && (!tracker_valid_reg || !last_recall_reg);
  wire                 write_queue_valid = tracker_valid_reg || recall_valid_reg;
  wire                 write_queue_ready;
  wire                 tracker_issue = write_queue_ready && !pick_recall;
  wire                 recall_issue = write_queue_ready && pick_recall;
  wire                 tracker_valid_next = (tracker_valid_reg && !tracker_issue) || tracker_take;
  wire                 recall_valid_next = (recall_valid_reg && !recall_issue) || recall_take;

  assign mem_write_ready = mem_write_ready_reg;
  assign recall_write_ready = recall_write_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracker_valid_reg      <= 1'b0;
      recall_valid_reg       <= 1'b0;
      mem_write_ready_reg    <= 1'b0;
      recall_write_ready_reg <= 1'b0;
      last_recall_reg        <= 1'b0;
    end else begin
      tracker_valid_reg <= tracker_valid_next;
      recall_valid_reg <= recall_valid_next;
      mem_write_ready_reg <= !tracker_valid_next;
      recall_write_ready_reg <= !recall_valid_next;
      if (write_queue_ready) begin
        last_recall_reg <= pick_recall;
      end
    end
  end

  always @(posedge clk) begin
    if (tracker_take) begin
      tracker_hid_reg     <= mem_write_hid;
      tracker_la_reg      <= line_address(mem_write_slice_addr, slice_id);
      tracker_line_reg    <= mem_write_line;
      tracker_release_reg <= mem_write_release;
    end
    if (recall_take) begin
      recall_hid_reg     <= recall_write_hid;
      recall_la_reg      <= line_address(recall_write_slice_addr, slice_id);
      recall_line_reg    <= recall_write_line;
      recall_release_reg <= recall_write_release;
    end
  end

  wire [`BZ_HID_W-1:0] write_queue_hid = pick_recall ? recall_hid_reg : tracker_hid_reg;
  wire [`BZ_LA_W-1:0] write_queue_la = pick_recall ? recall_la_reg : tracker_la_reg;
  wire    [`BZ_SLICE_ADDR_W-1:0] write_queue_slice_addr = write_queue_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W];
  wire [`BZ_DB_W-1:0] write_queue_line = pick_recall ? recall_line_reg : tracker_line_reg;
  wire write_queue_release = pick_recall ? recall_release_reg : tracker_release_reg;

  // pending-write table
  reg [PENDING_WRITE_N-1:0] pending_write_valid_reg;
  wire [PENDING_WRITE_N-1:0] pending_write_busy = pending_write_valid_reg | pending_write_hold;
  reg [`BZ_SLICE_ADDR_W-1:0] pending_write_slice_addr_reg[0:PENDING_WRITE_N-1];
  reg [`BZ_HID_W-1:0] pending_write_hid_reg[0:PENDING_WRITE_N-1];
  reg [PENDING_WRITE_N-1:0] pending_write_write_queue_match;
  reg [PENDING_WRITE_N-1:0] pending_write_check_match;
  reg [PENDING_WRITE_N-1:0] pending_write_bypass_match;
  reg [PENDING_WRITE_N-1:0] pending_write_b_match;
  reg [PENDING_WRITE_N-1:0] pending_write_id_match;
  reg [PENDING_WRITE_IDX_W-1:0] pending_write_free_idx;
  reg pending_write_free_any;
  integer e;
  integer f;

  always @* begin
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      pending_write_write_queue_match[e]  = pending_write_busy[e] && (pending_write_slice_addr_reg[e] == write_queue_slice_addr);
      pending_write_check_match[e] = pending_write_busy[e] && (pending_write_slice_addr_reg[e] == check_slice_addr);
      pending_write_bypass_match[e] = pending_write_busy[e] && (pending_write_slice_addr_reg[e] == bypass_slice_addr);
      pending_write_b_match[e]   = pending_write_valid_reg[e] && (pending_write_hid_reg[e] == m_axi_bid);
      pending_write_id_match[e]  = pending_write_valid_reg[e] && (pending_write_hid_reg[e] == write_queue_hid);
    end
  end

  always @* begin
    pending_write_free_idx = {PENDING_WRITE_IDX_W{1'b0}};
    pending_write_free_any = 1'b0;
    for (f = PENDING_WRITE_N - 1; f >= 0; f = f - 1) begin
      if (!pending_write_busy[f]) begin
        pending_write_free_idx = f[PENDING_WRITE_IDX_W-1:0];
        pending_write_free_any = 1'b1;
      end
    end
  end

  // An entry with a parked read stays taken after its response, because
  // the read issues with the entry's line.
  genvar x;
  generate
    for (x = 0; x < PENDING_WRITE_N; x = x + 1) begin : g_slice_addr
      assign pending_write_slice_addr_flat[x*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W] = pending_write_slice_addr_reg[x];
    end
  endgenerate

  assign check_match = pending_write_check_match;

  // a read that skips the queue must not pass a write of its line in the table or in a
  // holding register, which may enter the table in this cycle
  assign bypass_block = (|pending_write_bypass_match) ||
                     (tracker_valid_reg && (tracker_la_reg[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] == bypass_slice_addr)) ||
                     (recall_valid_reg && (recall_la_reg[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] == bypass_slice_addr));
  assign pending_write_pending = pending_write_valid_reg;

  // responses are taken every cycle once reset is released
  reg live_reg;

  always @(posedge clk) begin
    live_reg <= rst_n;
  end

  // issue: enter the table, send the address, queue the data job
  reg aw_valid_reg;
  reg [`BZ_HID_W-1:0] aw_id_reg;
  reg [`BZ_LA_W-1:0] aw_la_reg;
  wire write_job_in_ready;
  wire aw_free = !aw_valid_reg || m_axi_awready;
  wire b_fire = m_axi_bvalid && live_reg;
  // a home id reused by a new transaction waits for the response of its last write, so at
  // most one write per id is outstanding
  wire                 issue = write_queue_valid && pending_write_free_any && !(|pending_write_write_queue_match) && !(|pending_write_id_match) &&
                               aw_free && write_job_in_ready;

  assign write_queue_ready = issue;
  wire [PENDING_WRITE_N-1:0] pending_write_clear = b_fire ? pending_write_b_match : {PENDING_WRITE_N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_write_valid_reg <= {PENDING_WRITE_N{1'b0}};
    end else begin
      pending_write_valid_reg <= (pending_write_valid_reg & ~pending_write_clear) |
                      (issue ? ({{(PENDING_WRITE_N - 1) {1'b0}}, 1'b1} << pending_write_free_idx) : {PENDING_WRITE_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pending_write_slice_addr_reg[pending_write_free_idx] <= write_queue_slice_addr;
      pending_write_hid_reg[pending_write_free_idx] <= write_queue_hid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_free) begin
      aw_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      aw_id_reg <= write_queue_hid;
      aw_la_reg <= write_queue_la;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = {aw_la_reg, {`BZ_OFF_W{1'b0}}};
  assign m_axi_awlen   = `BZ_AXI_LEN_LINE;
  assign m_axi_awsize  = `BZ_AXI_SIZE_32B;
  assign m_axi_awburst = `BZ_AXI_BURST_INCR;

  // accept and done pulses
  reg                            accept_valid_reg;
  reg     [       `BZ_HID_W-1:0] accept_hid_reg;
  reg                            done_valid_reg;
  reg     [       `BZ_HID_W-1:0] done_hid_reg;
  reg                            done_err_reg;
  reg     [        `BZ_LA_W-1:0] done_la_reg;
  reg                            err_valid_reg;
  reg     [`BZ_SLICE_ADDR_W-1:0] b_slice_addr;
  integer                        g;

  // line of the finished write, from its table entry
  always @* begin
    b_slice_addr = {`BZ_SLICE_ADDR_W{1'b0}};
    for (g = 0; g < PENDING_WRITE_N; g = g + 1) begin
      b_slice_addr = b_slice_addr | (pending_write_b_match[g] ? pending_write_slice_addr_reg[g] : {`BZ_SLICE_ADDR_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_valid_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      accept_valid_reg <= issue && write_queue_release;
      done_valid_reg <= b_fire;
      err_valid_reg <= b_fire && (m_axi_bresp != `BZ_AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      accept_hid_reg <= write_queue_hid;
    end
    if (b_fire) begin
      done_hid_reg <= m_axi_bid;
      done_err_reg <= (m_axi_bresp != `BZ_AXI_RESP_OKAY);
      done_la_reg  <= line_address(b_slice_addr, slice_id);
    end
  end

  assign wr_accept_valid  = accept_valid_reg;
  assign wr_accept_hid    = accept_hid_reg;
  assign wr_done_valid = done_valid_reg;
  assign wr_done_hid   = done_hid_reg;
  assign wr_done_err   = done_err_reg;
  assign wr_done_la    = done_la_reg;
  assign wr_err_valid  = err_valid_reg;
  assign m_axi_bready  = live_reg;

  // data jobs, two buffer reads per line
  wire                   write_job_valid;
  wire                   write_job_ready;
  wire [WRITE_JOB_W-1:0] write_job_data;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(WRITE_JOB_W),
      .DEPTH(WRITE_JOB_DEPTH)
  ) u_write_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (write_job_in_ready),
      .in_data  ({write_queue_hid, write_queue_line, write_queue_release}),
      .out_valid(write_job_valid),
      .out_ready(write_job_ready),
      .out_data (write_job_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // buffer reads leave a register, space in the data fifo is reserved first
  reg buffer_read_valid_reg;
  reg [`BZ_HID_W-1:0] buffer_read_hid_reg;
  reg [`BZ_DB_W-1:0] buffer_read_line_reg;
  reg buffer_read_beat_reg;
  reg buffer_read_release_reg;
  reg next_beat_reg;
  reg read_pending_reg;
  reg read_last_reg;
  wire [W_FIFO_COUNT_W-1:0] w_fifo_count;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;
  wire w_fifo_pop = m_axi_wvalid && m_axi_wready;
  wire [W_FIFO_COUNT_W:0] w_fifo_reserved = {1'b0, w_fifo_count} + {{W_FIFO_COUNT_W{1'b0}}, read_pending_reg} +
      {{W_FIFO_COUNT_W{1'b0}}, buffer_read_valid_reg} - {{W_FIFO_COUNT_W{1'b0}}, w_fifo_pop};
  wire buffer_read_load = (!buffer_read_valid_reg || buffer_read_fire) && write_job_valid && (w_fifo_reserved < W_FIFO_DEPTH_COUNT);

  assign buffer_read_valid   = buffer_read_valid_reg;
  assign buffer_read_line    = buffer_read_line_reg;
  assign buffer_read_beat    = buffer_read_beat_reg;
  assign buffer_read_release = buffer_read_release_reg;
  assign write_job_ready   = buffer_read_load && next_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_read_valid_reg <= 1'b0;
      next_beat_reg         <= 1'b0;
      read_pending_reg      <= 1'b0;
      read_last_reg         <= 1'b0;
    end else begin
      if (buffer_read_load) begin
        buffer_read_valid_reg <= 1'b1;
        next_beat_reg <= !next_beat_reg;
      end else if (buffer_read_fire) begin
        buffer_read_valid_reg <= 1'b0;
      end
      read_pending_reg <= buffer_read_fire;
      read_last_reg    <= buffer_read_fire && buffer_read_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (buffer_read_load) begin
      buffer_read_hid_reg     <= write_job_data[WRITE_JOB_W-1-:`BZ_HID_W];
      buffer_read_line_reg    <= write_job_data[`BZ_DB_W:1];
      buffer_read_beat_reg    <= next_beat_reg;
      buffer_read_release_reg <= write_job_data[0] && next_beat_reg;
    end
  end

  // A write whose line stays with its writer is reported after the second read of the line
  // instead of at issue, because the writer may clear or hand on the line once it is told.
  reg kept_valid_reg;
  reg [`BZ_HID_W-1:0] kept_hid_reg;
  wire kept_read = buffer_read_fire && buffer_read_beat_reg && !buffer_read_release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept_valid_reg <= 1'b0;
    end else begin
      kept_valid_reg <= kept_read;
    end
  end

  always @(posedge clk) begin
    if (kept_read) begin
      kept_hid_reg <= buffer_read_hid_reg;
    end
  end

  assign wr_read_valid = kept_valid_reg;
  assign wr_read_hid   = kept_hid_reg;

  // write data fifo, its head drives the w channel
  wire [W_FIFO_W-1:0] w_fifo_out;
  // space is reserved before each read, so the fifo always takes the data
  /* verilator lint_off UNUSEDSIGNAL */
  wire                w_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_ram_fifo #(
      .WIDTH(W_FIFO_W),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_read_rvalid),
      .in_ready (w_fifo_in_ready),
      .in_data  ({read_last_reg, buffer_read_strb, buffer_read_data}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  assign m_axi_wlast = w_fifo_out[W_FIFO_W-1];
  assign m_axi_wstrb = w_fifo_out[`BZ_DATA_W+:`BZ_STRB_W];
  assign m_axi_wdata = w_fifo_out[`BZ_DATA_W-1:0];

endmodule
