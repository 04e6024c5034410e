`include "bz_defs.vh"

module bz_io_rd_order_fv (
    input wire clk,
    input wire [`BZ_IOID_W-1:0] watch_in,
    input wire init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input wire [`BZ_IOID_W-1:0] s_axi_arid,
    input wire [`BZ_PA_W-1:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arvalid,
    input wire s_axi_rready,

    input wire io_rdy_valid,
    input wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    input wire [`BZ_DB_W-1:0] io_rdy_line,
    input wire io_rdy_err,
    input wire io_read_ready,
    input wire [`BZ_DATA_W-1:0] io_read_data,
    input wire rb_room,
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

  wire s_axi_arready;
  wire [ID_W-1:0] s_axi_rid;
  wire [`BZ_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire io_read_valid;
  wire [`BZ_DB_W-1:0] io_read_line;
  wire io_read_beat;
  wire io_release_valid;
  wire [`BZ_DB_W-1:0] io_release_line;
  wire [SLOTS-1:0] rd_pending;
  wire [`BZ_SLICE_ADDR_W-1:0] slice_addr_rd_data;
  wire ar_fire;
  wire ar_err;
  wire [`BZ_LA_W-1:0] ar_la;

  bz_io_port_rd u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .slice_id          (slice_id),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .io_rdy_valid      (io_rdy_valid),
      .io_rdy_slot       (io_rdy_slot),
      .io_rdy_line       (io_rdy_line),
      .io_rdy_err        (io_rdy_err),
      .io_read_valid     (io_read_valid),
      .io_read_ready     (io_read_ready),
      .io_read_line      (io_read_line),
      .io_read_beat      (io_read_beat),
      .io_read_data      (io_read_data),
      .io_release_valid  (io_release_valid),
      .io_release_line   (io_release_line),
      .rb_room           (rb_room),
      .rd_pending        (rd_pending),
      .entry_valid       (entry_valid),
      .entry_slot        (entry_slot),
      .slice_addr_rd_slot(slice_addr_rd_slot),
      .slice_addr_rd_data(slice_addr_rd_data),
      .ar_fire           (ar_fire),
      .ar_err            (ar_err),
      .ar_la             (ar_la)
  );

  // design state
  wire [SLOTS-1:0] busy = u_rd.busy_reg;
  wire [SLOTS-1:0] has_predecessor = u_rd.has_predecessor_reg;
  wire ar_take = u_rd.ar_take;
  wire [SLOT_W-1:0] ar_slot = u_rd.ar_slot;
  wire start = u_rd.start;
  wire [SLOT_W-1:0] start_slot = u_rd.start_slot;
  wire tail_valid = u_rd.tail_valid_reg[watch];
  wire [SLOT_W-1:0] tail = u_rd.tail_reg[watch];

  reg [ID_W-1:0] slot_id[0:SLOTS-1];
  reg [SLOT_W-1:0] predecessor[0:SLOTS-1];
  integer n;
  always @* begin
    for (n = 0; n < SLOTS; n = n + 1) begin
      slot_id[n] = u_rd.id_reg[n];
      predecessor[n] = u_rd.predecessor_reg[n];
    end
  end

  // arrival number of every read of the watched id
  reg [3:0] ar_count;
  reg [3:0] start_count;
  reg [3:0] seq[0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_count <= 4'd0;
      start_count <= 4'd0;
    end else begin
      if (ar_take && s_axi_arid == watch) begin
        seq[ar_slot] <= ar_count;
        ar_count <= ar_count + 4'd1;
      end
      if (start && slot_id[start_slot] == watch) start_count <= start_count + 4'd1;
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      read_slot_free_on_accept : assert (!ar_take || !busy[ar_slot]);
      burst_for_busy_slot : assert (!start || busy[start_slot]);
      burst_in_order :
      assert (!(start && slot_id[start_slot] == watch) || seq[start_slot] == start_count);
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
        if (seq[s] - start_count >= ar_count - start_count) chain_ok = 1'b0;
        if (has_predecessor[s]) begin
          if (!(busy[predecessor[s]] && slot_id[predecessor[s]] == watch && seq[predecessor[s]] == seq[s] - 4'd1))
            chain_ok = 1'b0;
        end else if (seq[s] != start_count) begin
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
      assert (watched_busy == ar_count - start_count);
      assert (tail_valid == (watched_busy != 4'd0));
      if (tail_valid) assert (busy[tail] && slot_id[tail] == watch && seq[tail] == ar_count - 4'd1);
      if (u_rd.arready_reg) assert (busy != {SLOTS{1'b1}});
    end
  end

endmodule
