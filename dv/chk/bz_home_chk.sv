`include "bz_defs.vh"

module bz_home_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                twr_valid,
    input logic                twr_ready,
    input logic [`BZ_DB_W-1:0] twr_line,
    input logic                rwr_valid,
    input logic                rwr_ready,
    input logic [`BZ_DB_W-1:0] rwr_line,
    input logic                br_valid,
    input logic                br_ready,
    input logic [`BZ_DB_W-1:0] br_line,
    input logic                br_release,
    input logic                tdb_valid,
    input logic                tdb_ready,
    input logic                tdb_fixed,
    input logic [`BZ_DB_W-1:0] tdb_fixed_line,
    input logic                tdb_rel_valid,
    input logic [`BZ_DB_W-1:0] tdb_rel_line,
    input logic                rrel_valid,
    input logic [`BZ_DB_W-1:0] rrel_line,
    input logic                iorel_valid,
    input logic [`BZ_DB_W-1:0] iorel_line,
    input logic                ioclr_valid,
    input logic [`BZ_DB_W-1:0] ioclr_line,
    input logic                iow_valid,
    input logic                iow_ready,
    input logic [`BZ_DB_W-1:0] iow_line,
    input logic                bw_valid,
    input logic                bw_ready,
    input logic [`BZ_DB_W-1:0] bw_line,
    input logic                atw_valid,
    input logic                atw_ready,
    input logic [`BZ_DB_W-1:0] atw_line
);

  localparam int LINES = `BZ_DB_N;

  wire twr_take = twr_valid && twr_ready;
  wire rwr_take = rwr_valid && rwr_ready;
  wire br_fire = br_valid && br_ready;

  // memory-port reads still owed per data-buffer line
  logic [1:0] owed[LINES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LINES; l++) owed[l] <= 2'd0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if ((twr_take && int'(twr_line) == l) || (rwr_take && int'(rwr_line) == l)) owed[l] <= 2'd2;
        else if (br_fire && int'(br_line) == l) owed[l] <= owed[l] - 2'd1;
      end
    end
  end

  // handed over only when idle, read only when owed
  a_write_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!twr_take || owed[twr_line] == 2'd0) && (!rwr_take || owed[rwr_line] == 2'd0) &&
      !(twr_take && rwr_take && twr_line == rwr_line));
  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) br_fire |-> owed[br_line] != 2'd0);
  a_release_on_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_fire && br_release |-> owed[br_line] == 2'd1);

  // no line is released, cleared, reserved or written while the memory port still reads it
  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tdb_rel_valid || owed[tdb_rel_line] == 2'd0) && (!rrel_valid || owed[rrel_line] == 2'd0) &&
      (!iorel_valid || owed[iorel_line] == 2'd0));
  a_clear_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) ioclr_valid |-> owed[ioclr_line] == 2'd0);
  a_reserve_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && tdb_ready && tdb_fixed |-> owed[tdb_fixed_line] == 2'd0);
  a_write_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(iow_valid && iow_ready) || owed[iow_line] == 2'd0) &&
      (!(bw_valid && bw_ready) || owed[bw_line] == 2'd0) &&
      (!(atw_valid && atw_ready) || owed[atw_line] == 2'd0));

endmodule

bind bz_home bz_home_chk u_home_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .twr_valid     (twr_valid),
    .twr_ready     (twr_ready),
    .twr_line      (twr_line),
    .rwr_valid     (rwr_valid),
    .rwr_ready     (rwr_ready),
    .rwr_line      (rwr_line),
    .br_valid      (br_valid),
    .br_ready      (br_ready),
    .br_line       (br_line),
    .br_release    (br_release),
    .tdb_valid     (tdb_valid),
    .tdb_ready     (tdb_ready),
    .tdb_fixed     (tdb_fixed),
    .tdb_fixed_line(tdb_fixed_line),
    .tdb_rel_valid (tdb_rel_valid),
    .tdb_rel_line  (tdb_rel_line),
    .rrel_valid    (rrel_valid),
    .rrel_line     (rrel_line),
    .iorel_valid   (iorel_valid),
    .iorel_line    (iorel_line),
    .ioclr_valid   (ioclr_valid),
    .ioclr_line    (ioclr_line),
    .iow_valid     (iow_valid),
    .iow_ready     (iow_ready),
    .iow_line      (iow_line),
    .bw_valid      (bw_valid),
    .bw_ready      (bw_ready),
    .bw_line       (bw_line),
    .atw_valid     (atw_valid),
    .atw_ready     (atw_ready),
    .atw_line      (atw_line)
);
