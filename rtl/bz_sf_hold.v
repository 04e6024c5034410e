`include "bz_defs.vh"

module bz_sf_hold (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              hit_valid,
    input  wire                              hit_keep,
    input  wire [             `BZ_HID_W-1:0] hit_hid,
    input  wire [          `BZ_SET_BITS-1:0] hit_set,
    input  wire [             `BZ_WAY_W-1:0] hit_way,
    input  wire                              alloc_valid,
    input  wire [             `BZ_HID_W-1:0] alloc_hid,
    input  wire [          `BZ_SET_BITS-1:0] alloc_set,
    input  wire [             `BZ_WAY_W-1:0] alloc_way,
    input  wire                              rel_valid,
    input  wire [             `BZ_HID_W-1:0] rel_hid,
    input  wire [          `BZ_SET_BITS-1:0] query_set,
    output reg  [           `BZ_SF_WAYS-1:0] query_busy,
    output wire [             `BZ_TRK_N-1:0] held_valid,
    output wire [`BZ_TRK_N*`BZ_SET_BITS-1:0] held_set,
    output wire [   `BZ_TRK_N*`BZ_WAY_W-1:0] held_way
);

  localparam TRK_N = `BZ_TRK_N;
  localparam TRK_BITS = `BZ_TRK_BITS;
  localparam SET_BITS = `BZ_SET_BITS;
  localparam WAY_W = `BZ_WAY_W;
  localparam WAYS = `BZ_SF_WAYS;

  reg [TRK_N-1:0] held_valid_reg;
  reg [SET_BITS-1:0] held_set_reg[0:TRK_N-1];
  reg [WAY_W-1:0] held_way_reg[0:TRK_N-1];

  // only tracker ids hold ways
  wire hit_is_trk;
  wire alloc_is_trk;
  wire rel_is_trk;
  wire [TRK_BITS-1:0] hit_trk;
  wire [TRK_BITS-1:0] alloc_trk;
  wire [TRK_BITS-1:0] rel_trk;

  assign hit_is_trk   = !hit_hid[TRK_BITS];
  assign alloc_is_trk = !alloc_hid[TRK_BITS];
  assign rel_is_trk   = !rel_hid[TRK_BITS];
  assign hit_trk      = hit_hid[TRK_BITS-1:0];
  assign alloc_trk    = alloc_hid[TRK_BITS-1:0];
  assign rel_trk      = rel_hid[TRK_BITS-1:0];

  genvar t;
  generate
    for (t = 0; t < TRK_N; t = t + 1) begin : g_trk
      wire hit_here;
      wire alloc_here;
      wire rel_here;

      assign hit_here   = hit_valid && hit_is_trk && (hit_trk == t);
      assign alloc_here = alloc_valid && alloc_is_trk && (alloc_trk == t);
      assign rel_here   = rel_valid && rel_is_trk && (rel_trk == t);

      // a release wins over a hold made in its cycle, because a tracker may finish while its
      // last lookup is in F3 and that lookup must not hold the way again
      always @(posedge clk) begin
        if (!rst_n) begin
          held_valid_reg[t] <= 1'b0;
        end else if (rel_here) begin
          held_valid_reg[t] <= 1'b0;
        end else if (alloc_here) begin
          held_valid_reg[t] <= 1'b1;
        end else if (hit_here) begin
          held_valid_reg[t] <= hit_keep;
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          held_set_reg[t] <= alloc_set;
          held_way_reg[t] <= alloc_way;
        end else if (hit_here) begin
          held_set_reg[t] <= hit_set;
          held_way_reg[t] <= hit_way;
        end
      end

      assign held_set[t*SET_BITS+:SET_BITS] = held_set_reg[t];
      assign held_way[t*WAY_W+:WAY_W]       = held_way_reg[t];
    end
  endgenerate

  assign held_valid = held_valid_reg;

  // busy ways of one set
  integer i;
  always @* begin
    query_busy = {WAYS{1'b0}};
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (held_valid_reg[i] && (held_set_reg[i] == query_set)) begin
        query_busy = query_busy | ({{(WAYS - 1) {1'b0}}, 1'b1} << held_way_reg[i]);
      end
    end
  end

endmodule
