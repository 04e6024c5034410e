`include "bz_defs.vh"

module bz_db_lines_fv (
    input wire clk,

    input wire tdb_valid,
    input wire [`BZ_HID_W-1:0] tdb_hid,
    input wire tdb_fixed,
    input wire [`BZ_DB_W-1:0] tdb_fixed_line,
    input wire rdb_valid,
    input wire [`BZ_HID_W-1:0] rdb_hid,
    input wire dat_valid,
    input wire [`BZ_DAT_W-1:0] dat_flit,
    input wire tro_valid,
    input wire [`BZ_DB_W-1:0] tro_line,
    input wire [`BZ_DAT_W-1:0] tro_hdr,
    input wire rel_valid,
    input wire [`BZ_DB_W-1:0] rel_line,
    input wire rrel_valid,
    input wire [`BZ_DB_W-1:0] rrel_line,
    input wire m_dat_ready,
    input wire bw_valid,
    input wire [`BZ_DB_W-1:0] bw_line,
    input wire bw_beat,
    input wire [`BZ_DATA_W-1:0] bw_data,
    input wire bw_err,
    input wire br_valid,
    input wire [`BZ_DB_W-1:0] br_line,
    input wire br_beat,
    input wire br_release,
    input wire iow_valid,
    input wire [`BZ_DB_W-1:0] iow_line,
    input wire iow_beat,
    input wire [`BZ_DATA_W-1:0] iow_data,
    input wire [`BZ_STRB_W-1:0] iow_strb,
    input wire ioclr_valid,
    input wire [`BZ_DB_W-1:0] ioclr_line,
    input wire ior_valid,
    input wire [`BZ_DB_W-1:0] ior_line,
    input wire ior_beat,
    input wire iorel_valid,
    input wire [`BZ_DB_W-1:0] iorel_line,
    input wire atr_valid,
    input wire [`BZ_DB_W-1:0] atr_line,
    input wire atr_beat,
    input wire atw_valid,
    input wire [`BZ_DB_W-1:0] atw_line,
    input wire atw_beat,
    input wire [`BZ_DATA_W-1:0] atw_data,
    input wire [`BZ_STRB_W-1:0] atw_strb
);

  localparam LINES = `BZ_DB_N;
  localparam IO_LINES = `BZ_DB_N - `BZ_DB_IO_BASE;
  localparam POOL = LINES - IO_LINES;
  localparam DB_W = `BZ_DB_W;
  localparam HDR_W = `BZ_DAT_W - `BZ_DATA_W;
  localparam [LINES-1:0] POOL_LINES = {{IO_LINES{1'b0}}, {POOL{1'b1}}};

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire tdb_ready;
  wire [DB_W-1:0] tdb_line;
  wire rdb_ready;
  wire [DB_W-1:0] rdb_line;
  wire dat_ready;
  wire dat_evt_valid;
  wire [`BZ_HID_W-1:0] dat_evt_hid;
  wire [`BZ_DATOP_W-1:0] dat_evt_op;
  wire [`BZ_AGENT_W-1:0] dat_evt_node;
  wire dat_evt_last;
  wire [127:0] dat_evt_data0;
  wire dat_err;
  wire [`BZ_AGENT_W-1:0] dat_err_node;
  wire [`BZ_MHID_W-1:0] dat_err_hid;
  wire tro_ready;
  wire m_dat_valid;
  wire [`BZ_DAT_W-1:0] m_dat_flit;
  wire bw_ready;
  wire br_ready;
  wire br_rvalid;
  wire [`BZ_DATA_W-1:0] br_data;
  wire [`BZ_STRB_W-1:0] br_strb;
  wire iow_ready;
  wire ior_ready;
  wire ior_rvalid;
  wire [`BZ_DATA_W-1:0] ior_data;
  wire atr_ready;
  wire atr_rvalid;
  wire [`BZ_DATA_W-1:0] atr_data;
  wire atw_ready;
  wire [DB_W:0] free_lines;

  bz_data_buf #(
      .IO_LINES(IO_LINES)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .tdb_valid     (tdb_valid),
      .tdb_ready     (tdb_ready),
      .tdb_hid       (tdb_hid),
      .tdb_fixed     (tdb_fixed),
      .tdb_fixed_line(tdb_fixed_line),
      .tdb_line      (tdb_line),
      .rdb_valid     (rdb_valid),
      .rdb_ready     (rdb_ready),
      .rdb_hid       (rdb_hid),
      .rdb_line      (rdb_line),
      .dat_valid     (dat_valid),
      .dat_ready     (dat_ready),
      .dat_flit      (dat_flit),
      .dat_evt_valid (dat_evt_valid),
      .dat_evt_hid   (dat_evt_hid),
      .dat_evt_op    (dat_evt_op),
      .dat_evt_node  (dat_evt_node),
      .dat_evt_last  (dat_evt_last),
      .dat_evt_data0 (dat_evt_data0),
      .dat_err       (dat_err),
      .dat_err_node  (dat_err_node),
      .dat_err_hid   (dat_err_hid),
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
      .bw_err        (bw_err),
      .br_valid      (br_valid),
      .br_ready      (br_ready),
      .br_line       (br_line),
      .br_beat       (br_beat),
      .br_release    (br_release),
      .br_rvalid     (br_rvalid),
      .br_data       (br_data),
      .br_strb       (br_strb),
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
      .ior_beat      (ior_beat),
      .ior_rvalid    (ior_rvalid),
      .ior_data      (ior_data),
      .iorel_valid   (iorel_valid),
      .iorel_line    (iorel_line),
      .atr_valid     (atr_valid),
      .atr_ready     (atr_ready),
      .atr_line      (atr_line),
      .atr_beat      (atr_beat),
      .atr_rvalid    (atr_rvalid),
      .atr_data      (atr_data),
      .atw_valid     (atw_valid),
      .atw_ready     (atw_ready),
      .atw_line      (atw_line),
      .atw_beat      (atw_beat),
      .atw_data      (atw_data),
      .atw_strb      (atw_strb),
      .free_lines    (free_lines)
  );

  // design state
  wire [LINES-1:0] free = u_buf.u_lines.free_reg;
  wire [LINES-1:0] closing = u_buf.u_lines.closing_reg;
  wire [LINES-1:0] take_vec = u_buf.u_lines.take_vec;
  wire [DB_W:0] free_count = u_buf.u_lines.free_count_reg;
  wire tdb_pool_take = u_buf.u_lines.tdb_pool_take;
  wire rdb_take = u_buf.u_lines.rdb_take;
  wire br_free = u_buf.u_lines.br_free;
  wire tro_push = tro_valid && tro_ready;
  wire tj_pop = u_buf.tj_ready;
  wire [DB_W-1:0] tj_line = u_buf.tj_line;
  wire tj_head_valid = u_buf.u_tj.head_valid_reg;
  wire [DB_W-1:0] tj_head_line = u_buf.u_tj.head_data_reg[DB_W+HDR_W-1-:DB_W];
  wire tj_body_valid = u_buf.u_tj.body_count_reg != 0;
  wire [DB_W-1:0] tj_body_line = u_buf.u_tj.body_mem[0][DB_W+HDR_W-1-:DB_W];

  wire [LINES-1:0] owned = u_buf.u_lines.owned_reg;
  reg [`BZ_HID_W-1:0] owner[0:LINES-1];
  reg owner_clash;
  integer m;
  integer o;
  always @* begin
    owner_clash = 1'b0;
    for (m = 0; m < LINES; m = m + 1) begin
      for (o = 0; o < LINES; o = o + 1) begin
        if (m != o && owned[m] && owned[o] && owner[m] == owner[o]) owner_clash = 1'b1;
      end
    end
  end

  reg [1:0] readout_count[0:LINES-1];
  integer n;
  always @* begin
    for (n = 0; n < LINES; n = n + 1) begin
      readout_count[n] = u_buf.u_lines.readout_cnt_reg[n];
      owner[n] = u_buf.u_lines.owner_reg[n];
    end
  end

  // lines handed out and not yet released
  reg [LINES-1:0] held;
  reg [LINES-1:0] release_set;
  always @* begin
    release_set = {LINES{1'b0}};
    if (rel_valid) release_set[rel_line] = 1'b1;
    if (rrel_valid) release_set[rrel_line] = 1'b1;
    if (br_free) release_set[br_line] = 1'b1;
    if (iorel_valid) release_set[iorel_line] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) held <= {LINES{1'b0}};
    else held <= (held & ~release_set) | take_vec;
  end

  // requesters read out and release only held lines, each release once
  always @* begin
    if (rst_n) begin
      if (rel_valid) assume (rel_line >= POOL || held[rel_line]);
      if (rrel_valid) assume (rrel_line >= POOL || held[rrel_line]);
      if (br_free) assume (br_line >= POOL || held[br_line]);
      if (iorel_valid) assume (iorel_line >= POOL || held[iorel_line]);
      if (rel_valid && rrel_valid) assume (rel_line != rrel_line);
      if (rel_valid && br_free) assume (rel_line != br_line);
      if (rel_valid && iorel_valid) assume (rel_line != iorel_line);
      if (rrel_valid && br_free) assume (rrel_line != br_line);
      if (rrel_valid && iorel_valid) assume (rrel_line != iorel_line);
      if (br_free && iorel_valid) assume (br_line != iorel_line);
      if (tro_valid) assume (tro_line >= POOL || held[tro_line]);
      if (tdb_valid && tdb_fixed) assume (tdb_fixed_line >= POOL);
      if (ioclr_valid) assume (ioclr_line >= POOL);
      if (tdb_valid) assume (tdb_hid < `BZ_TRK_N);
      if (rdb_valid) assume (rdb_hid >= `BZ_TRK_N);
    end
  end

  // properties
  reg [DB_W:0] free_popcount;
  reg [DB_W:0] tj_count[0:LINES-1];
  reg partition_ok;
  reg counts_ok;
  reg [DB_W:0] closing_idle;
  integer l;
  always @* begin
    free_popcount = {(DB_W + 1) {1'b0}};
    partition_ok = 1'b1;
    counts_ok = 1'b1;
    closing_idle = {(DB_W + 1) {1'b0}};
    for (l = 0; l < LINES; l = l + 1) begin
      free_popcount = free_popcount + free[l];
      if (l < POOL) begin
        if ({2'b00, free[l]} + {2'b00, held[l]} + {2'b00, closing[l]} != 3'd1) partition_ok = 1'b0;
      end else begin
        if (free[l] || held[l] || closing[l]) partition_ok = 1'b0;
      end
      tj_count[l] = {(DB_W + 1) {1'b0}};
      if (tj_head_valid && tj_head_line == l) tj_count[l] = tj_count[l] + 1'b1;
      if (tj_body_valid && tj_body_line == l) tj_count[l] = tj_count[l] + 1'b1;
      if (tj_count[l] != {{(DB_W - 1) {1'b0}}, readout_count[l]}) counts_ok = 1'b0;
      if (free[l] && readout_count[l] != 2'd0) counts_ok = 1'b0;
      if (closing[l] && readout_count[l] == 2'd0) closing_idle = closing_idle + 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      line_taken_free : assert ((take_vec & ~free) == {LINES{1'b0}});
      takes_differ : assert (!(tdb_pool_take && rdb_take && tdb_line == rdb_line));
      free_count_exact : assert (free_count == free_popcount);
      line_not_lost : assert (partition_ok);
      owner_unique : assert (!owner_clash);
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (counts_ok);
      assert (closing_idle <= 1);
      assert (u_buf.u_tj.body_rd_reg == 0 && u_buf.u_tj.body_wr_reg == 0);
      assert (u_buf.u_tj.body_count_reg <= 1);
      if (tj_body_valid) assert (tj_head_valid);
      if (u_buf.u_lines.rdb_ready_reg) assert (free_count >= 1);
      if (u_buf.u_lines.tdb_ready_reg) assert (free_count >= 3);
      assert (u_buf.u_tj.count_reg == tj_head_valid + u_buf.u_tj.body_count_reg);
      if (u_buf.u_tj.in_ready_reg) assert (u_buf.u_tj.count_reg != 2);
      if (free_count >= 1) assert (free[rdb_line]);
      if (free_count >= 3) assert (free[tdb_line] && tdb_line != rdb_line);
    end
  end

endmodule
