`include "bz_defs.vh"

module bz_io_port_beat (
    input  wire [           5:0] addr,
    input  wire [           2:0] size,
    input  wire [           5:0] wrap_mask,
    output wire [`BZ_STRB_W-1:0] lanes,
    output wire [           5:0] next
);

  integer                  i;
  reg     [`BZ_STRB_W-1:0] lanes_comb;
  wire    [           5:0] beat_bytes = 6'd1 << size;
  wire    [           5:0] aligned = addr & ~(beat_bytes - 6'd1);
  wire    [           5:0] lane_end = {1'b0, aligned[4:0]} + beat_bytes;
  wire    [           5:0] step = aligned + beat_bytes;

  // an unaligned first beat starts at its address, later beats are aligned
  always @* begin
    for (i = 0; i < `BZ_STRB_W; i = i + 1) begin
      lanes_comb[i] = (i[5:0] >= {1'b0, addr[4:0]}) && (i[5:0] < lane_end);
    end
  end

  assign lanes = lanes_comb;
  assign next  = (addr & ~wrap_mask) | (step & wrap_mask);

endmodule
