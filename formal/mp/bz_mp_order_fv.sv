`include "bz_defs.vh"

module bz_mp_order_fv (
    input wire clk,
    input wire [`BZ_HID_W-1:0] watch_in,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`BZ_HID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire m_axi_arready,
    input wire [`BZ_HID_W-1:0] m_axi_rid,
    input wire [`BZ_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,

    input wire rd_valid,
    input wire [`BZ_HID_W-1:0] rd_hid,
    input wire [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    input wire rd_to_buffer,
    input wire [`BZ_DB_W-1:0] rd_line,
    input wire [`BZ_AGENT_W-1:0] rd_tgt,
    input wire [`BZ_TXN_W-1:0] rd_txn,
    input wire [`BZ_GRANT_W-1:0] rd_grant,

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

    input wire stream_ready,
    input wire buffer_write_ready,
    input wire buffer_read_ready,
    input wire buffer_read_rvalid,
    input wire [`BZ_DATA_W-1:0] buffer_read_data,
    input wire [`BZ_STRB_W-1:0] buffer_read_strb
);

  localparam CONTEXT_N = `BZ_TRK_N + `BZ_RECALL_N;
  localparam PENDING_WRITE_N = 16;
  localparam PENDING_WRITE_IDX_W = 4;
  localparam HID_W = `BZ_HID_W;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam LA_W = `BZ_LA_W;

  // reset in the first cycle, the watched home id is fixed after it
  reg rst_n = 1'b0;
  reg [HID_W-1:0] watch;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) watch <= watch_in;
  end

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
  wire [HID_W-1:0] m_axi_arid;
  wire [`BZ_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire rd_ready;
  wire rd_done_valid;
  wire [HID_W-1:0] rd_done_hid;
  wire rd_done_err;
  wire [LA_W-1:0] rd_done_la;
  wire mem_write_ready;
  wire recall_write_ready;
  wire wr_accept_valid;
  wire [HID_W-1:0] wr_accept_hid;
  wire wr_done_valid;
  wire [HID_W-1:0] wr_done_hid;
  wire wr_done_err;
  wire [LA_W-1:0] wr_done_la;
  wire stream_valid;
  wire [`BZ_DAT_W-1:0] stream_flit;
  wire buffer_write_valid;
  wire [`BZ_DB_W-1:0] buffer_write_line;
  wire buffer_write_beat;
  wire [`BZ_DATA_W-1:0] buffer_write_data;
  wire buffer_write_err;
  wire buffer_read_valid;
  wire [`BZ_DB_W-1:0] buffer_read_line;
  wire buffer_read_beat;
  wire buffer_read_release;

  bz_mem_port u_port (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_id               (slice_id),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .rd_valid               (rd_valid),
      .rd_ready               (rd_ready),
      .rd_hid                 (rd_hid),
      .rd_slice_addr          (rd_slice_addr),
      .rd_to_buffer           (rd_to_buffer),
      .rd_line                (rd_line),
      .rd_tgt                 (rd_tgt),
      .rd_txn                 (rd_txn),
      .rd_grant               (rd_grant),
      .rd_done_valid          (rd_done_valid),
      .rd_done_hid            (rd_done_hid),
      .rd_done_err            (rd_done_err),
      .rd_done_la             (rd_done_la),
      .mem_write_valid        (mem_write_valid),
      .mem_write_ready        (mem_write_ready),
      .mem_write_hid          (mem_write_hid),
      .mem_write_slice_addr   (mem_write_slice_addr),
      .mem_write_line         (mem_write_line),
      .mem_write_release      (mem_write_release),
      .recall_write_valid     (recall_write_valid),
      .recall_write_ready     (recall_write_ready),
      .recall_write_hid       (recall_write_hid),
      .recall_write_slice_addr(recall_write_slice_addr),
      .recall_write_line      (recall_write_line),
      .recall_write_release   (recall_write_release),
      .wr_accept_valid        (wr_accept_valid),
      .wr_accept_hid          (wr_accept_hid),
      .wr_done_valid          (wr_done_valid),
      .wr_done_hid            (wr_done_hid),
      .wr_done_err            (wr_done_err),
      .wr_done_la             (wr_done_la),
      .stream_valid           (stream_valid),
      .stream_ready           (stream_ready),
      .stream_flit            (stream_flit),
      .buffer_write_valid     (buffer_write_valid),
      .buffer_write_ready     (buffer_write_ready),
      .buffer_write_line      (buffer_write_line),
      .buffer_write_beat      (buffer_write_beat),
      .buffer_write_data      (buffer_write_data),
      .buffer_write_err       (buffer_write_err),
      .buffer_read_valid      (buffer_read_valid),
      .buffer_read_ready      (buffer_read_ready),
      .buffer_read_line       (buffer_read_line),
      .buffer_read_beat       (buffer_read_beat),
      .buffer_read_release    (buffer_read_release),
      .buffer_read_rvalid     (buffer_read_rvalid),
      .buffer_read_data       (buffer_read_data),
      .buffer_read_strb       (buffer_read_strb)
  );

  // design state
  wire [PENDING_WRITE_N-1:0] pending_write_valid = u_port.u_write.pending_write_valid_reg;
  wire [PENDING_WRITE_N-1:0] pending_write_busy = u_port.u_write.pending_write_busy;
  wire [PENDING_WRITE_N*SLICE_ADDR_W-1:0] pending_write_slice_addr = u_port.pending_write_slice_addr_flat;
  wire write_issue = u_port.u_write.issue;
  wire [PENDING_WRITE_IDX_W-1:0] write_idx = u_port.u_write.pending_write_free_idx;
  wire [HID_W-1:0] write_hid = u_port.u_write.write_queue_hid;
  wire [SLICE_ADDR_W-1:0] write_slice_addr = u_port.u_write.write_queue_slice_addr;
  wire aw_valid = u_port.u_write.aw_valid_reg;
  wire [HID_W-1:0] aw_id = u_port.u_write.aw_id_reg;
  wire read_issue = u_port.issue;
  wire [HID_W-1:0] read_hid = u_port.issue_hid;
  wire [PENDING_WRITE_N-1:0] park = u_port.park_reg;
  wire request_head_valid = u_port.u_request.head_valid_reg;
  wire [HID_W+LA_W-1:0] request_head = u_port.u_request.head_data_reg;
  wire request_body_valid = u_port.u_request.body_count_reg != 0;
  wire [HID_W+LA_W-1:0] request_body = u_port.u_request.body_mem[0];
  wire head_valid = u_port.head_stream_reg || u_port.head_buffer_reg;
  wire [HID_W-1:0] head_id = u_port.head_id_reg;
  wire head_last = u_port.head_last_reg;
  wire spare_valid = u_port.spare_valid_reg;
  wire [HID_W-1:0] spare_id = u_port.spare_id_reg;
  wire spare_last = u_port.spare_last_reg;
  wire done_next = u_port.done_next;

  reg [HID_W-1:0] pending_write_hid[0:PENDING_WRITE_N-1];
  reg [HID_W-1:0] park_hid[0:PENDING_WRITE_N-1];
  integer n;
  always @* begin
    for (n = 0; n < PENDING_WRITE_N; n = n + 1) begin
      pending_write_hid[n] = u_port.u_write.pending_write_hid_reg[n];
      park_hid[n] = u_port.park_hid_reg[n];
    end
  end

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire rd_take = rd_valid && rd_ready;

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

  // memory: B only for a write whose address was taken, R only for read ids
  reg b_known;
  always @* begin
    b_known = 1'b0;
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      if (pending_write_valid[e] && aw_sent[e] && pending_write_hid[e] == m_axi_bid) b_known = 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      if (m_axi_bvalid) assume (b_known);
      if (m_axi_rvalid) assume (m_axi_rid < CONTEXT_N);
      if (rd_valid) assume (rd_hid < CONTEXT_N);
    end
  end

  // watched read: taken, issued, address taken, last beat in, done due
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_WAIT = 3'd1;
  localparam [2:0] R_ARQ = 3'd2;
  localparam [2:0] R_MEM = 3'd3;
  localparam [2:0] R_LAST = 3'd4;
  localparam [2:0] R_DONE = 3'd5;

  reg [2:0] r_state;
  reg [SLICE_ADDR_W-1:0] r_slice_addr;
  reg r_beat;
  reg older_valid;
  reg [PENDING_WRITE_IDX_W-1:0] older_idx;
  reg take_older;
  reg [PENDING_WRITE_IDX_W-1:0] take_older_idx;

  always @* begin
    take_older = 1'b0;
    take_older_idx = {PENDING_WRITE_IDX_W{1'b0}};
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      if (pending_write_valid[e] && pending_write_slice_addr[e*SLICE_ADDR_W+:SLICE_ADDR_W] == rd_slice_addr && !(b_fire && pending_write_hid[e] == m_axi_bid)) begin
        take_older = 1'b1;
        take_older_idx = e;
      end
    end
    if (write_issue && write_slice_addr == rd_slice_addr) begin
      take_older = 1'b1;
      take_older_idx = write_idx;
    end
  end

  wire watch_take = rd_take && rd_hid == watch;
  wire watch_issue = read_issue && read_hid == watch;
  wire watch_ar = ar_fire && m_axi_arid == watch;
  wire watch_r = r_fire && m_axi_rid == watch;
  wire watch_pop_last = done_next && head_id == watch;
  wire watch_done = rd_done_valid && rd_done_hid == watch;

  always @* begin
    if (rst_n) begin
      if (watch_take) assume (r_state == R_IDLE);
      if (m_axi_rvalid && m_axi_rid == watch) assume (r_state == R_MEM && m_axi_rlast == r_beat);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_state <= R_IDLE;
      older_valid <= 1'b0;
    end else begin
      if (older_valid && b_fire && pending_write_hid[older_idx] == m_axi_bid) older_valid <= 1'b0;
      case (r_state)
        R_IDLE:
        if (watch_take) begin
          r_state <= watch_issue ? R_ARQ : R_WAIT;
          r_slice_addr <= rd_slice_addr;
          older_valid <= take_older && !watch_issue;
          older_idx <= take_older_idx;
        end
        R_WAIT:  if (watch_issue) r_state <= R_ARQ;
        R_ARQ:
        if (watch_ar) begin
          r_state <= R_MEM;
          r_beat  <= 1'b0;
        end
        R_MEM:
        if (watch_r) begin
          r_beat <= 1'b1;
          if (m_axi_rlast) r_state <= R_LAST;
        end
        R_LAST:  if (watch_pop_last) r_state <= R_DONE;
        R_DONE:  if (watch_done) r_state <= R_IDLE;
        default: r_state <= R_IDLE;
      endcase
    end
  end

  // counts
  reg [4:0] aw_unsent_count;
  reg [4:0] aw_match_count;
  reg [4:0] watch_places;
  reg [1:0] watch_beats;
  reg [1:0] watch_lasts;
  reg park_at_older;
  reg places_on_line;
  always @* begin
    aw_unsent_count = 5'd0;
    aw_match_count = 5'd0;
    watch_places = 5'd0;
    park_at_older = 1'b1;
    places_on_line = 1'b1;
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      if (pending_write_valid[e] && !aw_sent[e]) aw_unsent_count = aw_unsent_count + 5'd1;
      if (pending_write_valid[e] && !aw_sent[e] && pending_write_hid[e] == m_axi_awid)
        aw_match_count = aw_match_count + 5'd1;
      if (park[e] && park_hid[e] == watch) begin
        watch_places = watch_places + 5'd1;
        if (older_valid && older_idx != e) park_at_older = 1'b0;
        if (pending_write_slice_addr[e*SLICE_ADDR_W+:SLICE_ADDR_W] != r_slice_addr)
          places_on_line = 1'b0;
      end
    end
    if (request_head_valid && request_head[HID_W+LA_W-1-:HID_W] == watch) begin
      watch_places = watch_places + 5'd1;
      if (request_head[LA_W-1-:SLICE_ADDR_W] != r_slice_addr) places_on_line = 1'b0;
    end
    if (request_body_valid && request_body[HID_W+LA_W-1-:HID_W] == watch) begin
      watch_places = watch_places + 5'd1;
      if (request_body[LA_W-1-:SLICE_ADDR_W] != r_slice_addr) places_on_line = 1'b0;
    end
    watch_beats = {1'b0, head_valid && head_id == watch} + {1'b0, spare_valid && spare_id == watch};
    watch_lasts = {1'b0, head_valid && head_id == watch && head_last} +
        {1'b0, spare_valid && spare_id == watch && spare_last};
  end

  // properties
  reg id_clash;
  reg line_clash;
  always @* begin
    id_clash   = 1'b0;
    line_clash = 1'b0;
    for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
      for (f = 0; f < PENDING_WRITE_N; f = f + 1) begin
        if (e != f && pending_write_valid[e] && pending_write_valid[f] && pending_write_hid[e] == pending_write_hid[f])
          id_clash = 1'b1;
        if (e != f && pending_write_busy[e] && pending_write_busy[f] && pending_write_slice_addr[e*SLICE_ADDR_W+:SLICE_ADDR_W] == pending_write_slice_addr[f*SLICE_ADDR_W+:SLICE_ADDR_W])
          line_clash = 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      write_id_unique : assert (!id_clash);
      write_line_unique : assert (!line_clash);
      write_address_once : assert (!aw_fire || aw_match_count == 5'd1);
      // a read issued in the cycle it is taken is judged by the writes pending as it is taken
      read_after_write : assert (!watch_issue || (r_state == R_IDLE ? !take_older : !older_valid));
      read_issue_once :
      assert (!watch_issue || r_state == R_WAIT || (r_state == R_IDLE && watch_take));
      read_address_once : assert (!watch_ar || r_state == R_ARQ);
      read_done_once : assert (!watch_done || r_state == R_DONE);
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      for (e = 0; e < PENDING_WRITE_N; e = e + 1) begin
        if (pending_write_valid[e] && !aw_sent[e])
          assert (aw_valid && aw_id == pending_write_hid[e]);
        if (aw_sent[e]) assert (pending_write_valid[e]);
        if (park[e]) assert (pending_write_busy[e]);
      end
      assert (aw_unsent_count == (aw_valid ? 5'd1 : 5'd0));
      assert (u_port.u_request.body_rd_reg == 0 && u_port.u_request.body_wr_reg == 0);
      assert (u_port.u_request.body_count_reg <= 1);
      if (u_port.u_request.body_count_reg != 0) assert (request_head_valid);
      assert (u_port.u_request.count_reg == request_head_valid + u_port.u_request.body_count_reg);
      if (u_port.u_request.in_ready_reg) assert (u_port.u_request.count_reg != 2);
      assert (r_state <= R_DONE);
      assert (watch_places == (r_state == R_WAIT ? 5'd1 : 5'd0));
      if (r_state == R_WAIT) assert (places_on_line && park_at_older);
      if (older_valid) begin
        assert (r_state == R_WAIT && pending_write_valid[older_idx]);
        assert (pending_write_slice_addr[older_idx*SLICE_ADDR_W+:SLICE_ADDR_W] == r_slice_addr);
      end
      assert ((u_port.ar_valid_reg && u_port.ar_id_reg == watch) == (r_state == R_ARQ));
      if (r_state == R_MEM) begin
        assert (watch_lasts == 2'd0 && watch_beats <= {1'b0, r_beat});
      end else if (r_state == R_LAST) begin
        assert (watch_lasts == 2'd1);
      end else begin
        assert (watch_beats == 2'd0);
      end
      if (spare_valid) assert (head_valid);
      if (u_port.rready_reg) assert (!spare_valid);
      if (head_valid && head_id == watch && head_last) assert (!(spare_valid && spare_id == watch));
      assert ((u_port.done_valid_reg && u_port.done_hid_reg == watch) == (r_state == R_DONE));
    end
  end

endmodule
