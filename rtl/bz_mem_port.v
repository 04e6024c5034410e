`include "bz_defs.vh"

module bz_mem_port (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`BZ_SLICE_W-1:0] slice_id,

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
    output wire [ `BZ_HID_W-1:0] m_axi_arid,
    output wire [  `BZ_PA_W-1:0] m_axi_araddr,
    output wire [           7:0] m_axi_arlen,
    output wire [           2:0] m_axi_arsize,
    output wire [           1:0] m_axi_arburst,
    output wire                  m_axi_arvalid,
    input  wire                  m_axi_arready,
    input  wire [ `BZ_HID_W-1:0] m_axi_rid,
    input  wire [`BZ_DATA_W-1:0] m_axi_rdata,
    input  wire [           1:0] m_axi_rresp,
    input  wire                  m_axi_rlast,
    input  wire                  m_axi_rvalid,
    output wire                  m_axi_rready,

    input  wire                        rd_valid,
    output wire                        rd_ready,
    input  wire [       `BZ_HID_W-1:0] rd_hid,
    input  wire [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    input  wire                        rd_to_buffer,
    input  wire [        `BZ_DB_W-1:0] rd_line,
    input  wire [     `BZ_AGENT_W-1:0] rd_tgt,
    input  wire [       `BZ_TXN_W-1:0] rd_txn,
    input  wire [     `BZ_GRANT_W-1:0] rd_grant,
    output wire                        rd_done_valid,
    output wire [       `BZ_HID_W-1:0] rd_done_hid,
    output wire                        rd_done_err,
    output wire [        `BZ_LA_W-1:0] rd_done_la,
    output wire                        rd_err_valid,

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
    output wire                        wr_accept_valid,
    output wire [       `BZ_HID_W-1:0] wr_accept_hid,
    output wire                        wr_read_valid,
    output wire [       `BZ_HID_W-1:0] wr_read_hid,
    output wire                        wr_done_valid,
    output wire [       `BZ_HID_W-1:0] wr_done_hid,
    output wire                        wr_done_err,
    output wire [        `BZ_LA_W-1:0] wr_done_la,
    output wire                        wr_err_valid,

    output wire                 stream_valid,
    input  wire                 stream_ready,
    output wire [`BZ_DAT_W-1:0] stream_flit,

    output wire                  buffer_write_valid,
    input  wire                  buffer_write_ready,
    output wire [  `BZ_DB_W-1:0] buffer_write_line,
    output wire                  buffer_write_beat,
    output wire [`BZ_DATA_W-1:0] buffer_write_data,
    output wire                  buffer_write_err,
    output wire                  buffer_read_valid,
    input  wire                  buffer_read_ready,
    output wire [  `BZ_DB_W-1:0] buffer_read_line,
    output wire                  buffer_read_beat,
    output wire                  buffer_read_release,
    input  wire                  buffer_read_rvalid,
    input  wire [`BZ_DATA_W-1:0] buffer_read_data,
    input  wire [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam CONTEXT_N = `BZ_TRK_N + `BZ_RECALL_N;
  localparam CONTEXT_W = `BZ_DB_W + `BZ_AGENT_W + `BZ_TXN_W + `BZ_GRANT_W;
  localparam REQUEST_W = `BZ_HID_W + `BZ_LA_W;
  localparam NIBBLES = `BZ_SLICE_ADDR_W / 4;
  localparam PENDING_WRITE_N = 16;
  localparam PENDING_WRITE_IDX_W = 4;
  localparam [`BZ_DATOP_W-1:0] OP_COMP_DATA = `BZ_DAT_COMP_DATA;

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

  // read context and line per home id, written when the read is taken
  wire                 rd_take = rd_valid && rd_ready;
  wire [ `BZ_LA_W-1:0] rd_la = line_address(rd_slice_addr, slice_id);
  reg  [CONTEXT_N-1:0] to_buffer_reg;
  reg  [CONTEXT_N-1:0] read_err_reg;
  wire                 context_rd_en;
  wire [`BZ_HID_W-1:0] context_rd_addr;
  wire [CONTEXT_W-1:0] context_data;
  wire                 done_next;
  wire [`BZ_HID_W-1:0] done_hid_next;

  bz_ram_1r1w #(
      .WIDTH (CONTEXT_W),
      .DEPTH (CONTEXT_N),
      .ADDR_W(`BZ_HID_W)
  ) u_context (
      .clk    (clk),
      .wr_en  (rd_take),
      .wr_addr(rd_hid),
      .wr_data({rd_line, rd_tgt, rd_txn, rd_grant}),
      .rd_en  (context_rd_en),
      .rd_addr(context_rd_addr),
      .rd_data(context_data)
  );

  bz_ram_1r1w #(
      .WIDTH (`BZ_LA_W),
      .DEPTH (CONTEXT_N),
      .ADDR_W(`BZ_HID_W)
  ) u_la (
      .clk    (clk),
      .wr_en  (rd_take),
      .wr_addr(rd_hid),
      .wr_data(rd_la),
      .rd_en  (done_next),
      .rd_addr(done_hid_next),
      .rd_data(rd_done_la)
  );

  // read requests, registered at the end of the issue cycle
  wire request_valid;
  wire request_ready;
  wire [REQUEST_W-1:0] request_data;
  wire bypass_go;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(2)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid && !bypass_go),
      .in_ready (rd_ready),
      .in_data  ({rd_hid, rd_la}),
      .out_valid(request_valid),
      .out_ready(request_ready),
      .out_data (request_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [`BZ_HID_W-1:0] request_hid = request_data[REQUEST_W-1-:`BZ_HID_W];
  wire [`BZ_LA_W-1:0] request_la = request_data[`BZ_LA_W-1:0];

  // A read that meets a same-line pending write is parked on that write's
  // table entry, one parked read per entry, and the queue moves on. It
  // issues once the write's response has come back. A read of a line with a
  // parked read waits behind it to keep same-line order.
  wire [PENDING_WRITE_N-1:0] check_match;
  wire [PENDING_WRITE_N-1:0] pending_write_pending;
  wire [PENDING_WRITE_N*`BZ_SLICE_ADDR_W-1:0] pending_write_slice_addr_flat;
  reg [PENDING_WRITE_N-1:0] park_reg;
  reg [`BZ_HID_W-1:0] park_hid_reg[0:PENDING_WRITE_N-1];
  reg ar_valid_reg;
  reg [`BZ_HID_W-1:0] ar_id_reg;
  reg [`BZ_LA_W-1:0] ar_la_reg;
  wire [PENDING_WRITE_N-1:0] park_ready = park_reg & ~pending_write_pending;
  reg [PENDING_WRITE_IDX_W-1:0] go_idx;
  integer p;
  integer h;

  always @* begin
    go_idx = {PENDING_WRITE_IDX_W{1'b0}};
    for (p = PENDING_WRITE_N - 1; p >= 0; p = p - 1) begin
      if (park_ready[p]) begin
        go_idx = p[PENDING_WRITE_IDX_W-1:0];
      end
    end
  end

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire park_go = (park_ready != {PENDING_WRITE_N{1'b0}}) && ar_free;
  wire head_wait = |(check_match & park_reg);
  wire head_blocked = |(check_match & pending_write_pending);
  wire head_park = request_valid && head_blocked && !head_wait;
  wire head_go = request_valid && !head_blocked && !head_wait && ar_free && !park_go;
  // A read taken while the queue is empty is checked against the table as it is taken and,
  // with no write of its line pending, goes straight into the AR register.
  wire bypass_block;
  assign bypass_go = rd_take && !request_valid && !bypass_block && ar_free && !park_go;

  wire issue = park_go || head_go || bypass_go;
  wire [`BZ_SLICE_ADDR_W-1:0] go_slice_addr = pending_write_slice_addr_flat[go_idx*`BZ_SLICE_ADDR_W+:`BZ_SLICE_ADDR_W];
  wire [`BZ_HID_W-1:0] issue_hid = park_go ? park_hid_reg[go_idx] : request_valid ? request_hid : rd_hid;
  wire [`BZ_LA_W-1:0] issue_la = park_go ? line_address(
      go_slice_addr, slice_id
  ) : request_valid ? request_la : rd_la;

  assign request_ready = head_go || head_park;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_reg <= {PENDING_WRITE_N{1'b0}};
    end else begin
      park_reg <= (park_reg & ~(park_go ? ({{(PENDING_WRITE_N - 1) {1'b0}}, 1'b1} << go_idx) : {PENDING_WRITE_N{1'b0}})) |
          (head_park ? (check_match & pending_write_pending) : {PENDING_WRITE_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (h = 0; h < PENDING_WRITE_N; h = h + 1) begin
      if (head_park && check_match[h]) begin
        park_hid_reg[h] <= request_hid;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_id_reg <= issue_hid;
      ar_la_reg <= issue_la;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = {ar_la_reg, {`BZ_OFF_W{1'b0}}};
  assign m_axi_arlen   = `BZ_AXI_LEN_LINE;
  assign m_axi_arsize  = `BZ_AXI_SIZE_32B;
  assign m_axi_arburst = `BZ_AXI_BURST_INCR;

  // R beats enter a skid buffer, so RREADY is a register. The head drives
  // the egress or the data buffer, and the context of its home id is read
  // from the RAM as the head is loaded.
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_err = (m_axi_rresp != `BZ_AXI_RESP_OKAY) || read_err_reg[m_axi_rid];
  reg rready_reg;
  reg head_stream_reg;
  reg head_buffer_reg;
  reg [`BZ_HID_W-1:0] head_id_reg;
  reg [`BZ_DATA_W-1:0] head_data_reg;
  reg head_err_reg;
  reg head_last_reg;
  reg spare_valid_reg;
  reg spare_buffer_reg;
  reg [`BZ_HID_W-1:0] spare_id_reg;
  reg [`BZ_DATA_W-1:0] spare_data_reg;
  reg spare_err_reg;
  reg spare_last_reg;
  wire head_valid = head_stream_reg || head_buffer_reg;
  wire head_pop = (head_stream_reg && stream_ready) || (head_buffer_reg && buffer_write_ready);
  wire head_free = !head_valid || head_pop;
  wire head_from_spare = head_free && spare_valid_reg;
  wire head_from_r = head_free && !spare_valid_reg && r_fire;
  wire spare_load = r_fire && !head_from_r;
  wire spare_valid_next = (spare_valid_reg && !head_free) || spare_load;

  assign m_axi_rready = rready_reg;
  assign context_rd_en    = head_from_spare || head_from_r;
  assign context_rd_addr  = head_from_spare ? spare_id_reg : m_axi_rid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg      <= 1'b0;
      head_stream_reg <= 1'b0;
      head_buffer_reg <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      rready_reg      <= !spare_valid_next;
      spare_valid_reg <= spare_valid_next;
      if (head_from_spare) begin
        head_stream_reg <= !spare_buffer_reg;
        head_buffer_reg <= spare_buffer_reg;
      end else if (head_from_r) begin
        head_stream_reg <= !to_buffer_reg[m_axi_rid];
        head_buffer_reg <= to_buffer_reg[m_axi_rid];
      end else if (head_free) begin
        head_stream_reg <= 1'b0;
        head_buffer_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (head_from_spare) begin
      head_id_reg   <= spare_id_reg;
      head_data_reg <= spare_data_reg;
      head_err_reg  <= spare_err_reg;
      head_last_reg <= spare_last_reg;
    end else if (head_from_r) begin
      head_id_reg   <= m_axi_rid;
      head_data_reg <= m_axi_rdata;
      head_err_reg  <= r_err;
      head_last_reg <= m_axi_rlast;
    end
    if (spare_load) begin
      spare_buffer_reg <= to_buffer_reg[m_axi_rid];
      spare_id_reg <= m_axi_rid;
      spare_data_reg <= m_axi_rdata;
      spare_err_reg <= r_err;
      spare_last_reg <= m_axi_rlast;
    end
  end

  // an error marks the failing beat and every later beat of the line
  always @(posedge clk) begin
    if (!rst_n) begin
      read_err_reg <= {CONTEXT_N{1'b0}};
    end else begin
      if (rd_take) begin
        read_err_reg[rd_hid] <= 1'b0;
      end
      if (r_fire && (m_axi_rresp != `BZ_AXI_RESP_OKAY)) begin
        read_err_reg[m_axi_rid] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      to_buffer_reg[rd_hid] <= rd_to_buffer;
    end
  end

  // context fields
  wire [   `BZ_DB_W-1:0] context_line = context_data[CONTEXT_W-1-:`BZ_DB_W];
  wire [`BZ_AGENT_W-1:0] context_tgt = context_data[`BZ_TXN_W+`BZ_GRANT_W+:`BZ_AGENT_W];
  wire [  `BZ_TXN_W-1:0] context_txn = context_data[`BZ_GRANT_W+:`BZ_TXN_W];
  wire [`BZ_GRANT_W-1:0] context_grant = context_data[`BZ_GRANT_W-1:0];
  wire [ `BZ_MHID_W-1:0] head_flit_hid = {{(`BZ_MHID_W - `BZ_HID_W) {1'b0}}, head_id_reg};

  assign stream_valid = head_stream_reg;
  assign stream_flit = {
    head_data_reg,
    head_err_reg,
    context_grant,
    head_last_reg,
    head_last_reg,
    context_txn,
    head_flit_hid,
    context_tgt,
    OP_COMP_DATA
  };

  assign buffer_write_valid = head_buffer_reg;
  assign buffer_write_line = context_line;
  assign buffer_write_beat = head_last_reg;
  assign buffer_write_data = head_data_reg;
  assign buffer_write_err = head_err_reg;

  // read done once the last beat was written or sent
  reg done_valid_reg;
  reg [`BZ_HID_W-1:0] done_hid_reg;
  reg done_err_reg;
  reg err_valid_reg;

  assign done_next     = head_pop && head_last_reg;
  assign done_hid_next = head_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      err_valid_reg  <= 1'b0;
    end else begin
      done_valid_reg <= done_next;
      err_valid_reg  <= done_next && head_err_reg;
    end
  end

  always @(posedge clk) begin
    if (done_next) begin
      done_hid_reg <= head_id_reg;
      done_err_reg <= head_err_reg;
    end
  end

  assign rd_done_valid = done_valid_reg;
  assign rd_done_hid   = done_hid_reg;
  assign rd_done_err   = done_err_reg;
  assign rd_err_valid  = err_valid_reg;

  // writes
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
      .check_slice_addr             (request_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W]),
      .check_match                  (check_match),
      .bypass_slice_addr            (rd_slice_addr),
      .bypass_block                 (bypass_block),
      .pending_write_pending        (pending_write_pending),
      .pending_write_hold           (park_reg),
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

endmodule
