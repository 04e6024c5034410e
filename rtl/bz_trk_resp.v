`include "bz_defs.vh"

module bz_trk_resp #(
    parameter N = `BZ_TRK_N,
    parameter IDX_W = `BZ_TRK_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input  wire [            N-1:0] request_rsp,
    input  wire [            N-1:0] request_send_data,
    input  wire [            N-1:0] entry_rsp_send_data,
    input  wire [            N-1:0] entry_rsp_err,
    input  wire [            N-1:0] entry_rsp_rcred,
    input  wire [            N-1:0] entry_rd_err,
    input  wire [N*`BZ_AGENT_W-1:0] entry_src,
    input  wire [  N*`BZ_TXN_W-1:0] entry_txn,
    input  wire [N*`BZ_GRANT_W-1:0] entry_grant,
    input  wire [   N*`BZ_DB_W-1:0] entry_db_line,
    output wire [            N-1:0] granted_rsp,
    output wire [            N-1:0] granted_send_data,

    // home responses and data-buffer read-out
    output wire                 rsp_valid,
    input  wire                 rsp_ready,
    output wire [`BZ_RSP_W-1:0] rsp_flit,
    output wire                 send_data_valid,
    input  wire                 send_data_ready,
    output wire [ `BZ_DB_W-1:0] send_data_line,
    output wire [`BZ_DAT_W-1:0] send_data_header
);

  wire [N-1:0] granted_rsp_raw;
  wire [N-1:0] granted_send_data_raw;
  wire [IDX_W-1:0] chosen_rsp;
  wire [IDX_W-1:0] chosen_send_data;
  wire any_rsp;
  wire any_send_data;
  wire rsp_slot;
  wire send_data_slot;

  function automatic [`BZ_MHID_W-1:0] mhid_of;
    input [IDX_W-1:0] idx;
    begin
      mhid_of            = {`BZ_MHID_W{1'b0}};
      mhid_of[IDX_W-1:0] = idx;
    end
  endfunction

  bz_trk_rr #(
      .N(N),
      .W(IDX_W)
  ) u_rr_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (request_rsp),
      .advance  (rsp_slot),
      .grant    (granted_rsp_raw),
      .grant_idx(chosen_rsp),
      .any      (any_rsp)
  );

  bz_trk_rr #(
      .N(N),
      .W(IDX_W)
  ) u_rr_send_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (request_send_data),
      .advance  (send_data_slot),
      .grant    (granted_send_data_raw),
      .grant_idx(chosen_send_data),
      .any      (any_send_data)
  );


  // home responses
  reg rsp_valid_reg;
  reg [`BZ_RSP_W-1:0] rsp_flit_reg;
  reg [`BZ_RSP_W-1:0] rsp_flit_next;
  wire rsp_load = any_rsp && rsp_slot;

  assign rsp_slot = !rsp_valid_reg || rsp_ready;
  assign granted_rsp = granted_rsp_raw & {N{rsp_load}};

  always @* begin
    rsp_flit_next = {`BZ_RSP_W{1'b0}};
    rsp_flit_next[`BZ_RSP_OP] = entry_rsp_send_data[chosen_rsp] ? `BZ_RSP_SEND_DATA : `BZ_RSP_COMP;
    rsp_flit_next[`BZ_RSP_NODE] = entry_src[chosen_rsp*`BZ_AGENT_W+:`BZ_AGENT_W];
    rsp_flit_next[`BZ_RSP_HID] = mhid_of(chosen_rsp);
    rsp_flit_next[`BZ_RSP_TXN] = entry_txn[chosen_rsp*`BZ_TXN_W+:`BZ_TXN_W];
    rsp_flit_next[`BZ_RSP_ERR] = entry_rsp_err[chosen_rsp];
    rsp_flit_next[`BZ_RSP_RCRED] = entry_rsp_rcred[chosen_rsp];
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
  reg send_data_valid_reg;
  reg [`BZ_DB_W-1:0] send_data_line_reg;
  reg [`BZ_DAT_W-1:0] send_data_header_reg;
  reg [`BZ_DAT_W-1:0] send_data_header_next;
  wire send_data_load = any_send_data && send_data_slot;

  assign send_data_slot = !send_data_valid_reg || send_data_ready;
  assign granted_send_data = granted_send_data_raw & {N{send_data_load}};

  always @* begin
    send_data_header_next                = {`BZ_DAT_W{1'b0}};
    send_data_header_next[`BZ_DAT_OP]    = `BZ_DAT_COMP_DATA;
    send_data_header_next[`BZ_DAT_NODE]  = entry_src[chosen_send_data*`BZ_AGENT_W+:`BZ_AGENT_W];
    send_data_header_next[`BZ_DAT_HID]   = mhid_of(chosen_send_data);
    send_data_header_next[`BZ_DAT_TXN]   = entry_txn[chosen_send_data*`BZ_TXN_W+:`BZ_TXN_W];
    send_data_header_next[`BZ_DAT_STATE] = entry_grant[chosen_send_data*`BZ_GRANT_W+:`BZ_GRANT_W];
    send_data_header_next[`BZ_DAT_ERR]   = entry_rd_err[chosen_send_data];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      send_data_valid_reg <= 1'b0;
    end else if (send_data_slot) begin
      send_data_valid_reg <= send_data_load;
    end
  end

  always @(posedge clk) begin
    if (send_data_load) begin
      send_data_line_reg   <= entry_db_line[chosen_send_data*`BZ_DB_W+:`BZ_DB_W];
      send_data_header_reg <= send_data_header_next;
    end
  end

  assign send_data_valid  = send_data_valid_reg;
  assign send_data_line   = send_data_line_reg;
  assign send_data_header = send_data_header_reg;

endmodule
