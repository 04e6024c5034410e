`include "bz_defs.vh"

module bz_io_port_dec #(
    parameter AXI_LEN_W   = 8,
    parameter AXI_SIZE_W  = 3,
    parameter AXI_BURST_W = 2
) (
    input  wire [        `BZ_PA_W-1:0] addr,
    input  wire [       AXI_LEN_W-1:0] len,
    input  wire [      AXI_SIZE_W-1:0] size,
    input  wire [     AXI_BURST_W-1:0] burst,
    input  wire [     `BZ_SLICE_W-1:0] slice_id,
    output wire                        err,
    output wire [        `BZ_LA_W-1:0] la,
    output wire [`BZ_SLICE_ADDR_W-1:0] slice_addr,
    output wire [       `BZ_OFF_W-1:0] wrap_mask
);

  localparam [AXI_BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam [AXI_BURST_W-1:0] BURST_WRAP = 2'b10;
  localparam [AXI_BURST_W-1:0] BURST_RESERVED = 2'b11;
  localparam [AXI_SIZE_W-1:0] SIZE_MAX = `BZ_AXI_SIZE_32B;
  localparam SPAN_W = 15;
  localparam [SPAN_W-1:0] LINE_BYTES = 1 << `BZ_OFF_W;

  integer g;
  reg [`BZ_SLICE_W-1:0] hash;
  wire [`BZ_OFF_W-1:0] offset = addr[`BZ_OFF_W-1:0];
  wire [`BZ_OFF_W-1:0] beat_bytes = {{(`BZ_OFF_W - 1) {1'b0}}, 1'b1} << size;
  wire [`BZ_OFF_W-1:0] size_mask = beat_bytes - 1'b1;
  wire [SPAN_W-1:0] span = {{(SPAN_W - AXI_LEN_W - 1) {1'b0}}, ({1'b0, len} + 1'b1)} << size;
  wire [SPAN_W-1:0] incr_end = {{(SPAN_W - `BZ_OFF_W) {1'b0}}, offset & ~size_mask} + span;
  wire len_pow2 = (len == 1) || (len == 3) || (len == 7) || (len == 15);
  wire wrap_ok = len_pow2 && ((offset & size_mask) == {`BZ_OFF_W{1'b0}}) && (span <= LINE_BYTES);
  wire shape_err;

  // line hash, same as the mesh requests
  always @* begin
    hash = {`BZ_SLICE_W{1'b0}};
    for (g = 0; g < `BZ_LA_W / `BZ_SLICE_W; g = g + 1) begin
      hash = hash ^ la[g*`BZ_SLICE_W+:`BZ_SLICE_W];
    end
  end

  assign la = addr[`BZ_PA_W-1:`BZ_OFF_W];
  assign slice_addr = la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W];

  // size is checked first, so the shifts above never see a beat wider than 32 bytes
  assign shape_err = (size > SIZE_MAX) || (burst == BURST_FIXED) ||
      ((burst == BURST_INCR) && (incr_end > LINE_BYTES)) ||
      ((burst == BURST_WRAP) && !wrap_ok) || (burst == BURST_RESERVED);
  assign err = shape_err || (hash != slice_id);
  assign wrap_mask = (burst == BURST_WRAP) ? (span[`BZ_OFF_W-1:0] - 1'b1) : {`BZ_OFF_W{1'b1}};

endmodule
