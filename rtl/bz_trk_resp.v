`include "bz_defs.vh"

module bz_trk_resp #(
    parameter N  = `BZ_TRK_N,
    parameter TB = `BZ_TRK_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input  wire [            N-1:0] rq_rsp,
    input  wire [            N-1:0] rq_tro,
    input  wire [            N-1:0] e_rsp_sd,
    input  wire [            N-1:0] e_rsp_err,
    input  wire [            N-1:0] e_rsp_rcred,
    input  wire [            N-1:0] e_rd_err,
    input  wire [N*`BZ_AGENT_W-1:0] e_src,
    input  wire [  N*`BZ_TXN_W-1:0] e_txn,
    input  wire [N*`BZ_GRANT_W-1:0] e_grant,
    input  wire [   N*`BZ_DB_W-1:0] e_db_line,
    output wire [            N-1:0] g_rsp,
    output wire [            N-1:0] g_tro,

    // home responses and data-buffer read-out
    output wire                 rsp_valid,
    input  wire                 rsp_ready,
    output wire [`BZ_RSP_W-1:0] rsp_flit,
    output wire                 tro_valid,
    input  wire                 tro_ready,
    output wire [ `BZ_DB_W-1:0] tro_line,
    output wire [`BZ_DAT_W-1:0] tro_hdr
);

  wire [N-1:0] g_rsp_raw;
  wire [N-1:0] g_tro_raw;
  wire [TB-1:0] i_rsp;
  wire [TB-1:0] i_tro;
  wire p_rsp;
  wire p_tro;
  wire rsp_slot;
  wire tro_slot;

  function automatic [`BZ_MHID_W-1:0] mhid_of;
    input [TB-1:0] idx;
    begin
      mhid_of         = {`BZ_MHID_W{1'b0}};
      mhid_of[TB-1:0] = idx;
    end
  endfunction

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_rsp),
      .advance(rsp_slot),
      .gnt    (g_rsp_raw),
      .gnt_idx(i_rsp),
      .any    (p_rsp)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_tro (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_tro),
      .advance(tro_slot),
      .gnt    (g_tro_raw),
      .gnt_idx(i_tro),
      .any    (p_tro)
  );


  // home responses
  reg rsp_valid_reg;
  reg [`BZ_RSP_W-1:0] rsp_flit_reg;
  reg [`BZ_RSP_W-1:0] rsp_flit_next;
  wire rsp_load = p_rsp && rsp_slot;

  assign rsp_slot = !rsp_valid_reg || rsp_ready;
  assign g_rsp = g_rsp_raw & {N{rsp_load}};

  always @* begin
    rsp_flit_next                = {`BZ_RSP_W{1'b0}};
    rsp_flit_next[`BZ_RSP_OP]    = e_rsp_sd[i_rsp] ? `BZ_RSP_SEND_DATA : `BZ_RSP_COMP;
    rsp_flit_next[`BZ_RSP_NODE]  = e_src[i_rsp*`BZ_AGENT_W+:`BZ_AGENT_W];
    rsp_flit_next[`BZ_RSP_HID]   = mhid_of(i_rsp);
    rsp_flit_next[`BZ_RSP_TXN]   = e_txn[i_rsp*`BZ_TXN_W+:`BZ_TXN_W];
    rsp_flit_next[`BZ_RSP_ERR]   = e_rsp_err[i_rsp];
    rsp_flit_next[`BZ_RSP_RCRED] = e_rsp_rcred[i_rsp];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_slot) begin
      rsp_valid_reg <= rsp_load;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_flit_reg <= rsp_flit_next;
    end
  end

  assign rsp_valid = rsp_valid_reg;
  assign rsp_flit  = rsp_flit_reg;

  // data-buffer read-out as CompData
  reg tro_valid_reg;
  reg [`BZ_DB_W-1:0] tro_line_reg;
  reg [`BZ_DAT_W-1:0] tro_hdr_reg;
  reg [`BZ_DAT_W-1:0] tro_hdr_next;
  wire tro_load = p_tro && tro_slot;

  assign tro_slot = !tro_valid_reg || tro_ready;
  assign g_tro = g_tro_raw & {N{tro_load}};

  always @* begin
    tro_hdr_next                = {`BZ_DAT_W{1'b0}};
    tro_hdr_next[`BZ_DAT_OP]    = `BZ_DAT_COMP_DATA;
    tro_hdr_next[`BZ_DAT_NODE]  = e_src[i_tro*`BZ_AGENT_W+:`BZ_AGENT_W];
    tro_hdr_next[`BZ_DAT_HID]   = mhid_of(i_tro);
    tro_hdr_next[`BZ_DAT_TXN]   = e_txn[i_tro*`BZ_TXN_W+:`BZ_TXN_W];
    tro_hdr_next[`BZ_DAT_STATE] = e_grant[i_tro*`BZ_GRANT_W+:`BZ_GRANT_W];
    tro_hdr_next[`BZ_DAT_ERR]   = e_rd_err[i_tro];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tro_valid_reg <= 1'b0;
    end else if (tro_slot) begin
      tro_valid_reg <= tro_load;
    end
  end

  always @(posedge clk) begin
    if (tro_load) begin
      tro_line_reg <= e_db_line[i_tro*`BZ_DB_W+:`BZ_DB_W];
      tro_hdr_reg  <= tro_hdr_next;
    end
  end

  assign tro_valid = tro_valid_reg;
  assign tro_line  = tro_line_reg;
  assign tro_hdr   = tro_hdr_reg;

endmodule
