`include "bz_defs.vh"

module bz_home_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                mem_write_valid,
    input logic                mem_write_ready,
    input logic [`BZ_DB_W-1:0] mem_write_line,
    input logic                recall_write_valid,
    input logic                recall_write_ready,
    input logic [`BZ_DB_W-1:0] recall_write_line,
    input logic                buffer_read_valid,
    input logic                buffer_read_ready,
    input logic [`BZ_DB_W-1:0] buffer_read_line,
    input logic                buffer_read_release,
    input logic                take_db_line_valid,
    input logic                take_db_line_ready,
    input logic                take_db_line_fixed,
    input logic [`BZ_DB_W-1:0] take_db_line_fixed_line,
    input logic                take_db_line_release_valid,
    input logic [`BZ_DB_W-1:0] take_db_line_release_line,
    input logic                recall_release_valid,
    input logic [`BZ_DB_W-1:0] recall_release_line,
    input logic                io_release_valid,
    input logic [`BZ_DB_W-1:0] io_release_line,
    input logic                io_clear_valid,
    input logic [`BZ_DB_W-1:0] io_clear_line,
    input logic                io_write_valid,
    input logic                io_write_ready,
    input logic [`BZ_DB_W-1:0] io_write_line,
    input logic                buffer_write_valid,
    input logic                buffer_write_ready,
    input logic [`BZ_DB_W-1:0] buffer_write_line,
    input logic                atomic_write_valid,
    input logic                atomic_write_ready,
    input logic [`BZ_DB_W-1:0] atomic_write_line,
    input logic                        trk_line_wr,
    input logic [    `BZ_TRK_BITS-1:0] trk_line_idx,
    input logic [`BZ_SLICE_ADDR_W-1:0] trk_line,
    input logic [       `BZ_TRK_N-1:0] trk_wb_owed,
    input logic                        recall_job_valid,
    input logic                        recall_job_ready,
    input logic [        `BZ_LA_W-1:0] recall_job_la
);

  localparam int LINES = `BZ_DB_N;

  wire mem_write_take = mem_write_valid && mem_write_ready;
  wire recall_write_take = recall_write_valid && recall_write_ready;
  wire buffer_read_fire = buffer_read_valid && buffer_read_ready;

  // memory-port reads still owed per data-buffer line
  logic [1:0] owed[LINES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LINES; l++) owed[l] <= 2'd0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if ((mem_write_take && int'(mem_write_line) == l) || (recall_write_take && int'(recall_write_line) == l))
          owed[l] <= 2'd2;
        else if (buffer_read_fire && int'(buffer_read_line) == l) owed[l] <= owed[l] - 2'd1;
      end
    end
  end

  // handed over only when idle, read only when owed
  a_write_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mem_write_take || owed[mem_write_line] == 2'd0) && (!recall_write_take || owed[recall_write_line] == 2'd0) &&
      !(mem_write_take && recall_write_take && mem_write_line == recall_write_line));
  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_fire |-> owed[buffer_read_line] != 2'd0);
  a_release_on_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read_fire && buffer_read_release |-> owed[buffer_read_line] == 2'd1);

  // no line is released, cleared, reserved or written while the memory port still reads it
  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!take_db_line_release_valid || owed[take_db_line_release_line] == 2'd0) && (!recall_release_valid || owed[recall_release_line] == 2'd0) &&
      (!io_release_valid || owed[io_release_line] == 2'd0));
  a_clear_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) io_clear_valid |-> owed[io_clear_line] == 2'd0);
  a_reserve_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_db_line_valid && take_db_line_ready && take_db_line_fixed |-> owed[take_db_line_fixed_line] == 2'd0);
  a_write_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(io_write_valid && io_write_ready) || owed[io_write_line] == 2'd0) &&
      (!(buffer_write_valid && buffer_write_ready) || owed[buffer_write_line] == 2'd0) &&
      (!(atomic_write_valid && atomic_write_ready) || owed[atomic_write_line] == 2'd0));

  // A recall snoop never leaves for a line whose WriteBack owes SendData or WbData, because the
  // owner could then give the data to the recall and never answer the SendData.
  logic [`BZ_SLICE_ADDR_W-1:0] trk_lines[`BZ_TRK_N];
  logic                        recall_meets_writeback;

  always_ff @(posedge clk) begin
    if (trk_line_wr) trk_lines[trk_line_idx] <= trk_line;
  end

  always_comb begin
    recall_meets_writeback = 1'b0;
    for (int t = 0; t < `BZ_TRK_N; t++) begin
      if (trk_wb_owed[t] && trk_lines[t] == recall_job_la[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W])
        recall_meets_writeback = 1'b1;
    end
  end

  a_recall_after_writeback_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      recall_job_valid && recall_job_ready |-> !recall_meets_writeback);

endmodule

bind bz_home bz_home_chk u_home_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mem_write_valid        (mem_write_valid),
    .mem_write_ready        (mem_write_ready),
    .mem_write_line         (mem_write_line),
    .recall_write_valid     (recall_write_valid),
    .recall_write_ready     (recall_write_ready),
    .recall_write_line      (recall_write_line),
    .buffer_read_valid      (buffer_read_valid),
    .buffer_read_ready      (buffer_read_ready),
    .buffer_read_line       (buffer_read_line),
    .buffer_read_release    (buffer_read_release),
    .take_db_line_valid     (take_db_line_valid),
    .take_db_line_ready     (take_db_line_ready),
    .take_db_line_fixed     (take_db_line_fixed),
    .take_db_line_fixed_line(take_db_line_fixed_line),
    .take_db_line_release_valid (take_db_line_release_valid),
    .take_db_line_release_line  (take_db_line_release_line),
    .recall_release_valid   (recall_release_valid),
    .recall_release_line    (recall_release_line),
    .io_release_valid       (io_release_valid),
    .io_release_line        (io_release_line),
    .io_clear_valid         (io_clear_valid),
    .io_clear_line          (io_clear_line),
    .io_write_valid         (io_write_valid),
    .io_write_ready         (io_write_ready),
    .io_write_line          (io_write_line),
    .buffer_write_valid     (buffer_write_valid),
    .buffer_write_ready     (buffer_write_ready),
    .buffer_write_line      (buffer_write_line),
    .atomic_write_valid     (atomic_write_valid),
    .atomic_write_ready     (atomic_write_ready),
    .atomic_write_line      (atomic_write_line),
    .trk_line_wr            (u_tracker.line_wr),
    .trk_line_idx           (u_tracker.alloc_idx_reg),
    .trk_line               (u_tracker.dispatch_slice_addr),
    .trk_wb_owed            (u_tracker.entry_wb_owed),
    .recall_job_valid       (recall_job_valid),
    .recall_job_ready       (recall_job_ready),
    .recall_job_la          (recall_job_la)
);
