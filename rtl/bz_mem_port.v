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

    input  wire                   rd_valid,
    output wire                   rd_ready,
    input  wire [  `BZ_HID_W-1:0] rd_hid,
    input  wire [  `BZ_SLA_W-1:0] rd_sla,
    input  wire                   rd_to_buf,
    input  wire [   `BZ_DB_W-1:0] rd_line,
    input  wire [`BZ_AGENT_W-1:0] rd_tgt,
    input  wire [  `BZ_TXN_W-1:0] rd_txn,
    input  wire [`BZ_GRANT_W-1:0] rd_grant,
    output wire                   rd_done_valid,
    output wire [  `BZ_HID_W-1:0] rd_done_hid,
    output wire                   rd_done_err,
    output wire [   `BZ_LA_W-1:0] rd_done_la,

    input  wire                 twr_valid,
    output wire                 twr_ready,
    input  wire [`BZ_HID_W-1:0] twr_hid,
    input  wire [`BZ_SLA_W-1:0] twr_sla,
    input  wire [ `BZ_DB_W-1:0] twr_line,
    input  wire                 twr_release,
    input  wire                 rwr_valid,
    output wire                 rwr_ready,
    input  wire [`BZ_HID_W-1:0] rwr_hid,
    input  wire [`BZ_SLA_W-1:0] rwr_sla,
    input  wire [ `BZ_DB_W-1:0] rwr_line,
    input  wire                 rwr_release,
    output wire                 wr_acc_valid,
    output wire [`BZ_HID_W-1:0] wr_acc_hid,
    output wire                 wr_done_valid,
    output wire [`BZ_HID_W-1:0] wr_done_hid,
    output wire                 wr_done_err,
    output wire [ `BZ_LA_W-1:0] wr_done_la,

    output wire                 str_valid,
    input  wire                 str_ready,
    output wire [`BZ_DAT_W-1:0] str_flit,

    output wire                  bw_valid,
    input  wire                  bw_ready,
    output wire [  `BZ_DB_W-1:0] bw_line,
    output wire                  bw_beat,
    output wire [`BZ_DATA_W-1:0] bw_data,
    output wire                  bw_err,
    output wire                  br_valid,
    input  wire                  br_ready,
    output wire [  `BZ_DB_W-1:0] br_line,
    output wire                  br_beat,
    output wire                  br_release,
    input  wire                  br_rvalid,
    input  wire [`BZ_DATA_W-1:0] br_data,
    input  wire [`BZ_STRB_W-1:0] br_strb
);

  localparam CTX_N = `BZ_TRK_N + `BZ_RCL_N;
  localparam CTX_W = 1 + `BZ_DB_W + `BZ_AGENT_W + `BZ_TXN_W + `BZ_GRANT_W;
  localparam RQ_W = `BZ_HID_W + `BZ_LA_W + CTX_W;
  localparam SKID_DEPTH = 2;
  localparam SK_W = 2 + CTX_W + `BZ_HID_W + `BZ_DATA_W;
  localparam NIBBLES = `BZ_SLA_W / 4;
  localparam PW_N = 16;
  localparam [`BZ_DATOP_W-1:0] OP_COMP_DATA = `BZ_DAT_COMP_DATA;

  function [`BZ_LA_W-1:0] line_address;
    input [`BZ_SLA_W-1:0] sla;
    input [`BZ_SLICE_W-1:0] slice;
    integer n;
    reg [`BZ_SLICE_W-1:0] fold;
    begin
      fold = slice;
      for (n = 0; n < NIBBLES; n = n + 1) begin
        fold = fold ^ sla[n*4+:4];
      end
      line_address = {sla, fold};
    end
  endfunction

  // read requests, registered at the end of the issue cycle
  wire rq_valid;
  wire rq_ready;
  wire [RQ_W-1:0] rq_data;
  wire [RQ_W-1:0] rq_in_data = {
    rd_hid, line_address(rd_sla, slice_id), rd_to_buf, rd_line, rd_tgt, rd_txn, rd_grant
  };

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid),
      .in_ready (rd_ready),
      .in_data  (rq_in_data),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data (rq_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [`BZ_HID_W-1:0] rq_hid = rq_data[RQ_W-1-:`BZ_HID_W];
  wire [`BZ_LA_W-1:0] rq_la = rq_data[CTX_W+:`BZ_LA_W];
  wire [CTX_W-1:0] rq_ctx = rq_data[CTX_W-1:0];

  // A read that meets a same-line pending write is parked until the writes
  // it saw have finished. Reads to other lines pass it, a read to the parked
  // line waits behind it to keep same-line order.
  wire [PW_N-1:0] chk_match;
  wire [PW_N-1:0] pw_clear;
  reg park_valid_reg;
  reg [`BZ_HID_W-1:0] park_hid_reg;
  reg [`BZ_LA_W-1:0] park_la_reg;
  reg [CTX_W-1:0] park_ctx_reg;
  reg [PW_N-1:0] park_wait_reg;
  reg ar_valid_reg;
  reg [`BZ_HID_W-1:0] ar_id_reg;
  reg [`BZ_LA_W-1:0] ar_la_reg;
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire park_go = park_valid_reg && (park_wait_reg == {PW_N{1'b0}}) && ar_free;
  wire head_same = park_valid_reg && (park_la_reg == rq_la);
  wire head_blocked = |chk_match;
  wire head_go = rq_valid && !head_blocked && !head_same && ar_free && !park_go;
  wire head_park = rq_valid && head_blocked && !head_same && (!park_valid_reg || park_go);
  wire issue = park_go || head_go;
  wire [`BZ_HID_W-1:0] issue_hid = park_go ? park_hid_reg : rq_hid;
  wire [`BZ_LA_W-1:0] issue_la = park_go ? park_la_reg : rq_la;
  wire [CTX_W-1:0] issue_ctx = park_go ? park_ctx_reg : rq_ctx;

  assign rq_ready = head_go || head_park;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid_reg <= 1'b0;
      park_wait_reg  <= {PW_N{1'b0}};
    end else begin
      if (head_park) begin
        park_valid_reg <= 1'b1;
        park_wait_reg  <= chk_match & ~pw_clear;
      end else begin
        park_valid_reg <= park_valid_reg && !park_go;
        park_wait_reg  <= park_wait_reg & ~pw_clear;
      end
    end
  end

  always @(posedge clk) begin
    if (head_park) begin
      park_hid_reg <= rq_hid;
      park_la_reg  <= rq_la;
      park_ctx_reg <= rq_ctx;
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

  // read context per home id, written when the address is issued
  reg [CTX_W-1:0] ctx_mem  [0:CTX_N-1];
  reg [CTX_N-1:0] rerr_reg;

  always @(posedge clk) begin
    if (issue) begin
      ctx_mem[issue_hid] <= issue_ctx;
    end
  end

  // line per home id for the error log, kept in a small RAM
  wire                 done_next;
  wire [`BZ_HID_W-1:0] done_hid_next;
  wire [`BZ_SLA_W-1:0] done_sla;

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLA_W),
      .DEPTH (CTX_N),
      .ADDR_W(`BZ_HID_W)
  ) u_la (
      .clk    (clk),
      .wr_en  (issue),
      .wr_addr(issue_hid),
      .wr_data(issue_la[`BZ_LA_W-1-:`BZ_SLA_W]),
      .rd_en  (done_next),
      .rd_addr(done_hid_next),
      .rd_data(done_sla)
  );

  // r beats: straight through when the skid buffer is empty, else queued
  wire             r_fire = m_axi_rvalid && m_axi_rready;
  wire [CTX_W-1:0] r_ctx = ctx_mem[m_axi_rid];
  wire             r_resp_err = (m_axi_rresp != `BZ_AXI_RESP_OKAY);
  wire             r_err = r_resp_err || rerr_reg[m_axi_rid];
  wire [ SK_W-1:0] r_entry = {m_axi_rlast, r_err, r_ctx, m_axi_rid, m_axi_rdata};

  wire             sk_valid;
  wire [ SK_W-1:0] sk_data;
  wire             sk_pop;
  wire             sk_push;
  wire             out_valid = sk_valid || m_axi_rvalid;
  wire [ SK_W-1:0] out_entry = sk_valid ? sk_data : r_entry;
  wire             out_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rerr_reg <= {CTX_N{1'b0}};
    end else begin
      if (issue) begin
        rerr_reg[issue_hid] <= 1'b0;
      end
      if (r_fire && r_resp_err) begin
        rerr_reg[m_axi_rid] <= 1'b1;
      end
    end
  end

  // ready stays low while reset is applied
  reg  live_reg;
  wire sk_in_ready;

  always @(posedge clk) begin
    live_reg <= rst_n;
  end

  assign m_axi_rready = sk_in_ready && live_reg;

  assign sk_pop = sk_valid && out_ready;
  assign sk_push = r_fire && (sk_valid || !out_ready);

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(SK_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sk_push),
      .in_ready (sk_in_ready),
      .in_data  (r_entry),
      .out_valid(sk_valid),
      .out_ready(sk_pop),
      .out_data (sk_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // beat fields
  wire                   out_last = out_entry[SK_W-1];
  wire                   out_err = out_entry[SK_W-2];
  wire                   out_to_buf = out_entry[SK_W-3];
  wire [   `BZ_DB_W-1:0] out_line = out_entry[SK_W-4-:`BZ_DB_W];
  wire [`BZ_AGENT_W-1:0] out_tgt = out_entry[SK_W-4-`BZ_DB_W-:`BZ_AGENT_W];
  wire [  `BZ_TXN_W-1:0] out_txn = out_entry[`BZ_GRANT_W+`BZ_HID_W+`BZ_DATA_W+:`BZ_TXN_W];
  wire [`BZ_GRANT_W-1:0] out_grant = out_entry[`BZ_HID_W+`BZ_DATA_W+:`BZ_GRANT_W];
  wire [  `BZ_HID_W-1:0] out_hid = out_entry[`BZ_DATA_W+:`BZ_HID_W];
  wire [ `BZ_DATA_W-1:0] out_data = out_entry[`BZ_DATA_W-1:0];
  wire [ `BZ_MHID_W-1:0] out_mhid = {{(`BZ_MHID_W - `BZ_HID_W) {1'b0}}, out_hid};

  // Fills pass a register stage, which takes the context lookup and the
  // buffer port arbitration apart. Streamed beats still go straight through.
  reg                    fill_valid_reg;
  reg  [   `BZ_DB_W-1:0] fill_line_reg;
  reg                    fill_beat_reg;
  reg  [ `BZ_DATA_W-1:0] fill_data_reg;
  reg                    fill_err_reg;
  reg  [  `BZ_HID_W-1:0] fill_hid_reg;
  reg                    pend_reg;
  reg  [  `BZ_HID_W-1:0] pend_hid_reg;
  reg                    pend_err_reg;
  wire                   fill_in_ready = !fill_valid_reg || (bw_valid && bw_ready);
  wire                   fill_done = bw_valid && bw_ready && fill_beat_reg;
  wire                   out_fire = out_valid && out_ready;

  assign out_ready = out_to_buf ? fill_in_ready : str_ready;
  assign str_valid = out_valid && !out_to_buf;
  assign str_flit = {
    out_data, out_err, out_grant, out_last, out_last, out_txn, out_mhid, out_tgt, OP_COMP_DATA
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else if (fill_in_ready) begin
      fill_valid_reg <= out_valid && out_to_buf;
    end
  end

  always @(posedge clk) begin
    if (fill_in_ready && out_valid && out_to_buf) begin
      fill_line_reg <= out_line;
      fill_beat_reg <= out_last;
      fill_data_reg <= out_data;
      fill_err_reg  <= out_err;
      fill_hid_reg  <= out_hid;
    end
  end

  // a last fill beat waits while an earlier fill done is still pending
  assign bw_valid = fill_valid_reg && !(pend_reg && fill_beat_reg);
  assign bw_line  = fill_line_reg;
  assign bw_beat  = fill_beat_reg;
  assign bw_data  = fill_data_reg;
  assign bw_err   = fill_err_reg;

  // Read done once the last beat was written or sent. A fill done that meets
  // a streamed done is held until a cycle without one.
  wire                 stream_done = out_fire && !out_to_buf && out_last;
  wire                 fill_report = !stream_done && (pend_reg || fill_done);
  reg                  done_valid_reg;
  reg  [`BZ_HID_W-1:0] done_hid_reg;
  reg                  done_err_reg;

  assign done_next     = stream_done || fill_report;
  assign done_hid_next = stream_done ? out_hid : (pend_reg ? pend_hid_reg : fill_hid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      pend_reg       <= 1'b0;
    end else begin
      done_valid_reg <= done_next;
      pend_reg       <= (pend_reg || fill_done) && stream_done;
    end
  end

  always @(posedge clk) begin
    if (fill_done) begin
      pend_hid_reg <= fill_hid_reg;
      pend_err_reg <= fill_err_reg;
    end
    if (done_next) begin
      done_hid_reg <= done_hid_next;
      done_err_reg <= stream_done ? out_err : (pend_reg ? pend_err_reg : fill_err_reg);
    end
  end

  assign rd_done_valid = done_valid_reg;
  assign rd_done_hid   = done_hid_reg;
  assign rd_done_err   = done_err_reg;
  assign rd_done_la    = line_address(done_sla, slice_id);

  // writes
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
      .chk_sla      (rq_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLA_W]),
      .chk_match    (chk_match),
      .pw_clear     (pw_clear),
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

endmodule
