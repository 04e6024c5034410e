`include "bz_defs.vh"

module bz_tracker_line_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dsp_valid,
    input logic                 dsp_ready,
    input logic [ `BZ_RB_W-1:0] dsp_idx,
    input logic [`BZ_SLA_W-1:0] dsp_sla,
    input logic                 free_valid,
    input logic [ `BZ_RB_W-1:0] free_idx
);

  // requests handed to a tracker and not yet freed, with their lines
  logic [ `BZ_RB_N-1:0] held;
  logic [`BZ_SLA_W-1:0] line      [`BZ_RB_N];
  logic                 line_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (free_valid) held[free_idx] <= 1'b0;
      if (dsp_valid && dsp_ready) begin
        held[dsp_idx] <= 1'b1;
        line[dsp_idx] <= dsp_sla;
      end
    end
  end

  always_comb begin
    line_held = 1'b0;
    for (int i = 0; i < `BZ_RB_N; i++) begin
      if (held[i] && !(free_valid && int'(free_idx) == i) && line[i] == dsp_sla) line_held = 1'b1;
    end
  end

  // one tracker at a time holds a line, from the dispatch of its request to the free
  a_line_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_valid && dsp_ready |-> !line_held);

endmodule

bind bz_tracker bz_tracker_line_chk u_tracker_line_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .dsp_valid (dsp_valid),
    .dsp_ready (dsp_ready),
    .dsp_idx   (dsp_idx),
    .dsp_sla   (dsp_sla),
    .free_valid(free_valid),
    .free_idx  (free_idx)
);
