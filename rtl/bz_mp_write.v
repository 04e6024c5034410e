`include "bz_defs.vh"

module bz_mp_write #(
    parameter PW_N = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`BZ_SLICE_W-1:0] slice_id,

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
    output wire                 wr_read_valid,
    output wire [`BZ_HID_W-1:0] wr_read_hid,
    output wire                 wr_done_valid,
    output wire [`BZ_HID_W-1:0] wr_done_hid,
    output wire                 wr_done_err,
    output wire [ `BZ_LA_W-1:0] wr_done_la,
    output wire                 wr_err_valid,

    input  wire [     `BZ_SLA_W-1:0] chk_sla,
    output wire [          PW_N-1:0] chk_match,
    input  wire [     `BZ_SLA_W-1:0] byp_sla,
    output wire                      byp_block,
    output wire [          PW_N-1:0] pw_pending,
    input  wire [          PW_N-1:0] pw_hold,
    output wire [PW_N*`BZ_SLA_W-1:0] pw_sla_flat,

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

    output wire                  br_valid,
    input  wire                  br_ready,
    output wire [  `BZ_DB_W-1:0] br_line,
    output wire                  br_beat,
    output wire                  br_release,
    input  wire                  br_rvalid,
    input  wire [`BZ_DATA_W-1:0] br_data,
    input  wire [`BZ_STRB_W-1:0] br_strb
);

  localparam PW_IDX_W = $clog2(PW_N);
  localparam WJ_W = `BZ_HID_W + `BZ_DB_W + 1;
  localparam WJ_DEPTH = 4;
  localparam WF_W = `BZ_DATA_W + `BZ_STRB_W + 1;
  localparam WF_DEPTH = 3;
  localparam WF_COUNT_W = 2;
  localparam [WF_COUNT_W:0] WF_DEPTH_CNT = WF_DEPTH;
  localparam NIBBLES = `BZ_SLA_W / 4;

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

  // One holding register per requester. The ready is registered, so a
  // requester can hand over a write every other cycle, the rate of the two
  // W beats of a line.
  reg                  t_valid_reg;
  reg  [`BZ_HID_W-1:0] t_hid_reg;
  reg  [ `BZ_LA_W-1:0] t_la_reg;
  reg  [ `BZ_DB_W-1:0] t_line_reg;
  reg                  t_release_reg;
  reg                  r_valid_reg;
  reg  [`BZ_HID_W-1:0] r_hid_reg;
  reg  [ `BZ_LA_W-1:0] r_la_reg;
  reg  [ `BZ_DB_W-1:0] r_line_reg;
  reg                  r_release_reg;
  reg                  twr_ready_reg;
  reg                  rwr_ready_reg;
  reg                  last_recall_reg;
  wire                 t_take = twr_valid && twr_ready_reg;
  wire                 r_take = rwr_valid && rwr_ready_reg;
  wire                 pick_recall = r_valid_reg && (!t_valid_reg || !last_recall_reg);
  wire                 wq_valid = t_valid_reg || r_valid_reg;
  wire                 wq_ready;
  wire                 t_issue = wq_ready && !pick_recall;
  wire                 r_issue = wq_ready && pick_recall;
  wire                 t_valid_next = (t_valid_reg && !t_issue) || t_take;
  wire                 r_valid_next = (r_valid_reg && !r_issue) || r_take;

  assign twr_ready = twr_ready_reg;
  assign rwr_ready = rwr_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg     <= 1'b0;
      r_valid_reg     <= 1'b0;
      twr_ready_reg   <= 1'b0;
      rwr_ready_reg   <= 1'b0;
      last_recall_reg <= 1'b0;
    end else begin
      t_valid_reg   <= t_valid_next;
      r_valid_reg   <= r_valid_next;
      twr_ready_reg <= !t_valid_next;
      rwr_ready_reg <= !r_valid_next;
      if (wq_ready) begin
        last_recall_reg <= pick_recall;
      end
    end
  end

  always @(posedge clk) begin
    if (t_take) begin
      t_hid_reg     <= twr_hid;
      t_la_reg      <= line_address(twr_sla, slice_id);
      t_line_reg    <= twr_line;
      t_release_reg <= twr_release;
    end
    if (r_take) begin
      r_hid_reg     <= rwr_hid;
      r_la_reg      <= line_address(rwr_sla, slice_id);
      r_line_reg    <= rwr_line;
      r_release_reg <= rwr_release;
    end
  end

  wire    [`BZ_HID_W-1:0] wq_hid = pick_recall ? r_hid_reg : t_hid_reg;
  wire    [ `BZ_LA_W-1:0] wq_la = pick_recall ? r_la_reg : t_la_reg;
  wire    [`BZ_SLA_W-1:0] wq_sla = wq_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLA_W];
  wire    [ `BZ_DB_W-1:0] wq_line = pick_recall ? r_line_reg : t_line_reg;
  wire                    wq_release = pick_recall ? r_release_reg : t_release_reg;

  // pending-write table
  reg     [     PW_N-1:0] pw_valid_reg;
  wire    [     PW_N-1:0] pw_busy = pw_valid_reg | pw_hold;
  reg     [`BZ_SLA_W-1:0] pw_sla_reg                                               [0:PW_N-1];
  reg     [`BZ_HID_W-1:0] pw_hid_reg                                               [0:PW_N-1];
  reg     [     PW_N-1:0] pw_wq_match;
  reg     [     PW_N-1:0] pw_chk_match;
  reg     [     PW_N-1:0] pw_byp_match;
  reg     [     PW_N-1:0] pw_b_match;
  reg     [     PW_N-1:0] pw_id_match;
  reg     [ PW_IDX_W-1:0] pw_free_idx;
  reg                     pw_free_any;
  integer                 e;
  integer                 f;

  always @* begin
    for (e = 0; e < PW_N; e = e + 1) begin
      pw_wq_match[e]  = pw_busy[e] && (pw_sla_reg[e] == wq_sla);
      pw_chk_match[e] = pw_busy[e] && (pw_sla_reg[e] == chk_sla);
      pw_byp_match[e] = pw_busy[e] && (pw_sla_reg[e] == byp_sla);
      pw_b_match[e]   = pw_valid_reg[e] && (pw_hid_reg[e] == m_axi_bid);
      pw_id_match[e]  = pw_valid_reg[e] && (pw_hid_reg[e] == wq_hid);
    end
  end

  always @* begin
    pw_free_idx = {PW_IDX_W{1'b0}};
    pw_free_any = 1'b0;
    for (f = PW_N - 1; f >= 0; f = f - 1) begin
      if (!pw_busy[f]) begin
        pw_free_idx = f[PW_IDX_W-1:0];
        pw_free_any = 1'b1;
      end
    end
  end

  // An entry with a parked read stays taken after its response, because
  // the read issues with the entry's line.
  genvar x;
  generate
    for (x = 0; x < PW_N; x = x + 1) begin : g_sla
      assign pw_sla_flat[x*`BZ_SLA_W+:`BZ_SLA_W] = pw_sla_reg[x];
    end
  endgenerate

  assign chk_match = pw_chk_match;

  // a read that skips the queue must not pass a write of its line in the table or in a
  // holding register, which may enter the table in this cycle
  assign byp_block = (|pw_byp_match) ||
                     (t_valid_reg && (t_la_reg[`BZ_LA_W-1-:`BZ_SLA_W] == byp_sla)) ||
                     (r_valid_reg && (r_la_reg[`BZ_LA_W-1-:`BZ_SLA_W] == byp_sla));
  assign pw_pending = pw_valid_reg;

  // responses are taken every cycle once reset is released
  reg live_reg;

  always @(posedge clk) begin
    live_reg <= rst_n;
  end

  // issue: enter the table, send the address, queue the data job
  reg aw_valid_reg;
  reg [`BZ_HID_W-1:0] aw_id_reg;
  reg [`BZ_LA_W-1:0] aw_la_reg;
  wire wj_in_ready;
  wire aw_free = !aw_valid_reg || m_axi_awready;
  wire b_fire = m_axi_bvalid && live_reg;
  // a home id reused by a new transaction waits for the response of its last write, so at
  // most one write per id is outstanding
  wire                 issue = wq_valid && pw_free_any && !(|pw_wq_match) && !(|pw_id_match) &&
                               aw_free && wj_in_ready;

  assign wq_ready = issue;
  wire [PW_N-1:0] pw_clear = b_fire ? pw_b_match : {PW_N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pw_valid_reg <= {PW_N{1'b0}};
    end else begin
      pw_valid_reg <= (pw_valid_reg & ~pw_clear) |
                      (issue ? ({{(PW_N - 1) {1'b0}}, 1'b1} << pw_free_idx) : {PW_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pw_sla_reg[pw_free_idx] <= wq_sla;
      pw_hid_reg[pw_free_idx] <= wq_hid;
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
      aw_id_reg <= wq_hid;
      aw_la_reg <= wq_la;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = {aw_la_reg, {`BZ_OFF_W{1'b0}}};
  assign m_axi_awlen   = `BZ_AXI_LEN_LINE;
  assign m_axi_awsize  = `BZ_AXI_SIZE_32B;
  assign m_axi_awburst = `BZ_AXI_BURST_INCR;

  // accept and done pulses
  reg                     acc_valid_reg;
  reg     [`BZ_HID_W-1:0] acc_hid_reg;
  reg                     done_valid_reg;
  reg     [`BZ_HID_W-1:0] done_hid_reg;
  reg                     done_err_reg;
  reg     [ `BZ_LA_W-1:0] done_la_reg;
  reg                     err_valid_reg;
  reg     [`BZ_SLA_W-1:0] b_sla;
  integer                 g;

  // line of the finished write, from its table entry
  always @* begin
    b_sla = {`BZ_SLA_W{1'b0}};
    for (g = 0; g < PW_N; g = g + 1) begin
      b_sla = b_sla | (pw_b_match[g] ? pw_sla_reg[g] : {`BZ_SLA_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
      err_valid_reg  <= 1'b0;
    end else begin
      acc_valid_reg  <= issue && wq_release;
      done_valid_reg <= b_fire;
      err_valid_reg  <= b_fire && (m_axi_bresp != `BZ_AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      acc_hid_reg <= wq_hid;
    end
    if (b_fire) begin
      done_hid_reg <= m_axi_bid;
      done_err_reg <= (m_axi_bresp != `BZ_AXI_RESP_OKAY);
      done_la_reg  <= line_address(b_sla, slice_id);
    end
  end

  assign wr_acc_valid  = acc_valid_reg;
  assign wr_acc_hid    = acc_hid_reg;
  assign wr_done_valid = done_valid_reg;
  assign wr_done_hid   = done_hid_reg;
  assign wr_done_err   = done_err_reg;
  assign wr_done_la    = done_la_reg;
  assign wr_err_valid  = err_valid_reg;
  assign m_axi_bready  = live_reg;

  // data jobs, two buffer reads per line
  wire            wj_valid;
  wire            wj_ready;
  wire [WJ_W-1:0] wj_data;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(WJ_W),
      .DEPTH(WJ_DEPTH)
  ) u_wj (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (wj_in_ready),
      .in_data  ({wq_hid, wq_line, wq_release}),
      .out_valid(wj_valid),
      .out_ready(wj_ready),
      .out_data (wj_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // buffer reads leave a register, space in the data fifo is reserved first
  reg br_valid_reg;
  reg [`BZ_HID_W-1:0] br_hid_reg;
  reg [`BZ_DB_W-1:0] br_line_reg;
  reg br_beat_reg;
  reg br_release_reg;
  reg next_beat_reg;
  reg read_pending_reg;
  reg read_last_reg;
  wire [WF_COUNT_W-1:0] wf_count;
  wire br_fire = br_valid && br_ready;
  wire wf_pop = m_axi_wvalid && m_axi_wready;
  wire [WF_COUNT_W:0] wf_reserved = {1'b0, wf_count} + {{WF_COUNT_W{1'b0}}, read_pending_reg} +
      {{WF_COUNT_W{1'b0}}, br_valid_reg} - {{WF_COUNT_W{1'b0}}, wf_pop};
  wire br_load = (!br_valid_reg || br_fire) && wj_valid && (wf_reserved < WF_DEPTH_CNT);

  assign br_valid   = br_valid_reg;
  assign br_line    = br_line_reg;
  assign br_beat    = br_beat_reg;
  assign br_release = br_release_reg;
  assign wj_ready   = br_load && next_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      br_valid_reg     <= 1'b0;
      next_beat_reg    <= 1'b0;
      read_pending_reg <= 1'b0;
      read_last_reg    <= 1'b0;
    end else begin
      if (br_load) begin
        br_valid_reg  <= 1'b1;
        next_beat_reg <= !next_beat_reg;
      end else if (br_fire) begin
        br_valid_reg <= 1'b0;
      end
      read_pending_reg <= br_fire;
      read_last_reg    <= br_fire && br_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (br_load) begin
      br_hid_reg     <= wj_data[WJ_W-1-:`BZ_HID_W];
      br_line_reg    <= wj_data[`BZ_DB_W:1];
      br_beat_reg    <= next_beat_reg;
      br_release_reg <= wj_data[0] && next_beat_reg;
    end
  end

  // A write whose line stays with its writer is reported after the second read of the line
  // instead of at issue, because the writer may clear or hand on the line once it is told.
  reg                  kept_valid_reg;
  reg  [`BZ_HID_W-1:0] kept_hid_reg;
  wire                 kept_read = br_fire && br_beat_reg && !br_release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept_valid_reg <= 1'b0;
    end else begin
      kept_valid_reg <= kept_read;
    end
  end

  always @(posedge clk) begin
    if (kept_read) begin
      kept_hid_reg <= br_hid_reg;
    end
  end

  assign wr_read_valid = kept_valid_reg;
  assign wr_read_hid   = kept_hid_reg;

  // write data fifo, its head drives the w channel
  wire [WF_W-1:0] wf_out;
  // space is reserved before each read, so the fifo always takes the data
  /* verilator lint_off UNUSEDSIGNAL */
  wire            wf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_ram_fifo #(
      .WIDTH(WF_W),
      .DEPTH(WF_DEPTH)
  ) u_wf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (br_rvalid),
      .in_ready (wf_in_ready),
      .in_data  ({read_last_reg, br_strb, br_data}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (wf_out),
      .count    (wf_count)
  );

  assign m_axi_wlast = wf_out[WF_W-1];
  assign m_axi_wstrb = wf_out[`BZ_DATA_W+:`BZ_STRB_W];
  assign m_axi_wdata = wf_out[`BZ_DATA_W-1:0];

endmodule
