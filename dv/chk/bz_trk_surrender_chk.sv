`include "bz_defs.vh"

module bz_trk_surrender_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             note_valid,
    input logic [          `BZ_AGENT_W-1:0] note_agent,
    input logic [     `BZ_SLICE_ADDR_W-1:0] note_slice_addr,
    input logic                             note_fire,
    input logic                             lookup_take,
    input logic [          `BZ_AGENT_W-1:0] lookup_agent,
    input logic [     `BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input logic                             lookup_own,
    input logic                             lookup_writeback,
    input logic                             f1_valid,
    input logic [           `BZ_SURR_N-1:0] f2_hit,
    input logic                             f2_surrendered,
    input logic                             f3_done,
    input logic                             f3_clear,
    input logic [          `BZ_AGENT_W-1:0] f3_agent,
    input logic [           `BZ_SURR_N-1:0] f3_hit,
    input logic [`BZ_AGENTS*`BZ_SURR_N-1:0] slot_valid,
    input logic [           `BZ_SURR_N-1:0] ram_wr,
    input logic [          `BZ_AGENT_W-1:0] ram_wr_addr,
    input logic [     `BZ_SLICE_ADDR_W-1:0] ram_wr_data
);

  localparam int AGENTS = `BZ_AGENTS;
  localparam int AGENT_W = `BZ_AGENT_W;
  localparam int LINE_W = `BZ_SLICE_ADDR_W;
  localparam int SLOTS = `BZ_SURR_N;
  localparam int KEY_W = AGENT_W + LINE_W;
  localparam int ROW_W = SLOTS * LINE_W;

  // reference record: an agent and line is set by a note and cleared when an own lookup that found
  // it completes at f3
  bit recorded[logic [KEY_W-1:0]];
  int recorded_count[AGENTS];

  function automatic bit is_recorded(logic [KEY_W-1:0] key);
    return recorded.exists(key);
  endfunction

  // lookup stages as the filter runs them, one lookup between take and f1
  logic             pending;
  logic [KEY_W-1:0] take_key;
  logic             take_own;
  logic             take_writeback;
  logic             f2_valid;
  logic [KEY_W-1:0] f2_key;
  logic             f2_own;
  logic             f2_writeback;
  logic             f3_valid;
  logic [KEY_W-1:0] f3_key;
  logic             f3_own;
  logic             f3_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
    end else begin
      if (lookup_take) begin
        pending <= 1'b1;
      end else if (f1_valid) begin
        pending <= 1'b0;
      end
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
    end
  end

  // a note of this cycle is found by the lookup in f2
  logic [KEY_W-1:0] note_key;
  logic             note_repeat;
  logic             f2_expected;
  logic             f3_found;

  always_comb begin
    note_key = {note_agent, note_slice_addr};
    note_repeat = note_valid && is_recorded(note_key);
    f2_expected = is_recorded(f2_key) || (note_fire && note_key == f2_key);
    f3_found = f3_valid && f3_own && f3_done && f3_expected && is_recorded(f3_key);
  end

  always_ff @(posedge clk) begin
    if (lookup_take) begin
      take_key       <= {lookup_agent, lookup_slice_addr};
      take_own       <= lookup_own;
      take_writeback <= lookup_writeback;
    end
    f2_key       <= take_key;
    f2_own       <= take_own;
    f2_writeback <= take_writeback;
    f3_key       <= f2_key;
    f3_own       <= f2_own;
    f3_expected  <= f2_expected;
  end

  logic clear_key;
  logic add_key;

  always_comb begin
    clear_key = f3_found && !(note_fire && note_key == f3_key);
    add_key   = note_fire && !is_recorded(note_key);
  end

  // the reference is updated in place, because a dynamic array takes no nonblocking assignment;
  // the assertions read sampled values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recorded.delete();
    end else begin
      if (clear_key) recorded.delete(f3_key);
      if (add_key) recorded[note_key] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < AGENTS; a++) begin
      if (!rst_n) begin
        recorded_count[a] <= 0;
      end else begin
        recorded_count[a] <= recorded_count[a] + int'(add_key && note_agent == AGENT_W'(a)) -
            int'(clear_key && f3_key[KEY_W-1-:AGENT_W] == AGENT_W'(a));
      end
    end
  end

  // rows of the line register file as written
  logic [ROW_W-1:0] rows[AGENTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (ram_wr[s]) rows[ram_wr_addr][s*LINE_W+:LINE_W] <= ram_wr_data;
    end
  end

  // the valid slots of an agent whose slots changed hold its recorded lines, each once
  logic [AGENTS*SLOTS-1:0] slot_valid_last;
  logic [      AGENTS-1:0] row_written_last;
  logic [      AGENTS-1:0] slots_wrong;

  always_ff @(posedge clk) begin
    slot_valid_last  <= slot_valid;
    row_written_last <= |ram_wr ? (AGENTS'(1) << ram_wr_addr) : '0;
  end

  always_comb begin
    logic [LINE_W-1:0] line_s;
    logic [LINE_W-1:0] line_t;
    line_s = '0;
    line_t = '0;
    slots_wrong = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (slot_valid[a*SLOTS+:SLOTS] != slot_valid_last[a*SLOTS+:SLOTS] || row_written_last[a]) begin
        for (int s = 0; s < SLOTS; s++) begin
          line_s = rows[a][s*LINE_W+:LINE_W];
          if (slot_valid[a*SLOTS+s] && !is_recorded({AGENT_W'(a), line_s})) slots_wrong[a] = 1'b1;
          for (int t = s + 1; t < SLOTS; t++) begin
            line_t = rows[a][t*LINE_W+:LINE_W];
            if (slot_valid[a*SLOTS+s] && slot_valid[a*SLOTS+t] && line_s == line_t)
              slots_wrong[a] = 1'b1;
          end
        end
      end
    end
  end

  // what the record proof takes from the tracker and the filter
  a_env_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> !pending || f1_valid);
  a_env_f1_taken :
  assert property (@(posedge clk) disable iff (!rst_n) f1_valid |-> pending);
  a_env_f3_done :
  assert property (@(posedge clk) disable iff (!rst_n) f3_done |-> f3_valid);

  // notes
  a_note_room :
  assert property (@(posedge clk) disable iff (!rst_n) note_valid |-> !(&slot_valid[note_agent*SLOTS+:SLOTS]));
  a_note_new :
  assert property (@(posedge clk) disable iff (!rst_n) !note_repeat);

  // lookups in f2 against the reference, with the notes of their f1 and f2 cycles
  a_f2_hit :
  assert property (@(posedge clk) disable iff (!rst_n) f2_valid && f2_own |-> (|f2_hit) == f2_expected);
  a_f2_surrendered :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_surrendered == (f2_valid && f2_own && f2_writeback && f2_expected));

  // clears and slot contents
  a_clear_valid :
  assert property (@(posedge clk) disable iff (!rst_n) f3_clear |-> (f3_hit & ~slot_valid[f3_agent*SLOTS+:SLOTS]) == '0);
  a_clear_own :
  assert property (@(posedge clk) disable iff (!rst_n) f3_clear |-> f3_valid && f3_own && f3_key[KEY_W-1-:AGENT_W] == f3_agent);
  a_slots_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) slots_wrong == '0);

  for (genvar k = 0; k < AGENTS; k++) begin : g_agent
    a_valid_count :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        slot_valid[k*SLOTS+:SLOTS]
    ) <= SLOTS);
    a_valid_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        slot_valid[k*SLOTS+:SLOTS]
    ) == recorded_count[k]);
  end

endmodule

bind bz_trk_surrender bz_trk_surrender_chk u_trk_surrender_chk (
    .clk(clk),
    .rst_n(rst_n),
    .note_valid(note_valid),
    .note_agent(note_agent),
    .note_slice_addr(note_slice_addr),
    .note_fire(note_fire),
    .lookup_take(lookup_take),
    .lookup_agent(lookup_agent),
    .lookup_slice_addr(lookup_slice_addr),
    .lookup_own(lookup_own),
    .lookup_writeback(lookup_writeback),
    .f1_valid(f1_valid),
    .f2_hit(f2_hit),
    .f2_surrendered(f2_surrendered),
    .f3_done(f3_done),
    .f3_clear(f3_clear),
    .f3_agent(f3_agent_reg),
    .f3_hit(f3_hit_reg),
    .slot_valid(valid_reg),
    .ram_wr(note_write),
    .ram_wr_addr(note_agent),
    .ram_wr_data(note_slice_addr)
);
