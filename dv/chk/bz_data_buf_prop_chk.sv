`include "bz_defs.vh"

module bz_data_buf_prop_chk #(
    parameter LINES = `BZ_DB_N,
    parameter POOL  = `BZ_DB_N
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    LINES-1:0] free,
    input logic [    LINES-1:0] closing,
    input logic [    LINES-1:0] take_vec,
    input logic [   `BZ_DB_W:0] free_count,
    input logic                 take_db_line_pool_take,
    input logic                 recall_db_line_take,
    input logic [ `BZ_DB_W-1:0] take_db_line_line,
    input logic [ `BZ_DB_W-1:0] recall_db_line_line,
    input logic                 release_valid,
    input logic [ `BZ_DB_W-1:0] release_line,
    input logic                 recall_release_valid,
    input logic [ `BZ_DB_W-1:0] recall_release_line,
    input logic                 buffer_read_free,
    input logic [ `BZ_DB_W-1:0] buffer_read_line,
    input logic                 io_release_valid,
    input logic [ `BZ_DB_W-1:0] io_release_line,
    input logic                 send_data_push,
    input logic [ `BZ_DB_W-1:0] send_data_line,
    input logic                 take_db_line_valid,
    input logic [`BZ_HID_W-1:0] take_db_line_hid,
    input logic                 recall_db_line_valid,
    input logic [`BZ_HID_W-1:0] recall_db_line_hid,
    input logic [    LINES-1:0] owned,
    input logic [`BZ_HID_W-1:0] owner                 [LINES]
);

  // lines handed out and not yet released
  logic [LINES-1:0] held;
  logic [LINES-1:0] release_set;
  logic partition_ok;

  always_comb begin
    release_set = '0;
    if (release_valid) release_set[release_line] = 1'b1;
    if (recall_release_valid) release_set[recall_release_line] = 1'b1;
    if (buffer_read_free) release_set[buffer_read_line] = 1'b1;
    if (io_release_valid) release_set[io_release_line] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= (held & ~release_set) | take_vec;
  end

  // owners of the owned lines
  logic owner_clash;

  always_comb begin
    owner_clash = 1'b0;
    for (int m = 0; m < LINES; m++) begin
      for (int o = 0; o < LINES; o++) begin
        if (m != o && owned[m] && owned[o] && owner[m] == owner[o]) owner_clash = 1'b1;
      end
    end
  end

  always_comb begin
    partition_ok = 1'b1;
    for (int l = 0; l < LINES; l++) begin
      if (l < POOL) begin
        if (int'(free[l]) + int'(held[l]) + int'(closing[l]) != 1) partition_ok = 1'b0;
      end else if (free[l] || held[l] || closing[l]) begin
        partition_ok = 1'b0;
      end
    end
  end

  // requesters read out and release only held lines, each release once
  a_env_readout_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_data_push |-> int'(send_data_line) >= POOL || held[send_data_line]);
  a_env_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!release_valid || int'(release_line) >= POOL || held[release_line]) &&
          (!recall_release_valid || int'(recall_release_line) >= POOL || held[recall_release_line]) &&
          (!buffer_read_free || int'(buffer_read_line) >= POOL || held[buffer_read_line]) &&
          (!io_release_valid || int'(io_release_line) >= POOL || held[io_release_line]));
  a_env_hid_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!take_db_line_valid || int'(take_db_line_hid) < `BZ_TRK_N) && (!recall_db_line_valid || int'(recall_db_line_hid) >= `BZ_TRK_N));

  // properties of the data-buffer proof
  a_line_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n) (take_vec & ~free) == '0);
  a_takes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take_db_line_pool_take && recall_db_line_take && take_db_line_line == recall_db_line_line));
  a_free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == $countones(free));
  a_line_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) partition_ok);
  // A recall entry may take a line while its last one still waits for its memory write, because
  // the entry is freed once the write is accepted, so the take has to end that ownership.
  a_owner_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_clash);

endmodule

bind bz_db_lines bz_data_buf_prop_chk #(
    .LINES(LINES),
    .POOL (POOL)
) u_data_buf_prop_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .free                  (free_reg),
    .closing               (closing_reg),
    .take_vec              (take_vec),
    .free_count            (free_count_reg),
    .take_db_line_pool_take(take_db_line_pool_take),
    .recall_db_line_take   (recall_db_line_take),
    .take_db_line_line     (take_db_line_line_reg),
    .recall_db_line_line   (recall_db_line_line_reg),
    .release_valid         (release_valid),
    .release_line          (release_line),
    .recall_release_valid  (recall_release_valid),
    .recall_release_line   (recall_release_line),
    .buffer_read_free      (buffer_read_free),
    .buffer_read_line      (buffer_read_line),
    .io_release_valid      (io_release_valid),
    .io_release_line       (io_release_line),
    .send_data_push        (send_data_push),
    .send_data_line        (send_data_line),
    .take_db_line_valid    (take_db_line_valid),
    .take_db_line_hid      (take_db_line_hid),
    .recall_db_line_valid  (recall_db_line_valid),
    .recall_db_line_hid    (recall_db_line_hid),
    .owned                 (owned_reg),
    .owner                 (owner_reg)
);
