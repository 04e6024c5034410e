`include "bz_defs.vh"

module bz_data_buf_chk #(
    parameter LINES = `BZ_DB_N,
    parameter POOL  = `BZ_DB_N
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take_db_line_valid,
    input logic                   take_db_line_ready,
    input logic                   take_db_line_fixed,
    input logic [   `BZ_DB_W-1:0] take_db_line_fixed_line,
    input logic [   `BZ_DB_W-1:0] take_db_line_line,
    input logic                   recall_db_line_valid,
    input logic                   recall_db_line_ready,
    input logic [   `BZ_DB_W-1:0] recall_db_line_line,
    input logic                   dat_valid,
    input logic                   dat_ready,
    input logic [  `BZ_DAT_W-1:0] dat_flit,
    input logic                   dat_valid_reg,
    input logic [  `BZ_DAT_W-1:0] dat_flit_reg,
    input logic                   send_data_valid,
    input logic                   send_data_ready,
    input logic [   `BZ_DB_W-1:0] send_data_line,
    input logic [  `BZ_DAT_W-1:0] send_data_header,
    input logic                   release_valid,
    input logic [   `BZ_DB_W-1:0] release_line,
    input logic                   recall_release_valid,
    input logic [   `BZ_DB_W-1:0] recall_release_line,
    input logic                   m_dat_valid,
    input logic                   m_dat_ready,
    input logic [  `BZ_DAT_W-1:0] m_dat_flit,
    input logic                   buffer_write_valid,
    input logic                   buffer_write_ready,
    input logic [   `BZ_DB_W-1:0] buffer_write_line,
    input logic                   buffer_write_beat,
    input logic [ `BZ_DATA_W-1:0] buffer_write_data,
    input logic                   buffer_write_err,
    input logic                   buffer_read_valid,
    input logic                   buffer_read_ready,
    input logic [   `BZ_DB_W-1:0] buffer_read_line,
    input logic                   buffer_read_beat,
    input logic                   buffer_read_release,
    input logic                   buffer_read_rvalid,
    input logic                   io_write_valid,
    input logic                   io_write_ready,
    input logic [   `BZ_DB_W-1:0] io_write_line,
    input logic                   io_write_beat,
    input logic [ `BZ_DATA_W-1:0] io_write_data,
    input logic [ `BZ_STRB_W-1:0] io_write_strb,
    input logic                   io_clear_valid,
    input logic [   `BZ_DB_W-1:0] io_clear_line,
    input logic                   io_read_valid,
    input logic                   io_read_ready,
    input logic [   `BZ_DB_W-1:0] io_read_line,
    input logic                   io_read_rvalid,
    input logic                   io_release_valid,
    input logic [   `BZ_DB_W-1:0] io_release_line,
    input logic                   atomic_read_valid,
    input logic                   atomic_read_ready,
    input logic [   `BZ_DB_W-1:0] atomic_read_line,
    input logic                   atomic_read_rvalid,
    input logic                   atomic_write_valid,
    input logic                   atomic_write_ready,
    input logic [   `BZ_DB_W-1:0] atomic_write_line,
    input logic                   atomic_write_beat,
    input logic [ `BZ_DATA_W-1:0] atomic_write_data,
    input logic [ `BZ_STRB_W-1:0] atomic_write_strb,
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
    input logic [ `BZ_MHID_W-1:0] dat_err_hid,
    input logic [      LINES-1:0] take_vec,
    input logic                   out_read,
    input logic [     `BZ_DB_W:0] out_half,
    input logic                   out_job_err,
    input logic                   out_err
);

  localparam int ACCEPT_BOUND = 8;
  localparam int WR_DAT = 0;

  // input streams hold until taken
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_flit
  ));
  a_send_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data_valid && !send_data_ready |=> send_data_valid && $stable(
      send_data_line
  ) && $stable(
      send_data_header
  ));
  a_buffer_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write_valid && !buffer_write_ready |=> buffer_write_valid && $stable(
      buffer_write_line
  ) && $stable(
      buffer_write_beat
  ) && $stable(
      buffer_write_data
  ));
  a_buffer_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read_valid && !buffer_read_ready |=> buffer_read_valid && $stable(
      buffer_read_line
  ) && $stable(
      buffer_read_beat
  ) && $stable(
      buffer_read_release
  ));
  a_io_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_write_valid && !io_write_ready |=> io_write_valid && $stable(
      io_write_line
  ) && $stable(
      io_write_beat
  ) && $stable(
      io_write_data
  ) && $stable(
      io_write_strb
  ));
  a_atomic_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_write_valid && !atomic_write_ready |=> atomic_write_valid && $stable(
      atomic_write_line
  ) && $stable(
      atomic_write_beat
  ) && $stable(
      atomic_write_data
  ) && $stable(
      atomic_write_strb
  ));
  a_m_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(
      m_dat_flit
  ));

  // inbound data and fills are taken within a bound, their space was reserved
  int dat_wait;
  int buffer_write_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_wait <= 0;
      buffer_write_wait <= 0;
    end else begin
      dat_wait <= (dat_valid && !dat_ready) ? dat_wait + 1 : 0;
      buffer_write_wait <= (buffer_write_valid && !buffer_write_ready) ? buffer_write_wait + 1 : 0;
    end
  end

  a_dat_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) dat_wait < ACCEPT_BOUND);
  a_buffer_write_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write_wait < ACCEPT_BOUND);

  // reads return exactly one cycle after their transfer
  a_buffer_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_valid && buffer_read_ready |=> buffer_read_rvalid);
  a_buffer_read_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_rvalid |-> $past(
      buffer_read_valid && buffer_read_ready
  ));
  a_io_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) io_read_valid && io_read_ready |=> io_read_rvalid);
  a_io_read_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) io_read_rvalid |-> $past(
      io_read_valid && io_read_ready
  ));
  a_atomic_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_read_valid && atomic_read_ready |=> atomic_read_rvalid);
  a_atomic_read_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_read_rvalid |-> $past(
      atomic_read_valid && atomic_read_ready
  ));

  // one write and one read of the line store per cycle
  a_one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));
  a_one_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));

  // reservations and releases name lines in the right state
  a_take_db_line_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready && !take_db_line_fixed |-> free_reg[take_db_line_line]);
  a_take_db_line_fixed_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready && take_db_line_fixed |-> int'(take_db_line_fixed_line) >= POOL);
  a_recall_db_line_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_db_line_valid && recall_db_line_ready |-> free_reg[recall_db_line_line]);
  a_two_takes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready && recall_db_line_valid && recall_db_line_ready |-> take_db_line_line != recall_db_line_line);
  a_recall_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n) take_db_line_ready |-> free_lines > 2);
  a_rel_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !free_reg[release_line]);
  a_recall_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) recall_release_valid |-> !free_reg[recall_release_line]);
  a_io_release_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_release_valid |-> int'(io_release_line) < POOL && !free_reg[io_release_line]);
  a_rel_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && recall_release_valid |-> release_line != recall_release_line);
  a_buffer_read_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read_valid && buffer_read_ready && buffer_read_release |->
          !(release_valid && release_line == buffer_read_line) && !(recall_release_valid && recall_release_line == buffer_read_line));
  a_send_data_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) send_data_valid |-> !free_reg[send_data_line]);
  a_buffer_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write_valid |-> !free_reg[buffer_write_line]);
  a_buffer_read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_valid |-> !free_reg[buffer_read_line]);
  a_set_aside_never_free :
  assert property (@(posedge clk) disable iff (!rst_n) (free_reg >> POOL) == '0);
  a_io_write_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n) io_write_valid |-> int'(io_write_line) >= POOL);
  a_io_clear_set_aside :
  assert property (@(posedge clk) disable iff (!rst_n) io_clear_valid |-> int'(io_clear_line) >= POOL);

  // one line per home id
  a_hid_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid_reg |-> $onehot0(dat_match));

  // a taken flit waits in the input register until the write port takes it
  logic dat_fire;
  assign dat_fire = dat_valid_reg && wr_grant[WR_DAT];

  a_dat_stage_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && dat_ready |=> dat_valid_reg && dat_flit_reg == $past(
      dat_flit
  ));
  a_dat_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid_reg && !dat_fire |=> dat_valid_reg && $stable(
      dat_flit_reg
  ));
  a_dat_stage_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dat_valid && dat_ready) && (!dat_valid_reg || dat_fire) |=> !dat_valid_reg);
  a_dat_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> dat_ready == (!dat_valid_reg || wr_grant[WR_DAT]));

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
      dat_fire && (|dat_match) &&
          dat_flit_reg[`BZ_DAT_OP] != `BZ_DAT_ATOMIC_DATA |->
          wr_en && wr_half == {dat_line_seen, dat_flit_reg[`BZ_DAT_BEAT]});
  a_io_write_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      io_write_valid && io_write_ready |-> wr_en && wr_half == {io_write_line, io_write_beat} && wr_be == io_write_strb);
  a_atomic_write_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_write_valid && atomic_write_ready |-> wr_en && wr_half == {atomic_write_line, atomic_write_beat} && wr_be == atomic_write_strb);
  a_dat_evt_last_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_fire && (|dat_match) |=> dat_evt_valid && dat_evt_last == $past(
      dat_flit_reg[`BZ_DAT_LAST]
  ));
  a_dat_evt_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) dat_evt_valid |-> $past(
      dat_fire && (|dat_match)
  ));
  c_dat_keeps_bytes :
  cover property (@(posedge clk) disable iff (!rst_n)
      dat_fire && wr_en && wr_be != '0 && wr_be != '1);
  c_dat_waits_for_port :
  cover property (@(posedge clk) disable iff (!rst_n) dat_valid_reg && !wr_grant[WR_DAT]);

  // a dropped flit reports its own node and hid
  a_dat_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_fire && !(|dat_match) |=> dat_err && dat_err_node == $past(
      dat_flit_reg[`BZ_DAT_NODE]
  ) && dat_err_hid == $past(
      dat_flit_reg[`BZ_DAT_HID]
  ));

  // a read-out beat is marked err only for a failed fill of its own half since the line was taken
  logic [2*LINES-1:0] fill_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_failed <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (take_vec[i] || (io_clear_valid && int'(io_clear_line) == i))
          fill_failed[2*i+:2] <= 2'b00;
      end
      if (buffer_write_valid && buffer_write_ready && buffer_write_err)
        fill_failed[{buffer_write_line, buffer_write_beat}] <= 1'b1;
    end
  end

  a_out_err_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_read |-> out_err == (out_job_err || fill_failed[out_half]));

endmodule

bind bz_data_buf bz_data_buf_chk #(
    .LINES(LINES),
    .POOL (POOL)
) u_data_buf_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .take_db_line_valid     (take_db_line_valid),
    .take_db_line_ready     (take_db_line_ready),
    .take_db_line_fixed     (take_db_line_fixed),
    .take_db_line_fixed_line(take_db_line_fixed_line),
    .take_db_line_line      (take_db_line_line),
    .recall_db_line_valid   (recall_db_line_valid),
    .recall_db_line_ready   (recall_db_line_ready),
    .recall_db_line_line    (recall_db_line_line),
    .dat_valid              (dat_valid),
    .dat_ready              (dat_ready),
    .dat_flit               (dat_flit),
    .dat_valid_reg          (dat_valid_reg),
    .dat_flit_reg           (dat_flit_reg),
    .send_data_valid        (send_data_valid),
    .send_data_ready        (send_data_ready),
    .send_data_line         (send_data_line),
    .send_data_header       (send_data_header),
    .release_valid          (release_valid),
    .release_line           (release_line),
    .recall_release_valid   (recall_release_valid),
    .recall_release_line    (recall_release_line),
    .m_dat_valid            (m_dat_valid),
    .m_dat_ready            (m_dat_ready),
    .m_dat_flit             (m_dat_flit),
    .buffer_write_valid     (buffer_write_valid),
    .buffer_write_ready     (buffer_write_ready),
    .buffer_write_line      (buffer_write_line),
    .buffer_write_beat      (buffer_write_beat),
    .buffer_write_data      (buffer_write_data),
    .buffer_write_err       (buffer_write_err),
    .buffer_read_valid      (buffer_read_valid),
    .buffer_read_ready      (buffer_read_ready),
    .buffer_read_line       (buffer_read_line),
    .buffer_read_beat       (buffer_read_beat),
    .buffer_read_release    (buffer_read_release),
    .buffer_read_rvalid     (buffer_read_rvalid),
    .io_write_valid         (io_write_valid),
    .io_write_ready         (io_write_ready),
    .io_write_line          (io_write_line),
    .io_write_beat          (io_write_beat),
    .io_write_data          (io_write_data),
    .io_write_strb          (io_write_strb),
    .io_clear_valid         (io_clear_valid),
    .io_clear_line          (io_clear_line),
    .io_read_valid          (io_read_valid),
    .io_read_ready          (io_read_ready),
    .io_read_line           (io_read_line),
    .io_read_rvalid         (io_read_rvalid),
    .io_release_valid       (io_release_valid),
    .io_release_line        (io_release_line),
    .atomic_read_valid      (atomic_read_valid),
    .atomic_read_ready      (atomic_read_ready),
    .atomic_read_line       (atomic_read_line),
    .atomic_read_rvalid     (atomic_read_rvalid),
    .atomic_write_valid     (atomic_write_valid),
    .atomic_write_ready     (atomic_write_ready),
    .atomic_write_line      (atomic_write_line),
    .atomic_write_beat      (atomic_write_beat),
    .atomic_write_data      (atomic_write_data),
    .atomic_write_strb      (atomic_write_strb),
    .free_lines             (free_lines),
    .free_reg               (u_lines.free_reg),
    .dat_match              (dat_match),
    .out_in_ready           (out_in_ready),
    .out_push               (out_pending_reg),
    .wr_grant               (wr_grant),
    .rd_grant               (rd_grant),
    .wr_en                  (wr_en),
    .wr_half                (wr_half),
    .wr_be                  (wr_be),
    .dat_evt_valid          (dat_evt_valid),
    .dat_evt_last           (dat_evt_last),
    .dat_err                (dat_err),
    .dat_err_node           (dat_err_node),
    .dat_err_hid            (dat_err_hid),
    .take_vec               (take_vec),
    .out_read               (rd_fire[RD_OUT]),
    .out_half               (out_half),
    .out_job_err            (send_data_job_header[`BZ_DAT_ERR]),
    .out_err                (out_header[`BZ_DAT_ERR])
);
