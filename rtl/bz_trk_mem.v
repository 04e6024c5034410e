`include "bz_defs.vh"

module bz_trk_mem #(
    parameter N  = `BZ_TRK_N,
    parameter TB = `BZ_TRK_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input  wire [            N-1:0] rq_rd,
    input  wire [            N-1:0] rq_twr,
    input  wire [            N-1:0] e_rd_buf,
    input  wire [            N-1:0] e_twr_keep,
    input  wire [   N*`BZ_DB_W-1:0] e_db_line,
    input  wire [N*`BZ_AGENT_W-1:0] e_src,
    input  wire [  N*`BZ_TXN_W-1:0] e_txn,
    input  wire [N*`BZ_GRANT_W-1:0] e_grant,
    output wire [            N-1:0] g_rd,
    output wire [            N-1:0] g_twr,
    output wire                     p_rd,
    output wire                     rd_slot,

    // line addresses written at dispatch
    input wire                 line_wr,
    input wire [       TB-1:0] alloc_idx_reg,
    input wire [`BZ_SLA_W-1:0] dsp_sla,

    // memory read straight from f3
    input wire                   f3_fire_rd,
    input wire [         TB-1:0] f3_idx,
    input wire                   d_rd_buf,
    input wire [   `BZ_DB_W-1:0] tdb_line,
    input wire [`BZ_AGENT_W-1:0] f3s_src_reg,
    input wire [  `BZ_TXN_W-1:0] f3s_txn_reg,
    input wire [`BZ_GRANT_W-1:0] f3_grant,
    input wire [  `BZ_SLA_W-1:0] f3_sla,

    // memory port
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [  `BZ_HID_W-1:0] rd_hid,
    output wire [  `BZ_SLA_W-1:0] rd_sla,
    output wire                   rd_to_buf,
    output wire [   `BZ_DB_W-1:0] rd_line,
    output wire [`BZ_AGENT_W-1:0] rd_tgt,
    output wire [  `BZ_TXN_W-1:0] rd_txn,
    output wire [`BZ_GRANT_W-1:0] rd_grant,
    output wire                   twr_valid,
    input  wire                   twr_ready,
    output wire [  `BZ_HID_W-1:0] twr_hid,
    output wire [  `BZ_SLA_W-1:0] twr_sla,
    output wire [   `BZ_DB_W-1:0] twr_line,
    output wire                   twr_release
);

  wire [N-1:0] g_rd_raw;
  wire [N-1:0] g_twr_raw;
  wire [TB-1:0] i_rd;
  wire [TB-1:0] i_twr;
  wire p_twr;
  wire twr_slot;

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [TB-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_rd),
      .advance(rd_slot),
      .gnt    (g_rd_raw),
      .gnt_idx(i_rd),
      .any    (p_rd)
  );

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_twr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_twr),
      .advance(twr_slot),
      .gnt    (g_twr_raw),
      .gnt_idx(i_twr),
      .any    (p_twr)
  );

  // memory read
  reg                    rd_valid_reg;
  reg  [         TB-1:0] rd_idx_reg;
  reg                    rd_to_buf_reg;
  reg  [   `BZ_DB_W-1:0] rd_line_reg;
  reg  [`BZ_AGENT_W-1:0] rd_tgt_reg;
  reg  [  `BZ_TXN_W-1:0] rd_txn_reg;
  reg  [`BZ_GRANT_W-1:0] rd_grant_reg;
  wire [  `BZ_SLA_W-1:0] rd_la;
  wire                   rd_arb = p_rd && rd_slot;

  assign rd_slot = !rd_valid_reg || rd_ready;
  assign g_rd = g_rd_raw & {N{rd_arb}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else if (rd_slot) begin
      rd_valid_reg <= f3_fire_rd || rd_arb;
    end
  end

  always @(posedge clk) begin
    if (f3_fire_rd) begin
      rd_idx_reg    <= f3_idx;
      rd_to_buf_reg <= d_rd_buf;
      rd_line_reg   <= d_rd_buf ? tdb_line : {`BZ_DB_W{1'b0}};
      rd_tgt_reg    <= f3s_src_reg;
      rd_txn_reg    <= f3s_txn_reg;
      rd_grant_reg  <= f3_grant;
    end else if (rd_arb) begin
      rd_idx_reg    <= i_rd;
      rd_to_buf_reg <= e_rd_buf[i_rd];
      // a streamed read carries no line
      rd_line_reg   <= e_rd_buf[i_rd] ? e_db_line[i_rd*`BZ_DB_W+:`BZ_DB_W] : {`BZ_DB_W{1'b0}};
      rd_tgt_reg    <= e_src[i_rd*`BZ_AGENT_W+:`BZ_AGENT_W];
      rd_txn_reg    <= e_txn[i_rd*`BZ_TXN_W+:`BZ_TXN_W];
      rd_grant_reg  <= e_grant[i_rd*`BZ_GRANT_W+:`BZ_GRANT_W];
    end
  end

  bz_trk_line_rd #(
      .LINE_W(`BZ_SLA_W)
  ) u_line_rd (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_idx (alloc_idx_reg),
      .wr_line(dsp_sla),
      .rd_en  (rd_arb && !f3_fire_rd),
      .rd_idx (i_rd),
      .ld_en  (f3_fire_rd),
      .ld_line(f3_sla),
      .line   (rd_la)
  );

  assign rd_valid = rd_valid_reg;
  assign rd_hid = hid_of(rd_idx_reg);
  assign rd_sla = rd_la;
  assign rd_to_buf = rd_to_buf_reg;
  assign rd_line = rd_line_reg;
  assign rd_tgt = rd_tgt_reg;
  assign rd_txn = rd_txn_reg;
  assign rd_grant = rd_grant_reg;

  // memory write of a data-buffer line
  reg twr_valid_reg;
  reg [TB-1:0] twr_idx_reg;
  reg [`BZ_DB_W-1:0] twr_line_reg;
  reg twr_release_reg;
  wire [`BZ_SLA_W-1:0] twr_la;
  wire twr_load = p_twr && twr_slot;

  assign twr_slot = !twr_valid_reg || twr_ready;
  assign g_twr = g_twr_raw & {N{twr_load}};

  always @(posedge clk) begin
    if (!rst_n) begin
      twr_valid_reg <= 1'b0;
    end else if (twr_slot) begin
      twr_valid_reg <= twr_load;
    end
  end

  always @(posedge clk) begin
    if (twr_load) begin
      twr_idx_reg <= i_twr;
      twr_line_reg <= e_db_line[i_twr*`BZ_DB_W+:`BZ_DB_W];
      twr_release_reg <= !e_twr_keep[i_twr];
    end
  end

  bz_trk_line_rd #(
      .LINE_W(`BZ_SLA_W)
  ) u_line_twr (
      .clk    (clk),
      .wr_en  (line_wr),
      .wr_idx (alloc_idx_reg),
      .wr_line(dsp_sla),
      .rd_en  (twr_load),
      .rd_idx (i_twr),
      .ld_en  (1'b0),
      .ld_line({`BZ_SLA_W{1'b0}}),
      .line   (twr_la)
  );

  assign twr_valid = twr_valid_reg;
  assign twr_hid = hid_of(twr_idx_reg);
  assign twr_sla = twr_la;
  assign twr_line = twr_line_reg;
  assign twr_release = twr_release_reg;

endmodule
