module bz_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef BZ_ASAP7
  bz_ram_asap7_1rw #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  assign rdata = rdata_reg;

  // one port, whole-row write, registered read
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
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
    rdata_reg = fill[WIDTH-1:0];
  end

  // testbench access, never used by the design
  task flip_bit;
    input integer flip_row;
    input integer flip_index;
    begin
      mem[flip_row][flip_index] = ~mem[flip_row][flip_index];
    end
  endtask

  function [WIDTH-1:0] peek_row;
    input integer peek_index;
    begin
      peek_row = mem[peek_index];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

`endif

endmodule
