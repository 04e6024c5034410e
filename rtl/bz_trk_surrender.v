`include "bz_defs.vh"

module bz_trk_surrender (
    input wire clk,
    input wire rst_n,

    // wbb = 1 answers, at most one per cycle
    input wire                        note_valid,
    input wire [     `BZ_AGENT_W-1:0] note_agent,
    input wire [`BZ_SLICE_ADDR_W-1:0] note_slice_addr,

    // lookups taken by the filter
    input wire                        lookup_take,
    input wire [     `BZ_AGENT_W-1:0] lookup_agent,
    input wire [`BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input wire                        lookup_own,
    input wire                        lookup_writeback,

    // filter stages of the lookup
    input  wire f1_valid,
    output wire f2_surrendered,
    input  wire f3_done
);

  localparam AGENTS = `BZ_AGENTS;
  localparam AGENT_W = `BZ_AGENT_W;
  localparam SLOTS = `BZ_SURR_N;
  localparam LINE_W = `BZ_SLICE_ADDR_W;
  localparam ROW_W = SLOTS * LINE_W;

  function automatic [SLOTS-1:0] lowest_of;
    input [SLOTS-1:0] vector;
    integer k;
    begin
      lowest_of = {SLOTS{1'b0}};
      for (k = SLOTS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest_of = {{(SLOTS - 1) {1'b0}}, 1'b1} << k;
      end
    end
  endfunction

  // one row of slot valid bits per agent
  reg  [AGENTS*SLOTS-1:0] valid_reg;

  // notes take the lowest free slot of their agent
  wire [       SLOTS-1:0] note_free = ~valid_reg[note_agent*SLOTS+:SLOTS];
  wire [       SLOTS-1:0] note_slot = lowest_of(note_free);
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire                    note_fire = note_valid && |note_free;
  wire                    note_drop = note_valid && !(|note_free);
  /* verilator lint_on UNUSEDSIGNAL */

  // taken lookup, still held here in its f1 cycle
  reg  [     AGENT_W-1:0] shadow_agent_reg;
  reg  [      LINE_W-1:0] shadow_line_reg;
  reg                     shadow_own_reg;
  reg                     shadow_writeback_reg;

  always @(posedge clk) begin
    if (lookup_take) begin
      shadow_agent_reg     <= lookup_agent;
      shadow_line_reg      <= lookup_slice_addr;
      shadow_own_reg       <= lookup_own;
      shadow_writeback_reg <= lookup_writeback;
    end
  end

  // lines, one register file per slot with one row per agent, so that the slot choice drives one
  // write enable and not the write mask of a shared row
  wire [SLOTS-1:0] note_write;
  wire [ROW_W-1:0] f2_row;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign note_write[s] = note_valid && note_slot[s];

      bz_ram_1r1w #(
          .WIDTH (LINE_W),
          .DEPTH (AGENTS),
          .ADDR_W(AGENT_W)
      ) u_line (
          .clk    (clk),
          .wr_en  (note_write[s]),
          .wr_addr(note_agent),
          .wr_data(note_slice_addr),
          .rd_en  (f1_valid),
          .rd_addr(shadow_agent_reg),
          .rd_data(f2_row[s*LINE_W+:LINE_W])
      );
    end
  endgenerate

  // f1: the row is read. A note written in this cycle leaves the old line in the read data and
  // sets its valid bit, so its slot is compared here instead of at f2.
  reg               f2_valid_reg;
  reg [AGENT_W-1:0] f2_agent_reg;
  reg [ LINE_W-1:0] f2_line_reg;
  reg               f2_writeback_reg;
  reg [  SLOTS-1:0] f2_bypass_mask_reg;
  reg               f2_bypass_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid && shadow_own_reg;
    end
  end

  always @(posedge clk) begin
    f2_agent_reg <= shadow_agent_reg;
    f2_line_reg <= shadow_line_reg;
    f2_writeback_reg <= shadow_writeback_reg;
    f2_bypass_mask_reg <= (note_valid && (note_agent == shadow_agent_reg)) ? note_slot : {SLOTS{1'b0}};
    f2_bypass_hit_reg <= note_slice_addr == shadow_line_reg;
  end

  // f2 compare, with the note of this cycle
  wire [SLOTS-1:0] f2_row_valid = valid_reg[f2_agent_reg*SLOTS+:SLOTS];
  wire f2_note_same = note_valid && (note_agent == f2_agent_reg) && (note_slice_addr == f2_line_reg);
  wire [SLOTS-1:0] f2_match;
  wire [SLOTS-1:0] f2_hit;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_match
      assign f2_match[s] = f2_row[s*LINE_W+:LINE_W] == f2_line_reg;
    end
  endgenerate

  assign f2_hit = {SLOTS{f2_valid_reg}} &
                  ((f2_row_valid & ~f2_bypass_mask_reg & f2_match) |
                   (f2_bypass_hit_reg ? f2_bypass_mask_reg : {SLOTS{1'b0}}) |
                   (f2_note_same ? note_slot : {SLOTS{1'b0}}));
  assign f2_surrendered = f2_writeback_reg && |f2_hit;

  // f3: a completed lookup clears every slot it hit
  reg               f3_valid_reg;
  reg [AGENT_W-1:0] f3_agent_reg;
  reg [  SLOTS-1:0] f3_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
    end
  end

  always @(posedge clk) begin
    f3_agent_reg <= f2_agent_reg;
    f3_hit_reg   <= f2_hit;
  end

  wire f3_clear = f3_valid_reg && f3_done;

  // valid bits. Each agent picks its own lowest free slot, so that the set terms wait neither for
  // the row select by note agent nor for a room term that fans out to every agent.
  wire [AGENTS*SLOTS-1:0] valid_clear;
  wire [AGENTS*SLOTS-1:0] valid_set;

  genvar a;
  generate
    for (a = 0; a < AGENTS; a = a + 1) begin : g_agent
      localparam [AGENT_W-1:0] AGENT = a;

      assign valid_clear[a*SLOTS+:SLOTS] = (f3_clear && (f3_agent_reg == AGENT)) ? f3_hit_reg : {SLOTS{1'b0}};
      assign valid_set[a*SLOTS+:SLOTS] = (note_valid && (note_agent == AGENT)) ? lowest_of(
          ~valid_reg[a*SLOTS+:SLOTS]
      ) : {SLOTS{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {(AGENTS * SLOTS) {1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~valid_clear) | valid_set;
    end
  end

endmodule
