`include "bz_defs.vh"

module bz_db_lines_fv (
    input wire clk,

    input wire take_db_line_valid,
    input wire [`BZ_HID_W-1:0] take_db_line_hid,
    input wire take_db_line_fixed,
    input wire [`BZ_DB_W-1:0] take_db_line_fixed_line,
    input wire recall_db_line_valid,
    input wire [`BZ_HID_W-1:0] recall_db_line_hid,
    input wire dat_valid,
    input wire [`BZ_DAT_W-1:0] dat_flit,
    input wire send_data_valid,
    input wire [`BZ_DB_W-1:0] send_data_line,
    input wire [`BZ_DAT_W-1:0] send_data_header,
    input wire release_valid,
    input wire [`BZ_DB_W-1:0] release_line,
    input wire recall_release_valid,
    input wire [`BZ_DB_W-1:0] recall_release_line,
    input wire m_dat_ready,
    input wire buffer_write_valid,
    input wire [`BZ_DB_W-1:0] buffer_write_line,
    input wire buffer_write_beat,
    input wire [`BZ_DATA_W-1:0] buffer_write_data,
    input wire buffer_write_err,
    input wire buffer_read_valid,
    input wire [`BZ_DB_W-1:0] buffer_read_line,
    input wire buffer_read_beat,
    input wire buffer_read_release,
    input wire io_write_valid,
    input wire [`BZ_DB_W-1:0] io_write_line,
    input wire io_write_beat,
    input wire [`BZ_DATA_W-1:0] io_write_data,
    input wire [`BZ_STRB_W-1:0] io_write_strb,
    input wire io_clear_valid,
    input wire [`BZ_DB_W-1:0] io_clear_line,
    input wire io_read_valid,
    input wire [`BZ_DB_W-1:0] io_read_line,
    input wire io_read_beat,
    input wire io_release_valid,
    input wire [`BZ_DB_W-1:0] io_release_line,
    input wire atomic_read_valid,
    input wire [`BZ_DB_W-1:0] atomic_read_line,
    input wire atomic_read_beat,
    input wire atomic_write_valid,
    input wire [`BZ_DB_W-1:0] atomic_write_line,
    input wire atomic_write_beat,
    input wire [`BZ_DATA_W-1:0] atomic_write_data,
    input wire [`BZ_STRB_W-1:0] atomic_write_strb
);

  localparam LINES = `BZ_DB_N;
  localparam IO_LINES = `BZ_DB_N - `BZ_DB_IO_BASE;
  localparam POOL = LINES - IO_LINES;
  localparam DB_W = `BZ_DB_W;
  localparam HEADER_W = `BZ_DAT_W - `BZ_DATA_W;
  localparam [LINES-1:0] POOL_LINES = {{IO_LINES{1'b0}}, {POOL{1'b1}}};

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire take_db_line_ready;
  wire [DB_W-1:0] take_db_line_line;
  wire recall_db_line_ready;
  wire [DB_W-1:0] recall_db_line_line;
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
  wire send_data_ready;
  wire m_dat_valid;
  wire [`BZ_DAT_W-1:0] m_dat_flit;
  wire buffer_write_ready;
  wire buffer_read_ready;
  wire buffer_read_rvalid;
  wire [`BZ_DATA_W-1:0] buffer_read_data;
  wire [`BZ_STRB_W-1:0] buffer_read_strb;
  wire io_write_ready;
  wire io_read_ready;
  wire io_read_rvalid;
  wire [`BZ_DATA_W-1:0] io_read_data;
  wire atomic_read_ready;
  wire atomic_read_rvalid;
  wire [`BZ_DATA_W-1:0] atomic_read_data;
  wire atomic_write_ready;
  wire [DB_W:0] free_lines;

  bz_data_buf #(
      .IO_LINES(IO_LINES)
  ) u_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .take_db_line_valid     (take_db_line_valid),
      .take_db_line_ready     (take_db_line_ready),
      .take_db_line_hid       (take_db_line_hid),
      .take_db_line_fixed     (take_db_line_fixed),
      .take_db_line_fixed_line(take_db_line_fixed_line),
      .take_db_line_line      (take_db_line_line),
      .recall_db_line_valid   (recall_db_line_valid),
      .recall_db_line_ready   (recall_db_line_ready),
      .recall_db_line_hid     (recall_db_line_hid),
      .recall_db_line_line    (recall_db_line_line),
      .dat_valid              (dat_valid),
      .dat_ready              (dat_ready),
      .dat_flit               (dat_flit),
      .dat_evt_valid          (dat_evt_valid),
      .dat_evt_hid            (dat_evt_hid),
      .dat_evt_op             (dat_evt_op),
      .dat_evt_node           (dat_evt_node),
      .dat_evt_last           (dat_evt_last),
      .dat_evt_data0          (dat_evt_data0),
      .dat_err                (dat_err),
      .dat_err_node           (dat_err_node),
      .dat_err_hid            (dat_err_hid),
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
      .buffer_read_data       (buffer_read_data),
      .buffer_read_strb       (buffer_read_strb),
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
      .io_read_beat           (io_read_beat),
      .io_read_rvalid         (io_read_rvalid),
      .io_read_data           (io_read_data),
      .io_release_valid       (io_release_valid),
      .io_release_line        (io_release_line),
      .atomic_read_valid      (atomic_read_valid),
      .atomic_read_ready      (atomic_read_ready),
      .atomic_read_line       (atomic_read_line),
      .atomic_read_beat       (atomic_read_beat),
      .atomic_read_rvalid     (atomic_read_rvalid),
      .atomic_read_data       (atomic_read_data),
      .atomic_write_valid     (atomic_write_valid),
      .atomic_write_ready     (atomic_write_ready),
      .atomic_write_line      (atomic_write_line),
      .atomic_write_beat      (atomic_write_beat),
      .atomic_write_data      (atomic_write_data),
      .atomic_write_strb      (atomic_write_strb),
      .free_lines             (free_lines)
  );

  // design state
  wire [LINES-1:0] free = u_buf.u_lines.free_reg;
  wire [LINES-1:0] closing = u_buf.u_lines.closing_reg;
  wire [LINES-1:0] take_vec = u_buf.u_lines.take_vec;
  wire [DB_W:0] free_count = u_buf.u_lines.free_count_reg;
  wire take_db_line_pool_take = u_buf.u_lines.take_db_line_pool_take;
  wire recall_db_line_take = u_buf.u_lines.recall_db_line_take;
  wire buffer_read_free = u_buf.u_lines.buffer_read_free;
  wire send_data_push = send_data_valid && send_data_ready;
  wire send_data_job_pop = u_buf.send_data_job_ready;
  wire [DB_W-1:0] send_data_job_line = u_buf.send_data_job_line;
  wire send_data_job_head_valid = u_buf.u_send_data_job.head_valid_reg;
  wire [DB_W-1:0] send_data_job_head_line = u_buf.u_send_data_job.head_data_reg[DB_W+HEADER_W-1-:DB_W];
  wire send_data_job_body_valid = u_buf.u_send_data_job.body_count_reg != 0;
  wire [DB_W-1:0] send_data_job_body_line = u_buf.u_send_data_job.body_mem[0][DB_W+HEADER_W-1-:DB_W];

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
      readout_count[n] = u_buf.u_lines.readout_count_reg[n];
      owner[n] = u_buf.u_lines.owner_reg[n];
    end
  end

  // lines handed out and not yet released
  reg [LINES-1:0] held;
  reg [LINES-1:0] release_set;
  always @* begin
    release_set = {LINES{1'b0}};
    if (release_valid) release_set[release_line] = 1'b1;
    if (recall_release_valid) release_set[recall_release_line] = 1'b1;
    if (buffer_read_free) release_set[buffer_read_line] = 1'b1;
    if (io_release_valid) release_set[io_release_line] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) held <= {LINES{1'b0}};
    else held <= (held & ~release_set) | take_vec;
  end

  // requesters read out and release only held lines, each release once
  always @* begin
    if (rst_n) begin
      if (release_valid) assume (release_line >= POOL || held[release_line]);
      if (recall_release_valid) assume (recall_release_line >= POOL || held[recall_release_line]);
      if (buffer_read_free) assume (buffer_read_line >= POOL || held[buffer_read_line]);
      if (io_release_valid) assume (io_release_line >= POOL || held[io_release_line]);
      if (release_valid && recall_release_valid) assume (release_line != recall_release_line);
      if (release_valid && buffer_read_free) assume (release_line != buffer_read_line);
      if (release_valid && io_release_valid) assume (release_line != io_release_line);
      if (recall_release_valid && buffer_read_free)
        assume (recall_release_line != buffer_read_line);
      if (recall_release_valid && io_release_valid) assume (recall_release_line != io_release_line);
      if (buffer_read_free && io_release_valid) assume (buffer_read_line != io_release_line);
      if (send_data_valid) assume (send_data_line >= POOL || held[send_data_line]);
      if (take_db_line_valid && take_db_line_fixed) assume (take_db_line_fixed_line >= POOL);
      if (io_clear_valid) assume (io_clear_line >= POOL);
      if (take_db_line_valid) assume (take_db_line_hid < `BZ_TRK_N);
      if (recall_db_line_valid) assume (recall_db_line_hid >= `BZ_TRK_N);
    end
  end

  // properties
  reg [DB_W:0] free_popcount;
  reg [DB_W:0] send_data_job_count[0:LINES-1];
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
      send_data_job_count[l] = {(DB_W + 1) {1'b0}};
      if (send_data_job_head_valid && send_data_job_head_line == l)
        send_data_job_count[l] = send_data_job_count[l] + 1'b1;
      if (send_data_job_body_valid && send_data_job_body_line == l)
        send_data_job_count[l] = send_data_job_count[l] + 1'b1;
      if (send_data_job_count[l] != {{(DB_W - 1) {1'b0}}, readout_count[l]}) counts_ok = 1'b0;
      if (free[l] && readout_count[l] != 2'd0) counts_ok = 1'b0;
      if (closing[l] && readout_count[l] == 2'd0) closing_idle = closing_idle + 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      line_taken_free : assert ((take_vec & ~free) == {LINES{1'b0}});
      takes_differ :
      assert (!(take_db_line_pool_take && recall_db_line_take && take_db_line_line == recall_db_line_line));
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
      assert (u_buf.u_send_data_job.body_rd_reg == 0 && u_buf.u_send_data_job.body_wr_reg == 0);
      assert (u_buf.u_send_data_job.body_count_reg <= 1);
      if (send_data_job_body_valid) assert (send_data_job_head_valid);
      if (u_buf.u_lines.recall_db_line_ready_reg) assert (free_count >= 1);
      if (u_buf.u_lines.take_db_line_ready_reg) assert (free_count >= 3);
      assert (u_buf.u_send_data_job.count_reg == send_data_job_head_valid + u_buf.u_send_data_job.body_count_reg);
      if (u_buf.u_send_data_job.in_ready_reg) assert (u_buf.u_send_data_job.count_reg != 2);
      if (free_count >= 1) assert (free[recall_db_line_line]);
      if (free_count >= 3)
        assert (free[take_db_line_line] && take_db_line_line != recall_db_line_line);
    end
  end

endmodule
