`include "bz_defs.vh"

module bz_data_buf #(
    parameter IO_LINES = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                 tdb_valid,
    output wire                 tdb_ready,
    input  wire [`BZ_HID_W-1:0] tdb_hid,
    output wire [ `BZ_DB_W-1:0] tdb_line,
    input  wire                 rdb_valid,
    output wire                 rdb_ready,
    input  wire [`BZ_HID_W-1:0] rdb_hid,
    output wire [ `BZ_DB_W-1:0] rdb_line,

    input  wire                 dat_valid,
    output wire                 dat_ready,
    // txn, state and err carry nothing on inbound data
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BZ_DAT_W-1:0] dat_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                   dat_evt_valid,
    output wire [  `BZ_HID_W-1:0] dat_evt_hid,
    output wire [`BZ_DATOP_W-1:0] dat_evt_op,
    output wire [`BZ_AGENT_W-1:0] dat_evt_node,
    output wire                   dat_evt_last,
    output wire [          127:0] dat_evt_data0,
    output wire                   dat_err,
    output wire [`BZ_AGENT_W-1:0] dat_err_node,
    output wire [ `BZ_MHID_W-1:0] dat_err_hid,

    input  wire                 tro_valid,
    output wire                 tro_ready,
    input  wire [ `BZ_DB_W-1:0] tro_line,
    // only the header fields of tro_hdr are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BZ_DAT_W-1:0] tro_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                rel_valid,
    input wire [`BZ_DB_W-1:0] rel_line,
    input wire                rrel_valid,
    input wire [`BZ_DB_W-1:0] rrel_line,

    output wire                 m_dat_valid,
    input  wire                 m_dat_ready,
    output wire [`BZ_DAT_W-1:0] m_dat_flit,

    input  wire                  bw_valid,
    output wire                  bw_ready,
    input  wire [  `BZ_DB_W-1:0] bw_line,
    input  wire                  bw_beat,
    input  wire [`BZ_DATA_W-1:0] bw_data,
    input  wire                  bw_err,
    input  wire                  br_valid,
    output wire                  br_ready,
    input  wire [  `BZ_DB_W-1:0] br_line,
    input  wire                  br_beat,
    input  wire                  br_release,
    output wire                  br_rvalid,
    output wire [`BZ_DATA_W-1:0] br_data,
    output wire [`BZ_STRB_W-1:0] br_strb,

    output wire [`BZ_DB_W:0] free_lines
);

  localparam LINES = `BZ_DB_N;
  localparam POOL = LINES - IO_LINES;
  localparam ADDR_W = `BZ_DB_W + 1;
  localparam MASK_W = 2 * `BZ_STRB_W;
  localparam HDR_W = `BZ_DAT_W - `BZ_DATA_W;
  localparam COUNT_W = `BZ_DB_W + 1;
  localparam [COUNT_W-1:0] RECALL_KEEP = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam TJ_W = `BZ_DB_W + HDR_W;
  localparam OUT_DEPTH = 3;
  localparam OUT_COUNT_W = 2;
  localparam [OUT_COUNT_W:0] OUT_DEPTH_CNT = OUT_DEPTH;

  // port requesters, in rotating priority order
  localparam REQ_N = 4;
  localparam REQ_DAT = 0;
  localparam REQ_FILL = 1;
  localparam REQ_WRITE_OUT = 2;
  localparam REQ_READ_OUT = 3;

  // read result destinations
  localparam [1:0] RD_NONE = 2'd0;
  localparam [1:0] RD_MEM = 2'd1;
  localparam [1:0] RD_MESH = 2'd2;
  localparam [1:0] RD_MERGE = 2'd3;

  // line state
  reg     [       LINES-1:0] free_reg;
  reg     [   `BZ_HID_W-1:0] owner_reg      [0:LINES-1];
  reg     [LINES*MASK_W-1:0] mask_reg;
  reg     [       LINES-1:0] err_reg;
  reg     [     COUNT_W-1:0] free_count_reg;
  integer                    l;
  integer                    m;
  integer                    c;
  integer                    t;
  integer                    r;
  integer                    q;
  reg     [       LINES-1:0] closing_reg;
  reg     [       LINES-1:0] readout_busy;
  reg     [             1:0] readout_cnt_reg[0:LINES-1];

  // reservation: recall takes the lowest free line, trackers the highest
  reg     [    `BZ_DB_W-1:0] low_free;
  reg     [    `BZ_DB_W-1:0] high_free;

  always @* begin
    low_free  = {`BZ_DB_W{1'b0}};
    high_free = {`BZ_DB_W{1'b0}};
    for (l = LINES - 1; l >= 0; l = l - 1) begin
      if (free_reg[l]) begin
        low_free = l[`BZ_DB_W-1:0];
      end
    end
    for (l = 0; l < LINES; l = l + 1) begin
      if (free_reg[l]) begin
        high_free = l[`BZ_DB_W-1:0];
      end
    end
  end

  wire rdb_take = rdb_valid && rdb_ready;
  wire tdb_take = tdb_valid && tdb_ready;

  assign rdb_ready = (free_count_reg != {COUNT_W{1'b0}});
  assign rdb_line = low_free;
  assign tdb_ready = rdb_take ? (free_count_reg > RECALL_KEEP + COUNT_ONE) : (free_count_reg > RECALL_KEEP);
  assign tdb_line = high_free;
  assign free_lines = free_count_reg;

  // inbound data lookup by home id
  wire [`BZ_DATOP_W-1:0] dat_op = dat_flit[`BZ_DAT_OP];
  wire [ `BZ_MHID_W-1:0] dat_mhid = dat_flit[`BZ_DAT_HID];
  wire                   dat_beat = dat_flit[`BZ_DAT_BEAT];
  wire [ `BZ_DATA_W-1:0] dat_data = dat_flit[`BZ_DAT_DATA];
  reg  [      LINES-1:0] dat_match;
  reg  [   `BZ_DB_W-1:0] dat_line;

  always @* begin
    dat_line = {`BZ_DB_W{1'b0}};
    for (m = 0; m < LINES; m = m + 1) begin
      dat_match[m] = !free_reg[m] && !closing_reg[m] &&
          (dat_mhid == {{(`BZ_MHID_W - `BZ_HID_W) {1'b0}}, owner_reg[m]});
      if (dat_match[m]) begin
        dat_line = m[`BZ_DB_W-1:0];
      end
    end
  end

  // Operand flits of atomics only raise the event, the line keeps the
  // memory or snoop data the operation will read.
  wire                  dat_known = |dat_match;
  wire                  dat_drop = dat_valid && !dat_known;
  wire                  dat_event_only = dat_valid && dat_known && (dat_op == `BZ_DAT_ATOMIC_DATA);

  // fills keep bytes already written, they are the newest
  wire [`BZ_STRB_W-1:0] bw_keep = mask_reg[{bw_line, bw_beat}*`BZ_STRB_W+:`BZ_STRB_W];
  wire                  bw_skip = bw_valid && (&bw_keep);
  wire                  bw_merge = |bw_keep;

  // read-out jobs
  wire                  tj_valid;
  wire                  tj_ready;
  wire [      TJ_W-1:0] tj_data;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(TJ_W),
      .DEPTH(2)
  ) u_tj (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tro_valid),
      .in_ready (tro_ready),
      .in_data  ({tro_line, tro_hdr[HDR_W-1:0]}),
      .out_valid(tj_valid),
      .out_ready(tj_ready),
      .out_data (tj_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [`BZ_DB_W-1:0] tj_line = tj_data[TJ_W-1-:`BZ_DB_W];
  wire [HDR_W-1:0] tj_hdr = tj_data[HDR_W-1:0];
  reg tj_beat_reg;
  reg out_pending_reg;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_space = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, out_pending_reg}) < OUT_DEPTH_CNT;

  // port arbitration
  reg merge_reg;
  reg [REQ_N-1:0] grant;
  reg [1:0] turn_reg;
  wire [REQ_N-1:0] request;
  integer k;
  reg [1:0] slot;

  assign request[REQ_DAT]       = dat_valid && dat_known && !dat_event_only;
  assign request[REQ_FILL]      = bw_valid && !bw_skip;
  assign request[REQ_WRITE_OUT] = br_valid;
  assign request[REQ_READ_OUT]  = tj_valid && out_space;

  always @* begin
    grant = {REQ_N{1'b0}};
    slot  = turn_reg;
    for (k = 0; k < REQ_N; k = k + 1) begin
      if (!merge_reg && (grant == {REQ_N{1'b0}}) && request[slot]) begin
        grant[slot] = 1'b1;
      end
      slot = slot + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 2'd0;
    end else begin
      case (1'b1)
        grant[REQ_DAT]:       turn_reg <= REQ_FILL;
        grant[REQ_FILL]:      turn_reg <= REQ_WRITE_OUT;
        grant[REQ_WRITE_OUT]: turn_reg <= REQ_READ_OUT;
        grant[REQ_READ_OUT]:  turn_reg <= REQ_DAT;
        default:              turn_reg <= turn_reg;
      endcase
    end
  end

  assign dat_ready = dat_drop || dat_event_only || grant[REQ_DAT];
  assign bw_ready  = bw_skip || (grant[REQ_FILL] && !bw_merge) || merge_reg;
  assign br_ready  = grant[REQ_WRITE_OUT];
  assign tj_ready  = grant[REQ_READ_OUT] && tj_beat_reg;

  wire                     fill_merge = grant[REQ_FILL] && bw_merge;

  // data macro, one port
  reg     [    ADDR_W-1:0] ram_addr;
  reg                      ram_we;
  reg     [`BZ_DATA_W-1:0] ram_wr_data;
  wire    [`BZ_DATA_W-1:0] ram_rd_data;
  wire                     ram_en = merge_reg || (|grant);
  reg     [`BZ_DATA_W-1:0] merged;
  integer                  b;

  always @* begin
    for (b = 0; b < `BZ_STRB_W; b = b + 1) begin
      merged[b*8+:8] = bw_keep[b] ? ram_rd_data[b*8+:8] : bw_data[b*8+:8];
    end
  end

  always @* begin
    ram_addr    = {tj_line, tj_beat_reg};
    ram_we      = 1'b0;
    ram_wr_data = dat_data;
    case (1'b1)
      merge_reg: begin
        ram_addr    = {bw_line, bw_beat};
        ram_we      = 1'b1;
        ram_wr_data = merged;
      end
      grant[REQ_DAT]: begin
        ram_addr = {dat_line, dat_beat};
        ram_we   = 1'b1;
      end
      grant[REQ_FILL]: begin
        ram_addr    = {bw_line, bw_beat};
        ram_we      = !bw_merge;
        ram_wr_data = bw_data;
      end
      grant[REQ_WRITE_OUT]: begin
        ram_addr = {br_line, br_beat};
      end
      default: begin
      end
    endcase
  end

  bz_ram_1rw #(
      .WIDTH (`BZ_DATA_W),
      .DEPTH (2 * LINES),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wr_data),
      .rdata(ram_rd_data)
  );

  // The merge write follows its read in the next cycle. The fill is taken
  // only then, so its data and byte mask are still held at the port.
  always @(posedge clk) begin
    if (!rst_n) begin
      merge_reg <= 1'b0;
    end else begin
      merge_reg <= fill_merge;
    end
  end


  // read results
  reg [           1:0] rd_dest_reg;
  reg [`BZ_STRB_W-1:0] rd_strb_reg;
  reg [     HDR_W-1:0] rd_hdr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_dest_reg     <= RD_NONE;
      out_pending_reg <= 1'b0;
      tj_beat_reg     <= 1'b0;
    end else begin
      case (1'b1)
        grant[REQ_WRITE_OUT]: rd_dest_reg <= RD_MEM;
        grant[REQ_READ_OUT]:  rd_dest_reg <= RD_MESH;
        fill_merge:           rd_dest_reg <= RD_MERGE;
        default:              rd_dest_reg <= RD_NONE;
      endcase
      out_pending_reg <= grant[REQ_READ_OUT];
      if (grant[REQ_READ_OUT]) begin
        tj_beat_reg <= !tj_beat_reg;
      end
    end
  end

  reg [HDR_W-1:0] out_hdr;

  always @* begin
    out_hdr               = tj_hdr;
    out_hdr[`BZ_DAT_BEAT] = tj_beat_reg;
    out_hdr[`BZ_DAT_LAST] = tj_beat_reg;
    out_hdr[`BZ_DAT_ERR]  = tj_hdr[`BZ_DAT_ERR] || err_reg[tj_line];
  end

  always @(posedge clk) begin
    if (grant[REQ_WRITE_OUT]) begin
      rd_strb_reg <= mask_reg[{br_line, br_beat}*`BZ_STRB_W+:`BZ_STRB_W];
    end
    if (grant[REQ_READ_OUT]) begin
      rd_hdr_reg <= out_hdr;
    end
  end

  assign br_rvalid = (rd_dest_reg == RD_MEM);
  assign br_data   = ram_rd_data;
  assign br_strb   = rd_strb_reg;

  // read-outs to the mesh, space is reserved before each read
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_fifo #(
      .WIDTH(`BZ_DAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_dest_reg == RD_MESH),
      .in_ready (out_in_ready),
      .in_data  ({ram_rd_data, rd_hdr_reg}),
      .out_valid(m_dat_valid),
      .out_ready(m_dat_ready),
      .out_data (m_dat_flit),
      .count    (out_count)
  );

  // events
  reg                    evt_valid_reg;
  reg  [  `BZ_HID_W-1:0] evt_hid_reg;
  reg  [`BZ_DATOP_W-1:0] evt_op_reg;
  reg  [`BZ_AGENT_W-1:0] evt_node_reg;
  reg                    evt_last_reg;
  reg  [          127:0] evt_data0_reg;
  reg                    err_pulse_reg;
  reg  [`BZ_AGENT_W-1:0] err_node_reg;
  reg  [ `BZ_MHID_W-1:0] err_hid_reg;
  wire                   dat_taken = grant[REQ_DAT] || dat_event_only;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
      err_pulse_reg <= 1'b0;
    end else begin
      evt_valid_reg <= dat_taken;
      err_pulse_reg <= dat_drop;
    end
  end

  // Beats of a line arrive in either order, so dat_evt_last is the flit's
  // last field only. Consumers count beats to see a message complete.
  always @(posedge clk) begin
    if (dat_taken) begin
      evt_hid_reg   <= owner_reg[dat_line];
      evt_op_reg    <= dat_op;
      evt_node_reg  <= dat_flit[`BZ_DAT_NODE];
      evt_last_reg  <= dat_flit[`BZ_DAT_LAST];
      evt_data0_reg <= dat_data[127:0];
    end
    if (dat_drop) begin
      err_node_reg <= dat_flit[`BZ_DAT_NODE];
      err_hid_reg  <= dat_mhid;
    end
  end

  assign dat_evt_valid = evt_valid_reg;
  assign dat_evt_hid   = evt_hid_reg;
  assign dat_evt_op    = evt_op_reg;
  assign dat_evt_node  = evt_node_reg;
  assign dat_evt_last  = evt_last_reg;
  assign dat_evt_data0 = evt_data0_reg;
  assign dat_err       = err_pulse_reg;
  assign dat_err_node  = err_node_reg;
  assign dat_err_hid   = err_hid_reg;

  // line state updates
  reg [  LINES-1:0] take_vec;
  reg [  LINES-1:0] release_vec;
  reg [  LINES-1:0] free_next;
  reg [  LINES-1:0] release_due;
  reg [  LINES-1:0] closing_next;
  reg [COUNT_W-1:0] free_count_next;

  always @* begin
    take_vec    = {LINES{1'b0}};
    release_vec = {LINES{1'b0}};
    if (tdb_take) begin
      take_vec[high_free] = 1'b1;
    end
    if (rdb_take) begin
      take_vec[low_free] = 1'b1;
    end
    if (rel_valid) begin
      release_vec[rel_line] = 1'b1;
    end
    if (rrel_valid) begin
      release_vec[rrel_line] = 1'b1;
    end
    if (br_valid && br_ready && br_release) begin
      release_vec[br_line] = 1'b1;
    end
    release_due = (closing_reg | release_vec) & ~readout_busy;
    closing_next = (closing_reg | release_vec) & readout_busy;
    free_next = (free_reg & ~take_vec) | release_due;
    free_count_next = {COUNT_W{1'b0}};
    for (c = 0; c < POOL; c = c + 1) begin
      free_count_next = free_count_next + {{(COUNT_W - 1) {1'b0}}, free_next[c]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg       <= {{IO_LINES{1'b0}}, {POOL{1'b1}}};
      free_count_reg <= POOL[COUNT_W-1:0];
      closing_reg    <= {LINES{1'b0}};
    end else begin
      free_reg       <= free_next & {{IO_LINES{1'b0}}, {POOL{1'b1}}};
      free_count_reg <= free_count_next;
      closing_reg    <= closing_next;
    end
  end

  // A release waits for queued read-outs of its line, so a line that is
  // written to memory and read out to the mesh at once is never reused early.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < LINES; r = r + 1) begin
        readout_cnt_reg[r] <= 2'd0;
      end
    end else begin
      for (r = 0; r < LINES; r = r + 1) begin
        case ({
          tro_valid && tro_ready && (tro_line == r[`BZ_DB_W-1:0]),
          tj_ready && (tj_line == r[`BZ_DB_W-1:0])
        })
          2'b10:   readout_cnt_reg[r] <= readout_cnt_reg[r] + 2'd1;
          2'b01:   readout_cnt_reg[r] <= readout_cnt_reg[r] - 2'd1;
          default: readout_cnt_reg[r] <= readout_cnt_reg[r];
        endcase
      end
    end
  end

  always @* begin
    for (q = 0; q < LINES; q = q + 1) begin
      readout_busy[q] = (readout_cnt_reg[q] != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (tdb_take) begin
      owner_reg[high_free] <= tdb_hid;
    end
    if (rdb_take) begin
      owner_reg[low_free] <= rdb_hid;
    end
  end

  // byte masks and fill errors start clear when a line is handed out
  always @(posedge clk) begin
    for (t = 0; t < LINES; t = t + 1) begin
      if (take_vec[t]) begin
        mask_reg[t*MASK_W+:MASK_W] <= {MASK_W{1'b0}};
        err_reg[t]                 <= 1'b0;
      end
    end
    if (grant[REQ_DAT]) begin
      mask_reg[{dat_line, dat_beat}*`BZ_STRB_W+:`BZ_STRB_W] <= {`BZ_STRB_W{1'b1}};
    end
    if (bw_valid && bw_ready) begin
      mask_reg[{bw_line, bw_beat}*`BZ_STRB_W+:`BZ_STRB_W] <= {`BZ_STRB_W{1'b1}};
      if (bw_err) begin
        err_reg[bw_line] <= 1'b1;
      end
    end
  end

endmodule
