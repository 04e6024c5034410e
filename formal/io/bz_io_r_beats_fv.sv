`include "bz_defs.vh"

module bz_io_r_beats_fv (
    input wire clk,
    input wire init_done,
    input wire [`BZ_SLICE_W-1:0] slice_id,
    input wire watch_sel,
    input wire [`BZ_DB_W-1:0] watch_line_in,
    input wire watch_half_in,
    input wire [`BZ_DATA_W-1:0] watch_data_in,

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
  localparam DB_W = `BZ_DB_W;
  localparam DATA_W = `BZ_DATA_W;
  localparam BURST_ROW_W = 6 + 3 + 8 + 6;
  localparam R_W = ID_W + DATA_W + 2 + 1;
  localparam CONTEXT_W = ID_W + DB_W + 2;
  localparam [1:0] BURST_WRAP = 2'b10;

  // reset in the first cycle, the watched half-line and its contents are fixed after it
  reg rst_n = 1'b0;
  reg [DB_W-1:0] watch_line;
  reg watch_half;
  reg [DATA_W-1:0] watch_data;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      watch_line <= watch_line_in;
      watch_half <= watch_half_in;
      watch_data <= watch_data_in;
    end
  end

  wire s_axi_arready;
  wire [ID_W-1:0] s_axi_rid;
  wire [DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire io_read_valid;
  wire [DB_W-1:0] io_read_line;
  wire io_read_beat;
  wire io_release_valid;
  wire [DB_W-1:0] io_release_line;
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

  // next address of a served burst, written apart from the design's beat unit
  function automatic [5:0] step;
    input [5:0] addr;
    input [2:0] size;
    input [7:0] len;
    input [1:0] burst;
    reg [6:0] bytes;
    reg [6:0] region;
    reg [6:0] aligned;
    reg [6:0] inc;
    begin
      bytes = 7'd1 << size;
      region = ({1'b0, len[5:0]} + 7'd1) << size;
      aligned = {1'b0, addr} & ~(bytes - 7'd1);
      inc = aligned + bytes;
      if (burst == BURST_WRAP)
        step = (addr & ~(region[5:0] - 6'd1)) | (inc[5:0] & (region[5:0] - 6'd1));
      else step = inc[5:0];
    end
  endfunction

  // design state
  wire ar_take = u_rd.ar_take;
  wire [SLOT_W-1:0] ar_slot = u_rd.ar_slot;
  wire [5:0] decode_mask = u_rd.decode_mask;
  wire start = u_rd.start;
  wire [SLOT_W-1:0] start_slot = u_rd.start_slot;
  wire [SLOTS-1:0] busy = u_rd.busy_reg;
  wire [SLOTS-1:0] rdy = u_rd.rdy_reg;
  wire [SLOTS-1:0] decode_err = u_rd.decode_err_reg;
  wire fetch = u_rd.fetch_reg;
  wire next_valid = u_rd.next_valid_reg;
  wire engine_load = u_rd.engine_load;
  wire engine_active = u_rd.engine_active_reg;
  wire [7:0] engine_left = u_rd.engine_left_reg;
  wire beat = u_rd.beat;
  wire beat_last = u_rd.beat_last;
  wire stage_valid = u_rd.stage_valid_reg;
  wire stage_err = u_rd.stage_err_reg;
  wire return_valid = u_rd.return_valid_reg;
  wire return_err = u_rd.return_err_reg;
  wire [1:0] owed = u_rd.owed_reg;
  wire r_pop = s_axi_rvalid && s_axi_rready;

  // data buffer: data one cycle after the read, the watched half-line holds fixed contents
  reg rd_valid_reg;
  reg [DB_W-1:0] rd_line_reg;
  reg rd_half_reg;

  always @(posedge clk) begin
    if (!rst_n) rd_valid_reg <= 1'b0;
    else rd_valid_reg <= io_read_valid && io_read_ready;
    if (io_read_valid && io_read_ready) begin
      rd_line_reg <= io_read_line;
      rd_half_reg <= io_read_beat;
    end
  end

  // the tracker reports each entered read once
  always @* begin
    if (rst_n) begin
      if (rd_valid_reg && rd_line_reg == watch_line && rd_half_reg == watch_half)
        assume (io_read_data == watch_data);
      if (io_rdy_valid) assume (busy[io_rdy_slot] && !rdy[io_rdy_slot] && !decode_err[io_rdy_slot]);
    end
  end

  // what each slot was given by AR and by the tracker
  reg [ID_W-1:0] slot_id[0:SLOTS-1];
  reg [5:0] slot_addr[0:SLOTS-1];
  reg [2:0] slot_size[0:SLOTS-1];
  reg [7:0] slot_len[0:SLOTS-1];
  reg [1:0] slot_burst[0:SLOTS-1];
  reg [5:0] slot_mask[0:SLOTS-1];
  reg slot_decode_err[0:SLOTS-1];
  reg [DB_W-1:0] slot_line[0:SLOTS-1];
  reg slot_memory_err[0:SLOTS-1];

  always @(posedge clk) begin
    if (ar_take) begin
      slot_id[ar_slot] <= s_axi_arid;
      slot_addr[ar_slot] <= s_axi_araddr[5:0];
      slot_size[ar_slot] <= s_axi_arsize;
      slot_len[ar_slot] <= s_axi_arlen;
      slot_burst[ar_slot] <= s_axi_arburst;
      slot_mask[ar_slot] <= decode_mask;
      slot_decode_err[ar_slot] <= ar_err;
      slot_memory_err[ar_slot] <= 1'b0;
    end
    if (io_rdy_valid) begin
      slot_line[io_rdy_slot] <= io_rdy_line;
      slot_memory_err[io_rdy_slot] <= io_rdy_err;
    end
  end

  // the second cycle after reset, when the registered readies have settled
  reg live = 1'b0;
  always @(posedge clk) live <= rst_n;

  // beats numbered in the order of burst starts, and in R order
  reg [11:0] started;
  reg [11:0] popped;

  always @(posedge clk) begin
    if (!rst_n) begin
      started <= 12'd0;
      popped  <= 12'd0;
    end else begin
      if (start) started <= started + {4'd0, slot_len[start_slot]} + 12'd1;
      if (r_pop) popped <= popped + 12'd1;
    end
  end

  // one burst, chosen freely at its start, is followed until its last beat leaves
  localparam [1:0] AT_FETCH = 2'd0;
  localparam [1:0] AT_NEXT = 2'd1;
  localparam [1:0] AT_ENGINE = 2'd2;
  localparam [1:0] AT_SENT = 2'd3;
  reg watched;
  reg [1:0] phase;
  reg [SLOT_W-1:0] w_slot;
  reg [11:0] first;
  reg [ID_W-1:0] w_id;
  reg [5:0] w_addr;
  reg [2:0] w_size;
  reg [7:0] w_len;
  reg [1:0] w_burst;
  reg [5:0] w_mask;
  reg w_decode_err;
  reg w_memory_err;
  reg [DB_W-1:0] w_line;
  reg [8:0] w_issued;
  reg [8:0] w_popped;
  wire w_err = w_decode_err || w_memory_err;
  wire watch_r = watched && r_pop && popped - first == {3'd0, w_popped};

  always @(posedge clk) begin
    if (!rst_n) begin
      watched <= 1'b0;
    end else if (!watched) begin
      if (start && watch_sel) begin
        watched <= 1'b1;
        phase <= AT_FETCH;
        w_slot <= start_slot;
        first <= started;
        w_id <= slot_id[start_slot];
        w_addr <= slot_addr[start_slot];
        w_size <= slot_size[start_slot];
        w_len <= slot_len[start_slot];
        w_burst <= slot_burst[start_slot];
        w_mask <= slot_mask[start_slot];
        w_decode_err <= slot_decode_err[start_slot];
        w_memory_err <= slot_memory_err[start_slot];
        w_line <= slot_line[start_slot];
        w_issued <= 9'd0;
        w_popped <= 9'd0;
      end
    end else begin
      case (phase)
        AT_FETCH: phase <= engine_load ? AT_ENGINE : AT_NEXT;
        AT_NEXT:  if (engine_load) phase <= AT_ENGINE;
        AT_ENGINE: begin
          if (beat) w_issued <= w_issued + 9'd1;
          if (beat && beat_last) phase <= AT_SENT;
        end
        default:  ;
      endcase
      if (watch_r) begin
        w_popped <= w_popped + 9'd1;
        w_addr   <= step(w_addr, w_size, w_len, w_burst);
        if (w_popped == {1'b0, w_len}) watched <= 1'b0;
      end
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      r_beat_id : assert (!watch_r || s_axi_rid == w_id);
      r_last_on_last_beat : assert (!watch_r || s_axi_rlast == (w_popped == {1'b0, w_len}));
      r_resp_of_burst :
      assert (!watch_r || (s_axi_rresp == (w_err ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY) &&
                           (!w_err || s_axi_rdata == {DATA_W{1'b0}})));
      r_half_line_in_address_order :
      assert (!(watch_r && !w_err && w_line == watch_line && w_addr[5] == watch_half) ||
              s_axi_rdata == watch_data);
    end
  end

  // addresses of the next beats of the followed burst
  wire [5:0] addr_1 = step(w_addr, w_size, w_len, w_burst);
  wire [5:0] addr_2 = step(addr_1, w_size, w_len, w_burst);
  wire [5:0] addr_3 = step(addr_2, w_size, w_len, w_burst);
  wire [5:0] addr_4 = step(addr_3, w_size, w_len, w_burst);

  function automatic [5:0] addr_at;
    input [2:0] index;
    input [5:0] a0;
    input [5:0] a1;
    input [5:0] a2;
    input [5:0] a3;
    input [5:0] a4;
    begin
      case (index)
        3'd0: addr_at = a0;
        3'd1: addr_at = a1;
        3'd2: addr_at = a2;
        3'd3: addr_at = a3;
        default: addr_at = a4;
      endcase
    end
  endfunction

  // entries of the r fifo, head first
  wire r_head = u_rd.u_r.head_valid_reg;
  wire [1:0] r_count = u_rd.u_r.count_reg;
  wire [1:0] r_body_count = u_rd.u_r.body_count_reg;
  wire r_rd_ptr = u_rd.u_r.body_rd_reg;
  wire r_wr_ptr = u_rd.u_r.body_wr_reg;
  wire [R_W-1:0] r_entry[0:2];
  assign r_entry[0] = u_rd.u_r.head_data_reg;
  assign r_entry[1] = u_rd.u_r.body_mem[r_rd_ptr];
  assign r_entry[2] = u_rd.u_r.body_mem[!r_rd_ptr];

  // beats of the pipeline, r fifo first, then the returning read, then the read stage
  wire [11:0] ahead = first + {3'd0, w_popped} - popped;
  wire [BURST_ROW_W-1:0] w_row = {w_addr, w_size, w_len, w_mask};
  wire [8:0] engine_beats = engine_active ? {1'b0, engine_left} + 9'd1 : 9'd0;
  wire [7:0] fetch_len = u_rd.u_burst.rd_data_reg[BURST_ROW_W-10-:8];
  wire [7:0] next_len = u_rd.next_row_reg[BURST_ROW_W-10-:8];
  wire [8:0] feed_beats = fetch ? {1'b0, fetch_len} + 9'd1 : next_valid ? {1'b0, next_len} + 9'd1 : 9'd0;
  wire [2:0] return_pos = {1'b0, r_count};
  wire [2:0] stage_pos = {1'b0, r_count} + {2'd0, return_valid};
  integer p;
  integer s;
  reg [11:0] relative;
  reg [5:0] relative_addr;
  reg [8:0] relative_number;

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      // fifo and pipeline bookkeeping
      assert (r_count == {1'b0, r_head} + r_body_count);
      assert (r_body_count <= 2'd2 && (r_head || r_body_count == 2'd0));
      assert (r_wr_ptr == (r_rd_ptr ^ r_body_count[0]));
      assert ({1'b0, owed} == {1'b0, r_count} + {2'd0, stage_valid} + {2'd0, return_valid});
      assert (owed <= 2'd3);
      if (live)
        assert (u_rd.u_r.in_ready_reg == (r_count != 2'd3));
        else assert (owed == 2'd0 && !return_valid && !stage_valid);
      assert (!(fetch && next_valid));
      assert (u_rd.io_read_valid_reg == (stage_valid && !stage_err));
      assert (rd_valid_reg == (return_valid && !return_err));
      if (rd_valid_reg) assert (rd_line_reg == u_rd.return_line_reg);
      if (start) assert (busy[start_slot]);
      assert (started - popped == {10'd0, owed} + {3'd0, engine_beats} + {3'd0, feed_beats});

      // slots against what they were given
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (busy[s]) begin
          assert (u_rd.id_reg[s] == slot_id[s] && decode_err[s] == slot_decode_err[s]);
          assert (u_rd.u_burst.mem[s] == {slot_addr[s], slot_size[s], slot_len[s], slot_mask[s]});
          if (!slot_decode_err[s]) begin
            assert (slot_burst[s] == BURST_WRAP || slot_burst[s] == 2'b01);
            assert (slot_size[s] <= 3'd5);
            assert ({1'b0, slot_mask[s]} == ((slot_burst[s] == BURST_WRAP) ?
                                   (((7'd1 + {1'b0, slot_len[s][5:0]}) << slot_size[s]) - 7'd1) : 7'h3f));
          end
          if (decode_err[s]) assert (!rdy[s] && !u_rd.memory_err_reg[s]);
          if (rdy[s])
            assert (u_rd.line_reg[s] == slot_line[s] && u_rd.memory_err_reg[s] == slot_memory_err[s]);
            else assert (!u_rd.memory_err_reg[s] && !slot_memory_err[s]);
        end
      end

      // the followed burst
      if (watched) begin
        assert (w_popped <= {1'b0, w_len} && w_issued <= {1'b0, w_len} + 9'd1);
        assert (w_popped <= w_issued);
        if (!w_decode_err) begin
          assert (w_burst == BURST_WRAP || w_burst == 2'b01);
          assert (w_size <= 3'd5);
          assert ({1'b0, w_mask} == ((w_burst == BURST_WRAP) ?
                           (((7'd1 + {1'b0, w_len[5:0]}) << w_size) - 7'd1) : 7'h3f));
        end
        if (w_decode_err) assert (!w_memory_err);
        case (phase)
          AT_FETCH: begin
            assert (fetch && w_issued == 9'd0 && w_popped == 9'd0);
            assert (u_rd.u_burst.rd_data_reg == w_row);
            assert (u_rd.fetch_id_reg == w_id);
            if (!w_decode_err) assert (u_rd.fetch_line_reg == w_line);
            assert (u_rd.fetch_decode_err_reg == w_decode_err && u_rd.fetch_memory_err_reg == w_memory_err);
            assert (ahead == {10'd0, owed} + {3'd0, engine_beats});
          end
          AT_NEXT: begin
            assert (next_valid && w_issued == 9'd0 && w_popped == 9'd0);
            assert (u_rd.next_row_reg == w_row);
            assert (u_rd.next_context_reg[CONTEXT_W-1-:ID_W] == w_id && u_rd.next_context_reg[1:0] == {w_decode_err, w_memory_err});
            if (!w_decode_err) assert (u_rd.next_context_reg[DB_W+1:2] == w_line);
            assert (ahead == {10'd0, owed} + {3'd0, engine_beats});
          end
          AT_ENGINE: begin
            assert (engine_active && engine_left == w_len - w_issued[7:0] && w_issued <= {1'b0, w_len});
            assert (u_rd.engine_id_reg == w_id);
            if (!w_decode_err) assert (u_rd.engine_line_reg == w_line);
            assert (u_rd.engine_decode_err_reg == w_decode_err && u_rd.engine_memory_err_reg == w_memory_err);
            assert (u_rd.engine_size_reg == w_size && u_rd.engine_mask_reg == w_mask);
            if (!w_err)
              assert (u_rd.engine_addr_reg == addr_at(
                  w_issued - w_popped, w_addr, addr_1, addr_2, addr_3, addr_4
              ));
            assert (ahead <= {10'd0, owed});
            assert (first + {3'd0, w_issued} - popped == {10'd0, owed});
          end
          default: begin
            assert (w_issued == {1'b0, w_len} + 9'd1);
            assert (ahead <= {10'd0, owed});
            assert (ahead + {3'd0, w_issued - w_popped} <= {10'd0, owed});
          end
        endcase

        // followed beats still in the pipeline
        for (p = 0; p < 3; p = p + 1) begin
          relative = p - ahead;
          relative_addr = addr_at(relative[2:0], w_addr, addr_1, addr_2, addr_3, addr_4);
          relative_number = w_popped + relative[8:0];
          if (p < owed && ahead <= p && relative_number <= {1'b0, w_len}) begin
            if (p < r_count) begin
              assert (r_entry[p][R_W-1-:ID_W] == w_id);
              assert (r_entry[p][0] == (relative_number == {1'b0, w_len}));
              assert (r_entry[p][2:1] == (w_err ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY));
              if (w_err) assert (r_entry[p][DATA_W+2:3] == {DATA_W{1'b0}});
              if (!w_err && w_line == watch_line && relative_addr[5] == watch_half)
                assert (r_entry[p][DATA_W+2:3] == watch_data);
            end else if (return_valid && p == return_pos) begin
              assert (u_rd.return_id_reg == w_id && return_err == w_err);
              assert (u_rd.return_last_reg == (relative_number == {1'b0, w_len}));
              if (!w_err) assert (rd_line_reg == w_line && rd_half_reg == relative_addr[5]);
            end else if (stage_valid && p == stage_pos) begin
              assert (u_rd.stage_id_reg == w_id && stage_err == w_err);
              assert (u_rd.stage_last_reg == (relative_number == {1'b0, w_len}));
              if (!w_err)
                assert (u_rd.io_read_line_reg == w_line && u_rd.io_read_beat_reg == relative_addr[5]);
            end
          end
        end
      end
    end
  end

endmodule
