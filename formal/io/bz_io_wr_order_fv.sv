`include "bz_defs.vh"

module bz_io_wr_order_fv (
    input wire clk,
    input wire [`BZ_IOID_W-1:0] watch_in,
    input wire init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input wire [`BZ_IOID_W-1:0] s_axi_awid,
    input wire [`BZ_PA_W-1:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awvalid,
    input wire [`BZ_DATA_W-1:0] s_axi_wdata,
    input wire [`BZ_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wvalid,
    input wire s_axi_bready,

    input wire io_acquire_valid,
    input wire [`BZ_IO_SLOT_W-1:0] io_acquire_slot,
    input wire io_commit_valid,
    input wire [`BZ_IO_SLOT_W-1:0] io_commit_slot,
    input wire io_write_ready,
    input wire entry_valid,
    input wire [`BZ_IO_SLOT_W-1:0] entry_slot,
    input wire [`BZ_IO_SLOT_W-1:0] slice_addr_rd_slot
);

  localparam SLOTS = `BZ_IO_SLOTS;
  localparam SLOT_W = `BZ_IO_SLOT_W;
  localparam ID_W = `BZ_IOID_W;

  // reset in the first cycle, the watched AXI id is fixed after it
  reg rst_n = 1'b0;
  reg [ID_W-1:0] watch;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) watch <= watch_in;
  end

  wire s_axi_awready;
  wire s_axi_wready;
  wire [ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire [SLOTS-1:0] io_commit_ok;
  wire io_write_valid;
  wire [`BZ_DB_W-1:0] io_write_line;
  wire io_write_beat;
  wire [`BZ_DATA_W-1:0] io_write_data;
  wire [`BZ_STRB_W-1:0] io_write_strb;
  wire io_clear_valid;
  wire [`BZ_DB_W-1:0] io_clear_line;
  wire [SLOTS-1:0] wr_wait;
  wire [SLOTS-1:0] wr_full;
  wire [`BZ_SLICE_ADDR_W-1:0] slice_addr_rd_data;
  wire aw_fire;
  wire aw_err;
  wire [`BZ_LA_W-1:0] aw_la;

  bz_io_port_wr u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .slice_id          (slice_id),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .io_acquire_valid  (io_acquire_valid),
      .io_acquire_slot   (io_acquire_slot),
      .io_commit_valid   (io_commit_valid),
      .io_commit_slot    (io_commit_slot),
      .io_commit_ok      (io_commit_ok),
      .io_write_valid    (io_write_valid),
      .io_write_ready    (io_write_ready),
      .io_write_line     (io_write_line),
      .io_write_beat     (io_write_beat),
      .io_write_data     (io_write_data),
      .io_write_strb     (io_write_strb),
      .io_clear_valid    (io_clear_valid),
      .io_clear_line     (io_clear_line),
      .wr_wait           (wr_wait),
      .wr_full           (wr_full),
      .entry_valid       (entry_valid),
      .entry_slot        (entry_slot),
      .slice_addr_rd_slot(slice_addr_rd_slot),
      .slice_addr_rd_data(slice_addr_rd_data),
      .aw_fire           (aw_fire),
      .aw_err            (aw_err),
      .aw_la             (aw_la)
  );

  // design state
  wire [SLOTS-1:0] busy = u_wr.busy_reg;
  wire [SLOTS-1:0] has_predecessor = u_wr.has_predecessor_reg;
  wire aw_take = u_wr.aw_take;
  wire [SLOT_W-1:0] aw_slot = u_wr.aw_slot;
  wire b_load = u_wr.b_load;
  wire [SLOT_W-1:0] b_slot = u_wr.b_slot;
  wire tail_valid = u_wr.tail_valid_reg[watch];
  wire [SLOT_W-1:0] tail = u_wr.tail_reg[watch];

  reg [ID_W-1:0] slot_id[0:SLOTS-1];
  reg [SLOT_W-1:0] predecessor[0:SLOTS-1];
  integer n;
  always @* begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      slot_id[n] = u_wr.id_reg[n];
      predecessor[n] = u_wr.predecessor_reg[n];
    end
  end

  // arrival number of every write of the watched id
  reg [3:0] aw_count;
  reg [3:0] b_count;
  reg [3:0] seq[0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 4'd0;
      b_count  <= 4'd0;
    end else begin
      if (aw_take && s_axi_awid == watch) begin
        seq[aw_slot] <= aw_count;
        aw_count <= aw_count + 4'd1;
      end
      if (b_load && slot_id[b_slot] == watch) b_count <= b_count + 4'd1;
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      slot_free_on_accept : assert (!aw_take || !busy[aw_slot]);
      response_for_busy_slot : assert (!b_load || busy[b_slot]);
      response_in_order : assert (!(b_load && slot_id[b_slot] == watch) || seq[b_slot] == b_count);
    end
  end

  // inductive strengthening: the predecessor chain of the watched id follows arrival order
  reg [3:0] watched_busy;
  reg chain_ok;
  integer s;
  integer t;
  always @* begin
    watched_busy = 4'd0;
    chain_ok = 1'b1;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (busy[s] && slot_id[s] == watch) begin
        watched_busy = watched_busy + 4'd1;
        if (seq[s] - b_count >= aw_count - b_count) chain_ok = 1'b0;
        if (has_predecessor[s]) begin
          if (!(busy[predecessor[s]] && slot_id[predecessor[s]] == watch && seq[predecessor[s]] == seq[s] - 4'd1))
            chain_ok = 1'b0;
        end else if (seq[s] != b_count) begin
          chain_ok = 1'b0;
        end
        for (t = 0; t < SLOTS; t = t + 1) begin
          if (t != s && busy[t] && slot_id[t] == watch && seq[t] == seq[s]) chain_ok = 1'b0;
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      assert (chain_ok);
      assert (watched_busy == aw_count - b_count);
      assert (tail_valid == (watched_busy != 4'd0));
      if (tail_valid) assert (busy[tail] && slot_id[tail] == watch && seq[tail] == aw_count - 4'd1);
      if (u_wr.awready_reg) assert (busy != {SLOTS{1'b1}});
    end
  end

endmodule
