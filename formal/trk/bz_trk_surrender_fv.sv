`include "bz_defs.vh"

module bz_trk_surrender_fv (
    input wire clk,

    input wire                        note_valid,
    input wire [     `BZ_AGENT_W-1:0] note_agent,
    input wire [`BZ_SLICE_ADDR_W-1:0] note_slice_addr,

    input wire                        lookup_take,
    input wire [     `BZ_AGENT_W-1:0] lookup_agent,
    input wire [`BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input wire                        lookup_own,
    input wire                        lookup_writeback,

    input wire f1_valid,
    input wire f3_done,

    input wire [     `BZ_AGENT_W-1:0] agent_choice,
    input wire [`BZ_SLICE_ADDR_W-1:0] line_choice
);

  localparam AGENT_W = `BZ_AGENT_W;
  localparam LINE_W = `BZ_SLICE_ADDR_W;
  localparam SLOTS = `BZ_SURR_N;
  localparam ROW_W = SLOTS * LINE_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire f2_surrendered;

  bz_trk_surrender u_surrender (
      .clk              (clk),
      .rst_n            (rst_n),
      .note_valid       (note_valid),
      .note_agent       (note_agent),
      .note_slice_addr  (note_slice_addr),
      .lookup_take      (lookup_take),
      .lookup_agent     (lookup_agent),
      .lookup_slice_addr(lookup_slice_addr),
      .lookup_own       (lookup_own),
      .lookup_writeback (lookup_writeback),
      .f1_valid         (f1_valid),
      .f2_surrendered   (f2_surrendered),
      .f3_done          (f3_done)
  );

  // the record of one agent and line, chosen freely in reset, is followed
  reg [AGENT_W-1:0] agent;
  reg [ LINE_W-1:0] line;

  always @(posedge clk) begin
    if (!rst_n) begin
      agent <= agent_choice;
      line  <= line_choice;
    end
  end

  // slot valid bits, hit vectors and register-file ports of the unit
  wire    [    SLOTS-1:0] agent_valid = u_surrender.valid_reg[agent*SLOTS+:SLOTS];
  wire                    note_room = ~&u_surrender.valid_reg[note_agent*SLOTS+:SLOTS];
  wire    [    SLOTS-1:0] f2_hit = u_surrender.f2_hit;
  wire    [    SLOTS-1:0] f3_hit = u_surrender.f3_hit_reg;
  wire    [    SLOTS-1:0] ram_wr = u_surrender.note_write;
  wire    [  AGENT_W-1:0] ram_wr_addr = u_surrender.note_agent;
  wire    [   LINE_W-1:0] ram_wr_data = u_surrender.note_slice_addr;
  wire                    ram_rd_en = u_surrender.f1_valid;
  wire    [  AGENT_W-1:0] ram_rd_addr = u_surrender.shadow_agent_reg;
  wire    [    ROW_W-1:0] ram_rd_data = u_surrender.f2_row;

  // the followed agent's row as the register files hold it, and as it was at the last read
  reg     [    ROW_W-1:0] row;
  reg     [    ROW_W-1:0] row_read;
  reg                     row_read_valid;
  reg     [    SLOTS-1:0] row_match;
  integer                 s;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (ram_wr[s] && ram_wr_addr == agent) row[s*LINE_W+:LINE_W] <= ram_wr_data;
    end
    row_read <= row;
    row_read_valid <= rst_n && ram_rd_en && ram_rd_addr == agent;
  end

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      row_match[s] = row[s*LINE_W+:LINE_W] == line;
    end
  end

  wire               recorded = |(agent_valid & row_match);

  // lookup stages as the filter runs them
  reg                pending;
  reg  [AGENT_W-1:0] take_agent;
  reg  [ LINE_W-1:0] take_line;
  reg                take_own;
  reg                take_writeback;
  reg                f2_valid;
  reg  [AGENT_W-1:0] f2_agent;
  reg  [ LINE_W-1:0] f2_line;
  reg                f2_own;
  reg                f2_writeback;
  reg                f3_valid;
  reg  [AGENT_W-1:0] f3_agent;
  reg  [ LINE_W-1:0] f3_line;
  reg                f3_own;
  reg                f3_expected;

  always @(posedge clk) begin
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

  // one-bit model of the followed record
  reg  model;
  reg  note_last;
  reg  recorded_last;
  reg  changed_last;

  wire note_key = note_valid && note_room && note_agent == agent && note_slice_addr == line;
  wire f2_key = f2_valid && f2_own && f2_agent == agent && f2_line == line;
  wire f3_key = f3_valid && f3_own && f3_agent == agent && f3_line == line;
  wire expected = model || note_key;
  wire clear_key = f3_key && f3_done && f3_expected;

  always @(posedge clk) begin
    if (lookup_take) begin
      take_agent     <= lookup_agent;
      take_line      <= lookup_slice_addr;
      take_own       <= lookup_own;
      take_writeback <= lookup_writeback;
    end
    f2_agent      <= take_agent;
    f2_line       <= take_line;
    f2_own        <= take_own;
    f2_writeback  <= take_writeback;
    f3_agent      <= f2_agent;
    f3_line       <= f2_line;
    f3_own        <= f2_own;
    f3_expected   <= expected;
    recorded_last <= recorded;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model        <= 1'b0;
      note_last    <= 1'b0;
      changed_last <= 1'b1;
    end else begin
      model        <= note_key || (model && !clear_key);
      note_last    <= note_key;
      changed_last <= note_key || clear_key;
    end
  end

  // the tracker takes a lookup only while none waits for f1, and completes only a lookup in f3;
  // the register file returns the followed row as it was at the read
  always @* begin
    if (rst_n) begin
      if (lookup_take) assume (!pending || f1_valid);
      if (f1_valid) assume (pending);
      if (f3_done) assume (f3_valid);
      if (row_read_valid) assume (ram_rd_data == row_read);
    end
  end

  // properties
  always @* begin
    if (rst_n) begin
      surrender_exact : assert (!(f2_key && f2_writeback) || f2_surrendered == expected);
      surrender_own_writeback : assert (!f2_surrendered || (f2_valid && f2_own && f2_writeback));
      hit_exact : assert (!f2_key || (|f2_hit) == expected);
      note_kept : assert (!note_last || recorded);
      record_held : assert (changed_last || recorded == recorded_last);
      record_exact : assert (recorded == model);
    end
  end

  // inductive strengthening
  always @* begin
    if (rst_n) begin
      assert (u_surrender.f2_valid_reg == (f2_valid && f2_own));
      assert (u_surrender.f3_valid_reg == (f3_valid && f3_own));
      if (pending) begin
        assert (u_surrender.shadow_agent_reg == take_agent && u_surrender.shadow_line_reg == take_line);
        assert (u_surrender.shadow_own_reg == take_own && u_surrender.shadow_writeback_reg == take_writeback);
      end
      if (u_surrender.f2_valid_reg) begin
        assert (u_surrender.f2_agent_reg == f2_agent && u_surrender.f2_line_reg == f2_line);
        assert (u_surrender.f2_writeback_reg == f2_writeback);
      end
      if (u_surrender.f3_valid_reg) assert (u_surrender.f3_agent_reg == f3_agent);
      if (f3_key) assert ((agent_valid & row_match & ~f3_hit) == {SLOTS{1'b0}});
      if (u_surrender.f3_valid_reg && f3_agent == agent && f3_line != line)
        assert ((agent_valid & row_match & f3_hit) == {SLOTS{1'b0}});
    end
  end

endmodule
