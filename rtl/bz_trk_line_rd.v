`include "bz_defs.vh"

module bz_trk_line_rd #(
    parameter N      = `BZ_TRK_N,
    parameter IDX_W  = `BZ_TRK_BITS,
    parameter LINE_W = `BZ_LA_W
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ IDX_W-1:0] wr_idx,
    input  wire [LINE_W-1:0] wr_line,
    input  wire              rd_en,
    input  wire [ IDX_W-1:0] rd_idx,
    input  wire              load_en,
    input  wire [LINE_W-1:0] load_line,
    output wire [LINE_W-1:0] line
);

  wire [LINE_W-1:0] ram_line;
  reg               fresh_reg;
  reg  [LINE_W-1:0] hold_reg;

  bz_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (N),
      .ADDR_W(IDX_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_idx),
      .wr_data(wr_line),
      .rd_en  (rd_en),
      .rd_addr(rd_idx),
      .rd_data(ram_line)
  );

  // the macro output is good for one cycle only, so a stalled port keeps its own copy
  always @(posedge clk) begin
    fresh_reg <= rd_en;
    if (load_en) begin
      hold_reg <= load_line;
    end else if (fresh_reg) begin
      hold_reg <= ram_line;
    end
  end

  assign line = fresh_reg ? ram_line : hold_reg;

endmodule
