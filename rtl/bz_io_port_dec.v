`include "bz_defs.vh"

module bz_io_port_dec (
    input  wire [        `BZ_PA_W-1:0] addr,
    input  wire [                 7:0] len,
    input  wire [                 2:0] size,
    input  wire [                 1:0] burst,
    input  wire [     `BZ_SLICE_W-1:0] slice_id,
    output wire                        err,
    output wire [        `BZ_LA_W-1:0] la,
    output wire [`BZ_SLICE_ADDR_W-1:0] slice_addr,
    output wire [                 5:0] wrap_mask
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] BURST_WRAP = 2'b10;
  localparam [2:0] SIZE_MAX = 3'd5;
  localparam SPAN_W = 15;
  localparam [SPAN_W-1:0] LINE_BYTES = 64;

  integer g;
  reg [`BZ_SLICE_W-1:0] hash;
  wire [5:0] offset = addr[5:0];
  wire [5:0] beat_bytes = 6'd1 << size[2:0];
  wire [5:0] size_mask = beat_bytes - 6'd1;
  wire [SPAN_W-1:0] span = {6'd0, ({1'b0, len} + 9'd1)} << size;
  wire [SPAN_W-1:0] incr_end = {9'd0, offset & ~size_mask} + span;
  wire len_pow2 = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire wrap_ok = len_pow2 && ((offset & size_mask) == 6'd0) && (span <= LINE_BYTES);
  wire shape_err;

  // line hash, same as the mesh requests
  always @* begin
    hash = {`BZ_SLICE_W{1'b0}};
    for (g = 0; g < `BZ_LA_W / `BZ_SLICE_W; g = g + 1) begin
      hash = hash ^ la[g*`BZ_SLICE_W+:`BZ_SLICE_W];
    end
  end

  assign la = addr[`BZ_PA_W-1:6];
  assign slice_addr = la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W];

  // size is checked first, so the shifts above never see a beat wider than 32 bytes
  assign shape_err = (size > SIZE_MAX) || (burst == BURST_FIXED) ||
      ((burst == BURST_INCR) && (incr_end > LINE_BYTES)) ||
      ((burst == BURST_WRAP) && !wrap_ok) || (burst == 2'b11);
  assign err = shape_err || (hash != slice_id);
  assign wrap_mask = (burst == BURST_WRAP) ? (span[5:0] - 6'd1) : 6'h3f;

endmodule
