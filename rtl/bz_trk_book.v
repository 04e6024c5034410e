`include "bz_defs.vh"

module bz_trk_book #(
    parameter N  = `BZ_TRK_N,
    parameter TB = `BZ_TRK_BITS,
    parameter SB = `BZ_SET_BITS
) (
    input wire clk,
    input wire rst_n,

    // per-tracker requests and state
    input  wire [            N-1:0] rq_book,
    input  wire [            N-1:0] e_spec_rel,
    input  wire [            N-1:0] e_rsp_need,
    input  wire [            N-1:0] e_rb_done,
    input  wire [            N-1:0] e_way_v,
    input  wire [            N-1:0] e_db_v,
    input  wire [            N-1:0] e_io_rd,
    input  wire [            N-1:0] e_io_wr,
    input  wire [            N-1:0] e_fixed,
    input  wire [            N-1:0] e_drn,
    input  wire [            N-1:0] e_free_credit,
    input  wire [            N-1:0] e_rd_err,
    input  wire [   N*`BZ_RB_W-1:0] e_rb_idx,
    input  wire [   N*`BZ_DB_W-1:0] e_db_line,
    input  wire [         N*SB-1:0] e_set,
    input  wire [N*`BZ_AGENT_W-1:0] e_src,
    output wire [            N-1:0] g_book,

    // entry free, releases and completion pulses
    output wire                     free_valid,
    output wire [     `BZ_RB_W-1:0] free_idx,
    output wire                     free_credit,
    output wire                     rel_valid,
    output wire [    `BZ_HID_W-1:0] rel_hid,
    output wire                     tdb_rel_valid,
    output wire [     `BZ_DB_W-1:0] tdb_rel_line,
    output wire                     io_rdy_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_rdy_slot,
    output wire [     `BZ_DB_W-1:0] io_rdy_line,
    output wire                     io_rdy_err,
    output wire                     io_cmt_valid,
    output wire [`BZ_IO_SLOT_W-1:0] io_cmt_slot,
    output wire                     drn_fin_valid,
    output wire                     fin_valid,
    output wire [           SB-1:0] fin_set
);

  reg fin_valid_reg;
  reg [SB-1:0] fin_set_reg;
  wire [N-1:0] g_book_raw;
  wire [TB-1:0] i_book;
  wire p_book;

  function automatic [`BZ_HID_W-1:0] hid_of;
    input [TB-1:0] idx;
    begin
      hid_of = {1'b0, idx};
    end
  endfunction

  // bookkeeping: entry free ahead of a final Comp, or finish with entry free, way release and
  // line release
  reg free_valid_reg;
  reg [`BZ_RB_W-1:0] free_idx_reg;
  reg free_credit_reg;
  reg rel_valid_reg;
  reg [TB-1:0] rel_idx_reg;
  reg tdb_rel_valid_reg;
  reg [`BZ_DB_W-1:0] tdb_rel_line_reg;
  reg io_rdy_valid_reg;
  reg io_rdy_err_reg;
  reg io_cmt_valid_reg;
  reg [`BZ_IO_SLOT_W-1:0] io_slot_reg;
  reg drn_fin_valid_reg;
  wire book_spec = e_spec_rel[i_book];
  wire book_early = !book_spec && e_rsp_need[i_book];
  wire book_fin = !book_spec && !e_rsp_need[i_book];

  assign g_book = g_book_raw;

  bz_trk_rr #(
      .N(N),
      .W(TB)
  ) u_rr_book (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rq_book),
      .advance(1'b1),
      .gnt    (g_book_raw),
      .gnt_idx(i_book),
      .any    (p_book)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg    <= 1'b0;
      rel_valid_reg     <= 1'b0;
      tdb_rel_valid_reg <= 1'b0;
      fin_valid_reg     <= 1'b0;
      io_rdy_valid_reg  <= 1'b0;
      io_cmt_valid_reg  <= 1'b0;
      drn_fin_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= p_book && (book_early || (book_fin && !e_rb_done[i_book]));
      // the way is released with the entry ahead of a final Comp, because the next request of
      // the line may hit that way before the Comp leaves
      rel_valid_reg <= p_book && !book_spec && e_way_v[i_book];
      // a finished i/o write gives up its set-aside line, so stray data for its home id is an error
      tdb_rel_valid_reg <= p_book && !book_early &&
          ((e_db_v[i_book] && !(book_fin && e_io_rd[i_book])) ||
           (book_fin && e_io_wr[i_book] && e_fixed[i_book]));
      fin_valid_reg <= p_book && book_fin;
      io_rdy_valid_reg <= p_book && book_fin && e_io_rd[i_book];
      io_cmt_valid_reg <= p_book && book_fin && e_io_wr[i_book];
      drn_fin_valid_reg <= p_book && book_fin && e_drn[i_book];
    end
  end
  always @(posedge clk) begin
    free_idx_reg     <= e_rb_idx[i_book*`BZ_RB_W+:`BZ_RB_W];
    free_credit_reg  <= book_fin && e_free_credit[i_book];
    rel_idx_reg      <= i_book;
    tdb_rel_line_reg <= e_db_line[i_book*`BZ_DB_W+:`BZ_DB_W];
    fin_set_reg      <= e_set[i_book*SB+:SB];
    io_rdy_err_reg   <= e_rd_err[i_book];
    io_slot_reg      <= e_src[i_book*`BZ_AGENT_W+:`BZ_IO_SLOT_W];
  end
  assign free_valid = free_valid_reg;
  assign free_idx = free_idx_reg;
  assign free_credit = free_credit_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_hid = hid_of(rel_idx_reg);
  assign tdb_rel_valid = tdb_rel_valid_reg;
  assign tdb_rel_line = tdb_rel_line_reg;
  assign fin_valid = fin_valid_reg;
  assign fin_set = fin_set_reg;

  // an i/o read hands its line to the i/o port as it finishes, an i/o write has committed
  assign io_rdy_valid = io_rdy_valid_reg;
  assign io_rdy_slot = io_slot_reg;
  assign io_rdy_line = tdb_rel_line_reg;
  assign io_rdy_err = io_rdy_err_reg;
  assign io_cmt_valid = io_cmt_valid_reg;
  assign io_cmt_slot = io_slot_reg;
  assign drn_fin_valid = drn_fin_valid_reg;

endmodule
