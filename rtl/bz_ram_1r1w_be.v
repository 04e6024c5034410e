module bz_ram_1r1w_be #(
    parameter WIDTH  = 256,
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH),
    parameter BYTES  = WIDTH / 8
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ BYTES-1:0] wr_be,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef BZ_ASAP7
  reg     [WIDTH-1:0] bit_mask;
  integer             m;

  always @* begin
    for (m = 0; m < WIDTH; m = m + 1) begin
      bit_mask[m] = wr_be[m/8];
    end
  end

  bz_ram_asap7_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(bit_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );
`else
  reg     [WIDTH-1:0] mem         [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_data_reg;
  integer             b;

  assign rd_data = rd_data_reg;

  // byte-enabled write, a read of the row being written returns the old contents
  always @(posedge clk) begin
    if (wr_en) begin
      for (b = 0; b < BYTES; b = b + 1) begin
        if (wr_be[b]) begin
          mem[wr_addr][b*8+:8] <= wr_data[b*8+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // simulation model only: random contents, so that nothing relies on them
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
