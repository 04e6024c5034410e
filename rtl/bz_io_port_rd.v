`include "bz_defs.vh"

module bz_io_port_rd #(
    parameter AXI_LEN_W   = 8,
    parameter AXI_SIZE_W  = 3,
    parameter AXI_BURST_W = 2,
    parameter AXI_RESP_W  = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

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

    input wire                     io_rdy_valid,
    input wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    input wire [     `BZ_DB_W-1:0] io_rdy_line,
    input wire                     io_rdy_err,

    output wire                  io_read_valid,
    input  wire                  io_read_ready,
    output wire [  `BZ_DB_W-1:0] io_read_line,
    output wire                  io_read_beat,
    input  wire [`BZ_DATA_W-1:0] io_read_data,
    output wire                  io_release_valid,
    output wire [  `BZ_DB_W-1:0] io_release_line,

    // entry into the request buffer, room counted by the port
    input  wire                        rb_room,
    output wire [    `BZ_IO_SLOTS-1:0] rd_pending,
    input  wire                        entry_valid,
    input  wire [   `BZ_IO_SLOT_W-1:0] entry_slot,
    input  wire [   `BZ_IO_SLOT_W-1:0] slice_addr_rd_slot,
    output wire [`BZ_SLICE_ADDR_W-1:0] slice_addr_rd_data,

    output wire                ar_fire,
    output wire                ar_err,
    output wire [`BZ_LA_W-1:0] ar_la
);

  localparam SLOTS = `BZ_IO_SLOTS;
  localparam SLOT_W = `BZ_IO_SLOT_W;
  localparam IDS = 1 << `BZ_IOID_W;
  // burst row: offset, size, beats left, wrap mask
  localparam BURST_ROW_W = `BZ_OFF_W + AXI_SIZE_W + AXI_LEN_W + `BZ_OFF_W;
  // burst context: id, line, decode error, memory error
  localparam CONTEXT_W = `BZ_IOID_W + `BZ_DB_W + 1 + 1;
  localparam R_DEPTH = 3;
  localparam R_COUNT_W = 2;
  localparam [R_COUNT_W-1:0] R_FULL = R_DEPTH;
  localparam R_W = `BZ_IOID_W + `BZ_DATA_W + AXI_RESP_W + 1;
  localparam BEAT_BIT = `BZ_OFF_W - 1;

  // read slots
  reg     [      SLOTS-1:0] busy_reg;
  reg     [      SLOTS-1:0] decode_err_reg;
  reg     [      SLOTS-1:0] pending_reg;
  reg     [      SLOTS-1:0] rdy_reg;
  reg     [      SLOTS-1:0] memory_err_reg;
  reg     [      SLOTS-1:0] has_predecessor_reg;
  reg     [ `BZ_IOID_W-1:0] id_reg                [0:SLOTS-1];
  reg     [     SLOT_W-1:0] predecessor_reg       [0:SLOTS-1];
  reg     [   `BZ_DB_W-1:0] line_reg              [0:SLOTS-1];

  // last read of each id
  reg     [        IDS-1:0] tail_valid_reg;
  reg     [     SLOT_W-1:0] tail_reg              [  0:IDS-1];

  reg                       arready_reg;
  reg     [     SLOT_W-1:0] start_pointer_reg;

  // burst feed and engine
  reg                       fetch_reg;
  reg     [ `BZ_IOID_W-1:0] fetch_id_reg;
  reg     [   `BZ_DB_W-1:0] fetch_line_reg;
  reg                       fetch_decode_err_reg;
  reg                       fetch_memory_err_reg;
  reg                       next_valid_reg;
  reg     [  CONTEXT_W-1:0] next_context_reg;
  reg     [BURST_ROW_W-1:0] next_row_reg;
  reg                       engine_active_reg;
  reg     [ `BZ_IOID_W-1:0] engine_id_reg;
  reg     [   `BZ_DB_W-1:0] engine_line_reg;
  reg                       engine_decode_err_reg;
  reg                       engine_memory_err_reg;
  reg     [  `BZ_OFF_W-1:0] engine_addr_reg;
  reg     [ AXI_SIZE_W-1:0] engine_size_reg;
  reg     [  AXI_LEN_W-1:0] engine_left_reg;
  reg     [  `BZ_OFF_W-1:0] engine_mask_reg;

  // beat in the data-buffer read, beat returning, and beats owed to the r fifo
  reg                       stage_valid_reg;
  reg                       io_read_valid_reg;
  reg     [   `BZ_DB_W-1:0] io_read_line_reg;
  reg                       io_read_beat_reg;
  reg                       stage_last_reg;
  reg                       stage_err_reg;
  reg                       stage_release_reg;
  reg     [ `BZ_IOID_W-1:0] stage_id_reg;
  reg                       return_valid_reg;
  reg                       return_last_reg;
  reg                       return_err_reg;
  reg                       return_release_reg;
  reg     [ `BZ_IOID_W-1:0] return_id_reg;
  reg     [   `BZ_DB_W-1:0] return_line_reg;
  reg     [  R_COUNT_W-1:0] owed_reg;
  reg                       release_valid_reg;
  reg     [   `BZ_DB_W-1:0] release_line_reg;

  integer                   s;

  function automatic [SLOT_W-1:0] first_set;
    input [SLOTS-1:0] vec;
    integer n;
    reg found;
    begin
      first_set = {SLOT_W{1'b0}};
      found = 1'b0;
      for (n = 0; n < SLOTS; n = n + 1) begin
        if (vec[n] && !found) begin
          first_set = n[SLOT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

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

  function automatic [SLOTS-1:0] onehot;
    input [SLOT_W-1:0] idx;
    begin
      onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << idx;
    end
  endfunction

  // ar decode and slot choice
  wire                        decode_err;
  wire [        `BZ_LA_W-1:0] decode_la;
  wire [`BZ_SLICE_ADDR_W-1:0] decode_slice_addr;
  wire [       `BZ_OFF_W-1:0] decode_mask;

  bz_io_port_dec #(
      .AXI_LEN_W  (AXI_LEN_W),
      .AXI_SIZE_W (AXI_SIZE_W),
      .AXI_BURST_W(AXI_BURST_W)
  ) u_ar_decode (
      .addr      (s_axi_araddr),
      .len       (s_axi_arlen),
      .size      (s_axi_arsize),
      .burst     (s_axi_arburst),
      .slice_id  (slice_id),
      .err       (decode_err),
      .la        (decode_la),
      .slice_addr(decode_slice_addr),
      .wrap_mask (decode_mask)
  );

  wire              ar_take = s_axi_arvalid && arready_reg;
  wire [SLOT_W-1:0] ar_slot = first_set(~busy_reg);
  wire [SLOT_W-1:0] ar_tail = tail_reg[s_axi_arid];

  assign ar_fire = ar_take;
  assign ar_err = decode_err;
  assign ar_la = decode_la;
  assign rd_pending = pending_reg;

  // Burst start. A slot frees when its burst is started, and the next burst is fetched
  // while the engine still sends the current one. A start waits until no fetched burst is
  // left over, which keeps RREADY off the slot logic and still starts a two-beat burst in
  // time for the engine.
  wire beat;
  wire beat_last = (engine_left_reg == {AXI_LEN_W{1'b0}});
  wire feed_busy = fetch_reg || next_valid_reg;
  wire engine_load = !(engine_active_reg && !(beat && beat_last)) && feed_busy;
  wire [SLOTS-1:0] start_eligible = busy_reg & (rdy_reg | decode_err_reg) & ~has_predecessor_reg;
  wire start = (|start_eligible) && !feed_busy;
  wire [SLOT_W-1:0] start_slot = next_set(start_eligible, start_pointer_reg);
  wire [SLOTS-1:0] start_free = start ? onehot(start_slot) : {SLOTS{1'b0}};
  wire ar_predecessor = tail_valid_reg[s_axi_arid] && !(start && (ar_tail == start_slot));
  wire [BURST_ROW_W-1:0] burst_rd_data;
  bz_ram_1r1w #(
      .WIDTH (BURST_ROW_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_burst (
      .clk    (clk),
      .wr_en  (ar_take),
      .wr_addr(ar_slot),
      .wr_data({s_axi_araddr[`BZ_OFF_W-1:0], s_axi_arsize, s_axi_arlen, decode_mask}),
      .rd_en  (start),
      .rd_addr(start_slot),
      .rd_data(burst_rd_data)
  );

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLICE_ADDR_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slice_addr (
      .clk    (clk),
      .wr_en  (ar_take),
      .wr_addr(ar_slot),
      .wr_data(decode_slice_addr),
      .rd_en  (entry_valid),
      .rd_addr(slice_addr_rd_slot),
      .rd_data(slice_addr_rd_data)
  );

  // slot table
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg            <= {SLOTS{1'b0}};
      decode_err_reg      <= {SLOTS{1'b0}};
      pending_reg         <= {SLOTS{1'b0}};
      rdy_reg             <= {SLOTS{1'b0}};
      memory_err_reg      <= {SLOTS{1'b0}};
      has_predecessor_reg <= {SLOTS{1'b0}};
      tail_valid_reg      <= {IDS{1'b0}};
    end else begin
      if (entry_valid) begin
        pending_reg[entry_slot] <= 1'b0;
      end
      if (io_rdy_valid) begin
        rdy_reg[io_rdy_slot] <= 1'b1;
        memory_err_reg[io_rdy_slot] <= io_rdy_err;
      end

      if (start) begin
        busy_reg[start_slot] <= 1'b0;
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (has_predecessor_reg[s] && (predecessor_reg[s] == start_slot)) begin
            has_predecessor_reg[s] <= 1'b0;
          end
        end
        if (tail_reg[id_reg[start_slot]] == start_slot) begin
          tail_valid_reg[id_reg[start_slot]] <= 1'b0;
        end
      end

      if (ar_take) begin
        busy_reg[ar_slot]            <= 1'b1;
        decode_err_reg[ar_slot]      <= decode_err;
        pending_reg[ar_slot]         <= !decode_err;
        rdy_reg[ar_slot]             <= 1'b0;
        memory_err_reg[ar_slot]      <= 1'b0;
        has_predecessor_reg[ar_slot] <= ar_predecessor;
        tail_valid_reg[s_axi_arid]   <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      id_reg[ar_slot]          <= s_axi_arid;
      predecessor_reg[ar_slot] <= ar_tail;
      tail_reg[s_axi_arid]     <= ar_slot;
    end
    if (io_rdy_valid) begin
      line_reg[io_rdy_slot] <= io_rdy_line;
    end
  end

  wire [SLOTS-1:0] busy_after = (busy_reg | (ar_take ? onehot(
      ar_slot
  ) : {SLOTS{1'b0}})) & ~start_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_reg <= 1'b0;
      start_pointer_reg <= {SLOT_W{1'b0}};
    end else begin
      arready_reg <= init_done && !(&busy_after) && rb_room;
      if (start) begin
        start_pointer_reg <= start_slot + 1'b1;
      end
    end
  end

  // beat issue
  // Every beat is counted from issue until R takes it, and at most R_DEPTH are owed, so the
  // r fifo always has room for a returning data-buffer read.
  wire [`BZ_OFF_W-1:0] engine_next;
  wire r_valid;
  wire r_pop = r_valid && s_axi_rready;
  wire r_room = (owed_reg != R_FULL) || r_pop;
  wire stage_move = stage_valid_reg && (stage_err_reg || io_read_ready);
  wire stage_free = !stage_valid_reg || stage_move;
  wire engine_err = engine_decode_err_reg || engine_memory_err_reg;
  wire [CONTEXT_W-1:0] engine_context = next_valid_reg ? next_context_reg :
      {fetch_id_reg, fetch_line_reg, fetch_decode_err_reg, fetch_memory_err_reg};
  wire [BURST_ROW_W-1:0] engine_row = next_valid_reg ? next_row_reg : burst_rd_data;

  assign beat = engine_active_reg && stage_free && r_room;

  // read beats carry the whole half-line, so the lanes are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  bz_io_port_beat #(
      .AXI_SIZE_W(AXI_SIZE_W)
  ) u_r_beat (
      .addr     (engine_addr_reg),
      .size     (engine_size_reg),
      .wrap_mask(engine_mask_reg),
      .lanes    (),
      .next     (engine_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg             <= 1'b0;
      next_valid_reg        <= 1'b0;
      engine_active_reg     <= 1'b0;
      engine_id_reg         <= {`BZ_IOID_W{1'b0}};
      engine_line_reg       <= {`BZ_DB_W{1'b0}};
      engine_decode_err_reg <= 1'b0;
      engine_memory_err_reg <= 1'b0;
      engine_addr_reg       <= {`BZ_OFF_W{1'b0}};
      engine_size_reg       <= {AXI_SIZE_W{1'b0}};
      engine_left_reg       <= {AXI_LEN_W{1'b0}};
      engine_mask_reg       <= {`BZ_OFF_W{1'b0}};
    end else begin
      fetch_reg <= start;

      // at most one burst waits, either in the ram output or in the next register
      if (engine_load) begin
        next_valid_reg <= 1'b0;
      end else if (fetch_reg) begin
        next_valid_reg <= 1'b1;
      end

      if (engine_load) begin
        engine_active_reg <= 1'b1;
        {engine_id_reg, engine_line_reg, engine_decode_err_reg, engine_memory_err_reg} <= engine_context;
        {engine_addr_reg, engine_size_reg, engine_left_reg, engine_mask_reg} <= engine_row;
      end else if (beat) begin
        engine_active_reg <= !beat_last;
        engine_addr_reg   <= engine_next;
        engine_left_reg   <= engine_left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      fetch_id_reg <= id_reg[start_slot];
      fetch_line_reg <= line_reg[start_slot];
      fetch_decode_err_reg <= decode_err_reg[start_slot];
      fetch_memory_err_reg <= memory_err_reg[start_slot];
    end
    if (fetch_reg && !engine_load) begin
      next_context_reg <= {
        fetch_id_reg, fetch_line_reg, fetch_decode_err_reg, fetch_memory_err_reg
      };
      next_row_reg <= burst_rd_data;
    end
  end

  // An error beat passes the read stage without a data-buffer read, so that it keeps its
  // place among the data beats.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg    <= 1'b0;
      io_read_valid_reg  <= 1'b0;
      io_read_line_reg   <= {`BZ_DB_W{1'b0}};
      io_read_beat_reg   <= 1'b0;
      stage_last_reg     <= 1'b0;
      stage_err_reg      <= 1'b0;
      stage_release_reg  <= 1'b0;
      stage_id_reg       <= {`BZ_IOID_W{1'b0}};
      return_valid_reg   <= 1'b0;
      return_last_reg    <= 1'b0;
      return_err_reg     <= 1'b0;
      return_release_reg <= 1'b0;
      return_id_reg      <= {`BZ_IOID_W{1'b0}};
      return_line_reg    <= {`BZ_DB_W{1'b0}};
      owed_reg           <= {R_COUNT_W{1'b0}};
      release_valid_reg  <= 1'b0;
      release_line_reg   <= {`BZ_DB_W{1'b0}};
    end else begin
      if (stage_free) begin
        stage_valid_reg   <= beat;
        io_read_valid_reg <= beat && !engine_err;
      end
      if (beat) begin
        io_read_line_reg <= engine_line_reg;
        io_read_beat_reg <= engine_addr_reg[BEAT_BIT];
        stage_last_reg <= beat_last;
        stage_err_reg <= engine_err;
        stage_release_reg <= beat_last && !engine_decode_err_reg;
        stage_id_reg <= engine_id_reg;
      end

      return_valid_reg <= stage_move;
      if (stage_move) begin
        return_last_reg <= stage_last_reg;
        return_err_reg <= stage_err_reg;
        return_release_reg <= stage_release_reg;
        return_id_reg <= stage_id_reg;
        return_line_reg <= io_read_line_reg;
      end

      owed_reg <= owed_reg + {{(R_COUNT_W - 1) {1'b0}}, beat} - {{(R_COUNT_W - 1) {1'b0}}, r_pop};

      // the line goes back to the pool after its last read
      release_valid_reg <= return_valid_reg && return_release_reg;
      release_line_reg <= return_line_reg;
    end
  end

  // r fifo, the head is the output register
  wire [`BZ_DATA_W-1:0] push_data = return_err_reg ? {`BZ_DATA_W{1'b0}} : io_read_data;
  wire [AXI_RESP_W-1:0] push_resp = return_err_reg ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
  wire [       R_W-1:0] r_data;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  r_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The fifo is built from flip-flops, because a register-file macro would hold only the one
  // row behind the head. Room is counted by owed_reg, so the fill level is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (return_valid_reg),
      .in_ready (r_in_ready),
      .in_data  ({return_id_reg, push_data, push_resp, return_last_reg}),
      .out_valid(r_valid),
      .out_ready(s_axi_rready),
      .out_data (r_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_arready                                      = arready_reg;
  assign s_axi_rvalid                                       = r_valid;
  assign {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast} = r_data;
  assign io_read_valid                                      = io_read_valid_reg;
  assign io_read_line                                       = io_read_line_reg;
  assign io_read_beat                                       = io_read_beat_reg;
  assign io_release_valid                                   = release_valid_reg;
  assign io_release_line                                    = release_line_reg;

endmodule
