module bz_trk_popcount #(
    parameter N = 64,
    parameter W = 6
) (
    input  wire [N-1:0] bits,
    output reg  [W-1:0] count
);

  localparam GROUPS = (N + 7) / 8;

  reg     [GROUPS*4-1:0] part;
  reg     [         3:0] sum;
  integer                g;
  integer                k;

  // eight-bit groups first, then the group sums
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      sum = 4'd0;
      for (k = 0; k < 8; k = k + 1) begin
        if (g * 8 + k < N) begin
          sum = sum + {3'd0, bits[g*8+k]};
        end
      end
      part[g*4+:4] = sum;
    end
    count = {W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      count = count + {{(W - 4) {1'b0}}, part[g*4+:4]};
    end
  end

endmodule
