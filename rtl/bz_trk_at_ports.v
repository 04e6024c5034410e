`include "bz_defs.vh"

module bz_trk_at_ports #(
    parameter N  = `BZ_TRK_N,
    parameter TB = `BZ_TRK_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input  wire [            N-1:0] rq_ats,
    input  wire [            N-1:0] rq_aex,
    input  wire [            N-1:0] rq_ares,
    input  wire [   N*`BZ_DB_W-1:0] e_db_line,
    input  wire [N*`BZ_AGENT_W-1:0] e_src,
    input  wire [  N*`BZ_TXN_W-1:0] e_txn,
    input  wire [            N-1:0] e_rd_err,
    output wire [            N-1:0] g_ats,
    output wire [            N-1:0] g_aex,
    output wire [            N-1:0] g_ares,
    output wire [            N-1:0] ats_done_vec,

    // operation, size and offset written at dispatch
    input wire                         line_wr,
    input wire [               TB-1:0] alloc_idx_reg,
    input wire [`BZ_AOP_W+`BZ_OFF_W:0] alloc_fields,

    // atomic unit
    output wire                 ats_valid,
    input  wire                 ats_ready,
    output wire [`BZ_HID_W-1:0] ats_hid,
    output wire                 aex_valid,
    input  wire                 aex_ready,
    output wire [`BZ_HID_W-1:0] aex_hid,
    output wire [ `BZ_DB_W-1:0] aex_line,
    output wire [`BZ_AOP_W-1:0] aex_aop,
    output wire                 aex_size,
    output wire [`BZ_OFF_W-1:0] aex_off,
    output wire                 ares_valid,
    input  wire                 ares_ready,
    output wire [`BZ_HID_W-1:0] ares_hid,
    output wire [         23:0] ares_flit_hdr
);

  wire [N-1:0] g_ats_raw;
  wire [N-1:0] g_aex_raw;
  wire [N-1:0] g_ares_raw;
  wire [TB-1:0] i_ats;
  wire [TB-1:0] i_aex;
  wire [TB-1:0] i_ares;
  wire p_ats;
  wire p_aex;
  wire p_ares;
  reg ats_valid_reg;
  reg [TB-1:0] ats_idx_reg;

  function automatic [`BZ_MHID_W-1:0] mhid_of;
    input [TB-1:0] idx;
    begin
      mhid_of         = {`BZ_MHID_W{1'b0}};
      mhid_of[TB-1:0] = idx;
    end
  endfunction

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [TB-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  assign ats_done_vec = {{(N - 1) {1'b0}}, ats_valid_reg && ats_ready} << ats_idx_reg;

  // atomic operand slot
  wire ats_slot = !ats_valid_reg || ats_ready;
  wire ats_load = p_ats && ats_slot;

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_ats (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_ats),
      .advance(ats_load),
      .gnt    (g_ats_raw),
      .gnt_idx(i_ats),
      .any    (p_ats)
  );

  assign g_ats = g_ats_raw & {N{ats_load}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ats_valid_reg <= 1'b0;
    end else if (ats_slot) begin
      ats_valid_reg <= ats_load;
    end
  end

  always @(posedge clk) begin
    if (ats_load) begin
      ats_idx_reg <= i_ats;
    end
  end

  assign ats_valid = ats_valid_reg;
  assign ats_hid   = hid_of(ats_idx_reg);

  // atomic execute, with operation, size and offset kept per tracker from dispatch
  localparam AF_W = `BZ_AOP_W + 1 + `BZ_OFF_W;
  reg aex_valid_reg;
  reg [TB-1:0] aex_idx_reg;
  reg [`BZ_DB_W-1:0] aex_line_reg;
  wire [AF_W-1:0] aex_fields;
  wire aex_slot = !aex_valid_reg || aex_ready;
  wire aex_load = p_aex && aex_slot;

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_aex (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_aex),
      .advance(aex_load),
      .gnt    (g_aex_raw),
      .gnt_idx(i_aex),
      .any    (p_aex)
  );

  assign g_aex = g_aex_raw & {N{aex_load}};

  always @(posedge clk) begin
    if (!rst_n) begin
      aex_valid_reg <= 1'b0;
    end else if (aex_slot) begin
      aex_valid_reg <= aex_load;
    end
  end

  always @(posedge clk) begin
    if (aex_load) begin
      aex_idx_reg  <= i_aex;
      aex_line_reg <= e_db_line[i_aex*`BZ_DB_W+:`BZ_DB_W];
    end
  end

  bz_trk_line_rd #(
      .LINE_W(AF_W)
  ) u_aex_fields (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_idx (alloc_idx_reg),
      .wr_line(alloc_fields),
      .rd_en  (aex_load),
      .rd_idx (i_aex),
      .ld_en  (1'b0),
      .ld_line({AF_W{1'b0}}),
      .line   (aex_fields)
  );

  assign aex_valid = aex_valid_reg;
  assign aex_hid = hid_of(aex_idx_reg);
  assign aex_line = aex_line_reg;
  assign {aex_aop, aex_size, aex_off} = aex_fields;

  // atomic result, sent once the memory write has been accepted
  reg ares_valid_reg;
  reg [TB-1:0] ares_idx_reg;
  reg [23:0] ares_hdr_reg;
  reg [23:0] ares_hdr_next;
  wire ares_slot = !ares_valid_reg || ares_ready;
  wire ares_load = p_ares && ares_slot;

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_ares (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_ares),
      .advance(ares_load),
      .gnt    (g_ares_raw),
      .gnt_idx(i_ares),
      .any    (p_ares)
  );

  assign g_ares = g_ares_raw & {N{ares_load}};

  always @* begin
    ares_hdr_next               = 24'd0;
    ares_hdr_next[`BZ_DAT_NODE] = e_src[i_ares*`BZ_AGENT_W+:`BZ_AGENT_W];
    ares_hdr_next[`BZ_DAT_HID]  = mhid_of(i_ares);
    ares_hdr_next[`BZ_DAT_TXN]  = e_txn[i_ares*`BZ_TXN_W+:`BZ_TXN_W];
    ares_hdr_next[`BZ_DAT_ERR]  = e_rd_err[i_ares];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ares_valid_reg <= 1'b0;
    end else if (ares_slot) begin
      ares_valid_reg <= ares_load;
    end
  end

  always @(posedge clk) begin
    if (ares_load) begin
      ares_idx_reg <= i_ares;
      ares_hdr_reg <= ares_hdr_next;
    end
  end

  assign ares_valid    = ares_valid_reg;
  assign ares_hid      = hid_of(ares_idx_reg);
  assign ares_flit_hdr = ares_hdr_reg;
endmodule
