`include "bz_defs.vh"

module bz_trk_resp #(
    parameter N = `BZ_TRK_N,
    parameter IDX_W = `BZ_TRK_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input wire [            N-1:0] request_rsp,
    input wire [            N-1:0] request_send_data,
    input wire [            N-1:0] entry_rsp_send_data,
    input wire [            N-1:0] entry_rsp_err,
    input wire [            N-1:0] entry_rsp_rcred,
    input wire [N*`BZ_GRANT_W-1:0] entry_grant,
    input wire [            N-1:0] entry_rsp_sync,

    output wire [N-1:0] granted_rsp,
    output wire [N-1:0] granted_send_data,

    // data-buffer lines written as the data buffer answers
    input wire                db_line_wr,
    input wire [   IDX_W-1:0] db_line_wr_idx,
    input wire [`BZ_DB_W-1:0] db_line_wr_line,

    // deferred bits written as the word operations end
    input wire             exec_done_valid,
    input wire [IDX_W-1:0] exec_done_idx,
    input wire             exec_done_deferred,

    // requesters written at dispatch

    input wire                   line_wr,
    input wire [      IDX_W-1:0] alloc_idx_reg,
    input wire [`BZ_AGENT_W-1:0] dispatch_src,
    input wire [  `BZ_TXN_W-1:0] dispatch_txn,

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


  // home responses, with the requester and txn read from a register file
  reg rsp_valid_reg;
  reg rsp_send_data_reg;
  reg [IDX_W-1:0] rsp_idx_reg;
  reg rsp_err_reg;
  reg rsp_rcred_reg;
  reg rsp_sync_reg;
  wire rsp_deferred;
  reg [`BZ_RSP_W-1:0] rsp_flit_out;
  wire [`BZ_AGENT_W-1:0] rsp_src;
  wire [`BZ_TXN_W-1:0] rsp_txn;
  wire rsp_load = any_rsp && rsp_slot;

  assign rsp_slot = !rsp_valid_reg || rsp_ready;
  assign granted_rsp = granted_rsp_raw & {N{rsp_load}};

  // a final Comp can wait here after its tracker has taken a new word operation, so the deferred bit
  // is kept from the load, and it counts only in the final Comp of a Sync (others leave stale bits)
  bz_trk_line_rd #(
      .LINE_W(1)
  ) u_deferred_rsp (
      .clk      (clk),
      .wr_en    (exec_done_valid),
      .wr_idx   (exec_done_idx),
      .wr_line  (exec_done_deferred),
      .rd_en    (rsp_load),
      .rd_idx   (chosen_rsp),
      .load_en  (1'b0),
      .load_line(1'b0),
      .line     (rsp_deferred)
  );

  bz_trk_line_rd #(
      .LINE_W(`BZ_AGENT_W + `BZ_TXN_W)
  ) u_requester_rsp (
      .clk      (clk),
      .wr_en    (line_wr),
      .wr_idx   (alloc_idx_reg),
      .wr_line  ({dispatch_src, dispatch_txn}),
      .rd_en    (rsp_load),
      .rd_idx   (chosen_rsp),
      .load_en  (1'b0),
      .load_line({(`BZ_AGENT_W + `BZ_TXN_W) {1'b0}}),
      .line     ({rsp_src, rsp_txn})
  );

  always @* begin
    rsp_flit_out = {`BZ_RSP_W{1'b0}};
    rsp_flit_out[`BZ_RSP_OP] = rsp_send_data_reg ? `BZ_RSP_SEND_DATA : `BZ_RSP_COMP;
    rsp_flit_out[`BZ_RSP_NODE] = rsp_src;
    rsp_flit_out[`BZ_RSP_HID] = mhid_of(rsp_idx_reg);
    rsp_flit_out[`BZ_RSP_TXN] = rsp_txn;
    rsp_flit_out[`BZ_RSP_ERR] = rsp_err_reg;
    rsp_flit_out[`BZ_RSP_RCRED] = rsp_rcred_reg;
    rsp_flit_out[`BZ_RSP_DEFERRED] = rsp_sync_reg && rsp_deferred;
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
      rsp_send_data_reg <= entry_rsp_send_data[chosen_rsp];
      rsp_idx_reg       <= chosen_rsp;
      rsp_err_reg       <= entry_rsp_err[chosen_rsp];
      rsp_rcred_reg     <= entry_rsp_rcred[chosen_rsp];
      rsp_sync_reg      <= entry_rsp_sync[chosen_rsp];
    end
  end

  assign rsp_valid = rsp_valid_reg;
  assign rsp_flit  = rsp_flit_out;

  // data-buffer read-out as CompData, with the requester and txn read from a register file
  reg send_data_valid_reg;

  reg [IDX_W-1:0] send_data_idx_reg;
  reg [`BZ_GRANT_W-1:0] send_data_grant_reg;
  reg [`BZ_DAT_W-1:0] send_data_header_out;
  wire [`BZ_AGENT_W-1:0] send_data_src;
  wire [`BZ_TXN_W-1:0] send_data_txn;
  wire send_data_load = any_send_data && send_data_slot;

  assign send_data_slot = !send_data_valid_reg || send_data_ready;
  assign granted_send_data = granted_send_data_raw & {N{send_data_load}};

  bz_trk_line_rd #(
      .LINE_W(`BZ_AGENT_W + `BZ_TXN_W)
  ) u_requester_send_data (
      .clk      (clk),
      .wr_en    (line_wr),
      .wr_idx   (alloc_idx_reg),
      .wr_line  ({dispatch_src, dispatch_txn}),
      .rd_en    (send_data_load),
      .rd_idx   (chosen_send_data),
      .load_en  (1'b0),
      .load_line({(`BZ_AGENT_W + `BZ_TXN_W) {1'b0}}),
      .line     ({send_data_src, send_data_txn})
  );

  bz_trk_line_rd #(
      .LINE_W(`BZ_DB_W)
  ) u_db_line_send_data (
      .clk      (clk),
      .wr_en    (db_line_wr),
      .wr_idx   (db_line_wr_idx),
      .wr_line  (db_line_wr_line),
      .rd_en    (send_data_load),
      .rd_idx   (chosen_send_data),
      .load_en  (1'b0),
      .load_line({`BZ_DB_W{1'b0}}),
      .line     (send_data_line)
  );

  // the data buffer sets err per beat from the memory fills of the line
  always @* begin
    send_data_header_out                = {`BZ_DAT_W{1'b0}};
    send_data_header_out[`BZ_DAT_OP]    = `BZ_DAT_COMP_DATA;
    send_data_header_out[`BZ_DAT_NODE]  = send_data_src;
    send_data_header_out[`BZ_DAT_HID]   = mhid_of(send_data_idx_reg);
    send_data_header_out[`BZ_DAT_TXN]   = send_data_txn;
    send_data_header_out[`BZ_DAT_STATE] = send_data_grant_reg;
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

      send_data_idx_reg   <= chosen_send_data;
      send_data_grant_reg <= entry_grant[chosen_send_data*`BZ_GRANT_W+:`BZ_GRANT_W];
    end
  end

  assign send_data_valid  = send_data_valid_reg;

  assign send_data_header = send_data_header_out;

endmodule
