`include "bz_defs.vh"

module bz_db_lines #(
    parameter IO_LINES = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                 take_db_line_valid,
    output wire                 take_db_line_ready,
    input  wire [`BZ_HID_W-1:0] take_db_line_hid,
    input  wire                 take_db_line_fixed,
    input  wire [ `BZ_DB_W-1:0] take_db_line_fixed_line,
    output wire [ `BZ_DB_W-1:0] take_db_line_line,
    input  wire                 recall_db_line_valid,
    output wire                 recall_db_line_ready,
    input  wire [`BZ_HID_W-1:0] recall_db_line_hid,
    output wire [ `BZ_DB_W-1:0] recall_db_line_line,

    input wire                release_valid,
    input wire [`BZ_DB_W-1:0] release_line,
    input wire                recall_release_valid,
    input wire [`BZ_DB_W-1:0] recall_release_line,
    input wire                buffer_read_free,
    input wire [`BZ_DB_W-1:0] buffer_read_line,
    input wire                io_release_valid,
    input wire [`BZ_DB_W-1:0] io_release_line,
    input wire                io_clear_valid,
    input wire [`BZ_DB_W-1:0] io_clear_line,
    input wire                send_data_push,
    input wire [`BZ_DB_W-1:0] send_data_line,
    input wire                send_data_job_pop,
    input wire [`BZ_DB_W-1:0] send_data_job_line,

    input  wire [`BZ_MHID_W-1:0] dat_flit_hid,
    output reg  [  `BZ_DB_N-1:0] dat_match,
    output reg  [  `BZ_DB_W-1:0] dat_line,
    output reg  [  `BZ_DB_N-1:0] take_vec,
    output wire [    `BZ_DB_W:0] free_lines
);

  localparam LINES = `BZ_DB_N;
  localparam POOL = LINES - IO_LINES;
  localparam COUNT_W = `BZ_DB_W + 1;
  localparam READOUT_COUNT_W = 2;
  localparam DUE_COUNT_W = 3;
  localparam TAKE_COUNT_W = 2;
  localparam [COUNT_W-1:0] TRACKER_MIN = 3;
  localparam [COUNT_W-1:0] RECALL_MIN = 1;
  localparam [`BZ_DB_W-1:0] POOL_END = POOL[`BZ_DB_W-1:0];
  localparam [LINES-1:0] POOL_LINES = {{IO_LINES{1'b0}}, {POOL{1'b1}}};

  function automatic is_io;
    input [`BZ_DB_W-1:0] line;
    begin
      is_io = (IO_LINES > 0) && (line >= POOL_END);
    end
  endfunction

  reg     [          LINES-1:0] free_reg;
  reg     [          LINES-1:0] owned_reg;
  reg     [      `BZ_HID_W-1:0] owner_reg                [0:LINES-1];
  reg     [          LINES-1:0] closing_reg;
  reg     [READOUT_COUNT_W-1:0] readout_count_reg        [0:LINES-1];
  reg     [        COUNT_W-1:0] free_count_reg;
  reg                           take_db_line_ready_reg;
  reg                           recall_db_line_ready_reg;
  reg     [       `BZ_DB_W-1:0] take_db_line_line_reg;
  reg     [       `BZ_DB_W-1:0] recall_db_line_line_reg;
  reg     [          LINES-1:0] readout_busy;
  integer                       l;

  // a read-out queued in the cycle of a release holds the line too
  always @* begin
    for (l = 0; l < LINES; l = l + 1) begin
      readout_busy[l] = (readout_count_reg[l] != {READOUT_COUNT_W{1'b0}}) || (send_data_push && (send_data_line == l[`BZ_DB_W-1:0]));
    end
  end

  // readies and lines for the next cycle come from registers
  wire take_db_line_take = take_db_line_valid && take_db_line_ready_reg;
  wire take_db_line_pool_take = take_db_line_take && !take_db_line_fixed;
  wire recall_db_line_take = recall_db_line_valid && recall_db_line_ready_reg;

  assign take_db_line_ready = take_db_line_ready_reg;
  assign take_db_line_line = take_db_line_line_reg;
  assign recall_db_line_ready = recall_db_line_ready_reg;
  assign recall_db_line_line = recall_db_line_line_reg;
  assign free_lines = free_count_reg;

  // inbound data lookup by home id
  integer m;

  always @* begin
    dat_line = {`BZ_DB_W{1'b0}};
    for (m = 0; m < LINES; m = m + 1) begin
      dat_match[m] = owned_reg[m] &&
          (dat_flit_hid == {{(`BZ_MHID_W - `BZ_HID_W) {1'b0}}, owner_reg[m]});
      if (dat_match[m]) begin
        dat_line = m[`BZ_DB_W-1:0];
      end
    end
  end

  // line takes and releases
  reg     [       LINES-1:0] release_vec;
  reg     [       LINES-1:0] disown_vec;
  reg     [       LINES-1:0] free_next;
  reg     [       LINES-1:0] release_due;
  reg     [       LINES-1:0] closing_next;
  reg     [     COUNT_W-1:0] free_count_next;
  reg     [ DUE_COUNT_W-1:0] due_count;
  reg     [TAKE_COUNT_W-1:0] take_count;
  reg     [    `BZ_DB_W-1:0] low_next;
  reg     [    `BZ_DB_W-1:0] high_next;
  integer                    c;

  // a release counts now unless its line still has read-outs queued
  function automatic [DUE_COUNT_W-1:0] due_now;
    input valid;
    input [`BZ_DB_W-1:0] line;
    input [LINES-1:0] busy;
    begin
      due_now = {{(DUE_COUNT_W - 1) {1'b0}}, valid && !is_io(line) && !busy[line]};
    end
  endfunction

  always @* begin
    take_vec    = {LINES{1'b0}};
    release_vec = {LINES{1'b0}};
    disown_vec  = {LINES{1'b0}};
    if (take_db_line_pool_take) begin
      take_vec[take_db_line_line_reg] = 1'b1;
    end
    if (recall_db_line_take) begin
      take_vec[recall_db_line_line_reg] = 1'b1;
    end
    if (release_valid) begin
      release_vec[release_line] = 1'b1;
    end
    if (recall_release_valid) begin
      release_vec[recall_release_line] = 1'b1;
    end
    if (buffer_read_free) begin
      release_vec[buffer_read_line] = 1'b1;
    end
    if (io_release_valid) begin
      release_vec[io_release_line] = 1'b1;
    end
    if (io_clear_valid) begin
      disown_vec[io_clear_line] = 1'b1;
    end
    // A home id that takes a new line gives up any line it still owns, so inbound data for the
    // id finds one line only. That line can be a set-aside line, a pool line handed to the i/o
    // port, or a recall line whose memory write has not read it yet.
    for (c = 0; c < LINES; c = c + 1) begin
      if ((take_db_line_take && owner_reg[c] == take_db_line_hid) || (recall_db_line_take && owner_reg[c] == recall_db_line_hid)) begin
        disown_vec[c] = 1'b1;
      end
    end
    disown_vec = disown_vec | release_vec;
    release_vec = release_vec & POOL_LINES;
    release_due = (closing_reg | release_vec) & ~readout_busy;
    closing_next = (closing_reg | release_vec) & readout_busy;
    free_next = (free_reg & ~take_vec) | release_due;

    // at most one closing line finishes its read-outs per cycle
    due_count = due_now(release_valid, release_line, readout_busy) +
        due_now(recall_release_valid, recall_release_line, readout_busy) +
        due_now(buffer_read_free, buffer_read_line, readout_busy) +
        due_now(io_release_valid, io_release_line, readout_busy) +
        {{(DUE_COUNT_W - 1) {1'b0}}, |(closing_reg & ~readout_busy)};
    take_count = {1'b0, take_db_line_pool_take} + {1'b0, recall_db_line_take};
    free_count_next = free_count_reg + {{(COUNT_W - DUE_COUNT_W) {1'b0}}, due_count} -
        {{(COUNT_W - TAKE_COUNT_W) {1'b0}}, take_count};

    // recall takes the lowest free line, trackers the highest
    low_next = {`BZ_DB_W{1'b0}};
    high_next = {`BZ_DB_W{1'b0}};
    for (c = POOL - 1; c >= 0; c = c - 1) begin
      if (free_next[c]) begin
        low_next = c[`BZ_DB_W-1:0];
      end
    end
    for (c = 0; c < POOL; c = c + 1) begin
      if (free_next[c]) begin
        high_next = c[`BZ_DB_W-1:0];
      end
    end
  end

  // Trackers see a line only while three are free, so the recall engine
  // keeps one even when it takes another in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg                 <= POOL_LINES;
      free_count_reg           <= POOL[COUNT_W-1:0];
      closing_reg              <= {LINES{1'b0}};
      take_db_line_ready_reg   <= 1'b0;
      recall_db_line_ready_reg <= 1'b0;
      take_db_line_line_reg    <= POOL_END - 1'b1;
      recall_db_line_line_reg  <= {`BZ_DB_W{1'b0}};
    end else begin
      free_reg                 <= free_next & POOL_LINES;
      free_count_reg           <= free_count_next;
      closing_reg              <= closing_next;
      take_db_line_ready_reg   <= (free_count_next >= TRACKER_MIN);
      recall_db_line_ready_reg <= (free_count_next >= RECALL_MIN);
      take_db_line_line_reg    <= high_next;
      recall_db_line_line_reg  <= low_next;
    end
  end

  // owners
  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {LINES{1'b0}};
    end else begin
      owned_reg <= (owned_reg & ~disown_vec) | take_vec |
          ((take_db_line_take && take_db_line_fixed) ? ({{(LINES - 1) {1'b0}}, 1'b1} << take_db_line_fixed_line) :
                                     {LINES{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (take_db_line_take) begin
      owner_reg[take_db_line_fixed?take_db_line_fixed_line : take_db_line_line_reg] <= take_db_line_hid;
    end
    if (recall_db_line_take) begin
      owner_reg[recall_db_line_line_reg] <= recall_db_line_hid;
    end
  end

  // A release waits for queued read-outs of its line, so a line that is
  // written to memory and read out to the mesh at once is never reused early.
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < LINES; r = r + 1) begin
        readout_count_reg[r] <= {READOUT_COUNT_W{1'b0}};
      end
    end else begin
      for (r = 0; r < LINES; r = r + 1) begin
        case ({
          send_data_push && (send_data_line == r[`BZ_DB_W-1:0]),
          send_data_job_pop && (send_data_job_line == r[`BZ_DB_W-1:0])
        })
          2'b10:   readout_count_reg[r] <= readout_count_reg[r] + 1'b1;
          2'b01:   readout_count_reg[r] <= readout_count_reg[r] - 1'b1;
          default: readout_count_reg[r] <= readout_count_reg[r];
        endcase
      end
    end
  end

endmodule
