`include "bz_defs.vh"

module bz_io_port_beat #(
    parameter AXI_SIZE_W = 3
) (
    input  wire [ `BZ_OFF_W-1:0] addr,
    input  wire [AXI_SIZE_W-1:0] size,
    input  wire [ `BZ_OFF_W-1:0] wrap_mask,
    output wire [`BZ_STRB_W-1:0] lanes,
    output wire [ `BZ_OFF_W-1:0] next
);

  localparam LANE_W = `BZ_OFF_W - 1;

  integer                  i;
  reg     [`BZ_STRB_W-1:0] lanes_comb;
  wire    [ `BZ_OFF_W-1:0] beat_bytes = {{(`BZ_OFF_W - 1) {1'b0}}, 1'b1} << size;
  wire    [ `BZ_OFF_W-1:0] aligned = addr & ~(beat_bytes - 1'b1);
  wire    [ `BZ_OFF_W-1:0] lane_end = {1'b0, aligned[LANE_W-1:0]} + beat_bytes;
  wire    [ `BZ_OFF_W-1:0] step = aligned + beat_bytes;

  // an unaligned first beat starts at its address, later beats are aligned
  always @* begin
    for (i = 0; i < `BZ_STRB_W; i = i + 1) begin
      lanes_comb[i] = (i[`BZ_OFF_W-1:0] >= {1'b0, addr[LANE_W-1:0]}) && (i[`BZ_OFF_W-1:0] < lane_end);
    end
  end

  assign lanes = lanes_comb;
  assign next  = (addr & ~wrap_mask) | (step & wrap_mask);

endmodule
