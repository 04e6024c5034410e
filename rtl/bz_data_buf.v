`include "bz_defs.vh"

module bz_data_buf #(
    parameter IO_LINES = 0,
    parameter EVENT_DATA_W = 128
) (
    input wire clk,
    input wire rst_n,

    input  wire                 take_db_line_valid,
    output wire                 take_db_line_ready,
    input  wire [`BZ_HID_W-1:0] take_db_line_hid,
    input  wire                 take_db_line_fixed,
    input  wire [ `BZ_DB_W-1:0] take_db_line_fixed_line,
    output wire [ `BZ_DB_W-1:0] take_db_line_line,
    input  wire                 recall_db_line_valid,
    output wire                 recall_db_line_ready,
    input  wire [`BZ_HID_W-1:0] recall_db_line_hid,
    output wire [ `BZ_DB_W-1:0] recall_db_line_line,

    input  wire                 dat_valid,
    output wire                 dat_ready,
    input  wire [`BZ_DAT_W-1:0] dat_flit,

    output wire                    dat_evt_valid,
    output wire [   `BZ_HID_W-1:0] dat_evt_hid,
    output wire [ `BZ_DATOP_W-1:0] dat_evt_op,
    output wire [ `BZ_AGENT_W-1:0] dat_evt_node,
    output wire                    dat_evt_last,
    output wire [EVENT_DATA_W-1:0] dat_evt_data0,
    output wire                    dat_err,
    output wire [ `BZ_AGENT_W-1:0] dat_err_node,
    output wire [  `BZ_MHID_W-1:0] dat_err_hid,

    input  wire                 send_data_valid,
    output wire                 send_data_ready,
    input  wire [ `BZ_DB_W-1:0] send_data_line,
    // only the header fields of send_data_header are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BZ_DAT_W-1:0] send_data_header,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                release_valid,
    input wire [`BZ_DB_W-1:0] release_line,
    input wire                recall_release_valid,
    input wire [`BZ_DB_W-1:0] recall_release_line,

    output wire                 m_dat_valid,
    input  wire                 m_dat_ready,
    output wire [`BZ_DAT_W-1:0] m_dat_flit,

    input  wire                  buffer_write_valid,
    output wire                  buffer_write_ready,
    input  wire [  `BZ_DB_W-1:0] buffer_write_line,
    input  wire                  buffer_write_beat,
    input  wire [`BZ_DATA_W-1:0] buffer_write_data,
    input  wire                  buffer_write_err,
    input  wire                  buffer_read_valid,
    output wire                  buffer_read_ready,
    input  wire [  `BZ_DB_W-1:0] buffer_read_line,
    input  wire                  buffer_read_beat,
    input  wire                  buffer_read_release,
    output wire                  buffer_read_rvalid,
    output wire [`BZ_DATA_W-1:0] buffer_read_data,
    output wire [`BZ_STRB_W-1:0] buffer_read_strb,

    input  wire                  io_write_valid,
    output wire                  io_write_ready,
    input  wire [  `BZ_DB_W-1:0] io_write_line,
    input  wire                  io_write_beat,
    input  wire [`BZ_DATA_W-1:0] io_write_data,
    input  wire [`BZ_STRB_W-1:0] io_write_strb,
    input  wire                  io_clear_valid,
    input  wire [  `BZ_DB_W-1:0] io_clear_line,
    input  wire                  io_read_valid,
    output wire                  io_read_ready,
    input  wire [  `BZ_DB_W-1:0] io_read_line,
    input  wire                  io_read_beat,
    output wire                  io_read_rvalid,
    output wire [`BZ_DATA_W-1:0] io_read_data,
    input  wire                  io_release_valid,
    input  wire [  `BZ_DB_W-1:0] io_release_line,

    input  wire                  atomic_read_valid,
    output wire                  atomic_read_ready,
    input  wire [  `BZ_DB_W-1:0] atomic_read_line,
    input  wire                  atomic_read_beat,
    output wire                  atomic_read_rvalid,
    output wire [`BZ_DATA_W-1:0] atomic_read_data,
    input  wire                  atomic_write_valid,
    output wire                  atomic_write_ready,
    input  wire [  `BZ_DB_W-1:0] atomic_write_line,
    input  wire                  atomic_write_beat,
    input  wire [`BZ_DATA_W-1:0] atomic_write_data,
    input  wire [`BZ_STRB_W-1:0] atomic_write_strb,

    output wire [`BZ_DB_W:0] free_lines
);

  localparam LINES = `BZ_DB_N;
  localparam POOL = LINES - IO_LINES;
  localparam MASK_LINES = (IO_LINES > 0) ? IO_LINES : 1;
  localparam BEATS = 2;
  localparam HALVES = BEATS * LINES;
  localparam ADDR_W = `BZ_DB_W + 1;
  localparam STRB = `BZ_STRB_W;
  localparam HEADER_W = `BZ_DAT_W - `BZ_DATA_W;
  localparam SEND_DATA_JOB_W = `BZ_DB_W + HEADER_W;
  localparam SEND_DATA_JOB_DEPTH = 2;
  localparam OUT_DEPTH = 3;
  localparam OUT_COUNT_W = 2;
  localparam [OUT_COUNT_W:0] OUT_DEPTH_COUNT = OUT_DEPTH;
  localparam [`BZ_DB_W-1:0] POOL_END = POOL[`BZ_DB_W-1:0];

  // port requesters
  localparam PORTS = 4;
  localparam WR_DAT = 0;
  localparam WR_FILL = 1;
  localparam WR_IO = 2;
  localparam WR_ATOMIC = 3;
  localparam RD_OUT = 0;
  localparam RD_MEM = 1;
  localparam RD_IO = 2;
  localparam RD_ATOMIC = 3;

  function automatic is_io;
    input [`BZ_DB_W-1:0] line;
    begin
      is_io = (IO_LINES > 0) && (line >= POOL_END);
    end
  endfunction

  // a set-aside line's row in the byte masks
  function automatic [`BZ_DB_W:0] io_row;
    input [`BZ_DB_W-1:0] line;
    input beat;
    reg [`BZ_DB_W-1:0] index;
    begin
      index  = line - POOL_END;
      io_row = {index, beat};
    end
  endfunction

  // merge state: valid halves of pool lines, byte masks of set-aside lines
  reg  [               HALVES-1:0] err_reg;
  reg  [               HALVES-1:0] half_valid_reg;
  reg  [               HALVES-1:0] half_fill_reg;
  reg  [BEATS*MASK_LINES*STRB-1:0] io_mask_reg;

  // port grants, registered one cycle ahead
  wire [                PORTS-1:0] wr_request;
  wire [                PORTS-1:0] rd_request;
  wire [                PORTS-1:0] wr_grant;
  wire [                PORTS-1:0] rd_grant;
  wire [                PORTS-1:0] wr_fire;
  wire [                PORTS-1:0] rd_fire;
  wire [                PORTS-1:0] wr_grant_next;

  bz_db_grant u_wr_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (wr_request),
      .grant     (wr_grant),
      .fire      (wr_fire),
      .grant_next(wr_grant_next)
  );

  // next read grant unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_db_grant u_rd_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (rd_request),
      .grant     (rd_grant),
      .fire      (rd_fire),
      .grant_next()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Inbound flits wait one cycle in a register, which keeps the mesh inputs
  // off the register-file pins. The ready is loaded from the next write
  // grant, and a stream still moves one flit per cycle.
  reg                  dat_valid_reg;
  reg                  dat_ready_reg;
  // txn, state and err carry nothing on inbound data
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`BZ_DAT_W-1:0] dat_flit_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 dat_load = dat_valid && dat_ready_reg;
  wire                 dat_valid_next = dat_load || (dat_valid_reg && !wr_fire[WR_DAT]);

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_valid_reg <= 1'b0;
      dat_ready_reg <= 1'b0;
    end else begin
      dat_valid_reg <= dat_valid_next;
      dat_ready_reg <= !dat_valid_next || wr_grant_next[WR_DAT];
    end
  end

  always @(posedge clk) begin
    if (dat_load) begin
      dat_flit_reg <= dat_flit;
    end
  end

  assign dat_ready = dat_ready_reg;
  assign buffer_write_ready = wr_grant[WR_FILL];
  assign io_write_ready = wr_grant[WR_IO];
  assign atomic_write_ready = wr_grant[WR_ATOMIC];
  assign buffer_read_ready = rd_grant[RD_MEM];
  assign io_read_ready = rd_grant[RD_IO];
  assign atomic_read_ready = rd_grant[RD_ATOMIC];

  // line state, owners and the free pool
  wire [`BZ_DATOP_W-1:0] dat_op = dat_flit_reg[`BZ_DAT_OP];
  wire [ `BZ_MHID_W-1:0] dat_flit_hid = dat_flit_reg[`BZ_DAT_HID];
  wire                   dat_beat = dat_flit_reg[`BZ_DAT_BEAT];
  wire [ `BZ_DATA_W-1:0] dat_data = dat_flit_reg[`BZ_DAT_DATA];
  wire [      LINES-1:0] dat_match;
  wire [   `BZ_DB_W-1:0] dat_line;
  wire [      LINES-1:0] take_vec;
  wire                   send_data_job_ready;
  wire [   `BZ_DB_W-1:0] send_data_job_line;

  bz_db_lines #(
      .IO_LINES(IO_LINES)
  ) u_lines (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .take_db_line_valid     (take_db_line_valid),
      .take_db_line_ready     (take_db_line_ready),
      .take_db_line_hid       (take_db_line_hid),
      .take_db_line_fixed     (take_db_line_fixed),
      .take_db_line_fixed_line(take_db_line_fixed_line),
      .take_db_line_line      (take_db_line_line),
      .recall_db_line_valid   (recall_db_line_valid),
      .recall_db_line_ready   (recall_db_line_ready),
      .recall_db_line_hid     (recall_db_line_hid),
      .recall_db_line_line    (recall_db_line_line),
      .release_valid          (release_valid),
      .release_line           (release_line),
      .recall_release_valid   (recall_release_valid),
      .recall_release_line    (recall_release_line),
      .buffer_read_free       (rd_fire[RD_MEM] && buffer_read_release),
      .buffer_read_line       (buffer_read_line),
      .io_release_valid       (io_release_valid),
      .io_release_line        (io_release_line),
      .io_clear_valid         (io_clear_valid),
      .io_clear_line          (io_clear_line),
      .send_data_push         (send_data_valid && send_data_ready),
      .send_data_line         (send_data_line),
      .send_data_job_pop      (send_data_job_ready),
      .send_data_job_line     (send_data_job_line),
      .dat_flit_hid           (dat_flit_hid),
      .dat_match              (dat_match),
      .dat_line               (dat_line),
      .take_vec               (take_vec),
      .free_lines             (free_lines)
  );

  // Operand flits of atomics only raise the event, the line keeps the
  // memory or snoop data the operation will read.
  wire dat_fire = wr_fire[WR_DAT];
  wire dat_known = |dat_match;
  wire dat_drop = dat_fire && !dat_known;
  wire dat_taken = dat_fire && dat_known;
  wire dat_write = dat_taken && (dat_op != `BZ_DAT_ATOMIC_DATA);

  // read-out jobs
  wire send_data_job_valid;
  wire [SEND_DATA_JOB_W-1:0] send_data_job_data;

  // fill level unused
  /* verilator lint_off PINCONNECTEMPTY */
  bz_fifo #(
      .WIDTH(SEND_DATA_JOB_W),
      .DEPTH(SEND_DATA_JOB_DEPTH)
  ) u_send_data_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_data_valid),
      .in_ready (send_data_ready),
      .in_data  ({send_data_line, send_data_header[HEADER_W-1:0]}),
      .out_valid(send_data_job_valid),
      .out_ready(send_data_job_ready),
      .out_data (send_data_job_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_data_job_line = send_data_job_data[SEND_DATA_JOB_W-1-:`BZ_DB_W];
  wire [HEADER_W-1:0] send_data_job_header = send_data_job_data[HEADER_W-1:0];
  reg send_data_job_beat_reg;
  reg out_pending_reg;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_space = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, out_pending_reg}) < OUT_DEPTH_COUNT;

  assign wr_request[WR_DAT]    = dat_valid_reg;
  assign wr_request[WR_FILL]   = buffer_write_valid;
  assign wr_request[WR_IO]     = io_write_valid;
  assign wr_request[WR_ATOMIC] = atomic_write_valid;
  assign rd_request[RD_OUT]    = send_data_job_valid && out_space;
  assign rd_request[RD_MEM]    = buffer_read_valid;
  assign rd_request[RD_IO]     = io_read_valid;
  assign rd_request[RD_ATOMIC] = atomic_read_valid;

  assign send_data_job_ready   = rd_fire[RD_OUT] && send_data_job_beat_reg;

  // write port: byte enables keep what is already newer in the line
  reg [`BZ_DB_W-1:0] wr_line;
  reg wr_beat;
  reg [`BZ_DATA_W-1:0] wr_data;
  reg [STRB-1:0] wr_strb;
  reg [STRB-1:0] wr_keep;
  reg wr_en;
  wire [STRB-1:0] wr_be = wr_strb & ~wr_keep;
  wire [ADDR_W-1:0] wr_half = {wr_line, wr_beat};
  wire wr_io = is_io(wr_line);
  wire [`BZ_DB_W:0] wr_io_row = io_row(wr_line, wr_beat);
  wire wr_io_clear = io_clear_valid && (io_clear_line == wr_line);
  wire    [      STRB-1:0] wr_io_mask = (wr_io && !wr_io_clear) ?
      io_mask_reg[wr_io_row*STRB+:STRB] : {STRB{1'b0}};
  wire wr_half_valid = half_valid_reg[wr_half];
  wire wr_half_fill = half_fill_reg[wr_half];

  // Dirty data replaces bytes that came from memory, and memory data fills
  // only bytes that nothing wrote before. I/O bytes survive both.
  always @* begin
    wr_line = dat_line;
    wr_beat = dat_beat;
    wr_data = dat_data;
    wr_strb = {STRB{1'b1}};
    wr_en   = dat_write;
    case (1'b1)
      wr_fire[WR_FILL]: begin
        wr_line = buffer_write_line;
        wr_beat = buffer_write_beat;
        wr_data = buffer_write_data;
        wr_en   = 1'b1;
      end
      wr_fire[WR_IO]: begin
        wr_line = io_write_line;
        wr_beat = io_write_beat;
        wr_data = io_write_data;
        wr_strb = io_write_strb;
        wr_en   = 1'b1;
      end
      wr_fire[WR_ATOMIC]: begin
        wr_line = atomic_write_line;
        wr_beat = atomic_write_beat;
        wr_data = atomic_write_data;
        wr_strb = atomic_write_strb;
        wr_en   = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always @* begin
    if (wr_fire[WR_IO] || wr_fire[WR_ATOMIC]) begin
      wr_keep = {STRB{1'b0}};
    end else if (wr_io) begin
      wr_keep = wr_io_mask;
    end else if (wr_fire[WR_FILL]) begin
      wr_keep = {STRB{wr_half_valid}};
    end else begin
      wr_keep = {STRB{wr_half_valid && !wr_half_fill}};
    end
  end

  // read port
  reg [ADDR_W-1:0] rd_addr;

  always @* begin
    case (1'b1)
      rd_fire[RD_MEM]:    rd_addr = {buffer_read_line, buffer_read_beat};
      rd_fire[RD_IO]:     rd_addr = {io_read_line, io_read_beat};
      rd_fire[RD_ATOMIC]: rd_addr = {atomic_read_line, atomic_read_beat};
      default:            rd_addr = {send_data_job_line, send_data_job_beat_reg};
    endcase
  end

  wire [`BZ_DATA_W-1:0] ram_rd_data;

  bz_ram_1r1w_be #(
      .WIDTH (`BZ_DATA_W),
      .DEPTH (HALVES),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_half),
      .wr_data(wr_data),
      .wr_be  (wr_be),
      .rd_en  (rd_fire != {PORTS{1'b0}}),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  // read results, one cycle after the read
  reg                 buffer_read_rvalid_reg;
  reg                 io_read_rvalid_reg;
  reg                 atomic_read_rvalid_reg;
  reg  [    STRB-1:0] buffer_read_strb_reg;
  reg  [HEADER_W-1:0] out_header_reg;
  reg  [HEADER_W-1:0] out_header;
  wire                buffer_read_io = is_io(buffer_read_line);
  wire [  `BZ_DB_W:0] buffer_read_io_row = io_row(buffer_read_line, buffer_read_beat);

  wire [  ADDR_W-1:0] out_half = {send_data_job_line, send_data_job_beat_reg};

  always @* begin
    out_header               = send_data_job_header;
    out_header[`BZ_DAT_BEAT] = send_data_job_beat_reg;
    out_header[`BZ_DAT_LAST] = send_data_job_beat_reg;
    out_header[`BZ_DAT_ERR]  = send_data_job_header[`BZ_DAT_ERR] || err_reg[out_half];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_read_rvalid_reg <= 1'b0;
      io_read_rvalid_reg     <= 1'b0;
      atomic_read_rvalid_reg <= 1'b0;
      out_pending_reg        <= 1'b0;
      send_data_job_beat_reg <= 1'b0;
    end else begin
      buffer_read_rvalid_reg <= rd_fire[RD_MEM];
      io_read_rvalid_reg <= rd_fire[RD_IO];
      atomic_read_rvalid_reg <= rd_fire[RD_ATOMIC];
      out_pending_reg <= rd_fire[RD_OUT];
      if (rd_fire[RD_OUT]) begin
        send_data_job_beat_reg <= !send_data_job_beat_reg;
      end
    end
  end

  // strobes of a set-aside line are its byte mask
  always @(posedge clk) begin
    if (rd_fire[RD_MEM]) begin
      buffer_read_strb_reg <= buffer_read_io ? io_mask_reg[buffer_read_io_row*STRB+:STRB] :
          {STRB{half_valid_reg[{buffer_read_line, buffer_read_beat}]}};
    end
    if (rd_fire[RD_OUT]) begin
      out_header_reg <= out_header;
    end
  end

  assign buffer_read_rvalid  = buffer_read_rvalid_reg;
  assign buffer_read_data    = ram_rd_data;
  assign buffer_read_strb    = buffer_read_strb_reg;
  assign io_read_rvalid = io_read_rvalid_reg;
  assign io_read_data   = ram_rd_data;
  assign atomic_read_rvalid = atomic_read_rvalid_reg;
  assign atomic_read_data   = ram_rd_data;

  // read-outs to the mesh, space is reserved before each read
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_ram_fifo #(
      .WIDTH(`BZ_DAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_pending_reg),
      .in_ready (out_in_ready),
      .in_data  ({ram_rd_data, out_header_reg}),
      .out_valid(m_dat_valid),
      .out_ready(m_dat_ready),
      .out_data (m_dat_flit),
      .count    (out_count)
  );

  // events
  reg                    evt_valid_reg;
  reg [   `BZ_HID_W-1:0] evt_hid_reg;
  reg [ `BZ_DATOP_W-1:0] evt_op_reg;
  reg [ `BZ_AGENT_W-1:0] evt_node_reg;
  reg                    evt_last_reg;
  reg [EVENT_DATA_W-1:0] evt_data0_reg;
  reg                    err_pulse_reg;
  reg [ `BZ_AGENT_W-1:0] err_node_reg;
  reg [  `BZ_MHID_W-1:0] err_hid_reg;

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
      evt_hid_reg   <= dat_flit_hid[`BZ_HID_W-1:0];
      evt_op_reg    <= dat_op;
      evt_node_reg  <= dat_flit_reg[`BZ_DAT_NODE];
      evt_last_reg  <= dat_flit_reg[`BZ_DAT_LAST];
      evt_data0_reg <= dat_data[EVENT_DATA_W-1:0];
    end
    if (dat_drop) begin
      err_node_reg <= dat_flit_reg[`BZ_DAT_NODE];
      err_hid_reg  <= dat_flit_hid;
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

  // valid halves and fill errors, both kept per half, start clear when a pool line is handed out
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= {HALVES{1'b0}};
      half_fill_reg  <= {HALVES{1'b0}};
      err_reg        <= {HALVES{1'b0}};
    end else begin
      for (t = 0; t < LINES; t = t + 1) begin
        if (take_vec[t]) begin
          half_valid_reg[BEATS*t+:BEATS] <= {BEATS{1'b0}};
          half_fill_reg[BEATS*t+:BEATS]  <= {BEATS{1'b0}};
          err_reg[BEATS*t+:BEATS]        <= {BEATS{1'b0}};
        end
      end
      if (io_clear_valid) begin
        err_reg[BEATS*io_clear_line+:BEATS] <= {BEATS{1'b0}};
      end
      if (wr_en && !wr_io) begin
        half_valid_reg[wr_half] <= 1'b1;
        if (wr_fire[WR_FILL]) begin
          half_fill_reg[wr_half] <= !wr_half_valid || wr_half_fill;
        end else if (wr_fire[WR_DAT]) begin
          half_fill_reg[wr_half] <= 1'b0;
        end
      end
      if (wr_fire[WR_FILL] && buffer_write_err) begin
        err_reg[{buffer_write_line, buffer_write_beat}] <= 1'b1;
      end
    end
  end

  // byte masks of the set-aside lines
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      io_mask_reg <= {(BEATS * MASK_LINES * STRB) {1'b0}};
    end else begin
      for (i = 0; i < IO_LINES; i = i + 1) begin
        if (io_clear_valid && (io_clear_line == POOL_END + i[`BZ_DB_W-1:0])) begin
          io_mask_reg[BEATS*i*STRB+:BEATS*STRB] <= {(BEATS * STRB) {1'b0}};
        end
      end
      if (wr_en && wr_io) begin
        io_mask_reg[wr_io_row*STRB+:STRB] <= wr_io_mask | wr_be;
      end
    end
  end

endmodule
