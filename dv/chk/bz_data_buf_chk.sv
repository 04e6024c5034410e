`include "bz_defs.vh"

module bz_data_buf_chk #(
    parameter LINES = `BZ_DB_N,
    parameter POOL  = `BZ_DB_N
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tdb_valid,
    input logic                   tdb_ready,
    input logic                   tdb_fixed,
    input logic [   `BZ_DB_W-1:0] tdb_fixed_line,
    input logic [   `BZ_DB_W-1:0] tdb_line,
    input logic                   rdb_valid,
    input logic                   rdb_ready,
    input logic [   `BZ_DB_W-1:0] rdb_line,
    input logic                   dat_valid,
    input logic                   dat_ready,
    input logic [  `BZ_DAT_W-1:0] dat_flit,
    input logic                   tro_valid,
    input logic                   tro_ready,
    input logic [   `BZ_DB_W-1:0] tro_line,
    input logic [  `BZ_DAT_W-1:0] tro_hdr,
    input logic                   rel_valid,
    input logic [   `BZ_DB_W-1:0] rel_line,
    input logic                   rrel_valid,
    input logic [   `BZ_DB_W-1:0] rrel_line,
    input logic                   m_dat_valid,
    input logic                   m_dat_ready,
    input logic [  `BZ_DAT_W-1:0] m_dat_flit,
    input logic                   bw_valid,
    input logic                   bw_ready,
    input logic [   `BZ_DB_W-1:0] bw_line,
    input logic                   bw_beat,
    input logic [ `BZ_DATA_W-1:0] bw_data,
    input logic                   br_valid,
    input logic                   br_ready,
    input logic [   `BZ_DB_W-1:0] br_line,
    input logic                   br_beat,
    input logic                   br_release,
    input logic                   br_rvalid,
    input logic                   iow_valid,
    input logic                   iow_ready,
    input logic [   `BZ_DB_W-1:0] iow_line,
    input logic                   iow_beat,
    input logic [ `BZ_DATA_W-1:0] iow_data,
    input logic [ `BZ_STRB_W-1:0] iow_strb,
    input logic                   ioclr_valid,
    input logic [   `BZ_DB_W-1:0] ioclr_line,
    input logic                   ior_valid,
    input logic                   ior_ready,
    input logic [   `BZ_DB_W-1:0] ior_line,
    input logic                   ior_rvalid,
    input logic                   iorel_valid,
    input logic [   `BZ_DB_W-1:0] iorel_line,
    input logic                   atr_valid,
    input logic                   atr_ready,
    input logic [   `BZ_DB_W-1:0] atr_line,
    input logic                   atr_rvalid,
    input logic                   atw_valid,
    input logic                   atw_ready,
    input logic [   `BZ_DB_W-1:0] atw_line,
    input logic                   atw_beat,
    input logic [ `BZ_DATA_W-1:0] atw_data,
    input logic [ `BZ_STRB_W-1:0] atw_strb,
    input logic [     `BZ_DB_W:0] free_lines,
    input logic [      LINES-1:0] free_reg,
    input logic [      LINES-1:0] dat_match,
    input logic                   out_in_ready,
    input logic                   out_push,
    input logic [            3:0] wr_grant,
    input logic [            3:0] rd_grant,
    input logic                   wr_en,
    input logic [     `BZ_DB_W:0] wr_half,
    input logic [ `BZ_STRB_W-1:0] wr_be,
    input logic                   dat_evt_valid,
    input logic                   dat_evt_last,
    input logic                   dat_err,
    input logic [`BZ_AGENT_W-1:0] dat_err_node,
    input logic [ `BZ_MHID_W-1:0] dat_err_hid
);

  localparam int ACCEPT_BOUND = 8;

  // input streams hold until taken
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_flit
  ));
  a_tro_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tro_valid && !tro_ready |=> tro_valid && $stable(
      tro_line
  ) && $stable(
      tro_hdr
  ));
  a_bw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !bw_ready |=> bw_valid && $stable(
      bw_line
  ) && $stable(
      bw_beat
  ) && $stable(
      bw_data
  ));
  a_br_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_valid && !br_ready |=> br_valid && $stable(
      br_line
  ) && $stable(
      br_beat
  ) && $stable(
      br_release
  ));
  a_iow_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      iow_valid && !iow_ready |=> iow_valid && $stable(
      iow_line
  ) && $stable(
      iow_beat
  ) && $stable(
      iow_data
  ) && $stable(
      iow_strb
  ));
  a_atw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      atw_valid && !atw_ready |=> atw_valid && $stable(
      atw_line
  ) && $stable(
      atw_beat
  ) && $stable(
      atw_data
  ) && $stable(
      atw_strb
  ));
  a_m_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(
      m_dat_flit
  ));

  // inbound data and fills are taken within a bound, their space was reserved
  int dat_wait;
  int bw_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_wait <= 0;
      bw_wait  <= 0;
    end else begin
      dat_wait <= (dat_valid && !dat_ready) ? dat_wait + 1 : 0;
      bw_wait  <= (bw_valid && !bw_ready) ? bw_wait + 1 : 0;
    end
  end

  a_dat_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) dat_wait < ACCEPT_BOUND);
  a_bw_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) bw_wait < ACCEPT_BOUND);

  // reads return exactly one cycle after their transfer
  a_br_latency :
  assert property (@(posedge clk) disable iff (!rst_n) br_valid && br_ready |=> br_rvalid);
  a_br_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) br_rvalid |-> $past(br_valid && br_ready));
  a_ior_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ior_valid && ior_ready |=> ior_rvalid);
  a_ior_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) ior_rvalid |-> $past(
      ior_valid && ior_ready
  ));
  a_atr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) atr_valid && atr_ready |=> atr_rvalid);
  a_atr_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) atr_rvalid |-> $past(
      atr_valid && atr_ready
  ));

  // one write and one read of the line store per cycle
  a_one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));
  a_one_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));

  // reservations and releases name lines in the right state
  a_tdb_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && tdb_ready && !tdb_fixed |-> free_reg[tdb_line]);
  a_tdb_fixed_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && tdb_ready && tdb_fixed |-> int'(tdb_fixed_line) >= POOL);
  a_rdb_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdb_valid && rdb_ready |-> free_reg[rdb_line]);
  a_two_takes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      tdb_valid && tdb_ready && rdb_valid && rdb_ready |-> tdb_line != rdb_line);
  a_recall_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tdb_ready |-> free_lines > 2);
  a_rel_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !free_reg[rel_line]);
  a_rrel_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rrel_valid |-> !free_reg[rrel_line]);
  a_iorel_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      iorel_valid |-> int'(iorel_line) < POOL && !free_reg[iorel_line]);
  a_rel_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rrel_valid |-> rel_line != rrel_line);
  a_br_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_valid && br_ready && br_release |->
          !(rel_valid && rel_line == br_line) && !(rrel_valid && rrel_line == br_line));
  a_tro_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) tro_valid |-> !free_reg[tro_line]);
  a_bw_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) bw_valid |-> !free_reg[bw_line]);
  a_br_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) br_valid |-> !free_reg[br_line]);
  a_set_aside_never_free :
  assert property (@(posedge clk) disable iff (!rst_n) (free_reg >> POOL) == '0);
  a_iow_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n) iow_valid |-> int'(iow_line) >= POOL);
  a_ioclr_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n) ioclr_valid |-> int'(ioclr_line) >= POOL);

  // one line per home id
  a_hid_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid |-> $onehot0(dat_match));

  // free count matches the free vector
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_lines == ($countones(
      free_reg[POOL-1:0]
  )));

  // the read-out fifo always has the space reserved for it
  a_out_space :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  // inbound beats land at their own beat index, whatever the arrival order
  logic [`BZ_DB_W-1:0] dat_line_seen;
  always_comb begin
    dat_line_seen = '0;
    for (int i = 0; i < LINES; i++) begin
      if (dat_match[i]) dat_line_seen = i[`BZ_DB_W-1:0];
    end
  end

  a_dat_beat_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat_ready && (|dat_match) &&
          dat_flit[`BZ_DAT_OP] != `BZ_DAT_ATOMIC_DATA |->
          wr_en && wr_half == {dat_line_seen, dat_flit[`BZ_DAT_BEAT]});
  a_iow_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      iow_valid && iow_ready |-> wr_en && wr_half == {iow_line, iow_beat} && wr_be == iow_strb);
  a_atw_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      atw_valid && atw_ready |-> wr_en && wr_half == {atw_line, atw_beat} && wr_be == atw_strb);
  a_dat_evt_last_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat_ready && (|dat_match) |=> dat_evt_valid &&
          dat_evt_last == $past(
      dat_flit[`BZ_DAT_LAST]
  ));
  c_dat_keeps_bytes :
  cover property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat_ready && wr_en && wr_be != '0 && wr_be != '1);

  // a dropped flit reports its own node and hid
  a_dat_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat_ready && !(|dat_match) |=> dat_err && dat_err_node == $past(
      dat_flit[`BZ_DAT_NODE]
  ) && dat_err_hid == $past(
      dat_flit[`BZ_DAT_HID]
  ));

endmodule

bind bz_data_buf bz_data_buf_chk #(
    .LINES(LINES),
    .POOL (POOL)
) u_data_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tdb_valid     (tdb_valid),
    .tdb_ready     (tdb_ready),
    .tdb_fixed     (tdb_fixed),
    .tdb_fixed_line(tdb_fixed_line),
    .tdb_line      (tdb_line),
    .rdb_valid     (rdb_valid),
    .rdb_ready     (rdb_ready),
    .rdb_line      (rdb_line),
    .dat_valid     (dat_valid),
    .dat_ready     (dat_ready),
    .dat_flit      (dat_flit),
    .tro_valid     (tro_valid),
    .tro_ready     (tro_ready),
    .tro_line      (tro_line),
    .tro_hdr       (tro_hdr),
    .rel_valid     (rel_valid),
    .rel_line      (rel_line),
    .rrel_valid    (rrel_valid),
    .rrel_line     (rrel_line),
    .m_dat_valid   (m_dat_valid),
    .m_dat_ready   (m_dat_ready),
    .m_dat_flit    (m_dat_flit),
    .bw_valid      (bw_valid),
    .bw_ready      (bw_ready),
    .bw_line       (bw_line),
    .bw_beat       (bw_beat),
    .bw_data       (bw_data),
    .br_valid      (br_valid),
    .br_ready      (br_ready),
    .br_line       (br_line),
    .br_beat       (br_beat),
    .br_release    (br_release),
    .br_rvalid     (br_rvalid),
    .iow_valid     (iow_valid),
    .iow_ready     (iow_ready),
    .iow_line      (iow_line),
    .iow_beat      (iow_beat),
    .iow_data      (iow_data),
    .iow_strb      (iow_strb),
    .ioclr_valid   (ioclr_valid),
    .ioclr_line    (ioclr_line),
    .ior_valid     (ior_valid),
    .ior_ready     (ior_ready),
    .ior_line      (ior_line),
    .ior_rvalid    (ior_rvalid),
    .iorel_valid   (iorel_valid),
    .iorel_line    (iorel_line),
    .atr_valid     (atr_valid),
    .atr_ready     (atr_ready),
    .atr_line      (atr_line),
    .atr_rvalid    (atr_rvalid),
    .atw_valid     (atw_valid),
    .atw_ready     (atw_ready),
    .atw_line      (atw_line),
    .atw_beat      (atw_beat),
    .atw_data      (atw_data),
    .atw_strb      (atw_strb),
    .free_lines    (free_lines),
    .free_reg      (u_lines.free_reg),
    .dat_match     (dat_match),
    .out_in_ready  (out_in_ready),
    .out_push      (out_pending_reg),
    .wr_grant      (wr_grant),
    .rd_grant      (rd_grant),
    .wr_en         (wr_en),
    .wr_half       (wr_half),
    .wr_be         (wr_be),
    .dat_evt_valid (dat_evt_valid),
    .dat_evt_last  (dat_evt_last),
    .dat_err       (dat_err),
    .dat_err_node  (dat_err_node),
    .dat_err_hid   (dat_err_hid)
);
