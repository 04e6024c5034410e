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
    output wire                 wr_done_valid,
    output wire [`BZ_HID_W-1:0] wr_done_hid,
    output wire                 wr_done_err,
    output wire [ `BZ_LA_W-1:0] wr_done_la,

    input  wire [`BZ_SLA_W-1:0] chk_sla,
    output wire [     PW_N-1:0] chk_match,
    output wire [     PW_N-1:0] pw_clear,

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
  localparam WQ_W = `BZ_HID_W + `BZ_LA_W + `BZ_DB_W + 1;
  localparam WJ_W = `BZ_DB_W + 1;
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

  // tracker and recall writes, round robin
  reg last_recall_reg;
  wire wq_in_ready;
  wire pick_recall = rwr_valid && (!twr_valid || !last_recall_reg);
  wire wq_push = (twr_valid || rwr_valid) && wq_in_ready;
  wire [WQ_W-1:0] wq_in_data = pick_recall ? {rwr_hid, line_address(
      rwr_sla, slice_id
  ), rwr_line, rwr_release} : {twr_hid, line_address(
      twr_sla, slice_id
  ), twr_line, twr_release};

  assign twr_ready = wq_in_ready && !pick_recall;
  assign rwr_ready = wq_in_ready && pick_recall;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_recall_reg <= 1'b0;
    end else if (wq_push) begin
      last_recall_reg <= pick_recall;
    end
  end

  wire            wq_valid;
  wire            wq_ready;
  wire [WQ_W-1:0] wq_data;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(2)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (twr_valid || rwr_valid),
      .in_ready (wq_in_ready),
      .in_data  (wq_in_data),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data (wq_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire    [`BZ_HID_W-1:0] wq_hid = wq_data[WQ_W-1-:`BZ_HID_W];
  wire    [ `BZ_LA_W-1:0] wq_la = wq_data[`BZ_LA_W+`BZ_DB_W:`BZ_DB_W+1];
  wire    [`BZ_SLA_W-1:0] wq_sla = wq_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLA_W];
  wire    [ `BZ_DB_W-1:0] wq_line = wq_data[`BZ_DB_W:1];
  wire                    wq_release = wq_data[0];

  // pending-write table
  reg     [     PW_N-1:0] pw_valid_reg;
  reg     [`BZ_SLA_W-1:0] pw_sla_reg                                    [0:PW_N-1];
  reg     [`BZ_HID_W-1:0] pw_hid_reg                                    [0:PW_N-1];
  reg     [     PW_N-1:0] pw_wq_match;
  reg     [     PW_N-1:0] pw_chk_match;
  reg     [     PW_N-1:0] pw_b_match;
  reg     [ PW_IDX_W-1:0] pw_free_idx;
  reg                     pw_free_any;
  integer                 e;
  integer                 f;

  always @* begin
    for (e = 0; e < PW_N; e = e + 1) begin
      pw_wq_match[e]  = pw_valid_reg[e] && (pw_sla_reg[e] == wq_sla);
      pw_chk_match[e] = pw_valid_reg[e] && (pw_sla_reg[e] == chk_sla);
      pw_b_match[e]   = pw_valid_reg[e] && (pw_hid_reg[e] == m_axi_bid);
    end
  end

  always @* begin
    pw_free_idx = {PW_IDX_W{1'b0}};
    pw_free_any = 1'b0;
    for (f = PW_N - 1; f >= 0; f = f - 1) begin
      if (!pw_valid_reg[f]) begin
        pw_free_idx = f[PW_IDX_W-1:0];
        pw_free_any = 1'b1;
      end
    end
  end

  assign chk_match = pw_chk_match;

  // responses are taken every cycle once reset is released
  reg live_reg;

  always @(posedge clk) begin
    live_reg <= rst_n;
  end

  // issue: enter the table, send the address, queue the data job
  reg                  aw_valid_reg;
  reg  [`BZ_HID_W-1:0] aw_id_reg;
  reg  [ `BZ_LA_W-1:0] aw_la_reg;
  wire                 wj_in_ready;
  wire                 aw_free = !aw_valid_reg || m_axi_awready;
  wire                 b_fire = m_axi_bvalid && live_reg;
  wire                 issue = wq_valid && pw_free_any && !(|pw_wq_match) && aw_free && wj_in_ready;

  assign wq_ready = issue;
  assign pw_clear = b_fire ? pw_b_match : {PW_N{1'b0}};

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
  reg     [`BZ_SLA_W-1:0] done_sla_reg;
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
    end else begin
      acc_valid_reg  <= issue;
      done_valid_reg <= b_fire;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      acc_hid_reg <= wq_hid;
    end
    if (b_fire) begin
      done_hid_reg <= m_axi_bid;
      done_err_reg <= (m_axi_bresp != `BZ_AXI_RESP_OKAY);
      done_sla_reg <= b_sla;
    end
  end

  assign wr_acc_valid  = acc_valid_reg;
  assign wr_acc_hid    = acc_hid_reg;
  assign wr_done_valid = done_valid_reg;
  assign wr_done_hid   = done_hid_reg;
  assign wr_done_err   = done_err_reg;
  assign wr_done_la    = line_address(done_sla_reg, slice_id);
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
      .in_data  ({wq_line, wq_release}),
      .out_valid(wj_valid),
      .out_ready(wj_ready),
      .out_data (wj_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg beat_reg;
  reg read_pending_reg;
  reg read_last_reg;
  wire [WF_COUNT_W-1:0] wf_count;
  wire wf_space = ({1'b0, wf_count} + {{WF_COUNT_W{1'b0}}, read_pending_reg}) < WF_DEPTH_CNT;
  wire br_fire = br_valid && br_ready;

  assign br_valid   = wj_valid && wf_space;
  assign br_line    = wj_data[WJ_W-1:1];
  assign br_beat    = beat_reg;
  assign br_release = wj_data[0] && beat_reg;
  assign wj_ready   = br_fire && beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg         <= 1'b0;
      read_pending_reg <= 1'b0;
      read_last_reg    <= 1'b0;
    end else begin
      if (br_fire) begin
        beat_reg <= !beat_reg;
      end
      read_pending_reg <= br_fire;
      read_last_reg    <= br_fire && beat_reg;
    end
  end

  // write data fifo, its head drives the w channel
  wire [WF_W-1:0] wf_out;
  // space is reserved before each read, so the fifo always takes the data
  /* verilator lint_off UNUSEDSIGNAL */
  wire            wf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_fifo #(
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
