`include "bz_defs.vh"

module bz_sf_walk #(
    parameter STARVE_LIMIT = 16
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire lookup_present,

    // background read slot
    input  wire                    background_conflict,
    output wire                    background_fire,
    output wire                    background_walk,
    output wire [`BZ_SET_BITS-1:0] background_set,
    output wire [   `BZ_WAY_W-1:0] background_from,
    output wire                    force_slot,
    output wire                    force_next,

    // scrub
    input  wire                    scrub_enable,
    input  wire [            15:0] scrub_interval,
    output wire [`BZ_SET_BITS-1:0] scrub_set,

    // drain walk result at F2
    input wire                    result_valid,
    input wire [`BZ_SET_BITS-1:0] result_set,
    input wire [   `BZ_WAY_W-1:0] result_from,
    input wire                    result_err,
    /* verilator lint_off UNUSEDSIGNAL */
    // check bits and tree bits of the row are not read
    input wire [   `BZ_ROW_W-1:0] result_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BZ_GROUPS-1:0] drain_mask,

    // drain engine
    input  wire                        walk_start,
    output wire                        walk_end,
    output wire [    `BZ_SET_BITS-1:0] walk_set,
    output wire                        walk_hit_valid,
    input  wire                        walk_hit_ready,
    output wire [`BZ_SLICE_ADDR_W-1:0] walk_hit_slice_addr
);

  localparam SET_BITS = `BZ_SET_BITS;
  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam TAG_W = `BZ_TAG_W;
  localparam GAP_W = 16;
  localparam STARVE_W = 5;
  localparam HISTORY_W = 2;
  localparam [SET_BITS-1:0] SET_LAST = {SET_BITS{1'b1}};
  localparam [WAY_W-1:0] WAY_LAST = {WAY_W{1'b1}};
  localparam [SET_BITS-1:0] SET_ONE = 1;
  localparam [WAY_W-1:0] WAY_ONE = 1;
  localparam [STARVE_W-1:0] STARVE_MAX = STARVE_LIMIT - 1;

  // scrub cursor and spacing
  reg  [        SET_BITS-1:0] scrub_set_reg;
  reg  [           GAP_W-1:0] scrub_gap_reg;

  // walk issue cursor, expected result and hit register
  reg                         run_reg;
  reg  [        SET_BITS-1:0] issue_set_reg;
  reg  [           WAY_W-1:0] issue_way_reg;
  reg                         issue_all_reg;
  reg  [        SET_BITS-1:0] expect_set_reg;
  reg  [           WAY_W-1:0] expect_way_reg;
  reg                         expect_done_reg;
  reg                         end_reg;
  reg                         hit_valid_reg;
  reg  [`BZ_SLICE_ADDR_W-1:0] hit_slice_addr_reg;

  // slot arbitration, one starve count per read
  reg                         last_walk_reg;
  reg  [        STARVE_W-1:0] scrub_starve_reg;
  reg  [        STARVE_W-1:0] walk_starve_reg;
  reg  [       HISTORY_W-1:0] read_history_reg;
  reg                         force_reg;

  wire                        scrub_want;
  wire                        walk_want;
  wire                        scrub_due;
  wire                        walk_due;
  wire                        want;
  wire                        pick_walk;
  wire                        scrub_read;
  wire                        walk_read;
  wire                        scrub_starved;
  wire                        walk_starved;
  wire                        read_recent;

  assign scrub_want      = scrub_enable && (scrub_gap_reg == {GAP_W{1'b0}});
  assign walk_want       = run_reg && !issue_all_reg && !hit_valid_reg;
  assign scrub_due       = init_done && scrub_want;
  assign walk_due        = init_done && walk_want;
  assign want            = scrub_due || walk_due;
  assign pick_walk       = walk_want && (!scrub_want || !last_walk_reg);

  // the filter keeps lookup_ready low in a forced slot, so a forced read never meets a new lookup
  assign background_fire = want && (!lookup_present || force_reg) && !background_conflict;
  assign background_walk = pick_walk;
  assign background_set  = pick_walk ? issue_set_reg : scrub_set_reg;
  assign background_from = pick_walk ? issue_way_reg : {WAY_W{1'b0}};
  assign scrub_read      = background_fire && !pick_walk;
  assign walk_read       = background_fire && pick_walk;

  // Each read counts its own wait, so a read that has waited keeps its count through the other
  // read's slot. No slot is forced in the three cycles after a background read, so forced reads
  // start at least four cycles apart, which the bound on the F0 hold needs.
  assign scrub_starved   = scrub_due && (scrub_starve_reg == STARVE_MAX);
  assign walk_starved    = walk_due && (walk_starve_reg == STARVE_MAX);
  assign read_recent     = |read_history_reg;
  assign force_next      = (scrub_starved || walk_starved) && !background_fire && !read_recent;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_walk_reg    <= 1'b0;
      scrub_starve_reg <= {STARVE_W{1'b0}};
      walk_starve_reg  <= {STARVE_W{1'b0}};
      read_history_reg <= {HISTORY_W{1'b0}};
      force_reg        <= 1'b0;
    end else begin
      if (background_fire) last_walk_reg <= pick_walk;
      if (scrub_read || !scrub_due) begin
        scrub_starve_reg <= {STARVE_W{1'b0}};
      end else if (scrub_starve_reg != STARVE_MAX) begin
        scrub_starve_reg <= scrub_starve_reg + {{(STARVE_W - 1) {1'b0}}, 1'b1};
      end
      if (walk_read || !walk_due) begin
        walk_starve_reg <= {STARVE_W{1'b0}};
      end else if (walk_starve_reg != STARVE_MAX) begin
        walk_starve_reg <= walk_starve_reg + {{(STARVE_W - 1) {1'b0}}, 1'b1};
      end
      read_history_reg <= {read_history_reg[HISTORY_W-2:0], background_fire};
      force_reg        <= force_next;
    end
  end

  // scrub
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_set_reg <= {SET_BITS{1'b0}};
      scrub_gap_reg <= {GAP_W{1'b0}};
    end else if (background_fire && !pick_walk) begin
      scrub_set_reg <= scrub_set_reg + SET_ONE;
      scrub_gap_reg <= scrub_interval;
    end else if (scrub_gap_reg != {GAP_W{1'b0}}) begin
      scrub_gap_reg <= scrub_gap_reg - {{(GAP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // entries that name a masked agent
  localparam ENTRY_W = `BZ_ENT_W;
  localparam STATE_W = `BZ_ST_W;
  localparam STATE_LSB = `BZ_SHARERS_W;
  localparam GROUPS = `BZ_GROUPS;
  localparam AGENT_W = `BZ_AGENT_W;
  localparam GROUP_W = `BZ_GROUP_W;

  // The drain mask is held from the START write until the drain is stopped, which comes after the
  // walk ends, so the walk compares with a registered copy to keep the input off the hit path.
  reg  [    GROUPS-1:0] mask_reg;
  wire [      WAYS-1:0] result_match;
  wire [WAYS*TAG_W-1:0] result_tags;

  always @(posedge clk) begin
    mask_reg <= drain_mask;
  end

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_match
      wire [STATE_W-1:0] entry_state;
      wire [ GROUPS-1:0] entry_sharers;
      wire [ GROUPS-1:0] entry_groups;

      assign entry_state = result_row[w*ENTRY_W+STATE_LSB+:STATE_W];
      assign entry_sharers = result_row[w*ENTRY_W+:GROUPS];
      assign entry_groups = (entry_state == `BZ_ST_COARSE) ? entry_sharers[`BZ_SHARERS_VEC]
                          : (({{(GROUPS - 1) {1'b0}}, 1'b1} << entry_sharers[AGENT_W-1-:GROUP_W])
                          | ({{(GROUPS - 1) {1'b0}}, entry_sharers[`BZ_SHARERS_PTR1_V] && (entry_state == `BZ_ST_PTR)}
                             << entry_sharers[2*AGENT_W-1-:GROUP_W]));
      assign result_match[w] = (entry_state != `BZ_ST_INV) && (|(entry_groups & mask_reg));
      assign result_tags[w*TAG_W+:TAG_W] = result_row[w*ENTRY_W+STATE_LSB+STATE_W+:TAG_W];
    end
  endgenerate

  // first masked entry at or after the start way
  wire    [ WAYS-1:0] from_mask;
  wire    [ WAYS-1:0] found_vector;
  wire                found;
  reg     [WAY_W-1:0] found_way;
  integer             way_index;

  assign from_mask    = {WAYS{1'b1}} << result_from;
  assign found_vector = result_match & from_mask;
  assign found        = |found_vector;

  always @* begin
    found_way = {WAY_W{1'b0}};
    for (way_index = WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      if (found_vector[way_index]) begin
        found_way = way_index[WAY_W-1:0];
      end
    end
  end

  // results of reads issued before a redirect do not match the expected position and are dropped
  wire                result_take;
  wire                hit_free;
  wire                hit_load;
  wire                redirect;
  reg  [SET_BITS-1:0] redirect_set;
  reg  [   WAY_W-1:0] redirect_way;
  reg  [SET_BITS-1:0] expect_set_next;
  reg  [   WAY_W-1:0] expect_way_next;
  reg                 expect_done_next;

  assign result_take = result_valid && run_reg && !expect_done_reg && (result_set == expect_set_reg)
                  && (result_from == expect_way_reg);
  assign hit_free = !hit_valid_reg || walk_hit_ready;
  assign hit_load = result_take && !result_err && found && hit_free;
  assign redirect = result_take && (result_err || found) && !expect_done_next;

  always @* begin
    expect_set_next  = expect_set_reg;
    expect_way_next  = expect_way_reg;
    expect_done_next = expect_done_reg;
    if (result_take && !result_err) begin
      if (!found || (hit_free && (found_way == WAY_LAST))) begin
        expect_set_next  = result_set + SET_ONE;
        expect_way_next  = {WAY_W{1'b0}};
        expect_done_next = (result_set == SET_LAST);
      end else if (hit_free) begin
        expect_way_next = found_way + WAY_ONE;
      end else begin
        expect_way_next = found_way;
      end
    end
    redirect_set = expect_set_next;
    redirect_way = expect_way_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg         <= 1'b0;
      issue_set_reg   <= {SET_BITS{1'b0}};
      issue_way_reg   <= {WAY_W{1'b0}};
      issue_all_reg   <= 1'b0;
      expect_set_reg  <= {SET_BITS{1'b0}};
      expect_way_reg  <= {WAY_W{1'b0}};
      expect_done_reg <= 1'b0;
      end_reg         <= 1'b0;
    end else begin
      end_reg <= 1'b0;
      if (walk_start && !run_reg) begin
        run_reg         <= 1'b1;
        issue_set_reg   <= {SET_BITS{1'b0}};
        issue_way_reg   <= {WAY_W{1'b0}};
        issue_all_reg   <= 1'b0;
        expect_set_reg  <= {SET_BITS{1'b0}};
        expect_way_reg  <= {WAY_W{1'b0}};
        expect_done_reg <= 1'b0;
      end else if (run_reg) begin
        expect_set_reg  <= expect_set_next;
        expect_way_reg  <= expect_way_next;
        expect_done_reg <= expect_done_next;
        if (redirect) begin
          issue_set_reg <= redirect_set;
          issue_way_reg <= redirect_way;
          issue_all_reg <= 1'b0;
        end else if (background_fire && pick_walk) begin
          issue_set_reg <= issue_set_reg + SET_ONE;
          issue_way_reg <= {WAY_W{1'b0}};
          issue_all_reg <= (issue_set_reg == SET_LAST);
        end
        if (expect_done_reg && !hit_valid_reg) begin
          run_reg <= 1'b0;
          end_reg <= 1'b1;
        end
      end
    end
  end

  // hit register to the drain engine
  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg <= 1'b0;
    end else if (hit_load) begin
      hit_valid_reg <= 1'b1;
    end else if (walk_hit_ready) begin
      hit_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hit_load) begin
      hit_slice_addr_reg <= {result_tags[found_way*TAG_W+:TAG_W], result_set};
    end
  end

  assign force_slot          = force_reg;
  assign scrub_set           = scrub_set_reg;
  assign walk_end            = end_reg;
  assign walk_set            = expect_set_reg;
  assign walk_hit_valid      = hit_valid_reg;
  assign walk_hit_slice_addr = hit_slice_addr_reg;

endmodule
