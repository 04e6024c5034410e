module bz_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef BZ_ASAP7
  bz_ram_asap7_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`else
  reg [WIDTH-1:0] mem         [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  assign rd_data = rd_data_reg;

  // a read of the row being written returns the old contents
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // simulation model only: the fill word is wider than a row
  // random contents, so that nothing relies on them
  integer row;
  integer word;
  reg [WIDTH+31:0] fill;
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (word = 0; word < WIDTH; word = word + 32) begin
        fill[word+:32] = $urandom;
      end
      mem[row] = fill[WIDTH-1:0];
    end
    for (word = 0; word < WIDTH; word = word + 32) begin
      fill[word+:32] = $urandom;
    end
    rd_data_reg = fill[WIDTH-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */
`endif

`endif

endmodule
