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
    input logic                 tdb_pool_take,
    input logic                 rdb_take,
    input logic [ `BZ_DB_W-1:0] tdb_line,
    input logic [ `BZ_DB_W-1:0] rdb_line,
    input logic                 rel_valid,
    input logic [ `BZ_DB_W-1:0] rel_line,
    input logic                 rrel_valid,
    input logic [ `BZ_DB_W-1:0] rrel_line,
    input logic                 br_free,
    input logic [ `BZ_DB_W-1:0] br_line,
    input logic                 iorel_valid,
    input logic [ `BZ_DB_W-1:0] iorel_line,
    input logic                 tro_push,
    input logic [ `BZ_DB_W-1:0] tro_line,
    input logic                 tdb_valid,
    input logic [`BZ_HID_W-1:0] tdb_hid,
    input logic                 rdb_valid,
    input logic [`BZ_HID_W-1:0] rdb_hid,
    input logic [    LINES-1:0] owned,
    input logic [`BZ_HID_W-1:0] owner        [LINES]
);

  // lines handed out and not yet released
  logic [LINES-1:0] held;
  logic [LINES-1:0] release_set;
  logic partition_ok;

  always_comb begin
    release_set = '0;
    if (rel_valid) release_set[rel_line] = 1'b1;
    if (rrel_valid) release_set[rrel_line] = 1'b1;
    if (br_free) release_set[br_line] = 1'b1;
    if (iorel_valid) release_set[iorel_line] = 1'b1;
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
      tro_push |-> int'(tro_line) >= POOL || held[tro_line]);
  a_env_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rel_valid || int'(rel_line) >= POOL || held[rel_line]) &&
          (!rrel_valid || int'(rrel_line) >= POOL || held[rrel_line]) &&
          (!br_free || int'(br_line) >= POOL || held[br_line]) &&
          (!iorel_valid || int'(iorel_line) >= POOL || held[iorel_line]));
  a_env_hid_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tdb_valid || int'(tdb_hid) < `BZ_TRK_N) && (!rdb_valid || int'(rdb_hid) >= `BZ_TRK_N));

  // properties of the data-buffer proof
  a_line_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n) (take_vec & ~free) == '0);
  a_takes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tdb_pool_take && rdb_take && tdb_line == rdb_line));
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
    .clk          (clk),
    .rst_n        (rst_n),
    .free         (free_reg),
    .closing      (closing_reg),
    .take_vec     (take_vec),
    .free_count   (free_count_reg),
    .tdb_pool_take(tdb_pool_take),
    .rdb_take     (rdb_take),
    .tdb_line     (tdb_line_reg),
    .rdb_line     (rdb_line_reg),
    .rel_valid    (rel_valid),
    .rel_line     (rel_line),
    .rrel_valid   (rrel_valid),
    .rrel_line    (rrel_line),
    .br_free      (br_free),
    .br_line      (br_line),
    .iorel_valid  (iorel_valid),
    .iorel_line   (iorel_line),
    .tro_push     (tro_push),
    .tro_line     (tro_line),
    .tdb_valid    (tdb_valid),
    .tdb_hid      (tdb_hid),
    .rdb_valid    (rdb_valid),
    .rdb_hid      (rdb_hid),
    .owned        (owned_reg),
    .owner        (owner_reg)
);
