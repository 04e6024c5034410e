`include "bz_defs.vh"

module bz_io_port_rd (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,

    input  wire [`BZ_IOID_W-1:0] s_axi_arid,
    input  wire [  `BZ_PA_W-1:0] s_axi_araddr,
    input  wire [           7:0] s_axi_arlen,
    input  wire [           2:0] s_axi_arsize,
    input  wire [           1:0] s_axi_arburst,
    input  wire                  s_axi_arvalid,
    output wire                  s_axi_arready,
    output wire [`BZ_IOID_W-1:0] s_axi_rid,
    output wire [`BZ_DATA_W-1:0] s_axi_rdata,
    output wire [           1:0] s_axi_rresp,
    output wire                  s_axi_rlast,
    output wire                  s_axi_rvalid,
    input  wire                  s_axi_rready,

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
    output wire [    `BZ_IO_SLOTS-1:0] rd_pend,
    input  wire                        ent_valid,
    input  wire [   `BZ_IO_SLOT_W-1:0] ent_slot,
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
  localparam BUFFER_READ_W = 6 + 3 + 8 + 6;
  // burst context: id, line, decode error, memory error
  localparam CTX_W = `BZ_IOID_W + `BZ_DB_W + 2;
  localparam R_DEPTH = 3;
  localparam R_CNT_W = 2;
  localparam [R_CNT_W-1:0] R_FULL = R_DEPTH;
  localparam R_W = `BZ_IOID_W + `BZ_DATA_W + 2 + 1;

  // read slots
  reg     [        SLOTS-1:0] busy_reg;
  reg     [        SLOTS-1:0] serr_reg;
  reg     [        SLOTS-1:0] pend_reg;
  reg     [        SLOTS-1:0] rdy_reg;
  reg     [        SLOTS-1:0] merr_reg;
  reg     [        SLOTS-1:0] has_pred_reg;
  reg     [   `BZ_IOID_W-1:0] id_reg            [0:SLOTS-1];
  reg     [       SLOT_W-1:0] pred_reg          [0:SLOTS-1];
  reg     [     `BZ_DB_W-1:0] line_reg          [0:SLOTS-1];

  // last read of each id
  reg     [          IDS-1:0] tail_v_reg;
  reg     [       SLOT_W-1:0] tail_reg          [  0:IDS-1];

  reg                         arready_reg;
  reg     [       SLOT_W-1:0] start_ptr_reg;

  // burst feed and engine
  reg                         fetch_reg;
  reg     [   `BZ_IOID_W-1:0] fetch_id_reg;
  reg     [     `BZ_DB_W-1:0] fetch_line_reg;
  reg                         fetch_serr_reg;
  reg                         fetch_merr_reg;
  reg                         next_valid_reg;
  reg     [        CTX_W-1:0] next_ctx_reg;
  reg     [BUFFER_READ_W-1:0] next_row_reg;
  reg                         eng_act_reg;
  reg     [   `BZ_IOID_W-1:0] eng_id_reg;
  reg     [     `BZ_DB_W-1:0] eng_line_reg;
  reg                         eng_serr_reg;
  reg                         eng_merr_reg;
  reg     [              5:0] eng_addr_reg;
  reg     [              2:0] eng_size_reg;
  reg     [              7:0] eng_left_reg;
  reg     [              5:0] eng_mask_reg;

  // beat in the data-buffer read, beat returning, and beats owed to the r fifo
  reg                         stage_valid_reg;
  reg                         io_read_valid_reg;
  reg     [     `BZ_DB_W-1:0] io_read_line_reg;
  reg                         io_read_beat_reg;
  reg                         stage_last_reg;
  reg                         stage_err_reg;
  reg                         stage_rel_reg;
  reg     [   `BZ_IOID_W-1:0] stage_id_reg;
  reg                         fly_reg;
  reg                         fly_last_reg;
  reg                         fly_err_reg;
  reg                         fly_rel_reg;
  reg     [   `BZ_IOID_W-1:0] fly_id_reg;
  reg     [     `BZ_DB_W-1:0] fly_line_reg;
  reg     [      R_CNT_W-1:0] owed_reg;
  reg                         rel_valid_reg;
  reg     [     `BZ_DB_W-1:0] rel_line_reg;

  integer                     s;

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
  wire                        dec_err;
  wire [        `BZ_LA_W-1:0] dec_la;
  wire [`BZ_SLICE_ADDR_W-1:0] dec_slice_addr;
  wire [                 5:0] dec_mask;

  bz_io_port_dec u_ar_dec (
      .addr      (s_axi_araddr),
      .len       (s_axi_arlen),
      .size      (s_axi_arsize),
      .burst     (s_axi_arburst),
      .slice_id  (slice_id),
      .err       (dec_err),
      .la        (dec_la),
      .slice_addr(dec_slice_addr),
      .wrap_mask (dec_mask)
  );

  wire              ar_take = s_axi_arvalid && arready_reg;
  wire [SLOT_W-1:0] ar_slot = first_set(~busy_reg);
  wire [SLOT_W-1:0] ar_tail = tail_reg[s_axi_arid];

  assign ar_fire = ar_take;
  assign ar_err  = dec_err;
  assign ar_la   = dec_la;
  assign rd_pend = pend_reg;

  // Burst start. A slot frees when its burst is started, and the next burst is fetched
  // while the engine still sends the current one. A start waits until no fetched burst is
  // left over, which keeps RREADY off the slot logic and still starts a two-beat burst in
  // time for the engine.
  wire                     beat;
  wire                     beat_last = (eng_left_reg == 8'd0);
  wire                     feed_busy = fetch_reg || next_valid_reg;
  wire                     eng_load = !(eng_act_reg && !(beat && beat_last)) && feed_busy;
  wire [        SLOTS-1:0] start_elig = busy_reg & (rdy_reg | serr_reg) & ~has_pred_reg;
  wire                     start = (|start_elig) && !feed_busy;
  wire [       SLOT_W-1:0] start_slot = next_set(start_elig, start_ptr_reg);
  wire [        SLOTS-1:0] start_free = start ? onehot(start_slot) : {SLOTS{1'b0}};
  wire                     ar_pred = tail_v_reg[s_axi_arid] && !(start && (ar_tail == start_slot));
  wire [BUFFER_READ_W-1:0] buffer_read_rd_data;
  bz_ram_1r1w #(
      .WIDTH (BUFFER_READ_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_burst (
      .clk    (clk),
      .wr_en  (ar_take),
      .wr_addr(ar_slot),
      .wr_data({s_axi_araddr[5:0], s_axi_arsize, s_axi_arlen, dec_mask}),
      .rd_en  (start),
      .rd_addr(start_slot),
      .rd_data(buffer_read_rd_data)
  );

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLICE_ADDR_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slice_addr (
      .clk    (clk),
      .wr_en  (ar_take),
      .wr_addr(ar_slot),
      .wr_data(dec_slice_addr),
      .rd_en  (ent_valid),
      .rd_addr(slice_addr_rd_slot),
      .rd_data(slice_addr_rd_data)
  );

  // slot table
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= {SLOTS{1'b0}};
      serr_reg     <= {SLOTS{1'b0}};
      pend_reg     <= {SLOTS{1'b0}};
      rdy_reg      <= {SLOTS{1'b0}};
      merr_reg     <= {SLOTS{1'b0}};
      has_pred_reg <= {SLOTS{1'b0}};
      tail_v_reg   <= {IDS{1'b0}};
    end else begin
      if (ent_valid) begin
        pend_reg[ent_slot] <= 1'b0;
      end
      if (io_rdy_valid) begin
        rdy_reg[io_rdy_slot]  <= 1'b1;
        merr_reg[io_rdy_slot] <= io_rdy_err;
      end

      if (start) begin
        busy_reg[start_slot] <= 1'b0;
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (has_pred_reg[s] && (pred_reg[s] == start_slot)) begin
            has_pred_reg[s] <= 1'b0;
          end
        end
        if (tail_reg[id_reg[start_slot]] == start_slot) begin
          tail_v_reg[id_reg[start_slot]] <= 1'b0;
        end
      end

      if (ar_take) begin
        busy_reg[ar_slot]      <= 1'b1;
        serr_reg[ar_slot]      <= dec_err;
        pend_reg[ar_slot]      <= !dec_err;
        rdy_reg[ar_slot]       <= 1'b0;
        merr_reg[ar_slot]      <= 1'b0;
        has_pred_reg[ar_slot]  <= ar_pred;
        tail_v_reg[s_axi_arid] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      id_reg[ar_slot]      <= s_axi_arid;
      pred_reg[ar_slot]    <= ar_tail;
      tail_reg[s_axi_arid] <= ar_slot;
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
      arready_reg   <= 1'b0;
      start_ptr_reg <= {SLOT_W{1'b0}};
    end else begin
      arready_reg <= init_done && !(&busy_after) && rb_room;
      if (start) begin
        start_ptr_reg <= start_slot + 1'b1;
      end
    end
  end

  // beat issue
  // Every beat is counted from issue until R takes it, and at most R_DEPTH are owed, so the
  // r fifo always has room for a returning data-buffer read.
  wire [5:0] eng_next;
  wire r_valid;
  wire r_pop = r_valid && s_axi_rready;
  wire r_room = (owed_reg != R_FULL) || r_pop;
  wire stage_move = stage_valid_reg && (stage_err_reg || io_read_ready);
  wire stage_free = !stage_valid_reg || stage_move;
  wire eng_err = eng_serr_reg || eng_merr_reg;
  wire [CTX_W-1:0] eng_ctx = next_valid_reg ? next_ctx_reg :
      {fetch_id_reg, fetch_line_reg, fetch_serr_reg, fetch_merr_reg};
  wire [BUFFER_READ_W-1:0] eng_row = next_valid_reg ? next_row_reg : buffer_read_rd_data;

  assign beat = eng_act_reg && stage_free && r_room;

  // read beats carry the whole half-line, so the lanes are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  bz_io_port_beat u_r_beat (
      .addr     (eng_addr_reg),
      .size     (eng_size_reg),
      .wrap_mask(eng_mask_reg),
      .lanes    (),
      .next     (eng_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg      <= 1'b0;
      next_valid_reg <= 1'b0;
      eng_act_reg    <= 1'b0;
      eng_id_reg     <= {`BZ_IOID_W{1'b0}};
      eng_line_reg   <= {`BZ_DB_W{1'b0}};
      eng_serr_reg   <= 1'b0;
      eng_merr_reg   <= 1'b0;
      eng_addr_reg   <= 6'd0;
      eng_size_reg   <= 3'd0;
      eng_left_reg   <= 8'd0;
      eng_mask_reg   <= 6'd0;
    end else begin
      fetch_reg <= start;

      // at most one burst waits, either in the ram output or in the next register
      if (eng_load) begin
        next_valid_reg <= 1'b0;
      end else if (fetch_reg) begin
        next_valid_reg <= 1'b1;
      end

      if (eng_load) begin
        eng_act_reg  <= 1'b1;
        eng_id_reg   <= eng_ctx[CTX_W-1-:`BZ_IOID_W];
        eng_line_reg <= eng_ctx[`BZ_DB_W+1:2];
        eng_serr_reg <= eng_ctx[1];
        eng_merr_reg <= eng_ctx[0];
        eng_addr_reg <= eng_row[BUFFER_READ_W-1-:6];
        eng_size_reg <= eng_row[BUFFER_READ_W-7-:3];
        eng_left_reg <= eng_row[BUFFER_READ_W-10-:8];
        eng_mask_reg <= eng_row[5:0];
      end else if (beat) begin
        eng_act_reg  <= !beat_last;
        eng_addr_reg <= eng_next;
        eng_left_reg <= eng_left_reg - 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      fetch_id_reg   <= id_reg[start_slot];
      fetch_line_reg <= line_reg[start_slot];
      fetch_serr_reg <= serr_reg[start_slot];
      fetch_merr_reg <= merr_reg[start_slot];
    end
    if (fetch_reg && !eng_load) begin
      next_ctx_reg <= {fetch_id_reg, fetch_line_reg, fetch_serr_reg, fetch_merr_reg};
      next_row_reg <= buffer_read_rd_data;
    end
  end

  // An error beat passes the read stage without a data-buffer read, so that it keeps its
  // place among the data beats.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg   <= 1'b0;
      io_read_valid_reg <= 1'b0;
      io_read_line_reg  <= {`BZ_DB_W{1'b0}};
      io_read_beat_reg  <= 1'b0;
      stage_last_reg    <= 1'b0;
      stage_err_reg     <= 1'b0;
      stage_rel_reg     <= 1'b0;
      stage_id_reg      <= {`BZ_IOID_W{1'b0}};
      fly_reg           <= 1'b0;
      fly_last_reg      <= 1'b0;
      fly_err_reg       <= 1'b0;
      fly_rel_reg       <= 1'b0;
      fly_id_reg        <= {`BZ_IOID_W{1'b0}};
      fly_line_reg      <= {`BZ_DB_W{1'b0}};
      owed_reg          <= {R_CNT_W{1'b0}};
      rel_valid_reg     <= 1'b0;
      rel_line_reg      <= {`BZ_DB_W{1'b0}};
    end else begin
      if (stage_free) begin
        stage_valid_reg   <= beat;
        io_read_valid_reg <= beat && !eng_err;
      end
      if (beat) begin
        io_read_line_reg <= eng_line_reg;
        io_read_beat_reg <= eng_addr_reg[5];
        stage_last_reg <= beat_last;
        stage_err_reg <= eng_err;
        stage_rel_reg <= beat_last && !eng_serr_reg;
        stage_id_reg <= eng_id_reg;
      end

      fly_reg <= stage_move;
      if (stage_move) begin
        fly_last_reg <= stage_last_reg;
        fly_err_reg  <= stage_err_reg;
        fly_rel_reg  <= stage_rel_reg;
        fly_id_reg   <= stage_id_reg;
        fly_line_reg <= io_read_line_reg;
      end

      owed_reg <= owed_reg + {{(R_CNT_W - 1) {1'b0}}, beat} - {{(R_CNT_W - 1) {1'b0}}, r_pop};

      // the line goes back to the pool after its last read
      rel_valid_reg <= fly_reg && fly_rel_reg;
      rel_line_reg <= fly_line_reg;
    end
  end

  // r fifo, the head is the output register
  wire [`BZ_DATA_W-1:0] push_data = fly_err_reg ? {`BZ_DATA_W{1'b0}} : io_read_data;
  wire [           1:0] push_resp = fly_err_reg ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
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
      .in_valid (fly_reg),
      .in_ready (r_in_ready),
      .in_data  ({fly_id_reg, push_data, push_resp, fly_last_reg}),
      .out_valid(r_valid),
      .out_ready(s_axi_rready),
      .out_data (r_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_arready    = arready_reg;
  assign s_axi_rvalid     = r_valid;
  assign s_axi_rid        = r_data[R_W-1-:`BZ_IOID_W];
  assign s_axi_rdata      = r_data[`BZ_DATA_W+2:3];
  assign s_axi_rresp      = r_data[2:1];
  assign s_axi_rlast      = r_data[0];
  assign io_read_valid    = io_read_valid_reg;
  assign io_read_line     = io_read_line_reg;
  assign io_read_beat     = io_read_beat_reg;
  assign io_release_valid = rel_valid_reg;
  assign io_release_line  = rel_line_reg;

endmodule
