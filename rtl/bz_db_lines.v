`include "bz_defs.vh"

module bz_db_lines #(
    parameter IO_LINES = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                 tdb_valid,
    output wire                 tdb_ready,
    input  wire [`BZ_HID_W-1:0] tdb_hid,
    input  wire                 tdb_fixed,
    input  wire [ `BZ_DB_W-1:0] tdb_fixed_line,
    output wire [ `BZ_DB_W-1:0] tdb_line,
    input  wire                 rdb_valid,
    output wire                 rdb_ready,
    input  wire [`BZ_HID_W-1:0] rdb_hid,
    output wire [ `BZ_DB_W-1:0] rdb_line,

    input wire                rel_valid,
    input wire [`BZ_DB_W-1:0] rel_line,
    input wire                rrel_valid,
    input wire [`BZ_DB_W-1:0] rrel_line,
    input wire                br_free,
    input wire [`BZ_DB_W-1:0] br_line,
    input wire                iorel_valid,
    input wire [`BZ_DB_W-1:0] iorel_line,
    input wire                ioclr_valid,
    input wire [`BZ_DB_W-1:0] ioclr_line,
    input wire                tro_push,
    input wire [`BZ_DB_W-1:0] tro_line,
    input wire                tj_pop,
    input wire [`BZ_DB_W-1:0] tj_line,

    input  wire [`BZ_MHID_W-1:0] dat_mhid,
    output reg  [  `BZ_DB_N-1:0] dat_match,
    output reg  [  `BZ_DB_W-1:0] dat_line,
    output reg  [  `BZ_DB_N-1:0] take_vec,
    output wire [    `BZ_DB_W:0] free_lines
);

  localparam LINES = `BZ_DB_N;
  localparam POOL = LINES - IO_LINES;
  localparam COUNT_W = `BZ_DB_W + 1;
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

  reg     [    LINES-1:0] free_reg;
  reg     [    LINES-1:0] owned_reg;
  reg     [`BZ_HID_W-1:0] owner_reg      [0:LINES-1];
  reg     [    LINES-1:0] closing_reg;
  reg     [          1:0] readout_cnt_reg[0:LINES-1];
  reg     [  COUNT_W-1:0] free_count_reg;
  reg                     tdb_ready_reg;
  reg                     rdb_ready_reg;
  reg     [ `BZ_DB_W-1:0] tdb_line_reg;
  reg     [ `BZ_DB_W-1:0] rdb_line_reg;
  reg     [    LINES-1:0] readout_busy;
  integer                 l;

  // a read-out queued in the cycle of a release holds the line too
  always @* begin
    for (l = 0; l < LINES; l = l + 1) begin
      readout_busy[l] = (readout_cnt_reg[l] != 2'd0) || (tro_push && (tro_line == l[`BZ_DB_W-1:0]));
    end
  end

  // readies and lines for the next cycle come from registers
  wire tdb_take = tdb_valid && tdb_ready_reg;
  wire tdb_pool_take = tdb_take && !tdb_fixed;
  wire rdb_take = rdb_valid && rdb_ready_reg;

  assign tdb_ready  = tdb_ready_reg;
  assign tdb_line   = tdb_line_reg;
  assign rdb_ready  = rdb_ready_reg;
  assign rdb_line   = rdb_line_reg;
  assign free_lines = free_count_reg;

  // inbound data lookup by home id
  integer m;

  always @* begin
    dat_line = {`BZ_DB_W{1'b0}};
    for (m = 0; m < LINES; m = m + 1) begin
      dat_match[m] = owned_reg[m] &&
          (dat_mhid == {{(`BZ_MHID_W - `BZ_HID_W) {1'b0}}, owner_reg[m]});
      if (dat_match[m]) begin
        dat_line = m[`BZ_DB_W-1:0];
      end
    end
  end

  // line takes and releases
  reg     [   LINES-1:0] release_vec;
  reg     [   LINES-1:0] disown_vec;
  reg     [   LINES-1:0] free_next;
  reg     [   LINES-1:0] release_due;
  reg     [   LINES-1:0] closing_next;
  reg     [ COUNT_W-1:0] free_count_next;
  reg     [         2:0] due_count;
  reg     [         1:0] take_count;
  reg     [`BZ_DB_W-1:0] low_next;
  reg     [`BZ_DB_W-1:0] high_next;
  integer                c;

  // a release counts now unless its line still has read-outs queued
  function automatic [2:0] due_now;
    input valid;
    input [`BZ_DB_W-1:0] line;
    input [LINES-1:0] busy;
    begin
      due_now = {2'b00, valid && !is_io(line) && !busy[line]};
    end
  endfunction

  always @* begin
    take_vec    = {LINES{1'b0}};
    release_vec = {LINES{1'b0}};
    disown_vec  = {LINES{1'b0}};
    if (tdb_pool_take) begin
      take_vec[tdb_line_reg] = 1'b1;
    end
    if (rdb_take) begin
      take_vec[rdb_line_reg] = 1'b1;
    end
    if (rel_valid) begin
      release_vec[rel_line] = 1'b1;
    end
    if (rrel_valid) begin
      release_vec[rrel_line] = 1'b1;
    end
    if (br_free) begin
      release_vec[br_line] = 1'b1;
    end
    if (iorel_valid) begin
      release_vec[iorel_line] = 1'b1;
    end
    if (ioclr_valid) begin
      disown_vec[ioclr_line] = 1'b1;
    end
    // A home id that takes a new line gives up any line it still owns, so inbound data for the
    // id finds one line only. That line can be a set-aside line, a pool line handed to the i/o
    // port, or a recall line whose memory write has not read it yet.
    for (c = 0; c < LINES; c = c + 1) begin
      if ((tdb_take && owner_reg[c] == tdb_hid) || (rdb_take && owner_reg[c] == rdb_hid)) begin
        disown_vec[c] = 1'b1;
      end
    end
    disown_vec = disown_vec | release_vec;
    release_vec = release_vec & POOL_LINES;
    release_due = (closing_reg | release_vec) & ~readout_busy;
    closing_next = (closing_reg | release_vec) & readout_busy;
    free_next = (free_reg & ~take_vec) | release_due;

    // at most one closing line finishes its read-outs per cycle
    due_count = due_now(rel_valid, rel_line, readout_busy) +
        due_now(rrel_valid, rrel_line, readout_busy) + due_now(br_free, br_line, readout_busy) +
        due_now(iorel_valid, iorel_line, readout_busy) + {2'b00, |(closing_reg & ~readout_busy)};
    take_count = {1'b0, tdb_pool_take} + {1'b0, rdb_take};
    free_count_next = free_count_reg + {{(COUNT_W - 3) {1'b0}}, due_count} -
        {{(COUNT_W - 2) {1'b0}}, take_count};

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
      free_reg       <= POOL_LINES;
      free_count_reg <= POOL[COUNT_W-1:0];
      closing_reg    <= {LINES{1'b0}};
      tdb_ready_reg  <= 1'b0;
      rdb_ready_reg  <= 1'b0;
      tdb_line_reg   <= POOL_END - 1'b1;
      rdb_line_reg   <= {`BZ_DB_W{1'b0}};
    end else begin
      free_reg       <= free_next & POOL_LINES;
      free_count_reg <= free_count_next;
      closing_reg    <= closing_next;
      tdb_ready_reg  <= (free_count_next >= TRACKER_MIN);
      rdb_ready_reg  <= (free_count_next >= RECALL_MIN);
      tdb_line_reg   <= high_next;
      rdb_line_reg   <= low_next;
    end
  end

  // owners
  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {LINES{1'b0}};
    end else begin
      owned_reg <= (owned_reg & ~disown_vec) | take_vec |
          ((tdb_take && tdb_fixed) ? ({{(LINES - 1) {1'b0}}, 1'b1} << tdb_fixed_line) :
                                     {LINES{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (tdb_take) begin
      owner_reg[tdb_fixed?tdb_fixed_line : tdb_line_reg] <= tdb_hid;
    end
    if (rdb_take) begin
      owner_reg[rdb_line_reg] <= rdb_hid;
    end
  end

  // A release waits for queued read-outs of its line, so a line that is
  // written to memory and read out to the mesh at once is never reused early.
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < LINES; r = r + 1) begin
        readout_cnt_reg[r] <= 2'd0;
      end
    end else begin
      for (r = 0; r < LINES; r = r + 1) begin
        case ({
          tro_push && (tro_line == r[`BZ_DB_W-1:0]), tj_pop && (tj_line == r[`BZ_DB_W-1:0])
        })
          2'b10:   readout_cnt_reg[r] <= readout_cnt_reg[r] + 2'd1;
          2'b01:   readout_cnt_reg[r] <= readout_cnt_reg[r] - 2'd1;
          default: readout_cnt_reg[r] <= readout_cnt_reg[r];
        endcase
      end
    end
  end

endmodule
