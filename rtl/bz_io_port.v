`include "bz_defs.vh"

module bz_io_port #(
    parameter AXI_LEN_W   = 8,
    parameter AXI_SIZE_W  = 3,
    parameter AXI_BURST_W = 2,
    parameter AXI_RESP_W  = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    // axi4 slave
    input  wire [ `BZ_IOID_W-1:0] s_axi_awid,
    input  wire [   `BZ_PA_W-1:0] s_axi_awaddr,
    input  wire [  AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                   s_axi_awvalid,
    output wire                   s_axi_awready,
    input  wire [ `BZ_DATA_W-1:0] s_axi_wdata,
    input  wire [ `BZ_STRB_W-1:0] s_axi_wstrb,
    // beats are counted from awlen
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,
    output wire [ `BZ_IOID_W-1:0] s_axi_bid,
    output wire [ AXI_RESP_W-1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready,
    input  wire [ `BZ_IOID_W-1:0] s_axi_arid,
    input  wire [   `BZ_PA_W-1:0] s_axi_araddr,
    input  wire [  AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                   s_axi_arvalid,
    output wire                   s_axi_arready,
    output wire [ `BZ_IOID_W-1:0] s_axi_rid,
    output wire [ `BZ_DATA_W-1:0] s_axi_rdata,
    output wire [ AXI_RESP_W-1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready,

    // request buffer
    output wire                        io_valid,
    input  wire                        io_ready,
    output wire [`BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    output wire [        `BZ_PL_W-1:0] io_payload,

    // tracker
    input  wire                     io_acquire_valid,
    input  wire [`BZ_IO_SLOT_W-1:0] io_acquire_slot,
    input  wire                     io_commit_valid,
    input  wire [`BZ_IO_SLOT_W-1:0] io_commit_slot,
    input  wire                     io_rdy_valid,
    input  wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    input  wire [     `BZ_DB_W-1:0] io_rdy_line,
    input  wire                     io_rdy_err,
    output wire [ `BZ_IO_SLOTS-1:0] io_commit_ok,

    // data buffer
    output wire                  io_write_valid,
    input  wire                  io_write_ready,
    output wire [  `BZ_DB_W-1:0] io_write_line,
    output wire                  io_write_beat,
    output wire [`BZ_DATA_W-1:0] io_write_data,
    output wire [`BZ_STRB_W-1:0] io_write_strb,
    output wire                  io_clear_valid,
    output wire [  `BZ_DB_W-1:0] io_clear_line,
    output wire                  io_read_valid,
    input  wire                  io_read_ready,
    output wire [  `BZ_DB_W-1:0] io_read_line,
    output wire                  io_read_beat,
    // a read returns in the cycle after its transfer, checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  io_read_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BZ_DATA_W-1:0] io_read_data,
    output wire                  io_release_valid,
    output wire [  `BZ_DB_W-1:0] io_release_line,

    // control block
    output wire                io_err_valid,
    output wire [`BZ_LA_W-1:0] io_err_la,
    output wire                evt_io_read,
    output wire                evt_io_write
);

  localparam SLOTS = `BZ_IO_SLOTS;
  localparam SLOT_W = `BZ_IO_SLOT_W;
  localparam USED_W = SLOT_W + 1;
  localparam [USED_W-1:0] ENTRIES = `BZ_RB_IO_N;
  localparam [USED_W-1:0] USED_ONE = 1;
  localparam OPEN_DELAY = 2;

  wire [           SLOTS-1:0] wr_wait;
  wire [           SLOTS-1:0] wr_full;
  wire [           SLOTS-1:0] rd_pending;
  wire [`BZ_SLICE_ADDR_W-1:0] wr_slice_addr;
  wire [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr;
  wire                        aw_fire;
  wire                        aw_err;
  wire [        `BZ_LA_W-1:0] aw_la;
  wire                        ar_fire;
  wire                        ar_err;
  wire [        `BZ_LA_W-1:0] ar_la;

  reg  [          USED_W-1:0] used_reg;
  reg                         turn_read_reg;
  reg                         prefer_read_reg;
  reg  [          SLOT_W-1:0] wr_pointer_reg;
  reg  [          SLOT_W-1:0] rd_pointer_reg;
  reg                         pick_reg;
  reg                         pick_write_reg;
  reg  [          SLOT_W-1:0] pick_slot_reg;
  reg                         pick_full_reg;
  reg                         offer_valid_reg;
  reg  [`BZ_SLICE_ADDR_W-1:0] offer_slice_addr_reg;
  reg  [        `BZ_PL_W-1:0] offer_payload_reg;
  reg                         err_valid_reg;
  reg  [        `BZ_LA_W-1:0] err_la_reg;
  reg                         err_held_reg;
  reg  [        `BZ_LA_W-1:0] err_held_la_reg;
  reg                         evt_read_reg;
  reg                         evt_write_reg;
  reg  [      OPEN_DELAY-1:0] open_reg;
  wire                        port_open = open_reg[OPEN_DELAY-1];

  function automatic [SLOT_W-1:0] next_set;
    input [SLOTS-1:0] vec;
    input [SLOT_W-1:0] start;
    integer n;
    reg [SLOT_W-1:0] idx;
    reg found;
    begin
      next_set = start;
      found = 1'b0;
      for (n = 0; n < SLOTS; n = n + 1) begin
        idx = start + n[SLOT_W-1:0];
        if (vec[idx] && !found) begin
          next_set = idx;
          found = 1'b1;
        end
      end
    end
  endfunction

  // request-buffer entries in use, counted from reservation to io_rdy or io_commit
  wire ar_entry = ar_fire && !ar_err;
  wire pick_free = !pick_reg && (!offer_valid_reg || io_ready);
  wire wr_room = (used_reg + {{SLOT_W{1'b0}}, ar_fire}) < ENTRIES;
  wire wr_can = (|wr_wait) && wr_room;
  wire rd_can = |rd_pending;
  wire pick_read = pick_free && rd_can && (!wr_can || prefer_read_reg);
  wire pick_write = pick_free && wr_can && !pick_read;
  wire [SLOT_W-1:0] wr_slot = next_set(wr_wait, wr_pointer_reg);
  wire [SLOT_W-1:0] rd_slot = next_set(rd_pending, rd_pointer_reg);
  wire [USED_W-1:0] used_next = used_reg + {{SLOT_W{1'b0}}, ar_entry} +
      {{SLOT_W{1'b0}}, pick_write} - {{SLOT_W{1'b0}}, io_rdy_valid} -
      {{SLOT_W{1'b0}}, io_commit_valid};

  // A waiting write keeps the last free entry from the reads until a read has had its turn,
  // so neither side can starve the other.
  wire reserve = (|wr_wait) && !turn_read_reg;
  wire rb_room = (used_next + (reserve ? USED_ONE : {USED_W{1'b0}})) < ENTRIES;

  bz_io_port_wr #(
      .AXI_LEN_W  (AXI_LEN_W),
      .AXI_SIZE_W (AXI_SIZE_W),
      .AXI_BURST_W(AXI_BURST_W),
      .AXI_RESP_W (AXI_RESP_W)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (port_open),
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
      .entry_valid       (pick_write),
      .entry_slot        (wr_slot),
      .slice_addr_rd_slot(wr_slot),
      .slice_addr_rd_data(wr_slice_addr),
      .aw_fire           (aw_fire),
      .aw_err            (aw_err),
      .aw_la             (aw_la)
  );

  bz_io_port_rd #(
      .AXI_LEN_W  (AXI_LEN_W),
      .AXI_SIZE_W (AXI_SIZE_W),
      .AXI_BURST_W(AXI_BURST_W),
      .AXI_RESP_W (AXI_RESP_W)
  ) u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (port_open),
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
      .entry_valid       (pick_read),
      .entry_slot        (rd_slot),
      .slice_addr_rd_slot(rd_slot),
      .slice_addr_rd_data(rd_slice_addr),
      .ar_fire           (ar_fire),
      .ar_err            (ar_err),
      .ar_la             (ar_la)
  );

  // The slave readies open two cycles after init_done, one cycle after the first mesh credit
  // pulse, so that nothing enters through the slave before the mesh can send.
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {OPEN_DELAY{1'b0}};
    end else begin
      open_reg <= {open_reg[OPEN_DELAY-2:0], init_done};
    end
  end

  // entry choice, then the line address arrives from its table a cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg        <= {USED_W{1'b0}};
      turn_read_reg   <= 1'b0;
      prefer_read_reg <= 1'b0;
      wr_pointer_reg  <= {SLOT_W{1'b0}};
      rd_pointer_reg  <= {SLOT_W{1'b0}};
      pick_reg        <= 1'b0;
      pick_write_reg  <= 1'b0;
      pick_slot_reg   <= {SLOT_W{1'b0}};
      pick_full_reg   <= 1'b0;
    end else begin
      used_reg <= used_next;
      if (pick_write) begin
        turn_read_reg <= 1'b1;
      end else if (ar_entry) begin
        turn_read_reg <= 1'b0;
      end
      pick_reg <= pick_read || pick_write;
      if (pick_read) begin
        prefer_read_reg <= 1'b0;
        rd_pointer_reg  <= rd_slot + 1'b1;
        pick_write_reg  <= 1'b0;
        pick_slot_reg   <= rd_slot;
        pick_full_reg   <= 1'b0;
      end else if (pick_write) begin
        prefer_read_reg <= 1'b1;
        wr_pointer_reg  <= wr_slot + 1'b1;
        pick_write_reg  <= 1'b1;
        pick_slot_reg   <= wr_slot;
        pick_full_reg   <= wr_full[wr_slot];
      end
    end
  end

  // offer register toward the request buffer
  reg [`BZ_PL_W-1:0] payload;

  always @* begin
    payload = {`BZ_PL_W{1'b0}};
    if (!pick_write_reg) begin
      payload[`BZ_PL_OP] = `BZ_OP_IO_READ;
    end else if (pick_full_reg) begin
      payload[`BZ_PL_OP] = `BZ_OP_IO_WRITE;
    end else begin
      payload[`BZ_PL_OP] = `BZ_OP_IO_WRITE_PART;
    end
    payload[`BZ_PL_SRC]  = {{(`BZ_AGENT_W - SLOT_W) {1'b0}}, pick_slot_reg};
    payload[`BZ_PL_ERR]  = `BZ_ERR_NONE;
    payload[`BZ_PL_KIND] = `BZ_KIND_IO;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg      <= 1'b0;
      offer_slice_addr_reg <= {`BZ_SLICE_ADDR_W{1'b0}};
      offer_payload_reg    <= {`BZ_PL_W{1'b0}};
    end else if (pick_reg) begin
      offer_valid_reg      <= 1'b1;
      offer_slice_addr_reg <= pick_write_reg ? wr_slice_addr : rd_slice_addr;
      offer_payload_reg    <= payload;
    end else if (io_ready) begin
      offer_valid_reg <= 1'b0;
    end
  end

  // error log and events
  // An aw and an ar error in one cycle are logged in two cycles. A third error meeting a held
  // one is dropped, because the log has already taken an error and only sets its overflow bit.
  wire aw_bad = aw_fire && aw_err;
  wire ar_bad = ar_fire && ar_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_la_reg    <= {`BZ_LA_W{1'b0}};
      err_held_reg  <= 1'b0;
      err_held_la_reg <= {`BZ_LA_W{1'b0}};
      evt_read_reg  <= 1'b0;
      evt_write_reg <= 1'b0;
    end else begin
      err_valid_reg <= err_held_reg || aw_bad || ar_bad;
      if (err_held_reg) begin
        err_la_reg <= err_held_la_reg;
        err_held_reg <= aw_bad || ar_bad;
        err_held_la_reg <= aw_bad ? aw_la : ar_la;
      end else if (aw_bad) begin
        err_la_reg <= aw_la;
        err_held_reg <= ar_bad;
        err_held_la_reg <= ar_la;
      end else if (ar_bad) begin
        err_la_reg <= ar_la;
      end
      evt_read_reg  <= ar_fire;
      evt_write_reg <= aw_fire;
    end
  end

  assign io_valid      = offer_valid_reg;
  assign io_slice_addr = offer_slice_addr_reg;
  assign io_payload    = offer_payload_reg;
  assign io_err_valid  = err_valid_reg;
  assign io_err_la     = err_la_reg;
  assign evt_io_read   = evt_read_reg;
  assign evt_io_write  = evt_write_reg;

endmodule
