`include "bz_defs.vh"

// kept as its own module so that synthesis does not merge a copy with its original
(* keep_hierarchy *)
module bz_copy_reg #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] q_reg;

  always @(posedge clk) begin
    if (en) begin
      q_reg <= d;
    end
  end

  assign q = q_reg;

endmodule
