`include "bz_defs.vh"

module bz_io_port_rd_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ar_take,
    input logic [`BZ_IO_SLOT_W-1:0] ar_slot,
    input logic [   `BZ_IOID_W-1:0] s_axi_arid,
    input logic [              5:0] s_axi_araddr,
    input logic [              7:0] s_axi_arlen,
    input logic [              2:0] s_axi_arsize,
    input logic [              1:0] s_axi_arburst,
    input logic                     ar_err,
    input logic                     io_rdy_valid,
    input logic [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    input logic [     `BZ_DB_W-1:0] io_rdy_line,
    input logic                     io_rdy_err,
    input logic [ `BZ_IO_SLOTS-1:0] busy,
    input logic [ `BZ_IO_SLOTS-1:0] ready,
    input logic [ `BZ_IO_SLOTS-1:0] slot_error,
    input logic                     start,
    input logic [`BZ_IO_SLOT_W-1:0] start_slot,
    input logic                     io_read_valid,
    input logic                     io_read_ready,
    input logic [     `BZ_DB_W-1:0] io_read_line,
    input logic                     io_read_beat,
    input logic [   `BZ_DATA_W-1:0] io_read_data,
    input logic                     s_axi_rvalid,
    input logic                     s_axi_rready,
    input logic [   `BZ_IOID_W-1:0] s_axi_rid,
    input logic [   `BZ_DATA_W-1:0] s_axi_rdata,
    input logic [              1:0] s_axi_rresp,
    input logic                     s_axi_rlast
);

  localparam int SLOTS = `BZ_IO_SLOTS;
  localparam int DEPTH = 16;
  localparam int PTR_W = 4;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // next address of a served burst, apart from the port's beat unit
  function automatic logic [5:0] step(logic [5:0] addr, logic [2:0] size, logic [7:0] len,
                                      logic [1:0] burst);
    logic [6:0] bytes;
    logic [6:0] region;
    logic [6:0] inc;
    bytes = 7'd1 << size;
    region = ({1'b0, len[5:0]} + 7'd1) << size;
    inc = ({1'b0, addr} & ~(bytes - 7'd1)) + bytes;
    if (burst == BURST_WRAP)
      return (addr & ~(region[5:0] - 6'd1)) | (inc[5:0] & (region[5:0] - 6'd1));
    return inc[5:0];
  endfunction

  wire r_fire = s_axi_rvalid && s_axi_rready;
  wire read_fire = io_read_valid && io_read_ready;

  // what each slot was given by AR and by the tracker
  logic [`BZ_IOID_W-1:0] slot_id[SLOTS];
  logic [5:0] slot_addr[SLOTS];
  logic [2:0] slot_size[SLOTS];
  logic [7:0] slot_len[SLOTS];
  logic [1:0] slot_burst[SLOTS];
  logic slot_err[SLOTS];
  logic [`BZ_DB_W-1:0] slot_line[SLOTS];

  always_ff @(posedge clk) begin
    if (ar_take) begin
      slot_id[ar_slot] <= s_axi_arid;
      slot_addr[ar_slot] <= s_axi_araddr;
      slot_size[ar_slot] <= s_axi_arsize;
      slot_len[ar_slot] <= s_axi_arlen;
      slot_burst[ar_slot] <= s_axi_arburst;
      slot_err[ar_slot] <= ar_err;
    end
    if (io_rdy_valid) begin
      slot_line[io_rdy_slot] <= io_rdy_line;
      if (io_rdy_err) slot_err[io_rdy_slot] <= 1'b1;
    end
  end

  // bursts in start order, the beats of the head burst in R order
  logic [`BZ_IOID_W-1:0] burst_id[DEPTH];
  logic [5:0] burst_addr[DEPTH];
  logic [2:0] burst_size[DEPTH];
  logic [7:0] burst_len[DEPTH];
  logic [1:0] burst_type[DEPTH];
  logic burst_err[DEPTH];
  logic [`BZ_DB_W-1:0] burst_line[DEPTH];
  logic [PTR_W-1:0] burst_wr;
  logic [PTR_W-1:0] burst_rd;
  logic [7:0] beat_count;
  logic [5:0] beat_addr;

  // data-buffer reads in order, with their data one cycle later
  logic [`BZ_DB_W-1:0] read_line[DEPTH];
  logic read_half[DEPTH];
  logic [`BZ_DATA_W-1:0] read_data[DEPTH];
  logic [PTR_W-1:0] read_wr;
  logic [PTR_W-1:0] read_back_wr;
  logic [PTR_W-1:0] read_rd;
  logic read_back;

  wire [5:0] addr_now = (beat_count == 8'd0) ? burst_addr[burst_rd] : beat_addr;
  wire head_last = beat_count == burst_len[burst_rd];
  wire head_err = burst_err[burst_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr <= '0;
      burst_rd <= '0;
      beat_count <= 8'd0;
      read_wr <= '0;
      read_back_wr <= '0;
      read_rd <= '0;
      read_back <= 1'b0;
    end else begin
      if (start) begin
        burst_id[burst_wr] <= slot_id[start_slot];
        burst_addr[burst_wr] <= slot_addr[start_slot];
        burst_size[burst_wr] <= slot_size[start_slot];
        burst_len[burst_wr] <= slot_len[start_slot];
        burst_type[burst_wr] <= slot_burst[start_slot];
        burst_err[burst_wr] <= slot_err[start_slot];
        burst_line[burst_wr] <= slot_line[start_slot];
        burst_wr <= burst_wr + 1'b1;
      end
      if (r_fire) begin
        beat_addr <= step(
            addr_now, burst_size[burst_rd], burst_len[burst_rd], burst_type[burst_rd]
        );
        beat_count <= head_last ? 8'd0 : beat_count + 8'd1;
        if (head_last) burst_rd <= burst_rd + 1'b1;
        if (!head_err) read_rd <= read_rd + 1'b1;
      end
      read_back <= read_fire;
      if (read_fire) begin
        read_line[read_wr] <= io_read_line;
        read_half[read_wr] <= io_read_beat;
        read_wr <= read_wr + 1'b1;
      end
      if (read_back) begin
        read_data[read_back_wr] <= io_read_data;
        read_back_wr <= read_back_wr + 1'b1;
      end
    end
  end

  // the tracker reports each entered read once, as the proof assumes
  a_env_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_rdy_valid |-> busy[io_rdy_slot] && !ready[io_rdy_slot] && !slot_error[io_rdy_slot]);

  // every beat belongs to the oldest started burst and carries its id, response and position
  a_r_burst_started :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> burst_rd != burst_wr);
  a_r_beat_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> s_axi_rid == burst_id[burst_rd]);
  a_r_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> s_axi_rlast == head_last);
  a_r_resp_of_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> s_axi_rresp == (head_err ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY) &&
          (!head_err || s_axi_rdata == '0));

  // a served beat carries the half-line of its address, read from the burst's line
  a_r_half_line_in_address_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && !head_err |-> read_rd != read_back_wr && read_line[read_rd] == burst_line[burst_rd] &&
          read_half[read_rd] == addr_now[5] && s_axi_rdata == read_data[read_rd]);
  a_order_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(burst_wr - burst_rd) < PTR_W'(DEPTH - 1) && PTR_W'(read_wr - read_rd) < PTR_W'(DEPTH - 1));

endmodule

bind bz_io_port_rd bz_io_port_rd_chk u_io_port_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_take      (ar_take),
    .ar_slot      (ar_slot),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr[5:0]),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .ar_err       (decode_err),
    .io_rdy_valid (io_rdy_valid),
    .io_rdy_slot  (io_rdy_slot),
    .io_rdy_line  (io_rdy_line),
    .io_rdy_err   (io_rdy_err),
    .busy         (busy_reg),
    .ready        (rdy_reg),
    .slot_error   (decode_err_reg),
    .start        (start),
    .start_slot   (start_slot),
    .io_read_valid(io_read_valid),
    .io_read_ready(io_read_ready),
    .io_read_line (io_read_line),
    .io_read_beat (io_read_beat),
    .io_read_data (io_read_data),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast)
);
