`include "bz_defs.vh"

module bz_io_port_wr #(
    parameter AXI_LEN_W   = 8,
    parameter AXI_SIZE_W  = 3,
    parameter AXI_BURST_W = 2,
    parameter AXI_RESP_W  = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input  wire [ `BZ_IOID_W-1:0] s_axi_awid,
    input  wire [   `BZ_PA_W-1:0] s_axi_awaddr,
    input  wire [  AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                   s_axi_awvalid,
    output wire                   s_axi_awready,
    input  wire [ `BZ_DATA_W-1:0] s_axi_wdata,
    input  wire [ `BZ_STRB_W-1:0] s_axi_wstrb,
    input  wire                   s_axi_wvalid,
    output wire                   s_axi_wready,
    output wire [ `BZ_IOID_W-1:0] s_axi_bid,
    output wire [ AXI_RESP_W-1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready,

    input  wire                     io_acquire_valid,
    input  wire [`BZ_IO_SLOT_W-1:0] io_acquire_slot,
    input  wire                     io_commit_valid,
    input  wire [`BZ_IO_SLOT_W-1:0] io_commit_slot,
    output wire [ `BZ_IO_SLOTS-1:0] io_commit_ok,

    output wire                  io_write_valid,
    input  wire                  io_write_ready,
    output wire [  `BZ_DB_W-1:0] io_write_line,
    output wire                  io_write_beat,
    output wire [`BZ_DATA_W-1:0] io_write_data,
    output wire [`BZ_STRB_W-1:0] io_write_strb,
    output wire                  io_clear_valid,
    output wire [  `BZ_DB_W-1:0] io_clear_line,

    // entry into the request buffer
    output wire [    `BZ_IO_SLOTS-1:0] wr_wait,
    output wire [    `BZ_IO_SLOTS-1:0] wr_full,
    input  wire                        entry_valid,
    input  wire [   `BZ_IO_SLOT_W-1:0] entry_slot,
    input  wire [   `BZ_IO_SLOT_W-1:0] slice_addr_rd_slot,
    output wire [`BZ_SLICE_ADDR_W-1:0] slice_addr_rd_data,

    output wire                aw_fire,
    output wire                aw_err,
    output wire [`BZ_LA_W-1:0] aw_la
);

  localparam SLOTS = `BZ_IO_SLOTS;
  localparam SLOT_W = `BZ_IO_SLOT_W;
  localparam IDS = 1 << `BZ_IOID_W;
  localparam COUNT_W = `BZ_OFF_W + 1;
  localparam [COUNT_W-1:0] LINE_BYTES = 1 << `BZ_OFF_W;
  localparam [`BZ_DB_W-1:0] LINE_BASE = `BZ_DB_IO_BASE;
  // w queue row: slot, offset, size, beats left, wrap mask, error
  localparam WRITE_QUEUE_W = SLOT_W + `BZ_OFF_W + AXI_SIZE_W + AXI_LEN_W + `BZ_OFF_W + 1;
  localparam WRITE_QUEUE_COUNT_W = SLOT_W + 1;
  localparam BEAT_BIT = `BZ_OFF_W - 1;

  // write slots
  reg     [              SLOTS-1:0] busy_reg;
  reg     [              SLOTS-1:0] err_reg;
  reg     [              SLOTS-1:0] w_done_reg;
  reg     [              SLOTS-1:0] full_reg;
  reg     [              SLOTS-1:0] acquire_reg;
  reg     [              SLOTS-1:0] entry_reg;
  reg     [              SLOTS-1:0] commit_reg;
  reg     [              SLOTS-1:0] has_predecessor_reg;
  reg     [         `BZ_IOID_W-1:0] id_reg                [0:SLOTS-1];
  reg     [             SLOT_W-1:0] predecessor_reg       [0:SLOTS-1];

  // last write of each id
  reg     [                IDS-1:0] tail_valid_reg;
  reg     [             SLOT_W-1:0] tail_reg              [  0:IDS-1];

  reg                               awready_reg;
  reg                               wready_reg;
  reg                               bvalid_reg;
  reg     [         `BZ_IOID_W-1:0] bid_reg;
  reg     [         AXI_RESP_W-1:0] bresp_reg;
  reg     [             SLOT_W-1:0] b_pointer_reg;
  reg     [              SLOTS-1:0] commit_ok_reg;
  reg                               clear_valid_reg;
  reg     [           `BZ_DB_W-1:0] clear_line_reg;

  // w beat engine
  reg     [WRITE_QUEUE_COUNT_W-1:0] write_queue_count_reg;
  reg     [             SLOT_W-1:0] write_queue_wr_reg;
  reg     [             SLOT_W-1:0] write_queue_rd_reg;
  reg                               fetch_reg;
  reg                               next_valid_reg;
  reg     [      WRITE_QUEUE_W-1:0] next_row_reg;
  reg                               w_active_reg;
  reg     [             SLOT_W-1:0] w_slot_reg;
  reg     [          `BZ_OFF_W-1:0] w_addr_reg;
  reg     [         AXI_SIZE_W-1:0] w_size_reg;
  reg     [          AXI_LEN_W-1:0] w_left_reg;
  reg     [          `BZ_OFF_W-1:0] w_mask_reg;
  reg                               w_err_reg;

  reg                               io_write_valid_reg;
  reg     [             SLOT_W-1:0] io_write_slot_reg;
  reg     [           `BZ_DB_W-1:0] io_write_line_reg;
  reg                               io_write_beat_reg;
  reg                               io_write_last_reg;
  reg     [         `BZ_DATA_W-1:0] io_write_data_reg;
  reg     [         `BZ_STRB_W-1:0] io_write_strb_reg;
  reg                               skid_valid_reg;
  reg     [             SLOT_W-1:0] skid_slot_reg;
  reg                               skid_beat_reg;
  reg                               skid_last_reg;
  reg     [         `BZ_DATA_W-1:0] skid_data_reg;
  reg     [         `BZ_STRB_W-1:0] skid_strb_reg;
  reg     [            COUNT_W-1:0] byte_count_reg;

  integer                           s;
  integer                           k;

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

  function automatic [COUNT_W-1:0] popcount;
    input [`BZ_STRB_W-1:0] vec;
    integer n;
    begin
      popcount = {COUNT_W{1'b0}};
      for (n = 0; n < `BZ_STRB_W; n = n + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, vec[n]};
      end
    end
  endfunction

  // aw decode and slot choice
  wire                        decode_err;
  wire [        `BZ_LA_W-1:0] decode_la;
  wire [`BZ_SLICE_ADDR_W-1:0] decode_slice_addr;
  wire [       `BZ_OFF_W-1:0] decode_mask;

  bz_io_port_dec #(
      .AXI_LEN_W  (AXI_LEN_W),
      .AXI_SIZE_W (AXI_SIZE_W),
      .AXI_BURST_W(AXI_BURST_W)
  ) u_aw_decode (
      .addr      (s_axi_awaddr),
      .len       (s_axi_awlen),
      .size      (s_axi_awsize),
      .burst     (s_axi_awburst),
      .slice_id  (slice_id),
      .err       (decode_err),
      .la        (decode_la),
      .slice_addr(decode_slice_addr),
      .wrap_mask (decode_mask)
  );

  wire              aw_take = s_axi_awvalid && awready_reg;
  wire [SLOT_W-1:0] aw_slot = first_set(~busy_reg);
  wire [SLOT_W-1:0] aw_tail = tail_reg[s_axi_awid];

  assign aw_fire = aw_take;
  assign aw_err  = decode_err;
  assign aw_la   = decode_la;

  // b response choice
  wire [ SLOTS-1:0] b_eligible;
  wire              b_load;
  wire [SLOT_W-1:0] b_slot;
  wire [ SLOTS-1:0] b_free;

  assign b_eligible = busy_reg & commit_reg & ~has_predecessor_reg;
  assign b_load = (|b_eligible) && (!bvalid_reg || s_axi_bready);
  assign b_slot = next_set(b_eligible, b_pointer_reg);
  assign b_free = b_load ? onehot(b_slot) : {SLOTS{1'b0}};

  wire aw_predecessor = tail_valid_reg[s_axi_awid] && !(b_load && (aw_tail == b_slot));

  // entry and commit conditions
  reg [SLOTS-1:0] predecessor_acquire;
  reg [SLOTS-1:0] predecessor_commit;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      predecessor_acquire[k] = !has_predecessor_reg[k] || acquire_reg[predecessor_reg[k]];
      predecessor_commit[k]  = !has_predecessor_reg[k] || commit_reg[predecessor_reg[k]];
    end
  end

  assign wr_wait = busy_reg & ~err_reg & w_done_reg & ~entry_reg & predecessor_acquire;
  assign wr_full = full_reg;

  // w queue in aw order, read one burst ahead of the beat engine
  wire write_queue_empty = (write_queue_count_reg == {WRITE_QUEUE_COUNT_W{1'b0}});
  wire w_fire = s_axi_wvalid && wready_reg;
  wire w_end = w_fire && (w_left_reg == {AXI_LEN_W{1'b0}});
  wire w_active_after = w_active_reg && !w_end;
  wire feed_busy = fetch_reg || next_valid_reg;
  wire w_load = !w_active_after && feed_busy;
  wire fetch = !write_queue_empty && (!feed_busy || w_load);
  wire [WRITE_QUEUE_W-1:0] write_queue_rd_data;
  wire [WRITE_QUEUE_W-1:0] w_row = next_valid_reg ? next_row_reg : write_queue_rd_data;
  wire [SLOT_W-1:0] row_slot;
  wire [`BZ_OFF_W-1:0] row_offset;
  wire [AXI_SIZE_W-1:0] row_size;
  wire [AXI_LEN_W-1:0] row_left;
  wire [`BZ_OFF_W-1:0] row_mask;
  wire row_err;

  assign {row_slot, row_offset, row_size, row_left, row_mask, row_err} = w_row;

  bz_ram_1r1w #(
      .WIDTH (WRITE_QUEUE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_write_queue (
      .clk(clk),
      .wr_en(aw_take),
      .wr_addr(write_queue_wr_reg),
      .wr_data({
        aw_slot, s_axi_awaddr[`BZ_OFF_W-1:0], s_axi_awsize, s_axi_awlen, decode_mask, decode_err
      }),
      .rd_en(fetch),
      .rd_addr(write_queue_rd_reg),
      .rd_data(write_queue_rd_data)
  );

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLICE_ADDR_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slice_addr (
      .clk    (clk),
      .wr_en  (aw_take),
      .wr_addr(aw_slot),
      .wr_data(decode_slice_addr),
      .rd_en  (entry_valid),
      .rd_addr(slice_addr_rd_slot),
      .rd_data(slice_addr_rd_data)
  );

  // beat lanes and next address
  wire [`BZ_STRB_W-1:0] w_lanes;
  wire [ `BZ_OFF_W-1:0] w_next;

  bz_io_port_beat #(
      .AXI_SIZE_W(AXI_SIZE_W)
  ) u_w_beat (
      .addr     (w_addr_reg),
      .size     (w_size_reg),
      .wrap_mask(w_mask_reg),
      .lanes    (w_lanes),
      .next     (w_next)
  );

  // The beat register has a skid register behind it. WREADY is a register, so a beat can
  // arrive in the cycle the data buffer stalls, and the skid register takes it.
  wire w_data = w_fire && !w_err_reg;
  wire io_write_take = io_write_valid_reg && io_write_ready;
  wire head_free = !io_write_valid_reg || io_write_take;
  wire skid_valid_after = head_free ? (skid_valid_reg && w_data) : (skid_valid_reg || w_data);
  wire [COUNT_W-1:0] byte_sum = byte_count_reg + popcount(io_write_strb_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue_count_reg <= {WRITE_QUEUE_COUNT_W{1'b0}};
      write_queue_wr_reg    <= {SLOT_W{1'b0}};
      write_queue_rd_reg    <= {SLOT_W{1'b0}};
      fetch_reg             <= 1'b0;
      next_valid_reg        <= 1'b0;
      w_active_reg          <= 1'b0;
      w_slot_reg            <= {SLOT_W{1'b0}};
      w_addr_reg            <= {`BZ_OFF_W{1'b0}};
      w_size_reg            <= {AXI_SIZE_W{1'b0}};
      w_left_reg            <= {AXI_LEN_W{1'b0}};
      w_mask_reg            <= {`BZ_OFF_W{1'b0}};
      w_err_reg             <= 1'b0;
      wready_reg            <= 1'b0;
    end else begin
      write_queue_count_reg <= write_queue_count_reg + {{(WRITE_QUEUE_COUNT_W - 1) {1'b0}}, aw_take} -
          {{(WRITE_QUEUE_COUNT_W - 1) {1'b0}}, fetch};
      if (aw_take) begin
        write_queue_wr_reg <= write_queue_wr_reg + 1'b1;
      end
      if (fetch) begin
        write_queue_rd_reg <= write_queue_rd_reg + 1'b1;
      end
      fetch_reg <= fetch;

      // at most one row waits, either in the ram output or in the next register
      if (w_load) begin
        next_valid_reg <= 1'b0;
      end else if (fetch_reg) begin
        next_valid_reg <= 1'b1;
      end

      if (w_load) begin
        w_active_reg <= 1'b1;
        w_slot_reg <= row_slot;
        w_addr_reg <= row_offset;
        w_size_reg <= row_size;
        w_left_reg <= row_left;
        w_mask_reg <= row_mask;
        w_err_reg <= row_err;
      end else if (w_fire) begin
        w_active_reg <= !w_end;
        w_addr_reg   <= w_next;
        w_left_reg   <= w_left_reg - 1'b1;
      end

      wready_reg <= init_done && (w_active_after || feed_busy) && !skid_valid_after;
    end
  end

  always @(posedge clk) begin
    if (fetch_reg && !w_load) begin
      next_row_reg <= write_queue_rd_data;
    end
  end

  // beat register toward the data buffer, and its skid register
  always @(posedge clk) begin
    if (!rst_n) begin
      io_write_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      byte_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (head_free) begin
        io_write_valid_reg <= skid_valid_reg || w_data;
      end
      skid_valid_reg <= skid_valid_after;
      if (io_write_take) begin
        byte_count_reg <= io_write_last_reg ? {COUNT_W{1'b0}} : byte_sum;
      end
    end
  end

  always @(posedge clk) begin
    if (head_free && skid_valid_reg) begin
      io_write_slot_reg <= skid_slot_reg;
      io_write_line_reg <= LINE_BASE + {{(`BZ_DB_W - SLOT_W) {1'b0}}, skid_slot_reg};
      io_write_beat_reg <= skid_beat_reg;
      io_write_last_reg <= skid_last_reg;
      io_write_data_reg <= skid_data_reg;
      io_write_strb_reg <= skid_strb_reg;
    end else if (head_free && w_data) begin
      io_write_slot_reg <= w_slot_reg;
      io_write_line_reg <= LINE_BASE + {{(`BZ_DB_W - SLOT_W) {1'b0}}, w_slot_reg};
      io_write_beat_reg <= w_addr_reg[BEAT_BIT];
      io_write_last_reg <= (w_left_reg == {AXI_LEN_W{1'b0}});
      io_write_data_reg <= s_axi_wdata;
      io_write_strb_reg <= s_axi_wstrb & w_lanes;
    end
    if (w_data && (skid_valid_reg || !head_free)) begin
      skid_slot_reg <= w_slot_reg;
      skid_beat_reg <= w_addr_reg[BEAT_BIT];
      skid_last_reg <= (w_left_reg == {AXI_LEN_W{1'b0}});
      skid_data_reg <= s_axi_wdata;
      skid_strb_reg <= s_axi_wstrb & w_lanes;
    end
  end

  // slot table
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg            <= {SLOTS{1'b0}};
      err_reg             <= {SLOTS{1'b0}};
      w_done_reg          <= {SLOTS{1'b0}};
      full_reg            <= {SLOTS{1'b0}};
      acquire_reg         <= {SLOTS{1'b0}};
      entry_reg           <= {SLOTS{1'b0}};
      commit_reg          <= {SLOTS{1'b0}};
      has_predecessor_reg <= {SLOTS{1'b0}};
      tail_valid_reg      <= {IDS{1'b0}};
    end else begin
      // completion of the last beat
      if (io_write_take && io_write_last_reg) begin
        w_done_reg[io_write_slot_reg] <= 1'b1;
        full_reg[io_write_slot_reg]   <= (byte_sum == LINE_BYTES);
      end
      if (w_end && w_err_reg) begin
        w_done_reg[w_slot_reg] <= 1'b1;
      end

      if (io_acquire_valid) begin
        acquire_reg[io_acquire_slot] <= 1'b1;
      end
      if (entry_valid) begin
        entry_reg[entry_slot] <= 1'b1;
      end
      if (io_commit_valid) begin
        commit_reg[io_commit_slot] <= 1'b1;
      end

      // An error write passes on its predecessor's acquire, so a later write of the id still
      // waits for the last good write, and it commits in order once its beats are dropped.
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (busy_reg[s] && err_reg[s] && predecessor_acquire[s]) begin
          acquire_reg[s] <= 1'b1;
        end
        if (busy_reg[s] && err_reg[s] && w_done_reg[s] && predecessor_commit[s]) begin
          commit_reg[s] <= 1'b1;
        end
      end

      // a slot frees when its response is loaded
      if (b_load) begin
        busy_reg[b_slot] <= 1'b0;
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (has_predecessor_reg[s] && (predecessor_reg[s] == b_slot)) begin
            has_predecessor_reg[s] <= 1'b0;
          end
        end
        if (tail_reg[id_reg[b_slot]] == b_slot) begin
          tail_valid_reg[id_reg[b_slot]] <= 1'b0;
        end
      end

      if (aw_take) begin
        busy_reg[aw_slot]            <= 1'b1;
        err_reg[aw_slot]             <= decode_err;
        w_done_reg[aw_slot]          <= 1'b0;
        full_reg[aw_slot]            <= 1'b0;
        acquire_reg[aw_slot]         <= 1'b0;
        entry_reg[aw_slot]           <= 1'b0;
        commit_reg[aw_slot]          <= 1'b0;
        has_predecessor_reg[aw_slot] <= aw_predecessor;
        tail_valid_reg[s_axi_awid]   <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      id_reg[aw_slot]          <= s_axi_awid;
      predecessor_reg[aw_slot] <= aw_tail;
      tail_reg[s_axi_awid]     <= aw_slot;
    end
  end

  // ready, response, clear and commit permission registers
  wire [SLOTS-1:0] busy_after = (busy_reg | (aw_take ? onehot(aw_slot) : {SLOTS{1'b0}})) & ~b_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg     <= 1'b0;
      bvalid_reg      <= 1'b0;
      bid_reg         <= {`BZ_IOID_W{1'b0}};
      bresp_reg       <= `BZ_AXI_RESP_OKAY;
      b_pointer_reg   <= {SLOT_W{1'b0}};
      commit_ok_reg   <= {SLOTS{1'b0}};
      clear_valid_reg <= 1'b0;
      clear_line_reg  <= {`BZ_DB_W{1'b0}};
    end else begin
      awready_reg <= init_done && !(&busy_after);
      if (b_load) begin
        bvalid_reg <= 1'b1;
        bid_reg    <= id_reg[b_slot];
        bresp_reg  <= err_reg[b_slot] ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
        b_pointer_reg  <= b_slot + 1'b1;
      end else if (s_axi_bready) begin
        bvalid_reg <= 1'b0;
      end
      commit_ok_reg   <= busy_reg & ~err_reg & predecessor_commit;
      clear_valid_reg <= aw_take && !decode_err;
      if (aw_take) begin
        clear_line_reg <= LINE_BASE + {{(`BZ_DB_W - SLOT_W) {1'b0}}, aw_slot};
      end
    end
  end

  assign s_axi_awready  = awready_reg;
  assign s_axi_wready   = wready_reg;
  assign s_axi_bvalid   = bvalid_reg;
  assign s_axi_bid      = bid_reg;
  assign s_axi_bresp    = bresp_reg;
  assign io_commit_ok   = commit_ok_reg;
  assign io_clear_valid = clear_valid_reg;
  assign io_clear_line  = clear_line_reg;
  assign io_write_valid = io_write_valid_reg;
  assign io_write_line  = io_write_line_reg;
  assign io_write_beat  = io_write_beat_reg;
  assign io_write_data  = io_write_data_reg;
  assign io_write_strb  = io_write_strb_reg;

endmodule
