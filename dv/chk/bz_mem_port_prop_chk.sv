`include "bz_defs.vh"

module bz_mem_port_prop_chk #(
    parameter PENDING_WRITE_N = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               m_axi_awvalid,
    input logic                               m_axi_awready,
    input logic [              `BZ_HID_W-1:0] m_axi_awid,
    input logic                               m_axi_bvalid,
    input logic                               m_axi_bready,
    input logic [              `BZ_HID_W-1:0] m_axi_bid,
    input logic                               m_axi_arvalid,
    input logic                               m_axi_arready,
    input logic [              `BZ_HID_W-1:0] m_axi_arid,
    input logic                               m_axi_rvalid,
    input logic                               m_axi_rready,
    input logic [              `BZ_HID_W-1:0] m_axi_rid,
    input logic                               m_axi_rlast,
    input logic                               rd_valid,
    input logic                               rd_ready,
    input logic [              `BZ_HID_W-1:0] rd_hid,
    input logic [       `BZ_SLICE_ADDR_W-1:0] rd_slice_addr,
    input logic                               rd_done_valid,
    input logic [              `BZ_HID_W-1:0] rd_done_hid,
    input logic                               mem_write_valid,
    input logic                               mem_write_ready,
    input logic [              `BZ_HID_W-1:0] mem_write_hid,
    input logic [               `BZ_DB_W-1:0] mem_write_line,
    input logic                               mem_write_release,
    input logic                               recall_write_valid,
    input logic                               recall_write_ready,
    input logic [              `BZ_HID_W-1:0] recall_write_hid,
    input logic [               `BZ_DB_W-1:0] recall_write_line,
    input logic                               recall_write_release,
    input logic                               wr_accept_valid,
    input logic [              `BZ_HID_W-1:0] wr_accept_hid,
    input logic                               wr_read_valid,
    input logic [              `BZ_HID_W-1:0] wr_read_hid,
    input logic                               buffer_read_valid,
    input logic                               buffer_read_ready,
    input logic [               `BZ_DB_W-1:0] buffer_read_line,
    input logic                               read_issue,
    input logic [              `BZ_HID_W-1:0] read_hid,
    input logic                               done_next,
    input logic [              `BZ_HID_W-1:0] head_id,
    input logic [        PENDING_WRITE_N-1:0] pending_write_valid,
    input logic [        PENDING_WRITE_N-1:0] pending_write_busy,
    input logic [        PENDING_WRITE_N-1:0] pending_write_b_match,
    input logic [              `BZ_HID_W-1:0] pending_write_hid       [PENDING_WRITE_N],
    input logic [       `BZ_SLICE_ADDR_W-1:0] pending_write_slice_addr[PENDING_WRITE_N],
    input logic                               write_issue,
    input logic [$clog2(PENDING_WRITE_N)-1:0] write_idx,
    input logic [       `BZ_SLICE_ADDR_W-1:0] write_slice_addr
);

  localparam int IDS = 1 << `BZ_HID_W;
  localparam int IDX_W = $clog2(PENDING_WRITE_N);

  typedef enum logic [2:0] {
    R_IDLE,
    R_WAIT,
    R_ARQ,
    R_MEM,
    R_LAST,
    R_DONE
  } read_state_t;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire rd_take = rd_valid && rd_ready;

  // address sent per table entry
  logic [PENDING_WRITE_N-1:0] aw_sent;
  int aw_match_count;
  logic id_clash;
  logic line_clash;

  always_comb begin
    aw_match_count = 0;
    id_clash = 1'b0;
    line_clash = 1'b0;
    for (int e = 0; e < PENDING_WRITE_N; e++) begin
      if (pending_write_valid[e] && !aw_sent[e] && pending_write_hid[e] == m_axi_awid)
        aw_match_count++;
      for (int f = 0; f < PENDING_WRITE_N; f++) begin
        if (e != f && pending_write_valid[e] && pending_write_valid[f] && pending_write_hid[e] == pending_write_hid[f])
          id_clash = 1'b1;
        if (e != f && pending_write_busy[e] && pending_write_busy[f] && pending_write_slice_addr[e] == pending_write_slice_addr[f])
          line_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent <= '0;
    end else begin
      for (int e = 0; e < PENDING_WRITE_N; e++) begin
        if (aw_fire && pending_write_valid[e] && pending_write_hid[e] == m_axi_awid)
          aw_sent[e] <= 1'b1;
        if (b_fire && pending_write_valid[e] && pending_write_hid[e] == m_axi_bid)
          aw_sent[e] <= 1'b0;
      end
      if (write_issue) aw_sent[write_idx] <= 1'b0;
    end
  end

  // per-id read state and the same-line write pending when the read was taken
  read_state_t r_state[IDS];
  logic r_beat[IDS];
  logic older_valid[IDS];
  logic [IDX_W-1:0] older_idx[IDS];
  logic take_older;
  logic [IDX_W-1:0] take_older_idx;

  always_comb begin
    take_older = 1'b0;
    take_older_idx = '0;
    for (int e = 0; e < PENDING_WRITE_N; e++) begin
      if (pending_write_valid[e] && pending_write_slice_addr[e] == rd_slice_addr && !(b_fire && pending_write_hid[e] == m_axi_bid)) begin
        take_older = 1'b1;
        take_older_idx = IDX_W'(e);
      end
    end
    if (write_issue && write_slice_addr == rd_slice_addr) begin
      take_older = 1'b1;
      take_older_idx = write_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < IDS; h++) begin
        r_state[h] <= R_IDLE;
        r_beat[h] <= 1'b0;
        older_valid[h] <= 1'b0;
        older_idx[h] <= '0;
      end
    end else begin
      for (int h = 0; h < IDS; h++) begin
        if (older_valid[h] && b_fire && pending_write_hid[older_idx[h]] == m_axi_bid)
          older_valid[h] <= 1'b0;
      end
      if (rd_take) begin
        r_state[rd_hid] <= R_WAIT;
        older_valid[rd_hid] <= take_older;
        older_idx[rd_hid] <= take_older_idx;
      end
      if (read_issue) r_state[read_hid] <= R_ARQ;
      if (ar_fire) begin
        r_state[m_axi_arid] <= R_MEM;
        r_beat[m_axi_arid]  <= 1'b0;
      end
      if (r_fire) begin
        r_beat[m_axi_rid] <= 1'b1;
        if (m_axi_rlast) r_state[m_axi_rid] <= R_LAST;
      end
      if (done_next) r_state[head_id] <= R_DONE;
      if (rd_done_valid) r_state[rd_done_hid] <= R_IDLE;
    end
  end

  // writes handed over and not yet accepted, and the reads still owed per line
  localparam int LINES = 1 << `BZ_DB_W;
  wire mem_write_take = mem_write_valid && mem_write_ready;
  wire recall_write_take = recall_write_valid && recall_write_ready;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;
  logic [IDS-1:0] wr_pend;
  logic [IDS-1:0] wr_keep;
  logic [`BZ_DB_W-1:0] wr_line[IDS];
  logic [1:0] owed[LINES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pend <= '0;
      for (int l = 0; l < LINES; l++) owed[l] <= 2'd0;
    end else begin
      if (wr_accept_valid) wr_pend[wr_accept_hid] <= 1'b0;
      if (wr_read_valid) wr_pend[wr_read_hid] <= 1'b0;
      if (mem_write_take) begin
        wr_pend[mem_write_hid] <= 1'b1;
        wr_keep[mem_write_hid] <= !mem_write_release;
        wr_line[mem_write_hid] <= mem_write_line;
      end
      if (recall_write_take) begin
        wr_pend[recall_write_hid] <= 1'b1;
        wr_keep[recall_write_hid] <= !recall_write_release;
        wr_line[recall_write_hid] <= recall_write_line;
      end
      for (int l = 0; l < LINES; l++) begin
        if ((mem_write_take && int'(mem_write_line) == l) || (recall_write_take && int'(recall_write_line) == l))
          owed[l] <= 2'd2;
        else if (buffer_read_fire && int'(buffer_read_line) == l && owed[l] != 2'd0)
          owed[l] <= owed[l] - 2'd1;
      end
    end
  end

  // memory and requesters behave as the proof assumes
  a_env_read_id_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> r_state[rd_hid] == R_IDLE);
  a_env_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> r_state[m_axi_rid] == R_MEM && m_axi_rlast == r_beat[m_axi_rid]);

  a_env_write_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mem_write_take || owed[mem_write_line] == 2'd0) && (!recall_write_take || owed[recall_write_line] == 2'd0) &&
      !(mem_write_take && recall_write_take && (mem_write_line == recall_write_line || mem_write_hid == recall_write_hid)));
  a_env_write_id_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mem_write_take || !wr_pend[mem_write_hid]) && (!recall_write_take || !wr_pend[recall_write_hid]));

  // properties of the memory-port proofs
  a_kept_accept_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_read_valid |-> wr_pend[wr_read_hid] && wr_keep[wr_read_hid] &&
          owed[wr_line[wr_read_hid]] == 2'd0);
  a_released_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_accept_valid |-> wr_pend[wr_accept_hid] && !wr_keep[wr_accept_hid]);

  a_write_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !id_clash);
  a_write_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !line_clash);
  a_write_address_once :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_match_count == 1);
  a_write_response_once :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> $onehot(pending_write_b_match));
  // a read issued in the cycle it is taken is judged by the writes pending as it is taken
  wire read_now = rd_take && read_issue && read_hid == rd_hid;

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> (read_now ? !take_older : !older_valid[read_hid]));
  a_read_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> (read_now ? r_state[read_hid] == R_IDLE : r_state[read_hid] == R_WAIT));
  a_read_address_once :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> r_state[m_axi_arid] == R_ARQ);
  a_read_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid |-> r_state[rd_done_hid] == R_DONE);

endmodule

bind bz_mem_port bz_mem_port_prop_chk #(
    .PENDING_WRITE_N(PENDING_WRITE_N)
) u_mem_port_prop_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_awid              (m_axi_awid),
    .m_axi_bvalid            (m_axi_bvalid),
    .m_axi_bready            (m_axi_bready),
    .m_axi_bid               (m_axi_bid),
    .m_axi_arvalid           (m_axi_arvalid),
    .m_axi_arready           (m_axi_arready),
    .m_axi_arid              (m_axi_arid),
    .m_axi_rvalid            (m_axi_rvalid),
    .m_axi_rready            (m_axi_rready),
    .m_axi_rid               (m_axi_rid),
    .m_axi_rlast             (m_axi_rlast),
    .rd_valid                (rd_valid),
    .rd_ready                (rd_ready),
    .rd_hid                  (rd_hid),
    .rd_slice_addr           (rd_slice_addr),
    .rd_done_valid           (rd_done_valid),
    .rd_done_hid             (rd_done_hid),
    .mem_write_valid         (mem_write_valid),
    .mem_write_ready         (mem_write_ready),
    .mem_write_hid           (mem_write_hid),
    .mem_write_line          (mem_write_line),
    .mem_write_release       (mem_write_release),
    .recall_write_valid      (recall_write_valid),
    .recall_write_ready      (recall_write_ready),
    .recall_write_hid        (recall_write_hid),
    .recall_write_line       (recall_write_line),
    .recall_write_release    (recall_write_release),
    .wr_accept_valid         (wr_accept_valid),
    .wr_accept_hid           (wr_accept_hid),
    .wr_read_valid           (wr_read_valid),
    .wr_read_hid             (wr_read_hid),
    .buffer_read_valid       (buffer_read_valid),
    .buffer_read_ready       (buffer_read_ready),
    .buffer_read_line        (buffer_read_line),
    .read_issue              (issue),
    .read_hid                (issue_hid),
    .done_next               (done_next),
    .head_id                 (head_id_reg),
    .pending_write_valid     (u_write.pending_write_valid_reg),
    .pending_write_busy      (u_write.pending_write_busy),
    .pending_write_b_match   (u_write.pending_write_b_match),
    .pending_write_hid       (u_write.pending_write_hid_reg),
    .pending_write_slice_addr(u_write.pending_write_slice_addr_reg),
    .write_issue             (u_write.issue),
    .write_idx               (u_write.pending_write_free_idx),
    .write_slice_addr        (u_write.write_queue_slice_addr)
);
