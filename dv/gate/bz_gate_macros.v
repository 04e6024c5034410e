// Gate-level stand-ins for the ASAP7 macros, built on the project's RAM
// model. The platform's own macro models do not match the read and write
// behaviour that the RTL was written against.

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  bz_ram_1rw #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_ram (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule

module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);
  bz_ram_1rw #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_ram (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  bz_ram_1rw #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_ram (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  bz_ram_1rw #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_ram (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule

// One bit-masked write port and one registered read port, old data on a
// read of the row being written, as in the project's two-port model.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] mem       [0:127];
  reg [63:0] rdata_reg;

  assign rdata_out = rdata_reg;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  // random contents, as in the project's model
  integer row;
  initial begin
    for (row = 0; row < 128; row = row + 1) begin
      mem[row] = {$urandom, $urandom};
    end
    rdata_reg = {$urandom, $urandom};
  end
endmodule
