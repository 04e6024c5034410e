`include "bz_defs.vh"

// kept as its own module so that synthesis does not merge a copy with its original
(* keep_hierarchy *)
module bz_copy_reg #(
    parameter WIDTH = 1,
    parameter RESET = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] q_reg;

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk) begin
        if (!rst_n) begin
          q_reg <= {WIDTH{1'b0}};
        end else if (en) begin
          q_reg <= d;
        end
      end
    end else begin : g_plain
      always @(posedge clk) begin
        if (en) begin
          q_reg <= d;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // the original has no reset
      wire unused_rst = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign q = q_reg;

endmodule
